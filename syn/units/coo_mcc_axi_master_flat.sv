// Controller downstream AXI master with its unit interfaces as flat ports, for layout on its own.
module coo_mcc_axi_master_flat
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    output logic      [MCC_M_ID_W-1:0] m_axi_awid,
    output logic      [MEM_ADDR_W-1:0] m_axi_awaddr,
    output logic      [           7:0] m_axi_awlen,
    output logic      [           2:0] m_axi_awsize,
    output logic      [           1:0] m_axi_awburst,
    output logic                       m_axi_awlock,
    output logic      [           3:0] m_axi_awcache,
    output logic      [           2:0] m_axi_awprot,
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output logic      [AXI_DATA_W-1:0] m_axi_wdata,
    output logic      [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    input  logic      [MCC_M_ID_W-1:0] m_axi_bid,
    input  logic      [           1:0] m_axi_bresp,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,
    output logic      [MCC_M_ID_W-1:0] m_axi_arid,
    output logic      [MEM_ADDR_W-1:0] m_axi_araddr,
    output logic      [           7:0] m_axi_arlen,
    output logic      [           2:0] m_axi_arsize,
    output logic      [           1:0] m_axi_arburst,
    output logic                       m_axi_arlock,
    output logic      [           3:0] m_axi_arcache,
    output logic      [           2:0] m_axi_arprot,
    output logic                       m_axi_arvalid,
    input  logic                       m_axi_arready,
    input  logic      [MCC_M_ID_W-1:0] m_axi_rid,
    input  logic      [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic      [           1:0] m_axi_rresp,
    input  logic                       m_axi_rlast,
    input  logic                       m_axi_rvalid,
    output logic                       m_axi_rready,
    input  logic                       data_dn_ar_valid,
    output logic                       data_dn_ar_ready,
    input  logic      [   DN_ID_W-1:0] data_dn_ar_id,
    input  mem_addr_t                  data_dn_ar_addr,
    input  logic      [  DN_LEN_W-1:0] data_dn_ar_len,
    output logic                       data_dn_r_valid,
    output logic      [   DN_ID_W-1:0] data_dn_r_id,
    output logic      [AXI_DATA_W-1:0] data_dn_r_data,
    output logic      [           1:0] data_dn_r_resp,
    output logic                       data_dn_r_last,
    input  logic                       data_dn_aw_valid,
    output logic                       data_dn_aw_ready,
    input  logic      [   DN_ID_W-1:0] data_dn_aw_id,
    input  mem_addr_t                  data_dn_aw_addr,
    input  logic      [  DN_LEN_W-1:0] data_dn_aw_len,
    input  logic                       data_dn_w_valid,
    output logic                       data_dn_w_ready,
    input  logic      [AXI_DATA_W-1:0] data_dn_w_data,
    input  logic      [AXI_STRB_W-1:0] data_dn_w_strb,
    input  logic                       data_dn_w_last,
    output logic                       data_dn_b_valid,
    output logic      [   DN_ID_W-1:0] data_dn_b_id,
    output logic      [           1:0] data_dn_b_resp,
    input  logic                       meta_dn_ar_valid,
    output logic                       meta_dn_ar_ready,
    input  logic      [   DN_ID_W-1:0] meta_dn_ar_id,
    input  mem_addr_t                  meta_dn_ar_addr,
    input  logic      [  DN_LEN_W-1:0] meta_dn_ar_len,
    output logic                       meta_dn_r_valid,
    output logic      [   DN_ID_W-1:0] meta_dn_r_id,
    output logic      [AXI_DATA_W-1:0] meta_dn_r_data,
    output logic      [           1:0] meta_dn_r_resp,
    output logic                       meta_dn_r_last,
    input  logic                       meta_dn_aw_valid,
    output logic                       meta_dn_aw_ready,
    input  logic      [   DN_ID_W-1:0] meta_dn_aw_id,
    input  mem_addr_t                  meta_dn_aw_addr,
    input  logic      [  DN_LEN_W-1:0] meta_dn_aw_len,
    input  logic                       meta_dn_w_valid,
    output logic                       meta_dn_w_ready,
    input  logic      [AXI_DATA_W-1:0] meta_dn_w_data,
    input  logic      [AXI_STRB_W-1:0] meta_dn_w_strb,
    input  logic                       meta_dn_w_last,
    output logic                       meta_dn_b_valid,
    output logic      [   DN_ID_W-1:0] meta_dn_b_id,
    output logic      [           1:0] meta_dn_b_resp,
    input  logic                       pool_dn_ar_valid,
    output logic                       pool_dn_ar_ready,
    input  logic      [   DN_ID_W-1:0] pool_dn_ar_id,
    input  mem_addr_t                  pool_dn_ar_addr,
    input  logic      [  DN_LEN_W-1:0] pool_dn_ar_len,
    output logic                       pool_dn_r_valid,
    output logic      [   DN_ID_W-1:0] pool_dn_r_id,
    output logic      [AXI_DATA_W-1:0] pool_dn_r_data,
    output logic      [           1:0] pool_dn_r_resp,
    output logic                       pool_dn_r_last,
    input  logic                       pool_dn_aw_valid,
    output logic                       pool_dn_aw_ready,
    input  logic      [   DN_ID_W-1:0] pool_dn_aw_id,
    input  mem_addr_t                  pool_dn_aw_addr,
    input  logic      [  DN_LEN_W-1:0] pool_dn_aw_len,
    input  logic                       pool_dn_w_valid,
    output logic                       pool_dn_w_ready,
    input  logic      [AXI_DATA_W-1:0] pool_dn_w_data,
    input  logic      [AXI_STRB_W-1:0] pool_dn_w_strb,
    input  logic                       pool_dn_w_last,
    output logic                       pool_dn_b_valid,
    output logic      [   DN_ID_W-1:0] pool_dn_b_id,
    output logic      [           1:0] pool_dn_b_resp
);

  // UNIT INTERFACES
  coo_mcc_dn_if data_dn ();
  coo_mcc_dn_if meta_dn ();
  coo_mcc_dn_if pool_dn ();

  assign data_dn.ar_valid = data_dn_ar_valid;
  assign data_dn_ar_ready = data_dn.ar_ready;
  assign data_dn.ar_id = data_dn_ar_id;
  assign data_dn.ar_addr = data_dn_ar_addr;
  assign data_dn.ar_len = data_dn_ar_len;
  assign data_dn_r_valid = data_dn.r_valid;
  assign data_dn_r_id = data_dn.r_id;
  assign data_dn_r_data = data_dn.r_data;
  assign data_dn_r_resp = data_dn.r_resp;
  assign data_dn_r_last = data_dn.r_last;
  assign data_dn.aw_valid = data_dn_aw_valid;
  assign data_dn_aw_ready = data_dn.aw_ready;
  assign data_dn.aw_id = data_dn_aw_id;
  assign data_dn.aw_addr = data_dn_aw_addr;
  assign data_dn.aw_len = data_dn_aw_len;
  assign data_dn.w_valid = data_dn_w_valid;
  assign data_dn_w_ready = data_dn.w_ready;
  assign data_dn.w_data = data_dn_w_data;
  assign data_dn.w_strb = data_dn_w_strb;
  assign data_dn.w_last = data_dn_w_last;
  assign data_dn_b_valid = data_dn.b_valid;
  assign data_dn_b_id = data_dn.b_id;
  assign data_dn_b_resp = data_dn.b_resp;

  assign meta_dn.ar_valid = meta_dn_ar_valid;
  assign meta_dn_ar_ready = meta_dn.ar_ready;
  assign meta_dn.ar_id = meta_dn_ar_id;
  assign meta_dn.ar_addr = meta_dn_ar_addr;
  assign meta_dn.ar_len = meta_dn_ar_len;
  assign meta_dn_r_valid = meta_dn.r_valid;
  assign meta_dn_r_id = meta_dn.r_id;
  assign meta_dn_r_data = meta_dn.r_data;
  assign meta_dn_r_resp = meta_dn.r_resp;
  assign meta_dn_r_last = meta_dn.r_last;
  assign meta_dn.aw_valid = meta_dn_aw_valid;
  assign meta_dn_aw_ready = meta_dn.aw_ready;
  assign meta_dn.aw_id = meta_dn_aw_id;
  assign meta_dn.aw_addr = meta_dn_aw_addr;
  assign meta_dn.aw_len = meta_dn_aw_len;
  assign meta_dn.w_valid = meta_dn_w_valid;
  assign meta_dn_w_ready = meta_dn.w_ready;
  assign meta_dn.w_data = meta_dn_w_data;
  assign meta_dn.w_strb = meta_dn_w_strb;
  assign meta_dn.w_last = meta_dn_w_last;
  assign meta_dn_b_valid = meta_dn.b_valid;
  assign meta_dn_b_id = meta_dn.b_id;
  assign meta_dn_b_resp = meta_dn.b_resp;

  assign pool_dn.ar_valid = pool_dn_ar_valid;
  assign pool_dn_ar_ready = pool_dn.ar_ready;
  assign pool_dn.ar_id = pool_dn_ar_id;
  assign pool_dn.ar_addr = pool_dn_ar_addr;
  assign pool_dn.ar_len = pool_dn_ar_len;
  assign pool_dn_r_valid = pool_dn.r_valid;
  assign pool_dn_r_id = pool_dn.r_id;
  assign pool_dn_r_data = pool_dn.r_data;
  assign pool_dn_r_resp = pool_dn.r_resp;
  assign pool_dn_r_last = pool_dn.r_last;
  assign pool_dn.aw_valid = pool_dn_aw_valid;
  assign pool_dn_aw_ready = pool_dn.aw_ready;
  assign pool_dn.aw_id = pool_dn_aw_id;
  assign pool_dn.aw_addr = pool_dn_aw_addr;
  assign pool_dn.aw_len = pool_dn_aw_len;
  assign pool_dn.w_valid = pool_dn_w_valid;
  assign pool_dn_w_ready = pool_dn.w_ready;
  assign pool_dn.w_data = pool_dn_w_data;
  assign pool_dn.w_strb = pool_dn_w_strb;
  assign pool_dn.w_last = pool_dn_w_last;
  assign pool_dn_b_valid = pool_dn.b_valid;
  assign pool_dn_b_id = pool_dn.b_id;
  assign pool_dn_b_resp = pool_dn.b_resp;

  // UNIT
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

endmodule
