// M2 group sums of the slots and sizes of an entry, and the inflation slot match of its line.
module coo_mcc_md_locate
  import coo_pkg::SIZE_W;
  import coo_mcc_pkg::*;
  import coo_mcc_md_pkg::*;
#(
    parameter  int unsigned LINES      = PAGE_LINES,
    localparam int unsigned GROUP_SIZE = LINES / GROUPS
) (
    input logic [LINES-1:0][SIZE_W-1:0] slot,
    input logic [LINES-1:0][SIZE_W-1:0] stored,
    input infl_t [INFL_SLOTS-1:0] infl,
    input page_line_t line,
    output logic [GROUPS-1:0][GROUP_SUM_W-1:0] slot_before,  // slots of the lines below line
    output logic [GROUPS-1:0][GROUP_SUM_W-1:0] slot_group,
    output logic [GROUPS-1:0][GROUP_SUM_W-1:0] stored_other,  // sizes of every other line
    output logic infl_hit,
    output logic [INFL_IDX_W-1:0] infl_idx
);

  logic [LINES-1:0] below;

  always_comb begin
    for (int index = 0; index < LINES; index++) begin
      below[index] = page_line_t'(index) < line;
    end
  end

  // GROUP SUMS
  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      slot_before[group]  = '0;
      slot_group[group]   = '0;
      stored_other[group] = '0;
      for (int member = 0; member < GROUP_SIZE; member++) begin
        int index;
        index = group * GROUP_SIZE + member;
        slot_group[group] += GROUP_SUM_W'(slot[index]);
        if (below[index]) begin
          slot_before[group] += GROUP_SUM_W'(slot[index]);
        end
        if (page_line_t'(index) != line) begin
          stored_other[group] += GROUP_SUM_W'(stored[index]);
        end
      end
    end
  end

  // INFLATION MATCH
  always_comb begin
    infl_hit = 1'b0;
    infl_idx = '0;
    for (int index = INFL_SLOTS - 1; index >= 0; index--) begin
      if (infl[index].valid && infl[index].line == line) begin
        infl_hit = 1'b1;
        infl_idx = INFL_IDX_W'(index);
      end
    end
  end

endmodule
