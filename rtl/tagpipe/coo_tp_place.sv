// T3 run placement and new set state of the tag pipeline.
module coo_tp_place
  import coo_pkg::*;
  import coo_tp_pkg::*;
(
    // Request fields and the interlock flags of the plan are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t        op,
    input  plan_t      plan,
    /* verilator lint_on UNUSEDSIGNAL */
    input  set_state_t state,
    input  logic       engine_ok,    // engine idle and no hand-off in T4
    input  logic       pool_refuse,  // the op's pool need is refused in this cycle
    output retire_t    retire,
    output free_map_t  run,          // run taken from the free map
    output set_state_t state_out,
    // First data access of the op, victims first
    output logic                 first_valid,
    output logic [SEG_IDX_W-1:0] first_start,
    output logic [   SIZE_W-1:0] first_size
);

  localparam int unsigned CommitFreeLsb = 192;
  localparam int unsigned CommitWayLsb = 256;

  set_idx_t                    set;
  tag_t                        tag;
  logic                        fit_found;
  logic        [SEG_IDX_W-1:0] fit_start;
  logic                        found;
  logic        [SEG_IDX_W-1:0] start;
  tag_t                        target_tag;
  line_state_t [ SB_LINES-1:0] target_lines;
  free_map_t                   fit_free;
  logic        [  VICTIMS-1:0] victims;
  logic                        no_run;

  assign set = addr_set(op.addr);
  assign tag = addr_tag(op.addr);
  assign target_tag = state.tags[plan.way].tag;
  assign target_lines = state.tags[plan.way].lines;

  // COMPACTED LAYOUT
  logic      [ WAYS-1:0][SB_LINES-1:0][SEG_IDX_W-1:0] commit_start;
  free_map_t                                          commit_free;
  logic      [WAY_W-1:0]                              commit_way;
  logic                                               commit_new;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      for (int sub = 0; sub < SB_LINES; sub++) begin
        commit_start[way][sub] = op.data[SEG_IDX_W*(SB_LINES*way+sub)+:SEG_IDX_W];
      end
    end
  end

  assign commit_free = op.data[CommitFreeLsb+:SEGS];
  assign commit_way  = op.data[CommitWayLsb+:WAY_W];
  assign commit_new  = op.data[CommitWayLsb+WAY_W];

  // RUNS COUNTED FREE
  // The runs that an eviction or a flush frees are not needed by the first fit, so they join the
  // free map behind it. A placement brings its own from T2.
  free_map_t line_run;
  free_map_t evicted_runs;

  assign line_run = run_mask(target_lines[plan.evict_idx].start, target_lines[plan.evict_idx].size);

  always_comb begin
    evicted_runs = '0;
    if (plan.evict_sblock) begin
      evicted_runs = sblock_runs(target_lines);
    end else if (plan.evict_line) begin
      evicted_runs = line_run;
    end
  end

  // DIRTY VICTIMS
  // They are found in every way and the op's way is selected last, because the way comes late
  // from T2.
  logic [WAYS-1:0][VICTIMS-1:0] way_victims;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      way_victims[way] = '0;
      if (plan.evict_sblock || plan.clean) begin
        for (int sub = 0; sub < SB_LINES; sub++) begin
          way_victims[way][sub] = state.tags[way].lines[sub].valid && state.tags[way].lines[sub].dirty;
        end
      end else if (plan.evict_line) begin
        way_victims[way][plan.evict_idx] = state.tags[way].lines[plan.evict_idx].dirty;
      end
    end
  end

  assign victims = way_victims[plan.way];

  // FIRST ACCESS
  // A missing run or a pool refusal clears only the valid, which keeps the fit's outcome and the
  // pool check off the select between a victim and the own access.
  logic [WAYS-1:0][SEG_IDX_W-1:0] way_start;
  logic [WAYS-1:0][   SIZE_W-1:0] way_size;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      way_start[way] = state.tags[way].lines[first_victim(way_victims[way])].start;
      way_size[way]  = state.tags[way].lines[first_victim(way_victims[way])].size;
    end
  end

  assign first_valid = retire.victims != '0 || retire.access;
  assign first_start = victims != '0 ? way_start[plan.way] : retire.access_req.start;
  assign first_size = victims != '0 ? way_size[plan.way] : retire.access_req.size;

  // FIRST FIT
  assign fit_free = state.free | (plan.place ? plan.place_runs : '0);

  coo_seg_alloc #(
      .SEGS(SEGS)
  ) u_seg_alloc (
      .free_map(fit_free),
      .size    (op.size),
      .found   (fit_found),
      .start   (fit_start)
  );

  assign found  = plan.keep_start || fit_found;
  assign start  = plan.keep_start ? plan.hit_start : fit_start;
  assign no_run = plan.place && !found;

  // NEW SET STATE
  always_comb begin
    state_out = state;
    if (!no_run && !pool_refuse && plan.changes && op.kind != OP_INIT) begin
      if (plan.age != '0) begin
        for (int way = 0; way < WAYS; way++) begin
          if (plan.resident[way]) begin
            state_out.tags[way].rrpv = state.tags[way].rrpv + plan.age;
          end
        end
      end

      if (plan.evict_sblock) begin
        state_out.tags[plan.way].lines = '0;
      end

      if (plan.evict_line) begin
        state_out.tags[plan.way].lines[plan.evict_idx] = '0;
      end

      if (plan.clean) begin
        for (int sub = 0; sub < SB_LINES; sub++) begin
          state_out.tags[plan.way].lines[sub].dirty = 1'b0;
        end
      end

      if (plan.place) begin
        if (plan.new_sblock) begin
          state_out.tags[plan.way].tag   = tag;
          state_out.tags[plan.way].rrpv  = RRPV_INSERT;
          state_out.tags[plan.way].lines = '0;
        end else begin
          state_out.tags[plan.way].rrpv = '0;
        end
        state_out.tags[plan.way].lines[addr_sb_line(op.addr)] = '{
            valid: 1'b1, dirty: plan.line_dirty, start: start, size: op.size};
      end

      state_out.free = fit_free | evicted_runs;
    end

    // A CCOMMIT brings the whole layout of a compacted set: every start, the free map and the
    // way of the held line.
    if (op.kind == OP_CCOMMIT) begin
      for (int way = 0; way < WAYS; way++) begin
        for (int sub = 0; sub < SB_LINES; sub++) begin
          if (state.tags[way].lines[sub].valid) begin
            state_out.tags[way].lines[sub].start = commit_start[way][sub];
          end
        end
      end
      if (commit_new) begin
        state_out.tags[commit_way].tag   = tag;
        state_out.tags[commit_way].rrpv  = RRPV_INSERT;
        state_out.tags[commit_way].lines = '0;
      end else begin
        state_out.tags[commit_way].rrpv = '0;
      end
      state_out.tags[commit_way].lines[addr_sb_line(
        op.addr
      )] =
      '{
          valid: 1'b1,
          dirty: op.dirty,
          start: commit_start[commit_way][addr_sb_line(op.addr)],
          size: op.size
      };
      state_out.free = commit_free;
    end

    if (op.kind == OP_INIT) begin
      state_out.tags = '0;
      state_out.free = '1;
    end
  end

  // PLACED RUN
  assign run = plan.place && !no_run && !pool_refuse ? run_mask(start, op.size) : '0;

  // RETIRE RECORD
  always_comb begin
    retire             = '0;
    retire.res         = plan.res;
    retire.reason      = plan.reason;
    retire.changes     = plan.changes;
    retire.line_busy   = plan.line_busy;
    retire.read_hold   = plan.read_hold;
    retire.by_lock     = plan.by_lock;
    retire.victims     = victims;
    retire.victim_tag  = target_tag;
    retire.pool_need   = uses_pool(plan) ? plan.pool_need : '0;
    retire.use_resv    = plan.use_resv || (plan.resv_victim && victims != '0);
    retire.resv_return = plan.resv_return || (plan.resv_victim && victims == '0);
    retire.mshr_alloc  = plan.mshr_alloc;
    retire.mshr_new    = plan.mshr_new;
    retire.mshr_idx    = plan.mshr_idx;
    retire.res_size    = plan.hit_size;
    retire.pass        = plan.pass;

    for (int sub = 0; sub < VICTIMS; sub++) begin
      retire.victim_start[sub] = target_lines[sub].start;
      retire.victim_size[sub]  = target_lines[sub].size;
    end

    if (plan.pass) begin
      retire.access           = 1'b1;
      retire.access_req.pass  = 1'b1;
      retire.access_req.write = 1'b1;
      retire.access_req.set   = set;
      retire.access_req.size  = op.size;
      retire.access_req.data  = op.data;
      retire.access_req.dst   = DST_WB;
    end else if (plan.read_dst != DST_NONE) begin
      retire.access             = 1'b1;
      retire.access_req.set     = set;
      retire.access_req.start   = plan.hit_start;
      retire.access_req.size    = plan.hit_size;
      retire.access_req.dst     = plan.read_dst;
      retire.access_req.dst_idx = plan.read_dst == DST_R ? TAG_ID_W'(op.rslot) : op.tag_id;
    end else if (plan.place && op.size != '0) begin
      retire.access           = 1'b1;
      retire.access_req.write = 1'b1;
      retire.access_req.set   = set;
      retire.access_req.start = start;
      retire.access_req.size  = op.size;
      retire.access_req.data  = op.data;
    end

    // No run: the op leaves untouched, to the engine or back to its source. The pool is asked
    // only when a run was found.
    if (no_run || pool_refuse) begin
      retire.changes     = 1'b0;
      retire.victims     = '0;
      retire.pool_need   = '0;
      retire.use_resv    = 1'b0;
      retire.resv_return = 1'b0;
      retire.access      = 1'b0;
      retire.pass        = 1'b0;
      if (!no_run) begin
        retire.res    = RES_REPLAY;
        retire.reason = RSN_WB_POOL;
      end else if (op.kind == OP_PLACE) begin
        retire.res = RES_REPLAY;
      end else if (engine_ok) begin
        retire.res     = RES_ENGINE;
        retire.handoff = 1'b1;
      end else begin
        retire.res    = RES_REPLAY;
        retire.reason = RSN_ENGINE_BUSY;
      end
    end
  end

endmodule
