// Controller metadata pipeline with its unit interfaces as flat ports, for layout on its own.
module coo_mcc_meta_flat
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  mcc_cfg_t                     cfg,
    input  logic                         lookup_valid,
    input  mcc_lookup_t                  lookup_op,
    output logic                         lookup_ready,
    output logic                         result_valid,
    output mcc_result_t                  result_result,
    output mcc_retry_t                   result_retry,
    output logic                         dp_cmd_valid,
    output dp_cmd_t                      dp_cmd_cmd,
    input  logic                         dp_cmd_space,
    output logic                         trigger_valid,
    output rp_trigger_t                  trigger_trigger,
    input  logic                         trigger_busy,
    input  logic                         rp_op_valid,
    input  rp_op_t                       rp_op_op,
    output logic                         rp_op_ready,
    output logic                         rp_op_done,
    input  logic        [   CLASSES-1:0] pool_avail,
    input  logic        [   CLASSES-1:0] pool_empty,
    input  logic                         pool_refilling,
    output logic                         dn_ar_valid,
    input  logic                         dn_ar_ready,
    output logic        [   DN_ID_W-1:0] dn_ar_id,
    output mem_addr_t                    dn_ar_addr,
    output logic        [  DN_LEN_W-1:0] dn_ar_len,
    input  logic                         dn_r_valid,
    input  logic        [   DN_ID_W-1:0] dn_r_id,
    input  logic        [AXI_DATA_W-1:0] dn_r_data,
    input  logic        [           1:0] dn_r_resp,
    input  logic                         dn_r_last,
    output logic                         dn_aw_valid,
    input  logic                         dn_aw_ready,
    output logic        [   DN_ID_W-1:0] dn_aw_id,
    output mem_addr_t                    dn_aw_addr,
    output logic        [  DN_LEN_W-1:0] dn_aw_len,
    output logic                         dn_w_valid,
    input  logic                         dn_w_ready,
    output logic        [AXI_DATA_W-1:0] dn_w_data,
    output logic        [AXI_STRB_W-1:0] dn_w_strb,
    output logic                         dn_w_last,
    input  logic                         dn_b_valid,
    input  logic        [   DN_ID_W-1:0] dn_b_id,
    input  logic        [           1:0] dn_b_resp,
    input  logic                         ctl_md_format,
    input  logic                         ctl_md_flush,
    output logic                         ctl_md_busy,
    output mcc_err_t                     event_out_err,
    output mcc_count_t                   event_out_count
);

  // UNIT INTERFACES
  coo_mcc_lookup_if lookup ();
  coo_mcc_result_if result ();
  coo_mcc_dp_cmd_if dp_cmd ();
  coo_mcc_trigger_if trigger ();
  coo_mcc_rp_op_if rp_op ();
  coo_mcc_pool_if pool ();
  coo_mcc_dn_if dn ();
  coo_mcc_ctl_if ctl ();
  coo_mcc_event_if event_out ();

  assign lookup.valid = lookup_valid;
  assign lookup.op = lookup_op;
  assign lookup_ready = lookup.ready;

  assign result_valid = result.valid;
  assign result_result = result.result;
  assign result_retry = result.retry;

  assign dp_cmd_valid = dp_cmd.valid;
  assign dp_cmd_cmd = dp_cmd.cmd;
  assign dp_cmd.space = dp_cmd_space;

  assign trigger_valid = trigger.valid;
  assign trigger_trigger = trigger.trigger;
  assign trigger.busy = trigger_busy;

  assign rp_op.valid = rp_op_valid;
  assign rp_op.op = rp_op_op;
  assign rp_op_ready = rp_op.ready;
  assign rp_op_done = rp_op.done;

  assign pool.avail = pool_avail;
  assign pool.empty = pool_empty;
  assign pool.refilling = pool_refilling;

  assign dn_ar_valid = dn.ar_valid;
  assign dn.ar_ready = dn_ar_ready;
  assign dn_ar_id = dn.ar_id;
  assign dn_ar_addr = dn.ar_addr;
  assign dn_ar_len = dn.ar_len;
  assign dn.r_valid = dn_r_valid;
  assign dn.r_id = dn_r_id;
  assign dn.r_data = dn_r_data;
  assign dn.r_resp = dn_r_resp;
  assign dn.r_last = dn_r_last;
  assign dn_aw_valid = dn.aw_valid;
  assign dn.aw_ready = dn_aw_ready;
  assign dn_aw_id = dn.aw_id;
  assign dn_aw_addr = dn.aw_addr;
  assign dn_aw_len = dn.aw_len;
  assign dn_w_valid = dn.w_valid;
  assign dn.w_ready = dn_w_ready;
  assign dn_w_data = dn.w_data;
  assign dn_w_strb = dn.w_strb;
  assign dn_w_last = dn.w_last;
  assign dn.b_valid = dn_b_valid;
  assign dn.b_id = dn_b_id;
  assign dn.b_resp = dn_b_resp;

  assign ctl.md_format = ctl_md_format;
  assign ctl.md_flush = ctl_md_flush;
  assign ctl_md_busy = ctl.md_busy;

  assign event_out_err = event_out.err;
  assign event_out_count = event_out.count;

  // UNIT
  coo_mcc_meta u_meta (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .lookup(lookup),
      .result(result),
      .dp_cmd(dp_cmd),
      .trigger(trigger),
      .rp_op(rp_op),
      .pool(pool),
      .dn(dn),
      .ctl(ctl),
      .event_out(event_out)
  );

endmodule
