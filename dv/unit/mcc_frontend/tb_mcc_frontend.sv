// Front end harness with the compressor and decompressor, and the pipeline side on flat ports.
module tb_mcc_frontend
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        cfg_enable,
    input  logic        cfg_comp_en,
    input  page_count_t cfg_page_count,
    input  logic        hold,
    output logic        fe_idle,

    // AXI4 slave
    input  logic [  7:0] s_axi_awid,
    input  logic [ 39:0] s_axi_awaddr,
    input  logic [  7:0] s_axi_awlen,
    input  logic [  2:0] s_axi_awsize,
    input  logic [  1:0] s_axi_awburst,
    input  logic         s_axi_awvalid,
    output logic         s_axi_awready,
    input  logic [255:0] s_axi_wdata,
    input  logic [ 31:0] s_axi_wstrb,
    input  logic         s_axi_wlast,
    input  logic         s_axi_wvalid,
    output logic         s_axi_wready,
    output logic [  7:0] s_axi_bid,
    output logic [  1:0] s_axi_bresp,
    output logic         s_axi_bvalid,
    input  logic         s_axi_bready,
    input  logic [  7:0] s_axi_arid,
    input  logic [ 39:0] s_axi_araddr,
    input  logic [  7:0] s_axi_arlen,
    input  logic [  2:0] s_axi_arsize,
    input  logic [  1:0] s_axi_arburst,
    input  logic         s_axi_arvalid,
    output logic         s_axi_arready,
    output logic [  7:0] s_axi_rid,
    output logic [255:0] s_axi_rdata,
    output logic [  1:0] s_axi_rresp,
    output logic         s_axi_rlast,
    output logic         s_axi_rvalid,
    input  logic         s_axi_rready,

    // Lookups
    output logic                       lookup_valid,
    input  logic                       lookup_ready,
    output logic       [          1:0] lookup_kind,
    output logic       [REQ_IDX_W-1:0] lookup_tag,
    output page_t                      lookup_page,
    output page_line_t                 lookup_line,
    output logic       [   SIZE_W-1:0] lookup_size,
    output line_t                      lookup_payload,

    // Results and retry levels
    input logic                  result_valid,
    input logic  [REQ_IDX_W-1:0] result_tag,
    input logic  [          2:0] result_res,
    input logic  [          2:0] result_reason,
    input logic  [MD_MSHR_W-1:0] result_mshr,
    input logic  [          1:0] result_resp,
    input logic  [ MD_MSHRS-1:0] retry_mshr_busy,
    input logic  [ MD_MSHRS-1:0] retry_mshr_err,
    input logic                  retry_mshr_full,
    input logic                  retry_lock_valid,
    input page_t                 retry_lock_page,
    input logic                  retry_repack_busy,
    input logic                  retry_pool_refilling,

    // Read returns into the decompressor
    input logic                 rd_ret_valid,
    input line_t                rd_ret_data,
    input logic  [  SIZE_W-1:0] rd_ret_size,
    input logic  [         1:0] rd_ret_dst,
    input logic  [TAG_ID_W-1:0] rd_ret_idx,

    // Completions
    input logic                 rd_err_valid,
    input logic [REQ_IDX_W-1:0] rd_err_tag,
    input logic [          1:0] rd_err_resp,
    input logic                 wr_done_valid,
    input logic [REQ_IDX_W-1:0] wr_done_tag,
    input logic [          1:0] wr_done_resp,
    input logic                 rp_done_valid,
    input logic [REQ_IDX_W-1:0] rp_done_tag,
    input logic [          1:0] rp_done_resp
);

  coo_mcc_lookup_if lookup ();
  coo_mcc_result_if result ();
  coo_mcc_done_if rd_err ();
  coo_mcc_done_if wr_done ();
  coo_mcc_done_if rp_done ();
  coo_mcc_ctl_if ctl ();
  coo_rdret_if rd_ret ();
  coo_line_out_if byp_line ();
  coo_line_out_if full_line ();

  mcc_cfg_t  cfg;
  logic      comp_valid;
  comp_req_t comp_req;
  logic      comp_res_valid;
  comp_res_t comp_res;

  // CONFIGURATION AND COMMANDS
  assign cfg.enable = cfg_enable;
  assign cfg.comp_en = cfg_comp_en;
  assign cfg.md_base = '0;
  assign cfg.page_count = cfg_page_count;
  assign ctl.hold = hold;
  assign fe_idle = ctl.fe_idle;

  // The other units' command signals have no part in this bench.
  logic unused_ctl;

  assign ctl.rp_idle = 1'b1;
  assign ctl.md_format = 1'b0;
  assign ctl.md_flush = 1'b0;
  assign ctl.md_busy = 1'b0;
  assign ctl.fl_flush = 1'b0;
  assign ctl.fl_busy = 1'b0;
  assign unused_ctl = ^{ctl.rp_idle, ctl.md_format, ctl.md_flush, ctl.md_busy, ctl.fl_flush, ctl.fl_busy};

  // PIPELINE SIDE
  assign lookup.ready = lookup_ready;
  assign lookup_valid = lookup.valid;
  assign lookup_kind = lookup.op.kind;
  assign lookup_tag = lookup.op.tag;
  assign lookup_page = lookup.op.page;
  assign lookup_line = lookup.op.line;
  assign lookup_size = lookup.op.size;
  assign lookup_payload = lookup.op.payload;

  assign result.valid = result_valid;
  assign result.result = '{
          tag: result_tag,
          res: mres_kind_t'(result_res),
          reason: mrsn_t'(result_reason),
          mshr: result_mshr,
          resp: result_resp
      };
  assign result.retry = '{
          mshr_busy: retry_mshr_busy,
          mshr_err: retry_mshr_err,
          mshr_full: retry_mshr_full,
          lock_valid: retry_lock_valid,
          lock_page: retry_lock_page,
          repack_busy: retry_repack_busy,
          pool_refilling: retry_pool_refilling
      };

  assign rd_ret.valid = rd_ret_valid;
  assign rd_ret.ret = '{
          data: rd_ret_data,
          size: rd_ret_size,
          dst: data_dst_t'(rd_ret_dst),
          dst_idx: rd_ret_idx
      };

  assign rd_err.valid = rd_err_valid;
  assign rd_err.done = '{tag: rd_err_tag, resp: rd_err_resp};
  assign wr_done.valid = wr_done_valid;
  assign wr_done.done = '{tag: wr_done_tag, resp: wr_done_resp};
  assign rp_done.valid = rp_done_valid;
  assign rp_done.done = '{tag: rp_done_tag, resp: rp_done_resp};

  // FRONT END
  coo_mcc_frontend u_frontend (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .s_axi_awid(s_axi_awid),
      .s_axi_awaddr(s_axi_awaddr),
      .s_axi_awlen(s_axi_awlen),
      .s_axi_awsize(s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock(1'b0),
      .s_axi_awcache(4'd0),
      .s_axi_awprot(3'd0),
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
      .s_axi_arlock(1'b0),
      .s_axi_arcache(4'd0),
      .s_axi_arprot(3'd0),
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

  // CODEC
  coo_compressor u_compressor (
      .clk(clk),
      .rst_n(rst_n),
      .comp_en(cfg.comp_en),
      .in_valid(comp_valid),
      .in_req(comp_req),
      .out_valid(comp_res_valid),
      .out_res(comp_res)
  );

  coo_decompressor u_decompressor (
      .clk(clk),
      .rst_n(rst_n),
      .rd_ret(rd_ret),
      .byp_out(byp_line),
      .full_out(full_line)
  );

endmodule
