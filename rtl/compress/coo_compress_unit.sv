// Shared compressor with its request arbiter.
module coo_compress_unit
  import coo_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   comp_en,
          coo_comp_req_if.arbiter merge_req,
          coo_comp_req_if.arbiter write_req,
          coo_comp_req_if.arbiter fill_req,
          coo_comp_res_if.source  comp_res
);

  // ARBITER
  logic      fill_turn;  // fill wins the next write and fill clash
  logic      write_grant;
  logic      fill_grant;
  logic      in_valid;
  comp_req_t in_req;

  assign merge_req.ready = 1'b1;
  assign write_req.ready = ~merge_req.valid & (~fill_req.valid | ~fill_turn);
  assign fill_req.ready  = ~merge_req.valid & (~write_req.valid | fill_turn);
  assign write_grant     = write_req.valid & write_req.ready;
  assign fill_grant      = fill_req.valid & fill_req.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_turn <= 1'b0;
    end else if (write_grant) begin
      fill_turn <= 1'b1;
    end else if (fill_grant) begin
      fill_turn <= 1'b0;
    end
  end

  assign in_valid = merge_req.valid | write_req.valid | fill_req.valid;
  assign in_req = ({$bits(
      comp_req_t
  ) {merge_req.valid}} & merge_req.req) | ({$bits(
      comp_req_t
  ) {write_grant}} & write_req.req) | ({$bits(
      comp_req_t
  ) {fill_grant}} & fill_req.req);

  // COMPRESSOR
  coo_compressor u_compressor (
      .clk      (clk),
      .rst_n    (rst_n),
      .comp_en  (comp_en),
      .in_valid (in_valid),
      .in_req   (in_req),
      .out_valid(comp_res.valid),
      .out_res  (comp_res.res)
  );

endmodule
