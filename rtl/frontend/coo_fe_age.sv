// Age matrix that picks the oldest requester in each of several request vectors.
module coo_fe_age #(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned PICKS   = 1,
    parameter int unsigned ALLOCS  = 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [ ALLOCS-1:0][ENTRIES-1:0] alloc,     // one-hot each, later index is younger
    input  logic [ENTRIES-1:0]              occupied,  // entries that stay valid past this cycle
    input  logic [  PICKS-1:0][ENTRIES-1:0] request,
    output logic [  PICKS-1:0][ENTRIES-1:0] grant
);

  // older[i][j] is set while entry j is older than entry i
  logic [ENTRIES-1:0][ENTRIES-1:0] older;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_next;

  // UPDATE
  always_comb begin
    logic [ENTRIES-1:0] new_mask;
    logic [ENTRIES-1:0] taken;

    older_next = older;
    taken = '0;
    for (int a = 0; a < int'(ALLOCS); a++) begin
      taken = taken | alloc[a];
    end
    for (int i = 0; i < int'(ENTRIES); i++) begin
      older_next[i] = older[i] & ~taken;
    end

    new_mask = occupied & ~taken;
    for (int a = 0; a < int'(ALLOCS); a++) begin
      for (int i = 0; i < int'(ENTRIES); i++) begin
        if (alloc[a][i]) begin
          older_next[i] = new_mask;
        end
      end
      new_mask = new_mask | alloc[a];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older <= '0;
    end else begin
      older <= older_next;
    end
  end

  // OLDEST PICK
  for (genvar p = 0; p < PICKS; p++) begin : gen_pick
    for (genvar i = 0; i < ENTRIES; i++) begin : gen_entry
      assign grant[p][i] = request[p][i] & ~(|(request[p] & older[i]));
    end
  end

endmodule
