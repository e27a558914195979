// Metadata write-back buffer and the zero writes of FORMAT on the metadata write channel.
module coo_mcc_md_wb
  import coo_pkg::AXI_STRB_W;
  import coo_mcc_pkg::*;
  import coo_mcc_md_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  mem_addr_t                     md_base,
    input  page_count_t                   page_count,
    // pushes from M4 and take-backs by fills
    input  logic                          push_valid,
    input  page_t                         push_page,
    input  md_entry_t                     push_entry,
    input  logic                          take_valid,
    input  wb_idx_t                       take_slot,
    output logic                          has_free,
    output logic                          empty,
    output logic        [MD_WB_SLOTS-1:0] queued,
    output logic        [MD_WB_SLOTS-1:0] sent,
    output page_t       [MD_WB_SLOTS-1:0] pages,
    output md_entry_t   [MD_WB_SLOTS-1:0] entries,
    // FORMAT
    input  logic                          format_start,
    output logic                          format_busy,
    // downstream writes
    output logic                          aw_valid,
    input  logic                          aw_ready,
    output logic        [    DN_ID_W-1:0] aw_id,
    output mem_addr_t                     aw_addr,
    output logic        [   DN_LEN_W-1:0] aw_len,
    output logic                          w_valid,
    input  logic                          w_ready,
    output logic        [  MD_BEAT_W-1:0] w_data,
    output logic        [ AXI_STRB_W-1:0] w_strb,
    output logic                          w_last,
    input  logic                          b_valid,
    input  logic        [    DN_ID_W-1:0] b_id,
    input  logic        [            1:0] b_resp,
    // write-back error
    output logic                          err_valid,
    output mem_addr_t                     err_addr
);

  localparam int unsigned FORMAT_WINDOW = 16;
  localparam int unsigned WINDOW_W = $clog2(FORMAT_WINDOW + 1);

  typedef enum logic [1:0] {
    SLOT_FREE   = 2'd0,
    SLOT_QUEUED = 2'd1,
    SLOT_SENT   = 2'd2   // AW presented, until its B
  } slot_state_t;

  typedef enum logic [1:0] {
    WR_IDLE  = 2'd0,
    WR_AW    = 2'd1,
    WR_FIRST = 2'd2,
    WR_LAST  = 2'd3
  } wr_state_t;

  slot_state_t [MD_WB_SLOTS-1:0] slot_state;
  wr_state_t                     wr_state;
  logic                          wr_format;
  wb_idx_t                       wr_slot;
  logic                          push_pick;
  wb_idx_t                       push_slot;
  logic                          send_pick;
  wb_idx_t                       send_slot;
  logic                          format_active;
  logic                          format_writing;  // buffer drained, pages still to write
  page_count_t                   format_page;
  page_count_t                   format_acked;
  logic        [   WINDOW_W-1:0] format_open;
  logic                          format_pick;
  logic                          wb_b;
  logic                          format_b;
  logic        [  MD_LINE_W-1:0] wr_line;

  always_comb begin
    for (int slot = 0; slot < MD_WB_SLOTS; slot++) begin
      queued[slot] = slot_state[slot] == SLOT_QUEUED;
      sent[slot]   = slot_state[slot] == SLOT_SENT;
    end
  end

  // SLOT CHOICE
  always_comb begin
    push_pick = 1'b0;
    push_slot = '0;
    send_pick = 1'b0;
    send_slot = '0;
    for (int slot = MD_WB_SLOTS - 1; slot >= 0; slot--) begin
      if (slot_state[slot] == SLOT_FREE) begin
        push_pick = 1'b1;
        push_slot = wb_idx_t'(slot);
      end
      if (queued[slot] && !(take_valid && take_slot == wb_idx_t'(slot))) begin
        send_pick = 1'b1;
        send_slot = wb_idx_t'(slot);
      end
    end
    send_pick &= wr_state == WR_IDLE;
  end

  assign has_free = push_pick;

  always_comb begin
    empty = wr_state == WR_IDLE;
    for (int slot = 0; slot < MD_WB_SLOTS; slot++) begin
      empty &= slot_state[slot] == SLOT_FREE;
    end
  end

  // SLOTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_state <= '{default: SLOT_FREE};
    end else begin
      if (push_valid) begin
        slot_state[push_slot] <= SLOT_QUEUED;
      end
      if (take_valid) begin
        slot_state[take_slot] <= SLOT_FREE;
      end
      if (send_pick) begin
        slot_state[send_slot] <= SLOT_SENT;
      end
      if (wb_b) begin
        slot_state[b_id[WB_IDX_W-1:0]] <= SLOT_FREE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      pages[push_slot]   <= push_page;
      entries[push_slot] <= push_entry;
    end
  end

  // FORMAT
  // Zero writes start once every write-back has its B, so that none lands after them.
  assign format_pick = format_writing && wr_state == WR_IDLE && !send_pick
      && format_page < page_count && format_open < WINDOW_W'(FORMAT_WINDOW);

  assign wb_b = b_valid && b_id != FORMAT_ID;
  assign format_b = b_valid && b_id == FORMAT_ID;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      format_active  <= 1'b0;
      format_writing <= 1'b0;
      format_page    <= '0;
      format_acked   <= '0;
      format_open    <= '0;
    end else begin
      if (format_start) begin
        format_active  <= 1'b1;
        format_writing <= 1'b0;
        format_page    <= '0;
        format_acked   <= '0;
      end else if (format_active && !format_writing && empty) begin
        format_writing <= 1'b1;
      end else if (format_writing && format_page == page_count && format_open == '0) begin
        format_active  <= 1'b0;
        format_writing <= 1'b0;
      end
      if (format_pick) begin
        format_page <= format_page + page_count_t'(1);
      end
      if (format_b) begin
        format_acked <= format_acked + page_count_t'(1);
      end
      format_open <= format_open + WINDOW_W'(format_pick) - WINDOW_W'(format_b);
    end
  end

  assign format_busy = format_active;

  // WRITE CHANNEL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_state <= WR_IDLE;
    end else begin
      case (wr_state)
        WR_IDLE:  if (send_pick || format_pick) wr_state <= WR_AW;
        WR_AW:    if (aw_ready) wr_state <= WR_FIRST;
        WR_FIRST: if (w_ready) wr_state <= WR_LAST;
        default:  if (w_ready) wr_state <= WR_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (send_pick) begin
      wr_format <= 1'b0;
      wr_slot   <= send_slot;
      aw_id     <= DN_ID_W'(send_slot);
      aw_addr   <= entry_addr(md_base, pages[send_slot]);
    end else if (format_pick) begin
      wr_format <= 1'b1;
      aw_id     <= FORMAT_ID;
      aw_addr   <= entry_addr(md_base, format_page[PAGE_W-1:0]);
    end
  end

  assign aw_valid = wr_state == WR_AW;
  assign aw_len   = DN_LEN_W'(MD_LINE_BEATS - 1);
  assign wr_line  = wr_format ? '0 : {{MD_PAD_W{1'b0}}, entries[wr_slot]};
  assign w_valid  = wr_state == WR_FIRST || wr_state == WR_LAST;
  assign w_data   = wr_state == WR_LAST ? wr_line[MD_LINE_W-1:MD_BEAT_W] : wr_line[MD_BEAT_W-1:0];
  assign w_strb   = '1;
  assign w_last   = wr_state == WR_LAST;

  // WRITE ERRORS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
    end else begin
      err_valid <= b_valid && b_resp[1];
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      err_addr <= format_b ? entry_addr(md_base, format_acked[PAGE_W-1:0]) :
          entry_addr(md_base, pages[b_id[WB_IDX_W-1:0]]);
    end
  end

endmodule
