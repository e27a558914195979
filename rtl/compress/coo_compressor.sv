// Two-stage line compressor that picks the smallest encoding.
module coo_compressor
  import coo_pkg::*;
  import coo_bdi_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      comp_en,
    input  logic      in_valid,
    input  comp_req_t in_req,
    output logic      out_valid,
    output comp_res_t out_res
);

  localparam int unsigned Words = LINE_W / WORD_W;

  // REQUEST REGISTERS
  // The arbiter's pick is registered before the encoders, so the grant never reaches the
  // subtractions and fit tests of stage 1.
  logic                     req_valid;
  logic                     req_comp_en;
  line_t                    req_line;
  comp_dst_t                req_dst;
  logic      [TAG_ID_W-1:0] req_dst_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else begin
      req_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    req_comp_en <= comp_en;
    req_line    <= in_req.data;
    req_dst     <= in_req.dst;
    req_dst_idx <= in_req.dst_idx;
  end

  // STAGE 1
  logic [Words-1:0] word_same;
  logic             line_zero;
  logic             line_rep8;

  for (genvar w = 0; w < Words; w++) begin : gen_word
    assign word_same[w] = req_line[WORD_W*w+:WORD_W] == req_line[WORD_W-1:0];
  end

  assign line_zero = ~(|req_line);
  assign line_rep8 = &word_same;

  logic                     s1_valid;
  logic                     s1_comp_en;
  logic                     s1_zero;
  logic                     s1_rep8;
  line_t                    s1_line;
  comp_dst_t                s1_dst;
  logic      [TAG_ID_W-1:0] s1_dst_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= req_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_comp_en <= req_comp_en;
    s1_zero    <= line_zero;
    s1_rep8    <= line_rep8;
    s1_line    <= req_line;
    s1_dst     <= req_dst;
    s1_dst_idx <= req_dst_idx;
  end

  // BASE-DELTA ENCODINGS
  logic  [BDI_ENCS-1:0] bdi_fit;
  line_t [BDI_ENCS-1:0] bdi_payload;

  for (genvar e = 0; e < BDI_ENCS; e++) begin : gen_bdi
    coo_comp_bdi #(
        .ELEM_BYTES(BDI_ELEM_BYTES[e]),
        .CODE_BYTES(BDI_CODE_BYTES[e]),
        .ENC       (bdi_enc_t'(e))
    ) u_bdi (
        .clk    (clk),
        .line   (req_line),
        .base_q (s1_line[8*BDI_ELEM_BYTES[e]-1:0]),
        .fit_q  (bdi_fit[e]),
        .payload(bdi_payload[e])
    );
  end

  // STAGE 2 CHOICE
  logic                take_rep8;
  logic                take_raw;
  logic                bdi_open;
  logic [BDI_ENCS-1:0] bdi_take;

  assign take_rep8 = s1_comp_en & ~s1_zero & s1_rep8;
  assign bdi_open  = s1_comp_en & ~s1_zero & ~s1_rep8;
  assign take_raw  = ~s1_comp_en | (bdi_open & ~(|bdi_fit));

  for (genvar e = 0; e < BDI_ENCS; e++) begin : gen_take
    if (e == 0) begin : gen_first
      assign bdi_take[e] = bdi_open & bdi_fit[e];
    end else begin : gen_next
      assign bdi_take[e] = bdi_open & bdi_fit[e] & ~(|bdi_fit[e-1:0]);
    end
  end

  // STAGE 2 PACKING
  line_t              payload;
  logic  [SIZE_W-1:0] size;

  always_comb begin
    payload = '0;
    payload[WORD_W-1:0] = {WORD_W{take_rep8}} & s1_line[WORD_W-1:0];
    payload |= {LINE_W{take_raw}} & s1_line;
    for (int e = 0; e < BDI_ENCS; e++) begin
      payload |= {LINE_W{bdi_take[e]}} & bdi_payload[e];
    end
  end

  always_comb begin
    size = SIZE_ZERO;
    if (take_raw) size = SIZE_RAW;
    if (take_rep8) size = SIZE_REP8;
    if (|bdi_take[ENC_B4D1:ENC_B8D1]) size = SIZE_BDI_SHORT;
    if (|bdi_take[ENC_B2D1:ENC_B8D4]) size = SIZE_BDI_LONG;
  end

  // OUTPUT
  // The result leaves the stage 1 registers through the packing without a register of its own,
  // so it arrives two cycles after the grant, as the requesters expect.
  assign out_valid       = s1_valid;
  assign out_res.payload = payload;
  assign out_res.size    = size;
  assign out_res.dst     = s1_dst;
  assign out_res.dst_idx = s1_dst_idx;

endmodule
