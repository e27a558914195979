// Request front end between the upstream AXI4 slave port and the metadata pipeline.
module coo_mcc_frontend
  import coo_pkg::*;
  import coo_mcc_pkg::*;
  import coo_mcc_fe_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input mcc_cfg_t cfg,

    // AXI4 slave
    input  logic [    S_ID_W-1:0] s_axi_awid,
    input  logic [    ADDR_W-1:0] s_axi_awaddr,
    input  logic [           7:0] s_axi_awlen,
    input  logic [           2:0] s_axi_awsize,
    input  logic [           1:0] s_axi_awburst,
    input  logic                  s_axi_awlock,
    input  logic [           3:0] s_axi_awcache,
    input  logic [           2:0] s_axi_awprot,
    input  logic                  s_axi_awvalid,
    output logic                  s_axi_awready,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                  s_axi_wlast,
    input  logic                  s_axi_wvalid,
    output logic                  s_axi_wready,
    output logic [    S_ID_W-1:0] s_axi_bid,
    output logic [           1:0] s_axi_bresp,
    output logic                  s_axi_bvalid,
    input  logic                  s_axi_bready,
    input  logic [    S_ID_W-1:0] s_axi_arid,
    input  logic [    ADDR_W-1:0] s_axi_araddr,
    input  logic [           7:0] s_axi_arlen,
    input  logic [           2:0] s_axi_arsize,
    input  logic [           1:0] s_axi_arburst,
    input  logic                  s_axi_arlock,
    input  logic [           3:0] s_axi_arcache,
    input  logic [           2:0] s_axi_arprot,
    input  logic                  s_axi_arvalid,
    output logic                  s_axi_arready,
    output logic [    S_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready,

    // Metadata pipeline
    coo_mcc_lookup_if.frontend lookup,
    coo_mcc_result_if.frontend result,

    // Compressor
    output logic      comp_valid,
    output comp_req_t comp_req,
    input  logic      comp_res_valid,
    input  comp_res_t comp_res,

    // Lines from the decompressor and completions
    coo_line_out_if.sink byp_line,
    coo_line_out_if.sink full_line,
    coo_mcc_done_if.sink rd_err,
    coo_mcc_done_if.sink wr_done,
    coo_mcc_done_if.sink rp_done,

    coo_mcc_ctl_if.frontend ctl
);

  localparam int unsigned Entries = REQ_ENTRIES;

  // Exclusive accesses run as normal ones and are answered OKAY, and AxCACHE and AxPROT are
  // ignored. WLAST is not needed because beats are counted against AWLEN.
  logic unused_inputs;

  assign unused_inputs = ^{
      s_axi_awlock,
      s_axi_awcache,
      s_axi_awprot,
      s_axi_arlock,
      s_axi_arcache,
      s_axi_arprot,
      s_axi_wlast,
      cfg.comp_en,
      cfg.md_base
  };

  // INTAKE
  logic                        ar_take;
  logic       [    S_ID_W-1:0] ar_id;
  line_addr_t                  ar_line;
  logic                        ar_half;
  logic       [           7:0] ar_len;
  logic       [           1:0] ar_resp;
  logic                        aw_take;
  logic       [    S_ID_W-1:0] aw_id;
  line_addr_t                  aw_line;
  logic       [           1:0] aw_resp;
  logic                        one_free_next;
  logic                        two_free_next;
  logic       [ REQ_IDX_W-1:0] aw_entry;
  logic                        beat_valid;
  logic       [ REQ_IDX_W-1:0] beat_entry;
  logic                        beat_half;
  logic       [AXI_DATA_W-1:0] beat_data;
  logic       [AXI_STRB_W-1:0] beat_strb;
  logic                        wdone_valid;
  logic       [ REQ_IDX_W-1:0] wdone_entry;
  logic       [   REQ_IDX_W:0] w_queue_count;

  coo_mcc_fe_intake u_intake (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (cfg.enable),
      .page_count   (cfg.page_count),
      .hold         (ctl.hold),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .one_free_next(one_free_next),
      .two_free_next(two_free_next),
      .aw_entry     (aw_entry),
      .ar_take      (ar_take),
      .ar_id        (ar_id),
      .ar_line      (ar_line),
      .ar_half      (ar_half),
      .ar_len       (ar_len),
      .ar_resp      (ar_resp),
      .aw_take      (aw_take),
      .aw_id        (aw_id),
      .aw_line      (aw_line),
      .aw_resp      (aw_resp),
      .beat_valid   (beat_valid),
      .beat_entry   (beat_entry),
      .beat_half    (beat_half),
      .beat_data    (beat_data),
      .beat_strb    (beat_strb),
      .wdone_valid  (wdone_valid),
      .wdone_entry  (wdone_entry),
      .queue_count  (w_queue_count)
  );

  // REQUEST TABLE
  logic       [Entries-1:0]              issue_take;
  logic       [Entries-1:0]              comp_take;
  logic       [Entries-1:0]              r_take;
  logic       [Entries-1:0]              r_free;
  logic       [Entries-1:0]              b_take;
  logic       [Entries-1:0]              b_free;
  logic       [Entries-1:0]              issue_grant;
  logic       [Entries-1:0]              comp_grant;
  logic       [Entries-1:0]              r_grant;
  logic       [Entries-1:0]              b_grant;
  fe_state_t  [Entries-1:0]              state;
  logic       [Entries-1:0][ S_ID_W-1:0] id;
  line_addr_t [Entries-1:0]              line;
  logic       [Entries-1:0]              half;
  logic       [Entries-1:0][        7:0] len;
  mop_kind_t  [Entries-1:0]              kind;
  logic       [Entries-1:0][        1:0] resp;
  logic       [Entries-1:0]              zero;
  logic       [Entries-1:0]              old_zero;
  logic       [Entries-1:0][ SIZE_W-1:0] size;
  line_strb_t [Entries-1:0]              strb;
  line_t      [Entries-1:0]              line_store;
  logic       [Entries-1:0]              zero_hit;
  logic       [Entries-1:0]              byp_hit;
  logic       [Entries-1:0]              full_hit;
  logic       [Entries-1:0]              valid;
  logic       [Entries-1:0]              pending;
  logic       [Entries-1:0][Entries-1:0] line_dep;
  logic       [Entries-1:0][Entries-1:0] id_dep;
  logic       [Entries-1:0]              ar_slot;
  logic       [Entries-1:0]              aw_slot;

  coo_mcc_fe_table u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .ar_take       (ar_take),
      .ar_id         (ar_id),
      .ar_line       (ar_line),
      .ar_half       (ar_half),
      .ar_len        (ar_len),
      .ar_resp       (ar_resp),
      .aw_take       (aw_take),
      .aw_id         (aw_id),
      .aw_line       (aw_line),
      .aw_resp       (aw_resp),
      .one_free_next (one_free_next),
      .two_free_next (two_free_next),
      .aw_entry      (aw_entry),
      .beat_valid    (beat_valid),
      .beat_entry    (beat_entry),
      .beat_half     (beat_half),
      .beat_strb     (beat_strb),
      .wdone_valid   (wdone_valid),
      .wdone_entry   (wdone_entry),
      .result        (result),
      .rd_err        (rd_err),
      .wr_done       (wr_done),
      .rp_done       (rp_done),
      .byp_line      (byp_line),
      .full_line     (full_line),
      .comp_res_valid(comp_res_valid),
      .comp_res      (comp_res),
      .issue_take    (issue_take),
      .comp_take     (comp_take),
      .r_take        (r_take),
      .r_free        (r_free),
      .b_take        (b_take),
      .b_free        (b_free),
      .issue_grant   (issue_grant),
      .comp_grant    (comp_grant),
      .r_grant       (r_grant),
      .b_grant       (b_grant),
      .state         (state),
      .id            (id),
      .line          (line),
      .half          (half),
      .len           (len),
      .kind          (kind),
      .resp          (resp),
      .zero          (zero),
      .old_zero      (old_zero),
      .size          (size),
      .strb          (strb),
      .line_store    (line_store),
      .zero_hit      (zero_hit),
      .byp_hit       (byp_hit),
      .full_hit      (full_hit),
      .valid         (valid),
      .pending       (pending),
      .line_dep      (line_dep),
      .id_dep        (id_dep),
      .ar_slot       (ar_slot),
      .aw_slot       (aw_slot),
      .hold          (ctl.hold),
      .fe_idle       (ctl.fe_idle),
      .pool_waiting  (ctl.pool_waiting)
  );

  // LOOKUP ISSUE
  coo_mcc_fe_issue u_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .grant     (issue_grant),
      .take      (issue_take),
      .line      (line),
      .kind      (kind),
      .size      (size),
      .line_store(line_store),
      .lookup    (lookup)
  );

  // MERGE AND COMPRESSION
  coo_mcc_fe_comp u_comp (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(beat_valid),
      .beat_entry(beat_entry),
      .beat_half (beat_half),
      .beat_data (beat_data),
      .beat_strb (beat_strb),
      .grant     (comp_grant),
      .take      (comp_take),
      .old_zero  (old_zero),
      .strb      (strb),
      .line_store(line_store),
      .comp_valid(comp_valid),
      .comp_req  (comp_req)
  );

  // R RETURN
  coo_mcc_fe_rret u_rret (
      .clk         (clk),
      .rst_n       (rst_n),
      .grant       (r_grant),
      .take        (r_take),
      .free        (r_free),
      .id          (id),
      .half        (half),
      .len         (len),
      .resp        (resp),
      .zero        (zero),
      .zero_hit    (zero_hit),
      .byp_hit     (byp_hit),
      .full_hit    (full_hit),
      .line_store  (line_store),
      .byp_data    (byp_line.line.data),
      .full_data   (full_line.line.data),
      .s_axi_rid   (s_axi_rid),
      .s_axi_rdata (s_axi_rdata),
      .s_axi_rresp (s_axi_rresp),
      .s_axi_rlast (s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready)
  );

  // B RETURN
  coo_mcc_fe_bret u_bret (
      .clk         (clk),
      .rst_n       (rst_n),
      .grant       (b_grant),
      .take        (b_take),
      .free        (b_free),
      .id          (id),
      .resp        (resp),
      .s_axi_bid   (s_axi_bid),
      .s_axi_bresp (s_axi_bresp),
      .s_axi_bvalid(s_axi_bvalid),
      .s_axi_bready(s_axi_bready)
  );

endmodule
