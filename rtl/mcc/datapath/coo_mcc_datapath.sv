// Data path between the metadata pipeline, the repack engine and the downstream port.
module coo_mcc_datapath
  import coo_pkg::*;
  import coo_mcc_pkg::*;
  import coo_mcc_dp_pkg::*;
#(
    parameter int unsigned DP_CMD_RESERVE = 5,  // commands the pipeline can still send once space falls
    parameter int unsigned READ_QUEUE = 8,
    parameter int unsigned READ_ENTRIES = 64,
    parameter int unsigned READ_IDS = 8,
    parameter int unsigned WRITE_QUEUE = 8,
    parameter int unsigned WRITE_ENTRIES = 32,
    parameter int unsigned WRITE_IDS = 16
) (
    input logic                      clk,
    input logic                      rst_n,
          coo_mcc_dp_cmd_if.datapath dp_cmd,
          coo_mcc_rp_dp_if.datapath  rp_dp,
          coo_rdret_if.data          rd_ret,
          coo_mcc_done_if.source     rd_err,
          coo_mcc_done_if.source     wr_done,
          coo_mcc_dn_if.client       dn,
          coo_mcc_event_if.source    event_out
);

  // COMMAND SPLIT
  logic      read_valid;
  logic      write_valid;
  dp_read_t  read_cmd;
  dp_write_t write_cmd;
  dp_read_t  gather_cmd;
  dp_write_t writeout_cmd;
  logic      read_space;
  logic      write_space;
  logic      gather_ready;
  logic      writeout_ready;

  assign read_valid = dp_cmd.valid && dp_cmd.cmd.dst != DPD_WRITE;
  assign write_valid = dp_cmd.valid && dp_cmd.cmd.dst == DPD_WRITE;

  assign read_cmd.info.repack = 1'b0;
  assign read_cmd.info.merge = dp_cmd.cmd.dst == DPD_MERGE;
  assign read_cmd.info.tag = dp_cmd.cmd.tag;
  assign read_cmd.info.line = '0;
  assign read_cmd.page = dp_cmd.cmd.page;
  assign read_cmd.info.addr = dp_cmd.cmd.addr;
  assign read_cmd.info.size = dp_cmd.cmd.size;

  assign write_cmd.head.info.repack = 1'b0;
  assign write_cmd.head.info.tag = dp_cmd.cmd.tag;
  assign write_cmd.head.info.line = '0;
  assign write_cmd.head.info.page = dp_cmd.cmd.page;
  assign write_cmd.head.info.addr = dp_cmd.cmd.addr;
  assign write_cmd.head.size = dp_cmd.cmd.size;
  assign write_cmd.payload = dp_cmd.cmd.payload;

  assign gather_cmd.info.repack = 1'b1;
  assign gather_cmd.info.merge = 1'b0;
  assign gather_cmd.info.tag = '0;
  assign gather_cmd.info.line = rp_dp.cmd.line;
  assign gather_cmd.page = '0;
  assign gather_cmd.info.addr = rp_dp.cmd.addr;
  assign gather_cmd.info.size = rp_dp.cmd.size;

  assign writeout_cmd.head.info.repack = 1'b1;
  assign writeout_cmd.head.info.tag = '0;
  assign writeout_cmd.head.info.line = rp_dp.cmd.line;
  assign writeout_cmd.head.info.page = '0;
  assign writeout_cmd.head.info.addr = rp_dp.cmd.addr;
  assign writeout_cmd.head.size = rp_dp.cmd.size;
  assign writeout_cmd.payload = rp_dp.cmd.payload;

  assign dp_cmd.space = read_space && write_space;
  assign rp_dp.cmd_ready = rp_dp.cmd.write ? writeout_ready : gather_ready;

  // READS
  logic      read_drain;
  logic      read_fault;
  mem_addr_t read_fault_addr;

  coo_mcc_dp_read #(
      .QUEUE_DEPTH(READ_QUEUE),
      .RESERVE    (DP_CMD_RESERVE),
      .ENTRIES    (READ_ENTRIES),
      .IDS        (READ_IDS)
  ) u_read (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (read_valid),
      .cmd         (read_cmd),
      .space       (read_space),
      .rp_valid    (rp_dp.cmd_valid && !rp_dp.cmd.write),
      .rp_cmd      (gather_cmd),
      .rp_ready    (gather_ready),
      .ar_valid    (dn.ar_valid),
      .ar_ready    (dn.ar_ready),
      .ar_id       (dn.ar_id),
      .ar_addr     (dn.ar_addr),
      .ar_len      (dn.ar_len),
      .r_valid     (dn.r_valid),
      .r_id        (dn.r_id),
      .r_data      (dn.r_data),
      .r_resp      (dn.r_resp),
      .r_last      (dn.r_last),
      .ret_valid   (rd_ret.valid),
      .ret         (rd_ret.ret),
      .fail_valid  (rd_err.valid),
      .fail        (rd_err.done),
      .gather_valid(rp_dp.gather_valid),
      .gather      (rp_dp.gather),
      .fault_valid (read_fault),
      .fault_addr  (read_fault_addr),
      .drain_page  (rp_dp.drain_page),
      .drain_busy  (read_drain)
  );

  // WRITES
  logic      write_drain;
  logic      write_fault;
  mem_addr_t write_fault_addr;

  coo_mcc_dp_write #(
      .QUEUE_DEPTH(WRITE_QUEUE),
      .RESERVE    (DP_CMD_RESERVE),
      .ENTRIES    (WRITE_ENTRIES),
      .IDS        (WRITE_IDS)
  ) u_write (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (write_valid),
      .cmd        (write_cmd),
      .space      (write_space),
      .rp_valid   (rp_dp.cmd_valid && rp_dp.cmd.write),
      .rp_cmd     (writeout_cmd),
      .rp_ready   (writeout_ready),
      .aw_valid   (dn.aw_valid),
      .aw_ready   (dn.aw_ready),
      .aw_id      (dn.aw_id),
      .aw_addr    (dn.aw_addr),
      .aw_len     (dn.aw_len),
      .w_valid    (dn.w_valid),
      .w_ready    (dn.w_ready),
      .w_data     (dn.w_data),
      .w_strb     (dn.w_strb),
      .w_last     (dn.w_last),
      .b_valid    (dn.b_valid),
      .b_id       (dn.b_id),
      .b_resp     (dn.b_resp),
      .done_valid (wr_done.valid),
      .done       (wr_done.done),
      .wdone_valid(rp_dp.wdone_valid),
      .wdone_line (rp_dp.wdone_line),
      .wdone_resp (rp_dp.wdone_resp),
      .fault_valid(write_fault),
      .fault_addr (write_fault_addr),
      .drain_page (rp_dp.drain_page),
      .drain_busy (write_drain)
  );

  assign rp_dp.drain_busy = read_drain || write_drain;

  // ERROR EVENTS
  // A read and a write can fail in one cycle, but one error is reported per cycle. The second
  // waits in held_err, and a third meeting a full hold is dropped, because the log is then
  // already valid and one reported error more sets its overflow bit just the same.
  mcc_err_t read_err;
  mcc_err_t write_err;
  mcc_err_t held_err;
  logic     held_valid;
  mcc_err_t held_next;

  assign read_err.valid  = read_fault;
  assign read_err.code   = ERR_DATA_READ;
  assign read_err.addr   = read_fault_addr;
  assign write_err.valid = write_fault;
  assign write_err.code  = ERR_DATA_WRITE;
  assign write_err.addr  = write_fault_addr;
  assign held_next       = held_valid && read_fault ? read_err : write_err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else begin
      held_valid <= (held_valid && (read_fault || write_fault)) || (read_fault && write_fault);
    end
  end

  always_ff @(posedge clk) begin
    if (read_fault || write_fault) held_err <= held_next;
  end

  always_comb begin
    if (held_valid) event_out.err = held_err;
    else if (read_fault) event_out.err = read_err;
    else event_out.err = write_err;
    event_out.err.valid = held_valid || read_fault || write_fault;
  end

  assign event_out.count = '0;

endmodule
