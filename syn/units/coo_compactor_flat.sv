// Compaction engine with its unit interfaces as flat ports, for layout on its own.
module coo_compactor_flat
  import coo_pkg::*;
(
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  cfg_t                                            cfg,
    input  logic                                            engine_handoff_valid,
    input  op_t                                             engine_handoff_op,
    input  set_tags_t                                       engine_handoff_tags,
    input  free_map_t                                       engine_handoff_free,
    output logic                                            engine_idle,
    output op_src_t                                         engine_turn_src,
    output logic                                            engine_turn_valid,
    input  logic                                            engine_next_valid,
    input  logic      [$clog2(SUBARRAYS)-1:0]               engine_next_sub_base,
    input  logic      [        SEG_IDX_W-1:0]               engine_next_start,
    input  logic      [           SIZE_W-1:0]               engine_next_size,
    input  logic                                            engine_set_busy,
    output logic                                            engine_op_valid,
    output op_t                                             engine_op_op,
    input  logic                                            engine_op_ready,
    input  res_t                                            res_res,
    input  set_tags_t                                       res_set_tags,
    input  free_map_t                                       res_free_map,
    output logic      [            BANKS-1:0]               bg_valid,
    output logic      [            BANKS-1:0]               bg_write,
    output logic      [            BANKS-1:0]               bg_force_grant,
    output set_idx_t                                        bg_set,
    output logic      [            BANKS-1:0][         3:0] bg_row,
    output logic      [            BANKS-1:0]               bg_next_valid,
    output logic      [            BANKS-1:0]               bg_next_write,
    output logic      [            BANKS-1:0]               bg_next_force_grant,
    output logic      [            BANKS-1:0][         3:0] bg_next_row,
    output logic      [            BANKS-1:0][SEG_BITS-1:0] bg_next_wdata,
    input  logic      [            BANKS-1:0]               bg_grant,
    input  logic      [            BANKS-1:0]               bg_rvalid,
    input  logic      [            BANKS-1:0][SEG_BITS-1:0] bg_rdata,
    output logic                                            status_engine_busy,
    output logic                                            status_engine_hold_mshr,
    output logic                                            status_engine_hold_maint,
    output logic                                            status_engine_hold_commit,
    output logic                                            status_engine_hold_front,
    output logic                                            status_lock_valid,
    output logic                                            status_lock_ending,
    output logic                                            status_lock_open,
    output logic                                            status_lock_reads,
    output set_idx_t                                        status_lock_set,
    output logic                                            status_resv_valid,
    output set_idx_t                                        status_resv_set,
    input  logic      [         WB_CNT_W-1:0]               pool_avail,
    output logic                                            compaction_done,
    output logic                                            compaction_stall
);

  // UNIT INTERFACES
  coo_engine_if engine ();
  coo_op_if engine_op ();
  coo_res_if res ();
  coo_bg_if bg ();
  coo_status_if status ();

  assign engine.handoff_valid = engine_handoff_valid;
  assign engine.handoff_op = engine_handoff_op;
  assign engine.handoff_tags = engine_handoff_tags;
  assign engine.handoff_free = engine_handoff_free;
  assign engine_idle = engine.idle;
  assign engine_turn_src = engine.turn_src;
  assign engine_turn_valid = engine.turn_valid;
  assign engine.next_valid = engine_next_valid;
  assign engine.next_sub_base = engine_next_sub_base;
  assign engine.next_start = engine_next_start;
  assign engine.next_size = engine_next_size;
  assign engine.set_busy = engine_set_busy;

  assign engine_op_valid = engine_op.valid;
  assign engine_op_op = engine_op.op;
  assign engine_op.ready = engine_op_ready;

  assign res.res = res_res;
  assign res.set_tags = res_set_tags;
  assign res.free_map = res_free_map;

  assign bg_valid = bg.valid;
  assign bg_write = bg.write;
  assign bg_force_grant = bg.force_grant;
  assign bg_set = bg.set;
  assign bg_row = bg.row;
  assign bg_next_valid = bg.next_valid;
  assign bg_next_write = bg.next_write;
  assign bg_next_force_grant = bg.next_force_grant;
  assign bg_next_row = bg.next_row;
  assign bg_next_wdata = bg.next_wdata;
  assign bg.grant = bg_grant;
  assign bg.rvalid = bg_rvalid;
  assign bg.rdata = bg_rdata;

  assign status_engine_busy = status.engine_busy;
  assign status_engine_hold_mshr = status.engine_hold_mshr;
  assign status_engine_hold_maint = status.engine_hold_maint;
  assign status_engine_hold_commit = status.engine_hold_commit;
  assign status_engine_hold_front = status.engine_hold_front;
  assign status_lock_valid = status.lock_valid;
  assign status_lock_ending = status.lock_ending;
  assign status_lock_open = status.lock_open;
  assign status_lock_reads = status.lock_reads;
  assign status_lock_set = status.lock_set;
  assign status_resv_valid = status.resv_valid;
  assign status_resv_set = status.resv_set;

  // UNIT
  coo_compactor u_compactor (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .engine(engine),
      .engine_op(engine_op),
      .res(res),
      .bg(bg),
      .status_out(status),
      .pool_avail(pool_avail),
      .compaction_done(compaction_done),
      .compaction_stall(compaction_stall)
  );

endmodule
