// Flat-port wrapper of the decompressor, with a compressor for round trips.
module tb_decompressor
  import coo_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 ret_valid,
    input  line_t                ret_data,
    input  logic  [  SIZE_W-1:0] ret_size,
    input  logic  [         1:0] ret_dst,
    input  logic  [TAG_ID_W-1:0] ret_dst_idx,
    output logic                 byp_valid,
    output line_t                byp_data,
    output logic  [         1:0] byp_dst,
    output logic  [TAG_ID_W-1:0] byp_dst_idx,
    output logic                 full_valid,
    output line_t                full_data,
    output logic  [         1:0] full_dst,
    output logic  [TAG_ID_W-1:0] full_dst_idx,
    input  logic                 comp_en,
    input  logic                 comp_valid,
    input  line_t                comp_data,
    input  logic  [         1:0] comp_dst,
    input  logic  [TAG_ID_W-1:0] comp_dst_idx,
    output logic                 comp_out_valid,
    output line_t                comp_out_payload,
    output logic  [  SIZE_W-1:0] comp_out_size,
    output logic  [         1:0] comp_out_dst,
    output logic  [TAG_ID_W-1:0] comp_out_dst_idx
);

  coo_rdret_if rd_ret ();
  coo_line_out_if byp_out ();
  coo_line_out_if full_out ();

  // READ RETURN
  assign rd_ret.valid       = ret_valid;
  assign rd_ret.ret.data    = ret_data;
  assign rd_ret.ret.size    = ret_size;
  assign rd_ret.ret.dst     = data_dst_t'(ret_dst);
  assign rd_ret.ret.dst_idx = ret_dst_idx;

  // OUTPUTS
  assign byp_valid          = byp_out.valid;
  assign byp_data           = byp_out.line.data;
  assign byp_dst            = byp_out.line.dst;
  assign byp_dst_idx        = byp_out.line.dst_idx;
  assign full_valid         = full_out.valid;
  assign full_data          = full_out.line.data;
  assign full_dst           = full_out.line.dst;
  assign full_dst_idx       = full_out.line.dst_idx;

  coo_decompressor u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_ret  (rd_ret),
      .byp_out (byp_out),
      .full_out(full_out)
  );

  // ROUND-TRIP COMPRESSOR
  comp_req_t comp_req;
  comp_res_t comp_res;

  assign comp_req.data    = comp_data;
  assign comp_req.dst     = comp_dst_t'(comp_dst);
  assign comp_req.dst_idx = comp_dst_idx;

  assign comp_out_payload = comp_res.payload;
  assign comp_out_size    = comp_res.size;
  assign comp_out_dst     = comp_res.dst;
  assign comp_out_dst_idx = comp_res.dst_idx;

  coo_compressor u_compressor (
      .clk      (clk),
      .rst_n    (rst_n),
      .comp_en  (comp_en),
      .in_valid (comp_valid),
      .in_req   (comp_req),
      .out_valid(comp_out_valid),
      .out_res  (comp_res)
  );

endmodule
