// Controller block allocator with its unit interfaces as flat ports, for layout on its own.
module coo_mcc_alloc_flat
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  mcc_cfg_t                          cfg,
    input  logic                              pool_pop_valid,
    input  class_t                            pool_pop_class,
    output logic                              pool_pop_ack,
    output block_t                            pool_pop_block,
    output class_t                            pool_pop_got_class,
    input  logic                              pool_push_valid,
    output logic                              pool_push_ready,
    input  block_t                            pool_push_block,
    input  class_t                            pool_push_class,
    output logic       [   CLASSES-1:0]       pool_avail,
    output logic       [   CLASSES-1:0]       pool_empty,
    output logic                              pool_refilling,
    input  fl_cfg_t    [   CLASSES-1:0]       fl_regs_cfg,
    input  logic       [   CLASSES-1:0][31:0] fl_regs_low_water,
    input  logic                              fl_regs_count_wr_valid,
    input  class_t                            fl_regs_count_wr_class,
    input  logic       [          31:0]       fl_regs_count_wr_value,
    input  logic       [   CLASSES-1:0]       fl_regs_setup_wr,
    input  logic                              fl_regs_push_valid,
    output logic                              fl_regs_push_ready,
    output logic                              fl_regs_push_ok,
    input  class_t                            fl_regs_push_class,
    input  logic       [          31:0]       fl_regs_push_value,
    output logic       [   CLASSES-1:0][31:0] fl_regs_mem_count,
    output logic       [   CLASSES-1:0][ 4:0] fl_regs_cached_count,
    output logic       [   CLASSES-1:0]       fl_regs_below_low,
    output logic       [   CLASSES-1:0]       fl_regs_xfer_busy,
    output logic                              dn_ar_valid,
    input  logic                              dn_ar_ready,
    output logic       [   DN_ID_W-1:0]       dn_ar_id,
    output mem_addr_t                         dn_ar_addr,
    output logic       [  DN_LEN_W-1:0]       dn_ar_len,
    input  logic                              dn_r_valid,
    input  logic       [   DN_ID_W-1:0]       dn_r_id,
    input  logic       [AXI_DATA_W-1:0]       dn_r_data,
    input  logic       [           1:0]       dn_r_resp,
    input  logic                              dn_r_last,
    output logic                              dn_aw_valid,
    input  logic                              dn_aw_ready,
    output logic       [   DN_ID_W-1:0]       dn_aw_id,
    output mem_addr_t                         dn_aw_addr,
    output logic       [  DN_LEN_W-1:0]       dn_aw_len,
    output logic                              dn_w_valid,
    input  logic                              dn_w_ready,
    output logic       [AXI_DATA_W-1:0]       dn_w_data,
    output logic       [AXI_STRB_W-1:0]       dn_w_strb,
    output logic                              dn_w_last,
    input  logic                              dn_b_valid,
    input  logic       [   DN_ID_W-1:0]       dn_b_id,
    input  logic       [           1:0]       dn_b_resp,
    input  logic                              ctl_fl_flush,
    output logic                              ctl_fl_busy,
    input  logic                              ctl_pool_waiting,
    output mcc_err_t                          event_out_err,
    output mcc_count_t                        event_out_count
);

  // UNIT INTERFACES
  coo_mcc_pool_if pool ();
  coo_mcc_fl_regs_if fl_regs ();
  coo_mcc_dn_if dn ();
  coo_mcc_ctl_if ctl ();
  coo_mcc_event_if event_out ();

  assign pool.pop_valid = pool_pop_valid;
  assign pool.pop_class = pool_pop_class;
  assign pool_pop_ack = pool.pop_ack;
  assign pool_pop_block = pool.pop_block;
  assign pool_pop_got_class = pool.pop_got_class;
  assign pool.push_valid = pool_push_valid;
  assign pool_push_ready = pool.push_ready;
  assign pool.push_block = pool_push_block;
  assign pool.push_class = pool_push_class;
  assign pool_avail = pool.avail;
  assign pool_empty = pool.empty;
  assign pool_refilling = pool.refilling;

  assign fl_regs.cfg = fl_regs_cfg;
  assign fl_regs.low_water = fl_regs_low_water;
  assign fl_regs.count_wr_valid = fl_regs_count_wr_valid;
  assign fl_regs.count_wr_class = fl_regs_count_wr_class;
  assign fl_regs.count_wr_value = fl_regs_count_wr_value;
  assign fl_regs.setup_wr = fl_regs_setup_wr;
  assign fl_regs.push_valid = fl_regs_push_valid;
  assign fl_regs_push_ready = fl_regs.push_ready;
  assign fl_regs_push_ok = fl_regs.push_ok;
  assign fl_regs.push_class = fl_regs_push_class;
  assign fl_regs.push_value = fl_regs_push_value;
  assign fl_regs_mem_count = fl_regs.mem_count;
  assign fl_regs_cached_count = fl_regs.cached_count;
  assign fl_regs_below_low = fl_regs.below_low;
  assign fl_regs_xfer_busy = fl_regs.xfer_busy;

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

  assign ctl.fl_flush = ctl_fl_flush;
  assign ctl_fl_busy = ctl.fl_busy;
  assign ctl.pool_waiting = ctl_pool_waiting;

  assign event_out_err = event_out.err;
  assign event_out_count = event_out.count;

  // UNIT
  coo_mcc_alloc u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .pool(pool),
      .fl_regs(fl_regs),
      .dn(dn),
      .ctl(ctl),
      .event_out(event_out)
  );

endmodule
