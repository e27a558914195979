// Request front end between the upstream AXI4 slave port and the tag pipeline.
module coo_frontend
  import coo_pkg::*;
(
    input logic clk,
    input logic rst_n,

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

           coo_op_if.source          front_op,
           coo_op_if.source          commit_op,
           coo_res_if.sink           res,
           coo_line_out_if.sink      byp_line,
           coo_line_out_if.sink      full_line,
           coo_comp_req_if.requester merge_req,
           coo_comp_req_if.requester write_req,
           coo_comp_res_if.sink      comp_res,
           coo_ans_if.front          ans,
           coo_status_if.reader      status,
    output logic                     lock_wait
);

  // Exclusive accesses run as normal ones and are answered OKAY, and the cache ignores AxCACHE and
  // AxPROT. WLAST is not needed because beats are counted against AWLEN.
  logic unused_inputs;

  assign unused_inputs = ^{
      s_axi_awlock,
      s_axi_awcache,
      s_axi_awprot,
      s_axi_arlock,
      s_axi_arcache,
      s_axi_arprot,
      s_axi_wlast
  };

  // INTAKE
  logic                        ar_take;
  logic       [    S_ID_W-1:0] ar_id;
  line_addr_t                  ar_line;
  logic                        ar_half;
  logic       [           7:0] ar_len;
  logic                        ar_err;
  logic                        aw_take;
  logic       [    S_ID_W-1:0] aw_id;
  line_addr_t                  aw_line;
  logic                        aw_err;
  logic                        table_one_free_next;
  logic                        table_two_free_next;
  logic       [  RT_IDX_W-1:0] aw_entry;
  logic                        wbuf_avail_next;
  logic       [WBUF_IDX_W-1:0] wbuf_free_next;
  logic                        wbuf_alloc;
  logic       [  RT_IDX_W-1:0] wbuf_alloc_entry;
  logic                        beat_valid;
  logic       [WBUF_IDX_W-1:0] beat_line;
  logic                        beat_half;
  logic                        beat_last;
  logic       [AXI_DATA_W-1:0] beat_data;
  logic       [AXI_STRB_W-1:0] beat_strb;
  logic                        wdone_valid;
  logic       [  RT_IDX_W-1:0] wdone_entry;
  logic                        wdone_err;
  logic                        read_answer;
  logic                        write_answer;

  assign read_answer  = s_axi_rvalid && s_axi_rready && s_axi_rlast;
  assign write_answer = s_axi_bvalid && s_axi_bready;

  coo_fe_intake u_intake (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_done          (status.init_done),
      .s_axi_arid         (s_axi_arid),
      .s_axi_araddr       (s_axi_araddr),
      .s_axi_arlen        (s_axi_arlen),
      .s_axi_arsize       (s_axi_arsize),
      .s_axi_arburst      (s_axi_arburst),
      .s_axi_arvalid      (s_axi_arvalid),
      .s_axi_arready      (s_axi_arready),
      .s_axi_awid         (s_axi_awid),
      .s_axi_awaddr       (s_axi_awaddr),
      .s_axi_awlen        (s_axi_awlen),
      .s_axi_awsize       (s_axi_awsize),
      .s_axi_awburst      (s_axi_awburst),
      .s_axi_awvalid      (s_axi_awvalid),
      .s_axi_awready      (s_axi_awready),
      .s_axi_wdata        (s_axi_wdata),
      .s_axi_wstrb        (s_axi_wstrb),
      .s_axi_wvalid       (s_axi_wvalid),
      .s_axi_wready       (s_axi_wready),
      .table_one_free_next(table_one_free_next),
      .table_two_free_next(table_two_free_next),
      .aw_entry           (aw_entry),
      .wbuf_avail_next    (wbuf_avail_next),
      .wbuf_free_next     (wbuf_free_next),
      .read_answer        (read_answer),
      .write_answer       (write_answer),
      .ar_take            (ar_take),
      .ar_id              (ar_id),
      .ar_line            (ar_line),
      .ar_half            (ar_half),
      .ar_len             (ar_len),
      .ar_err             (ar_err),
      .aw_take            (aw_take),
      .aw_id              (aw_id),
      .aw_line            (aw_line),
      .aw_err             (aw_err),
      .line_alloc         (wbuf_alloc),
      .line_entry         (wbuf_alloc_entry),
      .beat_valid         (beat_valid),
      .beat_line          (beat_line),
      .beat_half          (beat_half),
      .beat_last          (beat_last),
      .beat_data          (beat_data),
      .beat_strb          (beat_strb),
      .wdone_valid        (wdone_valid),
      .wdone_entry        (wdone_entry),
      .wdone_err          (wdone_err)
  );

  // W BUFFER
  logic                                        last_full;
  logic                                        comp_done_valid;
  logic       [  RT_IDX_W-1:0]                 comp_done_entry;
  logic       [           1:0]                 wbuf_release;
  logic       [           1:0][WBUF_IDX_W-1:0] wbuf_release_line;
  logic                                        issue_load;
  logic       [WBUF_IDX_W-1:0]                 cq_wbuf;
  logic       [WBUF_IDX_W-1:0]                 issue_wbuf;
  line_t                                       issue_data;
  line_strb_t                                  issue_strb;
  logic       [    SIZE_W-1:0]                 issue_size;
  logic                                        merge_read;
  logic       [WBUF_IDX_W-1:0]                 merge_line;
  line_t                                       merge_data;
  line_strb_t                                  merge_strb;

  coo_fe_wbuf u_wbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .avail_next     (wbuf_avail_next),
      .free_next      (wbuf_free_next),
      .alloc          (wbuf_alloc),
      .alloc_entry    (wbuf_alloc_entry),
      .beat_valid     (beat_valid),
      .beat_line      (beat_line),
      .beat_half      (beat_half),
      .beat_last      (beat_last),
      .beat_data      (beat_data),
      .beat_strb      (beat_strb),
      .last_full      (last_full),
      .write_req      (write_req),
      .comp_res       (comp_res),
      .comp_done_valid(comp_done_valid),
      .comp_done_entry(comp_done_entry),
      .release_valid  (wbuf_release),
      .release_line   (wbuf_release_line),
      .issue_read     (issue_load),
      .issue_read_line(cq_wbuf),
      .issue_line     (issue_wbuf),
      .issue_data     (issue_data),
      .issue_strb     (issue_strb),
      .issue_size     (issue_size),
      .merge_read     (merge_read),
      .merge_line     (merge_line),
      .merge_data     (merge_data),
      .merge_strb     (merge_strb)
  );

  // REQUEST TABLE
  logic                                    cq_avail;
  logic                                    cq_spare;
  logic                                    cq_reserve;
  logic       [RT_IDX_W-1:0]               cq_entry;
  line_addr_t                              cq_line;
  logic                                    slot_avail;
  logic       [R_SLOT_W-1:0]               slot_tail;
  logic                                    slot_alloc;
  logic                                    slot_alloc_fill;
  logic                                    slot_alloc_zero;
  logic       [  S_ID_W-1:0]               slot_alloc_id;
  logic       [         7:0]               slot_alloc_len;
  logic                                    slot_alloc_half;
  logic       [         1:0]               slot_alloc_resp;
  line_t                                   slot_alloc_data;
  logic       [         1:0]               slot_void;
  logic       [         1:0][R_SLOT_W-1:0] slot_void_idx;

  logic                                    table_lock_wait;
  logic                                    commit_lock_wait;

  coo_fe_table u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .ar_take          (ar_take),
      .ar_id            (ar_id),
      .ar_line          (ar_line),
      .ar_half          (ar_half),
      .ar_len           (ar_len),
      .ar_err           (ar_err),
      .aw_take          (aw_take),
      .aw_id            (aw_id),
      .aw_line          (aw_line),
      .aw_err           (aw_err),
      .one_free_next    (table_one_free_next),
      .two_free_next    (table_two_free_next),
      .aw_entry         (aw_entry),
      .wbuf_alloc       (wbuf_alloc),
      .wbuf_alloc_entry (wbuf_alloc_entry),
      .wbuf_alloc_line  (beat_line),
      .wdone_valid      (wdone_valid),
      .wdone_entry      (wdone_entry),
      .wdone_err        (wdone_err),
      .wdone_full       (last_full),
      .comp_done_valid  (comp_done_valid),
      .comp_done_entry  (comp_done_entry),
      .wbuf_release     (wbuf_release[0]),
      .wbuf_release_line(wbuf_release_line[0]),
      .front_op         (front_op),
      .issue_load       (issue_load),
      .issue_wbuf       (issue_wbuf),
      .issue_data       (issue_data),
      .issue_strb       (issue_strb),
      .issue_size       (issue_size),
      .cq_avail         (cq_avail),
      .cq_spare         (cq_spare),
      .cq_reserve       (cq_reserve),
      .cq_entry         (cq_entry),
      .cq_line          (cq_line),
      .cq_wbuf          (cq_wbuf),
      .res              (res),
      .ans              (ans),
      .status           (status),
      .slot_avail       (slot_avail),
      .slot_tail        (slot_tail),
      .slot_alloc       (slot_alloc),
      .slot_alloc_fill  (slot_alloc_fill),
      .slot_alloc_zero  (slot_alloc_zero),
      .slot_alloc_id    (slot_alloc_id),
      .slot_alloc_len   (slot_alloc_len),
      .slot_alloc_half  (slot_alloc_half),
      .slot_alloc_resp  (slot_alloc_resp),
      .slot_alloc_data  (slot_alloc_data),
      .slot_void        (slot_void),
      .slot_void_idx    (slot_void_idx),
      .lock_wait        (table_lock_wait),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready)
  );

  // R RETURN
  coo_fe_rret u_rret (
      .clk         (clk),
      .rst_n       (rst_n),
      .avail       (slot_avail),
      .tail        (slot_tail),
      .alloc       (slot_alloc),
      .alloc_fill  (slot_alloc_fill),
      .alloc_zero  (slot_alloc_zero),
      .alloc_id    (slot_alloc_id),
      .alloc_len   (slot_alloc_len),
      .alloc_half  (slot_alloc_half),
      .alloc_resp  (slot_alloc_resp),
      .alloc_data  (slot_alloc_data),
      .void_valid  (slot_void),
      .void_idx    (slot_void_idx),
      .byp_line    (byp_line),
      .full_line   (full_line),
      .s_axi_rid   (s_axi_rid),
      .s_axi_rdata (s_axi_rdata),
      .s_axi_rresp (s_axi_rresp),
      .s_axi_rlast (s_axi_rlast),
      .s_axi_rvalid(s_axi_rvalid),
      .s_axi_rready(s_axi_rready)
  );

  // MERGE AND COMMIT QUEUE
  coo_fe_commit u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .avail        (cq_avail),
      .spare        (cq_spare),
      .reserve      (cq_reserve),
      .reserve_entry(cq_entry),
      .reserve_line (cq_line),
      .reserve_wbuf (cq_wbuf),
      .res          (res),
      .full_line    (full_line),
      .merge_read   (merge_read),
      .merge_line   (merge_line),
      .merge_data   (merge_data),
      .merge_strb   (merge_strb),
      .merge_release(wbuf_release[1]),
      .merge_req    (merge_req),
      .comp_res     (comp_res),
      .commit_op    (commit_op),
      .status       (status),
      .lock_wait    (commit_lock_wait)
  );

  assign lock_wait = table_lock_wait | commit_lock_wait;

  assign wbuf_release_line[1] = merge_line;

endmodule
