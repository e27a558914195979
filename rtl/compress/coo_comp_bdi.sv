// Fit check and code packing of one base-delta encoding.
module coo_comp_bdi
  import coo_pkg::*;
#(
    parameter int unsigned ELEM_BYTES = 8,
    parameter int unsigned CODE_BYTES = 1,
    parameter bdi_enc_t    ENC        = ENC_B8D1
) (
    input  logic                     clk,
    input  line_t                    line,
    input  logic  [8*ELEM_BYTES-1:0] base_q,  // stage 2 copy of element 0
    output logic                     fit_q,
    output line_t                    payload
);

  localparam int unsigned ElemW = 8 * ELEM_BYTES;
  localparam int unsigned CodeW = 8 * CODE_BYTES;
  localparam int unsigned HighW = ElemW - CodeW;
  localparam int unsigned Elems = LINE_BYTES / ELEM_BYTES;
  localparam int unsigned HeaderW = $bits(bdi_enc_t);
  localparam int unsigned MaskLsb = HeaderW;
  localparam int unsigned BaseLsb = MaskLsb + Elems;
  localparam int unsigned CodeLsb = BaseLsb + ElemW;

  // BASE
  logic [ElemW-1:0] base;
  logic [HighW-1:0] base_high;

  assign base      = line[ElemW-1:0];
  assign base_high = base[ElemW-1:CodeW];

  // ELEMENT CHECKS
  logic [Elems-1:0]            imm_fit;
  logic [Elems-1:0]            delta_fit;
  logic [Elems-1:0][CodeW-1:0] code;

  for (genvar i = 0; i < Elems; i++) begin : gen_elem
    logic [ElemW-1:0] elem;
    logic [HighW-1:0] elem_high;
    logic [HighW-1:0] high_equal;
    logic [CodeW-1:0] diff_low;
    logic             no_borrow;
    logic             borrow;
    logic             high_same;
    logic             high_above;
    logic             high_below;

    assign elem = line[ElemW*i+:ElemW];
    assign elem_high = elem[ElemW-1:CodeW];
    // elem - base is formed as elem + ~base + 1, which carries out unless it borrows.
    coo_prefix_add #(
        .WIDTH(CodeW)
    ) u_diff (
        .a        (elem[CodeW-1:0]),
        .b        (~base[CodeW-1:0]),
        .carry_in (1'b1),
        .sum      (diff_low),
        .carry_out(no_borrow)
    );

    assign borrow = ~no_borrow;

    assign imm_fit[i] = (&elem[ElemW-1:CodeW-1]) | ~(|elem[ElemW-1:CodeW-1]);

    // The full difference is never formed. Its high part is elem_high - base_high - borrow, which
    // must equal the sign extension of diff_low. A difference of +1 or -1 is recognised bit by bit
    // (a + ~b sums to zero exactly when bit i of a ^ ~b equals bit i-1 of a | ~b), so no carry
    // chain of the high part follows the low-part subtraction.
    assign high_equal = ~(elem_high ^ base_high);
    assign high_same = &high_equal;
    assign high_above = high_equal == {elem_high[HighW-2:0] | ~base_high[HighW-2:0], 1'b0};
    assign high_below = high_equal == {base_high[HighW-2:0] | ~elem_high[HighW-2:0], 1'b0};

    always_comb begin
      unique case ({
        diff_low[CodeW-1], borrow
      })
        2'b00: delta_fit[i] = high_same;
        2'b01: delta_fit[i] = high_above;
        2'b10: delta_fit[i] = high_below;
        2'b11: delta_fit[i] = high_same;
      endcase
    end

    assign code[i] = imm_fit[i] ? elem[CodeW-1:0] : diff_low;
  end

  // STAGE 1 REGISTERS
  logic [Elems-1:0]            delta_q;
  logic [Elems-1:0][CodeW-1:0] code_q;

  always_ff @(posedge clk) begin
    fit_q   <= &(imm_fit | delta_fit);
    delta_q <= ~imm_fit;
    code_q  <= code;
  end

  // PAYLOAD
  always_comb begin
    payload                       = '0;
    payload[HeaderW-1:0]          = ENC;
    payload[MaskLsb+:Elems]       = delta_q;
    payload[BaseLsb+:ElemW]       = base_q;
    payload[CodeLsb+:Elems*CodeW] = code_q;
  end

endmodule
