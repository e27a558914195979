// Pop, push, flush and downstream rules of the block allocator.
module coo_mcc_alloc_chk
  import coo_pkg::AXI_DATA_W;
  import coo_pkg::AXI_STRB_W;
  import coo_mcc_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pop_valid,
    input class_t                     pop_class,
    input logic                       pop_ack,
    input class_t                     pop_got_class,
    input logic                       push_valid,
    input logic                       push_ready,
    input block_t                     push_block,
    input class_t                     push_class,
    input logic                       push_put,
    input logic                       push_drop,
    input logic      [          32:0] push_total,   // FL_COUNT + FL_CACHED of the pushed class
    input logic      [          31:0] push_cap,
    input logic      [   CLASSES-1:0] xfer_busy,
    input logic                       sw_push_valid,
    input logic                       sw_push_ready,
    input logic                       fl_flush,
    input logic                       fl_busy,
    input logic                       ar_valid,
    input logic                       ar_ready,
    input logic      [   DN_ID_W-1:0] ar_id,
    input mem_addr_t                  ar_addr,
    input logic      [  DN_LEN_W-1:0] ar_len,
    input logic                       r_valid,
    input logic      [   DN_ID_W-1:0] r_id,
    input logic                       aw_valid,
    input logic                       aw_ready,
    input logic      [   DN_ID_W-1:0] aw_id,
    input mem_addr_t                  aw_addr,
    input logic      [  DN_LEN_W-1:0] aw_len,
    input logic                       w_valid,
    input logic                       w_ready,
    input logic      [AXI_DATA_W-1:0] w_data,
    input logic      [AXI_STRB_W-1:0] w_strb,
    input logic                       w_last,
    input logic                       b_valid,
    input logic      [   DN_ID_W-1:0] b_id
);

  logic [CLASSES-1:0] reading_q;
  logic [CLASSES-1:0] writing_q;
  logic               ar_fire;
  logic               aw_fire;
  logic               pop_waiting_q;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assign ar_fire = ar_valid && ar_ready;
  assign aw_fire = aw_valid && aw_ready;

  // TRANSFERS IN FLIGHT PER LIST
  // A write counts from its AW to its B, so a refill that overtakes a spill's B is caught.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading_q <= '0;
      writing_q <= '0;
      pop_waiting_q <= 1'b0;
    end else begin
      for (int list = 0; list < CLASSES; list++) begin
        if (ar_fire && ar_id == DN_ID_W'(list)) begin
          reading_q[list] <= 1'b1;
        end else if (r_valid && r_id == DN_ID_W'(list)) begin
          reading_q[list] <= 1'b0;
        end
        if (aw_fire && aw_id == DN_ID_W'(list)) begin
          writing_q[list] <= 1'b1;
        end else if (b_valid && b_id == DN_ID_W'(list)) begin
          writing_q[list] <= 1'b0;
        end
      end
      pop_waiting_q <= pop_valid && !pop_ack;
    end
  end

  // ENGINE PORT
  a_pop_ack_held :
  assert property (pop_ack |-> pop_valid)
  else $error("pop acknowledged without a pop");

  a_pop_ack_pulse :
  assert property (pop_ack |=> !pop_ack)
  else $error("pop acknowledged twice");

  a_pop_class :
  assert property (pop_ack |-> pop_got_class >= pop_class)
  else $error("pop of class %0d got class %0d", pop_class, pop_got_class);

  a_push_ready :
  assert property (push_ready |-> push_valid)
  else $error("push ready without a push");

  a_push_held :
  assert property (push_valid && !push_ready |=> push_valid && $stable({push_block, push_class}))
  else $error("engine push dropped or changed before ready");

  // One cap rule for engine pushes, the one FL_PUSH follows
  a_push_put_or_drop :
  assert property (push_ready |-> push_put != push_drop)
  else $error("engine push both put and dropped, or neither");

  a_push_drop_at_cap :
  assert property (push_drop |-> push_total >= 33'(push_cap))
  else $error("engine push dropped with %0d of %0d numbers", push_total, push_cap);

  a_push_put_below_cap :
  assert property (push_put |-> push_total < 33'(push_cap))
  else $error("engine push taken with %0d of %0d numbers", push_total, push_cap);

  a_sw_push_pulse :
  assert property (sw_push_ready |-> sw_push_valid ##1 !sw_push_ready)
  else $error("software push answered without a push or twice");

  // FLUSH
  a_flush_busy :
  assert property (fl_flush |=> fl_busy)
  else $error("flush started without busy");

  // DOWNSTREAM
  a_ar_held :
  assert property (ar_valid && !ar_ready |=> ar_valid && $stable({ar_id, ar_addr, ar_len}))
  else $error("AR dropped or changed before ready");

  a_aw_held :
  assert property (aw_valid && !aw_ready |=> aw_valid && $stable({aw_id, aw_addr, aw_len}))
  else $error("AW dropped or changed before ready");

  a_w_held :
  assert property (w_valid && !w_ready |=> w_valid && $stable({w_data, w_strb, w_last}))
  else $error("W dropped or changed before ready");

  a_one_beat :
  assert property ((!ar_valid || ar_len == '0 && ar_addr[4:0] == '0) && (!aw_valid || aw_len == '0 && aw_addr[4:0] == '0)
      && (!w_valid || w_last))
  else $error("free-list transfer of more than one aligned beat");

  a_known_ids :
  assert property ((!ar_valid || ar_id < DN_ID_W'(CLASSES)) && (!aw_valid || aw_id < DN_ID_W'(CLASSES)))
  else $error("free-list transfer with an unknown ID");

  a_one_transfer_per_list :
  assert property ((!ar_fire || !reading_q[ar_id[1:0]] && !writing_q[ar_id[1:0]])
      && (!aw_fire || !reading_q[aw_id[1:0]] && !writing_q[aw_id[1:0]]))
  else $error("second transfer of one list in flight");

  // The in-flight level covers every transfer that the port shows
  a_xfer_busy_covers :
  assert property ((!ar_valid || xfer_busy[ar_id[1:0]]) && (!aw_valid || xfer_busy[aw_id[1:0]]))
  else $error("free-list transfer in flight without its busy level");

  for (genvar list = 0; list < CLASSES; list++) begin : g_busy
    a_xfer_busy_held :
    assert property (reading_q[list] || writing_q[list] |-> xfer_busy[list])
    else $error("list %0d busy level low while its transfer is in flight", list);
  end

  a_words_strobed :
  assert property (w_valid |-> w_strb != '0)
  else $error("spill beat without strobes");

  c_pop_waits :
  cover property (pop_waiting_q && pop_ack);

endmodule

bind coo_mcc_alloc coo_mcc_alloc_chk u_alloc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .pop_valid    (pool.pop_valid),
    .pop_class    (pool.pop_class),
    .pop_ack      (pool.pop_ack),
    .pop_got_class(pool.pop_got_class),
    .push_valid   (pool.push_valid),
    .push_ready   (pool.push_ready),
    .push_block   (pool.push_block),
    .push_class   (pool.push_class),
    .push_put     (engine_put),
    .push_drop    (engine_drop),
    .push_total   (33'(cached[pool.push_class]) + 33'(mem_count[pool.push_class])),
    .push_cap     (fl_regs.cfg[pool.push_class].cap),
    .xfer_busy    (fl_regs.xfer_busy),
    .sw_push_valid(fl_regs.push_valid),
    .sw_push_ready(fl_regs.push_ready),
    .fl_flush     (ctl.fl_flush),
    .fl_busy      (ctl.fl_busy),
    .ar_valid     (dn.ar_valid),
    .ar_ready     (dn.ar_ready),
    .ar_id        (dn.ar_id),
    .ar_addr      (dn.ar_addr),
    .ar_len       (dn.ar_len),
    .r_valid      (dn.r_valid),
    .r_id         (dn.r_id),
    .aw_valid     (dn.aw_valid),
    .aw_ready     (dn.aw_ready),
    .aw_id        (dn.aw_id),
    .aw_addr      (dn.aw_addr),
    .aw_len       (dn.aw_len),
    .w_valid      (dn.w_valid),
    .w_ready      (dn.w_ready),
    .w_data       (dn.w_data),
    .w_strb       (dn.w_strb),
    .w_last       (dn.w_last),
    .b_valid      (dn.b_valid),
    .b_id         (dn.b_id)
);
