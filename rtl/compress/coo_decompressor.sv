// Line decompressor with a raw bypass and a two-stage full path.
module coo_decompressor
  import coo_pkg::*;
  import coo_bdi_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          coo_rdret_if.sink      rd_ret,
          coo_line_out_if.source byp_out,
          coo_line_out_if.source full_out
);

  // BYPASS
  logic bypass;

  assign bypass = rd_ret.valid & (rd_ret.ret.size == SIZE_RAW) & (rd_ret.ret.dst == DST_R);

  assign byp_out.valid = bypass;
  assign byp_out.line.data = rd_ret.ret.data;
  assign byp_out.line.dst = rd_ret.ret.dst;
  assign byp_out.line.dst_idx = rd_ret.ret.dst_idx;

  // STAGE 1 DECODE
  logic [BDI_ENCS-1:0] is_bdi;
  logic [MASK_LSB-1:0] header;

  assign header = rd_ret.ret.data[MASK_LSB-1:0];

  for (genvar e = 0; e < BDI_ENCS; e++) begin : gen_decode
    assign is_bdi[e] = (rd_ret.ret.size == BDI_SIZE[e]) & (header == e);
  end

  logic                     s1_valid;
  logic                     s1_rep8;
  logic                     s1_raw;
  logic      [BDI_ENCS-1:0] s1_bdi;
  line_t                    s1_payload;
  data_dst_t                s1_dst;
  logic      [TAG_ID_W-1:0] s1_dst_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= rd_ret.valid & ~bypass;
    end
  end

  // Zero lines and unknown sizes or headers select nothing and leave a zero line.
  always_ff @(posedge clk) begin
    s1_rep8    <= rd_ret.ret.size == SIZE_REP8;
    s1_raw     <= rd_ret.ret.size == SIZE_RAW;
    s1_bdi     <= is_bdi;
    s1_payload <= rd_ret.ret.data;
    s1_dst     <= rd_ret.ret.dst;
    s1_dst_idx <= rd_ret.ret.dst_idx;
  end

  // BASE-DELTA ENCODINGS
  line_t [BDI_ENCS-1:0] bdi_line;

  for (genvar e = 0; e < BDI_ENCS; e++) begin : gen_bdi
    localparam int unsigned ElemW = 8 * BDI_ELEM_BYTES[e];
    localparam int unsigned CodeW = 8 * BDI_CODE_BYTES[e];
    localparam int unsigned Elems = LINE_BYTES / BDI_ELEM_BYTES[e];
    localparam int unsigned BaseLsb = MASK_LSB + Elems;
    localparam int unsigned CodeLsb = BaseLsb + ElemW;

    coo_decomp_bdi #(
        .ELEM_BYTES(BDI_ELEM_BYTES[e]),
        .CODE_BYTES(BDI_CODE_BYTES[e])
    ) u_bdi (
        .clk        (clk),
        .base_low   (rd_ret.ret.data[BaseLsb+:CodeW]),
        .code       (rd_ret.ret.data[CodeLsb+:Elems*CodeW]),
        .base_high_q(s1_payload[BaseLsb+CodeW+:ElemW-CodeW]),
        .delta_q    (s1_payload[MASK_LSB+:Elems]),
        .code_q     (s1_payload[CodeLsb+:Elems*CodeW]),
        .line       (bdi_line[e])
    );
  end

  // STAGE 2 SELECT
  line_t line;

  always_comb begin
    line = {LINE_W{s1_raw}} & s1_payload;
    line |= {(LINE_W / WORD_W) {{WORD_W{s1_rep8}} & s1_payload[WORD_W-1:0]}};
    for (int e = 0; e < BDI_ENCS; e++) begin
      line |= {LINE_W{s1_bdi[e]}} & bdi_line[e];
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_out.valid <= 1'b0;
    end else begin
      full_out.valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    full_out.line.data    <= line;
    full_out.line.dst     <= s1_dst;
    full_out.line.dst_idx <= s1_dst_idx;
  end

endmodule
