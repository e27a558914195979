// Repack engine: moves an overflowing page into a fresh block with a new layout.
module coo_mcc_repack
  import coo_pkg::SIZE_W;
  import coo_pkg::LINE_W;
  import coo_pkg::line_t;
  import coo_mcc_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          coo_mcc_trigger_if.repack trigger,
          coo_mcc_rp_op_if.repack   rp_op,
          coo_mcc_rp_dp_if.repack   rp_dp,
          coo_mcc_pool_if.repack    pool,
          coo_mcc_done_if.source    rp_done,
          coo_mcc_ctl_if.repack     ctl,
          coo_mcc_event_if.source   event_out
);

  localparam int unsigned OFFSET_W = PAGE_SEG_W - 1;
  localparam int unsigned PENDING_W = PAGE_LINE_W + 1;
  localparam int unsigned DRAIN_SETTLE = 4;  // cycles before the drain level is trusted
  localparam int unsigned SETTLE_W = $clog2(DRAIN_SETTLE + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef enum logic [3:0] {
    IDLE         = 4'd0,
    POP          = 4'd1,
    DRAIN        = 4'd2,
    GATHER       = 4'd3,
    WRITE_OUT    = 4'd4,
    INSTALL      = 4'd5,
    INSTALL_WAIT = 4'd6,
    PUSH_OLD     = 4'd7,
    ABANDON      = 4'd8,   // wait for the accesses in flight
    PUSH_NEW     = 4'd9,
    UNLOCK       = 4'd10,
    UNLOCK_WAIT  = 4'd11
  } state_t;

  state_t                                  state_q;
  state_t                                  state_next;

  // Held trigger
  req_idx_t                                tag_q;
  page_t                                   page_q;
  page_line_t                              line_q;
  class_t                                  need_class_q;
  logic       [PAGE_LINES-1:0][SIZE_W-1:0] stored_q;
  logic       [PAGE_LINES-1:0][SIZE_W-1:0] old_slot_q;
  infl_t      [INFL_SLOTS-1:0]             old_infl_q;
  block_t                                  old_block_q;
  class_t                                  old_class_q;
  logic                                    old_mapped_q;
  block_t                                  new_block_q;
  class_t                                  new_class_q;
  logic       [  SETTLE_W-1:0]             settle_q;
  logic                                    capture;

  // Walk and command stage
  logic                                    walk_start;
  logic                                    walk_go;
  logic                                    walk_valid;
  page_line_t                              walk_line;
  logic                                    walk_issue;
  logic       [    SIZE_W-1:0]             walk_size;
  logic       [  OFFSET_W-1:0]             walk_offset;
  logic                                    gathering;
  logic                                    writing;
  logic                                    stage_free;
  logic                                    load;
  logic                                    cmd_valid_q;
  logic                                    cmd_write_q;
  page_line_t                              cmd_line_q;
  mem_addr_t                               cmd_addr_q;
  logic       [    SIZE_W-1:0]             cmd_size_q;
  logic       [ PENDING_W-1:0]             pending_q;
  logic                                    cmd_fire;
  logic                                    response;
  logic                                    phase_done;
  logic       [  OFFSET_W-1:0]             offset_q     [PAGE_LINES];
  mem_addr_t                               old_base;
  mem_addr_t                               new_base;

  // Errors and results
  logic                                    bad_response;
  page_line_t                              bad_line;
  logic                                    failed_q;
  logic                                    fail_write_q;
  page_line_t                              fail_line_q;
  logic                                    install_done;
  logic                                    unlock_done;
  logic                                    done_valid_q;
  mcc_done_t                               done_q;
  mcc_err_t                                err_q;
  mcc_count_t                              count_q;

  // Page buffer
  logic                                    buf_en;
  logic                                    buf_wr;
  page_line_t                              buf_addr;
  line_t                                   buf_wr_data;
  line_t                                   buf_rd_data;

  assign capture = state_q == IDLE && trigger.valid;
  assign old_base = {old_block_q, {BLOCK_SHIFT{1'b0}}};
  assign new_base = {new_block_q, {BLOCK_SHIFT{1'b0}}};

  // STATE
  assign gathering = state_q == GATHER;
  assign writing = state_q == WRITE_OUT;
  assign phase_done = !walk_valid && !cmd_valid_q && pending_q == '0;
  assign install_done = rp_op.ready && rp_op.done || state_q == INSTALL_WAIT && rp_op.done;
  assign unlock_done = rp_op.ready && rp_op.done || state_q == UNLOCK_WAIT && rp_op.done;

  always_comb begin
    state_next = state_q;
    case (state_q)
      IDLE: begin
        if (trigger.valid) begin
          state_next = POP;
        end
      end
      POP: begin
        if (pool.pop_ack) begin
          state_next = DRAIN;
        end
      end
      DRAIN: begin
        if (settle_q == SETTLE_W'(DRAIN_SETTLE) && !rp_dp.drain_busy) begin
          state_next = GATHER;
        end
      end
      GATHER: begin
        if (failed_q) begin
          state_next = ABANDON;
        end else if (phase_done) begin
          state_next = WRITE_OUT;
        end
      end
      WRITE_OUT: begin
        if (failed_q) begin
          state_next = ABANDON;
        end else if (phase_done) begin
          state_next = INSTALL;
        end
      end
      INSTALL: begin
        if (install_done) begin
          state_next = old_mapped_q ? PUSH_OLD : IDLE;
        end else if (rp_op.ready) begin
          state_next = INSTALL_WAIT;
        end
      end
      INSTALL_WAIT: begin
        if (install_done) begin
          state_next = old_mapped_q ? PUSH_OLD : IDLE;
        end
      end
      PUSH_OLD: begin
        if (pool.push_ready) begin
          state_next = IDLE;
        end
      end
      ABANDON: begin
        if (!cmd_valid_q && pending_q == '0) begin
          state_next = PUSH_NEW;
        end
      end
      PUSH_NEW: begin
        if (pool.push_ready) begin
          state_next = UNLOCK;
        end
      end
      UNLOCK: begin
        if (unlock_done) begin
          state_next = IDLE;
        end else if (rp_op.ready) begin
          state_next = UNLOCK_WAIT;
        end
      end
      UNLOCK_WAIT: begin
        if (unlock_done) begin
          state_next = IDLE;
        end
      end
      default: begin
        state_next = IDLE;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q  <= IDLE;
      settle_q <= '0;
    end else begin
      state_q <= state_next;
      if (capture) begin
        settle_q <= '0;
      end else if (settle_q != SETTLE_W'(DRAIN_SETTLE)) begin
        settle_q <= settle_q + SETTLE_W'(1);
      end
    end
  end

  // TRIGGER CAPTURE
  // STORED' holds the new size of the written line, and nothing else for an unmapped page.
  always_ff @(posedge clk) begin
    if (capture) begin
      tag_q <= trigger.trigger.tag;
      page_q <= trigger.trigger.page;
      line_q <= trigger.trigger.line;
      need_class_q <= trigger.trigger.need_class;
      old_slot_q <= trigger.trigger.entry.slot;
      old_infl_q <= trigger.trigger.entry.infl;
      old_block_q <= trigger.trigger.entry.block;
      old_class_q <= trigger.trigger.entry.cls;
      old_mapped_q <= trigger.trigger.entry.mapped;
      for (int index = 0; index < PAGE_LINES; index++) begin
        if (index == int'(trigger.trigger.line)) begin
          stored_q[index] <= trigger.trigger.size;
        end else if (trigger.trigger.entry.mapped) begin
          stored_q[index] <= trigger.trigger.entry.stored[index];
        end else begin
          stored_q[index] <= '0;
        end
      end
    end
  end

  // NEW BLOCK
  always_ff @(posedge clk) begin
    if (state_q == POP && pool.pop_ack) begin
      new_block_q <= pool.pop_block;
      new_class_q <= pool.pop_got_class;
    end
  end

  assign pool.pop_valid = state_q == POP;
  assign pool.pop_class = need_class_q;
  assign pool.push_valid = state_q == PUSH_OLD || state_q == PUSH_NEW;
  assign pool.push_block = state_q == PUSH_OLD ? old_block_q : new_block_q;
  assign pool.push_class = state_q == PUSH_OLD ? old_class_q : new_class_q;

  // LINE WALK
  assign walk_start = (state_q == DRAIN && state_next == GATHER) || (state_q == GATHER && state_next == WRITE_OUT);

  coo_mcc_rp_walk u_walk (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (walk_start),
      .advance   (walk_go),
      .gather    (gathering),
      .stored    (stored_q),
      .old_slot  (old_slot_q),
      .old_infl  (old_infl_q),
      .old_class (old_class_q),
      .old_mapped(old_mapped_q),
      .skip_line (line_q),
      .new_class (new_class_q),
      .valid     (walk_valid),
      .line      (walk_line),
      .issue     (walk_issue),
      .size      (walk_size),
      .offset    (walk_offset)
  );

  // COMMAND STAGE
  // The page buffer holds its read data while the stage waits, so a write-out keeps its payload.
  assign stage_free = !cmd_valid_q || rp_dp.cmd_ready;
  assign walk_go = (gathering || writing) && !failed_q && walk_valid && (!walk_issue || stage_free);
  assign load = walk_go && walk_issue;
  assign cmd_fire = cmd_valid_q && rp_dp.cmd_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
    end else if (load) begin
      cmd_valid_q <= 1'b1;
    end else if (rp_dp.cmd_ready) begin
      cmd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cmd_write_q <= writing;
      cmd_line_q <= walk_line;
      cmd_size_q <= walk_size;
      cmd_addr_q <= (writing ? new_base : old_base) + MEM_ADDR_W'({walk_offset, 4'b0000});
      offset_q[walk_line] <= walk_offset;
    end
  end

  assign rp_dp.cmd_valid = cmd_valid_q;
  assign rp_dp.cmd.write = cmd_write_q;
  assign rp_dp.cmd.line = cmd_line_q;
  assign rp_dp.cmd.addr = cmd_addr_q;
  assign rp_dp.cmd.size = cmd_size_q;
  assign rp_dp.cmd.payload = cmd_write_q ? buf_rd_data : '0;
  assign rp_dp.drain_page = page_q;

  // ACCESSES IN FLIGHT
  assign response = rp_dp.gather_valid || rp_dp.wdone_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PENDING_W'(cmd_fire) - PENDING_W'(response);
    end
  end

  // PAGE BUFFER
  assign buf_en = capture || rp_dp.gather_valid || (load && writing);
  assign buf_wr = capture || rp_dp.gather_valid;
  assign buf_addr = capture ? trigger.trigger.line : rp_dp.gather_valid ? rp_dp.gather.line : walk_line;
  assign buf_wr_data = capture ? trigger.trigger.payload : rp_dp.gather.payload;

  coo_ram_1p #(
      .DEPTH(PAGE_LINES),
      .WIDTH(LINE_W)
  ) u_page_buf (
      .clk    (clk),
      .en     (buf_en),
      .wr     (buf_wr),
      .addr   (buf_addr),
      .wr_data(buf_wr_data),
      .rd_data(buf_rd_data)
  );

  // ERRORS
  assign bad_response = (rp_dp.gather_valid && rp_dp.gather.resp != RESP_OKAY)
      || (rp_dp.wdone_valid && rp_dp.wdone_resp != RESP_OKAY);
  assign bad_line = rp_dp.gather_valid ? rp_dp.gather.line : rp_dp.wdone_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed_q <= 1'b0;
    end else if (capture) begin
      failed_q <= 1'b0;
    end else if (bad_response) begin
      failed_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (bad_response && !failed_q) begin
      fail_write_q <= rp_dp.wdone_valid;
      fail_line_q  <= bad_line;
    end
  end

  // METADATA OPERATION
  always_comb begin
    rp_op.op = '0;
    rp_op.op.page = page_q;
    if (state_q == UNLOCK || state_q == UNLOCK_WAIT) begin
      rp_op.op.kind = RPOP_UNLOCK;
    end else begin
      rp_op.op.kind = RPOP_INSTALL;
      rp_op.op.entry.mapped = 1'b1;
      rp_op.op.entry.cls = new_class_q;
      rp_op.op.entry.block = new_block_q;
      rp_op.op.entry.stored = stored_q;
      for (int index = 0; index < PAGE_LINES; index++) begin
        rp_op.op.entry.slot[index] = new_class_q == CLASS_FIXED ? SIZE_W'(4) : stored_q[index];
      end
    end
  end

  assign rp_op.valid = state_q == INSTALL || state_q == UNLOCK;

  // COMPLETION, EVENTS AND ERROR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      count_q <= '0;
      err_q.valid <= 1'b0;
    end else begin
      done_valid_q <= 1'b0;
      count_q <= '0;
      err_q.valid <= 1'b0;
      if ((state_q == INSTALL || state_q == INSTALL_WAIT) && install_done) begin
        done_valid_q <= 1'b1;
        count_q.repack <= 1'b1;
        count_q.map_valid <= 1'b1;
        count_q.map_class <= new_class_q;
        count_q.unmap_valid <= old_mapped_q;
        count_q.unmap_class <= old_class_q;
      end
      if ((state_q == UNLOCK || state_q == UNLOCK_WAIT) && unlock_done) begin
        done_valid_q <= 1'b1;
        err_q.valid  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == INSTALL || state_q == INSTALL_WAIT) && install_done) begin
      done_q.tag  <= tag_q;
      done_q.resp <= RESP_OKAY;
    end
    if ((state_q == UNLOCK || state_q == UNLOCK_WAIT) && unlock_done) begin
      done_q.tag <= tag_q;
      done_q.resp <= RESP_SLVERR;
      err_q.code <= fail_write_q ? ERR_REPACK_WRITE : ERR_REPACK_READ;
      err_q.addr  <= (fail_write_q ? new_base : old_base) + MEM_ADDR_W'({offset_q[fail_line_q], 4'b0000});
    end
  end

  assign rp_done.valid = done_valid_q;
  assign rp_done.done = done_q;
  assign event_out.err = err_q;
  assign event_out.count = count_q;
  assign trigger.busy = state_q != IDLE;
  assign ctl.rp_idle = state_q == IDLE;

endmodule
