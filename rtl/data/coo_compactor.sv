// Compaction engine: takes an operation that found no run and evicts until it can be placed.
module coo_compactor
  import coo_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    // Compaction enable is not read until in-place compaction is built.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t                               cfg,
    /* verilator lint_on UNUSEDSIGNAL */
          coo_engine_if.engine                engine,
          coo_op_if.source                    engine_op,
          coo_res_if.sink                     res,
          coo_bg_if.engine                    bg,
          coo_status_if.engine                status_out,
    input logic                [WB_CNT_W-1:0] pool_avail
);

  typedef enum logic [2:0] {
    IDLE      = 3'd0,
    ANALYZE   = 3'd1,  // residency and usable segments from the held state
    CHOOSE    = 3'd2,  // first fit, then EVICT or PLACE
    ISSUE     = 3'd3,
    WAIT      = 3'd4,
    POOL_WAIT = 3'd5
  } state_t;

  state_t state;
  op_t held_op;
  set_tags_t held_tags;
  free_map_t held_free;
  logic need_tag_q;
  free_map_t usable_map_q;
  logic pool_wait_q;
  logic op_valid_q;
  op_t op_q;

  tag_t held_tag;
  logic [SB_LINE_W-1:0] held_line;
  logic [WAYS-1:0] way_valid;
  logic [WAYS-1:0] way_resident;
  line_state_t old_line;
  logic free_old_run;
  free_map_t old_run;
  free_map_t usable_map;
  logic need_tag;
  logic fits;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEG_IDX_W-1:0] fit_start;  // the pipeline picks the run itself at PLACE
  /* verilator lint_on UNUSEDSIGNAL */
  op_t evict_op;
  op_t place_op;
  logic own_result;
  logic result_replay;

  // RESIDENCY
  assign held_tag  = addr_tag(held_op.addr);
  assign held_line = addr_sb_line(held_op.addr);

  always_comb begin
    old_line = '0;
    for (int way = 0; way < WAYS; way++) begin
      way_valid[way] = 1'b0;
      for (int line = 0; line < SB_LINES; line++) begin
        way_valid[way] |= held_tags[way].lines[line].valid;
      end
      way_resident[way] = way_valid[way] && held_tags[way].tag == held_tag;
      if (way_resident[way]) begin
        old_line |= held_tags[way].lines[held_line];
      end
    end
  end

  assign need_tag = !(|way_resident) && &way_valid;

  // USABLE SEGMENTS
  // A write or commit gives up its own old run when it moves, so that run counts as free.
  assign free_old_run = (held_op.kind == OP_WRITE || held_op.kind == OP_COMMIT) && old_line.valid;

  always_comb begin
    for (int seg = 0; seg < SEGS; seg++) begin
      old_run[seg] = seg >= int'(old_line.start) && seg < int'(old_line.start) + int'(old_line.size);
    end
  end

  assign usable_map = free_old_run ? held_free | old_run : held_free;

  // FIRST FIT
  coo_seg_alloc #(
      .SEGS(SEGS)
  ) u_fit (
      .free_map(usable_map_q),
      .size    (held_op.size),
      .found   (fits),
      .start   (fit_start)
  );

  // OPERATIONS
  always_comb begin
    evict_op = '0;
    evict_op.kind = OP_EVICT;
    evict_op.src = SRC_ENGINE;
    evict_op.addr = held_op.addr;
    evict_op.evict_mode = need_tag_q ? EVICT_SBLOCK : EVICT_LINE;

    place_op = held_op;
    place_op.kind = OP_PLACE;
    place_op.orig_kind = held_op.kind;
  end

  // RESOLUTIONS
  // Only the engine sends PLACE, and an EVICT resolution is told apart by its source.
  assign own_result = res.res.valid && res.res.kind == op_q.kind
      && (op_q.kind == OP_PLACE || res.res.src == SRC_ENGINE);
  assign result_replay = res.res.res == RES_REPLAY;

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      pool_wait_q <= 1'b0;
      op_valid_q <= 1'b0;
    end else begin
      case (state)
        IDLE: begin
          if (engine.handoff_valid) begin
            state <= ANALYZE;
          end
        end

        ANALYZE: begin
          state <= CHOOSE;
        end

        CHOOSE: begin
          state <= ISSUE;
          op_valid_q <= 1'b1;
          if (!need_tag_q && fits) begin
            pool_wait_q <= 1'b0;
          end
        end

        ISSUE: begin
          if (engine_op.ready) begin
            state <= WAIT;
            op_valid_q <= 1'b0;
          end
        end

        WAIT: begin
          if (own_result) begin
            if (op_q.kind == OP_PLACE && !result_replay) begin
              state <= IDLE;
            end else if (result_replay && res.res.reason == RSN_WB_POOL) begin
              state <= POOL_WAIT;
              pool_wait_q <= 1'b1;
            end else begin
              state <= ANALYZE;
              if (!result_replay) begin
                pool_wait_q <= 1'b0;
              end
            end
          end
        end

        POOL_WAIT: begin
          if (pool_avail >= WB_CNT_W'(WB_POOL)) begin
            state <= ANALYZE;
          end
        end

        default: begin
          state <= IDLE;
        end
      endcase
    end
  end

  // HELD OPERATION AND SET STATE
  always_ff @(posedge clk) begin
    if (state == IDLE && engine.handoff_valid) begin
      held_op   <= engine.handoff_op;
      held_tags <= engine.handoff_tags;
      held_free <= engine.handoff_free;
    end else if (state == WAIT && own_result) begin
      held_tags <= res.set_tags;
      held_free <= res.free_map;
    end

    if (state == ANALYZE) begin
      need_tag_q   <= need_tag;
      usable_map_q <= usable_map;
    end

    if (state == CHOOSE) begin
      op_q <= !need_tag_q && fits ? place_op : evict_op;
    end
  end

  // OUTPUTS
  assign engine.idle = state == IDLE;
  assign engine_op.valid = op_valid_q;
  assign engine_op.op = op_q;

  assign status_out.engine_busy = state != IDLE;
  assign status_out.engine_pool_wait = pool_wait_q;
  assign status_out.resv_valid = state != IDLE;
  assign status_out.resv_set = addr_set(held_op.addr);
  assign status_out.lock_valid = 1'b0;
  assign status_out.lock_set = '0;

  assign bg.valid = '0;
  assign bg.write = '0;
  assign bg.force_grant = '0;
  assign bg.set = '0;
  assign bg.row = '0;
  assign bg.wdata = '0;

endmodule
