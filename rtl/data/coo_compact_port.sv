// Row requests of the compaction engine on the background port, one row per bank per cycle.
module coo_compact_port
  import coo_pkg::*;
#(
    parameter  int unsigned NEAR   = 6,                   // rows left in every bank for near_end
    parameter  int unsigned TAIL   = 6,                   // rows left after this cycle for tail
    localparam int unsigned ROWS   = SEGS / BANKS,
    localparam int unsigned ROW_W  = $clog2(ROWS),
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned SUB_W  = $clog2(SUBARRAYS)
) (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic load_first,  // request row 0 of every bank at once
    input logic [BANKS-1:0][ROWS-1:0] load_rows,
    input logic [ROWS-1:0] eligible,  // rows that may be requested next cycle
    input logic [SUB_W-1:0] sub_base,  // sub-array of row 0 of the set
    // Foreground access of the next cycle
    input logic fg_valid,
    input logic [SUB_W-1:0] fg_sub_base,
    input logic [SEG_IDX_W-1:0] fg_start,
    input logic [SIZE_W-1:0] fg_size,
    input logic [BANKS-1:0] grant,
    output logic [BANKS-1:0] valid,
    output logic [BANKS-1:0][ROW_W-1:0] row,
    output logic [BANKS-1:0] force_grant,
    output logic [BANKS-1:0] next_valid,  // request of the next cycle
    output logic [BANKS-1:0][ROW_W-1:0] next_row,
    output logic [BANKS-1:0] next_force_grant,
    output logic [BANKS-1:0][ROW_W-1:0] next_pick,  // rows of the write data
    output logic [BANKS-1:0][ROW_W-1:0] next_second,
    output logic [BANKS-1:0] next_second_taken,
    output logic [BANKS-1:0][ROWS-1:0] remaining,  // rows not requested before this cycle
    output logic near_end,  // at most NEAR rows pending in every bank
    output logic tail,  // at most TAIL rows left in every bank after this cycle's requests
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
  logic [BANKS-1:0][SUB_W-1:0] pick_sub;
  logic [BANKS-1:0]            pick_avoided;
  logic [BANKS-1:0]            steer_found;  // a candidate the foreground leaves free
  logic [BANKS-1:0][ROW_W-1:0] steer;
  logic [BANKS-1:0]            unpacked;  // a remaining row is not yet eligible
  logic [BANKS-1:0]            refused;
  logic [BANKS-1:0]            granted;
  logic                        all_few;
  logic                        last_rows;
  logic [BANKS-1:0]            first_avoided;
  logic [1:0][ROW_W-1:0]       fg_row;
  logic [1:0][SUB_W-1:0]       fg_sub;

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

  // FOREGROUND SUB-ARRAYS
  // Segment k of the foreground run lies in bank (start + k) mod 4, and row r of the set in
  // sub-array (base + r) mod 64, so a bank meets the run in its start row or in the row after.
  // Both sums are formed once from the inputs, and the candidates' own sub-arrays come from
  // registers, so only an equality compare is left behind the announced access.
  assign fg_row[0] = fg_start[SEG_IDX_W-1:BANK_W];
  assign fg_row[1] = fg_row[0] + ROW_W'(1);
  assign fg_sub[0] = fg_sub_base + SUB_W'(fg_row[0]);
  assign fg_sub[1] = fg_sub_base + SUB_W'(fg_row[1]);

  // NEXT REQUEST
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic at_most_one;
    logic [BANK_W-1:0] seg_k;
    logic in_use;
    logic row_carry;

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

    assign seg_k = BANK_W'(bank) - fg_start[BANK_W-1:0];
    assign in_use = fg_valid && SIZE_W'(seg_k) < fg_size;
    assign row_carry = seg_k > ~fg_start[BANK_W-1:0];
    assign pick_sub[bank] = sub_base + SUB_W'(pick[bank]);

    // The foreground takes one sub-array per bank, so one of two candidates is always free.
    assign pick_avoided[bank] = in_use
        && (row_carry ? fg_sub[1] == pick_sub[bank] : fg_sub[0] == pick_sub[bank]);
    assign steer_found[bank] = pick_avoided[bank] ? second_found[bank] : pick_found[bank];
    assign steer[bank] = pick_avoided[bank] ? second[bank] : pick[bank];
    assign first_avoided[bank] = in_use
        && (row_carry ? fg_sub[1] == sub_base : fg_sub[0] == sub_base);
  end

  assign all_few   = &few;
  assign last_rows = all_few && unpacked == '0;

  // Rows are steered around the foreground access of the next cycle, so only a last row can
  // meet it. A bank's last row waits until every bank is down to its last row and every row is
  // packed, and a last row that meets the foreground is forced at once. The forced rows of a
  // pass therefore fall in one cycle, and a foreground access waits at most once per pass.
  // The next request is an output as well, because the controller arbitrates it a cycle ahead.
  always_comb begin
    next_pending = pending;
    next_valid = '0;
    next_row = row;
    next_force_grant = '0;
    if (!rst_n) begin
      next_pending = '0;
      next_row = '0;
    end else if (load) begin
      next_pending = load_rows;
      for (int bank = 0; bank < BANKS; bank++) begin
        next_row[bank]   = load_first && first_avoided[bank] ? ROW_W'(1) : '0;
        next_valid[bank] = load_first && load_rows[bank][ROW_W'(first_avoided[bank])];
      end
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        next_pending[bank] = granted[bank] ? others[bank] : pending[bank];

        if (!few[bank]) begin
          if (steer_found[bank]) begin
            next_valid[bank] = 1'b1;
            next_row[bank]   = steer[bank];
          end
        end else if (pick_found[bank] && last_rows) begin
          next_valid[bank] = 1'b1;
          next_row[bank] = pick[bank];
          next_force_grant[bank] = pick_avoided[bank];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    pending <= next_pending;
    valid <= next_valid;
    row <= next_row;
    force_grant <= next_force_grant;
  end

  // Registered from the next pending rows, so that the counts stay off the request path. A reset
  // clears the pending rows, so it sets near_end as well.
  logic near_next;
  logic [BANKS-1:0] tail_next;
  logic [BANKS-1:0] tail_more_next;
  logic [BANKS-1:0] tail_q;  // at most TAIL rows pending
  logic [BANKS-1:0] tail_more_q;  // at most TAIL + 1 rows pending

  always_comb begin
    near_next = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      if ($countones(next_pending[bank]) > NEAR) near_next = 1'b0;
      tail_next[bank] = $countones(next_pending[bank]) <= TAIL;
      tail_more_next[bank] = $countones(next_pending[bank]) <= TAIL + 1;
    end
  end

  always_ff @(posedge clk) begin
    near_end <= near_next;
    tail_q <= tail_next;
    tail_more_q <= tail_more_next;
  end

  // A bank that requests a row in this cycle has one pending row fewer after it.
  assign tail = &(tail_q | (tail_more_q & valid));

  // WRITE DATA ROWS
  // The write data are read for both candidates of a bank, and the foreground compare only
  // chooses between the two words. A bank with a second candidate has two rows left or more, so
  // it is never at its last row, and every write request other than a steered one is the picked
  // row. The choice can differ from next_row only where nothing is written.
  assign next_pick = pick;
  assign next_second = second;
  assign next_second_taken = pick_avoided & second_found;

  assign remaining = pending;
  assign last = others == '0;

endmodule
