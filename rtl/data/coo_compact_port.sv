// Row requests of the compaction engine on the background port, one row per bank per cycle.
module coo_compact_port
  import coo_pkg::*;
#(
    parameter  int unsigned NEAR  = 6,             // rows left in every bank for near_end
    localparam int unsigned ROWS  = SEGS / BANKS,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic load_first,  // request row 0 of every bank at once
    input logic [BANKS-1:0][ROWS-1:0] load_rows,
    input logic [ROWS-1:0] eligible,  // rows that may be requested next cycle
    input logic [BANKS-1:0][ROWS-1:0] avoid_rows,  // rows taken by the next foreground access
    input logic [BANKS-1:0] grant,
    output logic [BANKS-1:0] valid,
    output logic [BANKS-1:0][ROW_W-1:0] row,
    output logic [BANKS-1:0] force_grant,
    output logic [BANKS-1:0] next_valid,  // request of the next cycle
    output logic [BANKS-1:0][ROW_W-1:0] next_row,
    output logic [BANKS-1:0] next_force_grant,
    output logic [BANKS-1:0][1:0][ROW_W-1:0] next_row_choices,  // next_row when free, when met
    output logic [BANKS-1:0] next_met,  // selects between the choices
    output logic done,
    output logic near_end,  // at most NEAR rows pending in every bank
    output logic last  // every remaining row is requested now
);

  logic [BANKS-1:0][ ROWS-1:0] pending;
  logic [BANKS-1:0][ ROWS-1:0] next_pending;
  logic [BANKS-1:0][ ROWS-1:0] others;  // pending less the row requested now
  logic [BANKS-1:0][ ROWS-1:0] candidates;
  logic [BANKS-1:0]            few;  // at most one row left after this cycle
  logic [BANKS-1:0]            pick_found;
  logic [BANKS-1:0][ROW_W-1:0] pick;
  logic [BANKS-1:0]            second_found;
  logic [BANKS-1:0][ROW_W-1:0] second;
  logic [BANKS-1:0]            met;  // the foreground takes the pick, or row 0 on a load
  logic [BANKS-1:0]            unpacked;  // a remaining row is not yet eligible
  logic [BANKS-1:0]            refused;
  logic [BANKS-1:0]            granted;
  logic                        all_few;
  logic                        last_rows;
  logic [BANKS-1:0]            free_valid;
  logic [BANKS-1:0][ROW_W-1:0] free_row;
  logic [BANKS-1:0]            met_valid;
  logic [BANKS-1:0][ROW_W-1:0] met_row;
  logic [BANKS-1:0]            met_force;

  function automatic logic [ROWS-1:0] row_bit(logic [ROW_W-1:0] index);
    return ROWS'(1) << index;
  endfunction

  // First two candidates at or after a row, wrapping around. Both are found side by side,
  // the second after clearing the lowest bit, to keep the pair off a serial chain. The search
  // starts at the row requested last, which is never a candidate once it has been granted.
  function automatic logic [2*ROW_W+1:0] rotate_pick(logic [ROWS-1:0] mask, logic [ROW_W-1:0] from);
    logic [ROWS-1:0] rotated;
    logic [ROWS-1:0] rest;
    logic [ ROW_W:0] first;
    logic [ ROW_W:0] next;
    rotated = ROWS'({mask, mask} >> from);
    rest = rotated & (rotated - ROWS'(1));
    first = '0;
    next = '0;
    for (int index = ROWS - 1; index >= 0; index--) begin
      if (rotated[index]) begin
        first = {1'b1, ROW_W'(index) + from};
      end
      if (rest[index]) begin
        next = {1'b1, ROW_W'(index) + from};
      end
    end
    return {first, next};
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
    assign unpacked[bank] = (others[bank] & ~eligible) != '0;
    assign {pick_found[bank], pick[bank], second_found[bank], second[bank]} = rotate_pick(
        candidates[bank], row[bank]
    );

    // The foreground takes one sub-array per bank, so one of two candidates is always free.
    assign met[bank] = load ? avoid_rows[bank][0] : avoid_rows[bank][pick[bank]];
  end

  assign all_few   = &few;
  assign last_rows = all_few && unpacked == '0;

  // Rows are steered around the foreground access of the next cycle, so only a last row can
  // meet it. A bank's last row waits until every bank is down to its last row and every row is
  // packed, and a last row that meets the foreground is forced at once. The forced rows of a
  // pass therefore fall in one cycle, and a foreground access waits at most once per pass.
  // The next request is an output as well, because the controller arbitrates it a cycle ahead.
  //
  // The foreground access arrives late in the cycle, so the request is built twice from the held
  // state, once for a free pick and once for a met one, and the access only selects between
  // them. The write data is selected the same way.
  always_comb begin
    next_pending = pending;
    free_valid = '0;
    free_row = row;
    met_valid = '0;
    met_row = row;
    met_force = '0;
    if (!rst_n) begin
      next_pending = '0;
      free_row = '0;
      met_row = '0;
    end else if (load) begin
      next_pending = load_rows;
      for (int bank = 0; bank < BANKS; bank++) begin
        free_row[bank]   = '0;
        free_valid[bank] = load_first && load_rows[bank][0];
        met_row[bank]    = load_first ? ROW_W'(1) : '0;
        met_valid[bank]  = load_first && load_rows[bank][1];
      end
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        next_pending[bank] = granted[bank] ? others[bank] : pending[bank];

        if (!few[bank]) begin
          if (pick_found[bank]) begin
            free_valid[bank] = 1'b1;
            free_row[bank]   = pick[bank];
          end
          if (second_found[bank]) begin
            met_valid[bank] = 1'b1;
            met_row[bank]   = second[bank];
          end
        end else if (pick_found[bank] && last_rows) begin
          free_valid[bank] = 1'b1;
          free_row[bank] = pick[bank];
          met_valid[bank] = 1'b1;
          met_row[bank] = pick[bank];
          met_force[bank] = 1'b1;
        end
      end
    end
  end

  // LATE SELECT
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_select
    assign next_valid[bank] = met[bank] ? met_valid[bank] : free_valid[bank];
    assign next_row[bank] = met[bank] ? met_row[bank] : free_row[bank];
    assign next_force_grant[bank] = met[bank] && met_force[bank];
    assign next_row_choices[bank] = {met_row[bank], free_row[bank]};
  end

  assign next_met = met;

  always_ff @(posedge clk) begin
    pending <= next_pending;
    valid <= next_valid;
    row <= next_row;
    force_grant <= next_force_grant;
  end

  // Registered from the next pending rows, so that the count stays off the request path. A reset
  // clears the pending rows, so it sets near_end as well.
  logic near_next;

  always_comb begin
    near_next = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      if ($countones(next_pending[bank]) > NEAR) near_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    near_end <= near_next;
  end

  assign done = pending == '0 && valid == '0;
  assign last = others == '0;

endmodule
