// APB register port; the register map is not built yet, so every access errors.
module coo_regs
  import coo_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic            [APB_ADDR_W-1:0] s_apb_paddr,
    input  logic                             s_apb_psel,
    input  logic                             s_apb_penable,
    input  logic                             s_apb_pwrite,
    input  logic            [APB_DATA_W-1:0] s_apb_pwdata,
    input  logic            [           3:0] s_apb_pstrb,
    input  logic            [           2:0] s_apb_pprot,
    output logic            [APB_DATA_W-1:0] s_apb_prdata,
    output logic                             s_apb_pready,
    output logic                             s_apb_pslverr,
    output logic                             irq,
    output cfg_t                             cfg,
           coo_op_if.source                  maint_op,
           coo_res_if.sink                   res,
    input  logic                             fill_err_valid,
    input  line_addr_t                       fill_err_addr,
    input  logic                             wb_err_valid,
    input  line_addr_t                       wb_err_addr
);

  // APB RESPONSE
  // PREADY is registered so that it stays low while reset is asserted.
  logic ready_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign s_apb_pready   = ready_q;
  assign s_apb_pslverr  = s_apb_psel & s_apb_penable & ready_q;
  assign s_apb_prdata   = '0;
  assign irq            = 1'b0;

  // FIXED CONFIGURATION
  assign cfg.alloc_en   = 1'b1;
  assign cfg.comp_en    = 1'b0;
  assign cfg.compact_en = 1'b1;

  // NO MAINTENANCE
  assign maint_op.valid = 1'b0;
  assign maint_op.op    = '0;

  // Inputs that the full register block will use.
  logic unused_inputs;
  assign unused_inputs = ^{s_apb_paddr, s_apb_pwrite, s_apb_pwdata, s_apb_pstrb, s_apb_pprot,
                           maint_op.ready, res.res, res.set_tags, res.free_map, fill_err_valid,
                           fill_err_addr, wb_err_valid, wb_err_addr};

endmodule
