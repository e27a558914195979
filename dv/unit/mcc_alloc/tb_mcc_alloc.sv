// Block allocator with flat ports for the register, engine and memory stand-ins.
module tb_mcc_alloc
  import coo_pkg::AXI_DATA_W;
  import coo_pkg::AXI_STRB_W;
  import coo_mcc_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               enable,
    input  logic                               pool_waiting,
    // Registers
    input  logic      [CLASSES*MEM_ADDR_W-1:0] fl_base,
    input  logic      [        CLASSES*32-1:0] fl_cap,
    input  logic      [        CLASSES*32-1:0] low_water,
    input  logic                               count_wr_valid,
    input  class_t                             count_wr_class,
    input  logic      [                  31:0] count_wr_value,
    input  logic      [           CLASSES-1:0] setup_wr,
    input  logic                               sw_push_valid,
    output logic                               sw_push_ready,
    output logic                               sw_push_ok,
    input  class_t                             sw_push_class,
    input  logic      [                  31:0] sw_push_value,
    output logic      [        CLASSES*32-1:0] mem_count,
    output logic      [         CLASSES*5-1:0] cached_count,
    output logic      [           CLASSES-1:0] below_low,
    output logic      [           CLASSES-1:0] xfer_busy,
    input  logic                               fl_flush,
    output logic                               fl_busy,
    // Engine
    input  logic                               pop_valid,
    input  class_t                             pop_class,
    output logic                               pop_ack,
    output block_t                             pop_block,
    output class_t                             pop_got_class,
    input  logic                               push_valid,
    output logic                               push_ready,
    input  block_t                             push_block,
    input  class_t                             push_class,
    output logic      [           CLASSES-1:0] avail,
    output logic      [           CLASSES-1:0] empty,
    output logic                               refilling,
    // Memory
    output logic                               ar_valid,
    input  logic                               ar_ready,
    output logic      [           DN_ID_W-1:0] ar_id,
    output mem_addr_t                          ar_addr,
    output logic      [          DN_LEN_W-1:0] ar_len,
    input  logic                               r_valid,
    input  logic      [           DN_ID_W-1:0] r_id,
    input  logic      [        AXI_DATA_W-1:0] r_data,
    input  logic      [                   1:0] r_resp,
    input  logic                               r_last,
    output logic                               aw_valid,
    input  logic                               aw_ready,
    output logic      [           DN_ID_W-1:0] aw_id,
    output mem_addr_t                          aw_addr,
    output logic      [          DN_LEN_W-1:0] aw_len,
    output logic                               w_valid,
    input  logic                               w_ready,
    output logic      [        AXI_DATA_W-1:0] w_data,
    output logic      [        AXI_STRB_W-1:0] w_strb,
    output logic                               w_last,
    input  logic                               b_valid,
    input  logic      [           DN_ID_W-1:0] b_id,
    input  logic      [                   1:0] b_resp,
    // Errors
    output logic                               err_valid,
    output logic      [                   3:0] err_code,
    output mem_addr_t                          err_addr
);

  mcc_cfg_t cfg;
  coo_mcc_pool_if pool ();
  coo_mcc_fl_regs_if fl_regs ();
  coo_mcc_dn_if dn ();
  coo_mcc_ctl_if ctl ();
  coo_mcc_event_if event_out ();

  always_comb begin
    cfg = '0;
    cfg.enable = enable;
  end

  // REGISTERS
  always_comb begin
    for (int list = 0; list < CLASSES; list++) begin
      fl_regs.cfg[list].base  = fl_base[list*MEM_ADDR_W+:MEM_ADDR_W];
      fl_regs.cfg[list].cap   = fl_cap[list*32+:32];
      fl_regs.low_water[list] = low_water[list*32+:32];
      mem_count[list*32+:32]  = fl_regs.mem_count[list];
      cached_count[list*5+:5] = fl_regs.cached_count[list];
    end
  end

  assign fl_regs.count_wr_valid = count_wr_valid;
  assign fl_regs.count_wr_class = count_wr_class;
  assign fl_regs.count_wr_value = count_wr_value;
  assign fl_regs.setup_wr = setup_wr;
  assign fl_regs.push_valid = sw_push_valid;
  assign sw_push_ready = fl_regs.push_ready;
  assign sw_push_ok = fl_regs.push_ok;
  assign fl_regs.push_class = sw_push_class;
  assign fl_regs.push_value = sw_push_value;
  assign below_low = fl_regs.below_low;
  assign xfer_busy = fl_regs.xfer_busy;
  assign ctl.fl_flush = fl_flush;
  assign fl_busy = ctl.fl_busy;
  assign ctl.hold = 1'b0;
  assign ctl.fe_idle = 1'b1;
  assign ctl.pool_waiting = pool_waiting;
  assign ctl.rp_idle = 1'b1;
  assign ctl.md_format = 1'b0;
  assign ctl.md_flush = 1'b0;
  assign ctl.md_busy = 1'b0;

  // ENGINE
  assign pool.pop_valid = pop_valid;
  assign pool.pop_class = pop_class;
  assign pop_ack = pool.pop_ack;
  assign pop_block = pool.pop_block;
  assign pop_got_class = pool.pop_got_class;
  assign pool.push_valid = push_valid;
  assign push_ready = pool.push_ready;
  assign pool.push_block = push_block;
  assign pool.push_class = push_class;
  assign avail = pool.avail;
  assign empty = pool.empty;
  assign refilling = pool.refilling;

  // MEMORY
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

  // ERRORS
  assign err_valid = event_out.err.valid;
  assign err_code = event_out.err.code;
  assign err_addr = event_out.err.addr;

  coo_mcc_alloc u_alloc (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .pool     (pool),
      .fl_regs  (fl_regs),
      .dn       (dn),
      .ctl      (ctl),
      .event_out(event_out)
  );

endmodule
