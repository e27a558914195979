// Flat-port wrapper of the data path and the downstream AXI master.
module tb_mcc_datapath
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // metadata pipeline commands
    input  logic                   dp_cmd_valid,
    input  logic [            1:0] dp_cmd_dst,
    input  logic [  REQ_IDX_W-1:0] dp_cmd_tag,
    input  logic [     PAGE_W-1:0] dp_cmd_page,
    input  logic [ MEM_ADDR_W-1:0] dp_cmd_addr,
    input  logic [     SIZE_W-1:0] dp_cmd_size,
    input  logic [     LINE_W-1:0] dp_cmd_payload,
    output logic                   dp_cmd_space,
    // repack engine
    input  logic                   rp_cmd_valid,
    output logic                   rp_cmd_ready,
    input  logic                   rp_cmd_write,
    input  logic [PAGE_LINE_W-1:0] rp_cmd_line,
    input  logic [ MEM_ADDR_W-1:0] rp_cmd_addr,
    input  logic [     SIZE_W-1:0] rp_cmd_size,
    input  logic [     LINE_W-1:0] rp_cmd_payload,
    output logic                   rp_gather_valid,
    output logic [PAGE_LINE_W-1:0] rp_gather_line,
    output logic [     LINE_W-1:0] rp_gather_payload,
    output logic [            1:0] rp_gather_resp,
    output logic                   rp_wdone_valid,
    output logic [PAGE_LINE_W-1:0] rp_wdone_line,
    output logic [            1:0] rp_wdone_resp,
    input  logic [     PAGE_W-1:0] rp_drain_page,
    output logic                   rp_drain_busy,
    // completions
    output logic                   rd_ret_valid,
    output logic [     LINE_W-1:0] rd_ret_data,
    output logic [     SIZE_W-1:0] rd_ret_size,
    output logic [            1:0] rd_ret_dst,
    output logic [   TAG_ID_W-1:0] rd_ret_dst_idx,
    output logic                   rd_err_valid,
    output logic [  REQ_IDX_W-1:0] rd_err_tag,
    output logic [            1:0] rd_err_resp,
    output logic                   wr_done_valid,
    output logic [  REQ_IDX_W-1:0] wr_done_tag,
    output logic [            1:0] wr_done_resp,
    output logic                   err_valid,
    output logic [            3:0] err_code,
    output logic [ MEM_ADDR_W-1:0] err_addr,
    output logic                   count_any,
    // metadata and free-list clients
    input  logic                   meta_ar_valid,
    output logic                   meta_ar_ready,
    input  logic [    DN_ID_W-1:0] meta_ar_id,
    input  logic [ MEM_ADDR_W-1:0] meta_ar_addr,
    input  logic [   DN_LEN_W-1:0] meta_ar_len,
    output logic                   meta_r_valid,
    output logic [    DN_ID_W-1:0] meta_r_id,
    output logic [ AXI_DATA_W-1:0] meta_r_data,
    output logic [            1:0] meta_r_resp,
    output logic                   meta_r_last,
    input  logic                   meta_aw_valid,
    output logic                   meta_aw_ready,
    input  logic [    DN_ID_W-1:0] meta_aw_id,
    input  logic [ MEM_ADDR_W-1:0] meta_aw_addr,
    input  logic [   DN_LEN_W-1:0] meta_aw_len,
    input  logic                   meta_w_valid,
    output logic                   meta_w_ready,
    input  logic [ AXI_DATA_W-1:0] meta_w_data,
    input  logic [ AXI_STRB_W-1:0] meta_w_strb,
    input  logic                   meta_w_last,
    output logic                   meta_b_valid,
    output logic [    DN_ID_W-1:0] meta_b_id,
    output logic [            1:0] meta_b_resp,
    input  logic                   pool_ar_valid,
    output logic                   pool_ar_ready,
    input  logic [    DN_ID_W-1:0] pool_ar_id,
    input  logic [ MEM_ADDR_W-1:0] pool_ar_addr,
    input  logic [   DN_LEN_W-1:0] pool_ar_len,
    output logic                   pool_r_valid,
    output logic [    DN_ID_W-1:0] pool_r_id,
    output logic [ AXI_DATA_W-1:0] pool_r_data,
    output logic [            1:0] pool_r_resp,
    output logic                   pool_r_last,
    input  logic                   pool_aw_valid,
    output logic                   pool_aw_ready,
    input  logic [    DN_ID_W-1:0] pool_aw_id,
    input  logic [ MEM_ADDR_W-1:0] pool_aw_addr,
    input  logic [   DN_LEN_W-1:0] pool_aw_len,
    input  logic                   pool_w_valid,
    output logic                   pool_w_ready,
    input  logic [ AXI_DATA_W-1:0] pool_w_data,
    input  logic [ AXI_STRB_W-1:0] pool_w_strb,
    input  logic                   pool_w_last,
    output logic                   pool_b_valid,
    output logic [    DN_ID_W-1:0] pool_b_id,
    output logic [            1:0] pool_b_resp,
    // downstream port
    output logic [ MCC_M_ID_W-1:0] m_axi_awid,
    output logic [ MEM_ADDR_W-1:0] m_axi_awaddr,
    output logic [            7:0] m_axi_awlen,
    output logic [            2:0] m_axi_awsize,
    output logic [            1:0] m_axi_awburst,
    output logic                   m_axi_awlock,
    output logic [            3:0] m_axi_awcache,
    output logic [            2:0] m_axi_awprot,
    output logic                   m_axi_awvalid,
    input  logic                   m_axi_awready,
    output logic [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                   m_axi_wlast,
    output logic                   m_axi_wvalid,
    input  logic                   m_axi_wready,
    input  logic [ MCC_M_ID_W-1:0] m_axi_bid,
    input  logic [            1:0] m_axi_bresp,
    input  logic                   m_axi_bvalid,
    output logic                   m_axi_bready,
    output logic [ MCC_M_ID_W-1:0] m_axi_arid,
    output logic [ MEM_ADDR_W-1:0] m_axi_araddr,
    output logic [            7:0] m_axi_arlen,
    output logic [            2:0] m_axi_arsize,
    output logic [            1:0] m_axi_arburst,
    output logic                   m_axi_arlock,
    output logic [            3:0] m_axi_arcache,
    output logic [            2:0] m_axi_arprot,
    output logic                   m_axi_arvalid,
    input  logic                   m_axi_arready,
    input  logic [ MCC_M_ID_W-1:0] m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [            1:0] m_axi_rresp,
    input  logic                   m_axi_rlast,
    input  logic                   m_axi_rvalid,
    output logic                   m_axi_rready
);

  coo_mcc_dp_cmd_if dp_cmd ();
  coo_mcc_rp_dp_if rp_dp ();
  coo_rdret_if rd_ret ();
  coo_mcc_done_if rd_err ();
  coo_mcc_done_if wr_done ();
  coo_mcc_dn_if data_dn ();
  coo_mcc_dn_if meta_dn ();
  coo_mcc_dn_if pool_dn ();
  coo_mcc_event_if data_event ();

  // PIPELINE COMMANDS
  assign dp_cmd.valid       = dp_cmd_valid;
  assign dp_cmd.cmd.dst     = dp_dst_t'(dp_cmd_dst);
  assign dp_cmd.cmd.tag     = dp_cmd_tag;
  assign dp_cmd.cmd.page    = dp_cmd_page;
  assign dp_cmd.cmd.addr    = dp_cmd_addr;
  assign dp_cmd.cmd.size    = dp_cmd_size;
  assign dp_cmd.cmd.payload = dp_cmd_payload;
  assign dp_cmd_space       = dp_cmd.space;

  // REPACK ENGINE
  assign rp_dp.cmd_valid    = rp_cmd_valid;
  assign rp_cmd_ready       = rp_dp.cmd_ready;
  assign rp_dp.cmd.write    = rp_cmd_write;
  assign rp_dp.cmd.line     = rp_cmd_line;
  assign rp_dp.cmd.addr     = rp_cmd_addr;
  assign rp_dp.cmd.size     = rp_cmd_size;
  assign rp_dp.cmd.payload  = rp_cmd_payload;
  assign rp_gather_valid    = rp_dp.gather_valid;
  assign rp_gather_line     = rp_dp.gather.line;
  assign rp_gather_payload  = rp_dp.gather.payload;
  assign rp_gather_resp     = rp_dp.gather.resp;
  assign rp_wdone_valid     = rp_dp.wdone_valid;
  assign rp_wdone_line      = rp_dp.wdone_line;
  assign rp_wdone_resp      = rp_dp.wdone_resp;
  assign rp_dp.drain_page   = rp_drain_page;
  assign rp_drain_busy      = rp_dp.drain_busy;

  // COMPLETIONS
  assign rd_ret_valid       = rd_ret.valid;
  assign rd_ret_data        = rd_ret.ret.data;
  assign rd_ret_size        = rd_ret.ret.size;
  assign rd_ret_dst         = rd_ret.ret.dst;
  assign rd_ret_dst_idx     = rd_ret.ret.dst_idx;
  assign rd_err_valid       = rd_err.valid;
  assign rd_err_tag         = rd_err.done.tag;
  assign rd_err_resp        = rd_err.done.resp;
  assign wr_done_valid      = wr_done.valid;
  assign wr_done_tag        = wr_done.done.tag;
  assign wr_done_resp       = wr_done.done.resp;
  assign err_valid          = data_event.err.valid;
  assign err_code           = data_event.err.code;
  assign err_addr           = data_event.err.addr;
  assign count_any          = |data_event.count;

  // OTHER CLIENTS
  assign meta_dn.ar_valid   = meta_ar_valid;
  assign meta_ar_ready      = meta_dn.ar_ready;
  assign meta_dn.ar_id      = meta_ar_id;
  assign meta_dn.ar_addr    = meta_ar_addr;
  assign meta_dn.ar_len     = meta_ar_len;
  assign meta_r_valid       = meta_dn.r_valid;
  assign meta_r_id          = meta_dn.r_id;
  assign meta_r_data        = meta_dn.r_data;
  assign meta_r_resp        = meta_dn.r_resp;
  assign meta_r_last        = meta_dn.r_last;
  assign meta_dn.aw_valid   = meta_aw_valid;
  assign meta_aw_ready      = meta_dn.aw_ready;
  assign meta_dn.aw_id      = meta_aw_id;
  assign meta_dn.aw_addr    = meta_aw_addr;
  assign meta_dn.aw_len     = meta_aw_len;
  assign meta_dn.w_valid    = meta_w_valid;
  assign meta_w_ready       = meta_dn.w_ready;
  assign meta_dn.w_data     = meta_w_data;
  assign meta_dn.w_strb     = meta_w_strb;
  assign meta_dn.w_last     = meta_w_last;
  assign meta_b_valid       = meta_dn.b_valid;
  assign meta_b_id          = meta_dn.b_id;
  assign meta_b_resp        = meta_dn.b_resp;

  assign pool_dn.ar_valid   = pool_ar_valid;
  assign pool_ar_ready      = pool_dn.ar_ready;
  assign pool_dn.ar_id      = pool_ar_id;
  assign pool_dn.ar_addr    = pool_ar_addr;
  assign pool_dn.ar_len     = pool_ar_len;
  assign pool_r_valid       = pool_dn.r_valid;
  assign pool_r_id          = pool_dn.r_id;
  assign pool_r_data        = pool_dn.r_data;
  assign pool_r_resp        = pool_dn.r_resp;
  assign pool_r_last        = pool_dn.r_last;
  assign pool_dn.aw_valid   = pool_aw_valid;
  assign pool_aw_ready      = pool_dn.aw_ready;
  assign pool_dn.aw_id      = pool_aw_id;
  assign pool_dn.aw_addr    = pool_aw_addr;
  assign pool_dn.aw_len     = pool_aw_len;
  assign pool_dn.w_valid    = pool_w_valid;
  assign pool_w_ready       = pool_dn.w_ready;
  assign pool_dn.w_data     = pool_w_data;
  assign pool_dn.w_strb     = pool_w_strb;
  assign pool_dn.w_last     = pool_w_last;
  assign pool_b_valid       = pool_dn.b_valid;
  assign pool_b_id          = pool_dn.b_id;
  assign pool_b_resp        = pool_dn.b_resp;

  // UNITS
  coo_mcc_datapath u_datapath (
      .clk      (clk),
      .rst_n    (rst_n),
      .dp_cmd   (dp_cmd),
      .rp_dp    (rp_dp),
      .rd_ret   (rd_ret),
      .rd_err   (rd_err),
      .wr_done  (wr_done),
      .dn       (data_dn),
      .event_out(data_event)
  );

  coo_mcc_axi_master u_axi_master (
      .clk          (clk),
      .rst_n        (rst_n),
      .data_dn      (data_dn),
      .meta_dn      (meta_dn),
      .pool_dn      (pool_dn),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

endmodule
