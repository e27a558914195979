// Partial-write merge and the commit queue that issues the second pass.
module coo_fe_commit
  import coo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Reservation when a partial write is loaded for issue
    output logic                        avail,
    output logic                        spare,  // a second free entry, so the lock's set may take one
    input  logic                        reserve,
    input  logic       [  RT_IDX_W-1:0] reserve_entry,
    input  line_addr_t                  reserve_line,
    input  logic       [WBUF_IDX_W-1:0] reserve_wbuf,

    coo_res_if.sink res,

    // Merge path
           coo_line_out_if.sink                       full_line,
    output logic                                      merge_read,
    output logic                     [WBUF_IDX_W-1:0] merge_line,
    input  line_t                                     merge_data,
    input  line_strb_t                                merge_strb,
    output logic                                      merge_release,
           coo_comp_req_if.requester                  merge_req,
           coo_comp_res_if.sink                       comp_res,

    // Second pass
           coo_op_if.source     commit_op,
           coo_status_if.reader status,
    output logic                lock_wait
);

  typedef enum logic [2:0] {
    CQ_IDLE  = 3'd0,
    CQ_PEND  = 3'd1,  // first pass in the pipeline
    CQ_MERGE = 3'd2,  // old line on its way from the data array
    CQ_COMP  = 3'd3,  // merged line in the compressor
    CQ_READY = 3'd4,  // payload held, waiting for issue or a retry condition
    CQ_ISSUE = 3'd5   // in the commit register or the pipeline
  } cq_state_t;

  localparam int unsigned CqW = $clog2(CQ_ENTRIES);

  cq_state_t  [CQ_ENTRIES-1:0]                 state;
  logic       [CQ_ENTRIES-1:0][  RT_IDX_W-1:0] entry;
  line_addr_t [CQ_ENTRIES-1:0]                 line;
  logic       [CQ_ENTRIES-1:0][WBUF_IDX_W-1:0] wbuf;
  line_t      [CQ_ENTRIES-1:0]                 payload;
  logic       [CQ_ENTRIES-1:0][    SIZE_W-1:0] size;
  rsn_t       [CQ_ENTRIES-1:0]                 reason;
  logic       [CQ_ENTRIES-1:0][MSHR_IDX_W-1:0] mshr_idx;

  // FREE ENTRY
  logic       [CQ_ENTRIES-1:0]                 busy;
  logic       [CQ_ENTRIES-1:0]                 alloc;
  logic       [CQ_ENTRIES-1:0]                 slot;
  logic       [       CqW-1:0]                 free_idx;

  always_comb begin
    free_idx = '0;
    for (int c = CQ_ENTRIES - 1; c >= 0; c--) begin
      if (state[c] == CQ_IDLE) free_idx = CqW'(c);
    end
  end

  for (genvar c = 0; c < CQ_ENTRIES; c++) begin : gen_vec
    assign busy[c]  = state[c] != CQ_IDLE;
    assign slot[c]  = state[c] == CQ_IDLE && free_idx == CqW'(c);
    assign alloc[c] = reserve && slot[c];
  end

  // The issue selection reads a registered avail. Entries freed this cycle count from the next one,
  // which keeps the resolutions off it, and this cycle's reservation is taken off.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      avail <= 1'b1;
      spare <= 1'b1;
    end else begin
      avail <= $countones(~busy) > (reserve ? 1 : 0);
      spare <= $countones(~busy) > (reserve ? 2 : 1);
    end
  end

  // RESOLUTIONS
  logic res_pwrite;
  logic res_commit;

  assign res_pwrite = res.res.valid && res.res.src == SRC_FRONT && res.res.kind == OP_PWRITE;
  assign res_commit = res.res.valid && res.res.src == SRC_COMMIT && res.res.kind == OP_COMMIT;

  // MERGE
  logic [CQ_ENTRIES-1:0] merge_hit;
  logic [CQ_ENTRIES-1:0] comp_hit;
  logic merge_take;
  logic merge_take_q;
  line_t merge_old_q;
  logic [TAG_ID_W-1:0] merge_idx_q;
  line_t merged;

  for (genvar c = 0; c < CQ_ENTRIES; c++) begin : gen_match
    assign merge_hit[c] = full_line.valid && full_line.line.dst == DST_MERGE
        && state[c] == CQ_MERGE && full_line.line.dst_idx == entry[c];
    assign comp_hit[c] = comp_res.valid && comp_res.res.dst == CDST_COMMIT
        && state[c] == CQ_COMP && comp_res.res.dst_idx == entry[c];
  end

  always_comb begin
    merge_line = '0;
    for (int c = 0; c < CQ_ENTRIES; c++) begin
      if (merge_hit[c]) merge_line = merge_line | wbuf[c];
    end
    for (int b = 0; b < LINE_BYTES; b++) begin
      merged[8*b+:8] = merge_strb[b] ? merge_data[8*b+:8] : merge_old_q[8*b+:8];
    end
  end

  assign merge_take    = |merge_hit;
  assign merge_read    = merge_take;
  assign merge_release = merge_take;

  // The W buffer line is read in the cycle of the hit and merged in the next one.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_take_q <= 1'b0;
    end else begin
      merge_take_q <= merge_take;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_take) begin
      merge_old_q <= full_line.line.data;
      merge_idx_q <= full_line.line.dst_idx;
    end
  end

  // The compressor always takes the merge path, so the request stays valid for one cycle only.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_req.valid <= 1'b0;
    end else begin
      merge_req.valid <= merge_take_q;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_take_q) begin
      merge_req.req.data    <= merged;
      merge_req.req.dst     <= CDST_COMMIT;
      merge_req.req.dst_idx <= merge_idx_q;
    end
  end

  // COMMIT PICK
  logic     [  CQ_ENTRIES-1:0] retry_clear;
  logic     [  CQ_ENTRIES-1:0] request;
  logic     [  CQ_ENTRIES-1:0] grant;
  set_idx_t [  CQ_ENTRIES-1:0] entry_set;
  logic                        commit_open;
  logic     [         CqW-1:0] pick_idx;

  // LOCK END
  // A commit reaches T2 a cycle sooner than a request from the table, so it is released a cycle
  // after the table, and both reach T2 when the tag pipeline stops replaying the set.
  logic                        lock_ending_q;
  logic                        lock_hold;

  assign lock_hold = status.lock_valid && !lock_ending_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_ending_q <= 1'b0;
    end else begin
      lock_ending_q <= status.lock_ending;
    end
  end

  for (genvar c = 0; c < CQ_ENTRIES; c++) begin : gen_request
    assign entry_set[c] = addr_set(line[c]);
    assign request[c]   = state[c] == CQ_READY && retry_clear[c]
        && !(lock_hold && entry_set[c] == status.lock_set);
  end

  logic [CQ_ENTRIES-1:0] entry_waiting;
  logic                  lock_wait_next;

  for (genvar c = 0; c < CQ_ENTRIES; c++) begin : gen_waiting
    assign entry_waiting[c] = state[c] == CQ_READY;
  end

  coo_fe_retry #(
      .ENTRIES(CQ_ENTRIES)
  ) u_retry (
      .status     (status),
      .engine_hold(status.engine_hold_commit),
      .set        (entry_set),
      .reason     (reason),
      .mshr_idx   (mshr_idx),
      .read       ('0),
      .reads_set  ('0),
      .waiting    (entry_waiting),
      .entry      (entry),
      .clear      (retry_clear),
      .lock_wait  (lock_wait_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_wait <= 1'b0;
    end else begin
      lock_wait <= lock_wait_next;
    end
  end

  coo_fe_age #(
      .ENTRIES(CQ_ENTRIES),
      .PICKS  (1),
      .SLOTS  (1)
  ) u_age (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot    (slot),
      .occupied(busy),
      .request (request),
      .grant   (grant)
  );

  always_comb begin
    pick_idx = '0;
    for (int c = 0; c < CQ_ENTRIES; c++) begin
      if (grant[c]) pick_idx = pick_idx | CqW'(c);
    end
  end

  assign commit_open = !commit_op.valid || commit_op.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_op.valid <= 1'b0;
    end else if (commit_open) begin
      commit_op.valid <= |grant;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_open && |grant) begin
      commit_op.op            <= '0;
      commit_op.op.kind       <= OP_COMMIT;
      commit_op.op.src        <= SRC_COMMIT;
      commit_op.op.tag_id     <= entry[pick_idx];
      commit_op.op.addr       <= line[pick_idx];
      commit_op.op.size       <= size[pick_idx];
      commit_op.op.data       <= payload[pick_idx];
      commit_op.op.evict_mode <= EVICT_LINE;
      commit_op.op.orig_kind  <= OP_COMMIT;
    end
  end

  // ENTRY STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '{default: CQ_IDLE};
    end else begin
      for (int c = 0; c < CQ_ENTRIES; c++) begin
        logic res_here;

        res_here = res.res.tag_id == entry[c];

        if (alloc[c]) begin
          state[c] <= CQ_PEND;
        end else begin
          case (state[c])
            CQ_PEND: begin
              if (res_pwrite && res_here) begin
                state[c] <= res.res.res == RES_MERGE_READ ? CQ_MERGE : CQ_IDLE;
              end
            end
            CQ_MERGE: begin
              if (merge_hit[c]) state[c] <= CQ_COMP;
            end
            CQ_COMP: begin
              if (comp_hit[c]) state[c] <= CQ_READY;
            end
            CQ_READY: begin
              if (commit_open && grant[c]) state[c] <= CQ_ISSUE;
            end
            CQ_ISSUE: begin
              if (res_commit && res_here) begin
                if (res.res.res == RES_REPLAY) begin
                  state[c] <= CQ_READY;
                end else begin
                  state[c] <= CQ_IDLE;
                end
              end
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  // The free entry's reason is cleared every cycle, like its fields, so that no reason waits for
  // the late reserve.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reason <= '{default: RSN_NONE};
    end else begin
      for (int c = 0; c < CQ_ENTRIES; c++) begin
        if (slot[c]) begin
          reason[c] <= RSN_NONE;
        end else if (state[c] == CQ_ISSUE && res_commit && res.res.res == RES_REPLAY
            && res.res.tag_id == entry[c]) begin
          reason[c] <= res.res.reason;
        end
      end
    end
  end

  // The free entry's fields are loaded every cycle, whether or not it is reserved, to keep the
  // issue selection behind reserve off this load. A free entry's fields are never read.
  always_ff @(posedge clk) begin
    for (int c = 0; c < CQ_ENTRIES; c++) begin
      if (slot[c]) begin
        entry[c] <= reserve_entry;
        line[c]  <= reserve_line;
        wbuf[c]  <= reserve_wbuf;
      end
      if (comp_hit[c]) begin
        payload[c] <= comp_res.res.payload;
        size[c]    <= comp_res.res.size;
      end
      if (res_commit && res.res.res == RES_REPLAY && res.res.tag_id == entry[c]) begin
        mshr_idx[c] <= res.res.mshr_idx;
      end
    end
  end

endmodule
