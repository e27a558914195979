// Handshake rules of the downstream AXI4 master port.
module coo_axi_master_chk
  import coo_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [    M_ID_W-1:0] m_axi_awid,
    input logic [    ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic [           2:0] m_axi_awsize,
    input logic [           1:0] m_axi_awburst,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bready,
    input logic [    M_ID_W-1:0] m_axi_arid,
    input logic [    ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic [           2:0] m_axi_arsize,
    input logic [           1:0] m_axi_arburst,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic                  m_axi_rready
);

  localparam logic [2:0] BeatSize = 3'($clog2(AXI_STRB_W));

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic aw_fire;
  logic w_fire;
  logic w_second_q;
  int   lines_ahead_q;  // AW handshakes minus completed W bursts

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_second_q    <= 1'b0;
      lines_ahead_q <= 0;
    end else begin
      if (w_fire) w_second_q <= !m_axi_wlast;
      lines_ahead_q <= lines_ahead_q + int'(aw_fire) - int'(w_fire && m_axi_wlast);
    end
  end

  // STABLE UNTIL ACCEPTED
  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
  ))
  else $error("AW dropped or changed before AWREADY");

  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("W dropped or changed before WREADY");

  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
  ))
  else $error("AR dropped or changed before ARREADY");

  // ALWAYS ACCEPTED
  a_rready :
  assert property (m_axi_rready)
  else $error("RREADY low");

  a_bready :
  assert property (m_axi_bready)
  else $error("BREADY low");

  // LINE BURSTS
  a_aw_line :
  assert property (m_axi_awvalid |-> m_axi_awlen == 8'd1 && m_axi_awsize == BeatSize &&
      m_axi_awburst == AXI_BURST_INCR &&
      m_axi_awaddr[OFFSET_W-1:0] == '0)
  else $error("AW is not a 2-beat line burst");

  a_ar_line :
  assert property (m_axi_arvalid |-> m_axi_arlen == 8'd1 && m_axi_arsize == BeatSize &&
      m_axi_arburst == AXI_BURST_INCR &&
      m_axi_araddr[OFFSET_W-1:0] == '0)
  else $error("AR is not a 2-beat line burst");

  a_wlast :
  assert property (m_axi_wvalid |-> m_axi_wlast == w_second_q)
  else $error("WLAST not on the second beat");

  a_w_back_to_back :
  assert property (w_fire && !m_axi_wlast |=> m_axi_wvalid && m_axi_wlast)
  else $error("second W beat of a line not offered in the cycle after the first");

  a_wstrb :
  assert property (m_axi_wvalid |-> &m_axi_wstrb)
  else $error("write-back beat with strobes clear");

  a_one_line_ahead :
  assert property (lines_ahead_q >= -1 && lines_ahead_q <= 1)
  else $error("AW and W bursts %0d lines apart", lines_ahead_q);

endmodule

bind coo_axi_master coo_axi_master_chk u_axi_master_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rready (m_axi_rready)
);
