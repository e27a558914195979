// Age matrix that picks the oldest requester in each of several request vectors.
module coo_fe_age #(
    parameter int unsigned ENTRIES = 64,
    parameter int unsigned PICKS   = 1,
    parameter int unsigned SLOTS   = 1
) (
    input logic clk,
    input logic rst_n,
    input  logic [  SLOTS-1:0][ENTRIES-1:0] slot,      // next free entries, one-hot or zero, later is younger
    input logic [ENTRIES-1:0] occupied,
    input logic [PICKS-1:0][ENTRIES-1:0] request,
    output logic [PICKS-1:0][ENTRIES-1:0] grant
);

  // older[i][j] is set while entry j is older than entry i
  logic [ENTRIES-1:0][ENTRIES-1:0] older;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_next;

  // UPDATE
  // The row and column of every slot are rewritten each cycle whether or not it is allocated, so
  // no handshake reaches this matrix. Bits of free entries are never used, and an entry is always
  // a slot in the cycle it is allocated.
  always_comb begin
    logic [ENTRIES-1:0] slots;
    logic [ENTRIES-1:0] new_mask;

    slots = '0;
    for (int s = 0; s < int'(SLOTS); s++) begin
      slots = slots | slot[s];
    end
    for (int i = 0; i < int'(ENTRIES); i++) begin
      older_next[i] = older[i] & ~slots;
    end

    for (int s = int'(SLOTS) - 1; s >= 0; s--) begin
      new_mask = occupied;
      for (int t = 0; t < s; t++) begin
        new_mask = new_mask | slot[t];
      end
      for (int i = 0; i < int'(ENTRIES); i++) begin
        if (slot[s][i]) begin
          older_next[i] = new_mask & ~slot[s];
        end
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
