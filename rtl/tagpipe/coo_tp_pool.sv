// Eviction pool check of T3 and the round-robin turn among operations refused for the pool.
module coo_tp_pool
  import coo_pkg::*;
  import coo_tp_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // T3 check
    input  logic                   check_valid,
    input  op_src_t                check_src,
    input  logic    [TAG_ID_W-1:0] check_tag,
    input  logic    [WB_CNT_W-1:0] check_need,
    input  logic    [WB_CNT_W-1:0] pool_avail,
    input  logic    [WB_CNT_W-1:0] later_claims,  // T4, still to be allocated
    output logic                   refuse,
    // T4 resolution
    input  logic                   res_valid,
    input  op_src_t                res_src,
    input  logic    [TAG_ID_W-1:0] res_tag,
    input  logic                   res_pool,      // replayed for the pool
    input  logic                   res_lock,      // replayed by the compaction lock
    // Turn
    output logic                   turn_valid,
    output op_src_t                turn_src,
    output logic    [TAG_ID_W-1:0] turn_tag,
    output logic                   turn_expire,   // the turn ends without a grant
    output logic    [POOL_IDS-1:0] waiters
);

  localparam int unsigned TURN_LIMIT = 64;  // cycles a turn lasts with the pool full
  localparam int unsigned TURN_COUNT_W = $clog2(TURN_LIMIT);

  // WAITERS
  logic [ POOL_IDS-1:0] waiting_q;
  logic [ POOL_IDS-1:0] waiting_next;
  logic                 turn_valid_q;
  logic [POOL_ID_W-1:0] turn_q;
  logic [ POOL_IDS-1:0] turn_oh_q;
  logic [POOL_ID_W-1:0] res_id;
  logic [POOL_ID_W-1:0] check_id;
  logic                 res_holder;
  logic                 holder_waits;
  logic                 turn_live;

  assign res_id = pool_id(res_src, res_tag);
  assign check_id = pool_id(check_src, check_tag);
  assign res_holder = turn_live && turn_q == res_id;

  // The turn is released a cycle after the holder's bit clears, to keep the resolution off the
  // rotation mask. In that cycle the turn is not shown and serves nobody.
  assign holder_waits = |(waiting_q & turn_oh_q);
  assign turn_live = turn_valid_q && holder_waits;

  // TURN LIMIT
  // A turn ends after TURN_LIMIT cycles with the pool full even if its holder was not granted,
  // for example while the holder's set is locked for one compaction after another. The holder
  // keeps its place in the rotation, and the others get a bound in cycles.
  logic [TURN_COUNT_W-1:0] turn_count_q;
  logic                    pool_full;

  assign pool_full   = pool_avail >= WB_CNT_W'(WB_POOL);
  assign turn_expire = turn_live && pool_full && turn_count_q == TURN_COUNT_W'(TURN_LIMIT - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn_count_q <= '0;
    end else if (!turn_live || turn_expire) begin
      turn_count_q <= '0;
    end else if (pool_full) begin
      turn_count_q <= turn_count_q + 1'b1;
    end
  end

  // A holder replayed by the lock of its set keeps its turn, because the lock ends within its
  // own bound and needs nothing from the pool. Any other resolution takes the op out.
  always_comb begin
    waiting_next = waiting_q;
    if (res_valid && res_src != SRC_INIT) begin
      waiting_next[res_id] = res_pool || (res_lock && res_holder);
    end
  end

  // ROUND ROBIN
  // The identities after the last holder are kept as a mask, so the pick needs no compare.
  logic [ POOL_IDS-1:0] after_q;
  logic [ POOL_IDS-1:0] ahead;
  logic [POOL_ID_W-1:0] pick;
  logic [ POOL_IDS-1:0] pick_oh;

  assign ahead = waiting_q & after_q;

  always_comb begin
    pick    = '0;
    pick_oh = '0;
    for (int id = POOL_IDS - 1; id >= 0; id--) begin
      if (waiting_q[id]) begin
        pick    = POOL_ID_W'(id);
        pick_oh = POOL_IDS'(1) << id;
      end
    end
    if (ahead != '0) begin
      for (int id = POOL_IDS - 1; id >= 0; id--) begin
        if (ahead[id]) begin
          pick    = POOL_ID_W'(id);
          pick_oh = POOL_IDS'(1) << id;
        end
      end
    end
  end

  // The pick is registered every cycle and taken a cycle later if its op still waits. After a
  // release it is taken only once it was formed from the new mask. A waiter that joined in the
  // last cycle may be passed over once, which the rotation makes up before it reaches the
  // same holder again.
  logic [POOL_ID_W-1:0] pick_q;
  logic [ POOL_IDS-1:0] pick_oh_q;
  logic                 stale_q;  // pick_q was formed from the mask before the release

  always_ff @(posedge clk) begin
    pick_q    <= pick;
    pick_oh_q <= pick_oh;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q    <= '0;
      turn_valid_q <= 1'b0;
      turn_q       <= '0;
      turn_oh_q    <= '0;
      after_q      <= '0;
      stale_q      <= 1'b1;
    end else begin
      waiting_q <= waiting_next;
      if ((turn_valid_q && !holder_waits) || turn_expire) begin
        turn_valid_q <= 1'b0;
        stale_q      <= 1'b1;
        for (int id = 0; id < POOL_IDS; id++) begin
          after_q[id] <= POOL_ID_W'(id) > turn_q;
        end
      end else if (!turn_valid_q && stale_q) begin
        stale_q <= 1'b0;
      end else if (!turn_valid_q && |(waiting_q & pick_oh_q)) begin
        turn_valid_q <= 1'b1;
        turn_q       <= pick_q;
        turn_oh_q    <= pick_oh_q;
      end
    end
  end

  // T3 CHECK
  logic                pool_over;  // older claims exceed the pool already
  logic [WB_CNT_W-1:0] pool_room;
  logic                pool_short;
  logic                not_turn;

  assign pool_over = later_claims > pool_avail;
  assign pool_room = pool_avail - later_claims;
  assign not_turn = waiting_q != '0 && !(turn_live && turn_q == check_id);
  assign pool_short = check_need != '0 && (pool_over || check_need > pool_room || not_turn);
  assign refuse = check_valid && pool_short;

  // TURN
  assign turn_valid = turn_live;
  assign turn_src = pool_src(turn_q);
  assign turn_tag = pool_tag(turn_q);
  assign waiters = waiting_q;

endmodule
