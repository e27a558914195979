// Flat-port wrapper of the shared compressor for its unit testbench.
module tb_compress_unit
  import coo_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 comp_en,
    input  logic                 merge_valid,
    output logic                 merge_ready,
    input  line_t                merge_data,
    input  logic  [         1:0] merge_dst,
    input  logic  [TAG_ID_W-1:0] merge_dst_idx,
    input  logic                 write_valid,
    output logic                 write_ready,
    input  line_t                write_data,
    input  logic  [         1:0] write_dst,
    input  logic  [TAG_ID_W-1:0] write_dst_idx,
    input  logic                 fill_valid,
    output logic                 fill_ready,
    input  line_t                fill_data,
    input  logic  [         1:0] fill_dst,
    input  logic  [TAG_ID_W-1:0] fill_dst_idx,
    output logic                 out_valid,
    output line_t                out_payload,
    output logic  [  SIZE_W-1:0] out_size,
    output logic  [         1:0] out_dst,
    output logic  [TAG_ID_W-1:0] out_dst_idx
);

  coo_comp_req_if merge_req ();
  coo_comp_req_if write_req ();
  coo_comp_req_if fill_req ();
  coo_comp_res_if comp_res ();

  // REQUESTERS
  assign merge_req.valid       = merge_valid;
  assign merge_req.req.data    = merge_data;
  assign merge_req.req.dst     = comp_dst_t'(merge_dst);
  assign merge_req.req.dst_idx = merge_dst_idx;
  assign merge_ready           = merge_req.ready;

  assign write_req.valid       = write_valid;
  assign write_req.req.data    = write_data;
  assign write_req.req.dst     = comp_dst_t'(write_dst);
  assign write_req.req.dst_idx = write_dst_idx;
  assign write_ready           = write_req.ready;

  assign fill_req.valid        = fill_valid;
  assign fill_req.req.data     = fill_data;
  assign fill_req.req.dst      = comp_dst_t'(fill_dst);
  assign fill_req.req.dst_idx  = fill_dst_idx;
  assign fill_ready            = fill_req.ready;

  // RESULT
  assign out_valid             = comp_res.valid;
  assign out_payload           = comp_res.res.payload;
  assign out_size              = comp_res.res.size;
  assign out_dst               = comp_res.res.dst;
  assign out_dst_idx           = comp_res.res.dst_idx;

  coo_compress_unit u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .comp_en  (comp_en),
      .merge_req(merge_req),
      .write_req(write_req),
      .fill_req (fill_req),
      .comp_res (comp_res)
  );

endmodule
