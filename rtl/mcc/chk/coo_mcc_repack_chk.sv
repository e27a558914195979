// Sequencing of the repack engine: one page at a time, fresh block, install after every write-out.
module coo_mcc_repack_chk
  import coo_mcc_pkg::*;
#(
    localparam int unsigned PENDING_W = PAGE_LINE_W + 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             trigger_valid,
    input logic             busy,
    input logic             pop_valid,
    input class_t           pop_class,
    input logic             pop_ack,
    input block_t           pop_block,
    input class_t           pop_got_class,
    input logic             push_valid,
    input logic             push_ready,
    input block_t           push_block,
    input class_t           push_class,
    input logic             cmd_valid,
    input logic             cmd_ready,
    input rp_dp_cmd_t       cmd,
    input logic             gather_valid,
    input logic             wdone_valid,
    input logic             drain_busy,
    input logic             op_valid,
    input logic             op_ready,
    input rp_op_t           op,
    input logic             op_done,
    input logic             done_valid,
    input logic       [1:0] done_resp,
    input logic             err_valid,
    input logic             failed,
    input block_t           old_block,
    input class_t           old_class,
    input logic             old_mapped
);

  logic                      active_q;
  logic                      popped_q;
  logic                      drained_q;
  logic                      installed_q;
  logic                      unlocked_q;
  logic                      answered_q;
  block_t                    new_block_q;
  class_t                    new_class_q;
  logic      [PENDING_W-1:0] gathers_q;
  logic      [PENDING_W-1:0] writes_q;
  logic                      cmd_fire;
  mem_addr_t                 new_base;
  mem_addr_t                 old_base;
  logic      [MEM_ADDR_W:0]  cmd_end;  // one bit wider, as a block may end at the top of memory

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assign cmd_fire = cmd_valid && cmd_ready;
  assign new_base = {new_block_q, {BLOCK_SHIFT{1'b0}}};
  assign old_base = {old_block, {BLOCK_SHIFT{1'b0}}};
  assign cmd_end  = {1'b0, cmd.addr} + (MEM_ADDR_W + 1)'({cmd.size, 4'b0000});

  // REPACK PROGRESS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      popped_q <= 1'b0;
      drained_q <= 1'b0;
      installed_q <= 1'b0;
      unlocked_q <= 1'b0;
      answered_q <= 1'b0;
      gathers_q <= '0;
      writes_q <= '0;
    end else begin
      // The answer of one repack and the trigger of the next can meet in one cycle.
      if (done_valid) begin
        answered_q <= 1'b1;
      end
      if (trigger_valid) begin
        active_q <= 1'b1;
        popped_q <= 1'b0;
        drained_q <= 1'b0;
        installed_q <= 1'b0;
        unlocked_q <= 1'b0;
        answered_q <= 1'b0;
      end else if (!busy) begin
        active_q <= 1'b0;
      end
      if (pop_ack) begin
        popped_q <= 1'b1;
      end
      if (popped_q && !drain_busy) begin
        drained_q <= 1'b1;
      end
      if (op_valid && op_ready && op.kind == RPOP_INSTALL) begin
        installed_q <= 1'b1;
      end
      if (op_valid && op_ready && op.kind == RPOP_UNLOCK) begin
        unlocked_q <= 1'b1;
      end
      gathers_q <= gathers_q + PENDING_W'(cmd_fire && !cmd.write) - PENDING_W'(gather_valid);
      writes_q  <= writes_q + PENDING_W'(cmd_fire && cmd.write) - PENDING_W'(wdone_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (pop_ack) begin
      new_block_q <= pop_block;
      new_class_q <= pop_got_class;
    end
  end

  // ONE PAGE AT A TIME
  a_trigger_when_idle :
  assert property (trigger_valid |-> !busy)
  else $error("trigger while the engine holds a page");

  a_busy_after_trigger :
  assert property (trigger_valid |=> busy)
  else $error("trigger not taken");

  a_busy_until_answered :
  assert property (active_q && !busy |-> answered_q || done_valid)
  else $error("engine idle before the write was answered");

  a_one_answer :
  assert property (done_valid |-> !answered_q)
  else $error("second answer for one trigger");

  // HANDSHAKES
  a_pop_held :
  assert property (pop_valid && !pop_ack |=> pop_valid && $stable(pop_class))
  else $error("pop dropped or changed before its acknowledge");

  a_cmd_held :
  assert property (cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd))
  else $error("data path command dropped or changed before ready");

  a_push_held :
  assert property (push_valid && !push_ready |=> push_valid && $stable({push_block, push_class}))
  else $error("push dropped or changed before ready");

  a_op_held :
  assert property (op_valid && !op_ready |=> op_valid && $stable(op))
  else $error("metadata operation dropped or changed before ready");

  a_no_stray_response :
  assert property ((!gather_valid || gathers_q != '0) && (!wdone_valid || writes_q != '0))
  else $error("data path response with nothing in flight");

  // ORDER OF THE STEPS
  a_access_after_pop_and_drain :
  assert property (cmd_valid |-> popped_q && drained_q)
  else $error("data path access before the block or before the drain");

  // A command loaded in the cycle of a failing response still goes out, so the error is taken a cycle late.
  a_write_after_gather :
  assert property (cmd_valid && cmd.write && !$past(cmd_valid && !cmd_ready) |-> gathers_q == '0 && !$past(failed))
  else $error("write-out while gathers are in flight or after an error");

  a_install_after_writes :
  assert property (op_valid && op.kind == RPOP_INSTALL |-> writes_q == '0 && gathers_q == '0 && !cmd_valid && !failed)
  else $error("install before every write-out completed");

  a_unlock_after_accesses :
  assert property (op_valid && op.kind == RPOP_UNLOCK |-> writes_q == '0 && gathers_q == '0 && !cmd_valid && failed)
  else $error("unlock with accesses in flight or without an error");

  a_old_push_after_install :
  assert property (push_valid && !failed |-> installed_q && push_block == old_block && push_class == old_class
      && old_mapped)
  else $error("old block pushed before the install, or a wrong block");

  a_new_push_on_abandon :
  assert property (push_valid && failed |-> push_block == new_block_q && push_class == new_class_q && !unlocked_q)
  else $error("abandon pushed a block other than the new one");

  a_op_done_expected :
  assert property (op_done |-> installed_q || unlocked_q || (op_valid && op_ready))
  else $error("metadata operation done without an operation");

  a_answer_after_op :
  assert property (done_valid |-> installed_q || unlocked_q)
  else $error("answer before the metadata operation");

  a_answer_resp :
  assert property (done_valid |-> (done_resp == 2'b00) == !failed)
  else $error("answer %0d does not match the outcome", done_resp);

  a_error_on_abandon :
  assert property (done_valid && failed |-> err_valid)
  else $error("abandoned repack without an error event");

  // ADDRESSES INSIDE THE BLOCKS
  a_write_in_new_block :
  assert property (cmd_valid && cmd.write |-> cmd.addr >= new_base && cmd_end <= {1'b0, new_base} + (MEM_ADDR_W + 1)'(class_bytes(
      new_class_q
  )))
  else $error("write-out at %h outside the new block", cmd.addr);

  a_gather_in_old_block :
  assert property (cmd_valid && !cmd.write |-> old_mapped && cmd.addr >= old_base && cmd_end <= {1'b0, old_base} + (MEM_ADDR_W + 1)'(class_bytes(
      old_class
  )))
  else $error("gather at %h outside the old block", cmd.addr);

  a_sizes :
  assert property (cmd_valid |-> cmd.size != '0 && cmd.size <= 3'd4)
  else $error("data path command of size %0d", cmd.size);

  c_abandon :
  cover property (done_valid && failed);

  c_class_change :
  cover property (done_valid && !failed && old_mapped && new_class_q != old_class);

endmodule

bind coo_mcc_repack coo_mcc_repack_chk u_repack_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .trigger_valid(trigger.valid),
    .busy         (trigger.busy),
    .pop_valid    (pool.pop_valid),
    .pop_class    (pool.pop_class),
    .pop_ack      (pool.pop_ack),
    .pop_block    (pool.pop_block),
    .pop_got_class(pool.pop_got_class),
    .push_valid   (pool.push_valid),
    .push_ready   (pool.push_ready),
    .push_block   (pool.push_block),
    .push_class   (pool.push_class),
    .cmd_valid    (rp_dp.cmd_valid),
    .cmd_ready    (rp_dp.cmd_ready),
    .cmd          (rp_dp.cmd),
    .gather_valid (rp_dp.gather_valid),
    .wdone_valid  (rp_dp.wdone_valid),
    .drain_busy   (rp_dp.drain_busy),
    .op_valid     (rp_op.valid),
    .op_ready     (rp_op.ready),
    .op           (rp_op.op),
    .op_done      (rp_op.done),
    .done_valid   (rp_done.valid),
    .done_resp    (rp_done.done.resp),
    .err_valid    (event_out.err.valid),
    .failed       (failed_q),
    .old_block    (old_block_q),
    .old_class    (old_class_q),
    .old_mapped   (old_mapped_q)
);
