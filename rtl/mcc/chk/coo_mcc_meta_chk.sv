// Assertions of the metadata pipeline, bound to every instance.
module coo_mcc_meta_chk
  import coo_pkg::SIZE_W;
  import coo_mcc_pkg::*;
  import coo_mcc_md_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       lookup_valid,
    input logic                                       lookup_ready,
    input mcc_lookup_t                                lookup_op,
    input logic                                       result_valid,
    input mcc_result_t                                result,
    input logic                                       dp_valid,
    input dp_cmd_t                                    dp_cmd,
    input logic                                       dp_space,
    input logic                                       trigger_valid,
    input logic                                       trigger_busy,
    input logic                                       rp_valid,
    input logic                                       rp_ready,
    input logic                                       rp_done,
    input logic                                       md_format,
    input logic                                       md_flush,
    input logic                                       md_busy,
    input logic                                       ar_valid,
    input logic                                       ar_ready,
    input mem_addr_t                                  ar_addr,
    input logic        [    DN_ID_W-1:0]              ar_id,
    input logic                                       aw_valid,
    input logic                                       aw_ready,
    input mem_addr_t                                  aw_addr,
    input logic        [    DN_ID_W-1:0]              aw_id,
    input logic                                       w_valid,
    input logic                                       w_ready,
    input logic                                       w_last,
    input logic                                       err_valid,
    input err_code_t                                  err_code,
    input mem_addr_t                                  md_base,
    // internals
    input logic                                       m1_valid,
    input md_kind_t                                   m1_kind,
    input md_op_t                                     m1_op,
    input md_op_t                                     m2_op,
    input md_op_t                                     m3_op,
    input md_op_t                                     m4_op,
    input logic                                       m4_hit,
    input md_plan_t                                   m4_plan,
    input class_t                                     trigger_need,
    input logic                                       tag_hit,
    input md_way_t                                    victim_way,
    input page_t                                      victim_page,
    input logic        [    MD_SETS-1:0][MD_WAYS-1:0] valid_bits,
    input logic                                       lock_valid,
    input page_t                                      lock_page,
    input logic                                       store,
    input md_entry_t                                  store_entry,
    input md_entry_t                                  m4_entry,
    input logic        [   MD_MSHRS-1:0]              mshr_busy,
    input page_t       [   MD_MSHRS-1:0]              mshr_pages,
    input logic                                       alloc_valid,
    input mshr_idx_t                                  alloc_idx,
    input logic        [MD_WB_SLOTS-1:0]              wb_queued,
    input logic        [MD_WB_SLOTS-1:0]              wb_sent,
    input page_t       [MD_WB_SLOTS-1:0]              wb_pages,
    input logic                                       wb_push,
    input logic                                       wb_has_free
);

  localparam int unsigned LATENCY = 4;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic lookup_taken;
  logic rp_taken;

  assign lookup_taken = lookup_valid && lookup_ready;
  assign rp_taken = rp_valid && rp_ready;

  // LOOKUP AND RESULT
  a_lookup_space :
  assert property (lookup_ready |-> dp_space)
  else $error("lookup taken without data path space");

  a_lookup_not_with_rp :
  assert property (rp_valid |-> !lookup_ready)
  else $error("lookup taken beside a repack operation");

  a_result_follows :
  assert property (lookup_taken |-> ##LATENCY result_valid)
  else $error("no result %0d cycles after a lookup", LATENCY);

  a_result_has_lookup :
  assert property (result_valid |-> $past(lookup_taken, LATENCY))
  else $error("result without a lookup %0d cycles before", LATENCY);

  a_result_tag :
  assert property (result_valid |-> result.tag == $past(lookup_op.tag, LATENCY))
  else $error("result for tag %0d out of order", result.tag);

  a_result_reason :
  assert property (result_valid |-> (result.res == MRES_REPLAY) == (result.reason != MRSN_NONE))
  else $error("replay reason %0d with result %0d", result.reason, result.res);

  // DATA PATH COMMANDS
  a_dp_issued :
  assert property (dp_valid == (result_valid && result.res == MRES_ISSUED))
  else $error("data path command and ISSUED result differ");

  a_dp_space :
  assert property (dp_valid |-> $past(dp_space, LATENCY))
  else $error("command from a lookup admitted without space");

  a_dp_size :
  assert property (dp_valid |-> dp_cmd.size inside {[3'd1 : 3'd4]})
  else $error("command of %0d segments", dp_cmd.size);

  a_dp_aligned :
  assert property (dp_valid |-> dp_cmd.addr[3:0] == '0)
  else $error("command address %h not segment aligned", dp_cmd.addr);

  // The line lies inside the block of the entry it was located in.
  logic [MEM_ADDR_W:0] block_start;
  logic [MEM_ADDR_W:0] block_end;
  logic [MEM_ADDR_W:0] line_end;

  assign block_start = (MEM_ADDR_W + 1)'({m4_entry.block, 9'd0});
  assign block_end = block_start + (MEM_ADDR_W + 1)'(class_bytes(m4_entry.cls));
  assign line_end = (MEM_ADDR_W + 1)'(dp_cmd.addr) + (MEM_ADDR_W + 1)'({dp_cmd.size, 4'd0});

  a_dp_in_block :
  assert property (dp_valid |-> m4_entry.mapped && (MEM_ADDR_W + 1)'(dp_cmd.addr) >= block_start
      && line_end <= block_end)
  else $error("command at %h outside its block", dp_cmd.addr);

  // REPACK TRIGGER AND LOCK
  a_trigger_idle :
  assert property (trigger_valid |-> !trigger_busy)
  else $error("trigger while the engine is busy");

  a_trigger_result :
  assert property (trigger_valid == (result_valid && result.res == MRES_REPACK))
  else $error("trigger and REPACK result differ");

  a_trigger_unlocked :
  assert property (trigger_valid |-> !lock_valid)
  else $error("trigger while a page is locked");

  a_rp_done :
  assert property (rp_taken |-> ##(LATENCY+1) rp_done)
  else $error("repack operation not done %0d cycles after it was taken", LATENCY + 1);

  a_rp_done_taken :
  assert property (rp_done |-> $past(rp_taken, LATENCY + 1))
  else $error("repack operation done without one taken");

  a_rp_resident :
  assert property (m1_valid && m1_kind inside {MD_RP_INSTALL, MD_RP_UNLOCK} |-> tag_hit)
  else $error("repack operation for a page that is not cached");

  a_lock_kept :
  assert property (m1_valid && m1_kind == MD_INSTALL && lock_valid && valid_bits[page_set(
      m1_op.page
  )][victim_way] |-> victim_page != lock_page)
  else $error("locked page %h chosen as victim", lock_page);

  a_install_absent :
  assert property (m1_valid && m1_kind == MD_INSTALL |-> !tag_hit)
  else $error("install of a page already cached");

  // FRONT END CONTRACT
  // A write meets no other lookup of its line in the pipeline.
  function automatic logic same_line(md_op_t op, mcc_lookup_t lookup);
    return op.valid && op.kind == MD_LOOKUP && op.page == lookup.page && op.line == lookup.line
        && (op.mop == MOP_WRITE || lookup.kind == MOP_WRITE);
  endfunction

  a_line_hazard :
  assert property (lookup_taken |-> !(same_line(
      m1_op, lookup_op
  ) || same_line(
      m2_op, lookup_op
  ) || same_line(
      m3_op, lookup_op
  ) || same_line(
      m4_op, lookup_op
  )))
  else $error("lookup of a line with a write in the pipeline");

  // MSHRS
  logic mshr_shared;

  always_comb begin
    mshr_shared = 1'b0;
    for (int first = 0; first < MD_MSHRS; first++) begin
      for (int second = first + 1; second < MD_MSHRS; second++) begin
        mshr_shared |= mshr_busy[first] && mshr_busy[second]
            && mshr_pages[first] == mshr_pages[second];
      end
    end
  end

  a_mshr_unique :
  assert property (!mshr_shared)
  else $error("two MSHRs hold one page");

  a_mshr_alloc_free :
  assert property (alloc_valid |-> !mshr_busy[alloc_idx])
  else $error("MSHR %0d allocated while busy", alloc_idx);

  // WRITE-BACKS
  logic [MD_WB_SLOTS-1:0] wb_used;
  logic                   ar_meets_wb;

  assign wb_used = wb_queued | wb_sent;

  logic wb_shared;

  always_comb begin
    wb_shared = 1'b0;
    for (int first = 0; first < MD_WB_SLOTS; first++) begin
      for (int second = first + 1; second < MD_WB_SLOTS; second++) begin
        wb_shared |= wb_used[first] && wb_used[second] && wb_pages[first] == wb_pages[second];
      end
    end
  end

  a_wb_unique :
  assert property (!wb_shared)
  else $error("two write-backs of one page buffered");

  always_comb begin
    ar_meets_wb = 1'b0;
    for (int slot = 0; slot < MD_WB_SLOTS; slot++) begin
      ar_meets_wb |= wb_used[slot] && entry_addr(md_base, wb_pages[slot]) == ar_addr;
    end
  end

  a_fill_after_wb :
  assert property (ar_valid |-> !ar_meets_wb)
  else $error("fill read at %h while its write-back is buffered", ar_addr);

  a_wb_room :
  assert property (wb_push |-> wb_has_free)
  else $error("write-back pushed into a full buffer");

  // DOWNSTREAM HANDSHAKES
  a_ar_held :
  assert property (ar_valid && !ar_ready |=> ar_valid && $stable(ar_addr) && $stable(ar_id))
  else $error("AR changed before its handshake");

  a_aw_held :
  assert property (aw_valid && !aw_ready |=> aw_valid && $stable(aw_addr) && $stable(aw_id))
  else $error("AW changed before its handshake");

  a_w_held :
  assert property (w_valid && !w_ready |=> w_valid && $stable(w_last))
  else $error("W beat withdrawn before its handshake");

  // COMMANDS AND ERRORS
  a_busy_rises :
  assert property (md_format || md_flush |=> md_busy)
  else $error("command pulse without busy");

  a_err_code :
  assert property (err_valid |-> err_code inside {ERR_MD_FILL, ERR_MD_WRITEBACK, ERR_POOL_EMPTY})
  else $error("error code %0d from the metadata pipeline", err_code);

  // ENTRY LAYOUT
  // Every entry written to the cache keeps its packed slots and inflation slots inside the block
  // and apart, and every packed line inside its slot.
  logic                  layout_ok;
  logic [PAGE_SEG_W+1:0] packed_segs;
  logic [  INFL_IDX_W:0] taken;
  logic [PAGE_SEG_W+5:0] used_bytes;

  always_comb begin
    logic order_ok;
    layout_ok   = 1'b1;
    packed_segs = '0;
    taken       = '0;
    order_ok    = 1'b1;
    for (int line = 0; line < PAGE_LINES; line++) begin
      logic inflated;
      inflated = 1'b0;
      for (int slot = 0; slot < INFL_SLOTS; slot++) begin
        inflated |= store_entry.infl[slot].valid && store_entry.infl[slot].line == page_line_t'(line);
      end
      packed_segs += (PAGE_SEG_W + 2)'(store_entry.slot[line]);
      if (store_entry.slot[line] > 3'd4 || store_entry.stored[line] > 3'd4) layout_ok = 1'b0;
      if (!inflated && store_entry.stored[line] > store_entry.slot[line]) layout_ok = 1'b0;
    end
    for (int slot = 0; slot < INFL_SLOTS; slot++) begin
      taken += (INFL_IDX_W + 1)'(store_entry.infl[slot].valid);
      if (slot > 0 && store_entry.infl[slot].valid && !store_entry.infl[slot-1].valid)
        order_ok = 1'b0;
      for (int other = slot + 1; other < INFL_SLOTS; other++) begin
        if (store_entry.infl[slot].valid && store_entry.infl[other].valid
            && store_entry.infl[slot].line == store_entry.infl[other].line) begin
          layout_ok = 1'b0;
        end
      end
    end
    if (!order_ok) layout_ok = 1'b0;
    used_bytes = {packed_segs, 4'd0} + (PAGE_SEG_W + 6)'({taken, 6'd0});
    if (used_bytes > (PAGE_SEG_W + 6)'(class_bytes(store_entry.cls))) begin
      layout_ok = 1'b0;
    end
  end

  a_entry_layout :
  assert property (store && store_entry.mapped |-> layout_ok)
  else $error("entry written with slots outside the block or overlapping");

  // LOCATE AND PLACEMENT
  // The same rules as the placement proof, on the entry each op decided with and the entry it left.
  localparam int unsigned SEGS_W = PAGE_SEG_W + 2;
  localparam int unsigned PAGE_SEGS = PAGE_LINES * 4;
  localparam int unsigned SEG_IDX_W = $clog2(PAGE_SEGS);
  localparam int unsigned BEFORE = 0;  // entry the op decided with
  localparam int unsigned AFTER = 1;  // entry it left

  typedef logic [SEGS_W-1:0] segs_t;

  function automatic segs_t block_segs(class_t cls);
    return segs_t'(32) << cls;
  endfunction

  md_entry_t [           1:0]                view;
  segs_t     [           1:0][PAGE_LINES-1:0] location;
  logic      [           1:0][PAGE_LINES-1:0] infl_held;  // line holds an inflation slot
  segs_t     [           1:0]                packed_area;
  logic      [           1:0][  INFL_IDX_W:0] infl_taken;
  logic      [           1:0]                apart;  // live lines inside the block and apart
  logic                                placing;
  logic                                reading;
  logic                                written;
  logic    [PAGE_LINES-1:0][SIZE_W-1:0] stored_new;
  segs_t                               packed_new;
  logic                                fits_in_place;
  logic                                fits_inflation;
  logic                                repack_needed;
  segs_t                               write_end;
  logic                                write_apart;
  logic                                repack_slots_ok;
  class_t                              need_q;

  assign view[BEFORE] = m4_op.entry;
  assign view[AFTER] = store_entry;

  for (genvar entry = 0; entry < 2; entry++) begin : g_view
    logic [PAGE_SEGS-1:0] used;

    always_comb begin
      packed_area[entry] = '0;
      for (int line = 0; line < PAGE_LINES; line++) begin
        location[entry][line] = packed_area[entry];
        packed_area[entry] += SEGS_W'(view[entry].slot[line]);
      end
      infl_taken[entry] = '0;
      infl_held[entry] = '0;
      for (int slot = INFL_SLOTS - 1; slot >= 0; slot--) begin
        infl_taken[entry] += (INFL_IDX_W + 1)'(view[entry].infl[slot].valid);
        if (view[entry].infl[slot].valid) begin
          infl_held[entry][view[entry].infl[slot].line] = 1'b1;
          location[entry][view[entry].infl[slot].line] = block_segs(view[entry].cls)
              - SEGS_W'(4 * (slot + 1));
        end
      end
    end

    always_comb begin
      apart[entry] = 1'b1;
      used = '0;
      for (int line = 0; line < PAGE_LINES; line++) begin
        if (location[entry][line] + SEGS_W'(view[entry].stored[line]) > block_segs(view[entry].cls)) begin
          apart[entry] = 1'b0;
        end else begin
          for (int seg = 0; seg < 4; seg++) begin
            if (seg < int'(view[entry].stored[line])) begin
              if (used[SEG_IDX_W'(location[entry][line]+SEGS_W'(seg))]) apart[entry] = 1'b0;
              used[SEG_IDX_W'(location[entry][line]+SEGS_W'(seg))] = 1'b1;
            end
          end
        end
      end
    end
  end

  assign reading = m4_op.valid && m4_op.kind == MD_LOOKUP && m4_hit && !m4_plan.locked
      && m4_op.mop != MOP_WRITE;
  assign placing = m4_op.valid && m4_op.kind == MD_LOOKUP && m4_hit && !m4_plan.locked
      && m4_op.mop == MOP_WRITE;
  assign written = placing && m4_plan.wcase inside {CASE_INPLACE, CASE_INFL};

  always_comb begin
    stored_new = m4_op.entry.mapped ? m4_op.entry.stored : '0;
    stored_new[m4_op.line] = m4_op.size;
    packed_new = '0;
    for (int line = 0; line < PAGE_LINES; line++) begin
      packed_new += segs_t'(stored_new[line]);
    end
  end

  assign fits_in_place = m4_op.size <= (infl_held[BEFORE][m4_op.line] ? 3'd4
      : m4_op.entry.slot[m4_op.line]);
  assign fits_inflation = infl_taken[BEFORE] < (INFL_IDX_W + 1)'(INFL_SLOTS)
      && packed_area[BEFORE] + segs_t'({infl_taken[BEFORE], 2'b00}) + segs_t'(4)
      <= block_segs(m4_op.entry.cls);
  assign repack_needed = m4_op.entry.mapped ? !fits_in_place && !fits_inflation
      : m4_op.size != '0;
  assign write_end = segs_t'(m4_plan.offset) + segs_t'(m4_op.size);

  always_comb begin
    write_apart = 1'b1;
    for (int line = 0; line < PAGE_LINES; line++) begin
      if (page_line_t'(line) != m4_op.line && store_entry.stored[line] != '0
          && segs_t'(m4_plan.offset) < location[AFTER][line] + segs_t'(store_entry.stored[line])
          && location[AFTER][line] < write_end) begin
        write_apart = 1'b0;
      end
    end
  end

  always_comb begin
    repack_slots_ok = store_entry.mapped && store_entry.infl == '0;
    for (int line = 0; line < PAGE_LINES; line++) begin
      if (store_entry.slot[line] != (store_entry.cls == CLASS_FIXED ? 3'd4 : store_entry.stored[line])) begin
        repack_slots_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need_q <= '0;
    end else if (trigger_valid) begin
      need_q <= trigger_need;
    end
  end

  a_layout_apart :
  assert property (store && store_entry.mapped && layout_ok |-> apart[AFTER])
  else $error("entry written with overlapping lines");

  a_read_location :
  assert property (reading && m4_op.entry.mapped && m4_op.entry.stored[m4_op.line] != '0
      |-> m4_plan.size == m4_op.entry.stored[m4_op.line]
      && segs_t'(m4_plan.offset) == location[BEFORE][m4_op.line])
  else $error("line %0d located at segment %0d", m4_op.line, m4_plan.offset);

  a_read_zero :
  assert property (reading |-> m4_plan.zero == (!m4_op.entry.mapped
      || m4_op.entry.stored[m4_op.line] == '0))
  else $error("zero read of line %0d decided wrongly", m4_op.line);

  a_repack_exact :
  assert property (placing |-> (m4_plan.wcase == CASE_REPACK) == repack_needed)
  else $error("repack decision %0d for a write that fits %0d", m4_plan.wcase, !repack_needed);

  a_place_case :
  assert property (placing && !repack_needed && m4_op.entry.mapped
      |-> m4_plan.wcase == (fits_in_place ? CASE_INPLACE : CASE_INFL))
  else $error("write placed by case %0d", m4_plan.wcase);

  a_patch :
  assert property (m4_op.valid && m4_op.kind == MD_LOOKUP
      |-> store == written && (!written || store_entry.stored[m4_op.line] == m4_op.size))
  else $error("entry update of line %0d does not match its write", m4_op.line);

  a_write_location :
  assert property (written |-> segs_t'(m4_plan.offset) == location[AFTER][m4_op.line])
  else $error("write at segment %0d, its entry locates it elsewhere", m4_plan.offset);

  a_write_inside :
  assert property (written |-> write_end <= block_segs(m4_op.entry.cls))
  else $error("write at segment %0d passes the block", m4_plan.offset);

  a_write_apart :
  assert property (written && m4_op.size != '0 |-> write_apart)
  else $error("write at segment %0d meets another live line", m4_plan.offset);

  a_need_class :
  assert property (placing |-> (m4_plan.need_class == CLASS_FIXED
      || packed_new <= block_segs(m4_plan.need_class))
      && (m4_plan.need_class == '0 || packed_new > block_segs(m4_plan.need_class - 2'd1)))
  else $error("class %0d for %0d segments", m4_plan.need_class, packed_new);

  a_repack_layout :
  assert property (m4_op.valid && m4_op.kind == MD_RP_INSTALL
      |-> repack_slots_ok && layout_ok && apart[AFTER] && store_entry.cls >= need_q)
  else $error("repacked entry breaks the class rule");

endmodule

bind coo_mcc_meta coo_mcc_meta_chk u_meta_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lookup_valid (lookup.valid),
    .lookup_ready (lookup.ready),
    .lookup_op    (lookup.op),
    .result_valid (result.valid),
    .result       (result.result),
    .dp_valid     (dp_cmd.valid),
    .dp_cmd       (dp_cmd.cmd),
    .dp_space     (dp_cmd.space),
    .trigger_valid(trigger.valid),
    .trigger_busy (trigger.busy),
    .rp_valid     (rp_op.valid),
    .rp_ready     (rp_op.ready),
    .rp_done      (rp_op.done),
    .md_format    (ctl.md_format),
    .md_flush     (ctl.md_flush),
    .md_busy      (ctl.md_busy),
    .ar_valid     (dn.ar_valid),
    .ar_ready     (dn.ar_ready),
    .ar_addr      (dn.ar_addr),
    .ar_id        (dn.ar_id),
    .aw_valid     (dn.aw_valid),
    .aw_ready     (dn.aw_ready),
    .aw_addr      (dn.aw_addr),
    .aw_id        (dn.aw_id),
    .w_valid      (dn.w_valid),
    .w_ready      (dn.w_ready),
    .w_last       (dn.w_last),
    .err_valid    (event_out.err.valid),
    .err_code     (event_out.err.code),
    .md_base      (cfg.md_base),
    .m1_valid     (m1.valid),
    .m1_kind      (m1.kind),
    .m1_op        (m1),
    .m2_op        (m2),
    .m3_op        (m3),
    .m4_op        (m4),
    .m4_hit       (m4_hit),
    .m4_plan      (m4_plan),
    .trigger_need (trigger.trigger.need_class),
    .tag_hit      (tag_hit),
    .victim_way   (victim_way),
    .victim_page  (victim_page),
    .valid_bits   (valid_bits),
    .lock_valid   (lock_valid),
    .lock_page    (lock_page),
    .store        (m4_store),
    .store_entry  (m4_post),
    .m4_entry     (m4.entry),
    .mshr_busy    (mshr_busy),
    .mshr_pages   (mshr_pages),
    .alloc_valid  (alloc_valid),
    .alloc_idx    (mshr_free_idx),
    .wb_queued    (wb_queued),
    .wb_sent      (wb_sent),
    .wb_pages     (wb_pages),
    .wb_push      (m4.valid && m4_push),
    .wb_has_free  (wb_has_free)
);
