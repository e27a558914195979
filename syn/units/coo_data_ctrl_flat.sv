// Data array controller with its unit interfaces as flat ports, for layout on its own.
module coo_data_ctrl_flat
  import coo_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               fg_valid,
    input  fg_req_t                            fg_req,
    input  logic                               fg_next_valid,
    input  fg_req_t                            fg_next_req,
    output logic                               fg_stall,
    input  logic     [BANKS-1:0]               bg_valid,
    input  logic     [BANKS-1:0]               bg_write,
    input  logic     [BANKS-1:0]               bg_force_grant,
    input  set_idx_t                           bg_set,
    input  logic     [BANKS-1:0][         3:0] bg_row,
    input  logic     [BANKS-1:0]               bg_next_valid,
    input  logic     [BANKS-1:0]               bg_next_write,
    input  logic     [BANKS-1:0]               bg_next_force_grant,
    input  logic     [BANKS-1:0][         3:0] bg_next_row,
    input  logic     [BANKS-1:0][SEG_BITS-1:0] bg_next_wdata,
    output logic     [BANKS-1:0]               bg_grant,
    output logic     [BANKS-1:0]               bg_rvalid,
    output logic     [BANKS-1:0][SEG_BITS-1:0] bg_rdata,
    output logic                               rd_ret_valid,
    output rd_ret_t                            rd_ret_ret
);

  // UNIT INTERFACES
  coo_fg_if fg ();
  coo_bg_if bg ();
  coo_rdret_if rd_ret ();

  assign fg.valid = fg_valid;
  assign fg.req = fg_req;
  assign fg.next_valid = fg_next_valid;
  assign fg.next_req = fg_next_req;
  assign fg_stall = fg.stall;

  assign bg.valid = bg_valid;
  assign bg.write = bg_write;
  assign bg.force_grant = bg_force_grant;
  assign bg.set = bg_set;
  assign bg.row = bg_row;
  assign bg.next_valid = bg_next_valid;
  assign bg.next_write = bg_next_write;
  assign bg.next_force_grant = bg_next_force_grant;
  assign bg.next_row = bg_next_row;
  assign bg.next_wdata = bg_next_wdata;
  assign bg_grant = bg.grant;
  assign bg_rvalid = bg.rvalid;
  assign bg_rdata = bg.rdata;

  assign rd_ret_valid = rd_ret.valid;
  assign rd_ret_ret = rd_ret.ret;

  // UNIT
  coo_data_ctrl u_data_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .fg(fg),
      .bg(bg),
      .rd_ret(rd_ret)
  );

endmodule
