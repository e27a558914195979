// AXI handshake, burst length and occupancy checks of the request front end.
module coo_frontend_chk
  import coo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4 slave
    input logic [    S_ID_W-1:0] s_axi_awid,
    input logic [    ADDR_W-1:0] s_axi_awaddr,
    input logic [           7:0] s_axi_awlen,
    input logic [           2:0] s_axi_awsize,
    input logic [           1:0] s_axi_awburst,
    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic [AXI_DATA_W-1:0] s_axi_wdata,
    input logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input logic                  s_axi_wlast,
    input logic                  s_axi_wvalid,
    input logic                  s_axi_wready,
    input logic [    S_ID_W-1:0] s_axi_bid,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [    S_ID_W-1:0] s_axi_arid,
    input logic [    ADDR_W-1:0] s_axi_araddr,
    input logic [           7:0] s_axi_arlen,
    input logic [           2:0] s_axi_arsize,
    input logic [           1:0] s_axi_arburst,
    input logic                  s_axi_arvalid,
    input logic                  s_axi_arready,
    input logic [    S_ID_W-1:0] s_axi_rid,
    input logic [AXI_DATA_W-1:0] s_axi_rdata,
    input logic [           1:0] s_axi_rresp,
    input logic                  s_axi_rlast,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,

    // Internal state
    input logic                                       front_valid,
    input logic                                       front_ready,
    input op_t                                        front_op,
    input logic                                       issue_withdraw,
    input logic      [RT_ENTRIES-1:0]                 issue_grant,
    input logic                                       issue_open,
    input logic      [RT_ENTRIES-1:0]                 entry_valid,
    input logic      [RT_ENTRIES-1:0]                 low_free_oh,
    input logic      [RT_ENTRIES-1:0]                 high_free_oh,
    input logic                                       init_done,
    input logic      [    RT_IDX_W:0]                 w_queue_count,
    input logic                                       w_head_err,
    input logic                                       w_head_lined,
    input logic      [WBUF_IDX_W-1:0]                 w_head_line,
    input logic                                       wbuf_alloc,
    input logic      [RT_ENTRIES-1:0]                 pending,
    input logic      [RT_ENTRIES-1:0][RT_ENTRIES-1:0] line_dep,
    input logic      [RT_ENTRIES-1:0]                 line_block,
    input logic      [RT_ENTRIES-1:0][RT_ENTRIES-1:0] id_dep,
    input logic      [RT_ENTRIES-1:0]                 order_stay,
    input logic      [RT_ENTRIES-1:0]                 is_write,
    input logic      [RT_ENTRIES-1:0]                 full,
    input logic      [RT_ENTRIES-1:0]                 waiting,
    input logic      [RT_ENTRIES-1:0]                 entry_waiting,
    input logic                                       cq_avail,
    input logic      [WBUF_LINES-1:0]                 wbuf_busy,
    input logic                                       slot_avail,
    input logic      [   R_SLOTS-1:0]                 slot_used,
    input logic      [  R_SLOT_W-1:0]                 slot_head,
    input logic                                       r_load,
    input logic                                       slot_alloc,
    input logic                                       slot_alloc_fill,
    input logic      [  R_SLOT_W-1:0]                 slot_tail,
    input logic                                       byp_valid,
    input data_dst_t                                  byp_dst,
    input logic      [  TAG_ID_W-1:0]                 byp_idx,
    input logic                                       full_valid,
    input data_dst_t                                  full_dst,
    input logic      [  TAG_ID_W-1:0]                 full_idx,
    input logic      [CQ_ENTRIES-1:0]                 cq_busy,
    input logic                                       merge_valid,
    input logic                                       merge_ready,

    // Eviction pool turn
    input logic                      pool_turn_valid,
    input op_src_t                   pool_turn_src,
    input logic     [  TAG_ID_W-1:0] pool_turn_tag,
    input logic     [  WB_CNT_W-1:0] pool_avail,
    input logic                      lock_valid,
    input set_idx_t                  lock_set,
    input rsn_t     [RT_ENTRIES-1:0] retry_reason,
    input set_idx_t [RT_ENTRIES-1:0] retry_set,
    input logic     [RT_ENTRIES-1:0] retry_clear
);

  localparam int unsigned Ids = 2 ** S_ID_W;
  localparam int unsigned Outstanding = RT_ENTRIES + R_SLOTS;  // answered reads leave the table
  localparam int unsigned DepthW = $clog2(Outstanding + 1);
  localparam int unsigned Depth = 2 ** DepthW;
  localparam int unsigned RequestLimit = 64;
  localparam int unsigned HeldW = $clog2(RequestLimit) + 2;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // CHANNEL STABILITY
  a_ar_stable :
  assert property (s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid && $stable(
      {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
  ));

  a_aw_stable :
  assert property (s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid && $stable(
      {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
  ));

  a_w_stable :
  assert property (s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
      {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
  ));

  a_r_stable :
  assert property (s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  a_b_stable :
  assert property (s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  // BURST LENGTH PER ID
  // Same-ID reads return in order, so one length queue per ID is enough.
  logic [7:0] burst_len[Ids][Depth];
  logic [DepthW-1:0] len_head[Ids];
  logic [DepthW-1:0] len_tail[Ids];
  logic [7:0] r_beat;
  logic in_burst;
  logic [S_ID_W-1:0] burst_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < Ids; i++) begin
        len_head[i] <= '0;
        len_tail[i] <= '0;
      end
      r_beat   <= '0;
      in_burst <= 1'b0;
      burst_id <= '0;
    end else begin
      if (s_axi_arvalid && s_axi_arready) begin
        burst_len[s_axi_arid][len_tail[s_axi_arid]] <= s_axi_arlen;
        len_tail[s_axi_arid] <= len_tail[s_axi_arid] + 1'b1;
      end
      if (s_axi_rvalid && s_axi_rready) begin
        if (s_axi_rlast) begin
          len_head[s_axi_rid] <= len_head[s_axi_rid] + 1'b1;
          r_beat <= '0;
          in_burst <= 1'b0;
        end else begin
          r_beat   <= r_beat + 1'b1;
          in_burst <= 1'b1;
          burst_id <= s_axi_rid;
        end
      end
    end
  end

  a_r_requested :
  assert property (s_axi_rvalid |-> len_head[s_axi_rid] != len_tail[s_axi_rid]);

  a_len_queue_room :
  assert property (s_axi_arvalid && s_axi_arready
      |-> len_tail[s_axi_arid] - len_head[s_axi_arid] < DepthW'(Outstanding));

  a_rlast :
  assert property (s_axi_rvalid |->
      s_axi_rlast == (r_beat == burst_len[s_axi_rid][len_head[s_axi_rid]]));

  a_r_no_interleave :
  assert property (s_axi_rvalid && in_burst |-> s_axi_rid == burst_id);

  // R SLOT CONTENTS
  logic [R_SLOTS-1:0] slot_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_written <= '0;
    end else begin
      for (int s = 0; s < R_SLOTS; s++) begin
        if (slot_alloc && slot_tail == R_SLOT_W'(s)) begin
          slot_written[s] <= slot_alloc_fill;
        end else if ((byp_valid && byp_dst == DST_R && R_SLOT_W'(byp_idx) == R_SLOT_W'(s))
            || (full_valid && full_dst == DST_R && R_SLOT_W'(full_idx) == R_SLOT_W'(s))) begin
          slot_written[s] <= 1'b1;
        end
      end
    end
  end

  a_two_line_writes :
  assert property (byp_valid && full_valid && byp_dst == DST_R && full_dst == DST_R
      |-> byp_idx != full_idx);

  // R OUTPUT REGISTER
  logic [R_SLOTS-1:0] slot_arrival;

  for (genvar s = 0; s < R_SLOTS; s++) begin : gen_arrival
    assign slot_arrival[s] = (byp_valid && byp_dst == DST_R && R_SLOT_W'(byp_idx) == R_SLOT_W'(s))
        || (full_valid && full_dst == DST_R && R_SLOT_W'(full_idx) == R_SLOT_W'(s));
  end

  a_r_slot_filled :
  assert property (r_load && slot_used[slot_head]
      |-> slot_written[slot_head] || slot_arrival[slot_head]);

  // Only an answer or error response allocated into an empty ring is loaded without a used slot.
  a_r_answer_pass :
  assert property (r_load && !slot_used[slot_head]
      |-> slot_alloc && slot_alloc_fill && slot_tail == slot_head);

  a_r_no_bubble :
  assert property (s_axi_rvalid && s_axi_rready && !s_axi_rlast |=> s_axi_rvalid);

  // OCCUPANCY
  logic [R_SLOT_W:0] slot_count;

  assign slot_count = (R_SLOT_W + 1)'($countones(slot_used));

  // Used slots run from the head to the tail.
  a_slot_ring :
  assert property (slot_count[R_SLOT_W-1:0] == slot_tail - slot_head);

  a_slot_avail :
  assert property (slot_avail == (slot_count != (R_SLOT_W + 1)'(R_SLOTS)));

  // The free tail slot is loaded every cycle, so it must really be free.
  a_tail_free :
  assert property (slot_avail |-> !slot_used[slot_tail]);

  a_slot_overflow :
  assert property (slot_alloc |-> slot_count < (R_SLOT_W + 1)'(R_SLOTS));

  a_table_room_ar :
  assert property (s_axi_arready |-> !(&entry_valid));

  a_table_room_aw :
  assert property (s_axi_awready |-> $countones(~entry_valid) >= 2);

  // Every write that owes W beats has its place in the W order queue.
  a_w_queue_room :
  assert property (s_axi_awvalid && s_axi_awready |-> w_queue_count < (RT_IDX_W + 1)'(RT_ENTRIES));

  // WREADY is high only with a line for the head, one it holds or a free one that it takes with
  // its first beat. Error bursts sink their beats without a line.
  a_w_line :
  assert property (s_axi_wready |-> w_queue_count != '0
      && (w_head_err || w_head_lined || !wbuf_busy[w_head_line]));

  a_w_alloc_free :
  assert property (wbuf_alloc |-> s_axi_wvalid && s_axi_wready && !w_head_err && !w_head_lined
      && !wbuf_busy[w_head_line]);

  a_cq_bound :
  assert property ($countones(cq_busy) <= CQ_ENTRIES);

  // REQUESTS HELD
  logic [HeldW-1:0] held;
  logic [1:0] taken;
  logic [1:0] answered;

  assign taken = 2'(s_axi_arvalid && s_axi_arready) + 2'(s_axi_awvalid && s_axi_awready);
  assign answered = 2'(s_axi_rvalid && s_axi_rready && s_axi_rlast)
      + 2'(s_axi_bvalid && s_axi_bready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + HeldW'(taken) - HeldW'(answered);
    end
  end

  a_request_limit :
  assert property (held <= HeldW'(RequestLimit));

  // READY REGISTERS
  // The registered readies must equal the room of their own cycle, or a handshake cycle is lost.
  logic init_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_seen <= 1'b0;
    end else begin
      init_seen <= init_done;
    end
  end

  // OFFER ORDER
  // Offers are dated by the cycle their VALID rose. An offer that was not taken still waits in the
  // next cycle, and of two offers of one cycle the AR counts as first.
  logic [31:0] cycle;
  logic        ar_waited;
  logic        aw_waited;
  logic [31:0] ar_rose;
  logic [31:0] aw_rose;
  logic [31:0] ar_date;
  logic [31:0] aw_date;
  logic        aw_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle     <= '0;
      ar_waited <= 1'b0;
      aw_waited <= 1'b0;
    end else begin
      cycle     <= cycle + 1'b1;
      ar_waited <= s_axi_arvalid && !s_axi_arready;
      aw_waited <= s_axi_awvalid && !s_axi_awready;
      ar_rose   <= ar_date;
      aw_rose   <= aw_date;
    end
  end

  assign ar_date  = ar_waited ? ar_rose : cycle;
  assign aw_date  = aw_waited ? aw_rose : cycle;
  assign aw_ahead = aw_waited && !(ar_waited && ar_rose <= aw_rose);

  // An AR and an AW taken in one cycle are ordered read first.
  a_ar_order :
  assert property (s_axi_arvalid && s_axi_arready |-> !(s_axi_awvalid && aw_date < ar_date));

  a_aw_order :
  assert property (s_axi_awvalid && s_axi_awready
      |-> !(s_axi_arvalid && !s_axi_arready && ar_date <= aw_date));

  a_ar_ready :
  assert property (s_axi_arready == (init_seen && |low_free_oh && held < HeldW'(RequestLimit)
      && !aw_ahead));

  a_aw_ready :
  assert property (s_axi_awready == (init_seen && low_free_oh != high_free_oh
      && held < HeldW'(RequestLimit - 1)));

  a_w_ready :
  assert property (s_axi_wready == (init_seen && w_queue_count != '0
      && (w_head_err || w_head_lined || !(&wbuf_busy))));

  // ISSUE
  a_one_issue :
  assert property ($onehot0(issue_grant & {RT_ENTRIES{issue_open}}));

  a_issue_hold :
  assert property (front_valid && !front_ready && !issue_withdraw |=> front_valid && $stable(
      front_op
  ));

  a_withdraw_read :
  assert property (issue_withdraw |-> front_valid && front_op.kind == OP_READ);

  a_cq_credit :
  assert property (issue_open && |(issue_grant & is_write & ~full) |-> cq_avail);

  a_waiting_flag :
  assert property (waiting == entry_waiting);

  // REGISTERED SELECTION TERMS
  logic [RT_ENTRIES-1:0] line_block_live;
  logic [RT_ENTRIES-1:0] read_out_of_order;

  always_comb begin
    for (int i = 0; i < RT_ENTRIES; i++) begin
      line_block_live[i] = |(line_dep[i] & pending);
      read_out_of_order[i] = issue_open && issue_grant[i] && !is_write[i]
          && |(id_dep[i] & order_stay);
    end
  end

  a_free_pick :
  assert property (|low_free_oh |-> $onehot(
      low_free_oh
  ) && $onehot(
      high_free_oh
  ) && !(|((low_free_oh | high_free_oh) & entry_valid)));

  // A read is never issued while an older read of its ID waits for issue or for its answer.
  a_read_order :
  assert property (!(|read_out_of_order));

  // The registered line block may end one cycle late but never early.
  a_line_block :
  assert property (!(|(line_block_live & ~line_block & entry_valid)));

  a_merge_taken :
  assert property (merge_valid |-> merge_ready);

  // POOL TURN
  // An entry that holds the pool turn must retry once the pool is back. Only the compaction lock
  // may hold it, because the lock ends by itself. Anything else that needs the pool, such as the
  // engine behind a set reservation, waits for this turn.
  logic [RT_ENTRIES-1:0] pool_holder_held;

  always_comb begin
    for (int i = 0; i < RT_ENTRIES; i++) begin
      pool_holder_held[i] = entry_waiting[i] && retry_reason[i] == RSN_WB_POOL && pool_turn_valid
          && pool_turn_src == SRC_FRONT && pool_turn_tag == TAG_ID_W'(i)
          && pool_avail >= WB_CNT_W'(WB_POOL) && !(lock_valid && lock_set == retry_set[i])
          && !retry_clear[i];
    end
  end

  a_pool_holder_retries :
  assert property (!(|pool_holder_held));

endmodule

bind coo_frontend coo_frontend_chk u_frontend_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axi_awid     (s_axi_awid),
    .s_axi_awaddr   (s_axi_awaddr),
    .s_axi_awlen    (s_axi_awlen),
    .s_axi_awsize   (s_axi_awsize),
    .s_axi_awburst  (s_axi_awburst),
    .s_axi_awvalid  (s_axi_awvalid),
    .s_axi_awready  (s_axi_awready),
    .s_axi_wdata    (s_axi_wdata),
    .s_axi_wstrb    (s_axi_wstrb),
    .s_axi_wlast    (s_axi_wlast),
    .s_axi_wvalid   (s_axi_wvalid),
    .s_axi_wready   (s_axi_wready),
    .s_axi_bid      (s_axi_bid),
    .s_axi_bresp    (s_axi_bresp),
    .s_axi_bvalid   (s_axi_bvalid),
    .s_axi_bready   (s_axi_bready),
    .s_axi_arid     (s_axi_arid),
    .s_axi_araddr   (s_axi_araddr),
    .s_axi_arlen    (s_axi_arlen),
    .s_axi_arsize   (s_axi_arsize),
    .s_axi_arburst  (s_axi_arburst),
    .s_axi_arvalid  (s_axi_arvalid),
    .s_axi_arready  (s_axi_arready),
    .s_axi_rid      (s_axi_rid),
    .s_axi_rdata    (s_axi_rdata),
    .s_axi_rresp    (s_axi_rresp),
    .s_axi_rlast    (s_axi_rlast),
    .s_axi_rvalid   (s_axi_rvalid),
    .s_axi_rready   (s_axi_rready),
    .front_valid    (front_op.valid),
    .front_ready    (front_op.ready),
    .front_op       (front_op.op),
    .issue_withdraw (u_table.issue_withdraw),
    .issue_grant    (u_table.issue_grant),
    .issue_open     (u_table.issue_open),
    .entry_valid    (u_table.entry_valid),
    .low_free_oh    (u_table.low_free_oh),
    .high_free_oh   (u_table.high_free_oh),
    .init_done      (status.init_done),
    .w_queue_count  (u_intake.queue_count),
    .w_head_err     (u_intake.head.err),
    .w_head_lined   (u_intake.head_lined),
    .w_head_line    (u_intake.head_line),
    .wbuf_alloc     (u_intake.line_alloc),
    .pending        (u_table.pending),
    .line_dep       (u_table.u_deps.line_dep),
    .line_block     (u_table.line_block),
    .id_dep         (u_table.u_deps.id_dep),
    .order_stay     (u_table.u_deps.order_stay),
    .is_write       (u_table.is_write),
    .full           (u_table.full),
    .waiting        (u_table.waiting),
    .entry_waiting  (u_table.entry_waiting),
    .cq_avail       (cq_avail),
    .wbuf_busy      (u_wbuf.busy),
    .slot_avail     (slot_avail),
    .slot_used      (u_rret.used),
    .slot_head      (u_rret.head),
    .r_load         (u_rret.load),
    .slot_alloc     (slot_alloc),
    .slot_alloc_fill(slot_alloc_fill),
    .slot_tail      (slot_tail),
    .byp_valid      (byp_line.valid),
    .byp_dst        (byp_line.line.dst),
    .byp_idx        (byp_line.line.dst_idx),
    .full_valid     (full_line.valid),
    .full_dst       (full_line.line.dst),
    .full_idx       (full_line.line.dst_idx),
    .cq_busy        (u_commit.busy),
    .merge_valid    (merge_req.valid),
    .merge_ready    (merge_req.ready),
    .pool_turn_valid(status.pool_turn_valid),
    .pool_turn_src  (status.pool_turn_src),
    .pool_turn_tag  (status.pool_turn_tag),
    .pool_avail     (status.pool_avail),
    .lock_valid     (status.lock_valid),
    .lock_set       (status.lock_set),
    .retry_reason   (u_table.reason),
    .retry_set      (u_table.entry_set),
    .retry_clear    (u_table.retry_clear_next[coo_pkg::RT_ENTRIES-1:0])
);
