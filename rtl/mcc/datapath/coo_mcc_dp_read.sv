// Line reads and repack gathers: command queue, outstanding table and beat alignment.
module coo_mcc_dp_read
  import coo_pkg::*;
  import coo_mcc_pkg::*;
  import coo_mcc_dp_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 8,
    parameter  int unsigned RESERVE     = 4,
    parameter  int unsigned ENTRIES     = 64,
    parameter  int unsigned IDS         = 8,
    localparam int unsigned QUEUE_W     = $clog2(QUEUE_DEPTH),
    localparam int unsigned COUNT_W     = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned ENTRY_W     = $clog2(ENTRIES),
    localparam int unsigned ID_W        = $clog2(IDS)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // commands
    input  logic                      cmd_valid,
    input  dp_read_t                  cmd,
    output logic                      space,
    input  logic                      rp_valid,
    input  dp_read_t                  rp_cmd,
    output logic                      rp_ready,
    // downstream
    output logic                      ar_valid,
    input  logic                      ar_ready,
    output logic       [ DN_ID_W-1:0] ar_id,
    output mem_addr_t                 ar_addr,
    output logic       [DN_LEN_W-1:0] ar_len,
    input  logic                      r_valid,
    input  logic       [ DN_ID_W-1:0] r_id,
    input  beat_t                     r_data,
    input  logic       [         1:0] r_resp,
    input  logic                      r_last,
    // completions
    output logic                      ret_valid,
    output rd_ret_t                   ret,
    output logic                      fail_valid,
    output mcc_done_t                 fail,
    output logic                      gather_valid,
    output rp_gather_t                gather,
    output logic                      fault_valid,
    output mem_addr_t                 fault_addr,
    // repack drain
    input  page_t                     drain_page,
    output logic                      drain_busy
);

  // COMMAND QUEUE
  dp_read_t                   queue       [QUEUE_DEPTH];
  logic     [QUEUE_DEPTH-1:0] queue_used;
  logic     [    QUEUE_W-1:0] queue_head;
  logic     [    QUEUE_W-1:0] queue_tail;
  logic     [    COUNT_W-1:0] queue_count;
  logic                       queue_empty;
  logic     [    COUNT_W-1:0] queue_free;
  logic                       rp_fire;
  logic                       in_any;
  dp_read_t                   in_first;
  logic                       ar_fire;
  logic                       bypass;
  logic                       push_a;
  logic                       push_b;
  dp_read_t                   push_a_cmd;
  logic     [    COUNT_W-1:0] pushes;
  logic                       pop;
  dp_read_t                   issue;

  assign queue_empty = queue_count == '0;
  assign queue_free = COUNT_W'(QUEUE_DEPTH) - queue_count;

  // A repack command never takes the room kept for the pipeline's commands in flight.
  assign rp_ready = queue_free >= COUNT_W'(RESERVE + 1) + COUNT_W'(cmd_valid);
  assign rp_fire = rp_valid && rp_ready;
  assign in_any = cmd_valid || rp_fire;
  assign in_first = cmd_valid ? cmd : rp_cmd;

  // An empty queue passes the first new command straight to AR.
  assign issue = queue_empty ? in_first : queue[queue_head];
  assign bypass = queue_empty && ar_fire;
  assign push_a = bypass ? cmd_valid && rp_fire : in_any;
  assign push_a_cmd = (bypass || !cmd_valid) ? rp_cmd : cmd;
  assign push_b = !bypass && cmd_valid && rp_fire;
  assign pushes = COUNT_W'(push_a) + COUNT_W'(push_b);
  assign pop = !queue_empty && ar_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_used  <= '0;
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
      space       <= 1'b0;
    end else begin
      if (pop) queue_used[queue_head] <= 1'b0;
      if (push_a) queue_used[queue_tail] <= 1'b1;
      if (push_b) queue_used[queue_tail+1'b1] <= 1'b1;
      queue_head  <= queue_head + QUEUE_W'(pop);
      queue_tail  <= queue_tail + QUEUE_W'(pushes);
      queue_count <= queue_count + pushes - COUNT_W'(pop);
      // Departures of this cycle are left out, so space is low early rather than late.
      space       <= queue_free - pushes >= COUNT_W'(RESERVE);
    end
  end

  always_ff @(posedge clk) begin
    if (push_a) queue[queue_tail] <= push_a_cmd;
    if (push_b) queue[queue_tail+1'b1] <= rp_cmd;
  end

  // OUTSTANDING TABLE
  // Entries are taken in ring order and their ID is the low bits of the index, so the reads
  // of one ID sit at a fixed stride and complete in the order they were taken.
  logic          [     ENTRIES-1:0] busy;
  dp_read_info_t                    entry     [ENTRIES];
  page_t                            entry_page[ENTRIES];
  logic          [     ENTRY_W-1:0] alloc;
  logic          [ENTRY_W-ID_W-1:0] ret_round [    IDS];

  assign ar_valid = (!queue_empty || in_any) && !busy[alloc];
  assign ar_fire  = ar_valid && ar_ready;
  assign ar_addr  = burst_addr(issue.info.addr);
  assign ar_len   = burst_len(issue.info.addr, issue.info.size);

  always_comb begin
    ar_id = '0;
    ar_id[ID_W-1:0] = alloc[ID_W-1:0];
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      entry[alloc]      <= issue.info;
      entry_page[alloc] <= issue.page;
    end
  end

  // BEAT COLLECTION
  logic          [   ID_W-1:0] beat_id;
  logic          [ENTRY_W-1:0] beat_entry;
  dp_read_info_t               beat_cmd;
  logic                        done;
  logic                        failed;
  line_t                       line;
  beat_idx_t                   beat_index [IDS];
  logic          [    IDS-1:0] beat_error;
  early_segs_t                 beat_early [IDS];

  assign beat_id = r_id[ID_W-1:0];
  assign beat_entry = {ret_round[beat_id], beat_id};
  assign beat_cmd = entry[beat_entry];
  assign done = r_valid && r_last;
  assign failed = beat_error[beat_id] || r_resp != AXI_RESP_OKAY;
  assign line = align_line(
      r_data, beat_early[beat_id], beat_index[beat_id], seg_offset(beat_cmd.addr), beat_cmd.size
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= '0;
      alloc      <= '0;
      beat_error <= '0;
      for (int i = 0; i < IDS; i++) begin
        ret_round[i]  <= '0;
        beat_index[i] <= '0;
      end
    end else begin
      if (ar_fire) begin
        busy[alloc] <= 1'b1;
        alloc       <= alloc + 1'b1;
      end
      if (r_valid) begin
        if (r_last) begin
          busy[beat_entry]    <= 1'b0;
          ret_round[beat_id]  <= ret_round[beat_id] + 1'b1;
          beat_index[beat_id] <= '0;
          beat_error[beat_id] <= 1'b0;
        end else begin
          beat_index[beat_id] <= beat_index[beat_id] + 1'b1;
          beat_error[beat_id] <= failed;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid && !r_last) begin
      for (int h = 0; h < BEAT_SEGS; h++) begin
        int j;
        j = early_index(beat_index[beat_id], h, seg_offset(beat_cmd.addr));
        if (j >= 0 && j < EARLY_SEGS) beat_early[beat_id][j] <= r_data[SEG_BITS*h+:SEG_BITS];
      end
    end
  end

  // COMPLETIONS
  line_t                   line_q;
  logic                    merge_q;
  req_idx_t                tag_q;
  page_line_t              line_index_q;
  mem_addr_t               addr_q;
  logic       [SIZE_W-1:0] size_q;
  logic                    failed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid    <= 1'b0;
      fail_valid   <= 1'b0;
      gather_valid <= 1'b0;
    end else begin
      ret_valid    <= done && !failed && !beat_cmd.repack;
      fail_valid   <= done && failed && !beat_cmd.repack;
      gather_valid <= done && beat_cmd.repack;
    end
  end

  always_ff @(posedge clk) begin
    if (done) begin
      line_q       <= line;
      merge_q      <= beat_cmd.merge;
      tag_q        <= beat_cmd.tag;
      line_index_q <= beat_cmd.line;
      addr_q       <= beat_cmd.addr;
      size_q       <= beat_cmd.size;
      failed_q     <= failed;
    end
  end

  assign ret.data       = line_q;
  assign ret.size       = size_q;
  assign ret.dst        = merge_q ? DST_MERGE : DST_R;
  assign ret.dst_idx    = TAG_ID_W'(tag_q);
  assign fail.tag       = tag_q;
  assign fail.resp      = AXI_RESP_SLVERR;
  assign gather.line    = line_index_q;
  assign gather.payload = line_q;
  assign gather.resp    = failed_q ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  assign fault_valid    = fail_valid;
  assign fault_addr     = addr_q;

  // DRAIN CHECK
  logic [QUEUE_DEPTH-1:0] queue_match;
  logic [    ENTRIES-1:0] entry_match;

  always_comb begin
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      queue_match[i] = queue_used[i] && !queue[i].info.repack && queue[i].page == drain_page;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      entry_match[i] = busy[i] && !entry[i].repack && entry_page[i] == drain_page;
    end
  end

  assign drain_busy = |queue_match || |entry_match || (cmd_valid && cmd.page == drain_page);

endmodule
