// Age matrix that picks the oldest requester of several request vectors.
module coo_mcc_fe_age #(
    parameter int unsigned ENTRIES = 32,
    parameter int unsigned PICKS   = 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic [ENTRIES-1:0]              first_slot,   // next entry of the older allocation
    input  logic [ENTRIES-1:0]              second_slot,  // next entry of the younger allocation
    input  logic [ENTRIES-1:0]              occupied,
    input  logic [  PICKS-1:0][ENTRIES-1:0] request,
    output logic [  PICKS-1:0][ENTRIES-1:0] grant
);

  // older[i][j] is set while entry j is older than entry i
  logic [ENTRIES-1:0][ENTRIES-1:0] older;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_next;

  // UPDATE
  // The rows of both slots are rewritten every cycle whether or not they are allocated, so no
  // handshake reaches the matrix. Bits of free entries are never read, and an entry is a slot in
  // the cycle it is allocated.
  always_comb begin
    for (int i = 0; i < int'(ENTRIES); i++) begin
      older_next[i] = older[i] & ~first_slot & ~second_slot;
      if (first_slot[i]) begin
        older_next[i] = occupied & ~first_slot;
      end else if (second_slot[i]) begin
        older_next[i] = (occupied | first_slot) & ~second_slot;
      end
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
