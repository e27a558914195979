// Controller register block with its unit interfaces as flat ports, for layout on its own.
module coo_mcc_regs_flat
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic       [APB_ADDR_W-1:0]       s_apb_paddr,
    input  logic                              s_apb_psel,
    input  logic                              s_apb_penable,
    input  logic                              s_apb_pwrite,
    input  logic       [APB_DATA_W-1:0]       s_apb_pwdata,
    input  logic       [           3:0]       s_apb_pstrb,
    input  logic       [           2:0]       s_apb_pprot,
    output logic       [APB_DATA_W-1:0]       s_apb_prdata,
    output logic                              s_apb_pready,
    output logic                              s_apb_pslverr,
    output mcc_cfg_t                          cfg,
    output logic                              irq,
    output logic                              ctl_hold,
    input  logic                              ctl_fe_idle,
    input  logic                              ctl_rp_idle,
    output logic                              ctl_md_format,
    output logic                              ctl_md_flush,
    input  logic                              ctl_md_busy,
    output logic                              ctl_fl_flush,
    input  logic                              ctl_fl_busy,
    output fl_cfg_t    [   CLASSES-1:0]       fl_regs_cfg,
    output logic       [   CLASSES-1:0][31:0] fl_regs_low_water,
    output logic                              fl_regs_count_wr_valid,
    output class_t                            fl_regs_count_wr_class,
    output logic       [          31:0]       fl_regs_count_wr_value,
    output logic       [   CLASSES-1:0]       fl_regs_setup_wr,
    output logic                              fl_regs_push_valid,
    input  logic                              fl_regs_push_ready,
    input  logic                              fl_regs_push_ok,
    output class_t                            fl_regs_push_class,
    output logic       [          31:0]       fl_regs_push_value,
    input  logic       [   CLASSES-1:0][31:0] fl_regs_mem_count,
    input  logic       [   CLASSES-1:0][ 4:0] fl_regs_cached_count,
    input  logic       [   CLASSES-1:0]       fl_regs_below_low,
    input  logic       [   CLASSES-1:0]       fl_regs_xfer_busy,
    input  mcc_err_t                          meta_event_err,
    input  mcc_count_t                        meta_event_count,
    input  mcc_err_t                          data_event_err,
    input  mcc_count_t                        data_event_count,
    input  mcc_err_t                          repack_event_err,
    input  mcc_count_t                        repack_event_count,
    input  mcc_err_t                          pool_event_err,
    input  mcc_count_t                        pool_event_count
);

  // UNIT INTERFACES
  coo_mcc_ctl_if ctl ();
  coo_mcc_fl_regs_if fl_regs ();
  coo_mcc_event_if meta_event ();
  coo_mcc_event_if data_event ();
  coo_mcc_event_if repack_event ();
  coo_mcc_event_if pool_event ();

  assign ctl_hold = ctl.hold;
  assign ctl.fe_idle = ctl_fe_idle;
  assign ctl.rp_idle = ctl_rp_idle;
  assign ctl_md_format = ctl.md_format;
  assign ctl_md_flush = ctl.md_flush;
  assign ctl.md_busy = ctl_md_busy;
  assign ctl_fl_flush = ctl.fl_flush;
  assign ctl.fl_busy = ctl_fl_busy;

  assign fl_regs_cfg = fl_regs.cfg;
  assign fl_regs_low_water = fl_regs.low_water;
  assign fl_regs_count_wr_valid = fl_regs.count_wr_valid;
  assign fl_regs_count_wr_class = fl_regs.count_wr_class;
  assign fl_regs_count_wr_value = fl_regs.count_wr_value;
  assign fl_regs_setup_wr = fl_regs.setup_wr;
  assign fl_regs_push_valid = fl_regs.push_valid;
  assign fl_regs.push_ready = fl_regs_push_ready;
  assign fl_regs.push_ok = fl_regs_push_ok;
  assign fl_regs_push_class = fl_regs.push_class;
  assign fl_regs_push_value = fl_regs.push_value;
  assign fl_regs.mem_count = fl_regs_mem_count;
  assign fl_regs.cached_count = fl_regs_cached_count;
  assign fl_regs.below_low = fl_regs_below_low;
  assign fl_regs.xfer_busy = fl_regs_xfer_busy;

  assign meta_event.err = meta_event_err;
  assign meta_event.count = meta_event_count;

  assign data_event.err = data_event_err;
  assign data_event.count = data_event_count;

  assign repack_event.err = repack_event_err;
  assign repack_event.count = repack_event_count;

  assign pool_event.err = pool_event_err;
  assign pool_event.count = pool_event_count;

  // UNIT
  coo_mcc_regs u_regs (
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
      .cfg(cfg),
      .ctl(ctl),
      .fl_regs(fl_regs),
      .meta_event(meta_event),
      .data_event(data_event),
      .repack_event(repack_event),
      .pool_event(pool_event),
      .irq(irq)
  );

endmodule
