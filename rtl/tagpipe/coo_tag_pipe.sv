// Five-stage super-block tag pipeline with forwarding, replay and the initialization walk.
module coo_tag_pipe
  import coo_pkg::*;
  import coo_tp_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // Compression and compaction enables act in the compressor and the engine.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                                    cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           coo_op_if.pipe                           engine_op,
           coo_op_if.pipe                           commit_op,
           coo_op_if.pipe                           mshr_op,
           coo_op_if.pipe                           maint_op,
           coo_op_if.pipe                           front_op,
           coo_res_if.pipe                          res,
           coo_fg_if.pipe                           fg,
           coo_mshr_if.pipe                         mshr,
           coo_wb_if.pipe                           wb,
           coo_engine_if.pipe                       engine,
           coo_status_if.pipe                       status_out,
           coo_status_if.reader                     status,
    output logic                                    delta_valid,
    output logic signed         [LINES_DELTA_W-1:0] lines_delta,
    output logic signed         [ SEGS_DELTA_W-1:0] segs_delta
);

  localparam int unsigned SOURCES = 5;

  // PIPELINE CONTROL
  logic                         advance;  // T2 to T4 move, T4 retires
  logic                         hold4;
  logic                         t1_stall;
  logic                         t1_move;
  logic                         t4_done;

  // T0
  logic       [    SOURCES-1:0] src_valid;
  op_t        [    SOURCES-1:0] src_op;
  logic       [    SOURCES-1:0] src_ready;
  stage_op_t                    granted;
  logic                         init_done;
  logic                         ram_rd_en;
  set_idx_t                     ram_rd_set;

  // T1
  stage_op_t                    t1;
  set_state_t                   ram_state;
  set_state_t                   t1_state;
  logic       [       WAYS-1:0] t1_match;
  logic                         t1_line_hit;
  logic                         t1_in_place;
  logic                         t1_ahead;
  logic                         t1_stale;
  logic                         t1_same_id;  // older same-ID read in T3 to T7 now
  logic                         t1_same_id_q;  // seen while held in T1

  // T2
  stage_op_t                    t2;
  set_state_t                   t2_state;
  logic       [       WAYS-1:0] t2_match;
  logic                         t2_line_hit;
  logic                         t2_in_place;
  logic                         t2_mshr_hit;
  logic       [ MSHR_IDX_W-1:0] t2_mshr_idx;
  logic                         t2_mshr_full;
  logic                         t2_same_id_q;
  logic                         commit_passed_q;  // reads of the locked set are replayed too
  logic                         t2_stale;  // decided before an older placement of its set
  logic       [      MSHRS-1:0] mshr_claims;
  logic       [     WB_CNT_W:0] pool_claims;
  logic       [   WB_CNT_W-1:0] t4_pool_claims;  // still to be allocated by the op in T4
  hist_t      [HIST_STAGES-1:0] hist;
  plan_t                        t2_plan;
  set_state_t                   t2_state_out;

  // T3
  logic                         t3_valid;
  op_t                          t3_op;
  plan_t                        t3_plan;
  set_state_t                   t3_state;
  logic                         engine_ok;
  logic                         pool_refuse;
  logic       [   POOL_IDS-1:0] pool_waiters;
  logic                         pool_turn_expire;
  retire_t                      t3_retire;
  logic                         t3_first_valid;
  logic       [  SEG_IDX_W-1:0] t3_first_start;
  logic       [     SIZE_W-1:0] t3_first_size;
  set_state_t                   t3_state_out;
  free_map_t                    t3_run;  // run the placement takes
  logic                         t3_stale;
  free_map_t                    t3_freed;  // tail freed in place by T2
  logic                         base_t4;  // row ahead is the one T4 leaves
  logic                         base_t5;  // row ahead is the one last written
  set_state_t                   t3_base;  // row left by the op ahead
  set_state_t                   t3_place_state;
  free_map_t                    t3_fit_free;  // free map of the first fit
  logic                         next_base_t4;
  logic                         next_base_t5;
  set_state_t                   t3_rebased;
  set_state_t                   t3_forward;
  set_state_t                   t3_final;
  set_state_t                   t2_forward;

  // T4
  logic                         t4_valid;
  op_t                          t4_op;
  retire_t                      t4_ret;
  set_state_t                   t4_final;  // row the op in T4 leaves
  set_idx_t                     t4_set;
  logic                         victim_phase;
  logic       [  SB_LINE_W-1:0] victim_sel;
  logic                         own_access;
  logic                         own_ready;
  logic                         victim_done;

  // T5 TO T7
  logic                         t5_valid;
  set_idx_t                     t5_set;
  set_state_t                   t5_state;
  logic                         t5_counted;
  logic                         t5_loaded;
  logic       [ LINE_CNT_W-1:0] t3_lines_before;
  logic       [  SEG_CNT_W-1:0] t3_free_before;
  logic       [ LINE_CNT_W-1:0] t4_lines_before;
  logic       [  SEG_CNT_W-1:0] t4_free_before;
  logic       [ LINE_CNT_W-1:0] t5_lines_before;
  logic       [  SEG_CNT_W-1:0] t5_free_before;
  logic       [ LINE_CNT_W-1:0] t5_lines_after;
  logic       [  SEG_CNT_W-1:0] t5_free_after;
  hist_t                        t5_hist;
  hist_t                        t6_hist;
  hist_t                        t7_hist;

  // T0 ARBITER
  assign src_valid = {
    front_op.valid, maint_op.valid, mshr_op.valid, commit_op.valid, engine_op.valid
  };
  assign src_op = {front_op.op, maint_op.op, mshr_op.op, commit_op.op, engine_op.op};

  coo_tp_arb #(
      .SOURCES(SOURCES)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .accept   (t1_move),
      .src_valid(src_valid),
      .src_op   (src_op),
      .src_ready(src_ready),
      .granted  (granted),
      .init_done(init_done)
  );

  assign engine_op.ready = src_ready[0];
  assign commit_op.ready = src_ready[1];
  assign mshr_op.ready = src_ready[2];
  assign maint_op.ready = src_ready[3];
  assign front_op.ready = src_ready[4];
  assign status_out.init_done = init_done;

  // A held T1 op reads its set again every cycle, so its RAM data never go stale.
  assign ram_rd_en = t1_move ? granted.valid : t1.valid;
  assign ram_rd_set = t1_move ? addr_set(granted.op.addr) : addr_set(t1.op.addr);

  // TAG AND FREE-MAP ARRAYS
  coo_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(SET_TAGS_W)
  ) u_tag_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_set),
      .rd_data(ram_state.tags),
      .wr_en  (t4_done && t4_ret.changes),
      .wr_addr(t4_set),
      .wr_data(t4_final.tags),
      .wr_mask({SET_TAGS_W{1'b1}})
  );

  coo_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH(SEGS)
  ) u_free_ram (
      .clk    (clk),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_set),
      .rd_data(ram_state.free),
      .wr_en  (t4_done && t4_ret.changes),
      .wr_addr(t4_set),
      .wr_data(t4_final.free),
      .wr_mask({SEGS{1'b1}})
  );

  // T1 FORWARDING AND COMPARE
  coo_tp_lookup u_lookup (
      .t1_valid      (t1.valid),
      .t1_kind       (t1.op.kind),
      .t1_addr       (t1.op.addr),
      .t1_size       (t1.op.size),
      .ram_state     (ram_state),
      .t2_valid      (t2.valid),
      .t2_kind       (t2.op.kind),
      .t2_orig_kind  (t2.op.orig_kind),
      .t2_addr       (t2.op.addr),
      .t2_line_hit   (t2_line_hit),
      .t2_sblock_hit (|t2_match),
      .t2_in_place   (t2_in_place),
      .t3_valid      (t3_valid),
      .t3_kind       (t3_op.kind),
      .t3_addr       (t3_op.addr),
      .t3_alloc      (t3_plan.alloc),
      .t3_evicts     (t3_plan.evict_sblock || t3_plan.evict_line),
      .t3_line_busy  (t3_plan.line_busy),
      .t3_state      (t3_forward),
      .t4_valid      (t4_valid),
      .t4_addr       (t4_op.addr),
      .t4_line_busy  (t4_ret.line_busy),
      .t4_state      (t4_final),
      .t5_valid      (t5_valid),
      .t5_set        (t5_set),
      .t5_state      (t5_state),
      .state         (t1_state),
      .match         (t1_match),
      .line_hit      (t1_line_hit),
      .in_place      (t1_in_place),
      .ahead_same_set(t1_ahead),
      .stale         (t1_stale),
      .stall         (t1_stall)
  );

  assign mshr.lookup_addr = t1.op.addr;

  // T2 DECISION
  always_comb begin
    mshr_claims = '0;
    if (t3_valid && t3_plan.mshr_alloc && t3_plan.mshr_new) begin
      mshr_claims[t3_plan.mshr_idx] = 1'b1;
    end
    if (t4_valid && t4_ret.mshr_alloc && t4_ret.mshr_new) begin
      mshr_claims[t4_ret.mshr_idx] = 1'b1;
    end
  end

  // Only an op that takes pool entries claims them, so a hit or a dropped fill holds no fill
  // reservation back.
  assign t4_pool_claims = t4_valid ? t4_ret.pool_need : '0;
  assign pool_claims = (t3_valid ? {1'b0, t3_retire.pool_need} : '0) + {1'b0, t4_pool_claims};
  assign wb.pool_claims = pool_claims;
  assign wb.pool_claims_t4 = t4_pool_claims;
  assign wb.pool_grant = advance && t3_valid && t3_retire.pool_need != '0;

  assign hist[0] = '{
          axi_id: t3_op.axi_id,
          tag_id: t3_op.tag_id,
          valid: t3_valid && t3_plan.read_hold
      };
  assign hist[1] = '{
          axi_id: t4_op.axi_id,
          tag_id: t4_op.tag_id,
          valid: t4_valid && t4_ret.read_hold
      };
  assign hist[2] = t5_hist;
  assign hist[3] = t6_hist;
  assign hist[4] = t7_hist;

  // A read held in T1 watches the window every cycle and carries any match on to T2, because
  // the window keeps moving while T1 waits and the older read could leave it unseen.
  // T7 is left out here. A read in T7 has left the window by the time this op reaches T2, and
  // counting it would replay a retry that the front end sent as early as it may.
  always_comb begin
    t1_same_id = 1'b0;
    for (int stage = 0; stage < HIST_STAGES - 1; stage++) begin
      t1_same_id |= hist[stage].valid && hist[stage].axi_id == t1.op.axi_id
          && hist[stage].tag_id != t1.op.tag_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t1_same_id_q <= 1'b0;
      t2_same_id_q <= 1'b0;
    end else if (t1_move) begin
      t1_same_id_q <= 1'b0;
      t2_same_id_q <= t1_same_id_q || t1_same_id;
    end else if (t1.valid) begin
      t1_same_id_q <= t1_same_id_q || t1_same_id;
    end
  end

  // COMPACTION LOCK
  // Reads and the first passes of partial writes of the locked set pass until the CCOMMIT has left
  // T2. Until then they see the old layout, and the engine writes no row before the CCOMMIT has
  // resolved.
  always_ff @(posedge clk) begin
    if (!rst_n || !status.lock_valid) begin
      commit_passed_q <= 1'b0;
    end else if (advance && t2.valid && t2.op.kind == OP_CCOMMIT) begin
      commit_passed_q <= 1'b1;
    end
  end

  // The engine takes the set state from the resolutions of the reserved set, and waits for ops
  // that passed T2 before its lock and may still change that state.
  logic t3_set_watch;
  logic t4_set_watch;
  logic set_busy_q;

  function automatic logic watched_kind(op_kind_t kind);
    return !(kind inside {OP_READ, OP_PWRITE, OP_EVICT, OP_PLACE, OP_LOCK, OP_CCOMMIT});
  endfunction

  assign t3_set_watch = t3_valid && t3_plan.changes && t3_plan.res != RES_REPLAY && watched_kind(t3_op.kind)
      && addr_set(t3_op.addr) == status.resv_set;
  assign t4_set_watch = t4_valid && t4_ret.changes && t4_ret.res != RES_REPLAY && watched_kind(t4_op.kind)
      && t4_set == status.resv_set;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_busy_q <= 1'b0;
    end else begin
      set_busy_q <= status.resv_valid && (t3_set_watch || t4_set_watch);
    end
  end

  assign engine.set_busy = set_busy_q;

  coo_tp_decide u_decide (
      .op          (t2.op),
      .from_engine (t2.from_engine),
      .alloc_en    (cfg.alloc_en),
      .state       (t2_state),
      .match       (t2_match),
      .line_hit    (t2_line_hit),
      .in_place    (t2_in_place),
      .mshr_hit    (t2_mshr_hit),
      .mshr_hit_idx(t2_mshr_idx),
      .mshr_full   (t2_mshr_full),
      .mshr_free   (mshr.free_vec & ~mshr_claims),
      .lock_valid  (status.lock_valid && !status.lock_open),
      .read_lock   (commit_passed_q),
      .lock_set    (status.lock_set),
      .resv_valid  (status.resv_valid && !status.lock_open),
      .resv_set    (status.resv_set),
      .hist        (hist),
      .same_id_held(t2_same_id_q),
      .plan        (t2_plan),
      .state_out   (t2_state_out)
  );

  // T3 POOL CHECK
  coo_tp_pool u_pool (
      .clk         (clk),
      .rst_n       (rst_n),
      .check_valid (t3_valid && uses_pool(t3_plan)),
      .check_src   (t3_op.src),
      .check_tag   (t3_op.tag_id),
      .check_need  (t3_plan.pool_need),
      .pool_avail  (status.pool_avail),
      .later_claims(t4_pool_claims),
      .refuse      (pool_refuse),
      .res_valid   (t4_done && t4_op.kind != OP_INIT),
      .res_src     (t4_op.src),
      .res_tag     (t4_op.tag_id),
      .res_pool    (t4_ret.res == RES_REPLAY && t4_ret.reason == RSN_WB_POOL),
      .res_lock    (t4_ret.res == RES_REPLAY && t4_ret.by_lock),
      .turn_valid  (status_out.pool_turn_valid),
      .turn_src    (status_out.pool_turn_src),
      .turn_tag    (status_out.pool_turn_tag),
      .turn_expire (pool_turn_expire),
      .waiters     (pool_waiters)
  );

  // T3 PLACEMENT
  assign engine_ok = engine.idle && !(t4_valid && t4_ret.handoff)
      && (!engine.turn_valid || t3_op.src == engine.turn_src);

  coo_tp_place u_place (
      .op         (t3_op),
      .plan       (t3_plan),
      .state      (t3_place_state),
      .engine_ok  (engine_ok),
      .pool_refuse(pool_refuse),
      .retire     (t3_retire),
      .run        (t3_run),
      .state_out  (t3_state_out),
      .first_valid(t3_first_valid),
      .first_start(t3_first_start),
      .first_size (t3_first_size)
  );

  // ROW AHEAD
  // An op that passed a placement takes the row that the op ahead of it leaves, or the row last
  // written when that op is of another set. Its first fit runs on that row's free map. The set
  // compares are made as the op enters T3, to keep them off the paths behind the fit. The op in
  // T4 leaves for T5 only when T3 advances, so the compare of T5 is made with the set of T4 when
  // T4 is valid.
  assign next_base_t4 = t3_valid && addr_set(t3_op.addr) == addr_set(t2.op.addr);
  assign next_base_t5 = t4_valid ? t4_set == addr_set(t2.op.addr)
      : t5_loaded && t5_set == addr_set(t2.op.addr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_t4 <= 1'b0;
      base_t5 <= 1'b0;
    end else if (advance) begin
      base_t4 <= next_base_t4;
      base_t5 <= next_base_t5;
    end
  end

  // The free map of the fit is chosen as the op enters T3 too, so the fit starts at a register.
  always_ff @(posedge clk) begin
    if (advance) begin
      t3_fit_free <= t2_state_out.free;
      if (t2_stale && next_base_t4) begin
        t3_fit_free <= t3_final.free;
      end else if (t2_stale && next_base_t5) begin
        t3_fit_free <= t4_valid ? t4_final.free : t5_state.free;
      end
    end
  end

  always_comb begin
    t3_base = t3_state;
    if (base_t4) begin
      t3_base = t4_final;
    end else if (base_t5) begin
      t3_base = t5_state;
    end
  end

  assign t3_place_state.tags = t3_state.tags;
  assign t3_place_state.free = t3_fit_free;

  // REBASE ON THE ROW AHEAD
  // Such an op changes only its way's RRPV, its own line entry and the free map.
  always_comb begin
    t3_rebased = t3_base;
    if (t3_retire.changes) begin
      t3_rebased.tags[t3_plan.way].rrpv = t3_state_out.tags[t3_plan.way].rrpv;
      t3_rebased.tags[t3_plan.way].lines[addr_sb_line(t3_op.addr)] =
          t3_state_out.tags[t3_plan.way].lines[addr_sb_line(t3_op.addr)];
      t3_rebased.free = t3_state_out.free;
    end
  end

  // An op that passed a placement is forwarded on the row ahead with its own update of T2. Only a
  // read or an in-place write is forwarded from T2 or T3, and the tail that a write in place frees
  // is its only change to the free map. The T3 form leaves the first fit out of the T1 path.
  always_comb begin
    t3_forward = t3_state;
    if (t3_stale) begin
      t3_forward = t3_base;
      if (t3_plan.changes) begin
        t3_forward.tags[t3_plan.way].rrpv = t3_state.tags[t3_plan.way].rrpv;
        t3_forward.tags[t3_plan.way].lines[addr_sb_line(t3_op.addr)] =
            t3_state.tags[t3_plan.way].lines[addr_sb_line(t3_op.addr)];
        t3_forward.free = t3_base.free | t3_freed;
      end
    end
  end

  always_comb begin
    t2_forward = t2_stale ? t1_state : t2_state_out;
    if (t2_stale && t2_plan.changes) begin
      t2_forward.tags[t2_plan.way].rrpv = '0;
      t2_forward.tags[t2_plan.way].lines[addr_sb_line(t2.op.addr)] =
          t2_state_out.tags[t2_plan.way].lines[addr_sb_line(t2.op.addr)];
      t2_forward.free = t1_state.free | (t2_state_out.free & ~t2_state.free);
    end
  end

  // ROW LEFT IN T4
  // The placed run leaves the free map as the op enters T4. The row that T4 leaves is then a
  // register, which keeps the run's shift off the first fit of a passing op behind it.
  always_comb begin
    t3_final = t3_stale ? t3_rebased : t3_state_out;
    t3_final.free = t3_final.free & ~t3_run;
  end

  // T4 SEQUENCE
  // Dirty victims are read one per cycle ahead of the op's own access, which comes last.
  assign t4_set = addr_set(t4_op.addr);
  assign victim_phase = t4_valid && t4_ret.victims != '0;
  assign own_access = t4_valid && !victim_phase && t4_ret.access;
  assign own_ready = !t4_ret.pass || wb.free_valid;

  assign victim_sel = first_victim(t4_ret.victims);

  always_comb begin
    fg.valid = 1'b0;
    fg.req   = t4_ret.access_req;
    if (victim_phase) begin
      fg.valid       = wb.free_valid;
      fg.req         = '0;
      fg.req.set     = t4_set;
      fg.req.start   = t4_ret.victim_start[victim_sel];
      fg.req.size    = t4_ret.victim_size[victim_sel];
      fg.req.dst     = DST_WB;
      fg.req.dst_idx = TAG_ID_W'(wb.free_idx);
    end else if (own_access) begin
      fg.valid = own_ready;
      if (t4_ret.pass) begin
        fg.req.dst_idx = TAG_ID_W'(wb.free_idx);
      end
    end
  end

  // DATA ARRAY ACCESS OF THE NEXT CYCLE
  // The data array decodes its sub-arrays a cycle ahead, so T4 announces the access it will
  // present next, which is T3's unless T4 holds. A victim read is announced before it is known
  // whether a write-back entry will be free, and then comes only if one is.
  always_comb begin
    logic next_t4_valid;
    logic [VICTIMS-1:0] next_victims;
    logic [VICTIMS-1:0][SEG_IDX_W-1:0] next_victim_start;
    logic [VICTIMS-1:0][SIZE_W-1:0] next_victim_size;
    logic next_access;
    set_idx_t next_set;

    next_t4_valid = t4_valid;
    next_victims = t4_ret.victims;
    next_victim_start = t4_ret.victim_start;
    next_victim_size = t4_ret.victim_size;
    next_access = t4_ret.access;
    next_set = t4_set;
    fg.next_req = t4_ret.access_req;
    if (advance) begin
      next_t4_valid = t3_valid;
      next_victims = t3_retire.victims;
      next_victim_start = t3_retire.victim_start;
      next_victim_size = t3_retire.victim_size;
      next_access = t3_retire.access;
      next_set = addr_set(t3_op.addr);
      fg.next_req = t3_retire.access_req;
    end else if (victim_done) begin
      next_victims[victim_sel] = 1'b0;
    end

    fg.next_valid = next_t4_valid && (next_victims != '0 || next_access);
    if (next_victims != '0) begin
      fg.next_req = '0;
      fg.next_req.set = next_set;
      fg.next_req.dst = DST_WB;
      fg.next_req.start = next_victim_start[first_victim(next_victims)];
      fg.next_req.size = next_victim_size[first_victim(next_victims)];
    end
  end

  // NEXT FOREGROUND ACCESS
  // The compaction engine steers its row requests around this access. It is formed as if this
  // cycle had no stall, because only a forced row stalls, and that ends the engine's pass.
  always_comb begin
    logic [VICTIMS-1:0] victims_left;
    victims_left = t4_ret.victims;
    if (victim_phase && wb.free_valid) begin
      victims_left[victim_sel] = 1'b0;
    end

    engine.next_valid = 1'b0;
    engine.next_sub_base = t4_set[$clog2(SUBARRAYS)-1:0];
    engine.next_start = t4_ret.access_req.start;
    engine.next_size = t4_ret.access_req.size;
    if (t4_valid && (victim_phase || (own_access && !own_ready))) begin
      engine.next_valid = victims_left != '0 || t4_ret.access;
      if (victims_left != '0) begin
        engine.next_start = t4_ret.victim_start[first_victim(victims_left)];
        engine.next_size  = t4_ret.victim_size[first_victim(victims_left)];
      end
    end else begin
      engine.next_valid = t3_valid && t3_first_valid;
      engine.next_sub_base = addr_set(t3_op.addr) [$clog2(SUBARRAYS)-1:0];
      engine.next_start = t3_first_start;
      engine.next_size = t3_first_size;
    end
  end

  assign victim_done = victim_phase && fg.valid && !fg.stall;
  assign t4_done = t4_valid && !victim_phase && !(own_access && (fg.stall || !own_ready));
  assign hold4 = t4_valid && !t4_done;
  assign advance = !hold4;
  assign t1_move = advance && !t1_stall;

  // A write that is not stored takes its write-back entry with its own access.
  assign wb.alloc_valid = victim_done || (t4_done && t4_ret.pass);
  assign wb.alloc_addr = victim_phase ? line_addr_t'({t4_ret.victim_tag, t4_set, victim_sel})
      : t4_op.addr;
  assign wb.alloc_use_resv = t4_ret.use_resv;
  assign wb.resv_return = t4_done && t4_ret.resv_return;

  // The buffer watches the set's write-backs from the clean or flush's resolution on.
  assign wb.maint_done = t4_done && t4_op.kind == OP_MAINT && t4_ret.res == RES_DONE;
  assign wb.maint_set = t4_set;

  assign mshr.alloc_valid = t4_done && t4_ret.mshr_alloc;
  assign mshr.alloc_new = t4_ret.mshr_new;
  assign mshr.alloc_idx = t4_ret.mshr_idx;
  assign mshr.alloc_addr = t4_op.addr;
  assign mshr.alloc_write = t4_op.kind == OP_PWRITE;
  assign mshr.alloc_tag_id = t4_op.tag_id;
  assign mshr.alloc_strb = t4_op.strb;
  assign mshr.alloc_data = t4_op.data;

  assign engine.handoff_valid = t4_done && t4_ret.handoff;
  assign engine.handoff_op = t4_op;
  assign engine.handoff_tags = t4_final.tags;
  assign engine.handoff_free = t4_final.free;

  // RESOLUTION
  always_comb begin
    res.res          = '0;
    res.res.valid    = t4_done && t4_op.kind != OP_INIT;
    res.res.src      = t4_op.src;
    res.res.kind     = t4_op.kind;
    res.res.tag_id   = t4_op.tag_id;
    res.res.res      = t4_ret.res;
    res.res.reason   = t4_ret.reason;
    res.res.mshr_idx = t4_ret.mshr_idx;
    res.res.size     = t4_ret.res_size;
    res.res.addr     = t4_op.addr;
  end

  assign res.set_tags = t4_final.tags;
  assign res.free_map = t4_final.free;

  // STAGE REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t1.valid <= 1'b0;
      t2.valid <= 1'b0;
      t3_valid <= 1'b0;
      t4_valid <= 1'b0;
      t5_valid <= 1'b0;
      t5_loaded <= 1'b0;
      t5_hist  <= '0;
      t6_hist  <= '0;
      t7_hist  <= '0;
    end else begin
      if (t1_move) begin
        t1.valid <= granted.valid;
      end
      if (advance) begin
        t2.valid <= t1.valid && !t1_stall;
        t3_valid <= t2.valid;
        t4_valid <= t3_valid;
        t5_hist  <= hist[1];
        t6_hist  <= t5_hist;
        t7_hist  <= t6_hist;
      end
      t5_valid <= t4_done;
      t5_loaded <= t5_loaded || t4_done;
    end
  end

  always_ff @(posedge clk) begin
    if (t1_move) begin
      t1.from_engine <= granted.from_engine;
      t1.op          <= granted.op;
    end
  end

  // An op that follows a same-set op without a stall takes that op's updated state as it
  // leaves T2, which keeps the forwarding mux off the T2 decision path.
  always_ff @(posedge clk) begin
    if (t1_move) begin
      t2.from_engine <= t1.from_engine;
      t2.op          <= t1.op;
      t2_stale       <= t1_stale;
      t2_state       <= t1_ahead ? t2_forward : t1_state;
      t2_match       <= t1_match;
      t2_line_hit    <= t1_line_hit;
      t2_in_place    <= t1_in_place;
      t2_mshr_hit    <= mshr.lookup_hit;
      t2_mshr_idx    <= mshr.lookup_idx;
      t2_mshr_full   <= mshr.lookup_full;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      t3_op    <= t2.op;
      t3_plan  <= t2_plan;
      t3_state <= t2_state_out;
      t3_stale <= t2_stale;
      t3_freed <= t2_state_out.free & ~t2_state.free;
      t4_op    <= t3_op;
      t4_final <= t3_final;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      t4_ret <= t3_retire;
    end else if (victim_done) begin
      t4_ret.victims[victim_sel] <= 1'b0;
      if (t4_ret.use_resv) begin
        t4_ret.use_resv <= 1'b0;
      end else begin
        t4_ret.pool_need <= t4_ret.pool_need - WB_CNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (t4_done) begin
      t5_set          <= t4_set;
      t5_state        <= t4_final;
      t5_counted      <= t4_ret.changes && t4_op.kind != OP_INIT;
      t5_lines_before <= t4_lines_before;
      t5_free_before  <= t4_free_before;
    end
  end

  // OCCUPANCY DELTAS
  // The state before an op is counted as it enters T2, because an op written in place already
  // carries its own update into T3. An op that passed a placement counts from the row ahead. The
  // state after is counted from the row written in the cycle before, to keep the counts off the
  // T4 paths.
  always_ff @(posedge clk) begin
    if (advance) begin
      t3_lines_before <= valid_lines(t2_state.tags);
      t3_free_before  <= SEG_CNT_W'($countones(t2_state.free));
      t4_lines_before <= t3_stale ? valid_lines(t3_base.tags) : t3_lines_before;
      t4_free_before  <= t3_stale ? SEG_CNT_W'($countones(t3_base.free)) : t3_free_before;
    end
  end

  assign t5_lines_after = valid_lines(t5_state.tags);
  assign t5_free_after  = SEG_CNT_W'($countones(t5_state.free));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delta_valid <= 1'b0;
    end else begin
      delta_valid <= t5_valid && t5_counted;
    end
  end

  always_ff @(posedge clk) begin
    lines_delta <= LINES_DELTA_W'(t5_lines_after) - LINES_DELTA_W'(t5_lines_before);
    segs_delta  <= SEGS_DELTA_W'(t5_free_before) - SEGS_DELTA_W'(t5_free_after);
  end

endmodule
