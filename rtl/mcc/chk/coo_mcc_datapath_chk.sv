// Command legality, queue bounds, ID routing, beat counts and completion accounting of the data path.
module coo_mcc_datapath_chk
  import coo_pkg::*;
  import coo_mcc_pkg::*;
  import coo_mcc_dp_pkg::*;
#(
    parameter int unsigned RESERVE       = 4,
    parameter int unsigned READ_QUEUE    = 8,
    parameter int unsigned READ_ENTRIES  = 64,
    parameter int unsigned READ_IDS      = 8,
    parameter int unsigned WRITE_QUEUE   = 8,
    parameter int unsigned WRITE_ENTRIES = 32,
    parameter int unsigned WRITE_IDS     = 16
) (
    input logic                                  clk,
    input logic                                  rst_n,
    // pipeline and repack commands
    input logic                                  cmd_valid,
    input dp_dst_t                               cmd_dst,
    input logic      [               SIZE_W-1:0] cmd_size,
    input logic      [                      3:0] cmd_addr_low,
    input logic                                  space,
    input logic                                  rp_valid,
    input logic                                  rp_ready,
    input logic                                  rp_write,
    input logic      [               SIZE_W-1:0] rp_size,
    input logic      [                      3:0] rp_addr_low,
    // completions
    input logic                                  ret_valid,
    input logic      [               SIZE_W-1:0] ret_size,
    input logic                                  fail_valid,
    input logic                                  gather_valid,
    input logic                                  wr_done_valid,
    input logic                                  wdone_valid,
    input logic                                  err_valid,
    input err_code_t                             err_code,
    // downstream client
    input logic                                  ar_valid,
    input logic      [              DN_ID_W-1:0] ar_id,
    input logic                                  aw_valid,
    input logic                                  aw_ready,
    input logic      [              DN_ID_W-1:0] aw_id,
    input logic      [             DN_LEN_W-1:0] aw_len,
    input logic                                  w_valid,
    input logic                                  w_ready,
    input logic                                  w_last,
    input logic                                  r_valid,
    input logic      [              DN_ID_W-1:0] r_id,
    input logic                                  r_last,
    input logic                                  b_valid,
    input logic      [              DN_ID_W-1:0] b_id,
    // read internals
    input logic      [ $clog2(READ_QUEUE+1)-1:0] read_queue_count,
    input logic      [         READ_ENTRIES-1:0] read_busy,
    input logic                                  read_entry_busy,
    input beat_idx_t                             read_beat_index,
    input logic      [             DN_LEN_W-1:0] read_entry_len,
    // write internals
    input logic      [$clog2(WRITE_QUEUE+1)-1:0] write_queue_count,
    input logic      [$clog2(WRITE_QUEUE+1)-1:0] write_aw_count,
    input logic      [        WRITE_ENTRIES-1:0] write_busy,
    input logic                                  write_entry_busy
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // COMMANDS
  a_cmd_legal :
  assert property (cmd_valid |-> cmd_size >= 3'd1 && cmd_size <= 3'd4 && cmd_addr_low == '0 &&
      cmd_dst inside {DPD_READ, DPD_MERGE, DPD_WRITE})
  else $error("data path command with size %0d", cmd_size);

  a_rp_legal :
  assert property (rp_valid |-> rp_size >= 3'd1 && rp_size <= 3'd4 && rp_addr_low == '0)
  else $error("repack command with size %0d", rp_size);

  a_rp_stable :
  assert property (rp_valid && !rp_ready |=> rp_valid && $stable({rp_write, rp_size, rp_addr_low}))
  else $error("repack command dropped or changed before ready");

  // Commands that arrive while space is low must fit in the reserve.
  int unsigned late_cmds;

  always_ff @(posedge clk) begin
    if (!rst_n || space) late_cmds <= 0;
    else if (cmd_valid) late_cmds <= late_cmds + 1;
  end

  a_reserve :
  assert property (late_cmds <= RESERVE)
  else $error("%0d commands arrived while space was low", late_cmds);

  // QUEUE BOUNDS
  a_read_queue :
  assert property (int'(read_queue_count) <= READ_QUEUE)
  else $error("read queue overflow");

  a_write_queue :
  assert property (int'(write_queue_count) <= WRITE_QUEUE && write_aw_count <= write_queue_count)
  else $error("write queue overflow");

  // ID ROUTING AND BEAT COUNTS
  a_ar_id :
  assert property (ar_valid |-> int'(ar_id) < READ_IDS)
  else $error("read ID %0d outside the read ID range", ar_id);

  a_aw_id :
  assert property (aw_valid |-> int'(aw_id) < WRITE_IDS)
  else $error("write ID %0d outside the write ID range", aw_id);

  a_r_owner :
  assert property (r_valid |-> int'(r_id) < READ_IDS && read_entry_busy)
  else $error("read beat with ID %0d and no outstanding read", r_id);

  a_r_beats :
  assert property (r_valid |-> read_beat_index <= beat_idx_t'(read_entry_len) &&
      r_last == (read_beat_index == beat_idx_t'(read_entry_len)))
  else
    $error(
        "read beat %0d of a %0d-beat burst, last %b", read_beat_index, read_entry_len + 1, r_last
    );

  a_b_owner :
  assert property (b_valid |-> int'(b_id) < WRITE_IDS && write_entry_busy)
  else $error("write response with ID %0d and no outstanding write", b_id);

  // Beats sent of the current W burst, against the AW lengths in order.
  logic [DN_LEN_W-1:0] aw_lens [16];
  logic [         3:0] aw_head;
  logic [         3:0] aw_tail;
  logic [DN_LEN_W-1:0] w_beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_head <= '0;
      aw_tail <= '0;
      w_beats <= '0;
    end else begin
      if (aw_valid && aw_ready) begin
        aw_lens[aw_tail] <= aw_len;
        aw_tail <= aw_tail + 1'b1;
      end
      if (w_valid && w_ready) begin
        w_beats <= w_last ? '0 : w_beats + 1'b1;
        if (w_last) aw_head <= aw_head + 1'b1;
      end
    end
  end

  a_w_after_aw :
  assert property (w_valid |-> aw_head != aw_tail)
  else $error("W beat offered before its AW was accepted");

  a_w_beats :
  assert property (w_valid |-> w_last == (w_beats == aw_lens[aw_head]))
  else $error("WLAST %b on beat %0d of a %0d-beat burst", w_last, w_beats, aw_lens[aw_head] + 1);

  a_w_stable :
  assert property (w_valid && !w_ready |=> w_valid)
  else $error("W beat withdrawn before ready");

  // COMPLETION ACCOUNTING
  // Every command taken is queued, outstanding or completed, so none is lost or doubled.
  int unsigned reads_taken;
  int unsigned reads_done;
  int unsigned writes_taken;
  int unsigned writes_done;
  logic        read_done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_taken  <= 0;
      reads_done   <= 0;
      writes_taken <= 0;
      writes_done  <= 0;
      read_done_q  <= 1'b0;
    end else begin
      reads_taken <= reads_taken + 32'(cmd_valid && cmd_dst != DPD_WRITE) +
          32'(rp_valid && rp_ready && !rp_write);
      reads_done <= reads_done + 32'(r_valid && r_last);
      writes_taken <= writes_taken + 32'(cmd_valid && cmd_dst == DPD_WRITE) +
          32'(rp_valid && rp_ready && rp_write);
      writes_done <= writes_done + 32'(b_valid);
      read_done_q <= r_valid && r_last;
    end
  end

  a_reads_kept :
  assert property (reads_taken - reads_done == 32'(read_queue_count) + $countones(read_busy))
  else $error("read lost or doubled: %0d taken, %0d done", reads_taken, reads_done);

  a_writes_kept :
  assert property (writes_taken - writes_done == 32'(write_aw_count) + $countones(write_busy))
  else $error("write lost or doubled: %0d taken, %0d done", writes_taken, writes_done);

  a_read_completion :
  assert property (32'(ret_valid) + 32'(fail_valid) + 32'(gather_valid) == 32'(read_done_q))
  else $error("read completion without exactly one output");

  a_ret_size :
  assert property (ret_valid |-> ret_size >= 3'd1 && ret_size <= 3'd4)
  else $error("read return with size %0d", ret_size);

  a_write_completion :
  assert property (!(wr_done_valid && wdone_valid))
  else $error("write completion on both outputs");

  a_err_code :
  assert property (err_valid |-> err_code inside {ERR_DATA_READ, ERR_DATA_WRITE})
  else $error("data path error event with code %0d", err_code);

endmodule

bind coo_mcc_datapath coo_mcc_datapath_chk #(
    .RESERVE      (DP_CMD_RESERVE),
    .READ_QUEUE   (READ_QUEUE),
    .READ_ENTRIES (READ_ENTRIES),
    .READ_IDS     (READ_IDS),
    .WRITE_QUEUE  (WRITE_QUEUE),
    .WRITE_ENTRIES(WRITE_ENTRIES),
    .WRITE_IDS    (WRITE_IDS)
) u_datapath_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .cmd_valid        (dp_cmd.valid),
    .cmd_dst          (dp_cmd.cmd.dst),
    .cmd_size         (dp_cmd.cmd.size),
    .cmd_addr_low     (dp_cmd.cmd.addr[3:0]),
    .space            (dp_cmd.space),
    .rp_valid         (rp_dp.cmd_valid),
    .rp_ready         (rp_dp.cmd_ready),
    .rp_write         (rp_dp.cmd.write),
    .rp_size          (rp_dp.cmd.size),
    .rp_addr_low      (rp_dp.cmd.addr[3:0]),
    .ret_valid        (rd_ret.valid),
    .ret_size         (rd_ret.ret.size),
    .fail_valid       (rd_err.valid),
    .gather_valid     (rp_dp.gather_valid),
    .wr_done_valid    (wr_done.valid),
    .wdone_valid      (rp_dp.wdone_valid),
    .err_valid        (event_out.err.valid),
    .err_code         (event_out.err.code),
    .ar_valid         (dn.ar_valid),
    .ar_id            (dn.ar_id),
    .aw_valid         (dn.aw_valid),
    .aw_ready         (dn.aw_ready),
    .aw_id            (dn.aw_id),
    .aw_len           (dn.aw_len),
    .w_valid          (dn.w_valid),
    .w_ready          (dn.w_ready),
    .w_last           (dn.w_last),
    .r_valid          (dn.r_valid),
    .r_id             (dn.r_id),
    .r_last           (dn.r_last),
    .b_valid          (dn.b_valid),
    .b_id             (dn.b_id),
    .read_queue_count (u_read.queue_count),
    .read_busy        (u_read.busy),
    .read_entry_busy  (u_read.busy[u_read.beat_entry]),
    .read_beat_index  (u_read.beat_index[u_read.beat_id]),
    .read_entry_len   (coo_mcc_dp_pkg::burst_len(u_read.beat_cmd.addr, u_read.beat_cmd.size)),
    .write_queue_count(u_write.queue_count),
    .write_aw_count   (u_write.aw_count),
    .write_busy       (u_write.busy),
    .write_entry_busy (u_write.busy[u_write.resp_entry])
);
