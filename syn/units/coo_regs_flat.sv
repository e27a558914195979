// Register block with its unit interfaces as flat ports, for layout on its own.
module coo_regs_flat
  import coo_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic        [               APB_ADDR_W-1:0] s_apb_paddr,
    input  logic                                        s_apb_psel,
    input  logic                                        s_apb_penable,
    input  logic                                        s_apb_pwrite,
    input  logic        [               APB_DATA_W-1:0] s_apb_pwdata,
    input  logic        [                          3:0] s_apb_pstrb,
    input  logic        [                          2:0] s_apb_pprot,
    output logic        [               APB_DATA_W-1:0] s_apb_prdata,
    output logic                                        s_apb_pready,
    output logic                                        s_apb_pslverr,
    output logic                                        irq,
    output cfg_t                                        cfg,
    output logic                                        maint_op_valid,
    output op_t                                         maint_op_op,
    input  logic                                        maint_op_ready,
    input  res_t                                        res_res,
    input  set_tags_t                                   res_set_tags,
    input  free_map_t                                   res_free_map,
    input  logic                                        status_init_done,
    input  logic        [                    MSHRS-1:0] status_mshr_busy,
    input  logic        [                    MSHRS-1:0] status_mshr_open,
    input  logic        [                 WB_CNT_W-1:0] status_pool_avail,
    input  logic                                        status_engine_busy,
    input  logic                                        status_engine_hold_mshr,
    input  logic                                        status_engine_hold_maint,
    input  logic                                        status_pool_turn_valid,
    input  op_src_t                                     status_pool_turn_src,
    input  logic        [                 TAG_ID_W-1:0] status_pool_turn_tag,
    input  logic                                        status_lock_valid,
    input  set_idx_t                                    status_lock_set,
    input  logic                                        status_resv_valid,
    input  set_idx_t                                    status_resv_set,
    input  logic                                        maint_wb_pending,
    input  logic                                        fill_err_valid,
    input  line_addr_t                                  fill_err_addr,
    input  logic                                        wb_err_valid,
    input  line_addr_t                                  wb_err_addr,
    input  logic                                        delta_valid,
    input  logic signed [coo_tp_pkg::LINES_DELTA_W-1:0] lines_delta,
    input  logic signed [ coo_tp_pkg::SEGS_DELTA_W-1:0] segs_delta,
    input  logic                                        compaction_done,
    input  logic                                        compaction_stall
);

  // UNIT INTERFACES
  coo_op_if maint_op ();
  coo_res_if res ();
  coo_status_if status ();

  assign maint_op_valid = maint_op.valid;
  assign maint_op_op = maint_op.op;
  assign maint_op.ready = maint_op_ready;

  assign res.res = res_res;
  assign res.set_tags = res_set_tags;
  assign res.free_map = res_free_map;

  assign status.init_done = status_init_done;
  assign status.mshr_busy = status_mshr_busy;
  assign status.mshr_open = status_mshr_open;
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
  coo_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq),
      .cfg(cfg),
      .maint_op(maint_op),
      .res(res),
      .fill_err_valid(fill_err_valid),
      .fill_err_addr(fill_err_addr),
      .wb_err_valid(wb_err_valid),
      .wb_err_addr(wb_err_addr),
      .status(status),
      .maint_wb_pending(maint_wb_pending),
      .delta_valid(delta_valid),
      .lines_delta(lines_delta),
      .segs_delta(segs_delta),
      .compaction_done(compaction_done),
      .compaction_stall(compaction_stall)
  );

endmodule
