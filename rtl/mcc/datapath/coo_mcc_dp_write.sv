// Line writes and repack write-outs: payload queue, AW and W issue, outstanding table.
module coo_mcc_dp_write
  import coo_pkg::*;
  import coo_mcc_pkg::*;
  import coo_mcc_dp_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 8,
    parameter  int unsigned RESERVE     = 4,
    parameter  int unsigned ENTRIES     = 32,
    parameter  int unsigned IDS         = 16,
    localparam int unsigned QUEUE_W     = $clog2(QUEUE_DEPTH),
    localparam int unsigned COUNT_W     = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned ENTRY_W     = $clog2(ENTRIES),
    localparam int unsigned ID_W        = $clog2(IDS)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // commands
    input  logic                      cmd_valid,
    input  dp_write_t                 cmd,
    output logic                      space,
    input  logic                      rp_valid,
    input  dp_write_t                 rp_cmd,
    output logic                      rp_ready,
    // downstream
    output logic                      aw_valid,
    input  logic                      aw_ready,
    output logic       [ DN_ID_W-1:0] aw_id,
    output mem_addr_t                 aw_addr,
    output logic       [DN_LEN_W-1:0] aw_len,
    output logic                      w_valid,
    input  logic                      w_ready,
    output beat_t                     w_data,
    output beat_strb_t                w_strb,
    output logic                      w_last,
    input  logic                      b_valid,
    input  logic       [ DN_ID_W-1:0] b_id,
    input  logic       [         1:0] b_resp,
    // completions
    output logic                      done_valid,
    output mcc_done_t                 done,
    output logic                      wdone_valid,
    output page_line_t                wdone_line,
    output logic       [         1:0] wdone_resp,
    output logic                      fault_valid,
    output mem_addr_t                 fault_addr,
    // repack drain
    input  page_t                     drain_page,
    output logic                      drain_busy
);

  // PAYLOAD QUEUE
  // Entries leave in order: AW is issued at queue_aw and W beats are sent from queue_head,
  // so W bursts follow AW order.
  dp_write_head_t                   queue                                         [QUEUE_DEPTH];
  line_t                            queue_payload                                 [QUEUE_DEPTH];
  logic           [QUEUE_DEPTH-1:0] queue_used;
  logic           [    QUEUE_W-1:0] queue_head;
  logic           [    QUEUE_W-1:0] queue_aw;
  logic           [    QUEUE_W-1:0] queue_tail;
  logic           [    COUNT_W-1:0] queue_count;
  logic           [    COUNT_W-1:0] aw_count;  // entries whose AW is not yet sent
  logic           [    COUNT_W-1:0] queue_free;
  logic                             rp_fire;
  logic                             push_a;
  logic                             push_b;
  dp_write_t                        push_a_cmd;
  logic           [    COUNT_W-1:0] pushes;
  logic                             aw_fire;
  logic                             w_fire;
  logic                             w_done;

  assign queue_free = COUNT_W'(QUEUE_DEPTH) - queue_count;
  assign rp_ready   = queue_free >= COUNT_W'(RESERVE + 1) + COUNT_W'(cmd_valid);
  assign rp_fire    = rp_valid && rp_ready;
  assign push_a     = cmd_valid || rp_fire;
  assign push_a_cmd = cmd_valid ? cmd : rp_cmd;
  assign push_b     = cmd_valid && rp_fire;
  assign pushes     = COUNT_W'(push_a) + COUNT_W'(push_b);
  assign w_done     = w_fire && w_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_used  <= '0;
      queue_head  <= '0;
      queue_aw    <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
      aw_count    <= '0;
      space       <= 1'b0;
    end else begin
      if (w_done) queue_used[queue_head] <= 1'b0;
      if (push_a) queue_used[queue_tail] <= 1'b1;
      if (push_b) queue_used[queue_tail+1'b1] <= 1'b1;
      queue_head  <= queue_head + QUEUE_W'(w_done);
      queue_aw    <= queue_aw + QUEUE_W'(aw_fire);
      queue_tail  <= queue_tail + QUEUE_W'(pushes);
      queue_count <= queue_count + pushes - COUNT_W'(w_done);
      aw_count    <= aw_count + pushes - COUNT_W'(aw_fire);
      // Departures of this cycle are left out, so space is low early rather than late.
      space       <= queue_free - pushes >= COUNT_W'(RESERVE);
    end
  end

  always_ff @(posedge clk) begin
    if (push_a) begin
      queue[queue_tail]         <= push_a_cmd.head;
      queue_payload[queue_tail] <= push_a_cmd.payload;
    end
    if (push_b) begin
      queue[queue_tail+1'b1]         <= rp_cmd.head;
      queue_payload[queue_tail+1'b1] <= rp_cmd.payload;
    end
  end

  // WRITE ADDRESS
  // Entries are taken in ring order and their ID is the low bits of the index, so the writes
  // of one ID sit at a fixed stride and complete in the order they were taken.
  logic           [     ENTRIES-1:0] busy;
  dp_write_info_t                    entry     [ENTRIES];
  logic           [     ENTRY_W-1:0] alloc;
  logic           [ENTRY_W-ID_W-1:0] done_round[    IDS];
  dp_write_info_t                    aw_info;
  logic           [      SIZE_W-1:0] aw_size;

  assign aw_info  = queue[queue_aw].info;
  assign aw_size  = queue[queue_aw].size;
  assign aw_valid = aw_count != '0 && !busy[alloc];
  assign aw_fire  = aw_valid && aw_ready;
  assign aw_addr  = burst_addr(aw_info.addr);
  assign aw_len   = burst_len(aw_info.addr, aw_size);

  always_comb begin
    aw_id = '0;
    aw_id[ID_W-1:0] = alloc[ID_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (aw_fire) entry[alloc] <= aw_info;
  end

  // WRITE DATA
  dp_write_head_t w_cmd;
  line_t          w_payload;
  beat_idx_t      w_index;

  assign w_cmd = queue[queue_head];
  assign w_payload = queue_payload[queue_head];
  assign w_valid = queue_count != aw_count;
  assign w_fire = w_valid && w_ready;
  assign w_data = place_beat(w_payload, w_index, seg_offset(w_cmd.info.addr));
  assign w_strb = place_strb(w_index, seg_offset(w_cmd.info.addr), w_cmd.size);
  assign w_last = w_index == burst_len(w_cmd.info.addr, w_cmd.size);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_index <= '0;
    end else if (w_fire) begin
      w_index <= w_last ? '0 : w_index + 1'b1;
    end
  end

  // WRITE RESPONSE
  logic           [   ID_W-1:0] resp_id;
  logic           [ENTRY_W-1:0] resp_entry;
  dp_write_info_t               resp_info;
  logic                         resp_failed;

  assign resp_id     = b_id[ID_W-1:0];
  assign resp_entry  = {done_round[resp_id], resp_id};
  assign resp_info   = entry[resp_entry];
  assign resp_failed = b_resp != AXI_RESP_OKAY;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= '0;
      alloc <= '0;
      for (int i = 0; i < IDS; i++) done_round[i] <= '0;
    end else begin
      if (aw_fire) begin
        busy[alloc] <= 1'b1;
        alloc       <= alloc + 1'b1;
      end
      if (b_valid) begin
        busy[resp_entry]    <= 1'b0;
        done_round[resp_id] <= done_round[resp_id] + 1'b1;
      end
    end
  end

  // COMPLETIONS
  req_idx_t   tag_q;
  page_line_t line_q;
  mem_addr_t  addr_q;
  logic       failed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid  <= 1'b0;
      wdone_valid <= 1'b0;
      fault_valid <= 1'b0;
    end else begin
      done_valid  <= b_valid && !resp_info.repack;
      wdone_valid <= b_valid && resp_info.repack;
      fault_valid <= b_valid && !resp_info.repack && resp_failed;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      tag_q    <= resp_info.tag;
      line_q   <= resp_info.line;
      addr_q   <= resp_info.addr;
      failed_q <= resp_failed;
    end
  end

  assign done.tag   = tag_q;
  assign done.resp  = failed_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign wdone_line = line_q;
  assign wdone_resp = done.resp;
  assign fault_addr = addr_q;

  // DRAIN CHECK
  logic [QUEUE_DEPTH-1:0] queue_match;
  logic [    ENTRIES-1:0] entry_match;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_match[i] = queue_used[i] && !queue[i].info.repack && queue[i].info.page == drain_page;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      entry_match[i] = busy[i] && !entry[i].repack && entry[i].page == drain_page;
    end
  end

  assign drain_busy = |queue_match || |entry_match || (cmd_valid && cmd.head.info.page == drain_page);

endmodule
