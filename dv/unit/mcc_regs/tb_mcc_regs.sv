// Flat-port wrapper of the controller's register block.
module tb_mcc_regs
  import coo_pkg::APB_ADDR_W;
  import coo_pkg::APB_DATA_W;
  import coo_mcc_pkg::*;
#(
    localparam int unsigned UNITS = 4  // meta, data, repack, pool
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic [                APB_ADDR_W-1:0] s_apb_paddr,
    input  logic                                  s_apb_psel,
    input  logic                                  s_apb_penable,
    input  logic                                  s_apb_pwrite,
    input  logic [                APB_DATA_W-1:0] s_apb_pwdata,
    input  logic [                           3:0] s_apb_pstrb,
    input  logic [                           2:0] s_apb_pprot,
    output logic [                APB_DATA_W-1:0] s_apb_prdata,
    output logic                                  s_apb_pready,
    output logic                                  s_apb_pslverr,
    output logic                                  irq,
    output logic                                  cfg_enable,
    output logic                                  cfg_comp_en,
    output logic [                MEM_ADDR_W-1:0] cfg_md_base,
    output logic [              PAGE_COUNT_W-1:0] cfg_page_count,
    output logic                                  hold,
    input  logic                                  fe_idle,
    input  logic                                  rp_idle,
    output logic                                  md_format,
    output logic                                  md_flush,
    input  logic                                  md_busy,
    output logic                                  fl_flush,
    input  logic                                  fl_busy,
    output logic [      CLASSES*MEM_ADDR_W-1:0] fl_base,
    output logic [              CLASSES*32-1:0] fl_cap,
    output logic [              CLASSES*32-1:0] fl_low_water,
    output logic                                  count_wr_valid,
    output logic [                   CLASS_W-1:0] count_wr_class,
    output logic [                          31:0] count_wr_value,
    output logic [                   CLASSES-1:0] setup_wr,
    output logic                                  push_valid,
    input  logic                                  push_ready,
    input  logic                                  push_ok,
    output logic [                   CLASS_W-1:0] push_class,
    output logic [                          31:0] push_value,
    input  logic [              CLASSES*32-1:0] mem_count,
    input  logic [               CLASSES*5-1:0] cached_count,
    input  logic [                   CLASSES-1:0] below_low,
    input  logic [                   CLASSES-1:0] xfer_busy,
    input  logic [                     UNITS-1:0] err_valid,
    input  logic [                   UNITS*4-1:0] err_code,
    input  logic [        UNITS*MEM_ADDR_W-1:0] err_addr,
    input  logic [                     UNITS-1:0] md_hit,
    input  logic [                     UNITS-1:0] md_miss,
    input  logic [                     UNITS-1:0] inflation,
    input  logic [                     UNITS-1:0] repack,
    input  logic [                     UNITS-1:0] pool_empty,
    input  logic [                     UNITS-1:0] map_valid,
    input  logic [             UNITS*CLASS_W-1:0] map_class,
    input  logic [                     UNITS-1:0] unmap_valid,
    input  logic [             UNITS*CLASS_W-1:0] unmap_class
);

  mcc_cfg_t cfg;
  coo_mcc_ctl_if ctl ();
  coo_mcc_fl_regs_if fl_regs ();
  coo_mcc_event_if events[UNITS] ();

  // CONFIGURATION
  assign cfg_enable = cfg.enable;
  assign cfg_comp_en = cfg.comp_en;
  assign cfg_md_base = cfg.md_base;
  assign cfg_page_count = cfg.page_count;

  // COMMANDS
  assign hold = ctl.hold;
  assign ctl.fe_idle = fe_idle;
  assign ctl.rp_idle = rp_idle;
  assign md_format = ctl.md_format;
  assign md_flush = ctl.md_flush;
  assign ctl.md_busy = md_busy;
  assign fl_flush = ctl.fl_flush;
  assign ctl.fl_busy = fl_busy;

  // FREE LISTS
  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      fl_base[cls*MEM_ADDR_W+:MEM_ADDR_W] = fl_regs.cfg[cls].base;
      fl_cap[cls*32+:32] = fl_regs.cfg[cls].cap;
      fl_low_water[cls*32+:32] = fl_regs.low_water[cls];
      fl_regs.mem_count[cls] = mem_count[cls*32+:32];
      fl_regs.cached_count[cls] = cached_count[cls*5+:5];
    end
  end

  assign fl_regs.below_low = below_low;
  assign fl_regs.xfer_busy = xfer_busy;
  assign setup_wr = fl_regs.setup_wr;
  assign count_wr_valid = fl_regs.count_wr_valid;
  assign count_wr_class = fl_regs.count_wr_class;
  assign count_wr_value = fl_regs.count_wr_value;
  assign push_valid = fl_regs.push_valid;
  assign fl_regs.push_ready = push_ready;
  assign fl_regs.push_ok = push_ok;
  assign push_class = fl_regs.push_class;
  assign push_value = fl_regs.push_value;

  // EVENTS
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    assign events[unit].err.valid = err_valid[unit];
    assign events[unit].err.code = err_code_t'(err_code[unit*4+:4]);
    assign events[unit].err.addr = err_addr[unit*MEM_ADDR_W+:MEM_ADDR_W];
    assign events[unit].count.md_hit = md_hit[unit];
    assign events[unit].count.md_miss = md_miss[unit];
    assign events[unit].count.inflation = inflation[unit];
    assign events[unit].count.repack = repack[unit];
    assign events[unit].count.pool_empty = pool_empty[unit];
    assign events[unit].count.map_valid = map_valid[unit];
    assign events[unit].count.map_class = map_class[unit*CLASS_W+:CLASS_W];
    assign events[unit].count.unmap_valid = unmap_valid[unit];
    assign events[unit].count.unmap_class = unmap_class[unit*CLASS_W+:CLASS_W];
  end

  coo_mcc_regs u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .cfg          (cfg),
      .ctl          (ctl),
      .fl_regs      (fl_regs),
      .meta_event   (events[0]),
      .data_event   (events[1]),
      .repack_event (events[2]),
      .pool_event   (events[3]),
      .irq          (irq)
  );

endmodule
