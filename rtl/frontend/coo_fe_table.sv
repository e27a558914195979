// Request table entries, their states and fields, and the parts that select and order them.
module coo_fe_table
  import coo_pkg::*;
  import coo_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AR and AW intake
    input  logic                        ar_take,
    input  logic       [    S_ID_W-1:0] ar_id,
    input  line_addr_t                  ar_line,
    input  logic                        ar_half,
    input  logic       [           7:0] ar_len,
    input  logic                        ar_err,
    input  logic                        aw_take,
    input  logic       [    S_ID_W-1:0] aw_id,
    input  line_addr_t                  aw_line,
    input  logic                        aw_err,
    output logic                        one_free_next,
    output logic                        two_free_next,
    output logic       [  RT_IDX_W-1:0] aw_entry,

    // W data and compression
    input  logic                  wbuf_alloc,
    input  logic [  RT_IDX_W-1:0] wbuf_alloc_entry,
    input  logic [WBUF_IDX_W-1:0] wbuf_alloc_line,
    input  logic                  wdone_valid,
    input  logic [  RT_IDX_W-1:0] wdone_entry,
    input  logic                  wdone_err,
    input  logic                  wdone_full,
    input  logic                  comp_done_valid,
    input  logic [  RT_IDX_W-1:0] comp_done_entry,
    output logic                  wbuf_release,
    output logic [WBUF_IDX_W-1:0] wbuf_release_line,

    // Issue register
           coo_op_if.source                  front_op,
    output logic                             issue_load,
    output logic            [WBUF_IDX_W-1:0] issue_wbuf,
    input  line_t                            issue_data,
    input  line_strb_t                       issue_strb,
    input  logic            [    SIZE_W-1:0] issue_size,
    input  logic                             cq_avail,
    input  logic                             cq_spare,
    output logic                             cq_reserve,
    output logic            [  RT_IDX_W-1:0] cq_entry,
    output line_addr_t                       cq_line,
    output logic            [WBUF_IDX_W-1:0] cq_wbuf,

    // Resolutions, answers and live status
    coo_res_if.sink      res,
    coo_ans_if.front     ans,
    coo_status_if.reader status,

    // R slots
    input  logic                               slot_avail,
    input  logic  [R_SLOT_W-1:0]               slot_tail,
    output logic                               slot_alloc,
    output logic                               slot_alloc_fill,
    output logic                               slot_alloc_zero,
    output logic  [  S_ID_W-1:0]               slot_alloc_id,
    output logic  [         7:0]               slot_alloc_len,
    output logic                               slot_alloc_half,
    output logic  [         1:0]               slot_alloc_resp,
    output line_t                              slot_alloc_data,
    output logic  [         1:0]               slot_void,
    output logic  [         1:0][R_SLOT_W-1:0] slot_void_idx,

    // Requests waiting on a set locked for compaction
    output logic lock_wait,

    // B channel
    output logic [S_ID_W-1:0] s_axi_bid,
    output logic [       1:0] s_axi_bresp,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready
);

  localparam int unsigned Entries = RT_ENTRIES;

  // ENTRY STORAGE
  entry_state_t [ Entries-1:0]                 state;
  logic         [ Entries-1:0]                 is_write;
  logic         [ Entries-1:0]                 err;
  logic         [ Entries-1:0]                 full;
  logic         [ Entries-1:0]                 data_ready;
  logic         [ Entries-1:0][    S_ID_W-1:0] id;
  line_addr_t   [ Entries-1:0]                 line;
  logic         [ Entries-1:0]                 half;
  logic         [ Entries-1:0][           7:0] len;
  logic         [ Entries-1:0][WBUF_IDX_W-1:0] wbuf;
  logic         [ Entries-1:0][  R_SLOT_W-1:0] rslot;
  rsn_t         [ Entries-1:0]                 reason;
  logic         [ Entries-1:0][MSHR_IDX_W-1:0] mshr_idx;
  logic         [ Entries-1:0][           1:0] resp;

  entry_state_t [ Entries-1:0]                 state_next;
  entry_state_t [ Entries-1:0]                 state_hold;
  rsn_t         [ Entries-1:0]                 reason_hold;
  logic         [ Entries-1:0]                 full_next;
  logic         [ Entries-1:0]                 data_ready_next;
  logic         [ Entries-1:0][  R_SLOT_W-1:0] rslot_next;
  rsn_t         [ Entries-1:0]                 reason_next;
  logic         [ Entries-1:0][MSHR_IDX_W-1:0] mshr_idx_next;
  logic         [ Entries-1:0][           1:0] resp_next;

  // FREE ENTRIES
  logic         [ Entries-1:0]                 entry_valid;
  logic         [ Entries-1:0]                 free_vec;
  logic         [ Entries-1:0]                 low_free_oh;
  logic         [ Entries-1:0]                 high_free_oh;
  logic         [RT_IDX_W-1:0]                 high_free;
  logic         [ Entries-1:0]                 alloc_ar;
  logic         [ Entries-1:0]                 alloc_aw;
  logic         [         3:0][   Entries-1:0] low_case;
  logic         [         3:0][   Entries-1:0] high_case;
  logic         [         3:0]                 one_case;
  logic         [         3:0]                 two_case;

  for (genvar i = 0; i < Entries; i++) begin : gen_vec
    assign entry_valid[i] = state[i] != ST_IDLE;
    assign free_vec[i]    = state[i] == ST_IDLE;
  end

  assign alloc_ar = ar_take ? low_free_oh : '0;
  assign alloc_aw = aw_take ? high_free_oh : '0;

  // The lowest and highest free entries are picked for the next cycle and registered. The pick is
  // made for each of the four handshake outcomes and chosen last, which keeps the 64-entry search
  // off the AR and AW handshakes. Entries freed this cycle join the pick one cycle later.
  always_comb begin
    for (int outcome = 0; outcome < 4; outcome++) begin
      logic [Entries-1:0] free;
      logic [Entries-1:0] below;
      logic [Entries-1:0] above;

      free  = free_vec & ~(outcome[0] ? low_free_oh : '0) & ~(outcome[1] ? high_free_oh : '0);
      below = free << 1;
      above = free >> 1;
      for (int shift = 1; shift < Entries; shift *= 2) begin
        below = below | (below << shift);
        above = above | (above >> shift);
      end
      low_case[outcome]  = free & ~below;
      high_case[outcome] = free & ~above;
      one_case[outcome]  = |free;
      two_case[outcome]  = |(free & below);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_free_oh  <= Entries'(1);
      high_free_oh <= Entries'(1) << (Entries - 1);
    end else begin
      low_free_oh  <= low_case[{aw_take, ar_take}];
      high_free_oh <= high_case[{aw_take, ar_take}];
    end
  end

  always_comb begin
    high_free = '0;
    for (int i = 0; i < Entries; i++) begin
      if (high_free_oh[i]) high_free = high_free | RT_IDX_W'(i);
    end
  end

  // Writes take the highest free entry and need two free, so an AR of the same cycle always gets its own.
  assign one_free_next = one_case[{aw_take, ar_take}];
  assign two_free_next = two_case[{aw_take, ar_take}];
  assign aw_entry = high_free;

  // RESOLUTION DECODE
  logic res_mine;
  logic [RT_IDX_W-1:0] res_entry;
  logic res_read_void;
  logic res_wbuf_free;

  assign res_mine = res.res.valid && (res.res.src == SRC_FRONT || res.res.src == SRC_COMMIT);
  assign res_entry = res.res.tag_id;

  assign res_read_void = res_mine && res.res.kind == OP_READ
      && (res.res.res == RES_MISS || res.res.res == RES_REPLAY);
  assign res_wbuf_free = res_mine
      && ((res.res.kind == OP_WRITE && (res.res.res == RES_DONE || res.res.res == RES_ENGINE))
      || (res.res.kind == OP_PWRITE && res.res.res == RES_MISS));

  assign wbuf_release = res_wbuf_free;
  assign wbuf_release_line = wbuf[res_entry];

  // ANSWERS
  logic ans_read;
  logic ans_read_take;
  logic ans_write_take;

  assign ans_read       = ans.valid && !ans.write;
  assign ans_read_take  = ans_read && slot_avail;
  assign ans_write_take = ans.valid && ans.write;
  assign ans.ready      = ans.write || slot_avail;

  // TABLE PARTS
  logic                    issue_valid;
  logic     [RT_IDX_W-1:0] issue_entry;
  op_kind_t                issue_kind;
  logic     [R_SLOT_W-1:0] issue_rslot;
  logic                    issue_open;
  logic                    issue_withdraw;
  logic                    read_void_q;
  logic     [ Entries-1:0] issue_grant;
  logic     [ Entries-1:0] first_grant;
  logic                    read_open;
  logic     [ Entries-1:0] err_grant;
  logic     [ Entries-1:0] b_grant;
  logic     [ Entries-1:0] retry_clear;
  logic     [ Entries-1:0] waiting;  // state is ST_WAIT, kept apart for issue selection
  logic     [ Entries-1:0] pending;
  logic     [ Entries-1:0] line_block;
  logic     [ Entries-1:0] id_block;
  logic     [ Entries-1:0] younger_block;
  logic     [ Entries-1:0] err_block;
  logic     [ Entries-1:0] b_block;
  logic                    b_open;
  logic                    b_take;
  logic     [RT_IDX_W-1:0] b_entry;
  set_idx_t [ Entries-1:0] entry_set;

  for (genvar i = 0; i < Entries; i++) begin : gen_set
    assign entry_set[i] = addr_set(line[i]);
  end

  // The retry conditions are registered for the next cycle from this cycle's status, reason and
  // set. An entry can thus issue one cycle after its set was locked, which is safe because the tag
  // pipeline replays it. An entry that returns to waiting gets its new reason in the same step,
  // so it is held for that cycle.
  logic [Entries+1:0] retry_clear_next;
  logic [Entries-1:0] entry_waiting;
  logic               lock_wait_next;

  for (genvar i = 0; i < Entries; i++) begin : gen_waiting
    assign entry_waiting[i] = state[i] == ST_WAIT;
  end

  // The request table entry is the eviction pool identity of its write.
  logic [Entries-1:0][RT_IDX_W-1:0] entry_index;

  for (genvar i = 0; i < Entries; i++) begin : gen_index
    assign entry_index[i] = RT_IDX_W'(i);
  end

  // A partial write of a locked set takes its first pass during the lock only while the commit
  // queue keeps an entry for other sets, because its commit holds that entry until the release.
  coo_fe_retry #(
      .ENTRIES(Entries + 2)
  ) u_retry (
      .status     (status),
      .engine_hold(status.engine_hold_front),
      .set        ({addr_set(aw_line), addr_set(ar_line), entry_set}),
      .reason     ({RSN_NONE, RSN_NONE, reason}),
      .mshr_idx   ({MSHR_IDX_W'(0), MSHR_IDX_W'(0), mshr_idx}),
      .read       ({2'b01, ~is_write}),
      .reads_set  ({2'b01, ~is_write | (~full & {Entries{cq_spare}})}),
      .waiting    ({2'b00, entry_waiting}),
      .entry      ({RT_IDX_W'(0), RT_IDX_W'(0), entry_index}),
      .clear      (retry_clear_next),
      .lock_wait  (lock_wait_next)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_wait <= 1'b0;
    end else begin
      lock_wait <= lock_wait_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_clear <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (low_free_oh[i]) begin
          retry_clear[i] <= retry_clear_next[Entries];
        end else if (high_free_oh[i]) begin
          retry_clear[i] <= retry_clear_next[Entries+1];
        end else begin
          retry_clear[i] <= retry_clear_next[i] && state[i] == ST_WAIT;
        end
      end
    end
  end

  // ISSUE SELECTION
  coo_fe_issue u_issue (
      .clk            (clk),
      .rst_n          (rst_n),
      .state          (state),
      .waiting        (waiting),
      .entry_valid    (entry_valid),
      .is_write       (is_write),
      .err            (err),
      .full           (full),
      .data_ready     (data_ready),
      .id             (id),
      .line           (line),
      .half           (half),
      .len            (len),
      .wbuf           (wbuf),
      .low_free_oh    (low_free_oh),
      .high_free_oh   (high_free_oh),
      .retry_clear    (retry_clear),
      .line_block     (line_block),
      .id_block       (id_block),
      .younger_block  (younger_block),
      .err_block      (err_block),
      .b_block        (b_block),
      .res_read_void  (res_read_void),
      .res_entry      (res_entry),
      .ans_read       (ans_read),
      .ans_read_take  (ans_read_take),
      .ans_tag_id     (ans.tag_id),
      .ans_resp       (ans.resp),
      .ans_data       (ans.data),
      .issue_grant    (issue_grant),
      .first_grant    (first_grant),
      .read_open      (read_open),
      .err_grant      (err_grant),
      .b_grant        (b_grant),
      .issue_open     (issue_open),
      .issue_withdraw (issue_withdraw),
      .read_void_q    (read_void_q),
      .front_op       (front_op),
      .issue_valid    (issue_valid),
      .issue_kind     (issue_kind),
      .issue_entry    (issue_entry),
      .issue_rslot    (issue_rslot),
      .issue_wbuf     (issue_wbuf),
      .issue_data     (issue_data),
      .issue_strb     (issue_strb),
      .issue_size     (issue_size),
      .cq_avail       (cq_avail),
      .cq_reserve     (cq_reserve),
      .cq_entry       (cq_entry),
      .cq_line        (cq_line),
      .cq_wbuf        (cq_wbuf),
      .slot_avail     (slot_avail),
      .slot_tail      (slot_tail),
      .slot_alloc     (slot_alloc),
      .slot_alloc_fill(slot_alloc_fill),
      .slot_alloc_zero(slot_alloc_zero),
      .slot_alloc_id  (slot_alloc_id),
      .slot_alloc_len (slot_alloc_len),
      .slot_alloc_half(slot_alloc_half),
      .slot_alloc_resp(slot_alloc_resp),
      .slot_alloc_data(slot_alloc_data)
  );

  // The W buffer takes new issue data after every cycle in which the register may load.
  assign issue_load       = issue_open;

  // R SLOT VOIDS
  assign slot_void[0]     = res_read_void;
  assign slot_void_idx[0] = rslot[res_entry];
  assign slot_void[1]     = issue_withdraw;
  assign slot_void_idx[1] = issue_rslot;


  // DEPENDENCY VECTORS
  coo_fe_deps u_deps (
      .clk          (clk),
      .rst_n        (rst_n),
      .state        (state),
      .entry_valid  (entry_valid),
      .is_write     (is_write),
      .err          (err),
      .id           (id),
      .line         (line),
      .low_free_oh  (low_free_oh),
      .high_free_oh (high_free_oh),
      .alloc_ar     (alloc_ar),
      .ar_take      (ar_take),
      .ar_id        (ar_id),
      .ar_line      (ar_line),
      .ar_err       (ar_err),
      .aw_id        (aw_id),
      .aw_line      (aw_line),
      .first_grant  (first_grant),
      .read_open    (read_open),
      .issue_valid  (issue_valid),
      .issue_kind   (issue_kind),
      .issue_entry  (issue_entry),
      .read_void_q  (read_void_q),
      .b_grant      (b_grant),
      .b_open       (b_open),
      .pending      (pending),
      .line_block   (line_block),
      .id_block     (id_block),
      .younger_block(younger_block),
      .err_block    (err_block),
      .b_block      (b_block)
  );

  // B RETURN
  coo_fe_bret u_bret (
      .clk         (clk),
      .rst_n       (rst_n),
      .b_grant     (b_grant),
      .id          (id),
      .resp        (resp),
      .b_open      (b_open),
      .b_take      (b_take),
      .b_entry     (b_entry),
      .s_axi_bid   (s_axi_bid),
      .s_axi_bresp (s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready)
  );

  // ENTRY STATE
  // state_hold leaves out the moves made by the three grants and by a withdrawal, which are
  // applied last.
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      logic res_here;
      logic ans_here;

      state_hold[i]      = state[i];
      full_next[i]       = full[i];
      data_ready_next[i] = data_ready[i];
      reason_hold[i]     = reason[i];
      mshr_idx_next[i]   = mshr_idx[i];
      resp_next[i]       = resp[i];
      res_here           = res_mine && res_entry == RT_IDX_W'(i);
      ans_here           = ans.tag_id == RT_IDX_W'(i);

      if (wdone_valid && wdone_entry == RT_IDX_W'(i)) begin
        full_next[i]       = wdone_full;
        data_ready_next[i] = !wdone_full;
      end
      if (comp_done_valid && comp_done_entry == RT_IDX_W'(i)) begin
        data_ready_next[i] = 1'b1;
      end

      if (alloc_ar[i] || alloc_aw[i]) begin
        state_hold[i]      = ST_WAIT;
        full_next[i]       = 1'b0;
        data_ready_next[i] = alloc_ar[i];
        reason_hold[i]     = RSN_NONE;
        resp_next[i]       = AXI_RESP_OKAY;
      end else begin
        case (state[i])
          ST_WAIT: begin
            if (wdone_valid && wdone_entry == RT_IDX_W'(i) && wdone_err) begin
              state_hold[i] = ST_DONE;
              resp_next[i]  = AXI_RESP_SLVERR;
            end
          end

          // A withdrawn read sits in the issue register, so no resolution can name it.
          // The reason is cleared once the entry has issued, so a withdrawn read waits on nothing.
          ST_ISSUE, ST_MERGE, ST_ENGINE: begin
            reason_hold[i] = RSN_NONE;
            if (res_here) begin
              case (res.res.res)
                RES_HIT: begin
                  if (!is_write[i]) begin
                    state_hold[i] = ST_IDLE;
                  end
                end
                RES_MISS: begin
                  state_hold[i] = ST_MISS;
                end
                RES_MERGE_READ: begin
                  state_hold[i] = ST_MERGE;
                end
                RES_ENGINE: begin
                  state_hold[i] = ST_ENGINE;
                end
                RES_DONE: begin
                  if (is_write[i]) begin
                    state_hold[i] = ST_DONE;
                  end
                end
                RES_REPLAY: begin
                  // A replayed COMMIT, PLACE or CCOMMIT is retried by its own source, so the entry stays put.
                  if (!(res.res.kind inside {OP_COMMIT, OP_PLACE, OP_CCOMMIT})) begin
                    state_hold[i]    = ST_WAIT;
                    reason_hold[i]   = res.res.reason;
                    mshr_idx_next[i] = res.res.mshr_idx;
                  end
                end
                default: begin
                end
              endcase
            end
          end

          ST_MISS: begin
            if (ans_here && ans_read_take) begin
              state_hold[i] = ST_IDLE;
            end else if (ans_here && ans_write_take) begin
              state_hold[i] = ST_DONE;
              resp_next[i]  = ans.resp;
            end
          end

          ST_RET: begin
            state_hold[i] = ST_IDLE;
          end

          ST_BRESP: begin
            if (b_take && b_entry == RT_IDX_W'(i)) begin
              state_hold[i] = ST_IDLE;
            end
          end

          default: begin
          end
        endcase
      end
    end
  end

  // GRANTS AND WITHDRAWAL
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      state_next[i] = state_hold[i];
      if (state[i] == ST_WAIT && state_hold[i] == ST_WAIT) begin
        if (issue_open && issue_grant[i]) begin
          state_next[i] = ST_ISSUE;
        end else if (err_grant[i]) begin
          state_next[i] = ST_RET;
        end
      end
      if (issue_withdraw && issue_entry == RT_IDX_W'(i)) begin
        state_next[i] = ST_WAIT;
      end
      if (state[i] == ST_DONE && b_open && b_grant[i]) begin
        state_next[i] = ST_BRESP;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= '{default: ST_IDLE};
      full       <= '0;
      data_ready <= '0;
      reason     <= '{default: RSN_NONE};
      waiting    <= '0;
    end else begin
      state      <= state_next;
      full       <= full_next;
      data_ready <= data_ready_next;
      reason     <= reason_next;
      // The decoded state has many readers, so issue selection gets a flag register of its own
      // to keep that fan-out out of the age matrix requests.
      for (int i = 0; i < Entries; i++) begin
        waiting[i] <= state_next[i] == ST_WAIT;
      end
    end
  end

  // The fields of the next free entries are written every cycle, whether or not the handshake
  // happens, to keep the handshakes off this wide load. A free entry's fields are never read.
  // A waiting entry follows the R slot tail, so it holds its slot from the cycle it issues.
  for (genvar i = 0; i < Entries; i++) begin : gen_rslot
    assign rslot_next[i]  = state[i] == ST_WAIT ? slot_tail : rslot[i];
    assign reason_next[i] = reason_hold[i];
  end

  always_ff @(posedge clk) begin
    rslot    <= rslot_next;
    mshr_idx <= mshr_idx_next;
    resp     <= resp_next;
    for (int i = 0; i < Entries; i++) begin
      if (low_free_oh[i]) begin
        is_write[i] <= 1'b0;
        err[i]      <= ar_err;
        id[i]       <= ar_id;
        line[i]     <= ar_line;
        half[i]     <= ar_half;
        len[i]      <= ar_len;
      end else if (high_free_oh[i]) begin
        is_write[i] <= 1'b1;
        err[i]      <= aw_err;
        id[i]       <= aw_id;
        line[i]     <= aw_line;
        half[i]     <= 1'b0;
        len[i]      <= '0;
      end
      if (wbuf_alloc && wbuf_alloc_entry == RT_IDX_W'(i)) begin
        wbuf[i] <= wbuf_alloc_line;
      end
    end
  end

endmodule
