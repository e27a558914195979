// Flat-port wrapper of the data array controller.
module tb_data_ctrl
  import coo_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          fg_valid,
    input  logic                          fg_write,
    input  set_idx_t                      fg_set,
    input  logic     [     SEG_IDX_W-1:0] fg_start,
    input  logic     [        SIZE_W-1:0] fg_size,
    input  line_t                         fg_data,
    input  logic     [               1:0] fg_dst,
    input  logic     [      TAG_ID_W-1:0] fg_dst_idx,
    output logic                          fg_stall,
    input  logic                          fg_next_valid,
    input  logic                          fg_next_write,
    input  set_idx_t                      fg_next_set,
    input  logic     [     SEG_IDX_W-1:0] fg_next_start,
    input  logic     [        SIZE_W-1:0] fg_next_size,
    input  line_t                         fg_next_data,
    input  logic     [         BANKS-1:0] bg_valid,
    input  logic     [         BANKS-1:0] bg_write,
    input  logic     [         BANKS-1:0] bg_force_grant,
    input  set_idx_t                      bg_set,
    input  logic     [       4*BANKS-1:0] bg_row,
    input  logic     [         BANKS-1:0] bg_next_valid,
    input  logic     [         BANKS-1:0] bg_next_write,
    input  logic     [         BANKS-1:0] bg_next_force_grant,
    input  logic     [       4*BANKS-1:0] bg_next_row,
    input  logic     [BANKS*SEG_BITS-1:0] bg_next_wdata,
    output logic     [         BANKS-1:0] bg_grant,
    output logic     [         BANKS-1:0] bg_rvalid,
    output logic     [BANKS*SEG_BITS-1:0] bg_rdata,
    output logic                          ret_valid,
    output line_t                         ret_data,
    output logic     [        SIZE_W-1:0] ret_size,
    output logic     [               1:0] ret_dst,
    output logic     [      TAG_ID_W-1:0] ret_dst_idx
);

  coo_fg_if fg ();
  coo_bg_if bg ();
  coo_rdret_if rd_ret ();

  // FOREGROUND
  assign fg.valid = fg_valid;
  assign fg.req.pass = 1'b0;
  assign fg.req.write = fg_write;
  assign fg.req.set = fg_set;
  assign fg.req.start = fg_start;
  assign fg.req.size = fg_size;
  assign fg.req.data = fg_data;
  assign fg.req.dst = data_dst_t'(fg_dst);
  assign fg.req.dst_idx = fg_dst_idx;
  assign fg_stall = fg.stall;

  always_comb begin
    fg.next_req = '0;
    fg.next_req.write = fg_next_write;
    fg.next_req.set = fg_next_set;
    fg.next_req.start = fg_next_start;
    fg.next_req.size = fg_next_size;
    fg.next_req.data = fg_next_data;
  end

  assign fg.next_valid = fg_next_valid;

  // BACKGROUND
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

  // READ RETURN
  assign ret_valid = rd_ret.valid;
  assign ret_data = rd_ret.ret.data;
  assign ret_size = rd_ret.ret.size;
  assign ret_dst = rd_ret.ret.dst;
  assign ret_dst_idx = rd_ret.ret.dst_idx;

  coo_data_ctrl u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .fg    (fg),
      .bg    (bg),
      .rd_ret(rd_ret)
  );

endmodule
