// Element rebuild of one base-delta encoding.
module coo_decomp_bdi
  import coo_pkg::*;
#(
    parameter int unsigned ELEM_BYTES = 8,
    parameter int unsigned CODE_BYTES = 1,
    localparam int unsigned ElemW = 8 * ELEM_BYTES,
    localparam int unsigned CodeW = 8 * CODE_BYTES,
    localparam int unsigned Elems = LINE_BYTES / ELEM_BYTES
) (
    input  logic                             clk,
    input  logic  [    CodeW-1:0]            base_low,     // stage 1
    input  logic  [    Elems-1:0][CodeW-1:0] code,         // stage 1
    input  logic  [ElemW-1:CodeW]            base_high_q,  // stage 2
    input  logic  [    Elems-1:0]            delta_q,      // stage 2
    input  logic  [    Elems-1:0][CodeW-1:0] code_q,       // stage 2
    output line_t                            line
);

  localparam int unsigned HighW = ElemW - CodeW;

  // STAGE 1 LOW SUMS
  logic [Elems-1:0][CodeW-1:0] sum;
  logic [Elems-1:0]            carry;

  for (genvar i = 0; i < Elems; i++) begin : gen_sum
    coo_prefix_add #(
        .WIDTH(CodeW)
    ) u_sum (
        .a        (base_low),
        .b        (code[i]),
        .carry_in (1'b0),
        .sum      (sum[i]),
        .carry_out(carry[i])
    );
  end

  logic [Elems-1:0][CodeW-1:0] sum_q;
  logic [Elems-1:0]            carry_q;

  always_ff @(posedge clk) begin
    sum_q   <= sum;
    carry_q <= carry;
  end

  // STAGE 2 BASE NEIGHBOURS
  // Bit k of base + 1 flips when every bit below it is one, and bit k of base - 1 when every bit
  // below it is zero. Both masks are built as prefix trees of log depth, because an adder by a
  // constant was mapped to a ripple chain that missed the clock.
  logic [HighW-1:0] ones_below;
  logic [HighW-1:0] zeros_below;
  logic [HighW-1:0] base_high_inc;
  logic [HighW-1:0] base_high_dec;

  always_comb begin
    ones_below  = {base_high_q[ElemW-2:CodeW], 1'b1};
    zeros_below = {~base_high_q[ElemW-2:CodeW], 1'b1};
    for (int shift = 1; shift < HighW; shift *= 2) begin
      ones_below  = ones_below & ~(~ones_below << shift);
      zeros_below = zeros_below & ~(~zeros_below << shift);
    end
  end

  assign base_high_inc = base_high_q ^ ones_below;
  assign base_high_dec = base_high_q ^ zeros_below;

  // STAGE 2 ELEMENTS
  for (genvar i = 0; i < Elems; i++) begin : gen_elem
    logic sign;

    assign sign = code_q[i][CodeW-1];

    // base + sext(code) has the high part base_high + carry - sign.
    always_comb begin
      if (!delta_q[i]) begin
        line[ElemW*i+:ElemW] = {{HighW{sign}}, code_q[i]};
      end else begin
        unique case ({
          carry_q[i], sign
        })
          2'b01: line[ElemW*i+:ElemW] = {base_high_dec, sum_q[i]};
          2'b10: line[ElemW*i+:ElemW] = {base_high_inc, sum_q[i]};
          2'b00, 2'b11: line[ElemW*i+:ElemW] = {base_high_q, sum_q[i]};
        endcase
      end
    end
  end

endmodule
