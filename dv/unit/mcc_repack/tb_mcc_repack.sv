// Repack engine with flat ports for the pipeline, data path and allocator stand-ins.
module tb_mcc_repack
  import coo_pkg::SIZE_W;
  import coo_pkg::line_t;
  import coo_mcc_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // Trigger
    input  logic                        trigger_valid,
    input  logic       [ REQ_IDX_W-1:0] trigger_tag,
    input  page_t                       trigger_page,
    input  page_line_t                  trigger_line,
    input  logic       [    SIZE_W-1:0] trigger_size,
    input  line_t                       trigger_payload,
    input  logic       [MD_ENTRY_W-1:0] trigger_entry,
    input  class_t                      trigger_need_class,
    output logic                        busy,
    output logic                        rp_idle,
    // Metadata operation
    output logic                        op_valid,
    input  logic                        op_ready,
    output logic                        op_kind,
    output page_t                       op_page,
    output logic       [MD_ENTRY_W-1:0] op_entry,
    input  logic                        op_done,
    // Data path
    output logic                        cmd_valid,
    input  logic                        cmd_ready,
    output logic                        cmd_write,
    output page_line_t                  cmd_line,
    output mem_addr_t                   cmd_addr,
    output logic       [    SIZE_W-1:0] cmd_size,
    output line_t                       cmd_payload,
    input  logic                        gather_valid,
    input  page_line_t                  gather_line,
    input  line_t                       gather_payload,
    input  logic       [           1:0] gather_resp,
    input  logic                        wdone_valid,
    input  page_line_t                  wdone_line,
    input  logic       [           1:0] wdone_resp,
    output page_t                       drain_page,
    input  logic                        drain_busy,
    // Allocator
    output logic                        pop_valid,
    output class_t                      pop_class,
    input  logic                        pop_ack,
    input  block_t                      pop_block,
    input  class_t                      pop_got_class,
    output logic                        push_valid,
    input  logic                        push_ready,
    output block_t                      push_block,
    output class_t                      push_class,
    // Completion and events
    output logic                        done_valid,
    output logic       [ REQ_IDX_W-1:0] done_tag,
    output logic       [           1:0] done_resp,
    output logic                        err_valid,
    output logic       [           3:0] err_code,
    output mem_addr_t                   err_addr,
    output logic                        count_repack,
    output logic                        count_map_valid,
    output class_t                      count_map_class,
    output logic                        count_unmap_valid,
    output class_t                      count_unmap_class
);

  coo_mcc_trigger_if trigger ();
  coo_mcc_rp_op_if rp_op ();
  coo_mcc_rp_dp_if rp_dp ();
  coo_mcc_pool_if pool ();
  coo_mcc_done_if rp_done ();
  coo_mcc_ctl_if ctl ();
  coo_mcc_event_if event_out ();

  // TRIGGER
  assign trigger.valid = trigger_valid;
  assign trigger.trigger.tag = trigger_tag;
  assign trigger.trigger.page = trigger_page;
  assign trigger.trigger.line = trigger_line;
  assign trigger.trigger.size = trigger_size;
  assign trigger.trigger.payload = trigger_payload;
  assign trigger.trigger.entry = md_entry_t'(trigger_entry);
  assign trigger.trigger.need_class = trigger_need_class;
  assign busy = trigger.busy;
  assign rp_idle = ctl.rp_idle;

  // METADATA OPERATION
  assign op_valid = rp_op.valid;
  assign rp_op.ready = op_ready;
  assign op_kind = rp_op.op.kind;
  assign op_page = rp_op.op.page;
  assign op_entry = rp_op.op.entry;
  assign rp_op.done = op_done;

  // DATA PATH
  assign cmd_valid = rp_dp.cmd_valid;
  assign rp_dp.cmd_ready = cmd_ready;
  assign cmd_write = rp_dp.cmd.write;
  assign cmd_line = rp_dp.cmd.line;
  assign cmd_addr = rp_dp.cmd.addr;
  assign cmd_size = rp_dp.cmd.size;
  assign cmd_payload = rp_dp.cmd.payload;
  assign rp_dp.gather_valid = gather_valid;
  assign rp_dp.gather.line = gather_line;
  assign rp_dp.gather.payload = gather_payload;
  assign rp_dp.gather.resp = gather_resp;
  assign rp_dp.wdone_valid = wdone_valid;
  assign rp_dp.wdone_line = wdone_line;
  assign rp_dp.wdone_resp = wdone_resp;
  assign drain_page = rp_dp.drain_page;
  assign rp_dp.drain_busy = drain_busy;

  // ALLOCATOR
  assign pop_valid = pool.pop_valid;
  assign pop_class = pool.pop_class;
  assign pool.pop_ack = pop_ack;
  assign pool.pop_block = pop_block;
  assign pool.pop_got_class = pop_got_class;
  assign push_valid = pool.push_valid;
  assign pool.push_ready = push_ready;
  assign push_block = pool.push_block;
  assign push_class = pool.push_class;
  assign pool.avail = '0;
  assign pool.empty = '0;
  assign pool.refilling = 1'b0;

  // COMPLETION AND EVENTS
  assign done_valid = rp_done.valid;
  assign done_tag = rp_done.done.tag;
  assign done_resp = rp_done.done.resp;
  assign err_valid = event_out.err.valid;
  assign err_code = event_out.err.code;
  assign err_addr = event_out.err.addr;
  assign count_repack = event_out.count.repack;
  assign count_map_valid = event_out.count.map_valid;
  assign count_map_class = event_out.count.map_class;
  assign count_unmap_valid = event_out.count.unmap_valid;
  assign count_unmap_class = event_out.count.unmap_class;

  // UNUSED CONTROL
  assign ctl.hold = 1'b0;
  assign ctl.fe_idle = 1'b1;
  assign ctl.md_format = 1'b0;
  assign ctl.md_flush = 1'b0;
  assign ctl.md_busy = 1'b0;
  assign ctl.fl_flush = 1'b0;
  assign ctl.fl_busy = 1'b0;

  coo_mcc_repack u_repack (
      .clk      (clk),
      .rst_n    (rst_n),
      .trigger  (trigger),
      .rp_op    (rp_op),
      .rp_dp    (rp_dp),
      .pool     (pool),
      .rp_done  (rp_done),
      .ctl      (ctl),
      .event_out(event_out)
  );

endmodule
