// AXI4 slave intake with the address checks, the ready registers and the W beat order queue.
module coo_mcc_fe_intake
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        enable,
    input page_count_t page_count,
    input logic        hold,

    // AR, AW and W channels
    input  logic [    S_ID_W-1:0] s_axi_arid,
    input  logic [    ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    input  logic [    S_ID_W-1:0] s_axi_awid,
    input  logic [    ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,

    // Table room for the next cycle and the entry of the next write
    input logic                 one_free_next,
    input logic                 two_free_next,
    input logic [REQ_IDX_W-1:0] aw_entry,

    // Accepted requests
    output logic                    ar_take,
    output logic       [S_ID_W-1:0] ar_id,
    output line_addr_t              ar_line,
    output logic                    ar_half,
    output logic       [       7:0] ar_len,
    output logic       [       1:0] ar_resp,
    output logic                    aw_take,
    output logic       [S_ID_W-1:0] aw_id,
    output line_addr_t              aw_line,
    output logic       [       1:0] aw_resp,

    // W beats
    output logic                  beat_valid,
    output logic [ REQ_IDX_W-1:0] beat_entry,
    output logic                  beat_half,
    output logic [AXI_DATA_W-1:0] beat_data,
    output logic [AXI_STRB_W-1:0] beat_strb,
    output logic                  wdone_valid,
    output logic [ REQ_IDX_W-1:0] wdone_entry,
    output logic [   REQ_IDX_W:0] queue_count
);

  localparam int unsigned QueueDepth = REQ_ENTRIES;
  localparam int unsigned QUEUE_W = REQ_IDX_W;
  localparam logic [2:0] SizeHalfLine = 3'd5;  // 32-byte beats

  // ADDRESS CHECKS
  // ENABLE comes first and an unsupported burst before the page range, so a request that is both
  // unsupported and out of range gets SLVERR.
  function automatic logic burst_ok(logic [OFFSET_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                    logic [1:0] burst);
    logic kind_ok;
    logic wide_ok;
    logic narrow_ok;

    kind_ok = burst == AXI_BURST_INCR || burst == AXI_BURST_WRAP;
    wide_ok = size == SizeHalfLine && (len == 8'd0 || (len == 8'd1 && (burst == AXI_BURST_INCR
        ? !addr[5] : addr[4:0] == 5'd0)));
    narrow_ok = size < SizeHalfLine && len == 8'd0;
    return kind_ok && (wide_ok || narrow_ok);
  endfunction

  function automatic logic [1:0] check_resp(logic [ADDR_W-1:0] addr, logic [7:0] len,
                                            logic [2:0] size, logic [1:0] burst, logic enabled,
                                            page_count_t pages);
    if (!enabled || !burst_ok(addr[OFFSET_W-1:0], len, size, burst)) begin
      return AXI_RESP_SLVERR;
    end
    if ({1'b0, addr_page(addr)} >= pages) begin
      return AXI_RESP_DECERR;
    end
    return AXI_RESP_OKAY;
  endfunction

  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign ar_id = s_axi_arid;
  assign ar_line = s_axi_araddr[ADDR_W-1:OFFSET_W];
  assign ar_half = s_axi_araddr[5];
  assign ar_len = s_axi_arlen;
  assign ar_resp = check_resp(
      s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst, enable, page_count
  );

  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign aw_id = s_axi_awid;
  assign aw_line = s_axi_awaddr[ADDR_W-1:OFFSET_W];
  assign aw_resp = check_resp(
      s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst, enable, page_count
  );

  // W ORDER QUEUE
  typedef struct packed {
    logic [REQ_IDX_W-1:0] entry;
    logic                 err;
    logic                 half;
    logic [7:0]           len;
  } wq_entry_t;

  wq_entry_t [QueueDepth-1:0] queue;
  logic      [   QUEUE_W-1:0] queue_head;
  logic      [   QUEUE_W-1:0] queue_tail;
  logic      [     QUEUE_W:0] queue_count_next;
  logic      [           7:0] beat_count;
  logic                       w_take;
  logic                       w_last;
  wq_entry_t                  head;

  assign queue_count_next = queue_count + (QUEUE_W + 1)'(aw_take) - (QUEUE_W + 1)'(wdone_valid);
  assign head = queue[queue_head];

  // HANDSHAKES
  // Every ready comes from a register. A write needs two free entries, so that an AR of the same
  // cycle still has its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axi_arready <= 1'b0;
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
    end else begin
      s_axi_arready <= !hold && one_free_next;
      s_axi_awready <= !hold && two_free_next;
      s_axi_wready  <= queue_count_next != '0;
    end
  end

  // W BEATS
  assign w_take      = s_axi_wvalid && s_axi_wready;
  assign w_last      = beat_count == head.len;

  assign beat_valid  = w_take && !head.err;
  assign beat_entry  = head.entry;
  assign beat_half   = head.half ^ beat_count[0];
  assign beat_data   = s_axi_wdata;
  assign beat_strb   = s_axi_wstrb;
  assign wdone_valid = w_take && w_last;
  assign wdone_entry = head.entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
      beat_count  <= '0;
    end else begin
      if (aw_take) begin
        queue_tail <= queue_tail + 1'b1;
      end
      if (wdone_valid) begin
        queue_head <= queue_head + 1'b1;
        beat_count <= '0;
      end else if (w_take) begin
        beat_count <= beat_count + 1'b1;
      end
      queue_count <= queue_count_next;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      queue[queue_tail] <= '{
          entry: aw_entry,
          err: aw_resp != AXI_RESP_OKAY,
          half: s_axi_awaddr[5],
          len: s_axi_awlen
      };
    end
  end

endmodule
