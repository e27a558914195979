// Request table entries, their hazards and retry conditions, and the line store.
module coo_mcc_fe_table
  import coo_pkg::*;
  import coo_mcc_pkg::*;
  import coo_mcc_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AR and AW intake
    input  logic                       ar_take,
    input  logic       [   S_ID_W-1:0] ar_id,
    input  line_addr_t                 ar_line,
    input  logic                       ar_half,
    input  logic       [          7:0] ar_len,
    input  logic       [          1:0] ar_resp,
    input  logic                       aw_take,
    input  logic       [   S_ID_W-1:0] aw_id,
    input  line_addr_t                 aw_line,
    input  logic       [          1:0] aw_resp,
    output logic                       one_free_next,
    output logic                       two_free_next,
    output logic       [REQ_IDX_W-1:0] aw_entry,
    output logic                       pool_waiting,

    // W beats
    input logic                  beat_valid,
    input logic [ REQ_IDX_W-1:0] beat_entry,
    input logic                  beat_half,
    input logic [AXI_STRB_W-1:0] beat_strb,
    input logic                  wdone_valid,
    input logic [ REQ_IDX_W-1:0] wdone_entry,

    // Pipeline results and completions
    coo_mcc_result_if.frontend result,
    coo_mcc_done_if.sink       rd_err,
    coo_mcc_done_if.sink       wr_done,
    coo_mcc_done_if.sink       rp_done,
    coo_line_out_if.sink       byp_line,
    coo_line_out_if.sink       full_line,

    // Compressor results
    input logic      comp_res_valid,
    input comp_res_t comp_res,

    // Grants of the units that take entries
    input  logic [REQ_ENTRIES-1:0] issue_take,
    input  logic [REQ_ENTRIES-1:0] comp_take,
    input  logic [REQ_ENTRIES-1:0] r_take,
    input  logic [REQ_ENTRIES-1:0] r_free,
    input  logic [REQ_ENTRIES-1:0] b_take,
    input  logic [REQ_ENTRIES-1:0] b_free,
    output logic [REQ_ENTRIES-1:0] issue_grant,
    output logic [REQ_ENTRIES-1:0] comp_grant,
    output logic [REQ_ENTRIES-1:0] r_grant,
    output logic [REQ_ENTRIES-1:0] b_grant,

    // Entry fields read by those units
    output fe_state_t  [REQ_ENTRIES-1:0]             state,
    output logic       [REQ_ENTRIES-1:0][S_ID_W-1:0] id,
    output line_addr_t [REQ_ENTRIES-1:0]             line,
    output logic       [REQ_ENTRIES-1:0]             half,
    output logic       [REQ_ENTRIES-1:0][       7:0] len,
    output mop_kind_t  [REQ_ENTRIES-1:0]             kind,
    output logic       [REQ_ENTRIES-1:0][       1:0] resp,
    output logic       [REQ_ENTRIES-1:0]             zero,
    output logic       [REQ_ENTRIES-1:0]             old_zero,
    output logic       [REQ_ENTRIES-1:0][SIZE_W-1:0] size,
    output line_strb_t [REQ_ENTRIES-1:0]             strb,
    output line_t      [REQ_ENTRIES-1:0]             line_store,
    output logic       [REQ_ENTRIES-1:0]             zero_hit,    // zero result of a read now
    output logic       [REQ_ENTRIES-1:0]             byp_hit,
    output logic       [REQ_ENTRIES-1:0]             full_hit,

    // Hazard state, for the checker
    output logic [REQ_ENTRIES-1:0]                  valid,
    output logic [REQ_ENTRIES-1:0]                  pending,
    output logic [REQ_ENTRIES-1:0][REQ_ENTRIES-1:0] line_dep,
    output logic [REQ_ENTRIES-1:0][REQ_ENTRIES-1:0] id_dep,
    output logic [REQ_ENTRIES-1:0]                  ar_slot,
    output logic [REQ_ENTRIES-1:0]                  aw_slot,

    // Drain for the commands
    input  logic hold,
    output logic fe_idle
);

  localparam int unsigned Entries = REQ_ENTRIES;

  // ENTRY STORAGE
  logic      [Entries-1:0]                is_write;
  logic      [Entries-1:0]                err;
  logic      [Entries-1:0]                comp_wait;
  mrsn_t     [Entries-1:0]                reason;
  logic      [Entries-1:0][MD_MSHR_W-1:0] mshr;
  logic      [Entries-1:0]                retry_ok;
  logic      [Entries-1:0]                retry_err;

  fe_state_t [Entries-1:0]                state_next;
  logic      [Entries-1:0]                replay_hit;

  for (genvar i = 0; i < Entries; i++) begin : gen_valid
    assign valid[i] = state[i] != ST_FREE;
  end

  // FREE ENTRIES
  // Reads take the lowest free entry and writes the highest. Both picks are made for each of the
  // four handshake outcomes and registered, which keeps the search off the handshakes. An entry
  // freed this cycle joins the pick one cycle later.
  logic [        3:0][Entries-1:0] low_case;
  logic [        3:0][Entries-1:0] high_case;
  logic [        3:0]              one_case;
  logic [        3:0]              two_case;
  logic [Entries-1:0]              free_vec;
  logic [Entries-1:0]              alloc_ar;
  logic [Entries-1:0]              alloc_aw;

  assign free_vec = ~valid;
  assign alloc_ar = ar_take ? ar_slot : '0;
  assign alloc_aw = aw_take ? aw_slot : '0;

  always_comb begin
    for (int outcome = 0; outcome < 4; outcome++) begin
      logic [Entries-1:0] free;
      logic [Entries-1:0] below;
      logic [Entries-1:0] above;

      free  = free_vec & ~(outcome[0] ? ar_slot : '0) & ~(outcome[1] ? aw_slot : '0);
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
      ar_slot <= {{(Entries - 1) {1'b0}}, 1'b1};
      aw_slot <= {1'b1, {(Entries - 1) {1'b0}}};
    end else begin
      ar_slot <= low_case[{aw_take, ar_take}];
      aw_slot <= high_case[{aw_take, ar_take}];
    end
  end

  assign one_free_next = one_case[{aw_take, ar_take}];
  assign two_free_next = two_case[{aw_take, ar_take}];

  always_comb begin
    aw_entry = '0;
    for (int i = 0; i < Entries; i++) begin
      if (aw_slot[i]) aw_entry = aw_entry | REQ_IDX_W'(i);
    end
  end

  // COMPLETION DECODE
  logic [Entries-1:0] result_hit;
  logic [Entries-1:0] rd_err_hit;
  logic [Entries-1:0] wr_done_hit;
  logic [Entries-1:0] rp_done_hit;
  logic [Entries-1:0] merge_hit;
  logic [Entries-1:0] comp_hit;
  logic [Entries-1:0] beat_hit;
  logic [Entries-1:0] wdone_hit;

  for (genvar i = 0; i < Entries; i++) begin : gen_hit
    assign result_hit[i] = result.valid && result.result.tag == REQ_IDX_W'(i);
    assign rd_err_hit[i] = rd_err.valid && rd_err.done.tag == REQ_IDX_W'(i);
    assign wr_done_hit[i] = wr_done.valid && wr_done.done.tag == REQ_IDX_W'(i);
    assign rp_done_hit[i] = rp_done.valid && rp_done.done.tag == REQ_IDX_W'(i);
    assign byp_hit[i] = byp_line.valid && byp_line.line.dst == DST_R
        && byp_line.line.dst_idx == TAG_ID_W'(i);
    assign full_hit[i] = full_line.valid && full_line.line.dst == DST_R
        && full_line.line.dst_idx == TAG_ID_W'(i);
    assign merge_hit[i] = full_line.valid && full_line.line.dst == DST_MERGE
        && full_line.line.dst_idx == TAG_ID_W'(i);
    assign comp_hit[i] = comp_res_valid && comp_res.dst == CDST_WRITE
        && comp_res.dst_idx == TAG_ID_W'(i);
    assign beat_hit[i] = beat_valid && beat_entry == REQ_IDX_W'(i);
    assign wdone_hit[i] = wdone_valid && wdone_entry == REQ_IDX_W'(i);
    assign zero_hit[i] = result_hit[i] && result.result.res == MRES_ZERO && !is_write[i];
    assign replay_hit[i] = result_hit[i] && result.result.res == MRES_REPLAY;
  end

  // LINE HAZARDS
  // A read holds its line until the line is back, a write until its completion. Reads after
  // reads do not wait, so only writes enter the row of a new read.
  logic [Entries-1:0] ar_line_row;
  logic [Entries-1:0] aw_line_row;
  logic [Entries-1:0] line_block;

  for (genvar i = 0; i < Entries; i++) begin : gen_pending
    assign pending[i] = !err[i] && (is_write[i]
        ? state[i] inside {ST_WDATA, ST_WAIT, ST_LOOKUP, ST_DATA, ST_COMP}
        : state[i] inside {ST_WAIT, ST_LOOKUP, ST_DATA});
    assign ar_line_row[i] = line[i] == ar_line && pending[i] && is_write[i];
    assign aw_line_row[i] = (line[i] == aw_line && pending[i])
        || (ar_slot[i] && ar_take && ar_resp == AXI_RESP_OKAY && ar_line == aw_line);
    assign line_block[i] = |(line_dep[i] & pending);
  end

  // ID ORDER
  // An entry owns its ID until its first beat or its B is loaded, and only older owners of the
  // same ID and direction enter its row.
  logic [Entries-1:0] r_owner;
  logic [Entries-1:0] b_owner;
  logic [Entries-1:0] ar_id_row;
  logic [Entries-1:0] aw_id_row;
  logic [Entries-1:0] r_block;
  logic [Entries-1:0] b_block;

  for (genvar i = 0; i < Entries; i++) begin : gen_owner
    assign r_owner[i]   = valid[i] && !is_write[i] && state[i] != ST_OUT;
    assign b_owner[i]   = valid[i] && is_write[i] && state[i] != ST_OUT;
    assign ar_id_row[i] = id[i] == ar_id && r_owner[i];
    assign aw_id_row[i] = id[i] == aw_id && b_owner[i];
    assign r_block[i]   = |(id_dep[i] & r_owner);
    assign b_block[i]   = |(id_dep[i] & b_owner);
  end

  // The rows of both slots are written every cycle, whether or not they are allocated. Other
  // rows drop an entry once it ends, which is at least a cycle before it can be allocated again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_dep <= '0;
      id_dep   <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (ar_slot[i]) begin
          line_dep[i] <= ar_line_row;
          id_dep[i]   <= ar_id_row;
        end else if (aw_slot[i]) begin
          line_dep[i] <= aw_line_row;
          id_dep[i]   <= aw_id_row;
        end else begin
          line_dep[i] <= line_dep[i] & pending;
          id_dep[i]   <= id_dep[i] & (r_owner | b_owner);
        end
      end
    end
  end

  // POOL WAIT
  // Refills otherwise run only while the controller is enabled, so a write accepted before ENABLE fell
  // still gets the refill it waits for.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_waiting <= 1'b0;
    end else begin
      pool_waiting <= 1'b0;
      for (int i = 0; i < Entries; i++) begin
        if (valid[i] && state[i] == ST_WAIT && reason[i] == MRSN_POOL_WAIT) begin
          pool_waiting <= 1'b1;
        end
      end
    end
  end

  // RETRY CONDITIONS
  // Registered from this cycle's levels. An entry replayed now is held for one cycle, because
  // its new reason is only stored at the end of this one.
  for (genvar i = 0; i < Entries; i++) begin : gen_retry
    logic condition;
    logic fill_err;

    always_comb begin
      case (reason[i])
        MRSN_MD_MISS: condition = !result.retry.mshr_busy[mshr[i]];
        MRSN_MSHR_FULL: condition = !result.retry.mshr_full;
        MRSN_LOCKED:
        condition = !(result.retry.lock_valid
            && result.retry.lock_page == line[i][PAGE_LINE_W+:PAGE_W]);
        MRSN_REPACK_BUSY: condition = !result.retry.repack_busy;
        MRSN_POOL_WAIT: condition = !result.retry.pool_refilling;
        default: condition = 1'b1;
      endcase
    end

    assign fill_err = reason[i] == MRSN_MD_MISS && result.retry.mshr_err[mshr[i]];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        retry_ok[i]  <= 1'b0;
        retry_err[i] <= 1'b0;
      end else begin
        retry_ok[i]  <= !replay_hit[i] && condition && !fill_err;
        retry_err[i] <= !replay_hit[i] && condition && fill_err;
      end
    end
  end

  // REQUESTS
  localparam int unsigned PickIssue = 0;
  localparam int unsigned PickComp = 1;
  localparam int unsigned PickR = 2;
  localparam int unsigned PickB = 3;
  localparam int unsigned Picks = 4;

  logic [Picks-1:0][Entries-1:0] request;
  logic [Picks-1:0][Entries-1:0] grant;

  for (genvar i = 0; i < Entries; i++) begin : gen_request
    assign request[PickIssue][i] = state[i] == ST_WAIT && retry_ok[i] && !line_block[i];
    assign request[PickComp][i] = state[i] == ST_COMP && comp_wait[i];
    assign request[PickR][i] = !is_write[i] && !r_block[i] && (state[i] == ST_RESP
        || (state[i] == ST_DATA && (byp_hit[i] || full_hit[i])) || zero_hit[i]);
    assign request[PickB][i] = is_write[i] && !b_block[i] && state[i] == ST_RESP;
  end

  coo_mcc_fe_age #(
      .ENTRIES(Entries),
      .PICKS  (Picks)
  ) u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .first_slot (ar_slot),
      .second_slot(aw_slot),
      .occupied   (valid),
      .request    (request),
      .grant      (grant)
  );

  assign issue_grant = grant[PickIssue];
  assign comp_grant  = grant[PickComp];
  assign r_grant     = grant[PickR];
  assign b_grant     = grant[PickB];

  // ENTRY STATE
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      state_next[i] = state[i];
      if (alloc_ar[i]) begin
        state_next[i] = ar_resp == AXI_RESP_OKAY ? ST_WAIT : ST_RESP;
      end else if (alloc_aw[i]) begin
        state_next[i] = ST_WDATA;
      end else begin
        case (state[i])
          ST_WDATA: begin
            if (wdone_hit[i]) begin
              if (err[i]) begin
                state_next[i] = ST_RESP;
              end else if (&(strb[i] | beat_mask(beat_hit[i], beat_half, beat_strb))) begin
                state_next[i] = ST_COMP;
              end else begin
                state_next[i] = ST_WAIT;
              end
            end
          end
          ST_WAIT: begin
            if (retry_err[i]) begin
              state_next[i] = ST_RESP;
            end else if (issue_take[i]) begin
              state_next[i] = ST_LOOKUP;
            end
          end
          ST_LOOKUP: begin
            if (result_hit[i]) begin
              case (result.result.res)
                MRES_ISSUED, MRES_REPACK: state_next[i] = ST_DATA;
                MRES_ZERO: state_next[i] = is_write[i] ? ST_COMP : (r_take[i] ? ST_OUT : ST_RESP);
                MRES_REPLAY: state_next[i] = ST_WAIT;
                default: state_next[i] = ST_RESP;
              endcase
            end
          end
          ST_DATA: begin
            if (byp_hit[i] || full_hit[i]) begin
              state_next[i] = r_take[i] ? ST_OUT : ST_RESP;
            end else if (merge_hit[i]) begin
              state_next[i] = ST_COMP;
            end else if (rd_err_hit[i] || wr_done_hit[i] || rp_done_hit[i]) begin
              state_next[i] = ST_RESP;
            end
          end
          ST_COMP: begin
            if (comp_hit[i]) begin
              state_next[i] = ST_WAIT;
            end
          end
          ST_RESP: begin
            if (r_take[i] || b_take[i]) begin
              state_next[i] = ST_OUT;
            end
          end
          ST_OUT: begin
            if (r_free[i] || b_free[i]) begin
              state_next[i] = ST_FREE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  function automatic line_strb_t beat_mask(logic hit, logic upper, logic [AXI_STRB_W-1:0] lanes);
    if (!hit) return '0;
    return upper ? {lanes, {AXI_STRB_W{1'b0}}} : {{AXI_STRB_W{1'b0}}, lanes};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '{default: ST_FREE};
    end else begin
      state <= state_next;
    end
  end

  // ENTRY FLAGS
  // Reads issue MOP_READ, partial writes MOP_MREAD and then MOP_WRITE, full writes MOP_WRITE.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      comp_wait <= '0;
      reason    <= '{default: MRSN_NONE};
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (!valid[i]) begin
          comp_wait[i] <= 1'b0;
          reason[i]    <= MRSN_NONE;
        end else begin
          if (state[i] != ST_COMP && state_next[i] == ST_COMP) begin
            comp_wait[i] <= 1'b1;
          end else if (comp_take[i]) begin
            comp_wait[i] <= 1'b0;
          end
          if (replay_hit[i]) begin
            reason[i] <= result.result.reason;
          end else if (state[i] == ST_COMP) begin
            reason[i] <= MRSN_NONE;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < Entries; i++) begin
      if (alloc_ar[i]) begin
        resp[i] <= ar_resp;
        zero[i] <= ar_resp != AXI_RESP_OKAY;
        kind[i] <= MOP_READ;
      end else if (alloc_aw[i]) begin
        // A full write enters compression straight from its W beats, with no old line.
        resp[i]     <= aw_resp;
        zero[i]     <= 1'b1;
        old_zero[i] <= 1'b1;
        kind[i]     <= MOP_WRITE;
      end else begin
        case (state[i])
          ST_WDATA: begin
            if (wdone_hit[i]) begin
              kind[i] <= MOP_MREAD;
            end
          end
          ST_WAIT: begin
            if (retry_err[i]) begin
              resp[i] <= AXI_RESP_SLVERR;
              zero[i] <= 1'b1;
            end
          end
          ST_LOOKUP: begin
            if (result_hit[i]) begin
              resp[i] <= result.result.res == MRES_ERROR ? result.result.resp : AXI_RESP_OKAY;
              zero[i] <= result.result.res != MRES_ISSUED;
              old_zero[i] <= 1'b1;
            end
            if (replay_hit[i]) begin
              mshr[i] <= result.result.mshr;
            end
          end
          ST_DATA: begin
            if (byp_hit[i] || full_hit[i]) begin
              zero[i] <= 1'b0;
            end else if (merge_hit[i]) begin
              old_zero[i] <= 1'b0;
            end else if (rd_err_hit[i]) begin
              resp[i] <= rd_err.done.resp;
              zero[i] <= 1'b1;
            end else if (wr_done_hit[i]) begin
              resp[i] <= wr_done.done.resp;
            end else if (rp_done_hit[i]) begin
              resp[i] <= rp_done.done.resp;
            end
          end
          ST_COMP: begin
            if (comp_hit[i]) begin
              kind[i] <= MOP_WRITE;
              size[i] <= comp_res.size;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // The fields of both slots are loaded every cycle, whether or not they are allocated, to keep
  // the handshakes off this wide load. A free entry's fields are never read.
  always_ff @(posedge clk) begin
    for (int i = 0; i < Entries; i++) begin
      if (ar_slot[i]) begin
        is_write[i] <= 1'b0;
        err[i]      <= ar_resp != AXI_RESP_OKAY;
        id[i]       <= ar_id;
        line[i]     <= ar_line;
        half[i]     <= ar_half;
        len[i]      <= ar_len;
      end else if (aw_slot[i]) begin
        is_write[i] <= 1'b1;
        err[i]      <= aw_resp != AXI_RESP_OKAY;
        id[i]       <= aw_id;
        line[i]     <= aw_line;
        half[i]     <= 1'b0;
        len[i]      <= '0;
      end
    end
  end

  // STROBES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strb <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (!valid[i]) begin
          strb[i] <= '0;
        end else if (beat_hit[i]) begin
          strb[i] <= strb[i] | beat_mask(1'b1, beat_half, beat_strb);
        end
      end
    end
  end

  // LINE STORE
  // Holds a read's line, a partial write's old line, and then the compressed payload of a write.
  always_ff @(posedge clk) begin
    for (int i = 0; i < Entries; i++) begin
      if (byp_hit[i]) begin
        line_store[i] <= byp_line.line.data;
      end else if (full_hit[i] || merge_hit[i]) begin
        line_store[i] <= full_line.line.data;
      end else if (comp_hit[i]) begin
        line_store[i] <= comp_res.payload;
      end
    end
  end

  // DRAIN
  // fe_idle is only asserted while hold keeps the ports closed, so no request can arrive in a
  // cycle in which it is seen.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fe_idle <= 1'b0;
    end else begin
      fe_idle <= hold && !(|valid) && !ar_take && !aw_take;
    end
  end

endmodule
