// Hand-off, operation and reservation rules of the compaction engine.
module coo_compactor_chk
  import coo_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 idle,
    input logic                 handoff_valid,
    input op_kind_t             handoff_kind,
    input logic                 op_valid,
    input logic                 op_ready,
    input op_t                  op,
    input logic                 result_valid,
    input op_src_t              result_src,
    input op_kind_t             result_kind,
    input logic                 engine_busy,
    input logic                 pool_wait,
    input logic                 resv_valid,
    input set_idx_t             resv_set,
    input logic                 lock_valid,
    input set_idx_t             lock_set,
    input logic     [BANKS-1:0] bg_valid,
    input logic     [BANKS-1:0] bg_force,
    input logic     [BANKS-1:0] bg_grant,
    input set_idx_t             bg_set,
    input logic                 done,
    input logic                 stall
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic in_flight;
  op_kind_t in_flight_kind;
  logic own_result;

  function automatic logic placeable(op_kind_t kind);
    return kind == OP_WRITE || kind == OP_COMMIT || kind == OP_INSTALL;
  endfunction

  // OPERATION IN FLIGHT
  assign own_result = in_flight && result_valid && result_kind == in_flight_kind
      && (in_flight_kind inside {OP_PLACE, OP_CCOMMIT} || result_src == SRC_ENGINE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 1'b0;
      in_flight_kind <= OP_EVICT;
    end else if (op_valid && op_ready) begin
      in_flight <= 1'b1;
      in_flight_kind <= op.kind;
    end else if (own_result) begin
      in_flight <= 1'b0;
    end
  end

  // HAND-OFF
  a_handoff_idle :
  assert property (handoff_valid |-> idle)
  else $error("hand-off while the engine holds an operation");

  a_handoff_kind :
  assert property (handoff_valid |-> placeable(handoff_kind))
  else $error("hand-off of operation kind %0d", handoff_kind);

  // OPERATIONS
  a_op_stable :
  assert property (op_valid && !op_ready |=> op_valid && $stable(op))
  else $error("engine operation dropped or changed before ready");

  a_op_busy :
  assert property (op_valid |-> !idle)
  else $error("engine operation while idle");

  a_op_one :
  assert property (op_valid |-> !in_flight)
  else $error("engine operation while another awaits its resolution");

  a_op_kind :
  assert property (op_valid |-> op.kind inside {OP_EVICT, OP_PLACE, OP_LOCK, OP_CCOMMIT})
  else $error("engine operation of kind %0d", op.kind);

  a_lock_fields :
  assert property (op_valid && op.kind == OP_LOCK |-> op.src == SRC_ENGINE && addr_set(
      op.addr
  ) == resv_set && !lock_valid)
  else $error("LOCK with a wrong source or set, or while a lock is held");

  a_commit_fields :
  assert property (op_valid && op.kind == OP_CCOMMIT |-> placeable(
      op.orig_kind
  ) && op.src != SRC_ENGINE && addr_set(
      op.addr
  ) == lock_set && lock_valid)
  else $error("CCOMMIT with a wrong original kind, source or set, or outside the lock");

  a_evict_fields :
  assert property (op_valid && op.kind == OP_EVICT |-> op.src == SRC_ENGINE && addr_set(
      op.addr
  ) == resv_set)
  else $error("eviction with a wrong source or outside the reserved set");

  a_place_fields :
  assert property (op_valid && op.kind == OP_PLACE |-> placeable(
      op.orig_kind
  ) && op.src != SRC_ENGINE && addr_set(
      op.addr
  ) == resv_set)
  else $error("placement with a wrong original kind, source or set");

  // STATUS
  a_busy :
  assert property (engine_busy == !idle && resv_valid == !idle)
  else $error("busy or reservation out of step with the engine state");

  a_pool_wait :
  assert property (pool_wait |-> !idle)
  else $error("pool claim held while idle");

  // LOCK
  a_lock_busy :
  assert property (lock_valid |-> !idle && lock_set == resv_set)
  else $error("lock held while idle or on another set than the reservation");

  a_lock_stable :
  assert property (lock_valid && $past(lock_valid) |-> $stable(lock_set))
  else $error("locked set changed during a lock");

  a_done_pulse :
  assert property (done |-> !lock_valid && $past(lock_valid) && !$past(done))
  else $error("compaction done outside the end of a lock");

  a_stall_locked :
  assert property (stall |-> lock_valid)
  else $error("compaction stall outside a lock");

  // BACKGROUND PORT
  a_bg_locked :
  assert property (|bg_valid |-> lock_valid && bg_set == lock_set)
  else $error("background access outside the lock or to another set");

  a_bg_force :
  assert property ((bg_force & ~bg_valid) == '0)
  else $error("forced grant without a request");

  a_bg_forced_grant :
  assert property ((bg_force & ~bg_grant) == '0)
  else $error("forced background request not granted");

endmodule

bind coo_compactor coo_compactor_chk u_compactor_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .idle         (engine.idle),
    .handoff_valid(engine.handoff_valid),
    .handoff_kind (engine.handoff_op.kind),
    .op_valid     (engine_op.valid),
    .op_ready     (engine_op.ready),
    .op           (engine_op.op),
    .result_valid (res.res.valid),
    .result_src   (res.res.src),
    .result_kind  (res.res.kind),
    .engine_busy  (status_out.engine_busy),
    .pool_wait    (status_out.engine_pool_wait),
    .resv_valid   (status_out.resv_valid),
    .resv_set     (status_out.resv_set),
    .lock_valid   (status_out.lock_valid),
    .lock_set     (status_out.lock_set),
    .bg_valid     (bg.valid),
    .bg_force     (bg.force_grant),
    .bg_grant     (bg.grant),
    .bg_set       (bg.set),
    .done         (compaction_done),
    .stall        (compaction_stall)
);
