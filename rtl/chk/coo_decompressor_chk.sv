// Bypass, timing and input checks of the decompressor.
module coo_decompressor_chk
  import coo_pkg::*;
  import coo_bdi_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ret_valid,
    input rd_ret_t                  ret,
    input logic                     byp_valid,
    input line_out_t                byp_line,
    input logic                     full_valid,
    input data_dst_t                full_dst,
    input logic      [TAG_ID_W-1:0] full_dst_idx
);

  localparam int unsigned Latency = 2;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic                take_bypass;
  logic                take_full;
  logic [MASK_LSB-1:0] header;

  assign take_bypass = ret_valid && ret.size == SIZE_RAW && ret.dst == DST_R;
  assign take_full   = ret_valid && !take_bypass;
  assign header      = ret.data[MASK_LSB-1:0];

  // INPUT
  a_ret_size :
  assert property (ret_valid |-> ret.size <= SIZE_RAW)
  else $error("read return size %0d above raw", ret.size);

  a_ret_header :
  assert property (ret_valid && ret.size == SIZE_BDI_SHORT |-> header <= ENC_B4D1)
  else $error("two-segment line with header %0d", header);

  a_ret_header_long :
  assert property (
    ret_valid && ret.size == SIZE_BDI_LONG |-> header >= ENC_B8D4 && header <= ENC_B2D1)
  else $error("three-segment line with header %0d", header);

  // BYPASS
  a_bypass :
  assert property (byp_valid == take_bypass)
  else $error("bypass valid does not follow a raw read hit");

  a_bypass_line :
  assert property (
    byp_valid |-> byp_line.data == ret.data && byp_line.dst == ret.dst
                  && byp_line.dst_idx == ret.dst_idx)
  else $error("bypass line differs from the read return");

  // FULL PATH
  a_latency :
  assert property (take_full |-> ##Latency full_valid)
  else $error("full-path return without output two cycles later");

  a_no_spurious :
  assert property (full_valid |-> $past(take_full, Latency))
  else $error("full-path output without return two cycles earlier");

  a_dst :
  assert property (full_valid |-> full_dst == $past(ret.dst, Latency))
  else $error("full-path destination changed on the way");

  a_dst_idx :
  assert property (full_valid |-> full_dst_idx == $past(ret.dst_idx, Latency))
  else $error("full-path destination index changed on the way");

endmodule

bind coo_decompressor coo_decompressor_chk u_decompressor_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .ret_valid   (rd_ret.valid),
    .ret         (rd_ret.ret),
    .byp_valid   (byp_out.valid),
    .byp_line    (byp_out.line),
    .full_valid  (full_out.valid),
    .full_dst    (full_out.line.dst),
    .full_dst_idx(full_out.line.dst_idx)
);
