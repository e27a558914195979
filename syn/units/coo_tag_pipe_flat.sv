// Tag pipeline with its unit interfaces as flat ports, for layout on its own.
module coo_tag_pipe_flat
  import coo_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  cfg_t                                        cfg,
    input  logic                                        engine_op_valid,
    input  op_t                                         engine_op_op,
    output logic                                        engine_op_ready,
    input  logic                                        commit_op_valid,
    input  op_t                                         commit_op_op,
    output logic                                        commit_op_ready,
    input  logic                                        mshr_op_valid,
    input  op_t                                         mshr_op_op,
    output logic                                        mshr_op_ready,
    input  logic                                        maint_op_valid,
    input  op_t                                         maint_op_op,
    output logic                                        maint_op_ready,
    input  logic                                        front_op_valid,
    input  op_t                                         front_op_op,
    output logic                                        front_op_ready,
    output res_t                                        res_res,
    output set_tags_t                                   res_set_tags,
    output free_map_t                                   res_free_map,
    output logic                                        fg_valid,
    output fg_req_t                                     fg_req,
    output logic                                        fg_next_valid,
    output fg_req_t                                     fg_next_req,
    input  logic                                        fg_stall,
    output line_addr_t                                  mshr_lookup_addr,
    input  logic                                        mshr_lookup_hit,
    input  logic        [               MSHR_IDX_W-1:0] mshr_lookup_idx,
    input  logic                                        mshr_lookup_full,
    input  logic        [                    MSHRS-1:0] mshr_free_vec,
    output logic                                        mshr_alloc_valid,
    output logic                                        mshr_alloc_new,
    output logic        [               MSHR_IDX_W-1:0] mshr_alloc_idx,
    output line_addr_t                                  mshr_alloc_addr,
    output logic                                        mshr_alloc_write,
    output logic        [                 TAG_ID_W-1:0] mshr_alloc_tag_id,
    output line_strb_t                                  mshr_alloc_strb,
    output line_t                                       mshr_alloc_data,
    input  logic        [                 WB_CNT_W-1:0] wb_pool_avail,
    input  logic                                        wb_free_valid,
    input  logic        [                 WB_IDX_W-1:0] wb_free_idx,
    output logic                                        wb_alloc_valid,
    output line_addr_t                                  wb_alloc_addr,
    output logic                                        wb_alloc_use_resv,
    output logic                                        wb_resv_return,
    output logic        [                   WB_CNT_W:0] wb_pool_claims,
    output logic        [                 WB_CNT_W-1:0] wb_pool_claims_t4,
    output logic                                        wb_pool_grant,
    output logic                                        wb_maint_done,
    output set_idx_t                                    wb_maint_set,
    output logic                                        engine_handoff_valid,
    output op_t                                         engine_handoff_op,
    output set_tags_t                                   engine_handoff_tags,
    output free_map_t                                   engine_handoff_free,
    input  logic                                        engine_idle,
    input  op_src_t                                     engine_turn_src,
    input  logic                                        engine_turn_valid,
    output logic                                        engine_next_valid,
    output logic        [        $clog2(SUBARRAYS)-1:0] engine_next_sub_base,
    output logic        [                SEG_IDX_W-1:0] engine_next_start,
    output logic        [                   SIZE_W-1:0] engine_next_size,
    output logic                                        engine_set_busy,
    output logic                                        status_init_done,
    output logic                                        status_pool_turn_valid,
    output op_src_t                                     status_pool_turn_src,
    output logic        [                 TAG_ID_W-1:0] status_pool_turn_tag,
    input  logic        [                    MSHRS-1:0] status_mshr_busy,
    input  logic        [                    MSHRS-1:0] status_mshr_open,
    input  logic        [                 WB_CNT_W-1:0] status_pool_avail,
    input  logic                                        status_engine_busy,
    input  logic                                        status_engine_hold_mshr,
    input  logic                                        status_engine_hold_maint,
    input  logic                                        status_engine_hold_commit,
    input  logic                                        status_engine_hold_front,
    input  logic                                        status_lock_valid,
    input  logic                                        status_lock_ending,
    input  logic                                        status_lock_open,
    input  logic                                        status_lock_reads,
    input  set_idx_t                                    status_lock_set,
    input  logic                                        status_resv_valid,
    input  set_idx_t                                    status_resv_set,
    output logic                                        delta_valid,
    output logic signed [coo_tp_pkg::LINES_DELTA_W-1:0] lines_delta,
    output logic signed [ coo_tp_pkg::SEGS_DELTA_W-1:0] segs_delta
);

  // UNIT INTERFACES
  coo_op_if engine_op ();
  coo_op_if commit_op ();
  coo_op_if mshr_op ();
  coo_op_if maint_op ();
  coo_op_if front_op ();
  coo_res_if res ();
  coo_fg_if fg ();
  coo_mshr_if mshr ();
  coo_wb_if wb ();
  coo_engine_if engine ();
  coo_status_if status ();

  assign engine_op.valid = engine_op_valid;
  assign engine_op.op = engine_op_op;
  assign engine_op_ready = engine_op.ready;
  assign commit_op.valid = commit_op_valid;
  assign commit_op.op = commit_op_op;
  assign commit_op_ready = commit_op.ready;
  assign mshr_op.valid = mshr_op_valid;
  assign mshr_op.op = mshr_op_op;
  assign mshr_op_ready = mshr_op.ready;
  assign maint_op.valid = maint_op_valid;
  assign maint_op.op = maint_op_op;
  assign maint_op_ready = maint_op.ready;
  assign front_op.valid = front_op_valid;
  assign front_op.op = front_op_op;
  assign front_op_ready = front_op.ready;

  assign res_res = res.res;
  assign res_set_tags = res.set_tags;
  assign res_free_map = res.free_map;

  assign fg_valid = fg.valid;
  assign fg_req = fg.req;
  assign fg_next_valid = fg.next_valid;
  assign fg_next_req = fg.next_req;
  assign fg.stall = fg_stall;

  assign mshr_lookup_addr = mshr.lookup_addr;
  assign mshr.lookup_hit = mshr_lookup_hit;
  assign mshr.lookup_idx = mshr_lookup_idx;
  assign mshr.lookup_full = mshr_lookup_full;
  assign mshr.free_vec = mshr_free_vec;
  assign mshr_alloc_valid = mshr.alloc_valid;
  assign mshr_alloc_new = mshr.alloc_new;
  assign mshr_alloc_idx = mshr.alloc_idx;
  assign mshr_alloc_addr = mshr.alloc_addr;
  assign mshr_alloc_write = mshr.alloc_write;
  assign mshr_alloc_tag_id = mshr.alloc_tag_id;
  assign mshr_alloc_strb = mshr.alloc_strb;
  assign mshr_alloc_data = mshr.alloc_data;

  assign wb.pool_avail = wb_pool_avail;
  assign wb.free_valid = wb_free_valid;
  assign wb.free_idx = wb_free_idx;
  assign wb_alloc_valid = wb.alloc_valid;
  assign wb_alloc_addr = wb.alloc_addr;
  assign wb_alloc_use_resv = wb.alloc_use_resv;
  assign wb_resv_return = wb.resv_return;
  assign wb_pool_claims = wb.pool_claims;
  assign wb_pool_claims_t4 = wb.pool_claims_t4;
  assign wb_pool_grant = wb.pool_grant;
  assign wb_maint_done = wb.maint_done;
  assign wb_maint_set = wb.maint_set;

  assign engine_handoff_valid = engine.handoff_valid;
  assign engine_handoff_op = engine.handoff_op;
  assign engine_handoff_tags = engine.handoff_tags;
  assign engine_handoff_free = engine.handoff_free;
  assign engine.idle = engine_idle;
  assign engine.turn_src = engine_turn_src;
  assign engine.turn_valid = engine_turn_valid;
  assign engine_next_valid = engine.next_valid;
  assign engine_next_sub_base = engine.next_sub_base;
  assign engine_next_start = engine.next_start;
  assign engine_next_size = engine.next_size;
  assign engine_set_busy = engine.set_busy;

  // The pipeline drives part of the status and reads all of it.
  assign status_init_done = status.init_done;
  assign status_pool_turn_valid = status.pool_turn_valid;
  assign status_pool_turn_src = status.pool_turn_src;
  assign status_pool_turn_tag = status.pool_turn_tag;
  assign status.mshr_busy = status_mshr_busy;
  assign status.mshr_open = status_mshr_open;
  assign status.pool_avail = status_pool_avail;
  assign status.engine_busy = status_engine_busy;
  assign status.engine_hold_mshr = status_engine_hold_mshr;
  assign status.engine_hold_maint = status_engine_hold_maint;
  assign status.engine_hold_commit = status_engine_hold_commit;
  assign status.engine_hold_front = status_engine_hold_front;
  assign status.lock_valid = status_lock_valid;
  assign status.lock_ending = status_lock_ending;
  assign status.lock_open = status_lock_open;
  assign status.lock_reads = status_lock_reads;
  assign status.lock_set = status_lock_set;
  assign status.resv_valid = status_resv_valid;
  assign status.resv_set = status_resv_set;

  // UNIT
  coo_tag_pipe u_tag_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .engine_op(engine_op),
      .commit_op(commit_op),
      .mshr_op(mshr_op),
      .maint_op(maint_op),
      .front_op(front_op),
      .res(res),
      .fg(fg),
      .mshr(mshr),
      .wb(wb),
      .engine(engine),
      .status_out(status),
      .status(status),
      .delta_valid(delta_valid),
      .lines_delta(lines_delta),
      .segs_delta(segs_delta)
  );

endmodule
