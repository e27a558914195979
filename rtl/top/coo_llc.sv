// Compressed last-level cache slice with flat ports.
module coo_llc
  import coo_pkg::*;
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
    output logic [  4:0] m_axi_awid,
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
    input  logic [  4:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    output logic [  4:0] m_axi_arid,
    output logic [ 39:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic         m_axi_arlock,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [  4:0] m_axi_rid,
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
  coo_op_if engine_op ();
  coo_op_if commit_op ();
  coo_op_if mshr_op ();
  coo_op_if maint_op ();
  coo_op_if front_op ();
  coo_res_if res_bus ();
  coo_fg_if fg ();
  coo_bg_if bg ();
  coo_rdret_if rd_ret ();
  coo_line_out_if byp_line ();
  coo_line_out_if full_line ();
  coo_comp_req_if merge_req ();
  coo_comp_req_if write_req ();
  coo_comp_req_if fill_req ();
  coo_comp_res_if comp_res ();
  coo_mshr_if mshr ();
  coo_wb_if wb ();
  coo_resv_if resv ();
  coo_ans_if ans ();
  coo_dn_rd_if dn_rd ();
  coo_dn_wr_if dn_wr ();
  coo_status_if status ();
  coo_engine_if engine ();

  cfg_t                                        cfg;
  logic                                        fill_err_valid;
  line_addr_t                                  fill_err_addr;
  logic                                        wb_err_valid;
  line_addr_t                                  wb_err_addr;

  // OCCUPANCY, MAINTENANCE AND COMPACTION EVENTS
  logic                                        stat_delta_valid;
  logic signed [coo_tp_pkg::LINES_DELTA_W-1:0] stat_lines_delta;
  logic signed [ coo_tp_pkg::SEGS_DELTA_W-1:0] stat_segs_delta;
  logic                                        maint_wb_pending;
  logic                                        compaction_done;
  logic                                        engine_stall;
  logic                                        front_lock_wait;
  logic                                        compaction_stall;

  // Requests held in the front end never reach the pipeline, so they are counted there.
  assign compaction_stall = engine_stall | front_lock_wait;

  // REQUEST FRONT END
  coo_frontend u_frontend (
      .clk(clk),
      .rst_n(rst_n),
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
      .front_op(front_op),
      .commit_op(commit_op),
      .res(res_bus),
      .byp_line(byp_line),
      .full_line(full_line),
      .merge_req(merge_req),
      .write_req(write_req),
      .comp_res(comp_res),
      .ans(ans),
      .status(status),
      .lock_wait(front_lock_wait)
  );

  // TAG PIPELINE
  coo_tag_pipe u_tag_pipe (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .engine_op(engine_op),
      .commit_op(commit_op),
      .mshr_op(mshr_op),
      .maint_op(maint_op),
      .front_op(front_op),
      .res(res_bus),
      .fg(fg),
      .mshr(mshr),
      .wb(wb),
      .engine(engine),
      .status_out(status),
      .status(status),
      .delta_valid(stat_delta_valid),
      .lines_delta(stat_lines_delta),
      .segs_delta(stat_segs_delta)
  );

  // COMPACTION ENGINE
  coo_compactor u_compactor (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .engine(engine),
      .engine_op(engine_op),
      .res(res_bus),
      .bg(bg),
      .status_out(status),
      .pool_avail(status.pool_avail),
      .compaction_done(compaction_done),
      .compaction_stall(engine_stall)
  );

  // DATA ARRAY
  coo_data_ctrl u_data_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .fg(fg),
      .bg(bg),
      .rd_ret(rd_ret)
  );

  // COMPRESSION
  coo_decompressor u_decompressor (
      .clk(clk),
      .rst_n(rst_n),
      .rd_ret(rd_ret),
      .byp_out(byp_line),
      .full_out(full_line)
  );

  coo_compress_unit u_compress_unit (
      .clk(clk),
      .rst_n(rst_n),
      .comp_en(cfg.comp_en),
      .merge_req(merge_req),
      .write_req(write_req),
      .fill_req(fill_req),
      .comp_res(comp_res)
  );

  // MISSES AND WRITE-BACKS
  coo_mshr u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .pipe(mshr),
      .install_op(mshr_op),
      .res(res_bus),
      .fill_req(fill_req),
      .comp_res(comp_res),
      .ans(ans),
      .resv(resv),
      .dn(dn_rd),
      .status_out(status),
      .status(status),
      .fill_err_valid(fill_err_valid),
      .fill_err_addr(fill_err_addr)
  );

  coo_wb_buf u_wb_buf (
      .clk(clk),
      .rst_n(rst_n),
      .pipe(wb),
      .resv(resv),
      .victim(full_line),
      .dn(dn_wr),
      .status_out(status),
      .maint_pending(maint_wb_pending),
      .wb_err_valid(wb_err_valid),
      .wb_err_addr(wb_err_addr)
  );

  coo_axi_master u_axi_master (
      .clk(clk),
      .rst_n(rst_n),
      .rd(dn_rd),
      .wr(dn_wr),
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
  coo_regs u_regs (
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
      .irq(irq),
      .cfg(cfg),
      .maint_op(maint_op),
      .res(res_bus),
      .fill_err_valid(fill_err_valid),
      .fill_err_addr(fill_err_addr),
      .wb_err_valid(wb_err_valid),
      .wb_err_addr(wb_err_addr),
      .status(status),
      .maint_wb_pending(maint_wb_pending),
      .delta_valid(stat_delta_valid),
      .lines_delta(stat_lines_delta),
      .segs_delta(stat_segs_delta),
      .compaction_done(compaction_done),
      .compaction_stall(compaction_stall)
  );

endmodule
