// Compressor of the controller, whose ports are flat already, as a layout top of its own.
module coo_compressor_flat
  import coo_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      comp_en,
    input  logic      in_valid,
    input  comp_req_t in_req,
    output logic      out_valid,
    output comp_res_t out_res
);

  // UNIT
  coo_compressor u_compressor (
      .clk(clk),
      .rst_n(rst_n),
      .comp_en(comp_en),
      .in_valid(in_valid),
      .in_req(in_req),
      .out_valid(out_valid),
      .out_res(out_res)
  );

endmodule
