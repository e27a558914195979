// M3 line location and write placement of the metadata pipeline.
module coo_mcc_md_decide
  import coo_pkg::SIZE_W;
  import coo_mcc_pkg::*;
  import coo_mcc_md_pkg::*;
#(
    parameter int unsigned LINES = PAGE_LINES,
    parameter type entry_t = md_entry_t
) (
    input logic lookup,  // a lookup that found its entry
    input mop_kind_t mop,
    input page_t page,
    input page_line_t line,
    input logic [SIZE_W-1:0] size,
    input entry_t entry,  // with every older update
    input logic [GROUPS-1:0][GROUP_SUM_W-1:0] slot_before,
    input logic [GROUPS-1:0][GROUP_SUM_W-1:0] slot_group,
    input logic [GROUPS-1:0][GROUP_SUM_W-1:0] stored_other,
    input logic infl_hit,
    input logic [INFL_IDX_W-1:0] infl_idx,
    input logic signed [DELTA_W:0] stored_delta,  // updates missed by the sums
    input logic lock_valid,
    input page_t lock_page,
    input logic ahead_locks,  // the op ahead may lock this page
    output md_plan_t plan,
    output md_patch_t patch
);

  localparam int unsigned SUM_W = PAGE_SEG_W + 2;
  localparam int unsigned LINE_SEGS = LINES * 4;
  localparam int unsigned CLASS_0_SEGS = LINE_SEGS / 8;  // class 3 holds every line at 4 segments

  logic       [PAGE_SEG_W-1:0] prefix;
  logic       [     SUM_W-1:0] total;
  logic       [     SUM_W-1:0] class_segs;
  logic       [  INFL_IDX_W:0] infl_count;
  logic       [     SUM_W-1:0] packed_new;
  logic       [PAGE_SEG_W-1:0] need_segs;
  logic       [    SIZE_W-1:0] stored_line;
  logic       [    SIZE_W-1:0] slot_line;
  logic                        write;
  logic                        in_place;
  logic                        room;
  seg_count_t                  line_offset;
  seg_count_t                  infl_offset;
  class_t                      need_class;

  assign write = mop == MOP_WRITE;
  assign stored_line = entry.stored[line];
  assign slot_line = entry.slot[line];
  assign class_segs = SUM_W'(CLASS_0_SEGS) << entry.cls;

  // SUMS
  always_comb begin
    prefix = '0;
    total  = '0;
    for (int group = 0; group < GROUPS; group++) begin
      prefix += PAGE_SEG_W'(slot_before[group]);
      total += SUM_W'(slot_group[group]);
    end
  end

  always_comb begin
    packed_new = SUM_W'(size);
    if (entry.mapped) begin
      packed_new += SUM_W'(stored_delta);
      for (int group = 0; group < GROUPS; group++) begin
        packed_new += SUM_W'(stored_other[group]);
      end
    end
  end

  // A sum past the page is impossible for a well-formed entry and is taken as the fixed class.
  assign need_segs = packed_new > SUM_W'(LINE_SEGS) ? PAGE_SEG_W'(LINE_SEGS)
      : packed_new[PAGE_SEG_W-1:0];

  always_comb begin
    infl_count = '0;
    for (int slot = 0; slot < INFL_SLOTS; slot++) begin
      infl_count += (INFL_IDX_W + 1)'(entry.infl[slot].valid);
    end
  end

  // NEEDED CLASS
  always_comb begin
    need_class = CLASS_FIXED;
    for (int cls = int'(CLASS_FIXED) - 1; cls >= 0; cls--) begin
      if (SUM_W'(need_segs) <= SUM_W'(CLASS_0_SEGS) << cls) begin
        need_class = class_t'(cls);
      end
    end
  end

  // LOCATION
  assign infl_offset = seg_count_t'(class_segs - SUM_W'({infl_count, 2'b00}) - SUM_W'(4));
  assign line_offset = infl_hit ? seg_count_t'(class_segs - SUM_W'({infl_idx, 2'b00}) - SUM_W'(4))
      : prefix;

  // PLACEMENT
  assign in_place = infl_hit || size <= slot_line;
  assign room = infl_count < (INFL_IDX_W + 1)'(INFL_SLOTS)
      && total + SUM_W'({infl_count, 2'b00}) + SUM_W'(4) <= class_segs;

  always_comb begin
    plan = '0;
    plan.locked = (lock_valid && lock_page == page) || ahead_locks;
    plan.need_class = need_class;
    plan.offset = line_offset;
    if (!write) begin
      plan.zero  = !entry.mapped || stored_line == '0;
      plan.size  = stored_line;
      plan.wcase = CASE_NONE;
    end else begin
      plan.size = size;
      if (!entry.mapped && size == '0) begin
        plan.wcase = CASE_NONE;
      end else if (entry.mapped && in_place) begin
        plan.wcase = CASE_INPLACE;
      end else if (entry.mapped && room) begin
        plan.wcase  = CASE_INFL;
        plan.offset = infl_offset;
      end else begin
        plan.wcase = CASE_REPACK;
      end
    end
  end

  always_comb begin
    patch = '0;
    patch.valid    = lookup && write && !plan.locked
        && (plan.wcase == CASE_INPLACE || plan.wcase == CASE_INFL);
    patch.infl = plan.wcase == CASE_INFL;
    patch.line = line;
    patch.size = size;
    patch.infl_idx = infl_count[INFL_IDX_W-1:0];
    patch.delta = DELTA_W'(size) - DELTA_W'(stored_line);
  end

endmodule
