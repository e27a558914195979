// Inline main-memory compression controller with flat ports.
module coo_mcc
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic [  7:0] s_axi_awid,
    input  logic [ 39:0] s_axi_awaddr,
    input  logic [  7:0] s_axi_awlen,
    input  logic [  2:0] s_axi_awsize,
    input  logic [  1:0] s_axi_awburst,
    input  logic         s_axi_awlock,
    input  logic [  3:0] s_axi_awcache,
    input  logic [  2:0] s_axi_awprot,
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
    input  logic         s_axi_arlock,
    input  logic [  3:0] s_axi_arcache,
    input  logic [  2:0] s_axi_arprot,
    input  logic         s_axi_arvalid,
    output logic         s_axi_arready,
    output logic [  7:0] s_axi_rid,
    output logic [255:0] s_axi_rdata,
    output logic [  1:0] s_axi_rresp,
    output logic         s_axi_rlast,
    output logic         s_axi_rvalid,
    input  logic         s_axi_rready,
    output logic [  5:0] m_axi_awid,
    output logic [ 39:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic         m_axi_awlock,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [255:0] m_axi_wdata,
    output logic [ 31:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  5:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    output logic [  5:0] m_axi_arid,
    output logic [ 39:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic         m_axi_arlock,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [  5:0] m_axi_rid,
    input  logic [255:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,
    input  logic [ 11:0] s_apb_paddr,
    input  logic         s_apb_psel,
    input  logic         s_apb_penable,
    input  logic         s_apb_pwrite,
    input  logic [ 31:0] s_apb_pwdata,
    input  logic [  3:0] s_apb_pstrb,
    input  logic [  2:0] s_apb_pprot,
    output logic [ 31:0] s_apb_prdata,
    output logic         s_apb_pready,
    output logic         s_apb_pslverr,
    output logic         irq
);

  // UNIT INTERFACES
  coo_mcc_lookup_if lookup ();
  coo_mcc_result_if lookup_result ();
  coo_mcc_dp_cmd_if dp_cmd ();
  coo_mcc_rp_dp_if rp_dp ();
  coo_mcc_trigger_if rp_trigger ();
  coo_mcc_rp_op_if rp_op ();
  coo_mcc_pool_if pool ();
  coo_mcc_done_if rd_err ();
  coo_mcc_done_if wr_done ();
  coo_mcc_done_if rp_done ();
  coo_mcc_dn_if data_dn ();
  coo_mcc_dn_if meta_dn ();
  coo_mcc_dn_if pool_dn ();
  coo_mcc_ctl_if ctl ();
  coo_mcc_fl_regs_if fl_regs ();
  coo_mcc_event_if meta_event ();
  coo_mcc_event_if data_event ();
  coo_mcc_event_if repack_event ();
  coo_mcc_event_if pool_event ();
  coo_rdret_if rd_ret ();
  coo_line_out_if byp_line ();
  coo_line_out_if full_line ();

  mcc_cfg_t  cfg;
  logic      comp_valid;
  comp_req_t comp_req;
  logic      comp_res_valid;
  comp_res_t comp_res;

  // REQUEST FRONT END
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
      .result(lookup_result),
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

  // COMPRESSOR
  coo_compressor u_compressor (
      .clk(clk),
      .rst_n(rst_n),
      .comp_en(cfg.comp_en),
      .in_valid(comp_valid),
      .in_req(comp_req),
      .out_valid(comp_res_valid),
      .out_res(comp_res)
  );

  // METADATA PIPELINE
  coo_mcc_meta u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .lookup(lookup),
      .result(lookup_result),
      .dp_cmd(dp_cmd),
      .trigger(rp_trigger),
      .rp_op(rp_op),
      .pool(pool),
      .dn(meta_dn),
      .ctl(ctl),
      .event_out(meta_event)
  );

  // DATA PATH
  coo_mcc_datapath u_datapath (
      .clk(clk),
      .rst_n(rst_n),
      .dp_cmd(dp_cmd),
      .rp_dp(rp_dp),
      .rd_ret(rd_ret),
      .rd_err(rd_err),
      .wr_done(wr_done),
      .dn(data_dn),
      .event_out(data_event)
  );

  // DECOMPRESSOR
  coo_decompressor u_decompressor (
      .clk(clk),
      .rst_n(rst_n),
      .rd_ret(rd_ret),
      .byp_out(byp_line),
      .full_out(full_line)
  );

  // REPACK ENGINE
  coo_mcc_repack u_repack (
      .clk(clk),
      .rst_n(rst_n),
      .trigger(rp_trigger),
      .rp_op(rp_op),
      .rp_dp(rp_dp),
      .pool(pool),
      .rp_done(rp_done),
      .ctl(ctl),
      .event_out(repack_event)
  );

  // BLOCK ALLOCATOR
  coo_mcc_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .pool(pool),
      .fl_regs(fl_regs),
      .dn(pool_dn),
      .ctl(ctl),
      .event_out(pool_event)
  );

  // DOWNSTREAM AXI MASTER
  coo_mcc_axi_master u_axi_master (
      .clk(clk),
      .rst_n(rst_n),
      .data_dn(data_dn),
      .meta_dn(meta_dn),
      .pool_dn(pool_dn),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock(m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock(m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready)
  );

  // REGISTERS
  coo_mcc_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .cfg(cfg),
      .ctl(ctl),
      .fl_regs(fl_regs),
      .meta_event(meta_event),
      .data_event(data_event),
      .repack_event(repack_event),
      .pool_event(pool_event),
      .irq(irq)
  );

endmodule
