// Downstream AXI4 master shared by the data path, the metadata pipeline and the allocator.
module coo_mcc_axi_master
  import coo_pkg::*;
  import coo_mcc_pkg::*;
#(
    parameter int unsigned W_ORDER_DEPTH = 4  // granted AW bursts whose W beats are not all sent
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
           coo_mcc_dn_if.master                  data_dn,
           coo_mcc_dn_if.master                  meta_dn,
           coo_mcc_dn_if.master                  pool_dn,
    output logic                [MCC_M_ID_W-1:0] m_axi_awid,
    output logic                [MEM_ADDR_W-1:0] m_axi_awaddr,
    output logic                [           7:0] m_axi_awlen,
    output logic                [           2:0] m_axi_awsize,
    output logic                [           1:0] m_axi_awburst,
    output logic                                 m_axi_awlock,
    output logic                [           3:0] m_axi_awcache,
    output logic                [           2:0] m_axi_awprot,
    output logic                                 m_axi_awvalid,
    input  logic                                 m_axi_awready,
    output logic                [AXI_DATA_W-1:0] m_axi_wdata,
    output logic                [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                                 m_axi_wlast,
    output logic                                 m_axi_wvalid,
    input  logic                                 m_axi_wready,
    input  logic                [MCC_M_ID_W-1:0] m_axi_bid,
    input  logic                [           1:0] m_axi_bresp,
    input  logic                                 m_axi_bvalid,
    output logic                                 m_axi_bready,
    output logic                [MCC_M_ID_W-1:0] m_axi_arid,
    output logic                [MEM_ADDR_W-1:0] m_axi_araddr,
    output logic                [           7:0] m_axi_arlen,
    output logic                [           2:0] m_axi_arsize,
    output logic                [           1:0] m_axi_arburst,
    output logic                                 m_axi_arlock,
    output logic                [           3:0] m_axi_arcache,
    output logic                [           2:0] m_axi_arprot,
    output logic                                 m_axi_arvalid,
    input  logic                                 m_axi_arready,
    input  logic                [MCC_M_ID_W-1:0] m_axi_rid,
    input  logic                [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic                [           1:0] m_axi_rresp,
    input  logic                                 m_axi_rlast,
    input  logic                                 m_axi_rvalid,
    output logic                                 m_axi_rready
);

  localparam int unsigned CLIENTS = 3;
  localparam int unsigned CLIENT_W = 2;
  localparam int unsigned SLOTS = 2 ** CLIENT_W;  // the unused client code reads as idle
  localparam int unsigned ORDER_W = $clog2(W_ORDER_DEPTH);
  localparam int unsigned ORDER_COUNT_W = $clog2(W_ORDER_DEPTH + 1);
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(AXI_STRB_W));

  typedef logic [CLIENT_W-1:0] client_t;

  // Round robin: the first requester after the last grant, in client order.
  function automatic client_t rr_pick(logic [SLOTS-1:0] request, client_t last);
    client_t pick;
    pick = last;
    for (int step = CLIENTS; step >= 1; step--) begin
      client_t candidate;
      candidate = client_t'((int'(last) + step) % CLIENTS);
      if (request[candidate]) pick = candidate;
    end
    return pick;
  endfunction

  // FIXED ATTRIBUTES
  assign m_axi_arsize  = BEAT_SIZE;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot  = '0;
  assign m_axi_awsize  = BEAT_SIZE;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = '0;
  assign m_axi_awprot  = '0;
  assign m_axi_rready  = 1'b1;
  assign m_axi_bready  = 1'b1;

  // CLIENT REQUESTS
  logic      [SLOTS-1:0]                 ar_request;
  logic      [SLOTS-1:0][   DN_ID_W-1:0] ar_id;
  mem_addr_t [SLOTS-1:0]                 ar_addr;
  logic      [SLOTS-1:0][  DN_LEN_W-1:0] ar_len;
  logic      [SLOTS-1:0]                 ar_grant;
  logic      [SLOTS-1:0]                 aw_request;
  logic      [SLOTS-1:0][   DN_ID_W-1:0] aw_id;
  mem_addr_t [SLOTS-1:0]                 aw_addr;
  logic      [SLOTS-1:0][  DN_LEN_W-1:0] aw_len;
  logic      [SLOTS-1:0]                 aw_grant;
  logic      [SLOTS-1:0]                 w_offer;
  logic      [SLOTS-1:0][AXI_DATA_W-1:0] w_data;
  logic      [SLOTS-1:0][AXI_STRB_W-1:0] w_strb;
  logic      [SLOTS-1:0]                 w_grant;

  assign ar_request[DN_CLIENT_DATA] = data_dn.ar_valid;
  assign ar_request[DN_CLIENT_META] = meta_dn.ar_valid;
  assign ar_request[DN_CLIENT_POOL] = pool_dn.ar_valid;
  assign ar_id[DN_CLIENT_DATA]      = data_dn.ar_id;
  assign ar_id[DN_CLIENT_META]      = meta_dn.ar_id;
  assign ar_id[DN_CLIENT_POOL]      = pool_dn.ar_id;
  assign ar_addr[DN_CLIENT_DATA]    = data_dn.ar_addr;
  assign ar_addr[DN_CLIENT_META]    = meta_dn.ar_addr;
  assign ar_addr[DN_CLIENT_POOL]    = pool_dn.ar_addr;
  assign ar_len[DN_CLIENT_DATA]     = data_dn.ar_len;
  assign ar_len[DN_CLIENT_META]     = meta_dn.ar_len;
  assign ar_len[DN_CLIENT_POOL]     = pool_dn.ar_len;
  assign ar_request[SLOTS-1]        = 1'b0;
  assign ar_id[SLOTS-1]             = '0;
  assign ar_addr[SLOTS-1]           = '0;
  assign ar_len[SLOTS-1]            = '0;
  assign data_dn.ar_ready           = ar_grant[DN_CLIENT_DATA];
  assign meta_dn.ar_ready           = ar_grant[DN_CLIENT_META];
  assign pool_dn.ar_ready           = ar_grant[DN_CLIENT_POOL];

  assign aw_request[DN_CLIENT_DATA] = data_dn.aw_valid;
  assign aw_request[DN_CLIENT_META] = meta_dn.aw_valid;
  assign aw_request[DN_CLIENT_POOL] = pool_dn.aw_valid;
  assign aw_id[DN_CLIENT_DATA]      = data_dn.aw_id;
  assign aw_id[DN_CLIENT_META]      = meta_dn.aw_id;
  assign aw_id[DN_CLIENT_POOL]      = pool_dn.aw_id;
  assign aw_addr[DN_CLIENT_DATA]    = data_dn.aw_addr;
  assign aw_addr[DN_CLIENT_META]    = meta_dn.aw_addr;
  assign aw_addr[DN_CLIENT_POOL]    = pool_dn.aw_addr;
  assign aw_len[DN_CLIENT_DATA]     = data_dn.aw_len;
  assign aw_len[DN_CLIENT_META]     = meta_dn.aw_len;
  assign aw_len[DN_CLIENT_POOL]     = pool_dn.aw_len;
  assign aw_request[SLOTS-1]        = 1'b0;
  assign aw_id[SLOTS-1]             = '0;
  assign aw_addr[SLOTS-1]           = '0;
  assign aw_len[SLOTS-1]            = '0;
  assign data_dn.aw_ready           = aw_grant[DN_CLIENT_DATA];
  assign meta_dn.aw_ready           = aw_grant[DN_CLIENT_META];
  assign pool_dn.aw_ready           = aw_grant[DN_CLIENT_POOL];

  assign w_offer[DN_CLIENT_DATA]    = data_dn.w_valid;
  assign w_offer[DN_CLIENT_META]    = meta_dn.w_valid;
  assign w_offer[DN_CLIENT_POOL]    = pool_dn.w_valid;
  assign w_data[DN_CLIENT_DATA]     = data_dn.w_data;
  assign w_data[DN_CLIENT_META]     = meta_dn.w_data;
  assign w_data[DN_CLIENT_POOL]     = pool_dn.w_data;
  assign w_strb[DN_CLIENT_DATA]     = data_dn.w_strb;
  assign w_strb[DN_CLIENT_META]     = meta_dn.w_strb;
  assign w_strb[DN_CLIENT_POOL]     = pool_dn.w_strb;
  assign w_offer[SLOTS-1]           = 1'b0;
  assign w_data[SLOTS-1]            = '0;
  assign w_strb[SLOTS-1]            = '0;
  assign data_dn.w_ready            = w_grant[DN_CLIENT_DATA];
  assign meta_dn.w_ready            = w_grant[DN_CLIENT_META];
  assign pool_dn.w_ready            = w_grant[DN_CLIENT_POOL];

  // READ ADDRESS
  logic    ar_load;
  client_t ar_pick;
  client_t ar_last;

  assign ar_load = !m_axi_arvalid || m_axi_arready;
  assign ar_pick = rr_pick(ar_request, ar_last);

  always_comb begin
    ar_grant = '0;
    ar_grant[ar_pick] = ar_load && ar_request[ar_pick];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      ar_last       <= client_t'(CLIENTS - 1);
    end else if (ar_load) begin
      m_axi_arvalid <= |ar_request;
      if (|ar_request) ar_last <= ar_pick;
    end
  end

  // The IDs and WLAST are reset too, so that they are known from reset on and not only with VALID.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arid <= '0;
    end else if (ar_load && |ar_request) begin
      m_axi_arid <= {ar_pick, ar_id[ar_pick]};
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load && |ar_request) begin
      m_axi_araddr <= ar_addr[ar_pick];
      m_axi_arlen  <= 8'(ar_len[ar_pick]);
    end
  end

  // WRITE ADDRESS AND W ORDER
  client_t                     order_client[W_ORDER_DEPTH];
  logic    [     DN_LEN_W-1:0] order_len   [W_ORDER_DEPTH];
  logic    [      ORDER_W-1:0] order_head;
  logic    [      ORDER_W-1:0] order_tail;
  logic    [ORDER_COUNT_W-1:0] order_count;
  logic                        aw_load;
  client_t                     aw_pick;
  client_t                     aw_last;
  logic                        aw_take;
  logic                        w_load;
  logic                        w_take;
  logic                        w_burst_end;
  logic    [     DN_LEN_W-1:0] w_beat;
  client_t                     w_client;

  assign aw_load = (!m_axi_awvalid || m_axi_awready) && order_count != ORDER_COUNT_W'(W_ORDER_DEPTH);
  assign aw_pick = rr_pick(aw_request, aw_last);
  assign aw_take = aw_load && |aw_request;

  always_comb begin
    aw_grant = '0;
    aw_grant[aw_pick] = aw_load && aw_request[aw_pick];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      aw_last       <= client_t'(CLIENTS - 1);
    end else begin
      if (aw_take) m_axi_awvalid <= 1'b1;
      else if (m_axi_awready) m_axi_awvalid <= 1'b0;
      if (aw_take) aw_last <= aw_pick;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_awid <= '0;
    end else if (aw_take) begin
      m_axi_awid <= {aw_pick, aw_id[aw_pick]};
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      m_axi_awaddr <= aw_addr[aw_pick];
      m_axi_awlen  <= 8'(aw_len[aw_pick]);
      order_client[order_tail] <= aw_pick;
      order_len[order_tail]    <= aw_len[aw_pick];
    end
  end

  // WRITE DATA
  // WLAST comes from the granted burst length, and the client's own w_last is only checked.
  assign w_client    = order_client[order_head];
  assign w_load      = !m_axi_wvalid || m_axi_wready;
  assign w_take      = w_load && order_count != '0 && w_offer[w_client];
  assign w_burst_end = w_beat == order_len[order_head];

  always_comb begin
    w_grant = '0;
    w_grant[w_client] = w_load && order_count != '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
      w_beat       <= '0;
      order_head   <= '0;
      order_tail   <= '0;
      order_count  <= '0;
    end else begin
      if (w_take) m_axi_wvalid <= 1'b1;
      else if (m_axi_wready) m_axi_wvalid <= 1'b0;
      if (w_take) w_beat <= w_burst_end ? '0 : w_beat + 1'b1;
      order_head  <= order_head + ORDER_W'(w_take && w_burst_end);
      order_tail  <= order_tail + ORDER_W'(aw_take);
      order_count <= order_count + ORDER_COUNT_W'(aw_take) - ORDER_COUNT_W'(w_take && w_burst_end);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_wlast <= 1'b0;
    end else if (w_take) begin
      m_axi_wlast <= w_burst_end;
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      m_axi_wdata <= w_data[w_client];
      m_axi_wstrb <= w_strb[w_client];
    end
  end

  // READ DATA AND WRITE RESPONSE
  // Both are registered once and routed by the client field of the ID.
  logic                     r_valid_q;
  logic    [MCC_M_ID_W-1:0] r_id_q;
  logic    [AXI_DATA_W-1:0] r_data_q;
  logic    [           1:0] r_resp_q;
  logic                     r_last_q;
  logic                     b_valid_q;
  logic    [MCC_M_ID_W-1:0] b_id_q;
  logic    [           1:0] b_resp_q;
  client_t                  r_client;
  client_t                  b_client;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid;
      b_valid_q <= m_axi_bvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) begin
      r_id_q   <= m_axi_rid;
      r_data_q <= m_axi_rdata;
      r_resp_q <= m_axi_rresp;
      r_last_q <= m_axi_rlast;
    end
    if (m_axi_bvalid) begin
      b_id_q   <= m_axi_bid;
      b_resp_q <= m_axi_bresp;
    end
  end

  assign r_client        = r_id_q[MCC_M_ID_W-1-:CLIENT_W];
  assign b_client        = b_id_q[MCC_M_ID_W-1-:CLIENT_W];

  assign data_dn.r_valid = r_valid_q && r_client == DN_CLIENT_DATA;
  assign meta_dn.r_valid = r_valid_q && r_client == DN_CLIENT_META;
  assign pool_dn.r_valid = r_valid_q && r_client == DN_CLIENT_POOL;
  assign data_dn.r_id    = r_id_q[DN_ID_W-1:0];
  assign meta_dn.r_id    = r_id_q[DN_ID_W-1:0];
  assign pool_dn.r_id    = r_id_q[DN_ID_W-1:0];
  assign data_dn.r_data  = r_data_q;
  assign meta_dn.r_data  = r_data_q;
  assign pool_dn.r_data  = r_data_q;
  assign data_dn.r_resp  = r_resp_q;
  assign meta_dn.r_resp  = r_resp_q;
  assign pool_dn.r_resp  = r_resp_q;
  assign data_dn.r_last  = r_last_q;
  assign meta_dn.r_last  = r_last_q;
  assign pool_dn.r_last  = r_last_q;

  assign data_dn.b_valid = b_valid_q && b_client == DN_CLIENT_DATA;
  assign meta_dn.b_valid = b_valid_q && b_client == DN_CLIENT_META;
  assign pool_dn.b_valid = b_valid_q && b_client == DN_CLIENT_POOL;
  assign data_dn.b_id    = b_id_q[DN_ID_W-1:0];
  assign meta_dn.b_id    = b_id_q[DN_ID_W-1:0];
  assign pool_dn.b_id    = b_id_q[DN_ID_W-1:0];
  assign data_dn.b_resp  = b_resp_q;
  assign meta_dn.b_resp  = b_resp_q;
  assign pool_dn.b_resp  = b_resp_q;

endmodule
