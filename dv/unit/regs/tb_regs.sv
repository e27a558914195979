// Flat-port wrapper of the register block.
module tb_regs
  import coo_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic       [APB_ADDR_W-1:0] s_apb_paddr,
    input  logic                        s_apb_psel,
    input  logic                        s_apb_penable,
    input  logic                        s_apb_pwrite,
    input  logic       [APB_DATA_W-1:0] s_apb_pwdata,
    input  logic       [           3:0] s_apb_pstrb,
    input  logic       [           2:0] s_apb_pprot,
    output logic       [APB_DATA_W-1:0] s_apb_prdata,
    output logic                        s_apb_pready,
    output logic                        s_apb_pslverr,
    output logic                        irq,
    output logic                        cfg_alloc_en,
    output logic                        cfg_comp_en,
    output logic                        cfg_compact_en,
    output logic                        maint_valid,
    input  logic                        maint_ready,
    output logic       [           3:0] maint_kind,
    output logic       [           2:0] maint_src,
    output line_addr_t                  maint_addr,
    output logic       [     WAY_W-1:0] maint_way,
    output logic                        maint_flush,
    output logic                        maint_rest_zero,
    input  logic                        res_valid,
    input  logic       [           2:0] res_src,
    input  logic       [           3:0] res_kind,
    input  logic       [           2:0] res_res,
    input  logic       [           3:0] res_reason,
    input  logic                        init_done,
    input  logic       [  WB_CNT_W-1:0] pool_avail,
    input  logic                        engine_busy,
    input  logic                        pool_turn_valid,
    input  op_src_t                     pool_turn_src,
    input  logic                        lock_valid,
    input  set_idx_t                    lock_set,
    input  logic                        resv_valid,
    input  set_idx_t                    resv_set,
    input  logic                        fill_err_valid,
    input  line_addr_t                  fill_err_addr,
    input  logic                        wb_err_valid,
    input  line_addr_t                  wb_err_addr,
    input  logic                        delta_valid,
    input  logic       [           6:0] lines_delta,
    input  logic       [           7:0] segs_delta,
    input  logic                        compaction_done,
    input  logic                        compaction_stall
);

  coo_op_if maint_op ();
  coo_res_if res_bus ();
  coo_status_if status ();
  cfg_t cfg;

  // CONFIGURATION
  assign cfg_alloc_en = cfg.alloc_en;
  assign cfg_comp_en = cfg.comp_en;
  assign cfg_compact_en = cfg.compact_en;

  // MAINTENANCE OPERATION
  op_t rest;

  assign maint_valid = maint_op.valid;
  assign maint_op.ready = maint_ready;
  assign maint_kind = maint_op.op.kind;
  assign maint_src = maint_op.op.src;
  assign maint_addr = maint_op.op.addr;
  assign maint_way = maint_op.op.way;
  assign maint_flush = maint_op.op.flush;

  always_comb begin
    rest = maint_op.op;
    rest.kind = op_kind_t'(0);
    rest.src = op_src_t'(0);
    rest.addr = '0;
    rest.way = '0;
    rest.flush = 1'b0;
  end

  assign maint_rest_zero = rest == '0;

  // RESOLUTIONS
  always_comb begin
    res_bus.res = '0;
    res_bus.res.valid = res_valid;
    res_bus.res.src = op_src_t'(res_src);
    res_bus.res.kind = op_kind_t'(res_kind);
    res_bus.res.res = res_kind_t'(res_res);
    res_bus.res.reason = rsn_t'(res_reason);
  end

  assign res_bus.set_tags = '0;
  assign res_bus.free_map = '0;

  // STATUS
  assign status.init_done = init_done;
  assign status.mshr_busy = '0;
  assign status.pool_avail = pool_avail;
  assign status.engine_busy = engine_busy;
  assign status.engine_hold_mshr = 1'b0;
  assign status.engine_hold_maint = 1'b0;
  assign status.pool_turn_valid = pool_turn_valid;
  assign status.pool_turn_src = pool_turn_src;
  assign status.pool_turn_tag = '0;
  assign status.lock_valid = lock_valid;
  assign status.lock_set = lock_set;
  assign status.resv_valid = resv_valid;
  assign status.resv_set = resv_set;

  coo_regs u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq),
      .cfg             (cfg),
      .maint_op        (maint_op),
      .res             (res_bus),
      .status          (status),
      .fill_err_valid  (fill_err_valid),
      .fill_err_addr   (fill_err_addr),
      .wb_err_valid    (wb_err_valid),
      .wb_err_addr     (wb_err_addr),
      .delta_valid     (delta_valid),
      .lines_delta     (lines_delta),
      .segs_delta      (segs_delta),
      .compaction_done (compaction_done),
      .compaction_stall(compaction_stall)
  );

endmodule
