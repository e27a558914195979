// Lookup register toward the metadata pipeline, loaded from the oldest entry ready to issue.
module coo_mcc_fe_issue
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic       [REQ_ENTRIES-1:0]             grant,
    output logic       [REQ_ENTRIES-1:0]             take,
    input  line_addr_t [REQ_ENTRIES-1:0]             line,
    input  mop_kind_t  [REQ_ENTRIES-1:0]             kind,
    input  logic       [REQ_ENTRIES-1:0][SIZE_W-1:0] size,
    input  line_t      [REQ_ENTRIES-1:0]             line_store,

    coo_mcc_lookup_if.frontend lookup
);

  localparam int unsigned Entries = REQ_ENTRIES;

  // PICK
  logic                       open;
  logic       [REQ_IDX_W-1:0] pick_tag;
  line_addr_t                 pick_line;
  mop_kind_t                  pick_kind;
  logic       [          1:0] pick_kind_bits;
  logic       [   SIZE_W-1:0] pick_size;
  line_t                      pick_payload;

  always_comb begin
    pick_tag       = '0;
    pick_line      = '0;
    pick_kind_bits = '0;
    pick_size      = '0;
    pick_payload   = '0;
    for (int i = 0; i < Entries; i++) begin
      if (grant[i]) begin
        pick_tag       = pick_tag | REQ_IDX_W'(i);
        pick_line      = pick_line | line[i];
        pick_kind_bits = pick_kind_bits | kind[i];
        pick_size      = pick_size | size[i];
        pick_payload   = pick_payload | line_store[i];
      end
    end
  end

  assign pick_kind = mop_kind_t'(pick_kind_bits);
  assign open = !lookup.valid || lookup.ready;
  assign take = open ? grant : '0;

  // LOOKUP REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup.valid <= 1'b0;
    end else if (open) begin
      lookup.valid <= |grant;
    end
  end

  // Reads carry no payload, so their size and payload fields are zero.
  always_ff @(posedge clk) begin
    if (open) begin
      lookup.op.kind    <= pick_kind;
      lookup.op.tag     <= pick_tag;
      lookup.op.page    <= pick_line[PAGE_LINE_W+:PAGE_W];
      lookup.op.line    <= pick_line[PAGE_LINE_W-1:0];
      lookup.op.size    <= pick_kind == MOP_WRITE ? pick_size : '0;
      lookup.op.payload <= pick_kind == MOP_WRITE ? pick_payload : '0;
    end
  end

endmodule
