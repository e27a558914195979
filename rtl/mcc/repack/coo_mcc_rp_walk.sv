// Walks the lines of a page in order, one per step, with each line's segment offset in the block.
module coo_mcc_rp_walk
  import coo_pkg::SIZE_W;
  import coo_mcc_pkg::*;
#(
    localparam int unsigned OFFSET_W = PAGE_SEG_W - 1,
    localparam int unsigned INDEX_W  = PAGE_LINE_W + 1
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    start,
    input  logic                                    advance,
    input  logic                                    gather,      // old layout, else new
    input  logic       [PAGE_LINES-1:0][SIZE_W-1:0] stored,      // sizes after the write
    input  logic       [PAGE_LINES-1:0][SIZE_W-1:0] old_slot,
    input  infl_t      [INFL_SLOTS-1:0]             old_infl,
    input  class_t                                  old_class,
    input  logic                                    old_mapped,
    input  page_line_t                              skip_line,   // not gathered
    input  class_t                                  new_class,
    output logic                                    valid,
    output page_line_t                              line,
    output logic                                    issue,
    output logic       [    SIZE_W-1:0]             size,
    output logic       [  OFFSET_W-1:0]             offset
);

  localparam logic [SIZE_W-1:0] FULL_SLOT = 3'd4;

  logic [   INDEX_W-1:0] index_q;
  logic [PAGE_SEG_W-1:0] prefix_q;
  logic [    SIZE_W-1:0] slot;
  logic                  infl_hit;
  logic [  OFFSET_W-1:0] infl_offset;

  assign valid = index_q < INDEX_W'(PAGE_LINES);
  assign line  = index_q[PAGE_LINE_W-1:0];
  assign size  = stored[line];

  // SLOT OF THE LINE
  always_comb begin
    if (gather) begin
      slot = old_slot[line];
    end else if (new_class == CLASS_FIXED) begin
      slot = FULL_SLOT;
    end else begin
      slot = size;
    end
  end

  // INFLATION SLOTS OF THE OLD LAYOUT
  always_comb begin
    infl_hit = 1'b0;
    infl_offset = '0;
    for (int k = INFL_SLOTS - 1; k >= 0; k--) begin
      if (old_infl[k].valid && old_infl[k].line == line) begin
        infl_hit = 1'b1;
        infl_offset = OFFSET_W'((PAGE_SEG_W'(32) << old_class) - PAGE_SEG_W'(4 * (k + 1)));
      end
    end
  end

  assign issue  = valid && size != '0 && (!gather || (old_mapped && line != skip_line));
  assign offset = gather && infl_hit ? infl_offset : prefix_q[OFFSET_W-1:0];

  // PREFIX SUM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_q  <= INDEX_W'(PAGE_LINES);
      prefix_q <= '0;
    end else if (start) begin
      index_q  <= '0;
      prefix_q <= '0;
    end else if (advance && valid) begin
      index_q  <= index_q + INDEX_W'(1);
      prefix_q <= prefix_q + PAGE_SEG_W'(slot);
    end
  end

endmodule
