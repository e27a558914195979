// Dependency vectors of the request table and the blocking registers read by issue selection.
module coo_fe_deps
  import coo_pkg::*;
  import coo_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entries and the next free ones
    input entry_state_t [RT_ENTRIES-1:0] state,
    input logic [RT_ENTRIES-1:0] entry_valid,
    input logic [RT_ENTRIES-1:0] is_write,
    input logic [RT_ENTRIES-1:0] err,
    input logic [RT_ENTRIES-1:0][S_ID_W-1:0] id,
    input line_addr_t [RT_ENTRIES-1:0] line,
    input logic [RT_ENTRIES-1:0] low_free_oh,
    input logic [RT_ENTRIES-1:0] high_free_oh,
    input logic [RT_ENTRIES-1:0] alloc_ar,

    // AR and AW intake
    input logic ar_take,
    input logic [S_ID_W-1:0] ar_id,
    input line_addr_t ar_line,
    input logic ar_err,
    input logic [S_ID_W-1:0] aw_id,
    input line_addr_t aw_line,

    // Grants
    input logic [RT_ENTRIES-1:0] first_grant,
    input logic read_open,
    input logic issue_valid,
    input op_kind_t issue_kind,
    input logic [RT_IDX_W-1:0] issue_entry,
    input logic read_void_q,
    input logic [RT_ENTRIES-1:0] b_grant,
    input logic b_open,

    // Blocking registers
    output logic [RT_ENTRIES-1:0] pending,
    output logic [RT_ENTRIES-1:0] line_block,  // registered ORs of the dependency rows
    output logic [RT_ENTRIES-1:0] id_block,
    output logic [RT_ENTRIES-1:0] younger_block,
    output logic [RT_ENTRIES-1:0] err_block,
    output logic [RT_ENTRIES-1:0] b_block
);

  localparam int unsigned Entries = RT_ENTRIES;

  // line_dep: older request to the same line that must finish first
  // id_dep: older request with the same ID and direction
  logic [Entries-1:0][Entries-1:0] line_dep;
  logic [Entries-1:0][Entries-1:0] id_dep;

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
  // so the rows are ORed with and without them and the register picks one. Only reads hold
  // order_stay, and a read is only issued from the oldest-request pick, so id_block takes that
  // pick straight from the age matrix and the read credit joins the select. An error read granted
  // this cycle still blocks for one more cycle. younger_block leaves the issue grant out, because
  // an older read of the same ID only returns to waiting by a void, and no read issues in the
  // cycle after a void.
  logic ar_line_block;
  logic ar_id_block;
  logic ar_err_block;

  assign ar_line_block = |ar_line_row;
  assign ar_id_block = read_open ? |(ar_id_match & order_stay & ~first_grant)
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
          id_block[i]   <= read_open ? |(id_dep[i] & order_stay & ~first_grant)
              : |(id_dep[i] & order_stay);
          err_block[i] <= |(id_dep[i] & (order_stay | read_issue_stay));
          b_block[i] <= b_open ? |(id_dep[i] & b_wait_stay & ~b_grant) : |(id_dep[i] & b_wait_stay);
        end
      end
    end
  end

endmodule
