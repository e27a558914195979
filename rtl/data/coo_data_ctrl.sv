// Data array controller: four banks of sub-arrays with a foreground and a background port.
module coo_data_ctrl
  import coo_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          coo_fg_if.data    fg,
          coo_bg_if.data    bg,
          coo_rdret_if.data rd_ret
);

  localparam int unsigned SUB_W = $clog2(SUBARRAYS);
  localparam int unsigned ROW_ADDR_W = $clog2(SUB_ROWS);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned SET_ROW_W = SEG_IDX_W - BANK_W;
  localparam int unsigned SET_HIGH_W = SET_W - SUB_W;

  typedef struct packed {
    logic [SIZE_W-1:0] size;
    data_dst_t dst;
    logic [TAG_ID_W-1:0] dst_idx;
    logic [BANK_W-1:0] rotation;
  } read_info_t;

  logic [BANKS-1:0][BANK_W-1:0] fg_seg_k;  // segment of the next access held by the bank
  logic [BANKS-1:0] fg_use;
  logic [BANKS-1:0][SET_ROW_W-1:0] fg_row;
  logic [BANKS-1:0][SUB_W-1:0] fg_sub;
  logic [BANKS-1:0][ROW_ADDR_W-1:0] fg_addr;
  logic [BANKS-1:0][SEG_BITS-1:0] fg_wdata;
  logic [BANKS-1:0] fg_en;
  logic [BANKS-1:0][SUB_W-1:0] bg_sub;
  logic [BANKS-1:0][ROW_ADDR_W-1:0] bg_addr;
  logic [BANKS-1:0] conflict;
  logic [BANKS-1:0] grant;
  logic stall;
  logic next_pass;
  logic [BANKS-1:0] grant_q;
  logic stall_q;
  logic fg_pass;
  logic fg_read;
  logic [BANKS-1:0][SEG_BITS-1:0] bank_next_rdata;
  logic read_q;
  logic ret_valid_q;
  logic pass_q;
  logic ret_pass_q;
  line_t pass_data_q;
  line_t ret_data_q;
  read_info_t read_info;
  read_info_t read_info_q;
  read_info_t ret_info_q;
  logic [SIZE_W-1:0] next_ret_size;
  logic [BANK_W-1:0] next_ret_rotation;
  logic next_ret_pass;
  line_t next_ret_data;
  line_t next_ret_line;
  line_t ret_line_q;

  // FOREGROUND DECODE
  // Both ports are decoded and arbitrated a cycle ahead, from the requests of the next cycle.
  assign next_pass = fg.next_valid && fg.next_req.pass && fg.next_req.write
      && fg.next_req.dst == DST_WB;

  // Segment k of the run lands in bank (start + k) mod 4, so each bank serves at most one segment.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_decode
    logic row_carry;

    assign fg_seg_k[bank] = BANK_W'(bank) - fg.next_req.start[BANK_W-1:0];
    assign fg_use[bank] = fg.next_valid && !next_pass && SIZE_W'(fg_seg_k[bank]) < fg.next_req.size;
    assign row_carry = fg_seg_k[bank] > ~fg.next_req.start[BANK_W-1:0];
    assign fg_row[bank] = fg.next_req.start[SEG_IDX_W-1:BANK_W] + SET_ROW_W'(row_carry);
    assign fg_sub[bank] = fg.next_req.set[SUB_W-1:0] + SUB_W'(fg_row[bank]);
    assign fg_addr[bank] = {fg.next_req.set[SET_W-1-:SET_HIGH_W], fg_row[bank]};
    assign fg_wdata[bank] = fg.next_req.data[fg_seg_k[bank]*SEG_BITS+:SEG_BITS];
  end

  // BACKGROUND ARBITRATION
  // The set of the background port holds for the whole pass, so it serves the next request too.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_background
    assign bg_sub[bank] = bg.set[SUB_W-1:0] + SUB_W'(bg.next_row[bank]);
    assign bg_addr[bank] = {bg.set[SET_W-1-:SET_HIGH_W], bg.next_row[bank]};
    assign conflict[bank] = fg_use[bank] && bg.next_valid[bank] && fg_sub[bank] == bg_sub[bank];
    assign grant[bank] = bg.next_valid[bank] && (!conflict[bank] || bg.next_force_grant[bank]);
  end

  // A forced grant holds back the whole foreground access, which the tag pipeline repeats.
  assign stall = |(conflict & bg.next_force_grant);
  assign fg_en = stall ? '0 : fg_use;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= '0;
      stall_q <= 1'b0;
    end else begin
      grant_q <= grant;
      stall_q <= stall;
    end
  end

  assign fg.stall = stall_q;
  assign bg.grant = grant_q;

  // BANKS
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    coo_data_bank u_bank (
        .clk          (clk),
        .rst_n        (rst_n),
        .next_fg_en   (fg_en[bank]),
        .next_fg_write(fg.next_req.write),
        .next_fg_sub  (fg_sub[bank]),
        .next_fg_addr (fg_addr[bank]),
        .next_fg_wdata(fg_wdata[bank]),
        .next_fg_rdata(bank_next_rdata[bank]),
        .next_bg_en   (grant[bank]),
        .next_bg_write(bg.next_write[bank]),
        .next_bg_sub  (bg_sub[bank]),
        .next_bg_addr (bg_addr[bank]),
        .next_bg_wdata(bg.next_wdata[bank]),
        .bg_rvalid    (bg.rvalid[bank]),
        .bg_rdata     (bg.rdata[bank])
    );
  end

  // READ RETURN PIPELINE
  // A victim read is decoded before the tag pipeline knows it has a write-back entry. If it
  // has none, the sub-arrays are read anyway and nothing returns.
  assign fg_pass = fg.valid && fg.req.pass && fg.req.write && fg.req.dst == DST_WB;
  assign fg_read = fg.valid && (!fg.req.write || fg_pass) && !stall_q;

  assign read_info = '{
          size: fg.req.size,
          dst: fg.req.dst,
          dst_idx: fg.req.dst_idx,
          rotation: fg.req.start[BANK_W-1:0]
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_q <= 1'b0;
      ret_valid_q <= 1'b0;
    end else begin
      read_q <= fg_read;
      ret_valid_q <= read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fg_read) begin
      read_info_q <= read_info;
      pass_q      <= fg_pass;
    end
    if (read_q) begin
      ret_info_q <= read_info_q;
      ret_pass_q <= pass_q;
    end
  end

  // Pass-through data follow the read return pipeline in registers of their own. The first
  // loads every cycle, because the second takes it only in the cycle after a pass.
  always_ff @(posedge clk) begin
    pass_data_q <= fg.req.data;
    if (read_q && pass_q) begin
      ret_data_q <= pass_data_q;
    end
  end

  // ROTATION TO SEGMENT ORDER
  // The rotation is formed from the values that the return registers and the bank outputs take
  // at the next edge, and registered, so the returned data leave from a register. Rotating after
  // the banks' own registers put the read return outputs behind wires across the whole array.
  assign next_ret_size = read_q ? read_info_q.size : ret_info_q.size;
  assign next_ret_rotation = read_q ? read_info_q.rotation : ret_info_q.rotation;
  assign next_ret_pass = read_q ? pass_q : ret_pass_q;
  assign next_ret_data = read_q && pass_q ? pass_data_q : ret_data_q;

  always_comb begin
    next_ret_line = '0;
    for (int k = 0; k < BANKS; k++) begin
      if (SIZE_W'(k) < next_ret_size) begin
        next_ret_line[k*SEG_BITS+:SEG_BITS] = next_ret_pass ? next_ret_data[k*SEG_BITS+:SEG_BITS]
            : bank_next_rdata[BANK_W'(k)+next_ret_rotation];
      end
    end
  end

  always_ff @(posedge clk) begin
    ret_line_q <= next_ret_line;
  end

  assign rd_ret.ret.data = ret_line_q;
  assign rd_ret.valid = ret_valid_q;
  assign rd_ret.ret.size = ret_info_q.size;
  assign rd_ret.ret.dst = ret_info_q.dst;
  assign rd_ret.ret.dst_idx = ret_info_q.dst_idx;

endmodule
