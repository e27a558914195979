// Eligibility, oldest-first grants, the issue register and R slot allocation of the request table.
module coo_fe_issue
  import coo_pkg::*;
  import coo_fe_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entries
    input entry_state_t [RT_ENTRIES-1:0] state,
    input logic [RT_ENTRIES-1:0] entry_valid,
    input logic [RT_ENTRIES-1:0] is_write,
    input logic [RT_ENTRIES-1:0] err,
    input logic [RT_ENTRIES-1:0] full,
    input logic [RT_ENTRIES-1:0] data_ready,
    input logic [RT_ENTRIES-1:0][S_ID_W-1:0] id,
    input line_addr_t [RT_ENTRIES-1:0] line,
    input logic [RT_ENTRIES-1:0] half,
    input logic [RT_ENTRIES-1:0][7:0] len,
    input logic [RT_ENTRIES-1:0][WBUF_IDX_W-1:0] wbuf,
    input logic [RT_ENTRIES-1:0] low_free_oh,
    input logic [RT_ENTRIES-1:0] high_free_oh,
    input logic [RT_ENTRIES-1:0] retry_clear,

    // Blocking registers
    input logic [RT_ENTRIES-1:0] line_block,
    input logic [RT_ENTRIES-1:0] id_block,
    input logic [RT_ENTRIES-1:0] younger_block,
    input logic [RT_ENTRIES-1:0] err_block,
    input logic [RT_ENTRIES-1:0] b_block,

    // Read voids and MSHR answers
    input logic res_read_void,
    input logic [RT_IDX_W-1:0] res_entry,
    input logic ans_read,
    input logic ans_read_take,
    input logic [RT_IDX_W-1:0] ans_tag_id,
    input logic [1:0] ans_resp,
    input line_t ans_data,

    // Grants
    output logic [RT_ENTRIES-1:0] issue_grant,
    output logic [RT_ENTRIES-1:0] first_grant,
    output logic read_open,
    output logic [RT_ENTRIES-1:0] err_grant,
    output logic [RT_ENTRIES-1:0] b_grant,
    output logic issue_open,
    output logic issue_withdraw,
    output logic read_void_q,

    // Issue register
    coo_op_if.source front_op,
    output logic issue_valid,
    output op_kind_t issue_kind,
    output logic [RT_IDX_W-1:0] issue_entry,
    output logic [R_SLOT_W-1:0] issue_rslot,
    output logic [WBUF_IDX_W-1:0] issue_wbuf,
    input line_t issue_data,
    input line_strb_t issue_strb,
    input logic [SIZE_W-1:0] issue_size,
    input logic cq_avail,
    output logic cq_reserve,
    output logic [RT_IDX_W-1:0] cq_entry,
    output line_addr_t cq_line,
    output logic [WBUF_IDX_W-1:0] cq_wbuf,

    // R slots
    input logic slot_avail,
    input logic [R_SLOT_W-1:0] slot_tail,
    output logic slot_alloc,
    output logic slot_alloc_fill,
    output logic slot_alloc_zero,
    output logic [S_ID_W-1:0] slot_alloc_id,
    output logic [7:0] slot_alloc_len,
    output logic slot_alloc_half,
    output logic [1:0] slot_alloc_resp,
    output line_t slot_alloc_data
);

  localparam int unsigned Entries = RT_ENTRIES;

  // ELIGIBILITY
  logic [S_ID_W-1:0] issue_id;
  line_addr_t issue_line;
  logic err_wait;
  logic read_credit;
  logic err_credit;
  logic [S_ID_W-1:0] read_void_id_q;
  logic [Entries-1:0] err_waiting;
  logic [Entries-1:0] issue_ready;
  logic [3:0][Entries-1:0] request;
  logic [3:0][Entries-1:0] grant;

  // A read voided last cycle reaches id_block one cycle late, so no read issues in the cycle after
  // a void. Comparing its ID with every entry would cost more time than the cycle is worth.
  assign read_credit = slot_avail && !ans_read && !err_wait && !read_void_q;
  assign err_credit  = err_wait && slot_avail && !ans_read;

  for (genvar i = 0; i < Entries; i++) begin : gen_elig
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
    assign request[1][i] = err_waiting[i];
    assign request[2][i] = state[i] == ST_DONE && !b_block[i];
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
  // The error credit gates the oldest error read after the matrix for the same reason.
  assign issue_grant = read_credit ? grant[0] : grant[3];
  assign first_grant = grant[0];
  assign read_open   = issue_open && read_credit;
  assign err_grant   = err_credit ? grant[1] : '0;
  assign b_grant     = grant[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_wait <= 1'b0;
    end else begin
      err_wait <= |err_waiting;
    end
  end

  // ISSUE PICK
  // The fields are picked from both age matrix picks and the read credit chooses last, which
  // keeps the credit off the wide ORs. A write granted from grant[0] is the oldest ready write, so
  // grant[3] names it too and the write fields come from grant[3] alone. The R slot fields are
  // only used for a read, which only grant[0] gives.
  logic issue_any;
  logic issue_pick_read;
  logic issue_pick_pwrite;
  logic [RT_IDX_W-1:0] first_entry;
  logic [S_ID_W-1:0] first_id;
  line_addr_t first_line;
  logic [7:0] first_len;
  logic first_half;
  logic [RT_IDX_W-1:0] write_entry;
  logic [S_ID_W-1:0] write_id;
  line_addr_t write_line;
  logic [RT_IDX_W-1:0] pick_entry;
  op_kind_t pick_kind;
  logic [S_ID_W-1:0] pick_id;
  line_addr_t pick_line;
  logic [WBUF_IDX_W-1:0] pick_wbuf;

  always_comb begin
    first_entry = '0;
    first_id    = '0;
    first_line  = '0;
    first_len   = '0;
    first_half  = 1'b0;
    write_entry = '0;
    write_id    = '0;
    write_line  = '0;
    pick_wbuf   = '0;
    for (int i = 0; i < Entries; i++) begin
      if (grant[0][i]) begin
        first_entry = first_entry | RT_IDX_W'(i);
        first_id    = first_id | id[i];
        first_line  = first_line | line[i];
        first_len   = first_len | len[i];
        first_half  = first_half | half[i];
      end
      if (grant[3][i]) begin
        write_entry = write_entry | RT_IDX_W'(i);
        write_id    = write_id | id[i];
        write_line  = write_line | line[i];
        pick_wbuf   = pick_wbuf | wbuf[i];
      end
    end
  end

  assign pick_entry = read_credit ? first_entry : write_entry;
  assign pick_id    = read_credit ? first_id : write_id;
  assign pick_line  = read_credit ? first_line : write_line;

  always_comb begin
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

  // A read can only come from grant[0], so the read and any flags are ORed straight from the age
  // matrix and the read credit picks last. This keeps the credit off the wide OR that feeds the
  // R slot allocation.
  assign issue_pick_read = read_credit && |(grant[0] & ~is_write);
  assign issue_pick_pwrite = read_credit ? |(grant[0] & is_write & ~full) : |(grant[3] & ~full);
  assign issue_any = read_credit ? |grant[0] : |grant[3];
  assign issue_open = !issue_valid || front_op.ready || issue_withdraw;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else if (issue_open) begin
      issue_valid <= issue_any;
    end
  end

  // The register loads whenever it is open, to keep the late issue_any off its enables. Its
  // fields are only read while issue_valid is set.
  always_ff @(posedge clk) begin
    if (issue_open) begin
      issue_entry <= pick_entry;
      issue_kind  <= pick_kind;
      issue_id    <= pick_id;
      issue_line  <= pick_line;
      issue_wbuf  <= pick_wbuf;
      issue_rslot <= slot_tail;
    end
  end

  assign cq_reserve = issue_open && issue_pick_pwrite;
  assign cq_entry   = write_entry;
  assign cq_line    = write_line;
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
      if (grant[1][i]) begin
        err_id   = err_id | id[i];
        err_len  = err_len | len[i];
        err_half = err_half | half[i];
      end
    end
  end

  // Answers come first, then error reads, then new reads, so at most one slot is taken per cycle.
  assign err_take        = err_credit && |grant[1];
  assign issue_read_take = issue_open && issue_pick_read;

  always_comb begin
    slot_alloc      = ans_read_take || err_take || issue_read_take;
    slot_alloc_fill = ans_read_take || err_take;
    slot_alloc_zero = !ans_read_take && err_take;
    slot_alloc_data = ans_data;
    if (ans_read_take) begin
      slot_alloc_id   = id[ans_tag_id];
      slot_alloc_len  = len[ans_tag_id];
      slot_alloc_half = half[ans_tag_id];
      slot_alloc_resp = ans_resp;
    end else if (err_take) begin
      slot_alloc_id   = err_id;
      slot_alloc_len  = err_len;
      slot_alloc_half = err_half;
      slot_alloc_resp = AXI_RESP_SLVERR;
    end else begin
      slot_alloc_id   = first_id;
      slot_alloc_len  = first_len;
      slot_alloc_half = first_half;
      slot_alloc_resp = AXI_RESP_OKAY;
    end
  end

endmodule
