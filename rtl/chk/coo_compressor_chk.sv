// Timing and output checks of the compressor.
module coo_compressor_chk
  import coo_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_valid,
    input comp_dst_t                in_dst,
    input logic      [TAG_ID_W-1:0] in_dst_idx,
    input logic                     out_valid,
    input comp_res_t                out_res
);

  localparam int unsigned Latency = 2;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // LATENCY
  a_latency :
  assert property (in_valid |-> ##Latency out_valid)
  else $error("compressor input without output two cycles later");

  a_no_spurious :
  assert property (out_valid |-> $past(in_valid, Latency))
  else $error("compressor output without input two cycles earlier");

  a_dst :
  assert property (out_valid |-> out_res.dst == $past(in_dst, Latency))
  else $error("compressor destination changed on the way");

  a_dst_idx :
  assert property (out_valid |-> out_res.dst_idx == $past(in_dst_idx, Latency))
  else $error("compressor destination index changed on the way");

  // OUTPUT
  a_size :
  assert property (out_valid |-> out_res.size <= SIZE_RAW)
  else $error("compressor size %0d above raw", out_res.size);

  // Bits past the last segment of the size must be zero.
  a_payload_tail :
  assert property (
    out_valid && out_res.size < SIZE_RAW |-> (out_res.payload >> (SEG_BITS * out_res.size)) == '0)
  else $error("compressor payload has bits past size %0d", out_res.size);

endmodule

bind coo_compressor coo_compressor_chk u_compressor_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .in_dst    (in_req.dst),
    .in_dst_idx(in_req.dst_idx),
    .out_valid (out_valid),
    .out_res   (out_res)
);
