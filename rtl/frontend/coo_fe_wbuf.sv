// W buffer lines with their strobes, and the queue of full lines waiting for the compressor.
module coo_fe_wbuf
  import coo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Allocation at AW
    output logic                  avail,
    output logic [WBUF_IDX_W-1:0] free_line,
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

    // Read ports
    input  logic       [WBUF_IDX_W-1:0] issue_line,
    output line_t                       issue_data,
    output line_strb_t                  issue_strb,
    output logic       [    SIZE_W-1:0] issue_size,
    input  logic       [WBUF_IDX_W-1:0] merge_line,
    output line_t                       merge_data,
    output line_strb_t                  merge_strb
);

  localparam int unsigned HalfBytes = LINE_BYTES / 2;
  localparam int unsigned QueueW = WBUF_IDX_W;

  line_t      [WBUF_LINES-1:0]               data;
  line_strb_t [WBUF_LINES-1:0]               strb;
  logic       [WBUF_LINES-1:0][  SIZE_W-1:0] size;
  logic       [WBUF_LINES-1:0][RT_IDX_W-1:0] owner;
  logic       [WBUF_LINES-1:0]               busy;

  // FREE LINES
  always_comb begin
    free_line = '0;
    for (int l = WBUF_LINES - 1; l >= 0; l--) begin
      if (!busy[l]) free_line = WBUF_IDX_W'(l);
    end
  end

  assign avail = ~&busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      for (int l = 0; l < WBUF_LINES; l++) begin
        if (alloc && free_line == WBUF_IDX_W'(l)) begin
          busy[l] <= 1'b1;
        end else if ((release_valid[0] && release_line[0] == WBUF_IDX_W'(l))
            || (release_valid[1] && release_line[1] == WBUF_IDX_W'(l))) begin
          busy[l] <= 1'b0;
        end
      end
    end
  end

  // BEAT WRITE
  line_strb_t beat_mask;
  line_strb_t strb_after;

  assign beat_mask  = beat_half ? {beat_strb, {AXI_STRB_W{1'b0}}} : {{AXI_STRB_W{1'b0}}, beat_strb};
  assign strb_after = strb[beat_line] | beat_mask;
  assign last_full  = &strb_after;

  // Strobes start cleared when a line is allocated, and data bytes are written only under their strobe.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strb <= '0;
    end else begin
      for (int l = 0; l < WBUF_LINES; l++) begin
        if (alloc && free_line == WBUF_IDX_W'(l)) begin
          strb[l] <= '0;
        end else if (beat_valid && beat_line == WBUF_IDX_W'(l)) begin
          strb[l] <= strb_after;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < WBUF_LINES; l++) begin
      if (alloc && free_line == WBUF_IDX_W'(l)) begin
        owner[l] <= alloc_entry;
      end
      if (beat_valid && beat_line == WBUF_IDX_W'(l)) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (beat_mask[b]) begin
            data[l][8*b+:8] <= beat_data[8*(b%HalfBytes)+:8];
          end
        end
      end else if (comp_res.valid && comp_res.res.dst == CDST_WRITE
          && WBUF_IDX_W'(comp_res.res.dst_idx) == WBUF_IDX_W'(l)) begin
        data[l] <= comp_res.res.payload;
        size[l] <= comp_res.res.size;
      end
    end
  end

  // COMPRESSION QUEUE
  logic [WBUF_LINES-1:0][WBUF_IDX_W-1:0] queue;
  logic [QueueW-1:0] queue_head;
  logic [QueueW-1:0] queue_tail;
  logic [QueueW:0] queue_count;
  logic queue_push;
  logic queue_pop;
  logic req_open;

  assign queue_push = beat_valid && beat_last && last_full;
  assign req_open   = !write_req.valid || write_req.ready;
  assign queue_pop  = req_open && queue_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (queue_push) begin
        queue_tail <= queue_tail + 1'b1;
      end
      if (queue_pop) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_count <= queue_count + (QueueW + 1)'(queue_push) - (QueueW + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue[queue_tail] <= beat_line;
    end
  end

  // WRITE REQUEST REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_req.valid <= 1'b0;
    end else if (req_open) begin
      write_req.valid <= queue_count != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      write_req.req.data    <= data[queue[queue_head]];
      write_req.req.dst     <= CDST_WRITE;
      write_req.req.dst_idx <= TAG_ID_W'(queue[queue_head]);
    end
  end

  assign comp_done_valid = comp_res.valid && comp_res.res.dst == CDST_WRITE;
  assign comp_done_entry = owner[WBUF_IDX_W'(comp_res.res.dst_idx)];

  // READ PORTS
  assign issue_data = data[issue_line];
  assign issue_strb = strb[issue_line];
  assign issue_size = size[issue_line];
  assign merge_data = data[merge_line];
  assign merge_strb = strb[merge_line];

endmodule
