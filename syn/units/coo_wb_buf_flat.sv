// Write-back buffer with its unit interfaces as flat ports, for layout on its own.
module coo_wb_buf_flat
  import coo_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    output logic       [WB_CNT_W-1:0] pipe_pool_avail,
    output logic                      pipe_free_valid,
    output logic       [WB_IDX_W-1:0] pipe_free_idx,
    input  logic                      pipe_alloc_valid,
    input  line_addr_t                pipe_alloc_addr,
    input  logic                      pipe_alloc_use_resv,
    input  logic                      pipe_resv_return,
    input  logic       [  WB_CNT_W:0] pipe_pool_claims,
    input  logic       [WB_CNT_W-1:0] pipe_pool_claims_t4,
    input  logic                      pipe_pool_grant,
    input  logic                      pipe_maint_done,
    input  set_idx_t                  pipe_maint_set,
    input  logic                      resv_req,
    output logic                      resv_gnt,
    input  line_addr_t                resv_check_addr,
    output logic                      resv_check_hit,
    input  logic                      victim_valid,
    input  line_out_t                 victim_line,
    output logic                      dn_req_valid,
    input  logic                      dn_req_ready,
    output logic       [  M_ID_W-1:0] dn_req_id,
    output line_addr_t                dn_req_addr,
    output line_t                     dn_req_data,
    input  logic                      dn_b_valid,
    input  logic       [  M_ID_W-1:0] dn_b_id,
    input  logic       [         1:0] dn_b_resp,
    output logic       [WB_CNT_W-1:0] status_pool_avail,
    output logic                      maint_pending,
    output logic                      wb_err_valid,
    output line_addr_t                wb_err_addr
);

  // UNIT INTERFACES
  coo_wb_if pipe ();
  coo_resv_if resv ();
  coo_line_out_if victim ();
  coo_dn_wr_if dn ();
  coo_status_if status ();

  assign pipe_pool_avail = pipe.pool_avail;
  assign pipe_free_valid = pipe.free_valid;
  assign pipe_free_idx = pipe.free_idx;
  assign pipe.alloc_valid = pipe_alloc_valid;
  assign pipe.alloc_addr = pipe_alloc_addr;
  assign pipe.alloc_use_resv = pipe_alloc_use_resv;
  assign pipe.resv_return = pipe_resv_return;
  assign pipe.pool_claims = pipe_pool_claims;
  assign pipe.pool_claims_t4 = pipe_pool_claims_t4;
  assign pipe.pool_grant = pipe_pool_grant;
  assign pipe.maint_done = pipe_maint_done;
  assign pipe.maint_set = pipe_maint_set;

  assign resv.req = resv_req;
  assign resv_gnt = resv.gnt;
  assign resv.check_addr = resv_check_addr;
  assign resv_check_hit = resv.check_hit;

  assign victim.valid = victim_valid;
  assign victim.line = victim_line;

  assign dn_req_valid = dn.req_valid;
  assign dn.req_ready = dn_req_ready;
  assign dn_req_id = dn.req_id;
  assign dn_req_addr = dn.req_addr;
  assign dn_req_data = dn.req_data;
  assign dn.b_valid = dn_b_valid;
  assign dn.b_id = dn_b_id;
  assign dn.b_resp = dn_b_resp;

  assign status_pool_avail = status.pool_avail;

  // UNIT
  coo_wb_buf u_wb_buf (
      .clk(clk),
      .rst_n(rst_n),
      .pipe(pipe),
      .resv(resv),
      .victim(victim),
      .dn(dn),
      .status_out(status),
      .maint_pending(maint_pending),
      .wb_err_valid(wb_err_valid),
      .wb_err_addr(wb_err_addr)
  );

endmodule
