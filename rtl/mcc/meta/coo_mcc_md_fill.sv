// Metadata MSHRs, fill reads, fill buffer and the install request of the metadata pipeline.
module coo_mcc_md_fill
  import coo_mcc_pkg::*;
  import coo_mcc_md_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  mem_addr_t                   md_base,
    // allocation and release from M4
    input  logic                        alloc_valid,
    input  mshr_idx_t                   alloc_idx,
    input  page_t                       alloc_page,
    input  logic                        release_valid,  // install applied
    input  mshr_idx_t                   release_idx,
    output logic      [   MD_MSHRS-1:0] busy,
    output logic      [   MD_MSHRS-1:0] err,
    output page_t     [   MD_MSHRS-1:0] pages,
    // write-back buffer
    input  logic      [MD_WB_SLOTS-1:0] wb_queued,      // AW not yet presented
    input  logic      [MD_WB_SLOTS-1:0] wb_sent,
    input  page_t     [MD_WB_SLOTS-1:0] wb_pages,
    input  md_entry_t [MD_WB_SLOTS-1:0] wb_entries,
    output logic                        take_valid,
    output wb_idx_t                     take_slot,
    // downstream reads
    output logic                        ar_valid,
    input  logic                        ar_ready,
    output logic      [    DN_ID_W-1:0] ar_id,
    output mem_addr_t                   ar_addr,
    output logic      [   DN_LEN_W-1:0] ar_len,
    input  logic                        r_valid,
    input  logic      [    DN_ID_W-1:0] r_id,
    input  logic      [  MD_BEAT_W-1:0] r_data,
    input  logic      [            1:0] r_resp,
    input  logic                        r_last,
    // install
    output logic                        inst_valid,
    input  logic                        inst_take,
    output page_t                       inst_page,
    output md_entry_t                   inst_entry,
    output logic                        inst_dirty,
    output mshr_idx_t                   inst_mshr,
    // fill error
    output logic                        err_valid,
    output mem_addr_t                   err_addr
);

  typedef enum logic [2:0] {
    MSHR_FREE   = 3'd0,
    MSHR_CHECK  = 3'd1,  // looks for its page in the write-back buffer, then reads
    MSHR_READ   = 3'd2,  // AR sent
    MSHR_READY  = 3'd3,  // entry in the fill buffer
    MSHR_STAGED = 3'd4   // install requested or in the pipeline
  } mshr_state_t;

  mshr_state_t [ MD_MSHRS-1:0]               state;
  logic        [ MD_MSHRS-1:0]               dirty;
  logic        [ MD_MSHRS-1:0]               first_seen;
  logic        [ MD_MSHRS-1:0]               beat_err;
  logic        [ MD_MSHRS-1:0]               queued_hit;
  logic        [ MD_MSHRS-1:0]               sent_hit;
  logic        [ MD_MSHRS-1:0][WB_IDX_W-1:0] queued_slot;
  logic                                      take_pick;
  mshr_idx_t                                 take_mshr;
  logic                                      read_pick;
  mshr_idx_t                                 read_mshr;
  logic                                      ready_pick;
  mshr_idx_t                                 ready_mshr;
  logic                                      stage_pending;
  mshr_idx_t                                 stage_idx;
  mshr_idx_t                                 r_mshr;
  logic                                      r_first;
  logic                                      r_bad;
  logic                                      buf_wr_low;
  logic                                      buf_wr_high;
  mshr_idx_t                                 buf_wr_idx;
  logic        [MD_BEAT_W-1:0]               buf_wr_low_data;
  logic        [MD_BEAT_W-1:0]               buf_wr_high_data;
  logic        [MD_BEAT_W-1:0]               buf_rd_low;
  logic        [MD_BEAT_W-1:0]               buf_rd_high;
  logic        [MD_LINE_W-1:0]               take_line;
  logic        [MD_LINE_W-1:0]               staged_line;

  always_comb begin
    for (int mshr = 0; mshr < MD_MSHRS; mshr++) begin
      busy[mshr] = state[mshr] != MSHR_FREE;
    end
  end

  // WRITE-BACK BUFFER MATCH
  // A queued write-back of the page is taken back, and a sent one is waited for, so that the
  // read never passes a write of the same entry.
  always_comb begin
    for (int mshr = 0; mshr < MD_MSHRS; mshr++) begin
      queued_hit[mshr]  = 1'b0;
      sent_hit[mshr]    = 1'b0;
      queued_slot[mshr] = '0;
      for (int slot = 0; slot < MD_WB_SLOTS; slot++) begin
        if (wb_pages[slot] == pages[mshr]) begin
          if (wb_queued[slot]) begin
            queued_hit[mshr]  = 1'b1;
            queued_slot[mshr] = wb_idx_t'(slot);
          end
          if (wb_sent[slot]) begin
            sent_hit[mshr] = 1'b1;
          end
        end
      end
    end
  end

  // A take writes both halves of the fill buffer, so it waits for a cycle without an R beat.
  always_comb begin
    take_pick = 1'b0;
    take_mshr = '0;
    read_pick = 1'b0;
    read_mshr = '0;
    for (int mshr = MD_MSHRS - 1; mshr >= 0; mshr--) begin
      if (state[mshr] == MSHR_CHECK && queued_hit[mshr]) begin
        take_pick = 1'b1;
        take_mshr = mshr_idx_t'(mshr);
      end
      if (state[mshr] == MSHR_CHECK && !queued_hit[mshr] && !sent_hit[mshr]) begin
        read_pick = 1'b1;
        read_mshr = mshr_idx_t'(mshr);
      end
    end
    take_pick &= !r_valid;
    read_pick &= !ar_valid || ar_ready;
  end

  assign take_valid = take_pick;
  assign take_slot  = queued_slot[take_mshr];

  // READ REQUEST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
    end else if (read_pick) begin
      ar_valid <= 1'b1;
    end else if (ar_ready) begin
      ar_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_pick) begin
      ar_id   <= DN_ID_W'(read_mshr);
      ar_addr <= entry_addr(md_base, pages[read_mshr]);
    end
  end

  assign ar_len  = DN_LEN_W'(MD_LINE_BEATS - 1);

  // READ DATA
  assign r_mshr  = r_id[MD_MSHR_W-1:0];
  assign r_first = !first_seen[r_mshr];
  assign r_bad   = r_resp[1] || beat_err[r_mshr];

  always_comb begin
    buf_wr_low       = 1'b0;
    buf_wr_high      = 1'b0;
    buf_wr_idx       = r_mshr;
    take_line        = {{MD_PAD_W{1'b0}}, wb_entries[take_slot]};
    buf_wr_low_data  = r_data;
    buf_wr_high_data = r_data;
    if (r_valid) begin
      buf_wr_low  = r_first;
      buf_wr_high = !r_first;
    end else if (take_pick) begin
      buf_wr_low       = 1'b1;
      buf_wr_high      = 1'b1;
      buf_wr_idx       = take_mshr;
      buf_wr_low_data  = take_line[MD_BEAT_W-1:0];
      buf_wr_high_data = take_line[MD_LINE_W-1:MD_BEAT_W];
    end
  end

  coo_ram_1r1w #(
      .DEPTH(MD_MSHRS),
      .WIDTH(MD_BEAT_W)
  ) u_buf_low (
      .clk    (clk),
      .rd_en  (ready_pick),
      .rd_addr(ready_mshr),
      .rd_data(buf_rd_low),
      .wr_en  (buf_wr_low),
      .wr_addr(buf_wr_idx),
      .wr_data(buf_wr_low_data),
      .wr_mask({MD_BEAT_W{1'b1}})
  );

  coo_ram_1r1w #(
      .DEPTH(MD_MSHRS),
      .WIDTH(MD_BEAT_W)
  ) u_buf_high (
      .clk    (clk),
      .rd_en  (ready_pick),
      .rd_addr(ready_mshr),
      .rd_data(buf_rd_high),
      .wr_en  (buf_wr_high),
      .wr_addr(buf_wr_idx),
      .wr_data(buf_wr_high_data),
      .wr_mask({MD_BEAT_W{1'b1}})
  );

  // INSTALL STAGING
  always_comb begin
    ready_pick = 1'b0;
    ready_mshr = '0;
    for (int mshr = MD_MSHRS - 1; mshr >= 0; mshr--) begin
      if (state[mshr] == MSHR_READY) begin
        ready_pick = 1'b1;
        ready_mshr = mshr_idx_t'(mshr);
      end
    end
    ready_pick &= !stage_pending && !inst_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_pending <= 1'b0;
      inst_valid    <= 1'b0;
    end else begin
      stage_pending <= ready_pick;
      if (stage_pending) begin
        inst_valid <= 1'b1;
      end else if (inst_take) begin
        inst_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ready_pick) begin
      stage_idx <= ready_mshr;
    end
  end

  assign staged_line = {buf_rd_high, buf_rd_low};

  always_ff @(posedge clk) begin
    if (stage_pending) begin
      inst_entry <= staged_line[MD_ENTRY_W-1:0];
      inst_page  <= pages[stage_idx];
      inst_dirty <= dirty[stage_idx];
      inst_mshr  <= stage_idx;
    end
  end

  // MSHR STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= '{default: MSHR_FREE};
      err        <= '0;
      dirty      <= '0;
      first_seen <= '0;
      beat_err   <= '0;
    end else begin
      if (alloc_valid) begin
        state[alloc_idx]      <= MSHR_CHECK;
        err[alloc_idx]        <= 1'b0;
        dirty[alloc_idx]      <= 1'b0;
        first_seen[alloc_idx] <= 1'b0;
        beat_err[alloc_idx]   <= 1'b0;
      end
      if (take_pick) begin
        state[take_mshr] <= MSHR_READY;
        dirty[take_mshr] <= 1'b1;
      end
      if (read_pick) begin
        state[read_mshr] <= MSHR_READ;
      end
      if (r_valid) begin
        first_seen[r_mshr] <= 1'b1;
        beat_err[r_mshr]   <= r_bad;
        if (r_last) begin
          state[r_mshr] <= r_bad ? MSHR_FREE : MSHR_READY;
          err[r_mshr]   <= r_bad;
        end
      end
      if (ready_pick) begin
        state[ready_mshr] <= MSHR_STAGED;
      end
      if (release_valid) begin
        state[release_idx] <= MSHR_FREE;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      pages[alloc_idx] <= alloc_page;
    end
  end

  // FILL ERROR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
    end else begin
      err_valid <= r_valid && r_last && r_bad;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid && r_last) begin
      err_addr <= entry_addr(md_base, pages[r_mshr]);
    end
  end

endmodule
