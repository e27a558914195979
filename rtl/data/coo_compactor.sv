// Compaction engine: takes an operation that found no run, then evicts or compacts its set until it fits.
module coo_compactor
  import coo_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    // Only the compaction enable is read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cfg_t                               cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           coo_engine_if.engine                engine,
           coo_op_if.source                    engine_op,
           coo_res_if.sink                     res,
           coo_bg_if.engine                    bg,
           coo_status_if.engine                status_out,
    input  logic                [WB_CNT_W-1:0] pool_avail,
    output logic                               compaction_done,
    output logic                               compaction_stall
);

  localparam int unsigned ROWS = SEGS / BANKS;
  localparam int unsigned ENTRIES = WAYS * SB_LINES;
  localparam int unsigned COUNT_W = SEG_IDX_W + 1;
  localparam int unsigned LAYOUT_FREE_LSB = ENTRIES * SEG_IDX_W;  // 192
  localparam int unsigned LAYOUT_WAY_LSB = LAYOUT_FREE_LSB + SEGS;  // 256
  localparam int unsigned LAYOUT_NEW_WAY = LAYOUT_WAY_LSB + WAY_W;  // 259
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned SUB_W = $clog2(SUBARRAYS);
  localparam int unsigned SOURCES = 2 ** $bits(op_src_t);
  localparam int unsigned SRC_W = $bits(op_src_t);
  localparam int unsigned TURN_HOLD = 32;  // idle cycles the turn waits for its source
  localparam int unsigned HOLD_W = $clog2(TURN_HOLD);

  typedef enum logic [2:0] {
    IDLE      = 3'd0,
    ANALYZE   = 3'd1,  // residency and usable segments from the held state
    MEASURE   = 3'd2,  // first fit and free segment count
    CHOOSE    = 3'd3,  // EVICT, PLACE or lock, or the verdict on a locked set
    ISSUE     = 3'd4,
    WAIT      = 3'd5,
    POOL_WAIT = 3'd6,
    COMPACT   = 3'd7
  } state_t;

  state_t state;
  op_t held_op;
  set_tags_t held_tags;
  free_map_t held_free;
  logic need_tag_q;
  free_map_t usable_map_q;
  logic fits_q;
  logic enough_q;
  logic [WAY_W-1:0] held_way_q;
  logic new_way_q;
  logic op_valid_q;
  op_t op_q;

  // Compaction progress
  logic lock_q;
  logic stale_q;  // the set state changed after ANALYZE read it
  logic lock_reads_q;
  logic reads_held_q;  // the front end has held the set's reads for a cycle
  logic stall_seen_q;
  logic done_q;
  logic layout_done_q;
  logic commit_sent_q;
  logic commit_done_q;
  logic writing_q;
  logic pack_q;
  logic pack_go_q;  // the row in pack_row_q may be packed
  logic pack_step;
  logic [ROW_W-1:0] pack_row_q;
  logic [ROW_W-1:0] pack_row_next;
  logic [ROW_W-1:0] reach_q;  // old rows above a new row that its segments can come from
  logic [ROW_W:0] pack_need;
  logic [COUNT_W-1:0] spare;  // non-live segments, plus 3 to round up to rows
  logic [ROWS-1:0] rows_read;
  logic [ROWS-1:0] read_prefix;  // this row and every row below it are read in every bank
  logic [ROW_W-1:0] last_write_row;
  logic [ROW_W-1:0] last_write_row_q;
  logic lock_ending_q;
  logic [1:0] ending_age_q;
  logic lock_open_q;

  tag_t held_tag;
  logic [SB_LINE_W-1:0] held_line;
  logic [WAYS-1:0] way_valid;
  logic [WAYS-1:0] way_resident;
  logic [WAY_W-1:0] resident_way;
  logic [WAY_W-1:0] free_way;
  logic [WAY_W-1:0] held_way;
  line_state_t old_line;
  logic free_old_run;
  free_map_t old_run;
  free_map_t usable_map;
  logic need_tag;
  logic fits;
  logic [COUNT_W-1:0] usable_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEG_IDX_W-1:0] fit_start;  // the pipeline picks the run itself at PLACE
  /* verilator lint_on UNUSEDSIGNAL */
  op_t evict_op;
  op_t place_op;
  op_t commit_op;
  logic own_result;
  logic result_replay;
  logic set_result;
  logic commit_result;
  logic compact_pick;
  logic compact_ok;
  logic start_reads;
  logic finish;
  logic start_write;
  logic send_commit;

  // Layout and set buffer
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0][SEG_IDX_W-1:0] entry_start;
  logic [ENTRIES-1:0][SIZE_W-1:0] entry_size;
  logic [ENTRIES-1:0] entry_held;
  logic layout_ready;
  logic [ENTRIES-1:0][SEG_IDX_W-1:0] new_start;
  logic [COUNT_W-1:0] used;
  free_map_t new_free;
  free_map_t moved;
  logic [BANKS-1:0][ROWS-1:0] read_rows;
  logic [BANKS-1:0][ROWS-1:0] write_rows;
  logic [ROWS-1:0] packed_rows;
  logic [ROWS-1:0] write_ready;
  logic port_load;
  logic port_last;
  logic port_near_end;
  logic port_tail;
  logic [BANKS-1:0][ROWS-1:0] port_remaining;
  logic [BANKS-1:0] port_valid;
  logic [BANKS-1:0][$clog2(ROWS)-1:0] port_row;
  logic [BANKS-1:0] port_force;
  logic [BANKS-1:0] port_next_valid;
  logic [BANKS-1:0][$clog2(ROWS)-1:0] port_next_row;
  logic [BANKS-1:0] port_next_force;
  logic writing_next;
  logic [BANKS-1:0][ROW_W-1:0] port_next_pick;
  logic [BANKS-1:0][ROW_W-1:0] port_next_second;
  logic [BANKS-1:0] port_next_second_taken;

  // Hand-off order
  logic [SOURCES-1:0] claim_q;
  logic [SOURCES-1:0][TAG_ID_W-1:0] claim_tag_q;
  logic [SOURCES-1:0] claim_pool_q;  // the claimed operation waits for the eviction pool
  logic [SRC_W-1:0] turn_from_q;  // rotation restarts here
  logic [HOLD_W-1:0] hold_q;
  logic commit_wait_q;  // the source claims and the turn is another's
  logic front_wait_q;
  logic turn_valid;
  logic [SRC_W-1:0] turn;
  logic accept;
  logic hold_over;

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

  always_comb begin
    resident_way = '0;
    free_way = '0;
    for (int way = WAYS - 1; way >= 0; way--) begin
      if (way_resident[way]) begin
        resident_way = WAY_W'(way);
      end
      if (!way_valid[way]) begin
        free_way = WAY_W'(way);
      end
    end
  end

  assign need_tag = !(|way_resident) && &way_valid;
  assign held_way = |way_resident ? resident_way : free_way;

  // USABLE SEGMENTS
  // A write or commit gives up its own old run when it moves, so that run counts as free.
  assign free_old_run = (held_op.kind == OP_WRITE || held_op.kind == OP_COMMIT) && old_line.valid;

  always_comb begin
    for (int seg = 0; seg < SEGS; seg++) begin
      old_run[seg] = seg >= int'(old_line.start) && seg < int'(old_line.start) + int'(old_line.size);
    end
  end

  assign usable_map = free_old_run ? held_free | old_run : held_free;

  // FIRST FIT AND SEGMENT COUNT
  coo_seg_alloc #(
      .SEGS(SEGS)
  ) u_fit (
      .free_map(usable_map_q),
      .size    (held_op.size),
      .found   (fits),
      .start   (fit_start)
  );

  always_comb begin
    usable_count = '0;
    for (int seg = 0; seg < SEGS; seg++) begin
      usable_count += COUNT_W'(usable_map_q[seg]);
    end
  end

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

    commit_op = held_op;
    commit_op.kind = OP_CCOMMIT;
    commit_op.orig_kind = held_op.kind;
    commit_op.dirty = held_op.kind == OP_INSTALL ? held_op.dirty : 1'b1;
    commit_op.data = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      commit_op.data[entry*SEG_IDX_W+:SEG_IDX_W] = new_start[entry];
    end
    commit_op.data[LAYOUT_FREE_LSB+:SEGS] = new_free;
    commit_op.data[LAYOUT_WAY_LSB+:WAY_W] = held_way_q;
    commit_op.data[LAYOUT_NEW_WAY] = new_way_q;
  end

  // RESOLUTIONS
  // Only the engine sends PLACE and CCOMMIT; its other resolutions are told apart by their source.
  assign own_result = res.res.valid && res.res.kind == op_q.kind
      && (op_q.kind inside {OP_PLACE, OP_CCOMMIT} || res.res.src == SRC_ENGINE);
  assign result_replay = res.res.res == RES_REPLAY;
  assign commit_result = state == COMPACT && own_result && op_q.kind == OP_CCOMMIT;

  // Resolution of another op of the held set, which carries the set state after it. Reads and the
  // first passes of partial writes change only RRPVs, which the compaction leaves alone.
  assign set_result = res.res.valid && !own_result && !(res.res.kind inside {OP_READ, OP_PWRITE})
      && !result_replay && addr_set(res.res.addr) == addr_set(held_op.addr);

  // The engine locks the set itself, without a pipeline operation. From the next cycle T2 replays
  // the set's ops, so only those already past T2 can still change the state. The tag pipeline
  // flags them (set_busy, one cycle late), and their resolutions update the held state, which is
  // then analysed again. Rows are read once the state is known to be final. A result that
  // changes the state comes while set_busy is high, so the start needs no term from the result.
  // A verdict made stale during ANALYZE or MEASURE still locks the set. The analysis under the
  // lock decides, and a lock on a set that no longer fits ends after its 3 cycles.
  assign compact_pick = !need_tag_q && !fits_q && cfg.compact_en && enough_q;
  assign compact_ok = enough_q && !need_tag_q;
  assign start_reads = state == CHOOSE && lock_q && !stale_q && !engine.set_busy && compact_ok;

  // Reads of the set are held from two cycles before the CCOMMIT is sent, so that those already
  // issued reach T0 ahead of it. The CCOMMIT goes when every bank has 6 rows left to read, so that
  // it reaches T4 in the cycle of the read pass's last row requests while each bank reads a row
  // per cycle (a cycle to load its register, four from T0 to T4 and one for the port's request
  // register). Its T4 makes no data access, so a last row that would meet the foreground there
  // needs no forced grant.
  assign send_commit = state == COMPACT && reads_held_q && !commit_sent_q;
  // The write pass is loaded in the cycle of the read pass's last row requests, and requests are
  // never refused, so the lock ends in the cycle of the last row writes.
  assign start_write = state == COMPACT && !writing_q && port_last && (port_valid & ~bg.grant) == '0
      && layout_done_q;
  assign finish = state == COMPACT && writing_q && port_last && (port_valid & ~bg.grant) == '0
      && commit_done_q;

  assign writing_next = rst_n && !finish && (start_write || writing_q);

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      op_valid_q <= 1'b0;
      lock_q <= 1'b0;
      done_q <= 1'b0;
      commit_sent_q <= 1'b0;
      commit_done_q <= 1'b0;
      layout_done_q <= 1'b0;
      writing_q <= 1'b0;
    end else begin
      done_q <= 1'b0;

      case (state)
        IDLE: begin
          if (engine.handoff_valid) begin
            state <= ANALYZE;
          end
        end

        ANALYZE: begin
          state <= MEASURE;
        end

        MEASURE: begin
          state <= CHOOSE;
        end

        CHOOSE: begin
          // A set that fails its check under the lock is unlocked at once, even while set_busy is
          // high. The flagged ops then resolve on an unlocked set, as they do before the lock.
          if (lock_q) begin
            if (!compact_ok) begin
              state  <= ANALYZE;
              lock_q <= 1'b0;
            end else if (stale_q) begin
              state <= ANALYZE;
            end else if (engine.set_busy) begin
              state <= CHOOSE;
            end else begin
              state <= COMPACT;
            end
          end else if (compact_pick) begin
            state  <= ANALYZE;
            lock_q <= 1'b1;
          end else begin
            state <= ISSUE;
            op_valid_q <= 1'b1;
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
            end else begin
              state <= ANALYZE;
            end
          end
        end

        POOL_WAIT: begin
          if (pool_avail >= WB_CNT_W'(WB_POOL)) begin
            state <= ANALYZE;
          end
        end

        COMPACT: begin
          if (send_commit) begin
            op_valid_q <= 1'b1;
            commit_sent_q <= 1'b1;
          end else if (op_valid_q && engine_op.ready) begin
            op_valid_q <= 1'b0;
          end

          if (commit_result) begin
            if (result_replay) begin
              op_valid_q <= 1'b1;
            end else begin
              commit_done_q <= 1'b1;
            end
          end

          if (start_write) begin
            writing_q <= 1'b1;
          end

          if (finish) begin
            state <= IDLE;
            lock_q <= 1'b0;
            done_q <= 1'b1;
            commit_sent_q <= 1'b0;
            commit_done_q <= 1'b0;
            writing_q <= 1'b0;
          end
        end

        default: begin
          state <= IDLE;
        end
      endcase

      // A result in CHOOSE or COMPACT always belongs to the latest ANALYZE, which comes at least
      // three cycles after the one before.
      if (state == ANALYZE || finish) begin
        layout_done_q <= 1'b0;
      end else if (layout_ready && lock_q && state inside {CHOOSE, COMPACT}) begin
        layout_done_q <= 1'b1;
      end
    end
  end

  // STALE STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
    end else if (state == ANALYZE) begin
      stale_q <= set_result;
    end else if (state == MEASURE) begin
      stale_q <= stale_q || set_result;
    end else if (state == CHOOSE) begin
      stale_q <= !stale_q && set_result;
    end else begin
      stale_q <= 1'b0;
    end
  end

  // READ HOLD
  always_ff @(posedge clk) begin
    if (!rst_n || finish || !lock_q) begin
      lock_reads_q <= 1'b0;
      reads_held_q <= 1'b0;
    end else begin
      if (state == COMPACT && layout_done_q && (port_near_end || writing_q)) begin
        lock_reads_q <= 1'b1;
      end
      reads_held_q <= lock_reads_q;
    end
  end

  // HELD OPERATION AND SET STATE
  always_ff @(posedge clk) begin
    if (state == IDLE && engine.handoff_valid) begin
      held_op   <= engine.handoff_op;
      held_tags <= engine.handoff_tags;
      held_free <= engine.handoff_free;
    end else if ((state == WAIT && own_result)
        || (state != IDLE && state != COMPACT && set_result)) begin
      held_tags <= res.set_tags;
      held_free <= res.free_map;
    end

    if (state == ANALYZE) begin
      need_tag_q   <= need_tag;
      usable_map_q <= usable_map;
      held_way_q   <= held_way;
      new_way_q    <= !(|way_resident);
    end

    if (state == MEASURE) begin
      fits_q   <= fits;
      enough_q <= usable_count >= COUNT_W'(held_op.size);
    end

    if (state == CHOOSE && !lock_q) begin
      op_q <= !need_tag_q && fits_q ? place_op : evict_op;
    end

    if (send_commit) begin
      op_q <= commit_op;
    end
  end

  // LAYOUT
  always_comb begin
    for (int way = 0; way < WAYS; way++) begin
      for (int line = 0; line < SB_LINES; line++) begin
        entry_valid[way*SB_LINES+line] = held_tags[way].lines[line].valid;
        entry_start[way*SB_LINES+line] = held_tags[way].lines[line].start;
        entry_size[way*SB_LINES+line]  = held_tags[way].lines[line].size;
      end
    end
    entry_held = ENTRIES'(1'b1) << {held_way, held_line};
  end

  coo_compact_layout #(
      .SEGS(SEGS)
  ) u_layout (
      .clk      (clk),
      .rst_n    (rst_n),
      .calc     (state == ANALYZE && lock_q),
      .valid    (entry_valid),
      .start    (entry_start),
      .size     (entry_size),
      .held     (entry_held),
      .held_size(held_op.size),
      .ready    (layout_ready),
      .new_start(new_start),
      .used     (used),
      .free_map (new_free),
      .moved    (moved)
  );

  // PACK PACE
  // Packed segments only move down, by at most the set's non-live segments, so new row r takes
  // its segments from old rows r to r + reach. A row is packed once those rows have been requested
  // in every bank. The flag is formed from the port's pending rows and registered, so a row is
  // packed two cycles after its last source row was requested, and that row's data have been in
  // the buffer for a cycle when the pack reads them.
  assign spare = COUNT_W'(SEGS) - used + COUNT_W'(3);

  always_ff @(posedge clk) begin
    reach_q <= spare >= COUNT_W'(SEGS) ? ROW_W'(ROWS - 1) : ROW_W'(spare >> 2);
  end

  always_comb begin
    logic below;
    below = 1'b1;
    for (int row = 0; row < ROWS; row++) begin
      rows_read[row] = 1'b1;
      for (int bank = 0; bank < BANKS; bank++) begin
        rows_read[row] &= writing_q || !port_remaining[bank][row];
      end
      below &= rows_read[row];
      read_prefix[row] = below;
    end
  end

  assign pack_step = pack_q && pack_go_q;
  assign pack_row_next = pack_row_q + ROW_W'(pack_step);
  assign pack_need = {1'b0, pack_row_next} + {1'b0, reach_q};

  always_ff @(posedge clk) begin
    if (!rst_n || finish) begin
      pack_q <= 1'b0;
      pack_row_q <= '0;
    end else if (start_reads) begin
      pack_q <= 1'b1;
      pack_row_q <= '0;
    end else if (pack_step) begin
      pack_q <= !(&pack_row_q);
      pack_row_q <= pack_row_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || finish || start_reads) begin
      pack_go_q <= 1'b0;
    end else begin
      pack_go_q <= state == COMPACT && layout_done_q
          && read_prefix[pack_need[ROW_W] ? ROW_W'(ROWS - 1) : pack_need[ROW_W-1:0]];
    end
  end

  // LOCK ENDING
  // The held requests are released in the cycle after every bank has at most six rows left to
  // write and the highest written row (P, its packing cycle) is packed within two cycles. Packing
  // no longer pauses once the read pass is over, so the last row requests come by the later of
  // six cycles on and P + 4. A released request reaches T2 four cycles after the release and makes
  // its data access after them, and the tag pipeline stops replaying the set (lock_open) in that
  // cycle. Nothing is released before the CCOMMIT has resolved, because the set's operations would
  // then see the old layout.
  always_comb begin
    last_write_row = '0;
    for (int row = 0; row < ROWS; row++) begin
      if (moved[row*BANKS+:BANKS] != '0) last_write_row = ROW_W'(row);
    end
  end

  always_ff @(posedge clk) begin
    if (start_write) begin
      last_write_row_q <= last_write_row;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || finish || !lock_q) begin
      lock_ending_q <= 1'b0;
      ending_age_q  <= '0;
      lock_open_q   <= 1'b0;
    end else begin
      if (commit_done_q && writing_q && port_tail && (!pack_q
          || (pack_go_q && {1'b0, pack_row_q} + (ROW_W + 1)'(2) >= {1'b0, last_write_row_q}))) begin
        lock_ending_q <= 1'b1;
      end
      if (lock_ending_q && ending_age_q != '1) begin
        ending_age_q <= ending_age_q + 1'b1;
      end
      if (lock_ending_q && ending_age_q == '1) begin
        lock_open_q <= 1'b1;
      end
    end
  end

  // BACKGROUND ROWS
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int row = 0; row < ROWS; row++) begin
        write_rows[bank][row] = moved[row*BANKS+bank];
      end
    end
  end

  assign read_rows = start_reads ? '1 : '0;

  assign port_load = start_reads || start_write;

  // Rows are written only after the CCOMMIT has resolved, because reads of the set ahead of it
  // still read the old rows.
  assign write_ready = commit_done_q ? packed_rows : '0;

  // Each bank is told when it has 8 rows left, two cycles before the CCOMMIT is due.
  coo_compact_port #(
      .NEAR(8),
      .TAIL(6)
  ) u_port (
      .clk             (clk),
      .rst_n           (rst_n),
      .load            (port_load),
      .load_first      (start_reads),
      .load_rows       (start_write ? write_rows : read_rows),
      .eligible        (writing_q ? write_ready : '1),
      .sub_base        (addr_set(held_op.addr) [SUB_W-1:0]),
      .fg_valid        (engine.next_valid),
      .fg_sub_base     (engine.next_sub_base),
      .fg_start        (engine.next_start),
      .fg_size         (engine.next_size),
      .grant           (bg.grant),
      .valid           (port_valid),
      .row             (port_row),
      .force_grant     (port_force),
      .next_valid      (port_next_valid),
      .next_row        (port_next_row),
      .next_force_grant(port_next_force),
      .next_pick       (port_next_pick),
      .next_second     (port_next_second),
      .next_second_taken(port_next_second_taken),
      .remaining       (port_remaining),
      .near_end        (port_near_end),
      .tail            (port_tail),
      .last            (port_last)
  );

  coo_compact_buf u_buf (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_row   (port_row),
      .rvalid     (bg.rvalid),
      .rdata      (bg.rdata),
      .pack_clear (start_reads),
      .pack       (pack_step),
      .pack_row   (pack_row_q),
      .live       (entry_valid & ~entry_held),
      .old_start  (entry_start),
      .size       (entry_size),
      .new_start  (new_start),
      .used       (used),
      .held_size  (held_op.size),
      .payload    (held_op.data),
      .packed_rows(packed_rows),
      .write_row  (port_next_pick),
      .write_second_row(port_next_second),
      .write_second(port_next_second_taken),
      .wdata      (bg.next_wdata)
  );

  assign bg.valid = port_valid;
  assign bg.write = {BANKS{writing_q}};
  assign bg.force_grant = port_force;
  assign bg.set = addr_set(held_op.addr);
  assign bg.row = port_row;
  assign bg.next_valid = port_next_valid;
  assign bg.next_write = {BANKS{writing_next}};
  assign bg.next_force_grant = port_next_force;
  assign bg.next_row = port_next_row;

  // HAND-OFF ORDER
  // A source whose operation was replayed as engine busy holds a claim, and while claims are
  // held only the next claiming source in rotation may hand off. A claim survives replays that
  // never wait on the engine (busy, pool, set lock) and is dropped on any other result, because
  // its operation may then wait for another one that needs the engine. A claiming source other
  // than the engine retries only in its own turn, so no source can keep the turn's source out of T0.
  always_comb begin
    turn = turn_from_q;
    for (int step = SOURCES - 1; step >= 0; step--) begin
      if (claim_q[SRC_W'(step)+turn_from_q]) begin
        turn = SRC_W'(step) + turn_from_q;
      end
    end
  end

  assign turn_valid = claim_q != '0;
  assign accept = state == IDLE && engine.handoff_valid;
  assign hold_over = state == IDLE && turn_valid && !accept && hold_q == HOLD_W'(TURN_HOLD - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_q <= '0;
      claim_pool_q <= '0;
      turn_from_q <= '0;
      hold_q <= '0;
    end else begin
      if (res.res.valid) begin
        if (!claim_q[res.res.src]) begin
          if (result_replay && res.res.reason == RSN_ENGINE_BUSY) begin
            claim_q[res.res.src] <= 1'b1;
            claim_pool_q[res.res.src] <= 1'b0;
          end
        end else if (res.res.tag_id == claim_tag_q[res.res.src]) begin
          claim_pool_q[res.res.src] <= result_replay && res.res.reason == RSN_WB_POOL;
          if (!(result_replay
              && res.res.reason inside {RSN_ENGINE_BUSY, RSN_WB_POOL, RSN_SET_LOCKED})) begin
            claim_q[res.res.src] <= 1'b0;
          end
        end
      end
      if (accept) begin
        claim_q[engine.handoff_op.src] <= 1'b0;
      end

      // A turn not taken within the hold moves on, so a source that cannot reach T3 never
      // stalls the engine.
      if (accept) begin
        turn_from_q <= SRC_W'(engine.handoff_op.src) + SRC_W'(1);
      end else if (hold_over) begin
        turn_from_q <= turn + SRC_W'(1);
      end

      // A turn whose operation waits for the pool is kept, so that it cannot lose the engine
      // while it waits for the pool and the pool while it waits for the engine.
      if (state != IDLE || !turn_valid || accept || hold_over) begin
        hold_q <= '0;
      end else if (!claim_pool_q[turn]) begin
        hold_q <= hold_q + HOLD_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (res.res.valid && !claim_q[res.res.src]) begin
      claim_tag_q[res.res.src] <= res.res.tag_id;
    end
  end

  // The commit queue and the request table read the wait a cycle late, from a register, to keep the
  // rotation off the front end's retry paths. A retry sent in the cycle a turn moves on may thus be
  // refused once more.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_wait_q <= 1'b0;
      front_wait_q  <= 1'b0;
    end else begin
      commit_wait_q <= claim_q[SRC_COMMIT] && turn != SRC_W'(SRC_COMMIT);
      front_wait_q  <= claim_q[SRC_FRONT] && turn != SRC_W'(SRC_FRONT);
    end
  end

  // EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stall_seen_q <= 1'b0;
    end else if (!lock_q) begin
      stall_seen_q <= 1'b0;
    end else if (res.res.valid && res.res.res == RES_REPLAY && res.res.reason == RSN_SET_LOCKED
        && addr_set(
            res.res.addr
        ) == addr_set(
            held_op.addr
        )) begin
      stall_seen_q <= 1'b1;
    end
  end

  assign compaction_done = done_q;
  assign compaction_stall = lock_q && stall_seen_q;

  // OUTPUTS
  assign engine.idle = state == IDLE;
  assign engine.turn_valid = turn_valid;
  assign engine.turn_src = op_src_t'(turn);
  assign status_out.engine_hold_mshr = claim_q[SRC_MSHR] && turn != SRC_W'(SRC_MSHR);
  assign status_out.engine_hold_maint = claim_q[SRC_MAINT] && turn != SRC_W'(SRC_MAINT);
  assign status_out.engine_hold_commit = commit_wait_q;
  assign status_out.engine_hold_front = front_wait_q;
  assign engine_op.valid = op_valid_q;
  assign engine_op.op = op_q;

  assign status_out.engine_busy = state != IDLE;
  assign status_out.resv_valid = state != IDLE;
  assign status_out.resv_set = addr_set(held_op.addr);
  assign status_out.lock_valid = lock_q;
  assign status_out.lock_ending = lock_ending_q;
  assign status_out.lock_open = lock_open_q;
  assign status_out.lock_reads = lock_reads_q;
  assign status_out.lock_set = addr_set(held_op.addr);

endmodule
