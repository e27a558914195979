// Controller request front end with its unit interfaces as flat ports, for layout on its own.
module coo_mcc_frontend_flat
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  mcc_cfg_t            cfg,
    input  logic        [  7:0] s_axi_awid,
    input  logic        [ 39:0] s_axi_awaddr,
    input  logic        [  7:0] s_axi_awlen,
    input  logic        [  2:0] s_axi_awsize,
    input  logic        [  1:0] s_axi_awburst,
    input  logic                s_axi_awlock,
    input  logic        [  3:0] s_axi_awcache,
    input  logic        [  2:0] s_axi_awprot,
    input  logic                s_axi_awvalid,
    output logic                s_axi_awready,
    input  logic        [255:0] s_axi_wdata,
    input  logic        [ 31:0] s_axi_wstrb,
    input  logic                s_axi_wlast,
    input  logic                s_axi_wvalid,
    output logic                s_axi_wready,
    output logic        [  7:0] s_axi_bid,
    output logic        [  1:0] s_axi_bresp,
    output logic                s_axi_bvalid,
    input  logic                s_axi_bready,
    input  logic        [  7:0] s_axi_arid,
    input  logic        [ 39:0] s_axi_araddr,
    input  logic        [  7:0] s_axi_arlen,
    input  logic        [  2:0] s_axi_arsize,
    input  logic        [  1:0] s_axi_arburst,
    input  logic                s_axi_arlock,
    input  logic        [  3:0] s_axi_arcache,
    input  logic        [  2:0] s_axi_arprot,
    input  logic                s_axi_arvalid,
    output logic                s_axi_arready,
    output logic        [  7:0] s_axi_rid,
    output logic        [255:0] s_axi_rdata,
    output logic        [  1:0] s_axi_rresp,
    output logic                s_axi_rlast,
    output logic                s_axi_rvalid,
    input  logic                s_axi_rready,
    output logic                comp_valid,
    output comp_req_t           comp_req,
    input  logic                comp_res_valid,
    input  comp_res_t           comp_res,
    output logic                lookup_valid,
    output mcc_lookup_t         lookup_op,
    input  logic                lookup_ready,
    input  logic                result_valid,
    input  mcc_result_t         result_result,
    input  mcc_retry_t          result_retry,
    input  logic                byp_line_valid,
    input  line_out_t           byp_line_line,
    input  logic                full_line_valid,
    input  line_out_t           full_line_line,
    input  logic                rd_err_valid,
    input  mcc_done_t           rd_err_done,
    input  logic                wr_done_valid,
    input  mcc_done_t           wr_done_done,
    input  logic                rp_done_valid,
    input  mcc_done_t           rp_done_done,
    input  logic                ctl_hold,
    output logic                ctl_fe_idle,
    output logic                ctl_pool_waiting
);

  // UNIT INTERFACES
  coo_mcc_lookup_if lookup ();
  coo_mcc_result_if result ();
  coo_line_out_if byp_line ();
  coo_line_out_if full_line ();
  coo_mcc_done_if rd_err ();
  coo_mcc_done_if wr_done ();
  coo_mcc_done_if rp_done ();
  coo_mcc_ctl_if ctl ();

  assign lookup_valid = lookup.valid;
  assign lookup_op = lookup.op;
  assign lookup.ready = lookup_ready;

  assign result.valid = result_valid;
  assign result.result = result_result;
  assign result.retry = result_retry;

  assign byp_line.valid = byp_line_valid;
  assign byp_line.line = byp_line_line;

  assign full_line.valid = full_line_valid;
  assign full_line.line = full_line_line;

  assign rd_err.valid = rd_err_valid;
  assign rd_err.done = rd_err_done;

  assign wr_done.valid = wr_done_valid;
  assign wr_done.done = wr_done_done;

  assign rp_done.valid = rp_done_valid;
  assign rp_done.done = rp_done_done;

  assign ctl.hold = ctl_hold;
  assign ctl_fe_idle = ctl.fe_idle;
  assign ctl_pool_waiting = ctl.pool_waiting;

  // UNIT
  coo_mcc_frontend u_frontend (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(s_axi_awlock),
      .s_axi_awcache(s_axi_awcache),
      .s_axi_awprot(s_axi_awprot),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata(s_axi_wdata),
      .s_axi_wstrb(s_axi_wstrb),
      .s_axi_wlast(s_axi_wlast),
      .s_axi_wvalid(s_axi_wvalid),
      .s_axi_wready(s_axi_wready),
      .s_axi_bid(s_axi_bid),
      .s_axi_bresp(s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready),
      .s_axi_arid(s_axi_arid),
      .s_axi_araddr(s_axi_araddr),
      .s_axi_arlen(s_axi_arlen),
      .s_axi_arsize(s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock(s_axi_arlock),
      .s_axi_arcache(s_axi_arcache),
      .s_axi_arprot(s_axi_arprot),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid(s_axi_rid),
      .s_axi_rdata(s_axi_rdata),
      .s_axi_rresp(s_axi_rresp),
      .s_axi_rlast(s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready),
      .lookup(lookup),
      .result(result),
      .comp_valid(comp_valid),
      .comp_req(comp_req),
      .comp_res_valid(comp_res_valid),
      .comp_res(comp_res),
      .byp_line(byp_line),
      .full_line(full_line),
      .rd_err(rd_err),
      .wr_done(wr_done),
      .rp_done(rp_done),
      .ctl(ctl)
  );

endmodule
