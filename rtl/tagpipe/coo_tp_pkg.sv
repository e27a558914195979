// Stage records and helpers shared by the tag pipeline stages.
package coo_tp_pkg;
  import coo_pkg::*;

  localparam int unsigned HIST_STAGES = 5;  // T3 to T7
  localparam int unsigned VICTIMS = SB_LINES;
  localparam int unsigned LINE_CNT_W = 6;  // 0 to 32 valid lines in a set
  localparam int unsigned SEG_CNT_W = 7;  // 0 to 64 free segments
  localparam int unsigned LINES_DELTA_W = 7;
  localparam int unsigned SEGS_DELTA_W = 8;

  // Eviction pool identities: the engine, the maintenance port, each MSHR, each request table entry
  localparam int unsigned POOL_MSHR_BASE = 2;
  localparam int unsigned POOL_RT_BASE = POOL_MSHR_BASE + MSHRS;
  localparam int unsigned POOL_IDS = POOL_RT_BASE + RT_ENTRIES;  // 98
  localparam int unsigned POOL_ID_W = $clog2(POOL_IDS);

  // RECORDS
  typedef struct packed {
    set_tags_t tags;
    free_map_t free;
  } set_state_t;

  typedef struct packed {
    logic valid;
    logic from_engine;  // granted on the engine port, so locks do not apply
    op_t  op;
  } stage_op_t;

  typedef struct packed {
    logic [S_ID_W-1:0]   axi_id;
    logic [TAG_ID_W-1:0] tag_id;  // request table entry of the read
    logic                valid;
  } hist_t;

  // Outcome of T2, refined by T3
  typedef struct packed {
    res_kind_t             res;
    rsn_t                  reason;
    logic                  changes;       // the row is written at T4
    logic                  alloc;         // changes more than RRPV
    logic                  place;         // needs a run at T3
    logic                  line_busy;     // same-line interlock
    logic                  read_hold;     // same-ID window
    logic                  by_lock;       // replayed by the compaction lock of the set
    logic [WAY_W-1:0]      way;
    logic                  keep_start;    // written in place
    logic                  new_sblock;
    logic                  evict_sblock;
    logic                  evict_line;
    logic                  clean;         // clears the dirty bits of the way
    logic                  pass;          // written back without being stored
    logic [SB_LINE_W-1:0]  evict_idx;
    logic [RRPV_W-1:0]     age;
    logic [WAYS-1:0]       resident;
    free_map_t             place_runs;    // old run and victim runs, free for a placement
    logic                  line_dirty;
    logic [WB_CNT_W-1:0]   pool_need;
    logic                  use_resv;
    logic                  resv_return;
    logic                  resv_victim;   // pays a first dirty victim, else returns, found in T3
    logic                  mshr_alloc;
    logic                  mshr_new;
    logic [MSHR_IDX_W-1:0] mshr_idx;
    data_dst_t             read_dst;
    logic [SEG_IDX_W-1:0]  hit_start;
    logic [SIZE_W-1:0]     hit_size;
  } plan_t;

  // T4 register contents
  typedef struct packed {
    res_kind_t                         res;
    rsn_t                              reason;
    logic                              changes;
    logic                              line_busy;
    logic                              read_hold;
    logic                              by_lock;
    logic                              handoff;
    logic [VICTIMS-1:0]                victims;
    tag_t                              victim_tag;
    logic [VICTIMS-1:0][SEG_IDX_W-1:0] victim_start;
    logic [VICTIMS-1:0][SIZE_W-1:0]    victim_size;
    logic [WB_CNT_W-1:0]               pool_need;
    logic                              use_resv;
    logic                              resv_return;
    logic                              mshr_alloc;
    logic                              mshr_new;
    logic [MSHR_IDX_W-1:0]             mshr_idx;
    logic access;                                     // own foreground access
    logic                              pass;          // own access goes to the write-back buffer
    fg_req_t                           access_req;
    logic [SIZE_W-1:0]                 res_size;
  } retire_t;

  // HELPERS
  function automatic logic may_allocate(op_kind_t kind);
    return !(kind inside {OP_READ, OP_PWRITE, OP_RELEASE});
  endfunction

  function automatic free_map_t run_mask(logic [SEG_IDX_W-1:0] start, logic [SIZE_W-1:0] size);
    free_map_t run;
    run = free_map_t'((SEGS'(1) << size) - SEGS'(1));
    return run << start;
  endfunction

  function automatic logic sblock_resident(line_state_t [SB_LINES-1:0] lines);
    logic any;
    any = 1'b0;
    for (int line = 0; line < SB_LINES; line++) begin
      any |= lines[line].valid;
    end
    return any;
  endfunction

  function automatic free_map_t sblock_runs(line_state_t [SB_LINES-1:0] lines);
    free_map_t runs;
    runs = '0;
    for (int line = 0; line < SB_LINES; line++) begin
      if (lines[line].valid) begin
        runs |= run_mask(lines[line].start, lines[line].size);
      end
    end
    return runs;
  endfunction

  function automatic logic [SB_LINE_W-1:0] first_victim(logic [VICTIMS-1:0] victims);
    logic [SB_LINE_W-1:0] first;
    first = '0;
    for (int line = VICTIMS - 1; line >= 0; line--) begin
      if (victims[line]) begin
        first = SB_LINE_W'(line);
      end
    end
    return first;
  endfunction

  // Only these outcomes write lines back. The victim count of T2 is formed for every op, so it
  // is not a pool need by itself. The function reads four flags of the plan.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic uses_pool(plan_t plan);
    return plan.evict_sblock || plan.evict_line || plan.clean || plan.pass;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // The front-end and commit ports carry one operation of a request table entry at a time, so
  // they share the entry's identity.
  function automatic logic [POOL_ID_W-1:0] pool_id(op_src_t src, logic [TAG_ID_W-1:0] tag);
    case (src)
      SRC_MAINT: return POOL_ID_W'(1);
      SRC_MSHR: return POOL_ID_W'(POOL_MSHR_BASE) + POOL_ID_W'(tag[MSHR_IDX_W-1:0]);
      SRC_FRONT, SRC_COMMIT: return POOL_ID_W'(POOL_RT_BASE) + POOL_ID_W'(tag);
      default: return '0;
    endcase
  endfunction

  function automatic op_src_t pool_src(logic [POOL_ID_W-1:0] id);
    if (id == '0) return SRC_ENGINE;
    if (id == POOL_ID_W'(1)) return SRC_MAINT;
    if (id < POOL_ID_W'(POOL_RT_BASE)) return SRC_MSHR;
    return SRC_FRONT;
  endfunction

  function automatic logic [TAG_ID_W-1:0] pool_tag(logic [POOL_ID_W-1:0] id);
    if (id < POOL_ID_W'(POOL_MSHR_BASE)) return '0;
    if (id < POOL_ID_W'(POOL_RT_BASE)) return TAG_ID_W'(id - POOL_ID_W'(POOL_MSHR_BASE));
    return TAG_ID_W'(id - POOL_ID_W'(POOL_RT_BASE));
  endfunction

  function automatic logic [LINE_CNT_W-1:0] valid_lines(set_tags_t tags);
    logic [LINE_CNT_W-1:0] count;
    count = '0;
    for (int way = 0; way < WAYS; way++) begin
      for (int line = 0; line < SB_LINES; line++) begin
        count += LINE_CNT_W'(tags[way].lines[line].valid);
      end
    end
    return count;
  endfunction

endpackage
