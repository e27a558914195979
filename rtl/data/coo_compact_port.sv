// Row requests of the compaction engine on the background port, one row per bank per cycle.
module coo_compact_port
  import coo_pkg::*;
#(
    localparam int unsigned ROWS  = SEGS / BANKS,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        load,
    input  logic                        load_first,   // request row 0 of every bank at once
    input  logic [BANKS-1:0][ ROWS-1:0] load_rows,
    input  logic [ ROWS-1:0]            eligible,     // rows that may be requested next cycle
    input  logic [BANKS-1:0]            grant,
    output logic [BANKS-1:0]            valid,
    output logic [BANKS-1:0][ROW_W-1:0] row,
    output logic [BANKS-1:0]            force_grant,
    output logic                        done
);

  logic [BANKS-1:0][ ROWS-1:0] pending;
  logic [BANKS-1:0][ ROWS-1:0] others;  // pending less the row requested now
  logic [BANKS-1:0][ ROWS-1:0] candidates;
  logic [BANKS-1:0]            few;  // at most one row left after this cycle
  logic [BANKS-1:0]            pick_found;
  logic [BANKS-1:0][ROW_W-1:0] pick;
  logic [BANKS-1:0]            refused;
  logic [BANKS-1:0]            granted;
  logic                        all_few;

  function automatic logic [ROWS-1:0] row_bit(logic [ROW_W-1:0] index);
    return ROWS'(1) << index;
  endfunction

  // First candidate at or after a row, wrapping around.
  function automatic logic [ROW_W:0] rotate_pick(logic [ROWS-1:0] mask, logic [ROW_W-1:0] from);
    logic [2*ROWS-1:0] doubled;
    logic [ROW_W:0] result;
    doubled = {mask, mask} >> from;
    result  = '0;
    for (int index = ROWS - 1; index >= 0; index--) begin
      if (doubled[index]) begin
        result = {1'b1, ROW_W'(index) + from};
      end
    end
    return result;
  endfunction

  // NEXT REQUEST
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic at_most_one;

    assign granted[bank] = valid[bank] && grant[bank];
    assign refused[bank] = valid[bank] && !grant[bank];
    assign others[bank] = pending[bank] & ~(valid[bank] ? row_bit(row[bank]) : '0);
    assign at_most_one = (others[bank] & (others[bank] - ROWS'(1))) == '0;
    assign few[bank] = others[bank] == '0 || (at_most_one && !refused[bank]);
    assign candidates[bank] = others[bank] & eligible;
    assign {pick_found[bank], pick[bank]} = rotate_pick(candidates[bank], row[bank] + ROW_W'(1));
  end

  assign all_few = &few;

  // A bank's last row waits until every bank is down to its last row, so the refused last rows
  // of all banks are forced in the same cycle and a foreground access waits at most once per pass.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      valid <= '0;
      row <= '0;
      force_grant <= '0;
    end else if (load) begin
      pending <= load_rows;
      row <= '0;
      force_grant <= '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        valid[bank] <= load_first && load_rows[bank][0];
      end
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        pending[bank] <= granted[bank] ? others[bank] : pending[bank];
        valid[bank] <= 1'b0;
        force_grant[bank] <= 1'b0;

        if (refused[bank] && others[bank] == '0) begin
          valid[bank] <= 1'b1;
          force_grant[bank] <= 1'b1;
        end else if (!few[bank]) begin
          if (pick_found[bank]) begin
            valid[bank] <= 1'b1;
            row[bank]   <= pick[bank];
          end else if (refused[bank]) begin
            valid[bank] <= 1'b1;
          end
        end else if (pick_found[bank] && all_few) begin
          valid[bank] <= 1'b1;
          row[bank]   <= pick[bank];
        end
      end
    end
  end

  assign done = pending == '0 && valid == '0;

endmodule
