// Shares the allocator's downstream client among the four lists, one beat per transfer.
module coo_mcc_al_port
  import coo_pkg::AXI_DATA_W;
  import coo_pkg::AXI_STRB_W;
  import coo_mcc_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                [CLASSES-1:0]                 rd_valid,
    input  mem_addr_t           [CLASSES-1:0]                 rd_addr,
    output logic                [CLASSES-1:0]                 rd_sent,
    output logic                [CLASSES-1:0]                 r_valid,
    input  logic                [CLASSES-1:0]                 wr_valid,
    input  mem_addr_t           [CLASSES-1:0]                 wr_addr,
    input  logic                [CLASSES-1:0][AXI_DATA_W-1:0] wr_data,
    input  logic                [CLASSES-1:0][AXI_STRB_W-1:0] wr_strb,
    output logic                [CLASSES-1:0]                 wr_sent,
    output logic                [CLASSES-1:0]                 b_valid,
           coo_mcc_dn_if.client                               dn
);

  logic ar_busy_q;
  class_t ar_owner_q;
  class_t ar_turn_q;
  class_t [CLASSES-1:0] ar_candidate;
  class_t [CLASSES-1:0] wr_candidate;
  logic ar_pick_valid;
  class_t ar_pick;
  logic wr_busy_q;
  class_t wr_owner_q;
  class_t wr_turn_q;
  logic wr_pick_valid;
  class_t wr_pick;
  logic aw_done_q;
  logic w_done_q;
  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic aw_over;
  logic w_over;

  // ROUND ROBIN PICKS
  for (genvar step = 0; step < CLASSES; step++) begin : g_candidate
    assign ar_candidate[step] = ar_turn_q + class_t'(step);
    assign wr_candidate[step] = wr_turn_q + class_t'(step);
  end

  always_comb begin
    ar_pick_valid = 1'b0;
    ar_pick = ar_turn_q;
    wr_pick_valid = 1'b0;
    wr_pick = wr_turn_q;
    for (int step = CLASSES - 1; step >= 0; step--) begin
      if (rd_valid[ar_candidate[step]]) begin
        ar_pick_valid = 1'b1;
        ar_pick = ar_candidate[step];
      end
      if (wr_valid[wr_candidate[step]]) begin
        wr_pick_valid = 1'b1;
        wr_pick = wr_candidate[step];
      end
    end
  end

  // READ ADDRESS
  assign ar_fire = dn.ar_valid && dn.ar_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_busy_q  <= 1'b0;
      ar_owner_q <= '0;
      ar_turn_q  <= '0;
    end else if (!ar_busy_q) begin
      if (ar_pick_valid) begin
        ar_busy_q  <= 1'b1;
        ar_owner_q <= ar_pick;
        ar_turn_q  <= ar_pick + class_t'(1);
      end
    end else if (ar_fire) begin
      ar_busy_q <= 1'b0;
    end
  end

  assign dn.ar_valid = ar_busy_q;
  assign dn.ar_id = DN_ID_W'(ar_owner_q);
  assign dn.ar_addr = rd_addr[ar_owner_q];
  assign dn.ar_len = '0;

  // WRITE ADDRESS AND DATA
  // W may be offered before its AW, and the master takes it once the AW is granted.
  assign aw_fire = dn.aw_valid && dn.aw_ready;
  assign w_fire = dn.w_valid && dn.w_ready;
  assign aw_over = aw_done_q || aw_fire;
  assign w_over = w_done_q || w_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_busy_q  <= 1'b0;
      wr_owner_q <= '0;
      wr_turn_q  <= '0;
      aw_done_q  <= 1'b0;
      w_done_q   <= 1'b0;
    end else if (!wr_busy_q) begin
      if (wr_pick_valid) begin
        wr_busy_q  <= 1'b1;
        wr_owner_q <= wr_pick;
        wr_turn_q  <= wr_pick + class_t'(1);
        aw_done_q  <= 1'b0;
        w_done_q   <= 1'b0;
      end
    end else if (aw_over && w_over) begin
      wr_busy_q <= 1'b0;
    end else begin
      aw_done_q <= aw_over;
      w_done_q  <= w_over;
    end
  end

  assign dn.aw_valid = wr_busy_q && !aw_done_q;
  assign dn.aw_id = DN_ID_W'(wr_owner_q);
  assign dn.aw_addr = wr_addr[wr_owner_q];
  assign dn.aw_len = '0;
  assign dn.w_valid = wr_busy_q && !w_done_q;
  assign dn.w_data = wr_data[wr_owner_q];
  assign dn.w_strb = wr_strb[wr_owner_q];
  assign dn.w_last = 1'b1;

  // HANDSHAKES AND RESPONSES
  always_comb begin
    for (int list = 0; list < CLASSES; list++) begin
      rd_sent[list] = ar_fire && ar_owner_q == class_t'(list);
      wr_sent[list] = wr_busy_q && aw_over && w_over && wr_owner_q == class_t'(list);
      r_valid[list] = dn.r_valid && dn.r_last && dn.r_id == DN_ID_W'(list);
      b_valid[list] = dn.b_valid && dn.b_id == DN_ID_W'(list);
    end
  end

endmodule
