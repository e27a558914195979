// Round-robin pick of one requester, starting after the last one picked.
module coo_mshr_arb #(
    parameter  int unsigned N     = 32,
    localparam int unsigned IDX_W = $clog2(N)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,  // the pick was taken
    output logic             found,
    output logic [IDX_W-1:0] pick
);

  logic [IDX_W-1:0] start_q;
  logic [N-1:0] upper;
  logic [IDX_W-1:0] upper_pick;
  logic [IDX_W-1:0] lower_pick;

  // SEARCH FROM THE POINTER, THEN WRAP
  always_comb begin
    for (int i = 0; i < N; i++) begin
      upper[i] = req[i] & (i >= int'(start_q));
    end
  end

  always_comb begin
    upper_pick = '0;
    lower_pick = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (upper[i]) upper_pick = IDX_W'(i);
      if (req[i]) lower_pick = IDX_W'(i);
    end
  end

  assign found = |req;
  assign pick  = (|upper) ? upper_pick : lower_pick;

  // POINTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_q <= '0;
    end else if (advance && found) begin
      start_q <= pick + 1'b1;
    end
  end

endmodule
