// Metadata pipeline harness with flat ports for the testbench.
module tb_mcc_meta
  import coo_pkg::AXI_DATA_W;
  import coo_pkg::AXI_STRB_W;
  import coo_mcc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  mem_addr_t                    md_base,
    input  page_count_t                  page_count,
    input  logic                         lookup_valid,
    input  mcc_lookup_t                  lookup_op,
    output logic                         lookup_ready,
    output logic                         result_valid,
    output mcc_result_t                  result,
    output mcc_retry_t                   retry,
    input  logic                         dp_space,
    output logic                         dp_valid,
    output dp_cmd_t                      dp_cmd,
    input  logic                         trigger_busy,
    output logic                         trigger_valid,
    output rp_trigger_t                  trigger,
    input  logic                         rp_valid,
    input  rp_op_t                       rp_op,
    output logic                         rp_ready,
    output logic                         rp_done,
    input  logic        [   CLASSES-1:0] pool_avail,
    input  logic        [   CLASSES-1:0] pool_empty,
    input  logic                         pool_refilling,
    input  logic                         md_format,
    input  logic                         md_flush,
    output logic                         md_busy,
    output logic                         ar_valid,
    input  logic                         ar_ready,
    output logic        [   DN_ID_W-1:0] ar_id,
    output mem_addr_t                    ar_addr,
    output logic        [  DN_LEN_W-1:0] ar_len,
    input  logic                         r_valid,
    input  logic        [   DN_ID_W-1:0] r_id,
    input  logic        [AXI_DATA_W-1:0] r_data,
    input  logic        [           1:0] r_resp,
    input  logic                         r_last,
    output logic                         aw_valid,
    input  logic                         aw_ready,
    output logic        [   DN_ID_W-1:0] aw_id,
    output mem_addr_t                    aw_addr,
    output logic        [  DN_LEN_W-1:0] aw_len,
    output logic                         w_valid,
    input  logic                         w_ready,
    output logic        [AXI_DATA_W-1:0] w_data,
    output logic        [AXI_STRB_W-1:0] w_strb,
    output logic                         w_last,
    input  logic                         b_valid,
    input  logic        [   DN_ID_W-1:0] b_id,
    input  logic        [           1:0] b_resp,
    output mcc_err_t                     err,
    output mcc_count_t                   count
);

  coo_mcc_lookup_if lookup ();
  coo_mcc_result_if result_bus ();
  coo_mcc_dp_cmd_if dp ();
  coo_mcc_trigger_if trig ();
  coo_mcc_rp_op_if rp ();
  coo_mcc_pool_if pool ();
  coo_mcc_dn_if dn ();
  coo_mcc_ctl_if ctl ();
  coo_mcc_event_if events ();

  mcc_cfg_t cfg;

  always_comb begin
    cfg            = '0;
    cfg.enable     = 1'b1;
    cfg.md_base    = md_base;
    cfg.page_count = page_count;
  end

  // FRONT END AND DATA PATH SIDE
  assign lookup.valid = lookup_valid;
  assign lookup.op = lookup_op;
  assign lookup_ready = lookup.ready;
  assign result_valid = result_bus.valid;
  assign result = result_bus.result;
  assign retry = result_bus.retry;
  assign dp.space = dp_space;
  assign dp_valid = dp.valid;
  assign dp_cmd = dp.cmd;

  // REPACK ENGINE AND ALLOCATOR SIDE
  assign trig.busy = trigger_busy;
  assign trigger_valid = trig.valid;
  assign trigger = trig.trigger;
  assign rp.valid = rp_valid;
  assign rp.op = rp_op;
  assign rp_ready = rp.ready;
  assign rp_done = rp.done;
  assign pool.avail = pool_avail;
  assign pool.empty = pool_empty;
  assign pool.refilling = pool_refilling;
  assign pool.pop_valid = 1'b0;
  assign pool.pop_class = '0;
  assign pool.push_valid = 1'b0;
  assign pool.push_block = '0;
  assign pool.push_class = '0;

  // REGISTERS SIDE
  assign ctl.md_format = md_format;
  assign ctl.md_flush = md_flush;
  assign md_busy = ctl.md_busy;
  assign err = events.err;
  assign count = events.count;

  // DOWNSTREAM
  assign ar_valid = dn.ar_valid;
  assign dn.ar_ready = ar_ready;
  assign ar_id = dn.ar_id;
  assign ar_addr = dn.ar_addr;
  assign ar_len = dn.ar_len;
  assign dn.r_valid = r_valid;
  assign dn.r_id = r_id;
  assign dn.r_data = r_data;
  assign dn.r_resp = r_resp;
  assign dn.r_last = r_last;
  assign aw_valid = dn.aw_valid;
  assign dn.aw_ready = aw_ready;
  assign aw_id = dn.aw_id;
  assign aw_addr = dn.aw_addr;
  assign aw_len = dn.aw_len;
  assign w_valid = dn.w_valid;
  assign dn.w_ready = w_ready;
  assign w_data = dn.w_data;
  assign w_strb = dn.w_strb;
  assign w_last = dn.w_last;
  assign dn.b_valid = b_valid;
  assign dn.b_id = b_id;
  assign dn.b_resp = b_resp;

  coo_mcc_meta u_meta (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .lookup   (lookup),
      .result   (result_bus),
      .dp_cmd   (dp),
      .trigger  (trig),
      .rp_op    (rp),
      .pool     (pool),
      .dn       (dn),
      .ctl      (ctl),
      .event_out(events)
  );

endmodule
