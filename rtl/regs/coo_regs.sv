// APB register block: enables, maintenance commands, error log, interrupt and counters.
module coo_regs
  import coo_pkg::*;
#(
    parameter int unsigned LINES_DELTA_W = 7,  // covers the 32 lines of a whole set
    parameter int unsigned SEGS_DELTA_W  = 8   // covers the 64 segments of a whole set
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                [   APB_ADDR_W-1:0] s_apb_paddr,
    input  logic                                    s_apb_psel,
    input  logic                                    s_apb_penable,
    input  logic                                    s_apb_pwrite,
    input  logic                [   APB_DATA_W-1:0] s_apb_pwdata,
    input  logic                [              3:0] s_apb_pstrb,
    input  logic                [              2:0] s_apb_pprot,
    output logic                [   APB_DATA_W-1:0] s_apb_prdata,
    output logic                                    s_apb_pready,
    output logic                                    s_apb_pslverr,
    output logic                                    irq,
    output cfg_t                                    cfg,
           coo_op_if.source                         maint_op,
           coo_res_if.sink                          res,
           coo_status_if.reader                     status,
    input  logic                                    maint_wb_pending = 1'b0,
    input  logic                                    fill_err_valid,
    input  line_addr_t                              fill_err_addr,
    input  logic                                    wb_err_valid,
    input  line_addr_t                              wb_err_addr,
    input  logic                                    delta_valid,
    input  logic signed         [LINES_DELTA_W-1:0] lines_delta,
    input  logic signed         [ SEGS_DELTA_W-1:0] segs_delta,
    input  logic                                    compaction_done,
    input  logic                                    compaction_stall
);

  // REGISTER MAP
  localparam int unsigned LINES_CNT_W = 16;  // 0 to 32,768
  localparam int unsigned SEGS_CNT_W = 17;  // 0 to 65,536
  localparam int unsigned ERR_COUNT_W = 8;
  localparam int unsigned EVENT_CNT_W = 32;
  localparam int unsigned IRQ_W = 2;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h434F_4F31;  // "COO1"
  localparam logic [15:0] VERSION_MAJOR = 16'd1;
  localparam logic [15:0] VERSION_MINOR = 16'd0;

  typedef enum logic [3:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_CTRL,
    REG_MAINT_CMD,
    REG_MAINT_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_ERR_INFO,
    REG_ERR_ADDR_LO,
    REG_ERR_ADDR_HI,
    REG_CNT_LINES,
    REG_CNT_SEGS,
    REG_CNT_COMPACTIONS,
    REG_CNT_COMPACT_STALL
  } reg_sel_t;

  typedef enum logic [2:0] {
    MAINT_IDLE,
    MAINT_ISSUE,    // valid held until ready
    MAINT_PENDING,  // in the pipeline, waiting for its resolution
    MAINT_RETRY,    // replayed, waiting for the replay condition
    MAINT_DRAIN     // resolved, waiting for the B of the set's write-backs
  } maint_state_t;

  // Offsets that are not word aligned fall to the default and answer PSLVERR.
  function automatic reg_sel_t decode(logic [APB_ADDR_W-1:0] addr);
    case (addr)
      12'h000: return REG_ID;
      12'h004: return REG_VERSION;
      12'h010: return REG_CTRL;
      12'h020: return REG_MAINT_CMD;
      12'h024: return REG_MAINT_STATUS;
      12'h030: return REG_IRQ_STATUS;
      12'h034: return REG_IRQ_ENABLE;
      12'h040: return REG_ERR_INFO;
      12'h044: return REG_ERR_ADDR_LO;
      12'h048: return REG_ERR_ADDR_HI;
      12'h050: return REG_CNT_LINES;
      12'h054: return REG_CNT_SEGS;
      12'h058: return REG_CNT_COMPACTIONS;
      12'h05C: return REG_CNT_COMPACT_STALL;
      default: return REG_NONE;
    endcase
  endfunction

  function automatic logic read_only(reg_sel_t sel);
    return sel inside {REG_ID, REG_VERSION, REG_MAINT_STATUS, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI,
                       REG_CNT_LINES, REG_CNT_SEGS};
  endfunction

  // APB ACCESS
  // PRDATA and PSLVERR are loaded in the cycle before the last access cycle, normally the setup
  // phase, to keep them off the PSEL and register paths. A read returns the registers as they
  // were in that cycle. The address is registered as well for the write strobes. APB holds
  // PADDR and PWRITE from the setup phase through the access phase.
  logic ready_q;
  reg_sel_t sel_q;
  reg_sel_t next_sel;
  logic access;
  logic access_next;  // the next cycle is an access phase
  logic maint_busy;
  logic next_error;
  logic write_ok;
  logic pslverr_q;
  logic [APB_DATA_W-1:0] read_data;
  logic [APB_DATA_W-1:0] prdata_q;

  assign next_sel = decode(s_apb_paddr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      sel_q   <= REG_NONE;
    end else begin
      ready_q <= 1'b1;
      sel_q   <= next_sel;
    end
  end

  assign access = s_apb_psel && s_apb_penable && ready_q;
  assign access_next = s_apb_psel && (!s_apb_penable || !ready_q);
  assign next_error = next_sel == REG_NONE || (s_apb_pwrite && read_only(
      next_sel
  )) || (s_apb_pwrite && next_sel == REG_MAINT_CMD && maint_busy);

  // The write enable reuses the registered error, so a command write is refused on BUSY as it
  // was in the setup phase, the same as its PSLVERR.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pslverr_q <= 1'b0;
    end else begin
      pslverr_q <= access_next && next_error;
    end
  end

  // PRDATA is cleared by reset so that it is known in the setup phase of the first read too.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata_q <= '0;
    end else if (access_next) begin
      prdata_q <= read_data;
    end
  end

  assign write_ok = access && s_apb_pwrite && !pslverr_q;

  assign s_apb_pready = ready_q;
  assign s_apb_pslverr = pslverr_q;
  assign s_apb_prdata = prdata_q;

  // Write strobes per register
  logic write_ctrl;
  logic write_maint;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_err_info;
  logic write_compactions;
  logic write_compact_stall;

  assign write_ctrl = write_ok && sel_q == REG_CTRL && s_apb_pstrb[0];
  assign write_maint = write_ok && sel_q == REG_MAINT_CMD;
  assign write_irq_status = write_ok && sel_q == REG_IRQ_STATUS && s_apb_pstrb[0];
  assign write_irq_enable = write_ok && sel_q == REG_IRQ_ENABLE && s_apb_pstrb[0];
  assign write_err_info = write_ok && sel_q == REG_ERR_INFO && s_apb_pstrb[0];
  assign write_compactions = write_ok && sel_q == REG_CNT_COMPACTIONS && |s_apb_pstrb;
  assign write_compact_stall = write_ok && sel_q == REG_CNT_COMPACT_STALL && |s_apb_pstrb;

  // ENABLES
  cfg_t cfg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q <= '{alloc_en: 1'b1, comp_en: 1'b1, compact_en: 1'b1};
    end else if (write_ctrl) begin
      cfg_q.alloc_en   <= s_apb_pwdata[0];
      cfg_q.comp_en    <= s_apb_pwdata[1];
      cfg_q.compact_en <= s_apb_pwdata[2];
    end
  end

  assign cfg = cfg_q;

  // MAINTENANCE COMMAND
  maint_state_t maint_state_q;
  set_idx_t maint_set_q;
  logic [WAY_W-1:0] maint_way_q;
  logic maint_flush_q;
  rsn_t maint_reason_q;
  logic maint_result;
  logic maint_retry;
  logic set_blocked;

  // Byte lanes that are not strobed keep the fields of the previous command.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_set_q   <= '0;
      maint_way_q   <= '0;
      maint_flush_q <= 1'b0;
    end else if (write_maint) begin
      if (s_apb_pstrb[0]) begin
        maint_set_q[7:0] <= s_apb_pwdata[7:0];
      end
      if (s_apb_pstrb[1]) begin
        maint_set_q[SET_W-1:8] <= s_apb_pwdata[SET_W-1:8];
      end
      if (s_apb_pstrb[2]) begin
        maint_way_q <= s_apb_pwdata[16+:WAY_W];
      end
      if (s_apb_pstrb[3]) begin
        maint_flush_q <= s_apb_pwdata[24];
      end
    end
  end

  assign maint_result = res.res.valid && res.res.src == SRC_MAINT;

  assign set_blocked = (status.lock_valid && status.lock_set == maint_set_q)
      || (status.resv_valid && status.resv_set == maint_set_q);

  always_comb begin
    case (maint_reason_q)
      RSN_WB_POOL:
      maint_retry = status.pool_avail >= WB_CNT_W'(WB_POOL) && status.pool_turn_valid
          && status.pool_turn_src == SRC_MAINT;
      RSN_SET_LOCKED: maint_retry = !set_blocked;
      RSN_ENGINE_BUSY: maint_retry = !status.engine_busy && !status.engine_hold_maint;
      default: maint_retry = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_state_q  <= MAINT_IDLE;
      maint_reason_q <= RSN_NONE;
    end else begin
      case (maint_state_q)
        MAINT_IDLE: begin
          if (write_maint) begin
            maint_state_q <= MAINT_ISSUE;
          end
        end
        MAINT_ISSUE: begin
          if (maint_op.ready) begin
            maint_state_q <= MAINT_PENDING;
          end
        end
        MAINT_PENDING: begin
          if (maint_result) begin
            if (res.res.res == RES_REPLAY) begin
              maint_state_q  <= MAINT_RETRY;
              maint_reason_q <= res.res.reason;
            end else begin
              maint_state_q <= MAINT_DRAIN;
            end
          end
        end
        // The write-back buffer takes its snapshot at the resolution, so the pending flag is
        // read from the next cycle on.
        MAINT_DRAIN: begin
          if (!maint_wb_pending) begin
            maint_state_q <= MAINT_IDLE;
          end
        end
        MAINT_RETRY: begin
          if (maint_retry) begin
            maint_state_q <= MAINT_ISSUE;
          end
        end
        default: maint_state_q <= MAINT_IDLE;
      endcase
    end
  end

  assign maint_busy = maint_state_q != MAINT_IDLE;

  always_comb begin
    maint_op.op = '0;
    maint_op.op.kind = OP_MAINT;
    maint_op.op.src = SRC_MAINT;
    maint_op.op.addr[SB_LINE_W+:SET_W] = maint_set_q;
    maint_op.op.way = maint_way_q;
    maint_op.op.flush = maint_flush_q;
  end

  assign maint_op.valid = maint_state_q == MAINT_ISSUE;

  // INTERRUPT
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_clear;
  logic irq_q;

  // A new event wins over a clear in the same cycle to avoid losing it.
  assign irq_clear = write_irq_status ? s_apb_pwdata[IRQ_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | {wb_err_valid, fill_err_valid};
      if (write_irq_enable) begin
        irq_enable_q <= s_apb_pwdata[IRQ_W-1:0];
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // ERROR LOG
  logic err_valid_q;
  logic err_type_q;
  line_addr_t err_addr_q;
  logic [ERR_COUNT_W-1:0] err_count_q;
  logic err_clear;
  logic err_logged;
  logic [ERR_COUNT_W-1:0] err_count_base;
  logic [ERR_COUNT_W:0] err_count_sum;

  assign err_clear = write_err_info && s_apb_pwdata[0];
  assign err_logged = err_valid_q && !err_clear;
  assign err_count_base = err_clear ? '0 : err_count_q;
  assign err_count_sum = {1'b0, err_count_base} + (ERR_COUNT_W + 1)'(fill_err_valid)
      + (ERR_COUNT_W + 1)'(wb_err_valid);

  // Events in the cycle of a clear are logged after it. Of two events in one cycle the fill
  // error is logged first.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_type_q  <= 1'b0;
      err_addr_q  <= '0;
      err_count_q <= '0;
    end else begin
      if (!err_logged && fill_err_valid) begin
        err_valid_q <= 1'b1;
        err_type_q  <= 1'b0;
        err_addr_q  <= fill_err_addr;
      end else if (!err_logged && wb_err_valid) begin
        err_valid_q <= 1'b1;
        err_type_q  <= 1'b1;
        err_addr_q  <= wb_err_addr;
      end else if (err_clear) begin
        err_valid_q <= 1'b0;
        err_type_q  <= 1'b0;
        err_addr_q  <= '0;
      end
      err_count_q <= err_count_sum[ERR_COUNT_W] ? '1 : err_count_sum[ERR_COUNT_W-1:0];
    end
  end

  // OCCUPANCY COUNTERS
  logic [LINES_CNT_W-1:0] lines_q;
  logic [ SEGS_CNT_W-1:0] segs_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lines_q <= '0;
      segs_q  <= '0;
    end else if (delta_valid) begin
      lines_q <= lines_q + LINES_CNT_W'(lines_delta);
      segs_q  <= segs_q + SEGS_CNT_W'(segs_delta);
    end
  end

  // EVENT COUNTERS
  // A clearing write and an event in the same cycle leave the count at 1.
  logic [EVENT_CNT_W-1:0] compactions_q;
  logic [EVENT_CNT_W-1:0] compact_stall_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compactions_q   <= '0;
      compact_stall_q <= '0;
    end else begin
      if (write_compactions) begin
        compactions_q <= EVENT_CNT_W'(compaction_done);
      end else if (compaction_done) begin
        compactions_q <= compactions_q + 1'b1;
      end
      if (write_compact_stall) begin
        compact_stall_q <= EVENT_CNT_W'(compaction_stall);
      end else if (compaction_stall) begin
        compact_stall_q <= compact_stall_q + 1'b1;
      end
    end
  end

  // READ DATA
  localparam int unsigned ERR_ADDR_W = LINE_ADDR_W + OFFSET_W;
  logic [ERR_ADDR_W-1:0] err_byte_addr;

  assign err_byte_addr = {err_addr_q, OFFSET_W'(0)};

  always_comb begin
    read_data = '0;
    case (next_sel)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = {VERSION_MAJOR, VERSION_MINOR};
      REG_CTRL: read_data[2:0] = {cfg_q.compact_en, cfg_q.comp_en, cfg_q.alloc_en};
      REG_MAINT_STATUS: read_data[0] = maint_busy;
      REG_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_q;
      REG_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_q;
      REG_ERR_INFO: begin
        read_data[0] = err_valid_q;
        read_data[1] = err_type_q;
        read_data[8+:ERR_COUNT_W] = err_count_q;
      end
      REG_ERR_ADDR_LO: read_data = err_byte_addr[APB_DATA_W-1:0];
      REG_ERR_ADDR_HI:
      read_data[ERR_ADDR_W-APB_DATA_W-1:0] = err_byte_addr[ERR_ADDR_W-1:APB_DATA_W];
      REG_CNT_LINES: read_data[LINES_CNT_W-1:0] = lines_q;
      REG_CNT_SEGS: read_data[SEGS_CNT_W-1:0] = segs_q;
      REG_CNT_COMPACTIONS: read_data = compactions_q;
      REG_CNT_COMPACT_STALL: read_data = compact_stall_q;
      default: read_data = '0;
    endcase
  end

  // Inputs that the block does not use
  logic unused_inputs;
  assign unused_inputs = ^{s_apb_pwdata[APB_DATA_W-1:25], s_apb_pwdata[23:19],
                           s_apb_pwdata[15:SET_W], s_apb_pprot, res.res.kind, res.res.tag_id,
                           res.res.mshr_idx, res.res.size, res.res.addr, res.set_tags,
                           res.free_map, status.mshr_busy};

endmodule
