// Downstream AXI master with its unit interfaces as flat ports, for layout on its own.
module coo_axi_master_flat
  import coo_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        rd_ar_valid,
    output logic                        rd_ar_ready,
    input  logic       [    M_ID_W-1:0] rd_ar_id,
    input  line_addr_t                  rd_ar_addr,
    output logic                        rd_r_valid,
    output logic       [    M_ID_W-1:0] rd_r_id,
    output logic       [AXI_DATA_W-1:0] rd_r_data,
    output logic       [           1:0] rd_r_resp,
    output logic                        rd_r_last,
    input  logic                        wr_req_valid,
    output logic                        wr_req_ready,
    input  logic       [    M_ID_W-1:0] wr_req_id,
    input  line_addr_t                  wr_req_addr,
    input  line_t                       wr_req_data,
    output logic                        wr_b_valid,
    output logic       [    M_ID_W-1:0] wr_b_id,
    output logic       [           1:0] wr_b_resp,
    output logic       [    M_ID_W-1:0] m_axi_awid,
    output logic       [    ADDR_W-1:0] m_axi_awaddr,
    output logic       [           7:0] m_axi_awlen,
    output logic       [           2:0] m_axi_awsize,
    output logic       [           1:0] m_axi_awburst,
    output logic                        m_axi_awlock,
    output logic       [           3:0] m_axi_awcache,
    output logic       [           2:0] m_axi_awprot,
    output logic                        m_axi_awvalid,
    input  logic                        m_axi_awready,
    output logic       [AXI_DATA_W-1:0] m_axi_wdata,
    output logic       [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                        m_axi_wlast,
    output logic                        m_axi_wvalid,
    input  logic                        m_axi_wready,
    input  logic       [    M_ID_W-1:0] m_axi_bid,
    input  logic       [           1:0] m_axi_bresp,
    input  logic                        m_axi_bvalid,
    output logic                        m_axi_bready,
    output logic       [    M_ID_W-1:0] m_axi_arid,
    output logic       [    ADDR_W-1:0] m_axi_araddr,
    output logic       [           7:0] m_axi_arlen,
    output logic       [           2:0] m_axi_arsize,
    output logic       [           1:0] m_axi_arburst,
    output logic                        m_axi_arlock,
    output logic       [           3:0] m_axi_arcache,
    output logic       [           2:0] m_axi_arprot,
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    input  logic       [    M_ID_W-1:0] m_axi_rid,
    input  logic       [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic       [           1:0] m_axi_rresp,
    input  logic                        m_axi_rlast,
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready
);

  // UNIT INTERFACES
  coo_dn_rd_if rd ();
  coo_dn_wr_if wr ();

  assign rd.ar_valid = rd_ar_valid;
  assign rd_ar_ready = rd.ar_ready;
  assign rd.ar_id = rd_ar_id;
  assign rd.ar_addr = rd_ar_addr;
  assign rd_r_valid = rd.r_valid;
  assign rd_r_id = rd.r_id;
  assign rd_r_data = rd.r_data;
  assign rd_r_resp = rd.r_resp;
  assign rd_r_last = rd.r_last;

  assign wr.req_valid = wr_req_valid;
  assign wr_req_ready = wr.req_ready;
  assign wr.req_id = wr_req_id;
  assign wr.req_addr = wr_req_addr;
  assign wr.req_data = wr_req_data;
  assign wr_b_valid = wr.b_valid;
  assign wr_b_id = wr.b_id;
  assign wr_b_resp = wr.b_resp;

  // UNIT
  coo_axi_master u_axi_master (
      .clk(clk),
      .rst_n(rst_n),
      .rd(rd),
      .wr(wr),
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
