// Request front end with its unit interfaces as flat ports, for layout on its own.
module coo_frontend_flat
  import coo_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic      [    S_ID_W-1:0] s_axi_awid,
    input  logic      [    ADDR_W-1:0] s_axi_awaddr,
    input  logic      [           7:0] s_axi_awlen,
    input  logic      [           2:0] s_axi_awsize,
    input  logic      [           1:0] s_axi_awburst,
    input  logic                       s_axi_awlock,
    input  logic      [           3:0] s_axi_awcache,
    input  logic      [           2:0] s_axi_awprot,
    input  logic                       s_axi_awvalid,
    output logic                       s_axi_awready,
    input  logic      [AXI_DATA_W-1:0] s_axi_wdata,
    input  logic      [AXI_STRB_W-1:0] s_axi_wstrb,
    input  logic                       s_axi_wlast,
    input  logic                       s_axi_wvalid,
    output logic                       s_axi_wready,
    output logic      [    S_ID_W-1:0] s_axi_bid,
    output logic      [           1:0] s_axi_bresp,
    output logic                       s_axi_bvalid,
    input  logic                       s_axi_bready,
    input  logic      [    S_ID_W-1:0] s_axi_arid,
    input  logic      [    ADDR_W-1:0] s_axi_araddr,
    input  logic      [           7:0] s_axi_arlen,
    input  logic      [           2:0] s_axi_arsize,
    input  logic      [           1:0] s_axi_arburst,
    input  logic                       s_axi_arlock,
    input  logic      [           3:0] s_axi_arcache,
    input  logic      [           2:0] s_axi_arprot,
    input  logic                       s_axi_arvalid,
    output logic                       s_axi_arready,
    output logic      [    S_ID_W-1:0] s_axi_rid,
    output logic      [AXI_DATA_W-1:0] s_axi_rdata,
    output logic      [           1:0] s_axi_rresp,
    output logic                       s_axi_rlast,
    output logic                       s_axi_rvalid,
    input  logic                       s_axi_rready,
    output logic                       front_op_valid,
    output op_t                        front_op_op,
    input  logic                       front_op_ready,
    output logic                       commit_op_valid,
    output op_t                        commit_op_op,
    input  logic                       commit_op_ready,
    input  res_t                       res_res,
    input  set_tags_t                  res_set_tags,
    input  free_map_t                  res_free_map,
    input  logic                       byp_line_valid,
    input  line_out_t                  byp_line_line,
    input  logic                       full_line_valid,
    input  line_out_t                  full_line_line,
    output logic                       merge_req_valid,
    output comp_req_t                  merge_req_req,
    input  logic                       merge_req_ready,
    output logic                       write_req_valid,
    output comp_req_t                  write_req_req,
    input  logic                       write_req_ready,
    input  logic                       comp_res_valid,
    input  comp_res_t                  comp_res_res,
    input  logic                       ans_valid,
    input  logic      [  TAG_ID_W-1:0] ans_tag_id,
    input  logic                       ans_write,
    input  logic      [           1:0] ans_resp,
    input  line_t                      ans_data,
    output logic                       ans_ready,
    input  logic                       status_init_done,
    input  logic      [     MSHRS-1:0] status_mshr_busy,
    input  logic      [     MSHRS-1:0] status_mshr_open,
    input  logic      [  WB_CNT_W-1:0] status_pool_avail,
    input  logic                       status_engine_busy,
    input  logic                       status_engine_hold_mshr,
    input  logic                       status_engine_hold_maint,
    input  logic                       status_engine_hold_commit,
    input  logic                       status_engine_hold_front,
    input  logic                       status_pool_turn_valid,
    input  op_src_t                    status_pool_turn_src,
    input  logic      [  TAG_ID_W-1:0] status_pool_turn_tag,
    input  logic                       status_lock_valid,
    input  logic                       status_lock_ending,
    input  logic                       status_lock_open,
    input  logic                       status_lock_reads,
    input  set_idx_t                   status_lock_set,
    input  logic                       status_resv_valid,
    input  set_idx_t                   status_resv_set,
    output logic                       lock_wait
);

  // UNIT INTERFACES
  coo_op_if front_op ();
  coo_op_if commit_op ();
  coo_res_if res ();
  coo_line_out_if byp_line ();
  coo_line_out_if full_line ();
  coo_comp_req_if merge_req ();
  coo_comp_req_if write_req ();
  coo_comp_res_if comp_res ();
  coo_ans_if ans ();
  coo_status_if status ();

  assign front_op_valid = front_op.valid;
  assign front_op_op = front_op.op;
  assign front_op.ready = front_op_ready;
  assign commit_op_valid = commit_op.valid;
  assign commit_op_op = commit_op.op;
  assign commit_op.ready = commit_op_ready;

  assign res.res = res_res;
  assign res.set_tags = res_set_tags;
  assign res.free_map = res_free_map;

  assign byp_line.valid = byp_line_valid;
  assign byp_line.line = byp_line_line;
  assign full_line.valid = full_line_valid;
  assign full_line.line = full_line_line;

  assign merge_req_valid = merge_req.valid;
  assign merge_req_req = merge_req.req;
  assign merge_req.ready = merge_req_ready;
  assign write_req_valid = write_req.valid;
  assign write_req_req = write_req.req;
  assign write_req.ready = write_req_ready;
  assign comp_res.valid = comp_res_valid;
  assign comp_res.res = comp_res_res;

  assign ans.valid = ans_valid;
  assign ans.tag_id = ans_tag_id;
  assign ans.write = ans_write;
  assign ans.resp = ans_resp;
  assign ans.data = ans_data;
  assign ans_ready = ans.ready;

  assign status.init_done = status_init_done;
  assign status.mshr_busy = status_mshr_busy;
  assign status.mshr_open = status_mshr_open;
  assign status.pool_avail = status_pool_avail;
  assign status.engine_busy = status_engine_busy;
  assign status.engine_hold_mshr = status_engine_hold_mshr;
  assign status.engine_hold_maint = status_engine_hold_maint;
  assign status.engine_hold_commit = status_engine_hold_commit;
  assign status.engine_hold_front = status_engine_hold_front;
  assign status.pool_turn_valid = status_pool_turn_valid;
  assign status.pool_turn_src = status_pool_turn_src;
  assign status.pool_turn_tag = status_pool_turn_tag;
  assign status.lock_valid = status_lock_valid;
  assign status.lock_ending = status_lock_ending;
  assign status.lock_open = status_lock_open;
  assign status.lock_reads = status_lock_reads;
  assign status.lock_set = status_lock_set;
  assign status.resv_valid = status_resv_valid;
  assign status.resv_set = status_resv_set;

  // UNIT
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
      .res(res),
      .byp_line(byp_line),
      .full_line(full_line),
      .merge_req(merge_req),
      .write_req(write_req),
      .comp_res(comp_res),
      .ans(ans),
      .status(status),
      .lock_wait(lock_wait)
  );

endmodule
