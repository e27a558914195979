// Shared compressor with its unit interfaces as flat ports, for layout on its own.
module coo_compress_unit_flat
  import coo_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      comp_en,
    input  logic      merge_req_valid,
    input  comp_req_t merge_req_req,
    output logic      merge_req_ready,
    input  logic      write_req_valid,
    input  comp_req_t write_req_req,
    output logic      write_req_ready,
    input  logic      fill_req_valid,
    input  comp_req_t fill_req_req,
    output logic      fill_req_ready,
    output logic      comp_res_valid,
    output comp_res_t comp_res_res
);

  // UNIT INTERFACES
  coo_comp_req_if merge_req ();
  coo_comp_req_if write_req ();
  coo_comp_req_if fill_req ();
  coo_comp_res_if comp_res ();

  assign merge_req.valid = merge_req_valid;
  assign merge_req.req = merge_req_req;
  assign merge_req_ready = merge_req.ready;
  assign write_req.valid = write_req_valid;
  assign write_req.req = write_req_req;
  assign write_req_ready = write_req.ready;
  assign fill_req.valid = fill_req_valid;
  assign fill_req.req = fill_req_req;
  assign fill_req_ready = fill_req.ready;
  assign comp_res_valid = comp_res.valid;
  assign comp_res_res = comp_res.res;

  // UNIT
  coo_compress_unit u_compress_unit (
      .clk(clk),
      .rst_n(rst_n),
      .comp_en(comp_en),
      .merge_req(merge_req),
      .write_req(write_req),
      .fill_req(fill_req),
      .comp_res(comp_res)
  );

endmodule
