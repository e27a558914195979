// AXI4 rules of the controller's downstream port and the routing of its three clients.
module coo_mcc_axi_master_chk
  import coo_pkg::*;
  import coo_mcc_pkg::*;
#(
    parameter int unsigned W_ORDER_DEPTH = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic [             MCC_M_ID_W-1:0] m_axi_awid,
    input logic [             MEM_ADDR_W-1:0] m_axi_awaddr,
    input logic [                        7:0] m_axi_awlen,
    input logic [                        2:0] m_axi_awsize,
    input logic [                        1:0] m_axi_awburst,
    input logic                               m_axi_awlock,
    input logic [                        3:0] m_axi_awcache,
    input logic [                        2:0] m_axi_awprot,
    input logic                               m_axi_awvalid,
    input logic                               m_axi_awready,
    input logic [             AXI_DATA_W-1:0] m_axi_wdata,
    input logic [             AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                               m_axi_wlast,
    input logic                               m_axi_wvalid,
    input logic                               m_axi_wready,
    input logic [             MCC_M_ID_W-1:0] m_axi_bid,
    input logic                               m_axi_bvalid,
    input logic                               m_axi_bready,
    input logic [             MCC_M_ID_W-1:0] m_axi_arid,
    input logic [             MEM_ADDR_W-1:0] m_axi_araddr,
    input logic [                        7:0] m_axi_arlen,
    input logic [                        2:0] m_axi_arsize,
    input logic [                        1:0] m_axi_arburst,
    input logic                               m_axi_arlock,
    input logic [                        3:0] m_axi_arcache,
    input logic [                        2:0] m_axi_arprot,
    input logic                               m_axi_arvalid,
    input logic                               m_axi_arready,
    input logic [             MCC_M_ID_W-1:0] m_axi_rid,
    input logic                               m_axi_rlast,
    input logic                               m_axi_rvalid,
    input logic                               m_axi_rready,
    input logic [                        2:0] client_w_take,  // one-hot, a client's W beat is taken
    input logic [                        2:0] client_w_last,
    input logic                               burst_end,
    input logic [$clog2(W_ORDER_DEPTH+1)-1:0] order_count
);

  localparam logic [2:0] BeatSize = 3'($clog2(AXI_STRB_W));
  localparam int unsigned Clients = 3;
  localparam int unsigned Pending = 16;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic aw_fire;
  logic w_fire;
  logic ar_fire;

  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire  = m_axi_wvalid && m_axi_wready;
  assign ar_fire = m_axi_arvalid && m_axi_arready;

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

  // BURST SHAPE
  a_aw_shape :
  assert property (m_axi_awvalid |-> m_axi_awlen <= 8'd2 && m_axi_awsize == BeatSize &&
      m_axi_awburst == AXI_BURST_INCR && m_axi_awaddr[4:0] == '0 && !m_axi_awlock &&
      m_axi_awcache == '0 && m_axi_awprot == '0)
  else $error("AW burst of %0d beats at %h", m_axi_awlen + 1, m_axi_awaddr);

  a_ar_shape :
  assert property (m_axi_arvalid |-> m_axi_arlen <= 8'd2 && m_axi_arsize == BeatSize &&
      m_axi_arburst == AXI_BURST_INCR && m_axi_araddr[4:0] == '0 && !m_axi_arlock &&
      m_axi_arcache == '0 && m_axi_arprot == '0)
  else $error("AR burst of %0d beats at %h", m_axi_arlen + 1, m_axi_araddr);

  a_no_4k_cross :
  assert property ((!m_axi_arvalid || int'(m_axi_araddr[11:5]) + int'(m_axi_arlen) < 128) &&
      (!m_axi_awvalid || int'(m_axi_awaddr[11:5]) + int'(m_axi_awlen) < 128))
  else $error("burst crosses a 4 KiB boundary");

  a_client_ids :
  assert property ((!m_axi_arvalid || m_axi_arid[5:4] != 2'd3) && (!m_axi_awvalid || m_axi_awid[5:4] != 2'd3))
  else $error("request with an unknown client field");

  // ALWAYS ACCEPTED
  a_rready :
  assert property (m_axi_rready)
  else $error("RREADY low");

  a_bready :
  assert property (m_axi_bready)
  else $error("BREADY low");

  // W ORDER AND BEAT COUNTS
  // The k-th W burst on the port must have the length of the k-th AW, whichever comes first.
  logic [7:0] aw_lens                                          [Pending];
  logic [7:0] w_lens                                           [Pending];
  logic [3:0] aw_count;
  logic [3:0] w_count;
  logic [7:0] w_beats;
  int         ahead;  // AW handshakes minus completed W bursts

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_count  <= '0;
      w_beats  <= '0;
      ahead    <= 0;
    end else begin
      if (aw_fire) begin
        aw_lens[aw_count] <= m_axi_awlen;
        aw_count <= aw_count + 1'b1;
      end
      if (w_fire) begin
        w_beats <= m_axi_wlast ? '0 : w_beats + 1'b1;
        if (m_axi_wlast) begin
          w_lens[w_count] <= w_beats;
          w_count <= w_count + 1'b1;
        end
      end
      ahead <= ahead + int'(aw_fire) - int'(w_fire && m_axi_wlast);
    end
  end

  a_w_len_after_aw :
  assert property (w_fire && m_axi_wlast && ahead > 0 |-> w_beats == aw_lens[w_count])
  else $error("W burst of %0d beats for an AW of %0d", w_beats + 1, aw_lens[w_count] + 1);

  a_aw_len_after_w :
  assert property (aw_fire && ahead < 0 |-> m_axi_awlen == w_lens[aw_count])
  else $error("AW of %0d beats for a W burst of %0d", m_axi_awlen + 1, w_lens[aw_count] + 1);

  a_w_burst_bound :
  assert property (m_axi_wvalid |-> w_beats <= 8'd2)
  else $error("W burst longer than 3 beats");

  a_ahead :
  assert property (ahead >= -1 && ahead <= int'(W_ORDER_DEPTH) + 1)
  else $error("AW and W bursts %0d apart", ahead);

  a_order_bound :
  assert property (int'(order_count) <= W_ORDER_DEPTH)
  else $error("W order queue overflow");

  a_client_w_last :
  assert property (|client_w_take |-> (client_w_last & client_w_take) == (burst_end ? client_w_take : '0))
  else $error("client w_last disagrees with its AW length");

  a_one_w_client :
  assert property ($onehot0(client_w_take))
  else $error("two clients' W beats taken at once");

  // RESPONSE ROUTING
  // Per client, responses never outnumber requests.
  int reads_open [Clients];
  int writes_open[Clients];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Clients; c++) begin
        reads_open[c]  <= 0;
        writes_open[c] <= 0;
      end
    end else begin
      for (int c = 0; c < Clients; c++) begin
        reads_open[c] <= reads_open[c] + int'(ar_fire && int'(m_axi_arid[5:4]) == c) -
            int'(m_axi_rvalid && m_axi_rlast && int'(m_axi_rid[5:4]) == c);
        writes_open[c] <= writes_open[c] + int'(aw_fire && int'(m_axi_awid[5:4]) == c) -
            int'(m_axi_bvalid && int'(m_axi_bid[5:4]) == c);
      end
    end
  end

  a_r_routed :
  assert property (m_axi_rvalid |-> m_axi_rid[5:4] != 2'd3 && reads_open[m_axi_rid[5:4]] > 0)
  else $error("read data with ID %h and no open read of its client", m_axi_rid);

  a_b_routed :
  assert property (m_axi_bvalid |-> m_axi_bid[5:4] != 2'd3 && writes_open[m_axi_bid[5:4]] > 0)
  else $error("write response with ID %h and no open write of its client", m_axi_bid);

endmodule

bind coo_mcc_axi_master coo_mcc_axi_master_chk #(
    .W_ORDER_DEPTH(W_ORDER_DEPTH)
) u_axi_master_chk (
    .clk(clk),
    .rst_n(rst_n),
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
    .m_axi_rlast(m_axi_rlast),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rready(m_axi_rready),
    .client_w_take({
      pool_dn.w_valid && pool_dn.w_ready,
      meta_dn.w_valid && meta_dn.w_ready,
      data_dn.w_valid && data_dn.w_ready
    }),
    .client_w_last({pool_dn.w_last, meta_dn.w_last, data_dn.w_last}),
    .burst_end(w_burst_end),
    .order_count(order_count)
);
