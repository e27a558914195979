// Decompressor with its unit interfaces as flat ports, for layout on its own.
module coo_decompressor_flat
  import coo_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      rd_ret_valid,
    input  rd_ret_t   rd_ret_ret,
    output logic      byp_out_valid,
    output line_out_t byp_out_line,
    output logic      full_out_valid,
    output line_out_t full_out_line
);

  // UNIT INTERFACES
  coo_rdret_if rd_ret ();
  coo_line_out_if byp_out ();
  coo_line_out_if full_out ();

  assign rd_ret.valid = rd_ret_valid;
  assign rd_ret.ret = rd_ret_ret;
  assign byp_out_valid = byp_out.valid;
  assign byp_out_line = byp_out.line;
  assign full_out_valid = full_out.valid;
  assign full_out_line = full_out.line;

  // UNIT
  coo_decompressor u_decompressor (
      .clk(clk),
      .rst_n(rst_n),
      .rd_ret(rd_ret),
      .byp_out(byp_out),
      .full_out(full_out)
  );

endmodule
