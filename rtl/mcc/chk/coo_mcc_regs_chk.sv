// APB protocol, command sequencing and free-list hand-shakes of the controller's register block.
module coo_mcc_regs_chk
  import coo_pkg::APB_ADDR_W;
  import coo_pkg::APB_DATA_W;
  import coo_mcc_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic               [APB_ADDR_W-1:0] paddr,
    input logic                                psel,
    input logic                                penable,
    input logic                                pwrite,
    input logic               [APB_DATA_W-1:0] pwdata,
    input logic               [           3:0] pstrb,
    input logic               [           2:0] pprot,
    input logic                                pready,
    input logic                                pslverr,
    input logic                                ready_after_reset,
    input logic                                enable,
    input mem_addr_t                           md_base,
    input page_count_t                         page_count,
    input fl_cfg_t            [   CLASSES-1:0] fl_cfg,
    input logic                                hold,
    input logic                                fe_idle,
    input logic                                rp_idle,
    input logic                                md_format,
    input logic                                md_flush,
    input logic                                md_busy,
    input logic                                fl_flush,
    input logic                                fl_busy,
    input logic                                cmd_busy,
    input logic                                count_wr_valid,
    input class_t                              count_wr_class,
    input logic               [   CLASSES-1:0] setup_wr,
    input logic               [   CLASSES-1:0] xfer_busy,
    input logic                                push_valid,
    input logic                                push_ready,
    input class_t                              push_class,
    input logic               [          31:0] push_value,
    input logic                                irq,
    input logic               [           5:0] irq_status,
    input logic               [           5:0] irq_enable
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic setup;
  logic waiting;
  logic start;

  assign setup = psel && !penable;
  assign waiting = psel && penable && !pready;
  assign start = md_format || md_flush || fl_flush;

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

  a_error_in_access :
  assert property (pslverr |-> psel && penable && pready)
  else $error("PSLVERR outside the last cycle of an access phase");

  // Out of reset only a software push may hold a transfer.
  a_wait_only_for_push :
  assert property (waiting && ready_after_reset |-> push_valid)
  else $error("PREADY low with no push outstanding");

  // PREADY is checked at the falling edge after a rising edge with rst_n low, so the property keeps
  // no history from before the first clock.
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

  // COMMANDS
  a_start_one_cycle :
  assert property (start |=> !start)
  else $error("command start held for more than one cycle");

  a_start_drained :
  assert property (start |-> hold && cmd_busy && $past(fe_idle && rp_idle))
  else $error("command started before the front end and the repack engine were idle");

  a_format_or_flush :
  assert property (!(md_format && md_flush))
  else $error("FORMAT and FLUSH started together in the metadata pipeline");

  a_hold_is_busy :
  assert property (hold == cmd_busy)
  else $error("hold and BUSY differ");

  a_md_busy_rises :
  assert property (md_format || md_flush |=> md_busy)
  else $error("metadata pipeline did not raise md_busy in the cycle after the start");

  a_fl_busy_rises :
  assert property (fl_flush |=> fl_busy)
  else $error("allocator did not raise fl_busy in the cycle after the start");

  a_done_after_units :
  assert property ($fell(cmd_busy) |-> $past(!md_busy && !fl_busy))
  else $error("BUSY fell while a unit was still busy");

  // SET-UP REGISTERS
  a_count_write_disabled :
  assert property (count_wr_valid |-> !enable && !cmd_busy)
  else $error("FL_COUNT written while enabled or busy");

  // A list's set-up is never written while its transfer is in flight, and such a write ends in error.
  logic   list_access;
  class_t list_class;

  assign list_access = psel && penable && pready && pwrite && paddr[11:7] == 5'b0001_0 && paddr[4] == 1'b0
      && paddr[1:0] == 2'b00;
  assign list_class = paddr[5+:CLASS_W];

  a_list_setup_idle :
  assert property ((setup_wr & xfer_busy) == '0 && !(count_wr_valid && xfer_busy[count_wr_class]))
  else $error("free-list set-up written while a transfer of the list is in flight");

  a_list_setup_refused :
  assert property (list_access && xfer_busy[list_class] |-> pslverr)
  else $error("write to the set-up of list %0d answered without PSLVERR during its transfer", list_class);

  a_setup_stable_enabled :
  assert property (enable && $past(enable) |-> $stable({md_base, page_count, fl_cfg}))
  else $error("table or free-list set-up changed while enabled");

  a_md_base_aligned :
  assert property (md_base[5:0] == '0)
  else $error("MD_BASE not 64-byte aligned");

  // SOFTWARE PUSH
  a_push_held :
  assert property (push_valid && !push_ready |=> push_valid && $stable({push_class, push_value}))
  else $error("push dropped or changed before ready");

  a_push_one :
  assert property (push_valid && push_ready |=> !push_valid)
  else $error("push offered again after its handshake");

  // INTERRUPT
  a_irq_level :
  assert property (irq == |(irq_status & irq_enable))
  else $error("irq does not follow IRQ_STATUS and IRQ_ENABLE");

endmodule

bind coo_mcc_regs coo_mcc_regs_chk u_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .paddr            (s_apb_paddr),
    .psel             (s_apb_psel),
    .penable          (s_apb_penable),
    .pwrite           (s_apb_pwrite),
    .pwdata           (s_apb_pwdata),
    .pstrb            (s_apb_pstrb),
    .pprot            (s_apb_pprot),
    .pready           (s_apb_pready),
    .pslverr          (s_apb_pslverr),
    .ready_after_reset(ready_q),
    .enable           (cfg.enable),
    .md_base          (cfg.md_base),
    .page_count       (cfg.page_count),
    .fl_cfg           (fl_regs.cfg),
    .hold             (ctl.hold),
    .fe_idle          (ctl.fe_idle),
    .rp_idle          (ctl.rp_idle),
    .md_format        (ctl.md_format),
    .md_flush         (ctl.md_flush),
    .md_busy          (ctl.md_busy),
    .fl_flush         (ctl.fl_flush),
    .fl_busy          (ctl.fl_busy),
    .cmd_busy         (cmd_busy),
    .count_wr_valid   (fl_regs.count_wr_valid),
    .count_wr_class   (fl_regs.count_wr_class),
    .setup_wr         (fl_regs.setup_wr),
    .xfer_busy        (fl_regs.xfer_busy),
    .push_valid       (fl_regs.push_valid),
    .push_ready       (fl_regs.push_ready),
    .push_class       (fl_regs.push_class),
    .push_value       (fl_regs.push_value),
    .irq              (irq),
    .irq_status       (irq_status_q),
    .irq_enable       (irq_enable_q)
);
