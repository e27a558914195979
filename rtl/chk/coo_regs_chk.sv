// APB protocol, maintenance hand-shake and interrupt rules of the register block.
module coo_regs_chk
  import coo_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic      [APB_ADDR_W-1:0] paddr,
    input logic                       psel,
    input logic                       penable,
    input logic                       pwrite,
    input logic      [APB_DATA_W-1:0] pwdata,
    input logic      [           3:0] pstrb,
    input logic      [           2:0] pprot,
    input logic                       pready,
    input logic                       pslverr,
    input logic                       maint_valid,
    input logic                       maint_ready,
    input op_t                        maint,
    input logic                       result_valid,
    input op_src_t                    result_src,
    input res_kind_t                  result_res,
    input logic                       maint_busy,
    input logic                       irq,
    input logic      [           1:0] irq_status,
    input logic      [           1:0] irq_enable
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic setup;
  logic waiting;
  logic maint_result;
  logic maint_in_flight;

  assign setup = psel && !penable;
  assign waiting = psel && penable && !pready;
  assign maint_result = result_valid && result_src == SRC_MAINT;

  // APB SEQUENCING
  a_enable_selected :
  assert property (penable |-> psel)
  else $error("PENABLE without PSEL");

  a_setup_then_access :
  assert property (setup |=> psel && penable)
  else $error("setup phase not followed by an access phase");

  a_setup_stable :
  assert property (setup |=> $stable({paddr, pwrite, pwdata, pstrb, pprot}))
  else $error("transfer changed between setup and access phase");

  a_wait_stable :
  assert property (waiting |=> psel && penable && $stable({paddr, pwrite, pwdata, pstrb, pprot}))
  else $error("transfer dropped or changed while PREADY is low");

  // The response is loaded in the cycle before, so an access phase must follow a setup phase or a
  // wait state of the same transfer.
  a_access_follows_setup :
  assert property (psel && penable |-> $past(psel && (!penable || !pready)))
  else $error("access phase not preceded by its setup phase");

  a_error_in_access :
  assert property (pslverr |-> psel && penable && pready)
  else $error("PSLVERR outside the last cycle of an access phase");

  // PREADY is checked at the falling edge after a rising edge with rst_n low, so the property keeps no
  // history from before the first clock. From a random start Verilator takes a clock that starts high
  // as a rising edge at time 0, through which PREADY keeps its random value, so an edge counts only
  // after a falling edge has been seen.
  bit clock_fell;
  bit reset_edge;  // rst_n low at the last counted rising edge
  initial begin
    clock_fell = 1'b0;
    reset_edge = 1'b0;
  end
  always @(negedge clk) clock_fell <= 1'b1;
  always @(posedge clk) reset_edge <= clock_fell && !rst_n;

  a_not_ready_in_reset :
  assert property (@(negedge clk) disable iff (1'b0) reset_edge |-> !pready)
  else $error("PREADY high during reset");

  // MAINTENANCE OPERATION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_in_flight <= 1'b0;
    end else if (maint_valid && maint_ready) begin
      maint_in_flight <= 1'b1;
    end else if (maint_result) begin
      maint_in_flight <= 1'b0;
    end
  end

  a_maint_held :
  assert property (maint_valid && !maint_ready |=> maint_valid && $stable(maint))
  else $error("maintenance operation dropped or changed before ready");

  a_maint_fields :
  assert property (maint_valid |-> maint.kind == OP_MAINT && maint.src == SRC_MAINT)
  else $error("maintenance operation of kind %0d from source %0d", maint.kind, maint.src);

  a_maint_busy :
  assert property (maint_valid || maint_in_flight |-> maint_busy)
  else $error("BUSY low while a maintenance operation is outstanding");

  a_maint_one :
  assert property (maint_valid |-> !maint_in_flight)
  else $error("second maintenance operation before the first was resolved");

  a_maint_result :
  assert property (maint_result |-> maint_in_flight && result_res inside {RES_DONE, RES_REPLAY})
  else $error("maintenance resolution %0d with none outstanding or of a wrong kind", result_res);

  // INTERRUPT
  a_irq_level :
  assert property (##1 irq == $past(|(irq_status & irq_enable)))
  else $error("irq does not follow IRQ_STATUS and IRQ_ENABLE");

endmodule

bind coo_regs coo_regs_chk u_regs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .paddr       (s_apb_paddr),
    .psel        (s_apb_psel),
    .penable     (s_apb_penable),
    .pwrite      (s_apb_pwrite),
    .pwdata      (s_apb_pwdata),
    .pstrb       (s_apb_pstrb),
    .pprot       (s_apb_pprot),
    .pready      (s_apb_pready),
    .pslverr     (s_apb_pslverr),
    .maint_valid (maint_op.valid),
    .maint_ready (maint_op.ready),
    .maint       (maint_op.op),
    .result_valid(res.res.valid),
    .result_src  (res.res.src),
    .result_res  (res.res.res),
    .maint_busy  (maint_busy),
    .irq         (irq),
    .irq_status  (irq_status_q),
    .irq_enable  (irq_enable_q)
);
