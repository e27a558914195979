// T2 hit, miss, victim and credit decisions of the tag pipeline.
module coo_tp_decide
  import coo_pkg::*;
  import coo_tp_pkg::*;
(
    // Payload and response fields of the op are not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  op_t                          op,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         from_engine,
    input  logic                         alloc_en,
    input  set_state_t                   state,
    input  logic       [       WAYS-1:0] match,
    input  logic                         line_hit,
    input  logic                         in_place,      // T1 judged it a write in place
    input  logic                         mshr_hit,
    input  logic       [ MSHR_IDX_W-1:0] mshr_hit_idx,
    input  logic                         mshr_full,
    input  logic       [      MSHRS-1:0] mshr_free,     // free_vec less T3 and T4 claims
    input  logic                         lock_valid,
    input  logic                         read_lock,     // the CCOMMIT has left T2
    input  set_idx_t                     lock_set,
    input  logic                         resv_valid,
    input  set_idx_t                     resv_set,
    input  hist_t      [HIST_STAGES-1:0] hist,
    input  logic                         same_id_held,  // window matched while held in T1
    output plan_t                        plan,
    output set_state_t                   state_out
);

  set_idx_t                                 set;
  logic      [ SB_LINE_W-1:0]               line;
  logic      [     WAY_W-1:0]               hit_way;
  logic      [ SEG_IDX_W-1:0]               hit_start;
  logic      [    SIZE_W-1:0]               hit_size;
  logic      [      WAYS-1:0]               resident;
  logic      [      WAYS-1:0]               free_ways;
  logic      [     WAY_W-1:0]               free_way;
  logic                                     locked;
  logic                                     read_locked;
  logic                                     reserved;
  logic                                     same_id;
  logic                                     grows;
  logic                                     mshr_found;
  logic      [MSHR_IDX_W-1:0]               mshr_free_idx;

  // Placement target
  logic                                     target_found;
  logic      [     WAY_W-1:0]               target_way;
  logic                                     target_new;
  logic                                     target_victim;
  logic                                     place_alloc;
  logic                                     in_place_ok;

  // RRIP victims
  logic      [      WAYS-1:0]               place_cand;
  logic      [      WAYS-1:0]               evict_cand;
  logic      [     WAY_W-1:0]               place_victim;
  logic      [    RRPV_W-1:0]               place_age;
  logic      [     WAY_W-1:0]               evict_victim;
  logic      [    RRPV_W-1:0]               evict_age;
  logic                                     line_found;
  logic                                     evict_whole;
  logic      [     WAY_W-1:0]               evict_way;
  logic      [     WAY_W-1:0]               line_way;
  // A single line is evicted without ageing the set, so its age is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [    RRPV_W-1:0]               line_age;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ SB_LINE_W-1:0]               line_idx;
  logic      [      WAYS-1:0]               line_cand;
  logic      [      WAYS-1:0]               sized_ways;
  logic      [      WAYS-1:0][SB_LINES-1:0] sized;
  logic      [      WAYS-1:0][         2:0] dirty_count;

  logic      [           2:0]               victim_need;
  logic      [      WAYS-1:0][         2:0] way_need;
  free_map_t [      WAYS-1:0]               way_runs;
  free_map_t                                hit_run;
  logic                                     is_install;
  logic                                     no_evict;
  logic                                     miss_pass;  // allocation disabled, written back instead
  logic                                     miss_drop;  // allocation disabled, clean fill dropped
  logic      [     WAY_W-1:0]               maint_way;
  logic                                     maint_resident;

  assign set  = addr_set(op.addr);
  assign line = addr_sb_line(op.addr);

  // WAY STATUS
  always_comb begin
    hit_way = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (match[way]) begin
        hit_way = WAY_W'(way);
      end
    end
  end

  assign hit_start = state.tags[hit_way].lines[line].start;
  assign hit_size = state.tags[hit_way].lines[line].size;
  assign grows = op.size > hit_size;

  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      resident[way] = sblock_resident(state.tags[way].lines);
    end
  end

  assign free_ways = ~resident;

  always_comb begin
    free_way = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (free_ways[way]) begin
        free_way = WAY_W'(way);
      end
    end
  end

  // RRIP VICTIM
  function automatic logic [WAY_W+RRPV_W-1:0] rrip_victim(set_tags_t tags, logic [WAYS-1:0] cand);
    logic [RRPV_W-1:0] top;
    logic [ WAY_W-1:0] victim;
    top = '0;
    for (int way = 0; way < WAYS; way++) begin
      if (cand[way] && tags[way].rrpv > top) begin
        top = tags[way].rrpv;
      end
    end
    victim = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (cand[way] && tags[way].rrpv == top) begin
        victim = WAY_W'(way);
      end
    end
    return {victim, RRPV_MAX - top};
  endfunction

  assign place_cand = resident;
  assign evict_cand = resident & ~match;
  assign {place_victim, place_age} = rrip_victim(state.tags, place_cand);
  assign {evict_victim, evict_age} = rrip_victim(state.tags, evict_cand);

  // Lines of size 1 or more in other super-blocks: highest RRPV, then lowest way, then lowest line.
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      for (int sub = 0; sub < SB_LINES; sub++) begin
        sized[way][sub] = state.tags[way].lines[sub].valid && state.tags[way].lines[sub].size != '0;
      end
      sized_ways[way] = |sized[way];
    end
  end

  assign line_cand = evict_cand & sized_ways;
  assign line_found = |line_cand;
  assign {line_way, line_age} = rrip_victim(state.tags, line_cand);

  always_comb begin
    line_idx = '0;
    for (int sub = SB_LINES - 1; sub >= 0; sub--) begin
      if (sized[line_way][sub]) begin
        line_idx = SB_LINE_W'(sub);
      end
    end
  end

  // DIRTY LINES BY WAY
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      dirty_count[way] = '0;
      for (int sub = 0; sub < SB_LINES; sub++) begin
        dirty_count[way] += 3'(state.tags[way].lines[sub].valid && state.tags[way].lines[sub].dirty);
      end
    end
  end

  // RUNS COUNTED FREE
  // Only a placement needs these before its first fit. The runs that an eviction or a flush
  // frees are found in T3 from the way and line chosen here.
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      way_runs[way] = sblock_runs(state.tags[way].lines);
    end
  end

  assign hit_run = run_mask(hit_start, hit_size);

  // PLACEMENT TARGET
  assign no_evict = op.kind == OP_PLACE;
  assign is_install = op.kind == OP_INSTALL
      || (op.kind inside {OP_PLACE, OP_CCOMMIT} && op.orig_kind == OP_INSTALL);

  always_comb begin
    target_found  = 1'b1;
    target_way    = hit_way;
    target_new    = 1'b0;
    target_victim = 1'b0;
    if (|match) begin
      target_way = hit_way;
    end else if (|free_ways) begin
      target_way = free_way;
      target_new = 1'b1;
    end else if (!no_evict) begin
      target_way    = place_victim;
      target_new    = 1'b1;
      target_victim = 1'b1;
    end else begin
      target_found = 1'b0;
    end
  end

  assign place_alloc = !(line_hit && !grows);
  assign in_place_ok = in_place && !place_alloc;

  // CREDITS AND LOCKS
  assign locked = lock_valid && lock_set == set && !from_engine;
  assign read_locked = locked && read_lock;
  assign reserved = resv_valid && resv_set == set && !from_engine;

  // A copy with the read's own table entry is its own earlier pass and is never matched.
  always_comb begin
    same_id = same_id_held;
    for (int stage = 0; stage < HIST_STAGES; stage++) begin
      same_id |= hist[stage].valid && hist[stage].axi_id == op.axi_id
          && hist[stage].tag_id != op.tag_id;
    end
  end

  always_comb begin
    mshr_free_idx = '0;
    for (int index = MSHRS - 1; index >= 0; index--) begin
      if (mshr_free[index]) begin
        mshr_free_idx = MSHR_IDX_W'(index);
      end
    end
  end

  assign mshr_found = |mshr_free;

  assign evict_whole = (op.evict_mode == EVICT_SBLOCK || !line_found) && |evict_cand;
  assign evict_way = evict_whole ? evict_victim : line_way;

  // ALLOCATION DISABLED
  assign miss_pass = !alloc_en && !line_hit
      && (op.kind inside {OP_WRITE, OP_COMMIT} || (op.kind == OP_INSTALL && op.dirty));
  assign miss_drop = !alloc_en && op.kind == OP_INSTALL && !op.dirty;

  // MAINTENANCE
  assign maint_way = op.way;
  assign maint_resident = resident[maint_way];

  // DIRTY VICTIMS
  // Only their number is needed here, for the pool check. T3 finds the lines themselves. The
  // need is formed for every way before the victim is known, to keep the count off the search.
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      way_need[way] = dirty_count[way];
      if (is_install && dirty_count[way] != '0) begin
        way_need[way] = dirty_count[way] - 3'd1;
      end
    end
  end

  always_comb begin
    victim_need = '0;
    if (op.kind == OP_MAINT) begin
      victim_need = way_need[maint_way];
    end else if (op.kind == OP_EVICT) begin
      if (evict_whole) begin
        victim_need = way_need[evict_victim];
      end else if (line_found) begin
        victim_need = 3'(state.tags[line_way].lines[line_idx].dirty);
      end
    end else if (target_victim) begin
      victim_need = way_need[place_victim];
    end
  end

  // An INSTALL pays its first dirty victim with its own fill reservation.
  always_comb begin
    plan.pool_need = WB_CNT_W'(victim_need);
    if (miss_pass) begin
      plan.pool_need = WB_CNT_W'(op.kind != OP_INSTALL);
    end
  end

  // T3 checks the need against the pool once the first fit has found a run, so an op that goes
  // to the engine never waits for the pool.
  assign plan.by_lock = op.kind inside {OP_READ, OP_PWRITE} ? read_locked : locked;

  // OUTCOME
  always_comb begin
    plan.res          = RES_DONE;
    plan.reason       = RSN_NONE;
    plan.changes      = 1'b0;
    plan.alloc        = 1'b0;
    plan.place        = 1'b0;
    plan.line_busy    = 1'b0;
    plan.read_hold    = 1'b0;
    plan.way          = hit_way;
    plan.keep_start   = 1'b0;
    plan.new_sblock   = 1'b0;
    plan.evict_sblock = 1'b0;
    plan.evict_line   = 1'b0;
    plan.clean        = 1'b0;
    plan.pass         = 1'b0;
    plan.evict_idx    = '0;
    plan.age          = '0;
    plan.resident     = resident;
    plan.line_dirty   = 1'b1;
    plan.use_resv     = 1'b0;
    plan.resv_return  = 1'b0;
    plan.resv_victim  = 1'b0;
    plan.mshr_alloc   = 1'b0;
    plan.mshr_new     = 1'b0;
    plan.mshr_idx     = mshr_hit_idx;
    plan.read_dst     = DST_NONE;
    plan.hit_start    = hit_start;
    plan.hit_size     = hit_size;

    case (op.kind)
      OP_INIT: begin
        plan.changes = 1'b1;
        plan.alloc   = 1'b1;
      end

      OP_READ: begin
        if (read_locked) begin
          plan.res    = RES_REPLAY;
          plan.reason = RSN_SET_LOCKED;
        end else if (same_id) begin
          plan.res    = RES_REPLAY;
          plan.reason = RSN_SAME_ID;
        end else if (line_hit) begin
          plan.res      = RES_HIT;
          plan.changes  = 1'b1;
          plan.read_dst = DST_R;
        end else if (mshr_hit && mshr_full) begin
          plan.res    = RES_REPLAY;
          plan.reason = RSN_MSHR_BUSY;
        end else if (mshr_hit) begin
          plan.res        = RES_MISS;
          plan.mshr_alloc = 1'b1;
        end else if (mshr_found) begin
          plan.res        = RES_MISS;
          plan.mshr_alloc = 1'b1;
          plan.mshr_new   = 1'b1;
          plan.mshr_idx   = mshr_free_idx;
        end else begin
          plan.res    = RES_REPLAY;
          plan.reason = RSN_MSHR_FULL;
        end
        plan.read_hold = plan.res != RES_HIT;
        plan.line_busy = plan.mshr_alloc;
      end

      // The first pass of a partial write only reads its line, so it passes a lock as a read does.
      OP_PWRITE: begin
        if (read_locked) begin
          plan.res    = RES_REPLAY;
          plan.reason = RSN_SET_LOCKED;
        end else if (mshr_hit) begin
          plan.res    = RES_REPLAY;
          plan.reason = RSN_MSHR_BUSY;
        end else if (line_hit) begin
          plan.res      = RES_MERGE_READ;
          plan.changes  = 1'b1;
          plan.read_dst = DST_MERGE;
        end else if (mshr_found) begin
          plan.res        = RES_MISS;
          plan.mshr_alloc = 1'b1;
          plan.mshr_new   = 1'b1;
          plan.mshr_idx   = mshr_free_idx;
        end else begin
          plan.res    = RES_REPLAY;
          plan.reason = RSN_MSHR_FULL;
        end
        plan.line_busy = plan.mshr_alloc;
      end

      OP_WRITE, OP_COMMIT, OP_INSTALL, OP_PLACE: begin
        if (locked) begin
          plan.res    = RES_REPLAY;
          plan.reason = RSN_SET_LOCKED;
        end else if (mshr_hit && (op.kind inside {OP_WRITE, OP_COMMIT})) begin
          plan.res    = RES_REPLAY;
          plan.reason = RSN_MSHR_BUSY;
        end else if (miss_drop) begin
          plan.resv_return = 1'b1;
        end else if (miss_pass) begin
          plan.pass     = 1'b1;
          plan.use_resv = op.kind == OP_INSTALL;
        end else if (reserved && place_alloc) begin
          plan.res    = RES_REPLAY;
          plan.reason = RSN_SET_LOCKED;
        end else if (in_place && !in_place_ok) begin
          plan.res = RES_REPLAY;
        end else if (!target_found) begin
          plan.res = RES_REPLAY;
        end else begin
          plan.changes = 1'b1;
          plan.alloc = !in_place_ok;
          plan.place = 1'b1;
          plan.way = target_way;
          plan.keep_start = line_hit && !grows;
          plan.new_sblock = target_new;
          plan.evict_sblock = target_victim;
          plan.age = target_victim ? place_age : '0;
          plan.line_dirty = is_install ? op.dirty : 1'b1;
          plan.resv_victim = is_install;
        end
        plan.line_busy = is_install;
      end

      OP_RELEASE: begin
        if (locked) begin
          plan.res    = RES_REPLAY;
          plan.reason = RSN_SET_LOCKED;
        end else begin
          plan.resv_return = 1'b1;
        end
        plan.line_busy = 1'b1;
      end

      OP_EVICT: begin
        if (|evict_cand) begin
          plan.changes      = 1'b1;
          plan.alloc        = 1'b1;
          plan.way          = evict_way;
          plan.evict_sblock = evict_whole;
          plan.evict_line   = !evict_whole;
          plan.evict_idx    = line_idx;
          plan.age          = evict_whole ? evict_age : '0;
          plan.resident     = evict_cand;
        end
      end

      OP_CCOMMIT: begin
        plan.changes     = 1'b1;
        plan.alloc       = 1'b1;
        plan.resv_return = is_install;
        plan.line_busy   = is_install;
      end

      // A clean or flush is planned like an eviction of its way that keeps or drops the lines.
      OP_MAINT: begin
        if (locked) begin
          plan.res    = RES_REPLAY;
          plan.reason = RSN_SET_LOCKED;
        end else if (maint_resident) begin
          plan.changes      = op.flush || dirty_count[maint_way] != '0;
          plan.way          = maint_way;
          plan.evict_sblock = op.flush;
          plan.clean        = !op.flush;
        end
        plan.alloc = 1'b1;
      end

      default: begin
      end
    endcase
  end

  // The first fit in T3 uses these only for a placement, so they need no outcome here.
  assign plan.place_runs = (line_hit ? hit_run : '0) | (target_victim ? way_runs[place_victim] : '0);

  // IN-PLACE UPDATE
  // Hits change only the hit way's RRPV, so their state is forwarded from T3 without a stall.
  // A write in place also takes its new line entry and frees its tail here, because the op
  // behind it takes this state. T3 repeats the same update, with the same result.
  // The conditions repeat the outcome's own for these cases, so the state skips its credit checks.
  logic read_update;
  logic write_update;

  assign read_update = line_hit && ((op.kind == OP_READ && !same_id && !read_locked)
      || (op.kind == OP_PWRITE && !mshr_hit && !read_locked));
  assign write_update = in_place_ok && !locked && !mshr_hit && op.kind inside {OP_WRITE, OP_COMMIT};

  always_comb begin
    state_out = state;
    if (read_update) begin
      state_out.tags[hit_way].rrpv = '0;
    end
    if (write_update) begin
      state_out.tags[hit_way].rrpv = '0;
      state_out.tags[hit_way].lines[line] = '{
          valid: 1'b1,
          dirty: 1'b1,
          start: hit_start,
          size: op.size
      };
      state_out.free = state.free | (hit_run & ~run_mask(hit_start, op.size));
    end
  end

endmodule
