// Downstream AXI4 master for 2-beat fills and write-backs.
module coo_axi_master
  import coo_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           coo_dn_rd_if.master                  rd,
           coo_dn_wr_if.master                  wr,
    output logic               [    M_ID_W-1:0] m_axi_awid,
    output logic               [    ADDR_W-1:0] m_axi_awaddr,
    output logic               [           7:0] m_axi_awlen,
    output logic               [           2:0] m_axi_awsize,
    output logic               [           1:0] m_axi_awburst,
    output logic                                m_axi_awlock,
    output logic               [           3:0] m_axi_awcache,
    output logic               [           2:0] m_axi_awprot,
    output logic                                m_axi_awvalid,
    input  logic                                m_axi_awready,
    output logic               [AXI_DATA_W-1:0] m_axi_wdata,
    output logic               [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                                m_axi_wlast,
    output logic                                m_axi_wvalid,
    input  logic                                m_axi_wready,
    input  logic               [    M_ID_W-1:0] m_axi_bid,
    input  logic               [           1:0] m_axi_bresp,
    input  logic                                m_axi_bvalid,
    output logic                                m_axi_bready,
    output logic               [    M_ID_W-1:0] m_axi_arid,
    output logic               [    ADDR_W-1:0] m_axi_araddr,
    output logic               [           7:0] m_axi_arlen,
    output logic               [           2:0] m_axi_arsize,
    output logic               [           1:0] m_axi_arburst,
    output logic                                m_axi_arlock,
    output logic               [           3:0] m_axi_arcache,
    output logic               [           2:0] m_axi_arprot,
    output logic                                m_axi_arvalid,
    input  logic                                m_axi_arready,
    input  logic               [    M_ID_W-1:0] m_axi_rid,
    input  logic               [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic               [           1:0] m_axi_rresp,
    input  logic                                m_axi_rlast,
    input  logic                                m_axi_rvalid,
    output logic                                m_axi_rready
);

  localparam logic [7:0] LINE_LEN = 8'(LINE_BYTES / AXI_STRB_W - 1);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(AXI_STRB_W));

  // FIXED ATTRIBUTES
  assign m_axi_arlen   = LINE_LEN;
  assign m_axi_arsize  = BEAT_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot  = '0;
  assign m_axi_awlen   = LINE_LEN;
  assign m_axi_awsize  = BEAT_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = '0;
  assign m_axi_awprot  = '0;
  assign m_axi_wstrb   = '1;
  assign m_axi_rready  = 1'b1;
  assign m_axi_bready  = 1'b1;

  // READ ADDRESS
  assign rd.ar_ready   = !m_axi_arvalid || m_axi_arready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
    end else if (rd.ar_ready) begin
      m_axi_arvalid <= rd.ar_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rd.ar_valid && rd.ar_ready) begin
      m_axi_arid   <= rd.ar_id;
      m_axi_araddr <= {rd.ar_addr, OFFSET_W'(0)};
    end
  end

  // READ DATA
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd.r_valid <= 1'b0;
    end else begin
      rd.r_valid <= m_axi_rvalid;
    end
  end

  always_ff @(posedge clk) begin
    rd.r_id   <= m_axi_rid;
    rd.r_data <= m_axi_rdata;
    rd.r_resp <= m_axi_rresp;
    rd.r_last <= m_axi_rlast;
  end

  // WRITE ADDRESS AND DATA
  // A line is taken only when both its AW and its first W beat can be loaded. The W port is
  // loaded a beat at a time from the line, so no select sits between the registers and the pins.
  logic                  aw_free;
  logic                  w_free;
  logic                  take;
  logic                  w_fire;
  logic [AXI_DATA_W-1:0] w_upper_q;  // second beat of the line

  assign aw_free      = !m_axi_awvalid || m_axi_awready;
  assign w_free       = !m_axi_wvalid || (m_axi_wready && m_axi_wlast);
  assign wr.req_ready = aw_free && w_free;
  assign take         = wr.req_valid && wr.req_ready;
  assign w_fire       = m_axi_wvalid && m_axi_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_wvalid  <= 1'b0;
      m_axi_wlast   <= 1'b0;
    end else begin
      if (take) m_axi_awvalid <= 1'b1;
      else if (m_axi_awready) m_axi_awvalid <= 1'b0;

      if (take) begin
        m_axi_wvalid <= 1'b1;
        m_axi_wlast  <= 1'b0;
      end else if (w_fire) begin
        m_axi_wvalid <= !m_axi_wlast;
        m_axi_wlast  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      m_axi_awid   <= wr.req_id;
      m_axi_awaddr <= {wr.req_addr, OFFSET_W'(0)};
      m_axi_wdata  <= wr.req_data[AXI_DATA_W-1:0];
      w_upper_q    <= wr.req_data[LINE_W-1:AXI_DATA_W];
    end else if (w_fire && !m_axi_wlast) begin
      m_axi_wdata <= w_upper_q;
    end
  end

  // WRITE RESPONSE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr.b_valid <= 1'b0;
    end else begin
      wr.b_valid <= m_axi_bvalid;
    end
  end

  always_ff @(posedge clk) begin
    wr.b_id   <= m_axi_bid;
    wr.b_resp <= m_axi_bresp;
  end

endmodule
