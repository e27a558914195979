// Hand-off, operation, reservation and layout rules of the compaction engine.
module coo_compactor_chk
  import coo_pkg::*;
#(
    localparam int unsigned ENTRIES = WAYS * SB_LINES,
    localparam int unsigned COUNT_W = SEG_IDX_W + 1,
    localparam int unsigned ROW_W   = $clog2(SEGS / BANKS),
    localparam int unsigned SOURCES = 2 ** $bits(op_src_t)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   idle,
    input logic                                   handoff_valid,
    input op_kind_t                               handoff_kind,
    input op_src_t                                handoff_src,
    input logic                                   turn_valid,
    input op_src_t                                turn_src,
    input logic                                   op_valid,
    input logic                                   op_ready,
    input op_t                                    op,
    input logic                                   result_valid,
    input op_src_t                                result_src,
    input op_kind_t                               result_kind,
    input logic      [ TAG_ID_W-1:0]              result_tag,
    input logic                                   result_busy,       // replayed as engine busy
    input logic      [  SOURCES-1:0]              claim,
    input logic                                   engine_busy,
    input logic                                   resv_valid,
    input set_idx_t                               resv_set,
    input logic                                   lock_valid,
    input logic                                   lock_ending,
    input logic                                   lock_open,
    input logic                                   lock_reads,
    input set_idx_t                               lock_set,
    input logic      [  BANKS-1:0]                bg_valid,
    input logic      [  BANKS-1:0]                bg_force,
    input logic      [  BANKS-1:0]                bg_grant,
    input set_idx_t                               bg_set,
    input logic                                   done,
    input logic                                   stall,
    input logic                                   layout_calc,
    input logic      [ENTRIES-1:0]                layout_valid,
    input logic      [ENTRIES-1:0][SEG_IDX_W-1:0] layout_start,
    input logic      [ENTRIES-1:0][   SIZE_W-1:0] layout_size,
    input logic      [ENTRIES-1:0]                layout_held,
    input logic      [ SIZE_W-1:0]                layout_held_size,
    input logic                                   layout_ready,
    input logic      [ENTRIES-1:0][SEG_IDX_W-1:0] layout_new_start,
    input logic      [COUNT_W-1:0]                layout_used,
    input free_map_t                              layout_free,
    input free_map_t                              layout_moved,
    input logic                                   pass_start,
    input logic                                   writing,
    input logic      [  BANKS-1:0]                read_valid,
    input logic      [  BANKS-1:0][    ROW_W-1:0] read_row,
    input logic      [  BANKS-1:0][ SEG_BITS-1:0] read_data,
    input logic      [   SEGS-1:0][ SEG_BITS-1:0] buf_segs,
    input logic                                   pack_valid,
    input logic      [  BANKS-1:0]                pack_move,
    input logic      [  BANKS-1:0][SEG_IDX_W-1:0] pack_source,
    input logic      [2**ROW_W-1:0]               packed_rows,
    input line_t                                  payload
);

  localparam int unsigned SumW = $clog2(ENTRIES * (2 ** SIZE_W) + 2 * SEGS);

  typedef struct packed {
    logic [ENTRIES-1:0]                valid;
    logic [ENTRIES-1:0][SEG_IDX_W-1:0] start;
    logic [ENTRIES-1:0][SIZE_W-1:0]    size;
    logic [ENTRIES-1:0]                held;
    logic [SIZE_W-1:0]                 held_size;
  } layout_set_t;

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
  assert property (op_valid |-> op.kind inside {OP_EVICT, OP_PLACE, OP_CCOMMIT})
  else $error("engine operation of kind %0d", op.kind);

  a_commit_fields :
  assert property (op_valid && op.kind == OP_CCOMMIT |-> placeable(
      op.orig_kind
  ) && op.src != SRC_ENGINE && addr_set(
      op.addr
  ) == lock_set && lock_valid)
  else $error("CCOMMIT with a wrong original kind, source or set, or outside the lock");

  // The front end stops sending reads of the set two cycles before the CCOMMIT can be granted.
  a_commit_reads_held :
  assert property (op_valid && op.kind == OP_CCOMMIT |-> lock_reads && $past(lock_reads))
  else $error("CCOMMIT sent before the reads of the set were held");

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

  // LOCK
  a_lock_busy :
  assert property (lock_valid |-> !idle && lock_set == resv_set)
  else $error("lock held while idle or on another set than the reservation");

  a_lock_stable :
  assert property (lock_valid && $past(lock_valid) |-> $stable(lock_set))
  else $error("locked set changed during a lock");

  // An operation that passes T2 while the lock is open makes its data access two cycles later at
  // the earliest, after every row request of the pass.
  a_lock_open_rows :
  assert property (lock_open |-> ##2 bg_valid == '0)
  else $error("row request of the compaction after the tag pipeline stopped replaying its set");

  a_lock_open_order :
  assert property ((!lock_open || lock_ending) && (!lock_ending || lock_valid))
  else $error("lock opened or announced to end outside its order");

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

  // Rows are steered around the next foreground access and last rows that meet it are forced.
  a_bg_never_refused :
  assert property ((bg_valid & ~bg_grant) == '0)
  else $error("background requests %b refused", bg_valid & ~bg_grant);

  // HAND-OFF ORDER
  a_handoff_turn :
  assert property (handoff_valid && $past(turn_valid) |-> handoff_src == $past(turn_src))
  else
    $error("hand-off from source %0d while source %0d had the turn", handoff_src, $past(turn_src));

  // RETRIES OUTSIDE THE TURN
  // A claiming source retries an engine-busy replay only in its own turn. Once the turn, the
  // source's claim or the engine state has changed, only the operations already on their way can
  // be replayed as engine busy again: up to the T0 to T3 stages, the source's issue register and
  // two cycles of registered status, or for the MSHR file the two INSTALLs taken ahead of T0.
  localparam int unsigned BUSY_RETRIES = 8;

  logic [SOURCES-1:0][2**TAG_ID_W-1:0] busy_last;  // last resolution of the op was engine busy
  logic [SOURCES-1:0][3:0] busy_retries;
  logic [SOURCES-1:0] claim_q;
  logic turn_valid_q;
  op_src_t turn_src_q;
  logic idle_q;
  logic turn_changed;

  always_ff @(posedge clk) begin
    claim_q <= claim;
    turn_valid_q <= turn_valid;
    turn_src_q <= turn_src;
    idle_q <= idle;
  end

  assign turn_changed = turn_valid != turn_valid_q || turn_src != turn_src_q || idle != idle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_last <= '0;
    end else if (result_valid) begin
      busy_last[result_src][result_tag] <= result_busy;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_retries <= '0;
    end else begin
      for (int source = 0; source < SOURCES; source++) begin
        if (turn_changed || claim[source] != claim_q[source]) begin
          busy_retries[source] <= '0;
        end else if (result_valid && result_busy && result_src == op_src_t'(source)
            && result_src != SRC_ENGINE && busy_last[source][result_tag] && claim[source]
            && turn_src != result_src && busy_retries[source] != '1) begin
          busy_retries[source] <= busy_retries[source] + 1'b1;
        end
      end
    end
  end

  for (genvar source = 0; source < SOURCES; source++) begin : g_busy_retries
    a_retry_outside_turn :
    assert property (busy_retries[source] <= 4'(BUSY_RETRIES))
    else $error("source %0d retried engine-busy replays outside its turn", source);
  end

  // LAYOUT INPUTS
  logic [2:0] calc_age;  // cycles since the last calc, saturating
  logic layout_in_use;
  layout_set_t layout_set;
  layout_set_t calc_set;  // inputs of the result in flight
  logic layout_check;

  function automatic free_map_t run_mask(logic [COUNT_W-1:0] first_seg, logic [COUNT_W-1:0] length);
    logic [2*SEGS-1:0] wide;
    wide = ((2 * SEGS)'(1) << length) - (2 * SEGS)'(1);
    wide = wide << first_seg;
    return wide[SEGS-1:0];
  endfunction

  assign layout_set = '{layout_valid, layout_start, layout_size, layout_held, layout_held_size};

  always_ff @(posedge clk) begin
    if (layout_calc) begin
      calc_set <= layout_set;
    end
  end

  // A result is checked only against the latest calc, because the engine may start the layout
  // again before the previous result is out.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      calc_age <= '1;
      layout_in_use <= 1'b0;
    end else begin
      if (layout_calc) begin
        calc_age <= '0;
      end else if (calc_age != '1) begin
        calc_age <= calc_age + 3'd1;
      end

      if (pass_start) begin
        layout_in_use <= 1'b1;
      end else if (!lock_valid) begin
        layout_in_use <= 1'b0;
      end
    end
  end

  // Check a result only if the lock is still held at ready. Under the lock the engine leaves CHOOSE
  // two cycles before ready, and drops the lock there when the set fails its size or tag check,
  // whatever set_busy shows. A result checked therefore comes from a set that fits in SEGS.
  assign layout_check = layout_ready && calc_age == 3'd3 && lock_valid;

  // LAYOUT AFTER COMPACTION
  logic [SumW-1:0] live_count;
  logic [SumW-1:0] free_count;
  free_map_t live_runs;
  free_map_t held_run;
  free_map_t rewritten;  // held run and runs of moved lines
  logic [SEG_IDX_W-1:0] held_start;
  logic overlap;
  logic wraps;
  logic order_lost;
  logic rises;
  logic invalid_start;

  always_comb begin
    free_map_t mask;
    logic [ENTRIES-1:0] live;
    mask          = '0;
    live          = calc_set.valid & ~calc_set.held;
    live_count    = '0;
    live_runs     = '0;
    rewritten     = '0;
    held_start    = '0;
    overlap       = 1'b0;
    wraps         = 1'b0;
    order_lost    = 1'b0;
    rises         = 1'b0;
    invalid_start = 1'b0;
    for (int index = 0; index < ENTRIES; index++) begin
      if (calc_set.held[index]) begin
        held_start = layout_new_start[index];
      end
      if (live[index]) begin
        mask = run_mask(COUNT_W'(layout_new_start[index]), COUNT_W'(calc_set.size[index]));
        live_count += SumW'(calc_set.size[index]);
        wraps |= int'(layout_new_start[index]) + int'(calc_set.size[index]) > SEGS;
        overlap |= (live_runs & mask) != '0;
        live_runs |= mask;
        if (layout_new_start[index] != calc_set.start[index]) begin
          rewritten |= mask;
        end
      end
      if (!calc_set.valid[index] && !calc_set.held[index]) begin
        invalid_start |= layout_new_start[index] != '0;
      end
    end

    // Zero-size lines hold no segment, so their starts carry no order.
    for (int index = 0; index < ENTRIES; index++) begin
      if (live[index] && calc_set.size[index] != '0) begin
        rises |= layout_new_start[index] > calc_set.start[index];
        for (int other = 0; other < ENTRIES; other++) begin
          if (live[other] && calc_set.size[other] != '0
              && calc_set.start[other] < calc_set.start[index]) begin
            order_lost |= layout_new_start[other] >= layout_new_start[index];
          end
        end
      end
    end

    free_count = SumW'($countones(layout_free));
    held_run   = run_mask(COUNT_W'(held_start), COUNT_W'(calc_set.held_size));
    rewritten |= held_run;
    wraps |= int'(held_start) + int'(calc_set.held_size) > SEGS;
    overlap |= (live_runs & held_run) != '0;
  end

  // LAYOUT
  a_layout_overlap :
  assert property (layout_check |-> !overlap)
  else $error("compacted runs overlap");

  a_layout_wrap :
  assert property (layout_check |-> !wraps)
  else $error("compacted run past the last segment");

  a_layout_free_map :
  assert property (layout_check |-> layout_free == ~(live_runs | held_run))
  else $error("free map %h, runs give %h", layout_free, ~(live_runs | held_run));

  a_layout_count :
  assert property (layout_check |->
      live_count + SumW'(calc_set.held_size) + free_count == SumW'(SEGS))
  else
    $error("%0d live, %0d held and %0d free segments", live_count, calc_set.held_size, free_count);

  a_layout_order :
  assert property (layout_check |-> !order_lost)
  else $error("compacted lines out of their old order");

  a_layout_no_rise :
  assert property (layout_check |-> !rises)
  else $error("compacted line moved to a higher start");

  a_layout_packed :
  assert property (layout_check |-> live_runs == run_mask('0, layout_used))
  else $error("live runs %h with %0d segments used", live_runs, layout_used);

  a_layout_used :
  assert property (layout_check |-> SumW'(layout_used) == live_count)
  else $error("%0d segments used, live lines hold %0d", layout_used, live_count);

  a_layout_held_start :
  assert property (layout_check |-> held_start == SEG_IDX_W'(layout_used))
  else $error("held line at %0d with %0d segments used", held_start, layout_used);

  a_layout_invalid :
  assert property (layout_check |-> !invalid_start)
  else $error("invalid entry given a nonzero start");

  a_layout_moved :
  assert property (layout_check |-> (rewritten & ~layout_moved) == '0)
  else $error("rewritten segments %h outside moved %h", rewritten, layout_moved);

  a_layout_moved_used :
  assert property (layout_check |-> (layout_moved & layout_free) == '0)
  else $error("moved segments %h include free ones", layout_moved & layout_free);

  a_layout_inputs_held :
  assert property (layout_in_use && lock_valid |-> $stable(layout_set))
  else $error("layout inputs changed before the engine finished with the result");

  // DATA AFTER THE PASS
  // Every segment read in the pass is kept as it returns, from the start of the read pass until
  // two cycles into the write pass, when the last read has returned and returns of the writes
  // begin. The packed buffer is compared with those segments when the pass is done. Segments
  // that were never written read as unknown, so they are compared with case inequality.
  logic [         1:0] writing_q;
  logic                snapshot_valid;
  logic [SEG_BITS-1:0] old_segs       [SEGS];
  logic                data_lost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snapshot_valid <= 1'b0;
    end else if (pass_start) begin
      snapshot_valid <= 1'b1;
    end else if (done) begin
      snapshot_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    writing_q <= {writing_q[0], writing};
  end

  for (genvar seg = 0; seg < SEGS; seg++) begin : g_old_seg
    localparam int unsigned Bank = seg % BANKS;
    localparam int unsigned Row = seg / BANKS;

    always_ff @(posedge clk) begin
      if (read_valid[Bank] && read_row[Bank] == ROW_W'(Row) && !writing_q[1]) begin
        old_segs[seg] <= read_data[Bank];
      end
    end
  end

  always_comb begin
    logic [SEG_IDX_W-1:0] from;
    logic [SEG_IDX_W-1:0] to;
    data_lost = 1'b0;
    from = '0;
    to = '0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (layout_valid[entry] && !layout_held[entry]) begin
        for (int k = 0; k < RAW_SEGS; k++) begin
          from = layout_start[entry] + SEG_IDX_W'(k);
          to   = layout_new_start[entry] + SEG_IDX_W'(k);
          if (k < int'(layout_size[entry])) begin
            data_lost |= buf_segs[to] !== old_segs[from];
          end
        end
      end
    end
    for (int k = 0; k < RAW_SEGS; k++) begin
      to = SEG_IDX_W'(layout_used) + SEG_IDX_W'(k);
      if (k < int'(layout_held_size)) begin
        data_lost |= buf_segs[to] !== payload[k*SEG_BITS+:SEG_BITS];
      end
    end
  end

  a_pass_data :
  assert property (done && snapshot_valid |-> !data_lost)
  else $error("a packed segment does not hold the segment of its line's old run or the payload");

  // PACKING DURING THE READ PASS
  // Rows are packed while the read pass goes on. A packed segment must come from a segment that
  // has already returned, and no read may return into a row that is packed.
  localparam int unsigned BankW = $clog2(BANKS);

  logic [SEGS-1:0] returned;

  always_ff @(posedge clk) begin
    if (!rst_n || pass_start) begin
      returned <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (read_valid[bank]) begin
          returned[{read_row[bank], BankW'(bank)}] <= 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_pack_order
    a_pack_source_read :
    assert property (pack_valid && pack_move[bank] |-> returned[pack_source[bank]])
    else $error("bank %0d packed from segment %0d before it was read", bank, pack_source[bank]);

    a_read_before_pack :
    assert property (read_valid[bank] |-> !packed_rows[read_row[bank]])
    else $error("bank %0d row %0d read back after it was packed", bank, read_row[bank]);
  end

endmodule

bind coo_compactor coo_compactor_chk u_compactor_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .idle            (engine.idle),
    .handoff_valid   (engine.handoff_valid),
    .handoff_kind    (engine.handoff_op.kind),
    .handoff_src     (engine.handoff_op.src),
    .turn_valid      (engine.turn_valid),
    .turn_src        (engine.turn_src),
    .op_valid        (engine_op.valid),
    .op_ready        (engine_op.ready),
    .op              (engine_op.op),
    .result_valid    (res.res.valid),
    .result_src      (res.res.src),
    .result_kind     (res.res.kind),
    .result_tag      (res.res.tag_id),
    .result_busy     (result_replay && res.res.reason == RSN_ENGINE_BUSY),
    .claim           (claim_q),
    .engine_busy     (status_out.engine_busy),
    .resv_valid      (status_out.resv_valid),
    .resv_set        (status_out.resv_set),
    .lock_valid      (status_out.lock_valid),
    .lock_ending     (status_out.lock_ending),
    .lock_open       (status_out.lock_open),
    .lock_reads      (status_out.lock_reads),
    .lock_set        (status_out.lock_set),
    .bg_valid        (bg.valid),
    .bg_force        (bg.force_grant),
    .bg_grant        (bg.grant),
    .bg_set          (bg.set),
    .done            (compaction_done),
    .stall           (compaction_stall),
    .layout_calc     (u_layout.calc),
    .layout_valid    (u_layout.valid),
    .layout_start    (u_layout.start),
    .layout_size     (u_layout.size),
    .layout_held     (u_layout.held),
    .layout_held_size(u_layout.held_size),
    .layout_ready    (u_layout.ready),
    .layout_new_start(u_layout.new_start),
    .layout_used     (u_layout.used),
    .layout_free     (u_layout.free_map),
    .layout_moved    (u_layout.moved),
    .pass_start      (start_reads),
    .writing         (writing_q),
    .read_valid      (u_buf.rvalid),
    .read_row        (u_buf.read_row_2),
    .read_data       (u_buf.rdata),
    .buf_segs        (u_buf.segs),
    .pack_valid      (u_buf.pack_2),
    .pack_move       (u_buf.move_2),
    .pack_source     (u_buf.source_2),
    .packed_rows     (u_buf.packed_rows),
    .payload         (held_op.data)
);
