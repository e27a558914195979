// Controller repack engine with its unit interfaces as flat ports, for layout on its own.
module coo_mcc_repack_flat
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              trigger_valid,
    input  rp_trigger_t       trigger_trigger,
    output logic              trigger_busy,
    output logic              rp_op_valid,
    output rp_op_t            rp_op_op,
    input  logic              rp_op_ready,
    input  logic              rp_op_done,
    output logic              rp_dp_cmd_valid,
    input  logic              rp_dp_cmd_ready,
    output rp_dp_cmd_t        rp_dp_cmd,
    input  logic              rp_dp_gather_valid,
    input  rp_gather_t        rp_dp_gather,
    input  logic              rp_dp_wdone_valid,
    input  page_line_t        rp_dp_wdone_line,
    input  logic        [1:0] rp_dp_wdone_resp,
    output page_t             rp_dp_drain_page,
    input  logic              rp_dp_drain_busy,
    output logic              pool_pop_valid,
    output class_t            pool_pop_class,
    input  logic              pool_pop_ack,
    input  block_t            pool_pop_block,
    input  class_t            pool_pop_got_class,
    output logic              pool_push_valid,
    input  logic              pool_push_ready,
    output block_t            pool_push_block,
    output class_t            pool_push_class,
    output logic              rp_done_valid,
    output mcc_done_t         rp_done_done,
    output logic              ctl_rp_idle,
    output mcc_err_t          event_out_err,
    output mcc_count_t        event_out_count
);

  // UNIT INTERFACES
  coo_mcc_trigger_if trigger ();
  coo_mcc_rp_op_if rp_op ();
  coo_mcc_rp_dp_if rp_dp ();
  coo_mcc_pool_if pool ();
  coo_mcc_done_if rp_done ();
  coo_mcc_ctl_if ctl ();
  coo_mcc_event_if event_out ();

  assign trigger.valid = trigger_valid;
  assign trigger.trigger = trigger_trigger;
  assign trigger_busy = trigger.busy;

  assign rp_op_valid = rp_op.valid;
  assign rp_op_op = rp_op.op;
  assign rp_op.ready = rp_op_ready;
  assign rp_op.done = rp_op_done;

  assign rp_dp_cmd_valid = rp_dp.cmd_valid;
  assign rp_dp.cmd_ready = rp_dp_cmd_ready;
  assign rp_dp_cmd = rp_dp.cmd;
  assign rp_dp.gather_valid = rp_dp_gather_valid;
  assign rp_dp.gather = rp_dp_gather;
  assign rp_dp.wdone_valid = rp_dp_wdone_valid;
  assign rp_dp.wdone_line = rp_dp_wdone_line;
  assign rp_dp.wdone_resp = rp_dp_wdone_resp;
  assign rp_dp_drain_page = rp_dp.drain_page;
  assign rp_dp.drain_busy = rp_dp_drain_busy;

  assign pool_pop_valid = pool.pop_valid;
  assign pool_pop_class = pool.pop_class;
  assign pool.pop_ack = pool_pop_ack;
  assign pool.pop_block = pool_pop_block;
  assign pool.pop_got_class = pool_pop_got_class;
  assign pool_push_valid = pool.push_valid;
  assign pool.push_ready = pool_push_ready;
  assign pool_push_block = pool.push_block;
  assign pool_push_class = pool.push_class;

  assign rp_done_valid = rp_done.valid;
  assign rp_done_done = rp_done.done;

  assign ctl_rp_idle = ctl.rp_idle;

  assign event_out_err = event_out.err;
  assign event_out_count = event_out.count;

  // UNIT
  coo_mcc_repack u_repack (
      .clk(clk),
      .rst_n(rst_n),
      .trigger(trigger),
      .rp_op(rp_op),
      .rp_dp(rp_dp),
      .pool(pool),
      .rp_done(rp_done),
      .ctl(ctl),
      .event_out(event_out)
  );

endmodule
