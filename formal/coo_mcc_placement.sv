// Locate and write placement of the metadata pipeline on a small page, for the placement proof.
module coo_mcc_placement
  import coo_pkg::SIZE_W;
  import coo_mcc_pkg::*;
  import coo_mcc_md_pkg::*;
#(
    parameter  int unsigned LINES  = 8,
    parameter  bit          WRITES = 1'b0,  // properties of the written entry, else of the decision
    localparam int unsigned SEGS_W = 8
) (
    input mop_kind_t                            mop,
    input page_line_t                           line,
    input logic       [    SIZE_W-1:0]          size,
    input logic                                 mapped,
    input class_t                               cls,
    input block_t                               block,
    input logic       [     LINES-1:0][SIZE_W-1:0] stored,
    input logic       [     LINES-1:0][SIZE_W-1:0] slot,
    input infl_t      [INFL_SLOTS-1:0]          infl,
    input class_t                               taken_class  // class of the block a repack takes
);

  // Classes keep the product's ratios: class 3 holds every line at 4 segments, and each class
  // below holds half the one above. An inflation slot stays one whole line of 4 segments.
  localparam int unsigned LINE_SEGS = LINES * 4;
  localparam int unsigned CLASS_0_SEGS = LINE_SEGS / 8;
  localparam int unsigned LINE_IDX_W = $clog2(LINES);

  typedef logic [SEGS_W-1:0] segs_t;

  typedef struct packed {
    infl_t [INFL_SLOTS-1:0]        infl;
    logic  [LINES-1:0][SIZE_W-1:0] slot;
    logic  [LINES-1:0][SIZE_W-1:0] stored;
    block_t                        block;
    class_t                        cls;
    logic                          mapped;
  } entry_t;

  entry_t                                   entry;
  entry_t                                   placed;
  entry_t                                   repacked;
  logic       [ GROUPS-1:0][GROUP_SUM_W-1:0] slot_before;
  logic       [ GROUPS-1:0][GROUP_SUM_W-1:0] slot_group;
  logic       [ GROUPS-1:0][GROUP_SUM_W-1:0] stored_other;
  logic                                     infl_hit;
  logic       [INFL_IDX_W-1:0]              infl_idx;
  md_plan_t                                 plan;
  md_patch_t                                patch;
  logic                                     write;
  logic       [  LINES-1:0][     SIZE_W-1:0] stored_new;
  segs_t                                    packed_new;
  segs_t                                    write_end;
  logic                                     fits_in_place;
  logic                                     fits_inflation;
  logic                                     repack_needed;
  md_case_t                                 expected_case;

  // Layout of the entry before the write, after the write, and after a repack
  segs_t      [  LINES-1:0]                 entry_location;
  segs_t                                    entry_packed;
  logic       [ INFL_IDX_W:0]               entry_taken;
  logic       [  LINES-1:0]                 entry_inflated;
  logic                                     entry_ok;
  logic                                     entry_apart;
  segs_t      [  LINES-1:0]                 placed_location;
  logic                                     placed_ok;
  logic                                     placed_apart;
  logic                                     repacked_ok;
  logic                                     repacked_apart;

  assign entry = '{
          infl: infl,
          slot: slot,
          stored: stored,
          block: block,
          cls: cls,
          mapped: mapped
      };

  // DESIGN UNDER PROOF
  coo_mcc_md_locate #(
      .LINES(LINES)
  ) u_locate (
      .slot        (slot),
      .stored      (stored),
      .infl        (infl),
      .line        (line),
      .slot_before (slot_before),
      .slot_group  (slot_group),
      .stored_other(stored_other),
      .infl_hit    (infl_hit),
      .infl_idx    (infl_idx)
  );

  coo_mcc_md_decide #(
      .LINES  (LINES),
      .entry_t(entry_t)
  ) u_decide (
      .lookup      (1'b1),
      .mop         (mop),
      .page        ('0),
      .line        (line),
      .size        (size),
      .entry       (entry),
      .slot_before (slot_before),
      .slot_group  (slot_group),
      .stored_other(stored_other),
      .infl_hit    (infl_hit),
      .infl_idx    (infl_idx),
      .stored_delta('0),
      .lock_valid  (1'b0),
      .lock_page   ('0),
      .ahead_locks (1'b0),
      .plan        (plan),
      .patch       (patch)
  );

  // REFERENCE PLACEMENT
  assign write = mop == MOP_WRITE;

  always_comb begin
    stored_new = mapped ? stored : '0;
    stored_new[line[LINE_IDX_W-1:0]] = size;
    packed_new = '0;
    for (int index = 0; index < LINES; index++) begin
      packed_new += segs_t'(stored_new[index]);
    end
  end

  assign fits_in_place = size <= (entry_inflated[line[LINE_IDX_W-1:0]] ? 3'd4 : slot[line]);
  assign fits_inflation = entry_taken < (INFL_IDX_W + 1)'(INFL_SLOTS)
      && entry_packed + segs_t'({entry_taken, 2'b00}) + segs_t'(4) <= segs_t'(CLASS_0_SEGS) << cls;
  assign repack_needed = mapped ? !fits_in_place && !fits_inflation : size != '0;

  always_comb begin
    if (!write || (!mapped && size == '0)) expected_case = CASE_NONE;
    else if (repack_needed) expected_case = CASE_REPACK;
    else if (fits_in_place) expected_case = CASE_INPLACE;
    else expected_case = CASE_INFL;
  end

  // Entry after an in-place or inflation write
  always_comb begin
    placed = entry;
    if (patch.valid) begin
      placed.stored[patch.line[LINE_IDX_W-1:0]] = patch.size;
      if (patch.infl) begin
        placed.infl[patch.infl_idx].valid = 1'b1;
        placed.infl[patch.infl_idx].line  = patch.line;
      end
    end
  end

  // Entry after a repack into a block of the taken class
  always_comb begin
    repacked = '0;
    repacked.mapped = 1'b1;
    repacked.cls = taken_class;
    repacked.block = block;
    repacked.stored = stored_new;
    for (int index = 0; index < LINES; index++) begin
      repacked.slot[index] = taken_class == CLASS_FIXED ? 3'd4 : stored_new[index];
    end
  end

  // LAYOUT RULES
  coo_mcc_placement_layout #(
      .LINES (LINES),
      .SEGS_W(SEGS_W)
  ) u_entry_layout (
      .cls        (entry.cls),
      .stored     (entry.stored),
      .slot       (entry.slot),
      .infl       (entry.infl),
      .location   (entry_location),
      .packed_area(entry_packed),
      .taken      (entry_taken),
      .inflated   (entry_inflated),
      .layout_ok  (entry_ok),
      .apart      (entry_apart)
  );

  coo_mcc_placement_layout #(
      .LINES (LINES),
      .SEGS_W(SEGS_W)
  ) u_placed_layout (
      .cls        (placed.cls),
      .stored     (placed.stored),
      .slot       (placed.slot),
      .infl       (placed.infl),
      .location   (placed_location),
      .packed_area(),
      .taken      (),
      .inflated   (),
      .layout_ok  (placed_ok),
      .apart      (placed_apart)
  );

  coo_mcc_placement_layout #(
      .LINES (LINES),
      .SEGS_W(SEGS_W)
  ) u_repacked_layout (
      .cls        (repacked.cls),
      .stored     (repacked.stored),
      .slot       (repacked.slot),
      .infl       (repacked.infl),
      .location   (),
      .packed_area(),
      .taken      (),
      .inflated   (),
      .layout_ok  (repacked_ok),
      .apart      (repacked_apart)
  );

  // INPUTS
  // Every entry the cache can hold: a mapped entry keeps the layout rules.
  always_comb begin
    assume (mop inside {MOP_READ, MOP_MREAD, MOP_WRITE});
    assume (line < page_line_t'(LINES));
    assume (size <= 3'd4);
    assume (!mapped || entry_ok);
    assume (taken_class >= plan.need_class);
  end

  // PROPERTIES
  assign write_end = segs_t'(plan.offset) + segs_t'(size);

  if (WRITES) begin : g_writes
    always_comb begin
      a_placed_layout : assert (!patch.valid || (placed_ok && placed_apart));
      a_write_location : assert (!patch.valid || segs_t'(plan.offset) == placed_location[line]);
      a_write_inside : assert (!patch.valid || write_end <= segs_t'(CLASS_0_SEGS) << cls);
    end

    // The write meets no other live line of the entry it leaves.
    for (genvar other = 0; other < LINES; other++) begin : g_apart
      always_comb begin
        a_write_apart : assert (!patch.valid || patch.size == '0 || line == page_line_t'(other)
            || placed.stored[other] == '0
            || segs_t'(plan.offset) >= placed_location[other] + segs_t'(placed.stored[other])
            || placed_location[other] >= write_end);
      end
    end
  end else begin : g_decision
    always_comb begin
      a_layout_apart : assert (!mapped || entry_apart);
      a_read_location : assert (write || !mapped || stored[line] == '0
          || (plan.size == stored[line] && segs_t'(plan.offset) == entry_location[line]));
      a_read_zero : assert (write || plan.zero == (!mapped || stored[line] == '0));
      a_place_case : assert (!write || plan.wcase == expected_case);
      a_repack_exact : assert (!write || (plan.wcase == CASE_REPACK) == repack_needed);
      a_patch : assert (patch.valid == (write && plan.wcase inside {CASE_INPLACE, CASE_INFL})
          && (!patch.valid || (patch.line == line && patch.size == size)));
      a_need_class : assert (!write || ((plan.need_class == CLASS_FIXED
          || packed_new <= segs_t'(CLASS_0_SEGS) << plan.need_class)
          && (plan.need_class == '0
          || packed_new > segs_t'(CLASS_0_SEGS) << (plan.need_class - 2'd1))));
      a_repack_layout : assert (plan.wcase != CASE_REPACK || (repacked_ok && repacked_apart));
    end
  end

endmodule

// Line locations of an entry and the layout rules of the specification.
module coo_mcc_placement_layout
  import coo_pkg::SIZE_W;
  import coo_mcc_pkg::*;
#(
    parameter  int unsigned LINES  = 8,
    parameter  int unsigned SEGS_W = 8
) (
    input  class_t                              cls,
    input  logic   [     LINES-1:0][SIZE_W-1:0] stored,
    input  logic   [     LINES-1:0][SIZE_W-1:0] slot,
    input  infl_t  [INFL_SLOTS-1:0]             infl,
    output logic   [     LINES-1:0][SEGS_W-1:0] location,
    output logic   [    SEGS_W-1:0]             packed_area,
    output logic   [  INFL_IDX_W:0]             taken,
    output logic   [     LINES-1:0]             inflated,
    output logic                                layout_ok,
    output logic                                apart      // live lines inside the block and apart
);

  localparam int unsigned CLASS_0_SEGS = LINES * 4 / 8;

  logic [SEGS_W-1:0] block_segs;

  assign block_segs = SEGS_W'(CLASS_0_SEGS) << cls;

  // LOCATIONS
  always_comb begin
    packed_area = '0;
    for (int index = 0; index < LINES; index++) begin
      location[index] = packed_area;
      packed_area += SEGS_W'(slot[index]);
    end
    taken = '0;
    inflated = '0;
    for (int index = INFL_SLOTS - 1; index >= 0; index--) begin
      taken += (INFL_IDX_W + 1)'(infl[index].valid);
      for (int target = 0; target < LINES; target++) begin
        if (infl[index].valid && infl[index].line == page_line_t'(target)) begin
          inflated[target] = 1'b1;
          location[target] = block_segs - SEGS_W'(4 * (index + 1));
        end
      end
    end
  end

  // RULES
  always_comb begin
    layout_ok = 1'b1;
    for (int index = 0; index < LINES; index++) begin
      if (slot[index] > 3'd4 || stored[index] > 3'd4) layout_ok = 1'b0;
      if (!inflated[index] && stored[index] > slot[index]) layout_ok = 1'b0;
      if (cls == CLASS_FIXED && slot[index] != 3'd4) layout_ok = 1'b0;
    end
    for (int index = 0; index < INFL_SLOTS; index++) begin
      if (infl[index].valid && infl[index].line >= page_line_t'(LINES)) layout_ok = 1'b0;
      if (index > 0 && infl[index].valid && !infl[index-1].valid) layout_ok = 1'b0;
      for (int other = index + 1; other < INFL_SLOTS; other++) begin
        if (infl[index].valid && infl[other].valid && infl[index].line == infl[other].line) begin
          layout_ok = 1'b0;
        end
      end
    end
    if (packed_area + SEGS_W'({taken, 2'b00}) > block_segs) layout_ok = 1'b0;
  end

  always_comb begin
    apart = 1'b1;
    for (int index = 0; index < LINES; index++) begin
      if (stored[index] != '0 && location[index] + SEGS_W'(stored[index]) > block_segs) apart = 1'b0;
      for (int other = index + 1; other < LINES; other++) begin
        if (stored[index] != '0 && stored[other] != '0
            && location[index] < location[other] + SEGS_W'(stored[other])
            && location[other] < location[index] + SEGS_W'(stored[index])) begin
          apart = 1'b0;
        end
      end
    end
  end

endmodule
