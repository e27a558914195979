// W buffer lines with their strobes, and the queue of full lines waiting for the compressor.
module coo_fe_wbuf
  import coo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation at the first W beat of a write
    output logic                  avail_next,
    output logic [WBUF_IDX_W-1:0] free_next,
    input  logic                  alloc,
    input  logic [  RT_IDX_W-1:0] alloc_entry,

    // W beats
    input  logic                  beat_valid,
    input  logic [WBUF_IDX_W-1:0] beat_line,
    input  logic                  beat_half,
    input  logic                  beat_last,
    input  logic [AXI_DATA_W-1:0] beat_data,
    input  logic [AXI_STRB_W-1:0] beat_strb,
    output logic                  last_full,

    // Full-line compression
           coo_comp_req_if.requester                write_req,
           coo_comp_res_if.sink                     comp_res,
    output logic                                    comp_done_valid,
    output logic                     [RT_IDX_W-1:0] comp_done_entry,

    // Release
    input logic [1:0]                 release_valid,
    input logic [1:0][WBUF_IDX_W-1:0] release_line,

    // Read ports, with the data a cycle after the read
    input  logic                        issue_read,
    input  logic       [WBUF_IDX_W-1:0] issue_read_line,
    input  logic       [WBUF_IDX_W-1:0] issue_line,
    output line_t                       issue_data,
    output line_strb_t                  issue_strb,
    output logic       [    SIZE_W-1:0] issue_size,
    input  logic                        merge_read,
    input  logic       [WBUF_IDX_W-1:0] merge_line,
    output line_t                       merge_data,
    output line_strb_t                  merge_strb
);

  localparam int unsigned QueueW = WBUF_IDX_W;

  line_strb_t [WBUF_LINES-1:0] strb;
  logic [WBUF_LINES-1:0] packed_line;  // data replaced by the compressed payload
  logic [WBUF_LINES-1:0][SIZE_W-1:0] size;
  logic [WBUF_LINES-1:0][RT_IDX_W-1:0] owner;
  logic [WBUF_LINES-1:0] busy;
  logic [WBUF_LINES-1:0] busy_next;
  logic payload_write;
  logic [WBUF_IDX_W-1:0] payload_line;

  // FREE LINES
  // A line is allocated with the first beat written to it, at the line the intake named.
  always_comb begin
    busy_next = busy;
    for (int l = 0; l < WBUF_LINES; l++) begin
      if (alloc && beat_line == WBUF_IDX_W'(l)) begin
        busy_next[l] = 1'b1;
      end else if ((release_valid[0] && release_line[0] == WBUF_IDX_W'(l))
          || (release_valid[1] && release_line[1] == WBUF_IDX_W'(l))) begin
        busy_next[l] = 1'b0;
      end
    end
  end

  assign avail_next = ~&busy_next;

  always_comb begin
    free_next = '0;
    for (int l = WBUF_LINES - 1; l >= 0; l--) begin
      if (!busy_next[l]) free_next = WBUF_IDX_W'(l);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      busy <= busy_next;
    end
  end

  // BEAT WRITE
  line_strb_t beat_mask;
  line_strb_t strb_before;
  line_strb_t strb_after;

  // The first beat of a line starts from cleared strobes, and data bytes are written only under
  // their strobe.
  assign beat_mask   = beat_half ? {beat_strb, {AXI_STRB_W{1'b0}}} : {{AXI_STRB_W{1'b0}}, beat_strb};
  assign strb_before = alloc ? '0 : strb[beat_line];
  assign strb_after  = strb_before | beat_mask;
  assign last_full   = &strb_after;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strb <= '0;
    end else begin
      for (int l = 0; l < WBUF_LINES; l++) begin
        if (beat_valid && beat_line == WBUF_IDX_W'(l)) begin
          strb[l] <= strb_after;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packed_line <= '0;
    end else begin
      for (int l = 0; l < WBUF_LINES; l++) begin
        if (alloc && beat_line == WBUF_IDX_W'(l)) begin
          packed_line[l] <= 1'b0;
        end else if (payload_write && payload_line == WBUF_IDX_W'(l)) begin
          packed_line[l] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < WBUF_LINES; l++) begin
      if (alloc && beat_line == WBUF_IDX_W'(l)) begin
        owner[l] <= alloc_entry;
      end
      if (payload_write && payload_line == WBUF_IDX_W'(l)) begin
        size[l] <= comp_res.res.size;
      end
    end
  end

  // LINE DATA
  // The W data go to two RAMs with the same contents, one read by the merge and the compression
  // queue and one by issue. The compressed payload of a full line goes to a third RAM, so that
  // a payload and a W beat can be written in the same cycle.
  line_t                  beat_bits;
  line_t                  beat_line_data;
  line_t                  shared_data;
  line_t                  issue_raw;
  line_t                  issue_payload;
  logic                   shared_read;
  logic  [WBUF_IDX_W-1:0] shared_line;

  assign payload_write  = comp_res.valid && comp_res.res.dst == CDST_WRITE;
  assign payload_line   = WBUF_IDX_W'(comp_res.res.dst_idx);
  assign beat_line_data = {beat_data, beat_data};

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      beat_bits[8*b+:8] = {8{beat_mask[b]}};
    end
  end

  coo_ram_1r1w #(
      .DEPTH(WBUF_LINES),
      .WIDTH(LINE_W)
  ) u_shared_ram (
      .clk    (clk),
      .rd_en  (shared_read),
      .rd_addr(shared_line),
      .rd_data(shared_data),
      .wr_en  (beat_valid),
      .wr_addr(beat_line),
      .wr_data(beat_line_data),
      .wr_mask(beat_bits)
  );

  coo_ram_1r1w #(
      .DEPTH(WBUF_LINES),
      .WIDTH(LINE_W)
  ) u_issue_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(issue_read_line),
      .rd_data(issue_raw),
      .wr_en  (beat_valid),
      .wr_addr(beat_line),
      .wr_data(beat_line_data),
      .wr_mask(beat_bits)
  );

  coo_ram_1r1w #(
      .DEPTH(WBUF_LINES),
      .WIDTH(LINE_W)
  ) u_payload_ram (
      .clk    (clk),
      .rd_en  (1'b1),
      .rd_addr(issue_read_line),
      .rd_data(issue_payload),
      .wr_en  (payload_write),
      .wr_addr(payload_line),
      .wr_data(comp_res.res.payload),
      .wr_mask('1)
  );

  // COMPRESSION QUEUE
  logic [WBUF_LINES-1:0][WBUF_IDX_W-1:0] queue;
  logic [QueueW-1:0] queue_head;
  logic [QueueW-1:0] queue_tail;
  logic [QueueW:0] queue_count;
  logic queue_push;
  logic queue_pop;
  logic pop_q;
  logic req_open;

  // A merge read takes the shared port first, because the merge path has fixed timing.
  assign queue_push = beat_valid && beat_last && last_full;
  assign req_open   = !write_req.valid || write_req.ready;
  assign queue_pop  = req_open && queue_count != '0 && !merge_read && !pop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
      pop_q       <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_tail <= queue_tail + 1'b1;
      end
      if (queue_pop) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_count <= queue_count + (QueueW + 1)'(queue_push) - (QueueW + 1)'(queue_pop);
      pop_q <= queue_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue[queue_tail] <= beat_line;
    end
  end

  // WRITE REQUEST REGISTER
  // The request is loaded in the cycle after the pop, when the line has been read, so a pop is
  // refused in the cycle after another. The compressor then sees the line from a register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_req.valid <= 1'b0;
    end else if (pop_q) begin
      write_req.valid <= 1'b1;
    end else if (write_req.ready) begin
      write_req.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      write_req.req.dst     <= CDST_WRITE;
      write_req.req.dst_idx <= TAG_ID_W'(queue[queue_head]);
    end
    if (pop_q) write_req.req.data <= shared_data;
  end

  assign comp_done_valid = comp_res.valid && comp_res.res.dst == CDST_WRITE;
  assign comp_done_entry = owner[WBUF_IDX_W'(comp_res.res.dst_idx)];

  // READ PORTS
  assign shared_read = merge_read || queue_pop;
  assign shared_line = merge_read ? merge_line : queue[queue_head];

  always_ff @(posedge clk) begin
    if (merge_read) merge_strb <= strb[merge_line];
  end

  // The issue RAMs are read every cycle at the line being picked, so that the issue register's
  // load signal drives no macro. The data of a load are taken in the cycle after it and held in a
  // register while the issue register holds.
  // A line's flag is set before its WRITE can issue and cleared only when the line is allocated
  // again, so the flag of the registered line is valid for the data read a cycle earlier.
  logic  issue_fresh_q;
  line_t issue_fresh;
  line_t issue_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_fresh_q <= 1'b0;
    end else begin
      issue_fresh_q <= issue_read;
    end
  end

  assign issue_fresh = packed_line[issue_line] ? issue_payload : issue_raw;

  always_ff @(posedge clk) begin
    if (issue_fresh_q) issue_held_q <= issue_fresh;
  end

  assign issue_data = issue_fresh_q ? issue_fresh : issue_held_q;
  assign issue_strb = strb[issue_line];
  assign issue_size = size[issue_line];
  assign merge_data = shared_data;

endmodule
