// Request table with dependency vectors, issue selection and B return.
module coo_fe_table
  import coo_pkg::*;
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
    input  logic       [WBUF_IDX_W-1:0] aw_wbuf,
    output logic                        one_free,
    output logic                        two_free,
    output logic       [  RT_IDX_W-1:0] aw_entry,

    // W data and compression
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
    output logic                               slot_fail,
    output logic  [R_SLOT_W-1:0]               slot_fail_idx,

    // Requests waiting on a set locked for compaction
    output logic lock_wait,

    // B channel
    output logic [S_ID_W-1:0] s_axi_bid,
    output logic [       1:0] s_axi_bresp,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready
);

  typedef enum logic [3:0] {
    ST_IDLE   = 4'd0,
    ST_WAIT   = 4'd1,  // waiting for issue, W data or a retry condition
    ST_ISSUE  = 4'd2,  // in the issue register or the tag pipeline
    ST_MISS   = 4'd3,  // taken by an MSHR, answer pending
    ST_MERGE  = 4'd4,  // partial write between its two passes
    ST_ENGINE = 4'd5,  // held by the compaction engine
    ST_RET    = 4'd6,  // error read placed in an R slot, freed next cycle
    ST_DONE   = 4'd7,  // write done, B not yet sent
    ST_BRESP  = 4'd8   // B presented
  } entry_state_t;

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

  // line_dep: older request to the same line that must finish first
  // id_dep: older request with the same ID and direction
  logic         [ Entries-1:0][   Entries-1:0] line_dep;
  logic         [ Entries-1:0][   Entries-1:0] id_dep;

  // FREE ENTRIES
  logic         [ Entries-1:0]                 entry_valid;
  logic         [ Entries-1:0]                 free_vec;
  logic         [ Entries-1:0]                 low_free_oh;
  logic         [ Entries-1:0]                 high_free_oh;
  logic         [RT_IDX_W-1:0]                 high_free;
  logic                                        one_free_q;
  logic                                        two_free_q;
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
      one_free_q   <= 1'b1;
      two_free_q   <= 1'b1;
    end else begin
      low_free_oh  <= low_case[{aw_take, ar_take}];
      high_free_oh <= high_case[{aw_take, ar_take}];
      one_free_q   <= one_case[{aw_take, ar_take}];
      two_free_q   <= two_case[{aw_take, ar_take}];
    end
  end

  always_comb begin
    high_free = '0;
    for (int i = 0; i < Entries; i++) begin
      if (high_free_oh[i]) high_free = high_free | RT_IDX_W'(i);
    end
  end

  // Writes take the highest free entry and need two free, so an AR of the same cycle always gets its own.
  assign one_free = one_free_q;
  assign two_free = two_free_q;
  assign aw_entry = high_free;

  // RESOLUTION DECODE
  logic res_mine;
  logic [RT_IDX_W-1:0] res_entry;
  logic res_read_void;
  logic res_read_fail;
  logic res_wbuf_free;

  assign res_mine = res.res.valid && (res.res.src == SRC_FRONT || res.res.src == SRC_COMMIT);
  assign res_entry = res.res.tag_id;

  assign res_read_void = res_mine && res.res.kind == OP_READ
      && (res.res.res == RES_MISS || res.res.res == RES_REPLAY);
  assign res_read_fail = res_mine && res.res.kind == OP_READ && res.res.res == RES_ERROR;
  assign res_wbuf_free = res_mine
      && ((res.res.kind == OP_WRITE && (res.res.res == RES_DONE || res.res.res == RES_ENGINE
          || res.res.res == RES_ERROR))
      || (res.res.kind == OP_PWRITE && (res.res.res == RES_MISS || res.res.res == RES_ERROR)));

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

  // ELIGIBILITY
  logic issue_valid;
  logic [RT_IDX_W-1:0] issue_entry;
  op_kind_t issue_kind;
  logic [S_ID_W-1:0] issue_id;
  line_addr_t issue_line;
  logic [R_SLOT_W-1:0] issue_rslot;
  logic issue_open;
  logic issue_withdraw;
  logic err_wait;
  logic read_credit;
  logic err_credit;
  logic [Entries-1:0] retry_clear;
  logic [Entries-1:0] line_block;  // registered ORs of the dependency rows
  logic [Entries-1:0] id_block;
  logic [Entries-1:0] younger_block;
  logic [Entries-1:0] err_block;
  logic [Entries-1:0] b_block;
  logic read_void_q;
  logic [S_ID_W-1:0] read_void_id_q;
  logic [Entries-1:0] pending;
  logic [Entries-1:0] err_waiting;
  logic [Entries-1:0] issue_ready;
  logic [3:0][Entries-1:0] request;
  logic [3:0][Entries-1:0] grant;
  logic [Entries-1:0] issue_grant;
  logic [Entries-1:0] err_grant;
  logic [Entries-1:0] b_grant;
  set_idx_t [Entries-1:0] entry_set;

  // A read voided last cycle reaches id_block one cycle late, so no read issues in the cycle after
  // a void. Comparing its ID with every entry would cost more time than the cycle is worth.
  assign read_credit = slot_avail && !ans_read && !err_wait && !read_void_q;
  assign err_credit  = err_wait && slot_avail && !ans_read;

  for (genvar i = 0; i < Entries; i++) begin : gen_elig
    assign entry_set[i] = addr_set(line[i]);

    // A read waits for older same-ID reads without an R slot. Writes issue in any order, because B
    // order is kept at the B register and same-line writes are ordered by line_dep. Error reads
    // skip the pipeline and its same-ID replay, so they also wait for older same-ID reads in flight.
    // A read sent back while younger same-ID reads are still in the pipeline waits until they
    // are resolved. Those reads are replayed behind it, and a retry that reaches T2 while their
    // replays sit in the same-ID window would be replayed in turn, round after round.
    assign issue_ready[i] = state[i] == ST_WAIT && !err[i] && data_ready[i] && retry_clear[i]
        && !line_block[i] && !id_block[i]
        && (is_write[i] ? (full[i] || cq_avail) : !younger_block[i]);
    assign request[0][i] = issue_ready[i];
    assign request[3][i] = issue_ready[i] && is_write[i];
    assign err_waiting[i] = state[i] == ST_WAIT && err[i] && !is_write[i] && !err_block[i];
    assign request[1][i] = err_waiting[i] && err_credit;
    assign request[2][i] = state[i] == ST_DONE && !b_block[i];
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

  coo_fe_retry #(
      .ENTRIES(Entries + 2)
  ) u_retry (
      .status   (status),
      .set      ({addr_set(aw_line), addr_set(ar_line), entry_set}),
      .reason   ({RSN_NONE, RSN_NONE, reason}),
      .mshr_idx ({MSHR_IDX_W'(0), MSHR_IDX_W'(0), mshr_idx}),
      .read     ({2'b00, ~is_write}),
      .waiting  ({2'b00, entry_waiting}),
      .clear    (retry_clear_next),
      .lock_wait(lock_wait_next)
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

  coo_fe_age #(
      .ENTRIES(Entries),
      .PICKS  (4),
      .SLOTS  (2)
  ) u_age (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot    ({high_free_oh, low_free_oh}),
      .occupied(entry_valid),
      .request (request),
      .grant   (grant)
  );

  // The oldest ready write is picked beside the oldest ready request, and the read credit chooses
  // between them. This keeps the credit, which depends on the MSHR answer, off the age matrix.
  assign issue_grant = read_credit ? grant[0] : grant[3];
  assign err_grant   = grant[1];
  assign b_grant     = grant[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_wait <= 1'b0;
    end else begin
      err_wait <= |err_waiting;
    end
  end

  // ISSUE PICK
  logic issue_any;
  logic issue_pick_read;
  logic issue_pick_pwrite;
  logic [RT_IDX_W-1:0] pick_entry;
  op_kind_t pick_kind;
  logic [S_ID_W-1:0] pick_id;
  line_addr_t pick_line;
  logic [WBUF_IDX_W-1:0] pick_wbuf;
  logic [7:0] pick_len;
  logic pick_half;

  always_comb begin
    pick_entry = '0;
    pick_id    = '0;
    pick_line  = '0;
    pick_wbuf  = '0;
    pick_len   = '0;
    pick_half  = 1'b0;
    issue_pick_read = 1'b0;
    issue_pick_pwrite = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      if (issue_grant[i]) begin
        pick_entry = pick_entry | RT_IDX_W'(i);
        pick_id    = pick_id | id[i];
        pick_line  = pick_line | line[i];
        pick_wbuf  = pick_wbuf | wbuf[i];
        pick_len   = pick_len | len[i];
        pick_half  = pick_half | half[i];
        issue_pick_read = issue_pick_read | ~is_write[i];
        issue_pick_pwrite = issue_pick_pwrite | (is_write[i] & ~full[i]);
      end
    end
    if (issue_pick_read) begin
      pick_kind = OP_READ;
    end else if (issue_pick_pwrite) begin
      pick_kind = OP_PWRITE;
    end else begin
      pick_kind = OP_WRITE;
    end
  end

  // A same-ID read that missed or replayed in the last cycle pulls back a read held here, because
  // the held read would reach T2 after the window in which the pipeline replays it. The void is
  // taken from a register to keep the resolution off issue selection. A read loaded in the cycle
  // of the void and granted at once still reaches T2 while the voided read is in T7.

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_void_q <= 1'b0;
    end else begin
      read_void_q <= res_read_void;
    end
  end

  always_ff @(posedge clk) begin
    read_void_id_q <= id[res_entry];
  end

  assign issue_withdraw = issue_valid && !front_op.ready && issue_kind == OP_READ
      && read_void_q && read_void_id_q == issue_id;

  assign issue_open = !issue_valid || front_op.ready || issue_withdraw;
  assign issue_any = |issue_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else if (issue_open) begin
      issue_valid <= issue_any;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_open && issue_any) begin
      issue_entry <= pick_entry;
      issue_kind  <= pick_kind;
      issue_id    <= pick_id;
      issue_line  <= pick_line;
      issue_wbuf  <= pick_wbuf;
      issue_rslot <= slot_tail;
    end
  end

  // The W buffer takes new issue data after every cycle in which the register may load.
  assign issue_load = issue_open;
  assign cq_reserve = issue_open && issue_pick_pwrite;
  assign cq_entry   = pick_entry;
  assign cq_line    = pick_line;
  assign cq_wbuf    = pick_wbuf;

  // OPERATION
  always_comb begin
    front_op.valid         = issue_valid;
    front_op.op            = '0;
    front_op.op.kind       = issue_kind;
    front_op.op.src        = SRC_FRONT;
    front_op.op.tag_id     = issue_entry;
    front_op.op.rslot      = issue_rslot;
    front_op.op.axi_id     = issue_id;
    front_op.op.addr       = issue_line;
    front_op.op.evict_mode = EVICT_LINE;
    front_op.op.orig_kind  = issue_kind;
    if (issue_kind != OP_READ) begin
      front_op.op.size = issue_size;
      front_op.op.data = issue_data;
      front_op.op.strb = issue_strb;
    end
  end

  // R SLOT ALLOCATION
  logic err_take;
  logic issue_read_take;
  logic [S_ID_W-1:0] err_id;
  logic [7:0] err_len;
  logic err_half;

  always_comb begin
    err_id   = '0;
    err_len  = '0;
    err_half = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      if (err_grant[i]) begin
        err_id   = err_id | id[i];
        err_len  = err_len | len[i];
        err_half = err_half | half[i];
      end
    end
  end

  // Answers come first, then error reads, then new reads, so at most one slot is taken per cycle.
  assign err_take        = |err_grant;
  assign issue_read_take = issue_open && issue_pick_read;

  always_comb begin
    slot_alloc      = ans_read_take || err_take || issue_read_take;
    slot_alloc_fill = ans_read_take || err_take;
    slot_alloc_zero = !ans_read_take && err_take;
    slot_alloc_data = ans.data;
    if (ans_read_take) begin
      slot_alloc_id   = id[ans.tag_id];
      slot_alloc_len  = len[ans.tag_id];
      slot_alloc_half = half[ans.tag_id];
      slot_alloc_resp = ans.resp;
    end else if (err_take) begin
      slot_alloc_id   = err_id;
      slot_alloc_len  = err_len;
      slot_alloc_half = err_half;
      slot_alloc_resp = AXI_RESP_SLVERR;
    end else begin
      slot_alloc_id   = pick_id;
      slot_alloc_len  = pick_len;
      slot_alloc_half = pick_half;
      slot_alloc_resp = AXI_RESP_OKAY;
    end
  end

  assign slot_void[0]     = res_read_void;
  assign slot_void_idx[0] = rslot[res_entry];
  assign slot_void[1]     = issue_withdraw;
  assign slot_void_idx[1] = issue_rslot;
  assign slot_fail        = res_read_fail;
  assign slot_fail_idx    = rslot[res_entry];

  // B REGISTER
  logic b_open;
  logic b_take;
  logic [RT_IDX_W-1:0] b_entry;
  logic [RT_IDX_W-1:0] b_pick_entry;
  logic [S_ID_W-1:0] b_pick_id;
  logic [1:0] b_pick_resp;

  always_comb begin
    b_pick_entry = '0;
    b_pick_id    = '0;
    b_pick_resp  = '0;
    for (int i = 0; i < Entries; i++) begin
      if (b_grant[i]) begin
        b_pick_entry = b_pick_entry | RT_IDX_W'(i);
        b_pick_id    = b_pick_id | id[i];
        b_pick_resp  = b_pick_resp | resp[i];
      end
    end
  end

  assign b_take = s_axi_bvalid && s_axi_bready;
  assign b_open = !s_axi_bvalid || s_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axi_bvalid <= 1'b0;
    end else if (b_open) begin
      s_axi_bvalid <= |b_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (b_open && |b_grant) begin
      b_entry     <= b_pick_entry;
      s_axi_bid   <= b_pick_id;
      s_axi_bresp <= b_pick_resp;
    end
  end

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
                RES_ERROR: begin
                  if (is_write[i]) begin
                    state_hold[i] = ST_DONE;
                    resp_next[i]  = AXI_RESP_SLVERR;
                  end else begin
                    state_hold[i] = ST_IDLE;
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
    end else begin
      state      <= state_next;
      full       <= full_next;
      data_ready <= data_ready_next;
      reason     <= reason_next;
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
        wbuf[i]     <= aw_wbuf;
      end
    end
  end

  // DEPENDENCY VECTORS
  logic [Entries-1:0] ar_line_match;
  logic [Entries-1:0] aw_line_match;
  logic [Entries-1:0] ar_id_match;
  logic [Entries-1:0] aw_id_match;
  logic [Entries-1:0] ar_line_row;
  logic [Entries-1:0] aw_line_row;
  logic [Entries-1:0] ar_id_row;
  logic [Entries-1:0] aw_id_row;
  logic [Entries-1:0] ar_slot_q;  // next free entries of the last cycle
  logic [Entries-1:0] aw_slot_q;
  logic [Entries-1:0] ar_line_row_q;
  logic [Entries-1:0] aw_line_row_q;
  logic [Entries-1:0] ar_id_row_q;
  logic [Entries-1:0] aw_id_row_q;
  logic [Entries-1:0][Entries-1:0] line_dep_q;
  logic [Entries-1:0][Entries-1:0] id_dep_q;

  // Rows are masked with this cycle's pending and valid vectors, so a request that ends now leaves
  // them one cycle later. Its bit is still cleared before the entry can be allocated again,
  // because a freed entry joins the free pick one cycle late.
  for (genvar i = 0; i < Entries; i++) begin : gen_match
    // A write stops blocking its line once it is done, a read once it leaves the table.
    assign pending[i] = entry_valid[i] && !err[i]
        && !(is_write[i] && (state[i] == ST_DONE || state[i] == ST_BRESP));
    assign ar_line_match[i] = line[i] == ar_line;
    assign aw_line_match[i] = line[i] == aw_line;
    assign ar_id_match[i] = id[i] == ar_id && !is_write[i];
    assign aw_id_match[i] = id[i] == aw_id && is_write[i];
  end

  // Error requests never use their line rows, which therefore skip the late burst check.
  assign ar_line_row = ar_line_match & is_write & pending;
  assign aw_line_row = (aw_line_match & pending)
      | ((ar_take && !ar_err && ar_line == aw_line) ? alloc_ar : '0);
  assign ar_id_row = ar_id_match & entry_valid;
  assign aw_id_row = aw_id_match & entry_valid;

  // The rows of the next free entries are staged for a cycle and read from there, whether or not
  // the handshake happened, to keep the AR and AW compares off the 64 row registers.
  always_ff @(posedge clk) begin
    ar_line_row_q <= ar_line_row;
    aw_line_row_q <= aw_line_row;
    ar_id_row_q   <= ar_id_row;
    aw_id_row_q   <= aw_id_row;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_slot_q <= '0;
      aw_slot_q <= '0;
    end else begin
      ar_slot_q <= low_free_oh;
      aw_slot_q <= high_free_oh;
    end
  end

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      if (ar_slot_q[i]) begin
        line_dep[i] = ar_line_row_q;
        id_dep[i]   = ar_id_row_q;
      end else if (aw_slot_q[i]) begin
        line_dep[i] = aw_line_row_q;
        id_dep[i]   = aw_id_row_q;
      end else begin
        line_dep[i] = line_dep_q[i];
        id_dep[i]   = id_dep_q[i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_dep_q <= '0;
      id_dep_q   <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        line_dep_q[i] <= line_dep[i] & pending;
        id_dep_q[i]   <= id_dep[i] & entry_valid;
      end
    end
  end

  // NEXT CYCLE VECTORS
  // Resolutions and MSHR answers are left out of these vectors to keep them off the blocking
  // registers. Both only end a block, except for a same-ID read void, which read_credit covers
  // for the cycle it is missing.
  logic [Entries-1:0] order_stay;
  logic [Entries-1:0] read_issue_stay;
  logic [Entries-1:0] b_wait_stay;
  logic [Entries-1:0] withdraw_entry;

  // The withdrawal waits on the tag pipeline's ready and on an ID compare, so a read in the issue
  // register counts as waiting after any void. If it is not withdrawn it blocks one cycle too long.
  assign withdraw_entry = read_void_q && issue_valid && issue_kind == OP_READ
      ? Entries'(1) << issue_entry : '0;

  for (genvar i = 0; i < Entries; i++) begin : gen_next
    assign order_stay[i] = !is_write[i]
        && (state[i] == ST_WAIT || state[i] == ST_MISS || withdraw_entry[i]);
    assign read_issue_stay[i] = !is_write[i] && state[i] == ST_ISSUE;
    assign b_wait_stay[i] = state[i] != ST_IDLE && state[i] != ST_BRESP;
  end

  // BLOCKING REGISTERS
  // Each bit holds next cycle's OR over its dependency row, so issue selection starts from
  // registers. The row of the next AR is ORed once and only picked per entry. A new write waits
  // at least one cycle for its W data, so its blocks start set. The issue and B grants come late,
  // so the rows are ORed with and without them and the register picks one. An error read granted
  // this cycle still blocks for one more cycle. younger_block leaves the issue grant out, because
  // an older read of the same ID only returns to waiting by a void, and no read issues in the
  // cycle after a void.
  logic ar_line_block;
  logic ar_id_block;
  logic ar_err_block;

  assign ar_line_block = |ar_line_row;
  assign ar_id_block = issue_open ? |(ar_id_match & order_stay & ~issue_grant)
      : |(ar_id_match & order_stay);
  assign ar_err_block = |(ar_id_match & (order_stay | read_issue_stay));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_block    <= '0;
      id_block      <= '0;
      younger_block <= '0;
      err_block     <= '0;
      b_block       <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        logic [Entries-1:0] younger;

        for (int j = 0; j < Entries; j++) begin
          younger[j] = id_dep[j][i];
        end
        younger_block[i] <= |(younger & read_issue_stay);
        if (low_free_oh[i]) begin
          line_block[i] <= ar_line_block;
          id_block[i]   <= ar_id_block;
          err_block[i]  <= ar_err_block;
          b_block[i]    <= 1'b0;
        end else if (high_free_oh[i]) begin
          line_block[i] <= 1'b1;
          id_block[i]   <= 1'b0;
          err_block[i]  <= 1'b0;
          b_block[i]    <= 1'b1;
        end else begin
          line_block[i] <= |(line_dep[i] & pending);
          id_block[i]   <= issue_open ? |(id_dep[i] & order_stay & ~issue_grant)
              : |(id_dep[i] & order_stay);
          err_block[i] <= |(id_dep[i] & (order_stay | read_issue_stay));
          b_block[i] <= b_open ? |(id_dep[i] & b_wait_stay & ~b_grant) : |(id_dep[i] & b_wait_stay);
        end
      end
    end
  end

endmodule
