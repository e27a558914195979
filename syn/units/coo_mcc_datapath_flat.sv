// Controller data path with its unit interfaces as flat ports, for layout on its own.
module coo_mcc_datapath_flat
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        dp_cmd_valid,
    input  dp_cmd_t                     dp_cmd_cmd,
    output logic                        dp_cmd_space,
    input  logic                        rp_dp_cmd_valid,
    output logic                        rp_dp_cmd_ready,
    input  rp_dp_cmd_t                  rp_dp_cmd,
    output logic                        rp_dp_gather_valid,
    output rp_gather_t                  rp_dp_gather,
    output logic                        rp_dp_wdone_valid,
    output page_line_t                  rp_dp_wdone_line,
    output logic       [           1:0] rp_dp_wdone_resp,
    input  page_t                       rp_dp_drain_page,
    output logic                        rp_dp_drain_busy,
    output logic                        rd_ret_valid,
    output rd_ret_t                     rd_ret_ret,
    output logic                        rd_err_valid,
    output mcc_done_t                   rd_err_done,
    output logic                        wr_done_valid,
    output mcc_done_t                   wr_done_done,
    output logic                        dn_ar_valid,
    input  logic                        dn_ar_ready,
    output logic       [   DN_ID_W-1:0] dn_ar_id,
    output mem_addr_t                   dn_ar_addr,
    output logic       [  DN_LEN_W-1:0] dn_ar_len,
    input  logic                        dn_r_valid,
    input  logic       [   DN_ID_W-1:0] dn_r_id,
    input  logic       [AXI_DATA_W-1:0] dn_r_data,
    input  logic       [           1:0] dn_r_resp,
    input  logic                        dn_r_last,
    output logic                        dn_aw_valid,
    input  logic                        dn_aw_ready,
    output logic       [   DN_ID_W-1:0] dn_aw_id,
    output mem_addr_t                   dn_aw_addr,
    output logic       [  DN_LEN_W-1:0] dn_aw_len,
    output logic                        dn_w_valid,
    input  logic                        dn_w_ready,
    output logic       [AXI_DATA_W-1:0] dn_w_data,
    output logic       [AXI_STRB_W-1:0] dn_w_strb,
    output logic                        dn_w_last,
    input  logic                        dn_b_valid,
    input  logic       [   DN_ID_W-1:0] dn_b_id,
    input  logic       [           1:0] dn_b_resp,
    output mcc_err_t                    event_out_err,
    output mcc_count_t                  event_out_count
);

  // UNIT INTERFACES
  coo_mcc_dp_cmd_if dp_cmd ();
  coo_mcc_rp_dp_if rp_dp ();
  coo_rdret_if rd_ret ();
  coo_mcc_done_if rd_err ();
  coo_mcc_done_if wr_done ();
  coo_mcc_dn_if dn ();
  coo_mcc_event_if event_out ();

  assign dp_cmd.valid = dp_cmd_valid;
  assign dp_cmd.cmd = dp_cmd_cmd;
  assign dp_cmd_space = dp_cmd.space;

  assign rp_dp.cmd_valid = rp_dp_cmd_valid;
  assign rp_dp_cmd_ready = rp_dp.cmd_ready;
  assign rp_dp.cmd = rp_dp_cmd;
  assign rp_dp_gather_valid = rp_dp.gather_valid;
  assign rp_dp_gather = rp_dp.gather;
  assign rp_dp_wdone_valid = rp_dp.wdone_valid;
  assign rp_dp_wdone_line = rp_dp.wdone_line;
  assign rp_dp_wdone_resp = rp_dp.wdone_resp;
  assign rp_dp.drain_page = rp_dp_drain_page;
  assign rp_dp_drain_busy = rp_dp.drain_busy;

  assign rd_ret_valid = rd_ret.valid;
  assign rd_ret_ret = rd_ret.ret;

  assign rd_err_valid = rd_err.valid;
  assign rd_err_done = rd_err.done;

  assign wr_done_valid = wr_done.valid;
  assign wr_done_done = wr_done.done;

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

  assign event_out_err = event_out.err;
  assign event_out_count = event_out.count;

  // UNIT
  coo_mcc_datapath u_datapath (
      .clk(clk),
      .rst_n(rst_n),
      .dp_cmd(dp_cmd),
      .rp_dp(rp_dp),
      .rd_ret(rd_ret),
      .rd_err(rd_err),
      .wr_done(wr_done),
      .dn(dn),
      .event_out(event_out)
  );

endmodule
