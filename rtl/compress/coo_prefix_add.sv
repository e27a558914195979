// Adder of log depth for the low parts of the base-delta encodings.
module coo_prefix_add #(
    parameter int unsigned WIDTH = 8
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry_in,
    output logic [WIDTH-1:0] sum,
    output logic             carry_out
);

  // GROUP TERMS
  // Bit k holds the generate and propagate of bits [k:0]. The adders are written out because
  // synthesis mapped the plain operators behind registers to ripple chains that missed the clock.
  logic [WIDTH-1:0] half_sum;
  logic [WIDTH-1:0] group_gen;
  logic [WIDTH-1:0] group_prop;
  logic [  WIDTH:0] carry;

  assign half_sum = a ^ b;

  always_comb begin
    group_gen  = a & b;
    group_prop = half_sum;
    for (int shift = 1; shift < WIDTH; shift *= 2) begin
      group_gen  = group_gen | (group_prop & (group_gen << shift));
      group_prop = group_prop & ~(~group_prop << shift);
    end
  end

  // SUM
  assign carry     = {group_gen | (group_prop & {WIDTH{carry_in}}), carry_in};
  assign sum       = half_sum ^ carry[WIDTH-1:0];
  assign carry_out = carry[WIDTH];

endmodule
