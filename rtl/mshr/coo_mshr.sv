// Miss status holding registers with their fill buffers, target answers and fill requests.
module coo_mshr
  import coo_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  cfg_t                     cfg,
           coo_mshr_if.mshr          pipe,
           coo_op_if.source          install_op,
           coo_res_if.sink           res,
           coo_comp_req_if.requester fill_req,
           coo_comp_res_if.sink      comp_res,
           coo_ans_if.mshr           ans,
           coo_resv_if.mshr          resv,
           coo_dn_rd_if.mshr         dn,
           coo_status_if.mshr        status_out,
           coo_status_if.reader      status,
    output logic                     fill_err_valid,
    output line_addr_t               fill_err_addr
);

  localparam int unsigned SLOT_W = $clog2(MSHR_TARGETS);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_RESV,     // waiting for a fill reservation
    ST_AR,       // reservation held, AR not yet sent
    ST_FILL,     // waiting for the R beats
    ST_READY,    // filled, waiting for the install path
    ST_INSTALL,  // INSTALL or RELEASE on its way to T4
    ST_REPLAY,   // replayed, waiting for the reason to clear
    ST_ENGINE,   // held by the compaction engine
    ST_DONE      // installed or released, answers draining
  } state_t;

  // ENTRY STATE
  state_t state_q[MSHRS];
  line_addr_t addr_q[MSHRS];
  logic [MSHR_TARGETS-1:0] read_valid_q[MSHRS];
  logic [MSHR_TARGETS-1:0][TAG_ID_W-1:0] read_tag_q[MSHRS];
  logic [MSHRS-1:0] write_q;  // write target merged
  logic [MSHRS-1:0] write_open_q;  // write target not yet answered
  logic [TAG_ID_W-1:0] write_tag_q[MSHRS];
  line_strb_t strb_q[MSHRS];
  line_t buffer_line;  // fill buffer line of the entry taken last
  line_t beat_mask;
  logic [MSHRS-1:0] beat_q;  // first beat received
  logic [MSHRS-1:0] filled_q;
  logic [MSHRS-1:0] err_q;
  logic [1:0] err_resp_q[MSHRS];
  rsn_t reason_q[MSHRS];

  logic [MSHRS-1:0] owns;
  logic [MSHRS-1:0] in_use;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      in_use[i] = state_q[i] != ST_IDLE;
      owns[i]   = in_use[i] && state_q[i] != ST_DONE;
    end
  end

  // T1 MATCH
  // An entry whose fill has failed takes no more reads. A read that arrives after the last beat
  // waits for no fill, so it is replayed until the entry is released and then makes its own.
  logic [MSHRS-1:0] match;
  logic [MSHRS-1:0] full;

  always_comb begin
    pipe.lookup_idx = '0;
    for (int i = 0; i < MSHRS; i++) begin
      match[i] = owns[i] && addr_q[i] == pipe.lookup_addr;
      full[i]  = write_q[i] || &read_valid_q[i] || (filled_q[i] && err_q[i]);
      if (match[i]) pipe.lookup_idx |= MSHR_IDX_W'(i);
    end
  end

  assign pipe.lookup_hit  = |match;
  assign pipe.lookup_full = |(match & full);
  assign pipe.free_vec    = ~in_use;

  // Retry checks see the busy vector a cycle late, which only delays a retry, to keep the
  // MSHR state off the front end's issue selection.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_out.mshr_busy <= '0;
    end else begin
      status_out.mshr_busy <= in_use;
    end
  end

  // T4 ALLOCATION AND MERGE
  logic [ MSHRS-1:0] alloc_sel;
  logic [ MSHRS-1:0] merge_sel;
  logic [SLOT_W-1:0] merge_slot;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      alloc_sel[i] = pipe.alloc_valid && pipe.alloc_new && pipe.alloc_idx == MSHR_IDX_W'(i);
      merge_sel[i] = pipe.alloc_valid && !pipe.alloc_new && pipe.alloc_idx == MSHR_IDX_W'(i);
    end
  end

  always_comb begin
    merge_slot = '0;
    for (int s = MSHR_TARGETS - 1; s >= 0; s--) begin
      if (!read_valid_q[pipe.alloc_idx][s]) merge_slot = SLOT_W'(s);
    end
  end

  // FILL RESERVATION
  logic [MSHRS-1:0] resv_wait;
  logic [MSHRS-1:0] resv_sel;
  logic [MSHR_IDX_W-1:0] resv_idx;
  logic resv_found;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      resv_wait[i] = state_q[i] == ST_RESV;
    end
  end

  coo_mshr_arb #(
      .N(MSHRS)
  ) u_resv_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (resv_wait),
      .advance(resv.gnt),
      .found  (resv_found),
      .pick   (resv_idx)
  );

  assign resv.req = resv_found;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      resv_sel[i] = resv.req && resv.gnt && resv_idx == MSHR_IDX_W'(i);
    end
  end

  // AR ISSUE
  // The candidate is picked one cycle ahead so that the write-back address check and
  // the AR handshake see only registered values. The held candidate is left out of the next
  // pick whether or not it is sent, so the pick does not wait for the handshake.
  logic [MSHRS-1:0] ar_wait;
  logic [MSHRS-1:0] ar_sel;
  logic [MSHR_IDX_W-1:0] ar_pick;
  logic ar_found;
  logic ar_pick_valid_q;
  logic [MSHR_IDX_W-1:0] ar_pick_q;
  line_addr_t ar_addr_q;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      ar_sel[i]  = dn.ar_valid && dn.ar_ready && ar_pick_q == MSHR_IDX_W'(i);
      ar_wait[i] = state_q[i] == ST_AR && !(ar_pick_valid_q && ar_pick_q == MSHR_IDX_W'(i));
    end
  end

  coo_mshr_arb #(
      .N(MSHRS)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ar_wait),
      .advance(1'b1),
      .found  (ar_found),
      .pick   (ar_pick)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_pick_valid_q <= 1'b0;
    end else begin
      ar_pick_valid_q <= ar_found;
    end
  end

  always_ff @(posedge clk) begin
    ar_pick_q <= ar_pick;
    ar_addr_q <= addr_q[ar_pick];
  end

  assign resv.check_addr = ar_addr_q;
  assign dn.ar_valid     = ar_pick_valid_q && !resv.check_hit;
  assign dn.ar_id        = ar_pick_q;
  assign dn.ar_addr      = ar_addr_q;

  // FILL BEATS
  logic [MSHRS-1:0] beat_sel;
  logic [MSHR_IDX_W-1:0] r_idx;
  logic last_beat;
  logic last_err;

  assign r_idx = dn.r_id;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      beat_sel[i] = dn.r_valid && r_idx == MSHR_IDX_W'(i);
    end
  end

  assign last_beat = dn.r_valid && beat_q[r_idx];
  assign last_err  = err_q[r_idx] || dn.r_resp[1];

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      beat_mask[8*b+:8] = {8{beat_q[r_idx] == (b >= AXI_STRB_W)}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_err_valid <= 1'b0;
    end else begin
      fill_err_valid <= last_beat && last_err;
    end
  end

  always_ff @(posedge clk) begin
    fill_err_addr <= addr_q[r_idx];
  end

  // NO-ALLOCATE LINGER
  // With allocation disabled a filled read entry holds back its RELEASE while reads of its line
  // keep merging, so that a stream of reads shares one fill. The entry lets go after LINGER_QUIET
  // cycles without a merge and after LINGER_MAX cycles in any case, which bounds the wait of a
  // write to the line.
  localparam int unsigned LINGER_MAX = 255;
  localparam int unsigned LINGER_QUIET = 15;
  localparam int unsigned LINGER_AGE_W = $clog2(LINGER_MAX + 1);
  localparam int unsigned LINGER_QUIET_W = $clog2(LINGER_QUIET + 1);

  logic [LINGER_AGE_W-1:0] linger_age_q[MSHRS];
  logic [LINGER_QUIET_W-1:0] linger_quiet_q[MSHRS];
  logic [MSHRS-1:0] fill_end;
  logic [MSHRS-1:0] linger;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      fill_end[i] = beat_sel[i] && beat_q[i] && state_q[i] == ST_FILL;
      linger[i] = state_q[i] == ST_READY && !cfg.alloc_en && !write_q[i] && !err_q[i]
          && linger_age_q[i] != '0 && linger_quiet_q[i] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < MSHRS; i++) begin
        linger_age_q[i]   <= '0;
        linger_quiet_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        if (fill_end[i]) begin
          linger_age_q[i]   <= LINGER_AGE_W'(LINGER_MAX);
          linger_quiet_q[i] <= LINGER_QUIET_W'(LINGER_QUIET);
        end else begin
          if (linger_age_q[i] != '0) linger_age_q[i] <= linger_age_q[i] - 1'b1;
          if (merge_sel[i]) linger_quiet_q[i] <= LINGER_QUIET_W'(LINGER_QUIET);
          else if (linger_quiet_q[i] != '0) linger_quiet_q[i] <= linger_quiet_q[i] - 1'b1;
        end
      end
    end
  end

  // Reads replayed on full targets of a lingering entry retry when one of its targets is free.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_out.mshr_open <= '0;
    end else begin
      status_out.mshr_open <= linger & ~full;
    end
  end

  // INSTALL PATH
  logic [MSHRS-1:0] ready_wait;
  logic [MSHRS-1:0] release_kind;
  logic [MSHRS-1:0] take_sel;
  logic [MSHR_IDX_W-1:0] take_pick;
  logic take_found;
  logic take_pick_valid_q;
  logic [MSHR_IDX_W-1:0] take_pick_q;
  logic take_ready;
  logic take_valid;

  // An entry released from an engine-busy replay is not taken while the engine is busy again or
  // the turn is another source's, because it would only be refused once more. The wait is read
  // from a register to keep the engine's status off the take.
  logic engine_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_wait_q <= 1'b0;
    end else begin
      engine_wait_q <= status.engine_busy || status.engine_hold_mshr;
    end
  end

  // A merged write keeps its INSTALL with allocation disabled, or its data would be lost.
  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      ready_wait[i]   = state_q[i] == ST_READY && !linger[i]
          && !(reason_q[i] == RSN_ENGINE_BUSY && engine_wait_q);
      release_kind[i] = err_q[i] || (!cfg.alloc_en && !write_q[i]);
    end
  end

  coo_mshr_arb #(
      .N(MSHRS)
  ) u_take_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ready_wait & ~take_sel),
      .advance(1'b1),
      .found  (take_found),
      .pick   (take_pick)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_pick_valid_q <= 1'b0;
    end else begin
      take_pick_valid_q <= take_found;
    end
  end

  always_ff @(posedge clk) begin
    take_pick_q <= take_pick;
  end

  assign take_valid = take_pick_valid_q && ready_wait[take_pick_q] && take_ready;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      take_sel[i] = take_valid && take_pick_q == MSHR_IDX_W'(i);
    end
  end

  coo_mshr_install u_install (
      .clk         (clk),
      .rst_n       (rst_n),
      .take_valid  (take_valid),
      .take_ready  (take_ready),
      .take_idx    (take_pick_q),
      .take_release(release_kind[take_pick_q]),
      .take_addr   (addr_q[take_pick_q]),
      .take_line   (buffer_line),
      .comp_addr   (addr_q[MSHR_IDX_W'(comp_res.res.dst_idx)]),
      .comp_dirty  (write_q[MSHR_IDX_W'(comp_res.res.dst_idx)]),
      .fill_req    (fill_req),
      .comp_res    (comp_res),
      .install_op  (install_op)
  );

  // RESOLUTIONS
  logic [MSHRS-1:0] res_sel;
  logic res_place;

  assign res_place = res.res.kind inside {OP_PLACE, OP_CCOMMIT};

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      res_sel[i] = res.res.valid && res.res.src == SRC_MSHR && res.res.tag_id == TAG_ID_W'(i);
    end
  end

  // REPLAY WAKE-UP
  logic [MSHRS-1:0] retry;
  logic pool_ready;

  // The pool count exceeds the pool size while fewer reservations are held, so a replayed
  // INSTALL waits for at least a whole pool and not for exactly one. It retries only in its
  // own turn of the pool.
  assign pool_ready = status.pool_avail >= WB_CNT_W'(WB_POOL) && status.pool_turn_valid
      && status.pool_turn_src == SRC_MSHR;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      case (reason_q[i])
        RSN_WB_POOL: retry[i] = pool_ready && status.pool_turn_tag == TAG_ID_W'(i);
        RSN_ENGINE_BUSY: retry[i] = !status.engine_busy && !status.engine_hold_mshr;
        RSN_SET_LOCKED:
        retry[i] = !(status.lock_valid && status.lock_set == addr_set(addr_q[i])) &&
            !(status.resv_valid && status.resv_set == addr_set(addr_q[i]));
        default: retry[i] = 1'b1;
      endcase
    end
  end

  // ANSWERS
  // Like the AR, the answering entry is picked a cycle ahead and checked again when loaded.
  logic [MSHRS-1:0] write_due;
  logic [MSHRS-1:0] ans_wait;
  logic [MSHRS-1:0] ans_sel;
  logic [MSHR_IDX_W-1:0] ans_pick;
  logic ans_found;
  logic ans_pick_valid_q;
  logic [MSHR_IDX_W-1:0] ans_pick_q;
  logic ans_load;
  logic [SLOT_W-1:0] ans_slot;
  logic ans_write;
  logic [MSHR_IDX_W-1:0] ans_idx_q;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      write_due[i] = write_open_q[i] && (state_q[i] == ST_DONE || (filled_q[i] && err_q[i]));
      ans_wait[i]  = (filled_q[i] && |read_valid_q[i]) || write_due[i];
    end
  end

  coo_mshr_arb #(
      .N(MSHRS)
  ) u_ans_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ans_wait),
      .advance(1'b1),
      .found  (ans_found),
      .pick   (ans_pick)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ans_pick_valid_q <= 1'b0;
    end else begin
      ans_pick_valid_q <= ans_found;
    end
  end

  always_ff @(posedge clk) begin
    ans_pick_q <= ans_pick;
  end

  assign ans_load  = ans_pick_valid_q && ans_wait[ans_pick_q] && (!ans.valid || ans.ready);
  assign ans_write = ~|read_valid_q[ans_pick_q];

  always_comb begin
    ans_slot = '0;
    for (int s = MSHR_TARGETS - 1; s >= 0; s--) begin
      if (read_valid_q[ans_pick_q][s]) ans_slot = SLOT_W'(s);
    end
  end

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      ans_sel[i] = ans_load && ans_pick_q == MSHR_IDX_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ans.valid <= 1'b0;
    end else if (ans_load) begin
      ans.valid <= 1'b1;
    end else if (ans.ready) begin
      ans.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ans_load) begin
      ans_idx_q  <= ans_pick_q;
      ans.write  <= ans_write;
      ans.tag_id <= ans_write ? write_tag_q[ans_pick_q] : read_tag_q[ans_pick_q][ans_slot];
      if (!err_q[ans_pick_q]) ans.resp <= AXI_RESP_OKAY;
      else if (ans_write) ans.resp <= AXI_RESP_SLVERR;
      else ans.resp <= err_resp_q[ans_pick_q];
    end
  end

  // A read entry holds no write data, so its answer is read from a copy of the fill beats alone.
  // The copy is read only when an answer is loaded, so its data hold while R is stalled.
  coo_ram_1r1w #(
      .DEPTH(MSHRS),
      .WIDTH(LINE_W)
  ) u_answer_ram (
      .clk    (clk),
      .rd_en  (ans_load),
      .rd_addr(ans_pick_q),
      .rd_data(ans.data),
      .wr_en  (dn.r_valid),
      .wr_addr(r_idx),
      .wr_data({dn.r_data, dn.r_data}),
      .wr_mask(beat_mask)
  );

  // ENTRY UPDATE
  logic [MSHRS-1:0] release_ok;

  always_comb begin
    for (int i = 0; i < MSHRS; i++) begin
      release_ok[i] = state_q[i] == ST_DONE && !ans_wait[i] && !ans_sel[i] &&
          !(ans.valid && ans_idx_q == MSHR_IDX_W'(i));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < MSHRS; i++) begin
        state_q[i] <= ST_IDLE;
        read_valid_q[i] <= '0;
        write_q[i] <= 1'b0;
        write_open_q[i] <= 1'b0;
        beat_q[i] <= 1'b0;
        filled_q[i] <= 1'b0;
        err_q[i] <= 1'b0;
        reason_q[i] <= RSN_NONE;
      end
    end else begin
      for (int i = 0; i < MSHRS; i++) begin
        case (state_q[i])
          ST_IDLE: begin
            if (alloc_sel[i]) begin
              state_q[i] <= ST_RESV;
              beat_q[i] <= 1'b0;
              filled_q[i] <= 1'b0;
              err_q[i] <= 1'b0;
              reason_q[i] <= RSN_NONE;
              write_q[i] <= pipe.alloc_write;
              write_open_q[i] <= pipe.alloc_write;
              read_valid_q[i] <= {{(MSHR_TARGETS - 1) {1'b0}}, !pipe.alloc_write};
            end
          end
          ST_RESV: if (resv_sel[i]) state_q[i] <= ST_AR;
          ST_AR: if (ar_sel[i]) state_q[i] <= ST_FILL;
          ST_FILL: begin
            if (beat_sel[i]) begin
              beat_q[i] <= 1'b1;
              if (dn.r_resp[1] && !err_q[i]) err_q[i] <= 1'b1;
              if (beat_q[i]) begin
                filled_q[i] <= 1'b1;
                state_q[i]  <= ST_READY;
              end
            end
          end
          ST_READY: if (take_sel[i]) state_q[i] <= ST_INSTALL;
          ST_INSTALL, ST_ENGINE: begin
            if (res_sel[i]) begin
              case (res.res.res)
                RES_DONE: state_q[i] <= ST_DONE;
                RES_ENGINE: state_q[i] <= ST_ENGINE;
                RES_REPLAY: begin
                  // A replayed PLACE or CCOMMIT stays with the engine.
                  if (!res_place) begin
                    state_q[i]  <= ST_REPLAY;
                    reason_q[i] <= res.res.reason;
                  end
                end
                default: ;
              endcase
            end
          end
          ST_REPLAY: if (retry[i]) state_q[i] <= ST_READY;
          ST_DONE: begin
            if (release_ok[i]) begin
              state_q[i]  <= ST_IDLE;
              filled_q[i] <= 1'b0;
            end
          end
          default: state_q[i] <= ST_IDLE;
        endcase

        if (merge_sel[i]) read_valid_q[i][merge_slot] <= 1'b1;
        if (ans_sel[i] && !ans_write) read_valid_q[i][ans_slot] <= 1'b0;
        if (ans_sel[i] && ans_write) write_open_q[i] <= 1'b0;
      end
    end
  end

  // ENTRY DATA
  always_ff @(posedge clk) begin
    for (int i = 0; i < MSHRS; i++) begin
      if (alloc_sel[i]) begin
        addr_q[i] <= pipe.alloc_addr;
        strb_q[i] <= pipe.alloc_write ? pipe.alloc_strb : '0;
        read_tag_q[i][0] <= pipe.alloc_tag_id;
        write_tag_q[i] <= pipe.alloc_tag_id;
      end
      if (merge_sel[i]) read_tag_q[i][merge_slot] <= pipe.alloc_tag_id;
      if (beat_sel[i] && dn.r_resp[1] && !err_q[i]) err_resp_q[i] <= dn.r_resp;
    end
  end

  // FILL BUFFER
  // Write data and fill beats are kept in two RAMs, so that an allocation and a beat can be
  // written in the same cycle. They are merged under the write strobes when an entry is taken.
  logic  [MSHR_IDX_W-1:0] buffer_idx_q;
  line_t                  write_mask;
  line_t                  buffer_mask;
  line_t                  write_line;
  line_t                  fill_line;

  always_ff @(posedge clk) begin
    if (take_valid) buffer_idx_q <= take_pick_q;
  end

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      write_mask[8*b+:8]  = {8{pipe.alloc_strb[b]}};
      buffer_mask[8*b+:8] = {8{strb_q[buffer_idx_q][b]}};
    end
  end

  coo_ram_1r1w #(
      .DEPTH(MSHRS),
      .WIDTH(LINE_W)
  ) u_write_ram (
      .clk    (clk),
      .rd_en  (take_valid),
      .rd_addr(take_pick_q),
      .rd_data(write_line),
      .wr_en  (pipe.alloc_valid && pipe.alloc_new && pipe.alloc_write),
      .wr_addr(pipe.alloc_idx),
      .wr_data(pipe.alloc_data),
      .wr_mask(write_mask)
  );

  coo_ram_1r1w #(
      .DEPTH(MSHRS),
      .WIDTH(LINE_W)
  ) u_fill_ram (
      .clk    (clk),
      .rd_en  (take_valid),
      .rd_addr(take_pick_q),
      .rd_data(fill_line),
      .wr_en  (dn.r_valid),
      .wr_addr(r_idx),
      .wr_data({dn.r_data, dn.r_data}),
      .wr_mask(beat_mask)
  );

  assign buffer_line = (write_line & buffer_mask) | (fill_line & ~buffer_mask);

  logic unused;
  assign unused = ^{cfg.comp_en, cfg.compact_en, dn.r_last};

endmodule
