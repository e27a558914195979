// MSHR file with its unit interfaces as flat ports, for layout on its own.
module coo_mshr_flat
  import coo_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  cfg_t                        cfg,
    input  line_addr_t                  pipe_lookup_addr,
    output logic                        pipe_lookup_hit,
    output logic       [MSHR_IDX_W-1:0] pipe_lookup_idx,
    output logic                        pipe_lookup_full,
    output logic       [     MSHRS-1:0] pipe_free_vec,
    input  logic                        pipe_alloc_valid,
    input  logic                        pipe_alloc_new,
    input  logic       [MSHR_IDX_W-1:0] pipe_alloc_idx,
    input  line_addr_t                  pipe_alloc_addr,
    input  logic                        pipe_alloc_write,
    input  logic       [  TAG_ID_W-1:0] pipe_alloc_tag_id,
    input  line_strb_t                  pipe_alloc_strb,
    input  line_t                       pipe_alloc_data,
    output logic                        install_op_valid,
    output op_t                         install_op_op,
    input  logic                        install_op_ready,
    input  res_t                        res_res,
    input  set_tags_t                   res_set_tags,
    input  free_map_t                   res_free_map,
    output logic                        fill_req_valid,
    output comp_req_t                   fill_req_req,
    input  logic                        fill_req_ready,
    input  logic                        comp_res_valid,
    input  comp_res_t                   comp_res_res,
    output logic                        ans_valid,
    output logic       [  TAG_ID_W-1:0] ans_tag_id,
    output logic                        ans_write,
    output logic       [           1:0] ans_resp,
    output line_t                       ans_data,
    input  logic                        ans_ready,
    output logic                        resv_req,
    input  logic                        resv_gnt,
    output line_addr_t                  resv_check_addr,
    input  logic                        resv_check_hit,
    output logic                        dn_ar_valid,
    input  logic                        dn_ar_ready,
    output logic       [    M_ID_W-1:0] dn_ar_id,
    output line_addr_t                  dn_ar_addr,
    input  logic                        dn_r_valid,
    input  logic       [    M_ID_W-1:0] dn_r_id,
    input  logic       [AXI_DATA_W-1:0] dn_r_data,
    input  logic       [           1:0] dn_r_resp,
    input  logic                        dn_r_last,
    output logic       [     MSHRS-1:0] status_mshr_busy,
    output logic       [     MSHRS-1:0] status_mshr_open,
    input  logic                        status_init_done,
    input  logic       [  WB_CNT_W-1:0] status_pool_avail,
    input  logic                        status_engine_busy,
    input  logic                        status_engine_hold_mshr,
    input  logic                        status_engine_hold_maint,
    input  logic                        status_pool_turn_valid,
    input  op_src_t                     status_pool_turn_src,
    input  logic       [  TAG_ID_W-1:0] status_pool_turn_tag,
    input  logic                        status_lock_valid,
    input  set_idx_t                    status_lock_set,
    input  logic                        status_resv_valid,
    input  set_idx_t                    status_resv_set,
    output logic                        fill_err_valid,
    output line_addr_t                  fill_err_addr
);

  // UNIT INTERFACES
  coo_mshr_if pipe ();
  coo_op_if install_op ();
  coo_res_if res ();
  coo_comp_req_if fill_req ();
  coo_comp_res_if comp_res ();
  coo_ans_if ans ();
  coo_resv_if resv ();
  coo_dn_rd_if dn ();
  coo_status_if status ();

  assign pipe.lookup_addr = pipe_lookup_addr;
  assign pipe_lookup_hit = pipe.lookup_hit;
  assign pipe_lookup_idx = pipe.lookup_idx;
  assign pipe_lookup_full = pipe.lookup_full;
  assign pipe_free_vec = pipe.free_vec;
  assign pipe.alloc_valid = pipe_alloc_valid;
  assign pipe.alloc_new = pipe_alloc_new;
  assign pipe.alloc_idx = pipe_alloc_idx;
  assign pipe.alloc_addr = pipe_alloc_addr;
  assign pipe.alloc_write = pipe_alloc_write;
  assign pipe.alloc_tag_id = pipe_alloc_tag_id;
  assign pipe.alloc_strb = pipe_alloc_strb;
  assign pipe.alloc_data = pipe_alloc_data;

  assign install_op_valid = install_op.valid;
  assign install_op_op = install_op.op;
  assign install_op.ready = install_op_ready;

  assign res.res = res_res;
  assign res.set_tags = res_set_tags;
  assign res.free_map = res_free_map;

  assign fill_req_valid = fill_req.valid;
  assign fill_req_req = fill_req.req;
  assign fill_req.ready = fill_req_ready;
  assign comp_res.valid = comp_res_valid;
  assign comp_res.res = comp_res_res;

  assign ans_valid = ans.valid;
  assign ans_tag_id = ans.tag_id;
  assign ans_write = ans.write;
  assign ans_resp = ans.resp;
  assign ans_data = ans.data;
  assign ans.ready = ans_ready;

  assign resv_req = resv.req;
  assign resv.gnt = resv_gnt;
  assign resv_check_addr = resv.check_addr;
  assign resv.check_hit = resv_check_hit;

  assign dn_ar_valid = dn.ar_valid;
  assign dn.ar_ready = dn_ar_ready;
  assign dn_ar_id = dn.ar_id;
  assign dn_ar_addr = dn.ar_addr;
  assign dn.r_valid = dn_r_valid;
  assign dn.r_id = dn_r_id;
  assign dn.r_data = dn_r_data;
  assign dn.r_resp = dn_r_resp;
  assign dn.r_last = dn_r_last;

  // The MSHR file drives part of the status and reads all of it.
  assign status_mshr_busy = status.mshr_busy;
  assign status_mshr_open = status.mshr_open;
  assign status.init_done = status_init_done;
  assign status.pool_avail = status_pool_avail;
  assign status.engine_busy = status_engine_busy;
  assign status.engine_hold_mshr = status_engine_hold_mshr;
  assign status.engine_hold_maint = status_engine_hold_maint;
  assign status.pool_turn_valid = status_pool_turn_valid;
  assign status.pool_turn_src = status_pool_turn_src;
  assign status.pool_turn_tag = status_pool_turn_tag;
  assign status.lock_valid = status_lock_valid;
  assign status.lock_set = status_lock_set;
  assign status.resv_valid = status_resv_valid;
  assign status.resv_set = status_resv_set;

  // UNIT
  coo_mshr u_mshr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .pipe(pipe),
      .install_op(install_op),
      .res(res),
      .fill_req(fill_req),
      .comp_res(comp_res),
      .ans(ans),
      .resv(resv),
      .dn(dn),
      .status_out(status),
      .status(status),
      .fill_err_valid(fill_err_valid),
      .fill_err_addr(fill_err_addr)
  );

endmodule
