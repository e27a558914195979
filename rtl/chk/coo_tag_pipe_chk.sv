// Set invariant, handshakes, resolutions and allocations of the tag pipeline.
module coo_tag_pipe_chk
  import coo_pkg::*;
  import coo_tp_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic      [           4:0] src_valid,
    input logic      [           4:0] src_ready,
    input logic                       t1_valid,
    input op_kind_t                   t1_kind,
    input logic                       t2_valid,
    input op_kind_t                   t2_kind,
    input logic                       t3_valid,
    input op_kind_t                   t3_kind,
    input logic                       t4_valid,
    input op_kind_t                   t4_kind,
    input logic                       wr_en,
    input set_tags_t                  wr_tags,
    input free_map_t                  wr_free,
    input logic                       res_valid,
    input logic                       fg_valid,
    input logic                       fg_stall,
    input fg_req_t                    fg_req,
    input logic                       mshr_alloc_valid,
    input logic                       mshr_alloc_new,
    input logic      [MSHR_IDX_W-1:0] mshr_alloc_idx,
    input logic      [     MSHRS-1:0] mshr_free_vec,
    input logic                       maint_write,
    input logic      [     WAY_W-1:0] maint_way,
    input logic                       maint_flush,
    input logic                       wb_alloc_valid,
    input logic      [  WB_IDX_W-1:0] wb_free_idx,
    input logic                       pool_grant,
    input logic      [ POOL_ID_W-1:0] pool_grant_id,
    input logic      [  POOL_IDS-1:0] pool_waiters,
    input logic                       pool_turn_valid,
    input logic      [ POOL_ID_W-1:0] pool_turn_id,
    input logic                       pool_turn_expire,
    input logic      [  WB_CNT_W-1:0] pool_avail
);

  localparam int unsigned CountW = 8;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [CountW-1:0] used_count;
  logic [CountW-1:0] free_count;
  logic              overlap;
  logic              valid_free;
  logic              wraps;
  logic [CountW-1:0] in_flight;
  logic [CountW-1:0] outstanding;
  logic [ MSHRS-1:0] mshr_pending;

  // SET INVARIANT
  always_comb begin
    free_map_t taken;
    taken      = '0;
    used_count = '0;
    overlap    = 1'b0;
    valid_free = 1'b0;
    wraps      = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      for (int sub = 0; sub < SB_LINES; sub++) begin
        logic [SEG_IDX_W-1:0] start;
        logic [SIZE_W-1:0] size;
        start = wr_tags[way].lines[sub].start;
        size  = wr_tags[way].lines[sub].size;
        if (wr_tags[way].lines[sub].valid) begin
          used_count += CountW'(size);
          if (int'(start) + int'(size) > SEGS) begin
            wraps = 1'b1;
          end
          for (int seg = 0; seg < SEGS; seg++) begin
            if (seg >= int'(start) && seg < int'(start) + int'(size)) begin
              overlap |= taken[seg];
              valid_free |= wr_free[seg];
              taken[seg] = 1'b1;
            end
          end
        end
      end
    end
    free_count = CountW'($countones(wr_free));
  end

  a_set_count :
  assert property (wr_en |-> used_count + free_count == CountW'(SEGS))
  else $error("set written with %0d used and %0d free segments", used_count, free_count);

  a_set_overlap :
  assert property (wr_en |-> !overlap)
  else $error("set written with a segment in two lines");

  a_set_valid_free :
  assert property (wr_en |-> !valid_free)
  else $error("set written with a valid line segment marked free");

  a_set_wrap :
  assert property (wr_en |-> !wraps)
  else $error("set written with a run past the last segment");

  // SOURCE HANDSHAKE
  a_ready_needs_valid :
  assert property ((src_ready & ~src_valid) == '0)
  else $error("op taken from a source without valid");

  a_one_grant :
  assert property ($onehot0(src_ready))
  else $error("two sources granted in one cycle");

  // ONE RESOLUTION PER OP
  always_comb begin
    in_flight = '0;
    in_flight += CountW'(t1_valid && t1_kind != OP_INIT);
    in_flight += CountW'(t2_valid && t2_kind != OP_INIT);
    in_flight += CountW'(t3_valid && t3_kind != OP_INIT);
    in_flight += CountW'(t4_valid && t4_kind != OP_INIT);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + CountW'(|src_ready) - CountW'(res_valid);
    end
  end

  a_resolutions :
  assert property (outstanding == in_flight)
  else $error("%0d ops accepted and unresolved, %0d in the pipeline", outstanding, in_flight);

  // FOREGROUND HOLD
  // A victim read or pass-through write names the lowest free write-back entry of the cycle it
  // completes in, and a B response can free a lower one while it is stalled. Its index is
  // therefore held only to that rule, and every other field stays.
  fg_req_t fg_held_fields;

  always_comb begin
    fg_held_fields = fg_req;
    if (fg_req.dst == DST_WB) begin
      fg_held_fields.dst_idx = '0;
    end
  end

  a_fg_held :
  assert property (fg_valid && fg_stall |=> fg_valid && $stable(fg_held_fields))
  else $error("foreground access changed while it was held");

  a_fg_wb_entry :
  assert property (fg_valid && !fg_stall && fg_req.dst == DST_WB
      |-> wb_alloc_valid && fg_req.dst_idx == TAG_ID_W'(wb_free_idx))
  else $error("write-back access names entry %0d while entry %0d is allocated", fg_req.dst_idx,
              wb_free_idx);

  // MSHR ALLOCATION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mshr_pending <= '0;
    end else begin
      mshr_pending <= mshr_pending & mshr_free_vec;
      if (mshr_alloc_valid && mshr_alloc_new) begin
        mshr_pending[mshr_alloc_idx] <= 1'b1;
      end
    end
  end

  a_mshr_free :
  assert property (mshr_alloc_valid && mshr_alloc_new |-> mshr_free_vec[mshr_alloc_idx])
  else $error("MSHR %0d allocated while not free", mshr_alloc_idx);

  a_mshr_once :
  assert property (mshr_alloc_valid && mshr_alloc_new |-> !mshr_pending[mshr_alloc_idx])
  else $error("MSHR %0d allocated twice", mshr_alloc_idx);

  // CLEAN, FLUSH AND PASS-THROUGH
  logic maint_left_dirty;
  logic maint_left_valid;

  always_comb begin
    maint_left_dirty = 1'b0;
    maint_left_valid = 1'b0;
    for (int sub = 0; sub < SB_LINES; sub++) begin
      maint_left_dirty |= wr_tags[maint_way].lines[sub].valid && wr_tags[maint_way].lines[sub].dirty;
      maint_left_valid |= wr_tags[maint_way].lines[sub].valid;
    end
  end

  a_maint_clean :
  assert property (maint_write |-> !maint_left_dirty)
  else $error("clean or flush of way %0d left a dirty line", maint_way);

  a_maint_flush :
  assert property (maint_write && maint_flush |-> !maint_left_valid)
  else $error("flush of way %0d left a valid line", maint_way);

  a_pass_fields :
  assert property (fg_valid && fg_req.pass |-> fg_req.write && fg_req.dst == DST_WB)
  else $error("pass-through access without write or DST_WB");

  a_pass_alloc :
  assert property (fg_valid && fg_req.pass && !fg_stall |-> wb_alloc_valid)
  else $error("pass-through access without a write-back allocation");

  // EVICTION POOL ORDER
  // While an op waits for the pool, only the holder of the turn takes pool entries, and an
  // op waits through at most one grant to each other identity. A turn lasts at most TurnLimit
  // cycles with the pool full, and the next turn starts at most TurnGap cycles after it, so an
  // op waits at most PoolCycles cycles with the pool full. A holder whose turn ended without its
  // grant starts both counts again.
  localparam int unsigned PoolBound = POOL_IDS - 1;
  localparam int unsigned TurnLimit = 64;
  localparam int unsigned TurnGap = 4;
  localparam int unsigned PoolCycles = (POOL_IDS + 1) * (TurnLimit + TurnGap);
  localparam int unsigned CycleW = 16;

  logic [ POOL_IDS-1:0][POOL_ID_W-1:0] others_granted;
  logic [ POOL_IDS-1:0]                pool_over_bound;
  logic [ POOL_IDS-1:0][   CycleW-1:0] full_cycles;
  logic [ POOL_IDS-1:0]                pool_over_cycles;
  logic [   CycleW-1:0]                turn_cycles;
  logic                                pool_full;
  logic                                expired;  // the turn holder's turn ended without a grant
  logic [POOL_ID_W-1:0]                expired_id;

  assign pool_full = pool_avail >= WB_CNT_W'(WB_POOL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expired    <= 1'b0;
      expired_id <= '0;
    end else begin
      expired    <= pool_turn_expire;
      expired_id <= pool_turn_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_cycles <= '0;
    end else begin
      for (int id = 0; id < POOL_IDS; id++) begin
        if (!pool_waiters[id] || (expired && expired_id == POOL_ID_W'(id))) begin
          full_cycles[id] <= '0;
        end else if (pool_full) begin
          full_cycles[id] <= full_cycles[id] + CycleW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !pool_turn_valid || pool_turn_expire) begin
      turn_cycles <= '0;
    end else if (pool_full) begin
      turn_cycles <= turn_cycles + CycleW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      others_granted <= '0;
    end else begin
      for (int id = 0; id < POOL_IDS; id++) begin
        if (!pool_waiters[id] || (expired && expired_id == POOL_ID_W'(id))) begin
          others_granted[id] <= '0;
        end else if (pool_grant && pool_grant_id != POOL_ID_W'(id)) begin
          others_granted[id] <= others_granted[id] + POOL_ID_W'(1);
        end
      end
    end
  end

  always_comb begin
    for (int id = 0; id < POOL_IDS; id++) begin
      pool_over_bound[id]  = others_granted[id] > POOL_ID_W'(PoolBound);
      pool_over_cycles[id] = full_cycles[id] > CycleW'(PoolCycles);
    end
  end

  a_pool_turn :
  assert property (pool_grant && pool_waiters != '0 |-> pool_turn_valid
      && pool_turn_id == pool_grant_id)
  else $error("pool granted out of turn");

  a_pool_turn_waits :
  assert property (pool_turn_valid |-> pool_waiters[pool_turn_id])
  else $error("pool turn held by an op that does not wait");

  a_pool_bound :
  assert property (pool_over_bound == '0)
  else $error("pool waiter passed over more than %0d times", PoolBound);

  a_pool_turn_cycles :
  assert property (turn_cycles < CycleW'(TurnLimit))
  else $error("pool turn kept for more than %0d cycles with the pool full", TurnLimit);

  a_pool_wait_cycles :
  assert property (pool_over_cycles == '0)
  else $error("pool waiter waited more than %0d cycles with the pool full", PoolCycles);

endmodule

bind coo_tag_pipe coo_tag_pipe_chk u_tag_pipe_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .src_valid       (src_valid),
    .src_ready       (src_ready),
    .t1_valid        (t1.valid),
    .t1_kind         (t1.op.kind),
    .t2_valid        (t2.valid),
    .t2_kind         (t2.op.kind),
    .t3_valid        (t3_valid),
    .t3_kind         (t3_op.kind),
    .t4_valid        (t4_valid),
    .t4_kind         (t4_op.kind),
    .wr_en           (t4_done && t4_ret.changes),
    .wr_tags         (t4_final.tags),
    .wr_free         (t4_final.free),
    .res_valid       (res.res.valid),
    .fg_valid        (fg.valid),
    .fg_stall        (fg.stall),
    .fg_req          (fg.req),
    .mshr_alloc_valid(mshr.alloc_valid),
    .mshr_alloc_new  (mshr.alloc_new),
    .mshr_alloc_idx  (mshr.alloc_idx),
    .mshr_free_vec   (mshr.free_vec),
    .maint_write     (t4_done && t4_ret.changes && t4_op.kind == OP_MAINT),
    .maint_way       (t4_op.way),
    .maint_flush     (t4_op.flush),
    .wb_alloc_valid  (wb.alloc_valid),
    .wb_free_idx     (wb.free_idx),
    .pool_grant      (advance && t3_valid && t3_retire.pool_need != '0),
    .pool_grant_id   (coo_tp_pkg::pool_id(t3_op.src, t3_op.tag_id)),
    .pool_waiters    (pool_waiters),
    .pool_turn_valid (status_out.pool_turn_valid),
    .pool_turn_id    (coo_tp_pkg::pool_id(status_out.pool_turn_src, status_out.pool_turn_tag)),
    .pool_turn_expire(pool_turn_expire),
    .pool_avail      (status.pool_avail)
);
