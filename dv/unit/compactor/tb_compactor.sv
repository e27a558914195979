// Compaction engine on the real data array controller, with the tag pipeline stubbed by the testbench.
module tb_compactor
  import coo_pkg::*;
#(
    localparam int unsigned ENTRIES = WAYS * SB_LINES,
    localparam int unsigned SMALL_SEGS = 8,
    localparam int unsigned SMALL_IDX_W = $clog2(SMALL_SEGS)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 compact_en,
    input  logic                                 set_busy,
    // Hand-off
    input  logic                                 handoff_valid,
    input  logic       [                    3:0] handoff_kind,
    input  logic       [                    2:0] handoff_src,
    input  logic       [           TAG_ID_W-1:0] handoff_tag_id,
    input  line_addr_t                           handoff_addr,
    input  logic       [             SIZE_W-1:0] handoff_size,
    input  line_t                                handoff_data,
    input  logic                                 handoff_dirty,
    input  logic       [         SET_TAGS_W-1:0] handoff_tags,
    input  free_map_t                            handoff_free,
    output logic                                 idle,
    output logic                                 turn_valid,
    output logic       [                    2:0] turn_src,
    // Engine operations
    output logic                                 op_valid,
    input  logic                                 op_ready,
    output logic       [                    3:0] op_kind,
    output logic       [                    2:0] op_src,
    output logic       [           TAG_ID_W-1:0] op_tag_id,
    output line_addr_t                           op_addr,
    output logic       [             SIZE_W-1:0] op_size,
    output line_t                                op_data,
    output logic                                 op_dirty,
    output logic       [                    3:0] op_orig_kind,
    output logic       [                    1:0] op_evict_mode,
    // Resolutions
    input  logic                                 res_valid,
    input  logic       [                    2:0] res_src,
    input  logic       [           TAG_ID_W-1:0] res_tag_id,
    input  logic       [                    3:0] res_kind,
    input  logic       [                    2:0] res_res,
    input  logic       [                    3:0] res_reason,
    input  line_addr_t                           res_addr,
    input  logic       [         SET_TAGS_W-1:0] res_tags,
    input  free_map_t                            res_free,
    // Status and events
    output logic                                 lock_valid,
    output logic                                 lock_ending,
    output logic                                 lock_open,
    output set_idx_t                             lock_set,
    output logic                                 resv_valid,
    output logic                                 compaction_done,
    output logic                                 compaction_stall,
    // Foreground port of the data array
    input  logic                                 fg_valid,
    input  logic                                 fg_write,
    input  set_idx_t                             fg_set,
    input  logic       [          SEG_IDX_W-1:0] fg_start,
    input  logic       [             SIZE_W-1:0] fg_size,
    input  line_t                                fg_data,
    input  logic                                 fg_next_valid,
    input  logic                                 fg_next_write,
    input  set_idx_t                             fg_next_set,
    input  logic       [          SEG_IDX_W-1:0] fg_next_start,
    input  logic       [             SIZE_W-1:0] fg_next_size,
    input  line_t                                fg_next_data,
    output logic                                 fg_stall,
    output logic                                 ret_valid,
    output line_t                                ret_data,
    output logic       [              BANKS-1:0] bg_valid,
    output logic       [              BANKS-1:0] bg_write,
    output logic       [              BANKS-1:0] bg_force,
    output logic       [              BANKS-1:0] bg_grant,
    // Layout at 8 segments
    input  logic                                 small_calc,
    input  logic       [            ENTRIES-1:0] small_valid,
    input  logic       [ENTRIES*SMALL_IDX_W-1:0] small_start,
    input  logic       [     ENTRIES*SIZE_W-1:0] small_size,
    input  logic       [            ENTRIES-1:0] small_held,
    input  logic       [             SIZE_W-1:0] small_held_size,
    output logic                                 small_ready,
    output logic       [ENTRIES*SMALL_IDX_W-1:0] small_new_start,
    output logic       [          SMALL_IDX_W:0] small_used,
    output logic       [         SMALL_SEGS-1:0] small_free,
    output logic       [         SMALL_SEGS-1:0] small_moved
);

  coo_engine_if engine ();
  coo_op_if engine_op ();
  coo_res_if res ();
  coo_bg_if bg ();
  coo_status_if status ();
  coo_fg_if fg ();
  coo_rdret_if rd_ret ();
  cfg_t cfg;

  // HAND-OFF
  always_comb begin
    engine.handoff_op = '0;
    engine.handoff_op.kind = op_kind_t'(handoff_kind);
    engine.handoff_op.src = op_src_t'(handoff_src);
    engine.handoff_op.tag_id = handoff_tag_id;
    engine.handoff_op.addr = handoff_addr;
    engine.handoff_op.size = handoff_size;
    engine.handoff_op.data = handoff_data;
    engine.handoff_op.dirty = handoff_dirty;
  end

  assign engine.handoff_valid = handoff_valid;
  assign engine.handoff_tags = handoff_tags;
  assign engine.handoff_free = handoff_free;
  assign idle = engine.idle;
  assign turn_valid = engine.turn_valid;
  assign turn_src = engine.turn_src;
  assign engine.next_valid = fg_next_valid;
  assign engine.next_sub_base = fg_next_set[$clog2(SUBARRAYS)-1:0];
  assign engine.next_start = fg_next_start;
  assign engine.next_size = fg_next_size;
  assign engine.set_busy = set_busy;
  assign cfg = '{alloc_en: 1'b1, comp_en: 1'b1, compact_en: compact_en};

  // OPERATIONS
  assign op_valid = engine_op.valid;
  assign engine_op.ready = op_ready;
  assign op_kind = engine_op.op.kind;
  assign op_src = engine_op.op.src;
  assign op_tag_id = engine_op.op.tag_id;
  assign op_addr = engine_op.op.addr;
  assign op_size = engine_op.op.size;
  assign op_data = engine_op.op.data;
  assign op_dirty = engine_op.op.dirty;
  assign op_orig_kind = engine_op.op.orig_kind;
  assign op_evict_mode = engine_op.op.evict_mode;

  // RESOLUTIONS
  always_comb begin
    res.res = '0;
    res.res.valid = res_valid;
    res.res.src = op_src_t'(res_src);
    res.res.tag_id = res_tag_id;
    res.res.kind = op_kind_t'(res_kind);
    res.res.res = res_kind_t'(res_res);
    res.res.reason = rsn_t'(res_reason);
    res.res.addr = res_addr;
  end

  assign res.set_tags = res_tags;
  assign res.free_map = res_free;

  // STATUS
  assign status.init_done = 1'b1;
  assign status.mshr_busy = '0;
  assign status.pool_avail = WB_CNT_W'(WB_POOL);
  assign lock_valid = status.lock_valid;
  assign lock_ending = status.lock_ending;
  assign lock_open = status.lock_open;
  assign lock_set = status.lock_set;
  assign resv_valid = status.resv_valid;

  // FOREGROUND
  always_comb begin
    fg.req = '0;
    fg.req.write = fg_write;
    fg.req.set = fg_set;
    fg.req.start = fg_start;
    fg.req.size = fg_size;
    fg.req.data = fg_data;
    fg.req.dst = fg_write ? DST_NONE : DST_R;
  end

  always_comb begin
    fg.next_req = '0;
    fg.next_req.write = fg_next_write;
    fg.next_req.set = fg_next_set;
    fg.next_req.start = fg_next_start;
    fg.next_req.size = fg_next_size;
    fg.next_req.data = fg_next_data;
    fg.next_req.dst = fg_next_write ? DST_NONE : DST_R;
  end

  assign fg.next_valid = fg_next_valid;
  assign fg.valid = fg_valid;
  assign fg_stall = fg.stall;
  assign ret_valid = rd_ret.valid;
  assign ret_data = rd_ret.ret.data;
  assign bg_valid = bg.valid;
  assign bg_write = bg.write;
  assign bg_force = bg.force_grant;
  assign bg_grant = bg.grant;

  // UNITS
  coo_compactor u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .engine          (engine),
      .engine_op       (engine_op),
      .res             (res),
      .bg              (bg),
      .status_out      (status),
      .pool_avail      (status.pool_avail),
      .compaction_done (compaction_done),
      .compaction_stall(compaction_stall)
  );

  coo_data_ctrl u_data_ctrl (
      .clk   (clk),
      .rst_n (rst_n),
      .fg    (fg),
      .bg    (bg),
      .rd_ret(rd_ret)
  );

  coo_compact_layout #(
      .SEGS(SMALL_SEGS)
  ) u_small_layout (
      .clk      (clk),
      .rst_n    (rst_n),
      .calc     (small_calc),
      .valid    (small_valid),
      .start    (small_start),
      .size     (small_size),
      .held     (small_held),
      .held_size(small_held_size),
      .ready    (small_ready),
      .new_start(small_new_start),
      .used     (small_used),
      .free_map (small_free),
      .moved    (small_moved)
  );

endmodule
