// APB register block of the compression controller.
module coo_mcc_regs
  import coo_pkg::APB_ADDR_W;
  import coo_pkg::APB_DATA_W;
  import coo_mcc_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [APB_ADDR_W-1:0]  s_apb_paddr,
    input  logic                   s_apb_psel,
    input  logic                   s_apb_penable,
    input  logic                   s_apb_pwrite,
    input  logic [APB_DATA_W-1:0]  s_apb_pwdata,
    input  logic [           3:0]  s_apb_pstrb,
    input  logic [           2:0]  s_apb_pprot,
    output logic [APB_DATA_W-1:0]  s_apb_prdata,
    output logic                   s_apb_pready,
    output logic                   s_apb_pslverr,
    output mcc_cfg_t               cfg,
           coo_mcc_ctl_if.regs     ctl,
           coo_mcc_fl_regs_if.regs fl_regs,
           coo_mcc_event_if.sink   meta_event,
           coo_mcc_event_if.sink   data_event,
           coo_mcc_event_if.sink   repack_event,
           coo_mcc_event_if.sink   pool_event,
    output logic                   irq
);

  // REGISTER MAP
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h434F_4D43;  // "COMC"
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam int unsigned MD_BASE_LSB = 6;
  localparam int unsigned FL_BASE_LSB = 5;
  localparam int unsigned ADDR_HI_W = MEM_ADDR_W - APB_DATA_W;
  localparam int unsigned CACHED_W = 5;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned UNITS = 4;  // event sources: meta, data, repack, pool
  localparam int unsigned STEP_W = 3;  // events of one kind in one cycle, 0 to UNITS
  localparam int unsigned IRQ_W = 6;
  localparam int unsigned IRQ_ERROR = 0;
  localparam int unsigned IRQ_POOL_EMPTY = 1;
  localparam int unsigned IRQ_LOW_WATER = 2;  // one bit per class
  localparam int unsigned ERR_CODE_W = 4;
  localparam int unsigned ERR_VALID_BIT = 8;
  localparam int unsigned ERR_OVERFLOW_BIT = 9;
  localparam int unsigned CMD_FORMAT_BIT = 0;
  localparam int unsigned CMD_FLUSH_BIT = 1;
  localparam int unsigned STATUS_BUSY_BIT = 0;
  localparam int unsigned STATUS_REPACK_BIT = 1;
  localparam int unsigned STATUS_FL_BUSY_BIT = 2;
  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_COMP_EN_BIT = 1;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_CTRL,
    REG_CMD,
    REG_STATUS,
    REG_MD_BASE_LO,
    REG_MD_BASE_HI,
    REG_PAGE_COUNT,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_ERR_INFO,
    REG_ERR_ADDR_LO,
    REG_ERR_ADDR_HI,
    REG_FL_BASE_LO,
    REG_FL_BASE_HI,
    REG_FL_CAP,
    REG_FL_COUNT,
    REG_FL_CACHED,
    REG_FL_PUSH,
    REG_FL_LOW_WATER,
    REG_CNT_MAPPED,
    REG_CNT_INFLATIONS,
    REG_CNT_REPACKS,
    REG_CNT_MD_HITS,
    REG_CNT_MD_MISSES,
    REG_CNT_POOL_EMPTY
  } reg_sel_t;

  typedef struct packed {
    reg_sel_t sel;
    class_t   cls;  // per-class registers
  } reg_addr_t;

  typedef enum logic [1:0] {
    CMD_IDLE,
    CMD_DRAIN,  // upstream held, waiting for the front end and the repack engine to empty
    CMD_START,  // one-cycle start pulse to the units
    CMD_RUN     // waiting for the units to finish
  } cmd_state_t;

  typedef enum logic [1:0] {
    PUSH_IDLE,
    PUSH_WAIT,  // push offered to the allocator, PREADY low
    PUSH_DONE   // last access cycle
  } push_state_t;

  // Free-list registers repeat every 0x20 bytes per class, CNT_MAPPED every word. Offsets that are
  // not word aligned fall to the default and answer PSLVERR.
  function automatic reg_addr_t decode(logic [APB_ADDR_W-1:0] addr);
    reg_addr_t result;
    result.sel = REG_NONE;
    result.cls = addr[5+:CLASS_W];
    casez (addr)
      12'h000: result.sel = REG_ID;
      12'h004: result.sel = REG_VERSION;
      12'h008: result.sel = REG_CTRL;
      12'h00C: result.sel = REG_CMD;
      12'h010: result.sel = REG_STATUS;
      12'h014: result.sel = REG_MD_BASE_LO;
      12'h018: result.sel = REG_MD_BASE_HI;
      12'h01C: result.sel = REG_PAGE_COUNT;
      12'h020: result.sel = REG_IRQ_STATUS;
      12'h024: result.sel = REG_IRQ_ENABLE;
      12'h028: result.sel = REG_ERR_INFO;
      12'h02C: result.sel = REG_ERR_ADDR_LO;
      12'h030: result.sel = REG_ERR_ADDR_HI;
      12'b0001_0??0_0000: result.sel = REG_FL_BASE_LO;
      12'b0001_0??0_0100: result.sel = REG_FL_BASE_HI;
      12'b0001_0??0_1000: result.sel = REG_FL_CAP;
      12'b0001_0??0_1100: result.sel = REG_FL_COUNT;
      12'b0001_0??1_0000: result.sel = REG_FL_CACHED;
      12'b0001_0??1_0100: result.sel = REG_FL_PUSH;
      12'b0001_0??1_1000: result.sel = REG_FL_LOW_WATER;
      12'b0010_0000_??00: begin
        result.sel = REG_CNT_MAPPED;
        result.cls = addr[2+:CLASS_W];
      end
      12'h210: result.sel = REG_CNT_INFLATIONS;
      12'h214: result.sel = REG_CNT_REPACKS;
      12'h218: result.sel = REG_CNT_MD_HITS;
      12'h21C: result.sel = REG_CNT_MD_MISSES;
      12'h220: result.sel = REG_CNT_POOL_EMPTY;
      default: result.sel = REG_NONE;
    endcase
    return result;
  endfunction

  // Registers that software sets up only while the controller is disabled and idle
  function automatic logic setup_only(reg_sel_t sel);
    return sel inside {REG_MD_BASE_LO, REG_MD_BASE_HI, REG_PAGE_COUNT, REG_FL_BASE_LO, REG_FL_BASE_HI,
                       REG_FL_CAP, REG_FL_COUNT};
  endfunction

  // Free-list set-up, also refused while a transfer of the list is in flight
  function automatic logic list_setup(reg_sel_t sel);
    return sel inside {REG_FL_BASE_LO, REG_FL_BASE_HI, REG_FL_CAP, REG_FL_COUNT};
  endfunction

  function automatic logic [APB_DATA_W-1:0] merge(logic [APB_DATA_W-1:0] old, logic [APB_DATA_W-1:0] data,
                                                  logic [APB_DATA_W-1:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // APB ACCESS
  // PRDATA and PSLVERR are loaded in the cycle before the last access cycle, normally the setup
  // phase, so a read returns the registers of that cycle. An FL_PUSH write loads PSLVERR instead
  // at its handshake with the allocator. APB holds PADDR and PWRITE through the access phase.
  logic ready_q;
  reg_addr_t next_addr;
  reg_addr_t addr_q;
  logic access;
  logic access_next;  // the next cycle may be the last access cycle
  logic next_error;
  logic next_push;
  logic pslverr_q;
  logic list_setup_q;  // the access phase writes a free list's set-up
  logic list_refused;
  logic write_ok;
  logic cmd_busy;
  logic enable_q;
  logic comp_en_q;
  logic [APB_DATA_W-1:0] strobe_mask;
  logic [APB_DATA_W-1:0] read_data;
  logic [APB_DATA_W-1:0] prdata_q;
  push_state_t push_state_q;
  logic push_handshake;

  assign next_addr = decode(s_apb_paddr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      addr_q  <= '{sel: REG_NONE, cls: '0};
    end else begin
      ready_q <= 1'b1;
      addr_q  <= next_addr;
    end
  end

  assign s_apb_pready = ready_q && push_state_q != PUSH_WAIT;
  assign access = s_apb_psel && s_apb_penable && s_apb_pready;
  assign access_next = s_apb_psel && (!s_apb_penable || !s_apb_pready);
  assign next_error = next_addr.sel == REG_NONE
      || (s_apb_pwrite && setup_only(next_addr.sel) && (enable_q || cmd_busy))
      || (s_apb_pwrite && next_addr.sel == REG_CMD && cmd_busy);
  assign next_push = s_apb_pwrite && next_addr.sel == REG_FL_PUSH && |s_apb_pstrb;
  assign push_handshake = fl_regs.push_valid && fl_regs.push_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      if (push_handshake) begin
        pslverr_q <= !fl_regs.push_ok;
      end else begin
        pslverr_q <= access_next && next_error;
      end
      if (access_next) begin
        prdata_q <= read_data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_setup_q <= 1'b0;
    end else begin
      list_setup_q <= access_next && s_apb_pwrite && list_setup(next_addr.sel);
    end
  end

  // A list's transfer can start in the setup phase of a write to its set-up, so that write is refused
  // from the transfer level of its access cycle instead of the registered error.
  assign list_refused = list_setup_q && fl_regs.xfer_busy[addr_q.cls];
  assign s_apb_pslverr = pslverr_q || list_refused;
  assign s_apb_prdata = prdata_q;

  // The write enables reuse the error, so a write is refused as it was answered.
  assign write_ok = access && s_apb_pwrite && !s_apb_pslverr;
  assign strobe_mask = {{8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}};

  // Write strobes per register
  logic write_ctrl;
  logic write_cmd;
  logic write_md_base_lo;
  logic write_md_base_hi;
  logic write_page_count;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_err_info;
  logic [CLASSES-1:0] write_fl_base_lo;
  logic [CLASSES-1:0] write_fl_base_hi;
  logic [CLASSES-1:0] write_fl_cap;
  logic [CLASSES-1:0] write_fl_low_water;
  logic write_fl_count;

  assign write_ctrl = write_ok && addr_q.sel == REG_CTRL;
  assign write_cmd = write_ok && addr_q.sel == REG_CMD && s_apb_pstrb[0]
      && (s_apb_pwdata[CMD_FORMAT_BIT] || s_apb_pwdata[CMD_FLUSH_BIT]);
  assign write_md_base_lo = write_ok && addr_q.sel == REG_MD_BASE_LO;
  assign write_md_base_hi = write_ok && addr_q.sel == REG_MD_BASE_HI;
  assign write_page_count = write_ok && addr_q.sel == REG_PAGE_COUNT;
  assign write_irq_status = write_ok && addr_q.sel == REG_IRQ_STATUS;
  assign write_irq_enable = write_ok && addr_q.sel == REG_IRQ_ENABLE;
  assign write_err_info = write_ok && addr_q.sel == REG_ERR_INFO;
  assign write_fl_count = write_ok && addr_q.sel == REG_FL_COUNT && |s_apb_pstrb;

  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      write_fl_base_lo[cls] = write_ok && addr_q.sel == REG_FL_BASE_LO && addr_q.cls == class_t'(cls);
      write_fl_base_hi[cls] = write_ok && addr_q.sel == REG_FL_BASE_HI && addr_q.cls == class_t'(cls);
      write_fl_cap[cls] = write_ok && addr_q.sel == REG_FL_CAP && addr_q.cls == class_t'(cls);
      write_fl_low_water[cls] = write_ok && addr_q.sel == REG_FL_LOW_WATER && addr_q.cls == class_t'(cls);
    end
  end

  // CONFIGURATION
  logic [APB_DATA_W-1:MD_BASE_LSB] md_base_lo_q;
  logic [ADDR_HI_W-1:0] md_base_hi_q;
  page_count_t page_count_q;
  logic [APB_DATA_W-1:MD_BASE_LSB] md_base_lo_next;
  logic [ADDR_HI_W-1:0] md_base_hi_next;
  page_count_t page_count_next;

  assign md_base_lo_next = (md_base_lo_q & ~strobe_mask[APB_DATA_W-1:MD_BASE_LSB])
      | (s_apb_pwdata[APB_DATA_W-1:MD_BASE_LSB] & strobe_mask[APB_DATA_W-1:MD_BASE_LSB]);
  assign md_base_hi_next = (md_base_hi_q & ~strobe_mask[ADDR_HI_W-1:0])
      | (s_apb_pwdata[ADDR_HI_W-1:0] & strobe_mask[ADDR_HI_W-1:0]);
  assign page_count_next = (page_count_q & ~strobe_mask[PAGE_COUNT_W-1:0])
      | (s_apb_pwdata[PAGE_COUNT_W-1:0] & strobe_mask[PAGE_COUNT_W-1:0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q     <= 1'b0;
      comp_en_q    <= 1'b0;
      md_base_lo_q <= '0;
      md_base_hi_q <= '0;
      page_count_q <= '0;
    end else begin
      if (write_ctrl && s_apb_pstrb[0]) begin
        enable_q  <= s_apb_pwdata[CTRL_ENABLE_BIT];
        comp_en_q <= s_apb_pwdata[CTRL_COMP_EN_BIT];
      end
      if (write_md_base_lo) begin
        md_base_lo_q <= md_base_lo_next;
      end
      if (write_md_base_hi) begin
        md_base_hi_q <= md_base_hi_next;
      end
      if (write_page_count) begin
        page_count_q <= page_count_next;
      end
    end
  end

  assign cfg.enable = enable_q;
  assign cfg.comp_en = comp_en_q;
  assign cfg.md_base = {md_base_hi_q, md_base_lo_q, MD_BASE_LSB'(0)};
  assign cfg.page_count = page_count_q;

  // FREE LISTS
  logic [CLASSES-1:0][APB_DATA_W-1:FL_BASE_LSB] fl_base_lo_q;
  logic [CLASSES-1:0][ADDR_HI_W-1:0] fl_base_hi_q;
  logic [CLASSES-1:0][COUNT_W-1:0] fl_cap_q;
  logic [CLASSES-1:0][COUNT_W-1:0] fl_low_water_q;
  logic [APB_DATA_W-1:FL_BASE_LSB] fl_base_lo_next;
  logic [ADDR_HI_W-1:0] fl_base_hi_next;
  logic [APB_DATA_W-1:0] fl_cap_next;
  logic [APB_DATA_W-1:0] fl_low_water_next;
  class_t push_class_q;
  logic [APB_DATA_W-1:0] push_value_q;

  assign fl_base_lo_next = (fl_base_lo_q[addr_q.cls] & ~strobe_mask[APB_DATA_W-1:FL_BASE_LSB])
      | (s_apb_pwdata[APB_DATA_W-1:FL_BASE_LSB] & strobe_mask[APB_DATA_W-1:FL_BASE_LSB]);
  assign fl_base_hi_next = (fl_base_hi_q[addr_q.cls] & ~strobe_mask[ADDR_HI_W-1:0])
      | (s_apb_pwdata[ADDR_HI_W-1:0] & strobe_mask[ADDR_HI_W-1:0]);
  assign fl_cap_next = merge(fl_cap_q[addr_q.cls], s_apb_pwdata, strobe_mask);
  assign fl_low_water_next = merge(fl_low_water_q[addr_q.cls], s_apb_pwdata, strobe_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fl_base_lo_q   <= '0;
      fl_base_hi_q   <= '0;
      fl_cap_q       <= '0;
      fl_low_water_q <= '0;
    end else begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        if (write_fl_base_lo[cls]) begin
          fl_base_lo_q[cls] <= fl_base_lo_next;
        end
        if (write_fl_base_hi[cls]) begin
          fl_base_hi_q[cls] <= fl_base_hi_next;
        end
        if (write_fl_cap[cls]) begin
          fl_cap_q[cls] <= fl_cap_next;
        end
        if (write_fl_low_water[cls]) begin
          fl_low_water_q[cls] <= fl_low_water_next;
        end
      end
    end
  end

  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      fl_regs.cfg[cls].base = {fl_base_hi_q[cls], fl_base_lo_q[cls], FL_BASE_LSB'(0)};
      fl_regs.cfg[cls].cap = fl_cap_q[cls];
      fl_regs.low_water[cls] = fl_low_water_q[cls];
    end
  end

  // FL_COUNT lives in the allocator. The write is passed on in its access cycle, so a read that
  // follows at once sees the new count.
  assign fl_regs.count_wr_valid = write_fl_count;
  assign fl_regs.count_wr_class = addr_q.cls;
  assign fl_regs.count_wr_value = merge(fl_regs.mem_count[addr_q.cls], s_apb_pwdata, strobe_mask);

  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      fl_regs.setup_wr[cls] = write_fl_base_lo[cls] || write_fl_base_hi[cls] || write_fl_cap[cls]
          || (write_fl_count && addr_q.cls == class_t'(cls));
    end
  end

  // Software push, held until the allocator takes or refuses it. Lanes without a strobe push as zero.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_state_q <= PUSH_IDLE;
      push_class_q <= '0;
      push_value_q <= '0;
    end else begin
      case (push_state_q)
        PUSH_IDLE: begin
          if (access_next && next_push) begin
            push_state_q <= PUSH_WAIT;
            push_class_q <= next_addr.cls;
            push_value_q <= s_apb_pwdata & strobe_mask;
          end
        end
        PUSH_WAIT: begin
          if (fl_regs.push_ready) begin
            push_state_q <= PUSH_DONE;
          end
        end
        PUSH_DONE: push_state_q <= PUSH_IDLE;
        default: push_state_q <= PUSH_IDLE;
      endcase
    end
  end

  assign fl_regs.push_valid = push_state_q == PUSH_WAIT;
  assign fl_regs.push_class = push_class_q;
  assign fl_regs.push_value = push_value_q;

  // COMMANDS
  cmd_state_t cmd_state_q;
  logic cmd_format_q;
  logic cmd_flush_q;
  logic cmd_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_state_q  <= CMD_IDLE;
      cmd_format_q <= 1'b0;
      cmd_flush_q  <= 1'b0;
    end else begin
      case (cmd_state_q)
        CMD_IDLE: begin
          if (write_cmd) begin
            cmd_state_q  <= CMD_DRAIN;
            cmd_format_q <= s_apb_pwdata[CMD_FORMAT_BIT];
            cmd_flush_q  <= s_apb_pwdata[CMD_FLUSH_BIT];
          end
        end
        CMD_DRAIN: begin
          if (ctl.fe_idle && ctl.rp_idle) begin
            cmd_state_q <= CMD_START;
          end
        end
        // The units raise their busy flags in the cycle after the start pulse.
        CMD_START: cmd_state_q <= CMD_RUN;
        CMD_RUN: begin
          if (!ctl.md_busy && !ctl.fl_busy) begin
            cmd_state_q <= CMD_IDLE;
          end
        end
        default: cmd_state_q <= CMD_IDLE;
      endcase
    end
  end

  // FORMAT and FLUSH together format the table and spill the free lists, because the format drops
  // the cached entries that a flush would write back.
  assign cmd_busy = cmd_state_q != CMD_IDLE;
  assign cmd_start = cmd_state_q == CMD_START;
  assign ctl.hold = cmd_busy;
  assign ctl.md_format = cmd_start && cmd_format_q;
  assign ctl.md_flush = cmd_start && cmd_flush_q && !cmd_format_q;
  assign ctl.fl_flush = cmd_start && cmd_flush_q;

  // EVENTS
  mcc_err_t [UNITS-1:0] errors;
  mcc_count_t [UNITS-1:0] counts;
  logic [STEP_W-1:0] error_events;
  logic [STEP_W-1:0] hit_events;
  logic [STEP_W-1:0] miss_events;
  logic [STEP_W-1:0] inflation_events;
  logic [STEP_W-1:0] repack_events;
  logic [STEP_W-1:0] pool_empty_events;
  logic [CLASSES-1:0][STEP_W-1:0] map_events;
  logic [CLASSES-1:0][STEP_W-1:0] unmap_events;
  err_code_t first_code;
  mem_addr_t first_addr;

  assign errors = {pool_event.err, repack_event.err, data_event.err, meta_event.err};
  assign counts = {pool_event.count, repack_event.count, data_event.count, meta_event.count};

  always_comb begin
    error_events = '0;
    hit_events = '0;
    miss_events = '0;
    inflation_events = '0;
    repack_events = '0;
    pool_empty_events = '0;
    map_events = '0;
    unmap_events = '0;
    first_code = ERR_NONE;
    first_addr = '0;
    for (int unit = UNITS - 1; unit >= 0; unit--) begin
      if (errors[unit].valid) begin
        first_code = errors[unit].code;
        first_addr = errors[unit].addr;
      end
      error_events += STEP_W'(errors[unit].valid);
      hit_events += STEP_W'(counts[unit].md_hit);
      miss_events += STEP_W'(counts[unit].md_miss);
      inflation_events += STEP_W'(counts[unit].inflation);
      repack_events += STEP_W'(counts[unit].repack);
      pool_empty_events += STEP_W'(counts[unit].pool_empty);
      for (int cls = 0; cls < CLASSES; cls++) begin
        map_events[cls] += STEP_W'(counts[unit].map_valid && counts[unit].map_class == class_t'(cls));
        unmap_events[cls] += STEP_W'(counts[unit].unmap_valid && counts[unit].unmap_class == class_t'(cls));
      end
    end
  end

  // COUNTERS
  logic [CLASSES-1:0][COUNT_W-1:0] mapped_q;
  logic [COUNT_W-1:0] inflations_q;
  logic [COUNT_W-1:0] repacks_q;
  logic [COUNT_W-1:0] md_hits_q;
  logic [COUNT_W-1:0] md_misses_q;
  logic [COUNT_W-1:0] pool_empty_q;
  logic mapped_clear;

  assign mapped_clear = ctl.md_format;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mapped_q     <= '0;
      inflations_q <= '0;
      repacks_q    <= '0;
      md_hits_q    <= '0;
      md_misses_q  <= '0;
      pool_empty_q <= '0;
    end else begin
      for (int cls = 0; cls < CLASSES; cls++) begin
        mapped_q[cls] <= (mapped_clear ? '0 : mapped_q[cls]) + COUNT_W'(map_events[cls])
            - COUNT_W'(unmap_events[cls]);
      end
      inflations_q <= inflations_q + COUNT_W'(inflation_events);
      repacks_q    <= repacks_q + COUNT_W'(repack_events);
      md_hits_q    <= md_hits_q + COUNT_W'(hit_events);
      md_misses_q  <= md_misses_q + COUNT_W'(miss_events);
      pool_empty_q <= pool_empty_q + COUNT_W'(pool_empty_events);
    end
  end

  // INTERRUPT
  // A new event wins over a clear in the same cycle to avoid losing it.
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_ERROR] = error_events != '0;
    irq_set[IRQ_POOL_EMPTY] = pool_empty_events != '0;
    irq_set[IRQ_LOW_WATER+:CLASSES] = fl_regs.below_low;
  end

  assign irq_clear = write_irq_status ? (s_apb_pwdata[IRQ_W-1:0] & strobe_mask[IRQ_W-1:0]) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (write_irq_enable && s_apb_pstrb[0]) begin
        irq_enable_q <= s_apb_pwdata[IRQ_W-1:0];
      end
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // ERROR LOG
  // Errors in the cycle of a clear are logged after it. Of several errors in one cycle the unit
  // listed first is logged and the others set OVERFLOW.
  logic err_valid_q;
  logic err_overflow_q;
  err_code_t err_code_q;
  mem_addr_t err_addr_q;
  logic err_clear;
  logic overflow_clear;
  logic err_kept;

  assign err_clear = write_err_info && s_apb_pstrb[ERR_VALID_BIT/8] && s_apb_pwdata[ERR_VALID_BIT];
  assign overflow_clear = write_err_info && s_apb_pstrb[ERR_OVERFLOW_BIT/8] && s_apb_pwdata[ERR_OVERFLOW_BIT];
  assign err_kept = err_valid_q && !err_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid_q    <= 1'b0;
      err_overflow_q <= 1'b0;
      err_code_q     <= ERR_NONE;
      err_addr_q     <= '0;
    end else begin
      if (error_events != '0 && !err_kept) begin
        err_valid_q    <= 1'b1;
        err_overflow_q <= error_events > STEP_W'(1);
        err_code_q     <= first_code;
        err_addr_q     <= first_addr;
      end else if (err_clear) begin
        err_valid_q    <= 1'b0;
        err_overflow_q <= 1'b0;
        err_code_q     <= ERR_NONE;
        err_addr_q     <= '0;
      end else if (error_events != '0) begin
        err_overflow_q <= 1'b1;
      end else if (overflow_clear) begin
        err_overflow_q <= 1'b0;
      end
    end
  end

  // READ DATA
  always_comb begin
    read_data = '0;
    case (next_addr.sel)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION_VALUE;
      REG_CTRL: begin
        read_data[CTRL_ENABLE_BIT]  = enable_q;
        read_data[CTRL_COMP_EN_BIT] = comp_en_q;
      end
      REG_STATUS: begin
        read_data[STATUS_BUSY_BIT]    = cmd_busy;
        read_data[STATUS_REPACK_BIT]  = !ctl.rp_idle;
        read_data[STATUS_FL_BUSY_BIT] = |fl_regs.xfer_busy;
      end
      REG_MD_BASE_LO: read_data[APB_DATA_W-1:MD_BASE_LSB] = md_base_lo_q;
      REG_MD_BASE_HI: read_data[ADDR_HI_W-1:0] = md_base_hi_q;
      REG_PAGE_COUNT: read_data[PAGE_COUNT_W-1:0] = page_count_q;
      REG_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_q;
      REG_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_q;
      REG_ERR_INFO: begin
        read_data[ERR_CODE_W-1:0]   = err_code_q;
        read_data[ERR_VALID_BIT]    = err_valid_q;
        read_data[ERR_OVERFLOW_BIT] = err_overflow_q;
      end
      REG_ERR_ADDR_LO: read_data = err_addr_q[APB_DATA_W-1:0];
      REG_ERR_ADDR_HI: read_data[ADDR_HI_W-1:0] = err_addr_q[MEM_ADDR_W-1:APB_DATA_W];
      REG_FL_BASE_LO: read_data[APB_DATA_W-1:FL_BASE_LSB] = fl_base_lo_q[next_addr.cls];
      REG_FL_BASE_HI: read_data[ADDR_HI_W-1:0] = fl_base_hi_q[next_addr.cls];
      REG_FL_CAP: read_data = fl_cap_q[next_addr.cls];
      REG_FL_COUNT: read_data = fl_regs.mem_count[next_addr.cls];
      REG_FL_CACHED: read_data[CACHED_W-1:0] = fl_regs.cached_count[next_addr.cls];
      REG_FL_LOW_WATER: read_data = fl_low_water_q[next_addr.cls];
      REG_CNT_MAPPED: read_data = mapped_q[next_addr.cls];
      REG_CNT_INFLATIONS: read_data = inflations_q;
      REG_CNT_REPACKS: read_data = repacks_q;
      REG_CNT_MD_HITS: read_data = md_hits_q;
      REG_CNT_MD_MISSES: read_data = md_misses_q;
      REG_CNT_POOL_EMPTY: read_data = pool_empty_q;
      default: read_data = '0;
    endcase
  end

  // Inputs that the block does not use
  logic unused_inputs;
  assign unused_inputs = ^{s_apb_pprot};

endmodule
