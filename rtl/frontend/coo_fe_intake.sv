// AXI4 slave intake with the burst check and the W beat order queue.
module coo_fe_intake
  import coo_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // AR and AW channels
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

    // Resources
    input logic                  table_one_free_next,
    input logic                  table_two_free_next,
    input logic [  RT_IDX_W-1:0] aw_entry,
    input logic                  wbuf_avail_next,
    input logic [WBUF_IDX_W-1:0] wbuf_free_next,

    // Answers on R and B
    input logic read_answer,
    input logic write_answer,

    // Accepted requests
    output logic                    ar_take,
    output logic       [S_ID_W-1:0] ar_id,
    output line_addr_t              ar_line,
    output logic                    ar_half,
    output logic       [       7:0] ar_len,
    output logic                    ar_err,
    output logic                    aw_take,
    output logic       [S_ID_W-1:0] aw_id,
    output line_addr_t              aw_line,
    output logic                    aw_err,

    // W beats
    output logic                  line_alloc,
    output logic [  RT_IDX_W-1:0] line_entry,
    output logic                  beat_valid,
    output logic [WBUF_IDX_W-1:0] beat_line,
    output logic                  beat_half,
    output logic                  beat_last,
    output logic [AXI_DATA_W-1:0] beat_data,
    output logic [AXI_STRB_W-1:0] beat_strb,
    output logic                  wdone_valid,
    output logic [  RT_IDX_W-1:0] wdone_entry,
    output logic                  wdone_err
);

  // Every accepted write waits here until its last W beat, and writes take at most 63 requests.
  localparam int unsigned QueueDepth = RT_ENTRIES;
  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam logic [2:0] SizeLine = 3'd5;  // 32-byte beats
  localparam int unsigned RequestLimit = RT_ENTRIES;
  localparam int unsigned HeldW = $clog2(RequestLimit + 1);

  // BURST CHECK
  function automatic logic burst_ok(logic [OFFSET_W-1:0] addr, logic [7:0] len, logic [2:0] size,
                                    logic [1:0] burst);
    logic kind_ok;
    logic wide_ok;
    logic narrow_ok;

    kind_ok = burst == AXI_BURST_INCR || burst == AXI_BURST_WRAP;
    wide_ok = size == SizeLine && (len == 8'd0 || (len == 8'd1 && (burst == AXI_BURST_INCR
        ? !addr[5] : addr[4:0] == 5'd0)));
    narrow_ok = size < SizeLine && len == 8'd0;
    return kind_ok && (wide_ok || narrow_ok);
  endfunction

  // W ORDER QUEUE
  typedef struct packed {
    logic [RT_IDX_W-1:0] entry;
    logic                err;
    logic                half;
    logic [7:0]          len;
  } wq_entry_t;

  wq_entry_t [QueueDepth-1:0] queue;
  logic [QueueW-1:0] queue_head;
  logic [QueueW-1:0] queue_tail;
  logic [QueueW:0] queue_count;
  logic [QueueW:0] queue_count_next;
  logic queue_empty_next;
  logic [QueueW-1:0] head_index_next;
  wq_entry_t aw_fields;
  wq_entry_t head;  // copy of queue[queue_head]
  wq_entry_t head_next;
  logic [7:0] beat_count;
  logic w_take;
  logic w_last;

  assign queue_count_next = queue_count + (QueueW + 1)'(aw_take) - (QueueW + 1)'(wdone_valid);
  assign queue_empty_next = queue_count_next == '0;
  assign head_index_next = queue_head + QueueW'(wdone_valid);

  assign aw_fields = '{
      entry: aw_entry,
      err: aw_err,
      half: s_axi_awaddr[5],
      len: s_axi_awlen
  };

  // The head is kept in a register, so the W beat path starts at flip-flops and not at the
  // 64-entry queue. A write accepted into an empty queue goes straight to it.
  always_comb begin
    if (aw_take && queue_tail == head_index_next) begin
      head_next = aw_fields;
    end else if (wdone_valid) begin
      head_next = queue[queue_head+1'b1];
    end else begin
      head_next = head;
    end
  end

  // HEAD LINE
  // The head takes its W buffer line with its first beat. Until then head_line holds the lowest
  // line that is free in its cycle, which nothing else can take, because only the head allocates.
  logic                  head_lined;
  logic [WBUF_IDX_W-1:0] head_line;
  logic                  lined_next;

  assign line_alloc = w_take && !head.err && !head_lined;
  assign line_entry = head.entry;
  assign lined_next = !wdone_valid && (head_lined || line_alloc);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_lined <= 1'b0;
    end else begin
      head_lined <= lined_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!lined_next) head_line <= wbuf_free_next;
  end

  // REQUESTS HELD
  // A read leaves the table before its data reach R, so the table alone does not bound the
  // requests held. This count runs from the AR or AW handshake to the last R beat or the B.
  logic [HeldW-1:0] held;
  logic [HeldW-1:0] held_next;
  logic             one_room_next;
  logic             two_room_next;

  assign held_next = held + HeldW'(ar_take) + HeldW'(aw_take) - HeldW'(read_answer)
      - HeldW'(write_answer);

  // Writes need two places, like two table entries, so an AR of the same cycle has its own.
  assign one_room_next = held_next < HeldW'(RequestLimit);
  assign two_room_next = held_next < HeldW'(RequestLimit - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held_next;
    end
  end

  // OFFER ORDER
  // An offer that was not taken still waits in the next cycle, because VALID stays high until its
  // handshake. Of two offers that rose in one cycle the AR counts as first.
  logic ar_wait;
  logic aw_wait;
  logic ar_first;  // of the waiting AR and AW, the AR rose first
  logic ar_first_now;
  logic aw_ahead_next;

  assign ar_first_now  = ar_wait && aw_wait ? ar_first : !aw_wait;
  assign aw_ahead_next = s_axi_awvalid && !aw_take
      && !(s_axi_arvalid && !ar_take && ar_first_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_wait  <= 1'b0;
      aw_wait  <= 1'b0;
      ar_first <= 1'b0;
    end else begin
      ar_wait  <= s_axi_arvalid && !ar_take;
      aw_wait  <= s_axi_awvalid && !aw_take;
      ar_first <= ar_first_now;
    end
  end

  // HANDSHAKES
  // The ready outputs come straight from registers, loaded with the next cycle's table, W buffer,
  // queue, request room and offer order. They stay low until the cycle after init_done.
  // An AR waits behind an AW offered before it. AWREADY needs no such term, because room for a
  // write is always room for a read, so an AR offered first is taken with or before the AW.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axi_arready <= 1'b0;
      s_axi_awready <= 1'b0;
      s_axi_wready  <= 1'b0;
    end else begin
      s_axi_arready <= init_done && table_one_free_next && one_room_next && !aw_ahead_next;
      s_axi_awready <= init_done && table_two_free_next && two_room_next;
      s_axi_wready <= init_done && !queue_empty_next
          && (lined_next || head_next.err || wbuf_avail_next);
    end
  end

  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign ar_id = s_axi_arid;
  assign ar_line = s_axi_araddr[ADDR_W-1:OFFSET_W];
  assign ar_half = s_axi_araddr[5];
  assign ar_len = s_axi_arlen;
  assign ar_err = !burst_ok(s_axi_araddr[OFFSET_W-1:0], s_axi_arlen, s_axi_arsize, s_axi_arburst);

  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign aw_id = s_axi_awid;
  assign aw_line = s_axi_awaddr[ADDR_W-1:OFFSET_W];
  assign aw_err = !burst_ok(s_axi_awaddr[OFFSET_W-1:0], s_axi_awlen, s_axi_awsize, s_axi_awburst);

  // W BEATS
  assign w_take = s_axi_wvalid && s_axi_wready;
  assign w_last = beat_count == head.len;

  assign beat_valid = w_take && !head.err;
  assign beat_line = head_line;
  assign beat_half = head.half ^ beat_count[0];
  assign beat_last = w_last;
  assign beat_data = s_axi_wdata;
  assign beat_strb = s_axi_wstrb;
  assign wdone_valid = w_take && w_last;
  assign wdone_entry = head.entry;
  assign wdone_err = head.err;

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
    head <= head_next;
    if (aw_take) begin
      queue[queue_tail] <= aw_fields;
    end
  end

endmodule
