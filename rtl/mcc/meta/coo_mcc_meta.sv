// Five-stage metadata pipeline with the metadata cache, MSHRs, write-back buffer and page lock.
module coo_mcc_meta
  import coo_pkg::SIZE_W;
  import coo_mcc_pkg::*;
  import coo_mcc_md_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    // Enables act in the front end and the compressor.
    /* verilator lint_off UNUSEDSIGNAL */
    input mcc_cfg_t                cfg,
    /* verilator lint_on UNUSEDSIGNAL */
          coo_mcc_lookup_if.meta   lookup,
          coo_mcc_result_if.meta   result,
          coo_mcc_dp_cmd_if.meta   dp_cmd,
          coo_mcc_trigger_if.meta  trigger,
          coo_mcc_rp_op_if.meta    rp_op,
          coo_mcc_pool_if.observer pool,
          coo_mcc_dn_if.client     dn,
          coo_mcc_ctl_if.meta      ctl,
          coo_mcc_event_if.source  event_out
);

  // STAGES
  md_op_t                                         granted;
  md_op_t                                         m1;
  md_op_t                                         m2;
  md_op_t                                         m3;
  md_op_t                                         m4;
  logic                                           m2_hit;
  logic                                           m3_hit;
  logic                                           m4_hit;
  md_way_t                                        m2_way;
  md_way_t                                        m3_way;
  md_way_t                                        m4_way;
  logic                                           m2_push;
  logic                                           m3_push;
  logic                                           m4_push;
  page_t                                          m2_push_page;
  page_t                                          m3_push_page;
  page_t                                          m4_push_page;
  md_entry_t                                      m2_push_entry;
  md_entry_t                                      m3_push_entry;
  md_entry_t                                      m4_push_entry;
  logic                                           m5_valid;
  page_t                                          m5_page;
  md_entry_t                                      m5_entry;
  md_patch_t                                      m5_patch;

  // M0
  logic                                           inst_valid;
  page_t                                          inst_page;
  md_entry_t                                      inst_entry;
  logic                                           inst_dirty;
  mshr_idx_t                                      inst_mshr;
  logic                                           inst_ok;
  logic                                           inst_blocks;
  logic                                           inst_take;
  logic                                           inst_set_busy;
  logic                                           pusher_busy;
  logic                                           walk_valid;
  logic                                           walk_ok;
  logic                                           walk_take;
  logic                                           lookup_open;

  // M1
  logic                                           tag_hit;
  md_way_t                                        hit_way;
  md_way_t                                        victim_way;
  logic                                           victim_dirty;
  page_t                                          victim_page;
  page_t                                          walk_page;
  logic        [    MD_SETS-1:0][    MD_WAYS-1:0] valid_bits;
  logic        [    MD_SETS-1:0][    MD_WAYS-1:0] dirty_bits;
  md_entry_t   [    MD_WAYS-1:0]                  ram_entry;
  md_entry_t                                      m1_entry;
  logic                                           m1_hit;
  md_way_t                                        m1_way;
  page_t                                          m1_page;

  // M2 AND M3
  logic        [     GROUPS-1:0][GROUP_SUM_W-1:0] slot_before;
  logic        [     GROUPS-1:0][GROUP_SUM_W-1:0] slot_group;
  logic        [     GROUPS-1:0][GROUP_SUM_W-1:0] stored_other;
  logic                                           infl_hit;
  logic        [ INFL_IDX_W-1:0]                  infl_idx;
  logic        [     GROUPS-1:0][GROUP_SUM_W-1:0] m3_slot_before;
  logic        [     GROUPS-1:0][GROUP_SUM_W-1:0] m3_slot_group;
  logic        [     GROUPS-1:0][GROUP_SUM_W-1:0] m3_stored_other;
  logic                                           m3_infl_hit;
  logic        [ INFL_IDX_W-1:0]                  m3_infl_idx;
  md_entry_t                                      m3_entry;
  logic signed [      DELTA_W:0]                  m3_delta;
  logic                                           m3_ahead_locks;
  md_plan_t                                       m3_plan;
  md_patch_t                                      m3_patch;

  // M4
  md_plan_t                                       m4_plan;
  md_patch_t                                      m4_patch;
  md_entry_t                                      m4_post;
  logic                                           m4_lookup;
  logic                                           m4_rp;
  logic                                           m4_write;
  logic                                           m4_dirty_wr;
  logic                                           m4_store;
  logic        [   MD_MSHRS-1:0]                  mshr_busy;
  logic        [   MD_MSHRS-1:0]                  mshr_err;
  page_t       [   MD_MSHRS-1:0]                  mshr_pages;
  logic                                           mshr_match;
  mshr_idx_t                                      mshr_match_idx;
  logic                                           mshr_free;
  mshr_idx_t                                      mshr_free_idx;
  logic                                           alloc_valid;
  logic        [    CLASSES-1:0]                  class_ok;
  logic                                           pool_avail;
  logic [CLASSES-1:0]                             class_usable;
  logic                                           pool_empty;
  logic                                           fire;
  logic                                           pool_refused;
  mres_kind_t                                     res_kind;
  mrsn_t                                          res_reason;
  mshr_idx_t                                      res_mshr;
  logic                                           issue;
  logic                                           lock_valid;
  page_t                                          lock_page;

  // BUFFERS
  logic                                           wb_has_free;
  logic                                           wb_empty;
  logic        [MD_WB_SLOTS-1:0]                  wb_queued;
  logic        [MD_WB_SLOTS-1:0]                  wb_sent;
  page_t       [MD_WB_SLOTS-1:0]                  wb_pages;
  md_entry_t   [MD_WB_SLOTS-1:0]                  wb_entries;
  logic                                           take_valid;
  wb_idx_t                                        take_slot;
  logic                                           fill_err_valid;
  mem_addr_t                                      fill_err_addr;
  logic                                           wb_err_valid;
  mem_addr_t                                      wb_err_addr;

  // COMMANDS
  logic                                           format_busy;
  logic                                           flush_active;
  logic                                           walk_done;
  logic        [   MD_POS_W-1:0]                  walk_pos;

  // M0 ARBITER
  // One op that may push a write-back is in flight at a time, so a free slot seen at M0 is
  // still free at M4.
  always_comb begin
    inst_set_busy = 1'b0;
    pusher_busy   = 1'b0;
    if (m1.valid && page_set(m1.page) == page_set(inst_page)) inst_set_busy = 1'b1;
    if (m2.valid && page_set(m2.page) == page_set(inst_page)) inst_set_busy = 1'b1;
    if (m3.valid && page_set(m3.page) == page_set(inst_page)) inst_set_busy = 1'b1;
    if (m4.valid && page_set(m4.page) == page_set(inst_page)) inst_set_busy = 1'b1;
    if (m1.valid && m1.kind inside {MD_INSTALL, MD_FLUSH}) pusher_busy = 1'b1;
    if (m2.valid && m2.kind inside {MD_INSTALL, MD_FLUSH}) pusher_busy = 1'b1;
    if (m3.valid && m3.kind inside {MD_INSTALL, MD_FLUSH}) pusher_busy = 1'b1;
    if (m4.valid && m4.kind inside {MD_INSTALL, MD_FLUSH}) pusher_busy = 1'b1;
  end

  assign inst_ok = wb_has_free && !pusher_busy && !inst_set_busy;
  assign inst_blocks = wb_has_free && !pusher_busy && inst_set_busy;
  assign walk_ok = wb_has_free && !pusher_busy;
  assign lookup_open = dp_cmd.space && !format_busy && !flush_active;

  coo_mcc_md_arb u_arb (
      .rp_valid    (rp_op.valid),
      .rp          (rp_op.op),
      .rp_ready    (rp_op.ready),
      .inst_valid  (inst_valid),
      .inst_page   (inst_page),
      .inst_entry  (inst_entry),
      .inst_dirty  (inst_dirty),
      .inst_mshr   (inst_mshr),
      .inst_ok     (inst_ok),
      .inst_blocks (inst_blocks),
      .inst_take   (inst_take),
      .walk_valid  (walk_valid),
      .walk_set    (walk_pos[MD_POS_W-1:MD_WAY_W]),
      .walk_way    (walk_pos[MD_WAY_W-1:0]),
      .walk_ok     (walk_ok),
      .walk_take   (walk_take),
      .lookup_valid(lookup.valid),
      .lookup_op   (lookup.op),
      .lookup_open (lookup_open),
      .lookup_ready(lookup.ready),
      .granted     (granted)
  );

  // M1 TAGS
  coo_mcc_md_tags u_tags (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_en         (granted.valid),
      .rd_set        (page_set(granted.page)),
      .m1_valid      (m1.valid),
      .m1_kind       (m1.kind),
      .m1_page       (m1.page),
      .m1_way        (m1.way),
      .lock_valid    (lock_valid),
      .lock_page     (lock_page),
      .invalidate_all(ctl.md_format),
      .dirty_wr      (m4_dirty_wr),
      .dirty_set     (page_set(m4.page)),
      .dirty_way     (m4_way),
      .dirty_value   (m4.kind == MD_INSTALL ? m4.dirty : m4.kind != MD_FLUSH),
      .hit           (tag_hit),
      .hit_way       (hit_way),
      .victim_way    (victim_way),
      .victim_dirty  (victim_dirty),
      .victim_page   (victim_page),
      .walk_page     (walk_page),
      .valid_bits    (valid_bits),
      .dirty_bits    (dirty_bits)
  );

  // ENTRY ARRAYS
  for (genvar way = 0; way < MD_WAYS; way++) begin : g_way
    coo_ram_1r1w #(
        .DEPTH(MD_SETS),
        .WIDTH(MD_ENTRY_W)
    ) u_entry_ram (
        .clk    (clk),
        .rd_en  (granted.valid),
        .rd_addr(page_set(granted.page)),
        .rd_data(ram_entry[way]),
        .wr_en  (m4_store && m4_way == md_way_t'(way)),
        .wr_addr(page_set(m4.page)),
        .wr_data(m4_post),
        .wr_mask({MD_ENTRY_W{1'b1}})
    );
  end

  // M1 FORWARDING
  // Installs carry their entry from M0 and are taken from M2 and M3. Lookups ahead in M2 and
  // M3 have not decided yet, so their updates are applied as patches in M3. M4 and M5 hold
  // entries that the RAM read missed.
  always_comb begin
    m1_hit   = 1'b0;
    m1_way   = hit_way;
    m1_page  = m1.page;
    m1_entry = ram_entry[hit_way];
    case (m1.kind)
      MD_INSTALL: begin
        m1_hit   = 1'b1;
        m1_way   = victim_way;
        m1_entry = m1.entry;
      end
      MD_FLUSH: begin
        m1_hit   = 1'b1;
        m1_way   = m1.way;
        m1_page  = walk_page;
        m1_entry = ram_entry[m1.way];
      end
      default: begin
        m1_hit = tag_hit;
        if (m2.valid && m2.kind inside {MD_INSTALL, MD_RP_INSTALL} && m2.page == m1.page) begin
          m1_entry = m2.entry;
        end else if (m3.valid && m3.kind inside {MD_INSTALL, MD_RP_INSTALL}
            && m3.page == m1.page) begin
          m1_entry = m3.entry;
        end else if (m4.valid && m4_hit && m4.page == m1.page) begin
          m1_entry = m4_post;
        end else if (m5_valid && m5_page == m1.page) begin
          m1_entry = m5_entry;
        end
        if (m1.kind == MD_RP_INSTALL) begin
          m1_entry = m1.entry;
        end
      end
    endcase
  end

  // M2 LOCATE
  coo_mcc_md_locate u_locate (
      .slot        (m2.entry.slot),
      .stored      (m2.entry.stored),
      .infl        (m2.entry.infl),
      .line        (m2.line),
      .slot_before (slot_before),
      .slot_group  (slot_group),
      .stored_other(stored_other),
      .infl_hit    (infl_hit),
      .infl_idx    (infl_idx)
  );

  // M3 PATCHES AND DECISION
  always_comb begin
    m3_entry = m3.entry;
    m3_delta = '0;
    if (m5_valid && m5_patch.valid && m5_page == m3.page) begin
      m3_entry = apply_patch(m3_entry, m5_patch);
      m3_delta += (DELTA_W + 1)'(m5_patch.delta);
    end
    if (m4.valid && m4_patch.valid && m4.page == m3.page) begin
      m3_entry = apply_patch(m3_entry, m4_patch);
      m3_delta += (DELTA_W + 1)'(m4_patch.delta);
    end
  end

  assign m3_ahead_locks = m4.valid && m4_lookup && m4_hit && m4_write && m4.page == m3.page
      && m4_plan.wcase == CASE_REPACK && !m4_plan.locked;

  coo_mcc_md_decide u_decide (
      .lookup      (m3.kind == MD_LOOKUP && m3_hit),
      .mop         (m3.mop),
      .page        (m3.page),
      .line        (m3.line),
      .size        (m3.size),
      .entry       (m3_entry),
      .slot_before (m3_slot_before),
      .slot_group  (m3_slot_group),
      .stored_other(m3_stored_other),
      .infl_hit    (m3_infl_hit),
      .infl_idx    (m3_infl_idx),
      .stored_delta(m3_delta),
      .lock_valid  (lock_valid),
      .lock_page   (lock_page),
      .ahead_locks (m3_ahead_locks),
      .plan        (m3_plan),
      .patch       (m3_patch)
  );

  // STAGE REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m1.valid <= 1'b0;
      m2.valid <= 1'b0;
      m3.valid <= 1'b0;
      m4.valid <= 1'b0;
      m5_valid <= 1'b0;
    end else begin
      m1       <= granted;
      m2       <= m1;
      m2.page  <= m1_page;
      m2.entry <= m1_entry;
      m3       <= m2;
      m4       <= m3;
      m4.entry <= m3_entry;
      m5_valid <= m4.valid && m4_hit;
    end
  end

  always_ff @(posedge clk) begin
    m2_hit          <= m1_hit;
    m2_way          <= m1_way;
    m2_push         <= m1.kind == MD_FLUSH || (m1.kind == MD_INSTALL && victim_dirty);
    m2_push_page    <= m1.kind == MD_FLUSH ? walk_page : victim_page;
    m2_push_entry   <= m1.kind == MD_FLUSH ? ram_entry[m1.way] : ram_entry[victim_way];

    m3_hit          <= m2_hit;
    m3_way          <= m2_way;
    m3_push         <= m2_push;
    m3_push_page    <= m2_push_page;
    m3_push_entry   <= m2_push_entry;
    m3_slot_before  <= slot_before;
    m3_slot_group   <= slot_group;
    m3_stored_other <= stored_other;
    m3_infl_hit     <= infl_hit;
    m3_infl_idx     <= infl_idx;

    m4_hit          <= m3_hit;
    m4_way          <= m3_way;
    m4_push         <= m3_push;
    m4_push_page    <= m3_push_page;
    m4_push_entry   <= m3_push_entry;
    m4_plan         <= m3_plan;
    m4_patch        <= m3_patch;

    m5_page         <= m4.page;
    m5_entry        <= m4_post;
    m5_patch        <= m4.valid ? m4_patch : '0;
  end

  // M4 ENTRY UPDATE
  assign m4_lookup = m4.kind == MD_LOOKUP;
  assign m4_rp = m4.kind inside {MD_RP_INSTALL, MD_RP_UNLOCK};
  assign m4_write = m4.mop == MOP_WRITE;
  assign m4_post = m4_lookup ? apply_patch(m4.entry, m4_patch) : m4.entry;
  assign m4_store = m4.valid && ((m4_lookup && m4_patch.valid)
      || m4.kind inside {MD_INSTALL, MD_RP_INSTALL});

  assign m4_dirty_wr = m4.valid && ((m4_lookup && m4_patch.valid)
      || m4.kind inside {MD_INSTALL, MD_RP_INSTALL, MD_FLUSH});

  // M4 MSHR MATCH AND CHOICE
  always_comb begin
    mshr_match     = 1'b0;
    mshr_match_idx = '0;
    mshr_free      = 1'b0;
    mshr_free_idx  = '0;
    for (int mshr = MD_MSHRS - 1; mshr >= 0; mshr--) begin
      if (mshr_busy[mshr] && mshr_pages[mshr] == m4.page) begin
        mshr_match     = 1'b1;
        mshr_match_idx = mshr_idx_t'(mshr);
      end
      if (!mshr_busy[mshr]) begin
        mshr_free     = 1'b1;
        mshr_free_idx = mshr_idx_t'(mshr);
      end
    end

    // An MSHR whose fill failed is reused last, so that its waiters have time to see the error.
    for (int mshr = MD_MSHRS - 1; mshr >= 0; mshr--) begin
      if (!mshr_busy[mshr] && !mshr_err[mshr]) begin
        mshr_free_idx = mshr_idx_t'(mshr);
      end
    end
  end

  // M4 POOL CHECK
  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      class_ok[cls] = class_t'(cls) >= m4_plan.need_class;
    end
  end

  // A larger class is usable only when every list from the needed class up to it has no block at all,
  // so a needed list whose refill is still in flight makes the write wait rather than move up.
  always_comb begin
    for (int cls = 0; cls < CLASSES; cls++) begin
      class_usable[cls] = class_ok[cls] && pool.avail[cls];
      for (int lower = 0; lower < cls; lower++) begin
        if (class_ok[lower] && !pool.empty[lower]) begin
          class_usable[cls] = 1'b0;
        end
      end
    end
  end

  assign pool_avail = |class_usable;
  assign pool_empty = &(pool.empty | ~class_ok);

  // M4 RESOLUTION
  always_comb begin
    res_kind     = MRES_REPLAY;
    res_reason   = MRSN_NONE;
    res_mshr     = '0;
    issue        = 1'b0;
    alloc_valid  = 1'b0;
    fire         = 1'b0;
    pool_refused = 1'b0;
    if (!m4_hit) begin
      if (mshr_match) begin
        res_reason = MRSN_MD_MISS;
        res_mshr   = mshr_match_idx;
      end else if (mshr_free) begin
        res_reason  = MRSN_MD_MISS;
        res_mshr    = mshr_free_idx;
        alloc_valid = m4.valid && m4_lookup;
      end else begin
        res_reason = MRSN_MSHR_FULL;
      end
    end else if (m4_plan.locked) begin
      res_reason = MRSN_LOCKED;
    end else if (!m4_write) begin
      res_kind = m4_plan.zero ? MRES_ZERO : MRES_ISSUED;
      issue    = !m4_plan.zero;
    end else begin
      case (m4_plan.wcase)
        CASE_NONE: res_kind = MRES_DONE;
        CASE_INPLACE, CASE_INFL: begin
          res_kind = m4_plan.size == '0 ? MRES_DONE : MRES_ISSUED;
          issue    = m4_plan.size != '0;
        end
        default: begin
          if (trigger.busy) begin
            res_reason = MRSN_REPACK_BUSY;
          end else if (pool_avail) begin
            res_kind = MRES_REPACK;
            fire     = m4.valid && m4_lookup;
          end else if (pool_empty) begin
            res_kind     = MRES_ERROR;
            pool_refused = m4.valid && m4_lookup;
          end else begin
            res_reason = MRSN_POOL_WAIT;
          end
        end
      endcase
    end
  end

  assign result.valid = m4.valid && m4_lookup;

  always_comb begin
    result.result        = '0;
    result.result.tag    = m4.tag;
    result.result.res    = res_kind;
    result.result.reason = res_reason;
    result.result.mshr   = res_mshr;
    result.result.resp   = res_kind == MRES_ERROR ? 2'b10 : 2'b00;
  end

  assign result.retry.mshr_busy = mshr_busy;
  assign result.retry.mshr_err = mshr_err;
  assign result.retry.mshr_full = &mshr_busy;
  assign result.retry.lock_valid = lock_valid;
  assign result.retry.lock_page = lock_page;
  assign result.retry.repack_busy = trigger.busy;
  assign result.retry.pool_refilling = pool.refilling;

  // DATA PATH COMMAND
  assign dp_cmd.valid = m4.valid && m4_lookup && issue;

  always_comb begin
    dp_cmd.cmd = '0;
    dp_cmd.cmd.dst = m4.mop == MOP_READ ? DPD_READ : m4.mop == MOP_MREAD ? DPD_MERGE : DPD_WRITE;
    dp_cmd.cmd.tag = m4.tag;
    dp_cmd.cmd.page = m4.page;
    dp_cmd.cmd.addr = {m4.entry.block, BLOCK_SHIFT'(0)} + {27'd0, m4_plan.offset, 4'd0};
    dp_cmd.cmd.size = m4_plan.size;
    dp_cmd.cmd.payload = m4.payload;
  end

  // REPACK TRIGGER AND LOCK
  assign trigger.valid = fire;

  always_comb begin
    trigger.trigger            = '0;
    trigger.trigger.tag        = m4.tag;
    trigger.trigger.page       = m4.page;
    trigger.trigger.line       = m4.line;
    trigger.trigger.size       = m4.size;
    trigger.trigger.payload    = m4.payload;
    trigger.trigger.entry      = m4.entry;
    trigger.trigger.need_class = m4_plan.need_class;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_valid <= 1'b0;
      rp_op.done <= 1'b0;
    end else begin
      if (fire) begin
        lock_valid <= 1'b1;
      end else if (m4.valid && m4_rp) begin
        lock_valid <= 1'b0;
      end
      rp_op.done <= m4.valid && m4_rp;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_page <= '0;
    end else if (fire) begin
      lock_page <= m4.page;
    end
  end

  // FILLS
  coo_mcc_md_fill u_fill (
      .clk          (clk),
      .rst_n        (rst_n),
      .md_base      (cfg.md_base),
      .alloc_valid  (alloc_valid),
      .alloc_idx    (mshr_free_idx),
      .alloc_page   (m4.page),
      .release_valid(m4.valid && m4.kind == MD_INSTALL),
      .release_idx  (m4.mshr),
      .busy         (mshr_busy),
      .err          (mshr_err),
      .pages        (mshr_pages),
      .wb_queued    (wb_queued),
      .wb_sent      (wb_sent),
      .wb_pages     (wb_pages),
      .wb_entries   (wb_entries),
      .take_valid   (take_valid),
      .take_slot    (take_slot),
      .ar_valid     (dn.ar_valid),
      .ar_ready     (dn.ar_ready),
      .ar_id        (dn.ar_id),
      .ar_addr      (dn.ar_addr),
      .ar_len       (dn.ar_len),
      .r_valid      (dn.r_valid),
      .r_id         (dn.r_id),
      .r_data       (dn.r_data),
      .r_resp       (dn.r_resp),
      .r_last       (dn.r_last),
      .inst_valid   (inst_valid),
      .inst_take    (inst_take),
      .inst_page    (inst_page),
      .inst_entry   (inst_entry),
      .inst_dirty   (inst_dirty),
      .inst_mshr    (inst_mshr),
      .err_valid    (fill_err_valid),
      .err_addr     (fill_err_addr)
  );

  // WRITE-BACKS
  coo_mcc_md_wb u_wb (
      .clk         (clk),
      .rst_n       (rst_n),
      .md_base     (cfg.md_base),
      .page_count  (cfg.page_count),
      .push_valid  (m4.valid && m4_push),
      .push_page   (m4_push_page),
      .push_entry  (m4_push_entry),
      .take_valid  (take_valid),
      .take_slot   (take_slot),
      .has_free    (wb_has_free),
      .empty       (wb_empty),
      .queued      (wb_queued),
      .sent        (wb_sent),
      .pages       (wb_pages),
      .entries     (wb_entries),
      .format_start(ctl.md_format),
      .format_busy (format_busy),
      .aw_valid    (dn.aw_valid),
      .aw_ready    (dn.aw_ready),
      .aw_id       (dn.aw_id),
      .aw_addr     (dn.aw_addr),
      .aw_len      (dn.aw_len),
      .w_valid     (dn.w_valid),
      .w_ready     (dn.w_ready),
      .w_data      (dn.w_data),
      .w_strb      (dn.w_strb),
      .w_last      (dn.w_last),
      .b_valid     (dn.b_valid),
      .b_id        (dn.b_id),
      .b_resp      (dn.b_resp),
      .err_valid   (wb_err_valid),
      .err_addr    (wb_err_addr)
  );

  // FLUSH WALK
  assign walk_valid = flush_active && !walk_done && valid_bits[walk_pos[MD_POS_W-1:MD_WAY_W]][walk_pos[MD_WAY_W-1:0]]
      && dirty_bits[walk_pos[MD_POS_W-1:MD_WAY_W]][walk_pos[MD_WAY_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_active <= 1'b0;
      walk_done    <= 1'b0;
      walk_pos     <= '0;
    end else if (ctl.md_flush) begin
      flush_active <= 1'b1;
      walk_done    <= 1'b0;
      walk_pos     <= '0;
    end else if (flush_active) begin
      if (!walk_done && (walk_take || !walk_valid)) begin
        walk_pos  <= walk_pos + MD_POS_W'(1);
        walk_done <= walk_pos == '1;
      end
      if (walk_done && !pusher_busy && wb_empty) begin
        flush_active <= 1'b0;
      end
    end
  end

  assign ctl.md_busy = format_busy || flush_active;

  // EVENTS
  logic      wb_pending;
  logic      pool_pending;
  mem_addr_t wb_pending_addr;
  mem_addr_t pool_pending_addr;
  logic      wb_req;
  logic      pool_req;
  mem_addr_t pool_addr;

  assign pool_addr = {m4.page, m4.line, 6'd0};
  assign wb_req = wb_pending || wb_err_valid;
  assign pool_req = pool_pending || pool_refused;

  // One error leaves per cycle, fills first. An error that meets a waiting one of its own kind
  // is dropped, which the registers would only have counted as an overflow.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_pending          <= 1'b0;
      pool_pending        <= 1'b0;
      event_out.err.valid <= 1'b0;
    end else begin
      event_out.err.valid <= fill_err_valid || wb_req || pool_req;
      wb_pending          <= wb_req && fill_err_valid;
      pool_pending        <= pool_req && (fill_err_valid || wb_req);
    end
  end

  always_ff @(posedge clk) begin
    if (wb_err_valid && !wb_pending) wb_pending_addr <= wb_err_addr;
    if (pool_refused && !pool_pending) pool_pending_addr <= pool_addr;
    if (fill_err_valid) begin
      event_out.err.code <= ERR_MD_FILL;
      event_out.err.addr <= fill_err_addr;
    end else if (wb_req) begin
      event_out.err.code <= ERR_MD_WRITEBACK;
      event_out.err.addr <= wb_pending ? wb_pending_addr : wb_err_addr;
    end else begin
      event_out.err.code <= ERR_POOL_EMPTY;
      event_out.err.addr <= pool_pending ? pool_pending_addr : pool_addr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_out.count <= '0;
    end else begin
      event_out.count <= '0;
      event_out.count.md_hit <= m4.valid && m4_lookup && m4_hit;
      event_out.count.md_miss <= alloc_valid;
      event_out.count.inflation  <= m4.valid && m4_lookup && m4_hit && !m4_plan.locked && m4_write
          && m4_plan.wcase == CASE_INFL;
      event_out.count.pool_empty <= pool_refused;
    end
  end

endmodule
