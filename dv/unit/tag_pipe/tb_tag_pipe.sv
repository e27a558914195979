// Tag pipeline harness with a stub MSHR file and write-back buffer.
module tb_tag_pipe
  import coo_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic       [           4:0] src_valid,          // engine, commit, MSHR, maint, front
    input  op_t        [           4:0] src_op,
    output logic       [           4:0] src_ready,
    output logic                        init_done,
    input  logic                        engine_idle,
    input  logic                        fg_stall,
    input  logic       [  WB_CNT_W-1:0] pool_avail,
    input  logic                        lock_valid,
    input  set_idx_t                    lock_set,
    input  logic                        resv_valid,
    input  set_idx_t                    resv_set,
    input  logic                        mshr_release,       // frees MSHR mshr_release_idx
    input  logic       [MSHR_IDX_W-1:0] mshr_release_idx,
    input  logic                        wb_b_valid,         // frees write-back entry wb_b_idx
    input  logic       [  WB_IDX_W-1:0] wb_b_idx,
    output res_t                        res,
    output set_tags_t                   res_tags,
    output free_map_t                   res_free,
    output logic                        fg_valid,
    output fg_req_t                     fg_req,
    output logic                        wb_alloc_valid,
    output line_addr_t                  wb_alloc_addr,
    output logic                        wb_alloc_use_resv,
    output logic                        wb_resv_return,
    output logic                        mshr_alloc_valid,
    output logic                        mshr_alloc_new,
    output logic       [MSHR_IDX_W-1:0] mshr_alloc_idx,
    output logic                        handoff_valid,
    output logic                        pool_turn_valid,
    output op_src_t                     pool_turn_src,
    output logic       [  TAG_ID_W-1:0] pool_turn_tag
);

  coo_op_if engine_op ();
  coo_op_if commit_op ();
  coo_op_if mshr_op ();
  coo_op_if maint_op ();
  coo_op_if front_op ();
  coo_res_if res_bus ();
  coo_fg_if fg ();
  coo_mshr_if mshr ();
  coo_wb_if wb ();
  coo_engine_if engine ();
  coo_status_if status_out ();
  coo_status_if status ();

  // SOURCES
  assign engine_op.valid = src_valid[0];
  assign engine_op.op = src_op[0];
  assign commit_op.valid = src_valid[1];
  assign commit_op.op = src_op[1];
  assign mshr_op.valid = src_valid[2];
  assign mshr_op.op = src_op[2];
  assign maint_op.valid = src_valid[3];
  assign maint_op.op = src_op[3];
  assign front_op.valid = src_valid[4];
  assign front_op.op = src_op[4];
  assign src_ready = {
    front_op.ready, maint_op.ready, mshr_op.ready, commit_op.ready, engine_op.ready
  };

  // STATUS
  assign status.init_done = status_out.init_done;
  assign status.mshr_busy = ~mshr.free_vec;
  assign status.pool_avail = pool_avail;
  assign status.engine_busy = !engine_idle;
  assign status.lock_valid = lock_valid;
  assign status.lock_ending = 1'b0;
  assign status.lock_open = 1'b0;
  assign status.lock_set = lock_set;
  assign status.resv_valid = resv_valid;
  assign status.resv_set = resv_set;
  assign status.pool_turn_valid = status_out.pool_turn_valid;
  assign status.pool_turn_src = status_out.pool_turn_src;
  assign status.pool_turn_tag = status_out.pool_turn_tag;
  assign init_done = status_out.init_done;
  assign pool_turn_valid = status_out.pool_turn_valid;
  assign pool_turn_src = status_out.pool_turn_src;
  assign pool_turn_tag = status_out.pool_turn_tag;

  // ENGINE AND DATA ARRAY
  assign engine.idle = engine_idle;
  assign engine.turn_valid = 1'b0;
  assign engine.turn_src = SRC_INIT;
  assign handoff_valid = engine.handoff_valid;
  assign fg.stall = fg_stall && fg.valid;
  assign fg_valid = fg.valid;
  assign fg_req = fg.req;

  // MSHR FILE STUB
  logic       [MSHRS-1:0]      mshr_busy;
  line_addr_t [MSHRS-1:0]      mshr_addr;
  logic       [MSHRS-1:0][2:0] mshr_targets;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mshr_busy <= '0;
    end else begin
      if (mshr.alloc_valid && mshr.alloc_new) begin
        mshr_busy[mshr.alloc_idx]    <= 1'b1;
        mshr_addr[mshr.alloc_idx]    <= mshr.alloc_addr;
        mshr_targets[mshr.alloc_idx] <= 3'd1;
      end else if (mshr.alloc_valid) begin
        mshr_targets[mshr.alloc_idx] <= mshr_targets[mshr.alloc_idx] + 3'd1;
      end
      if (mshr_release) begin
        mshr_busy[mshr_release_idx] <= 1'b0;
      end
    end
  end

  always_comb begin
    mshr.lookup_hit  = 1'b0;
    mshr.lookup_idx  = '0;
    mshr.lookup_full = 1'b0;
    for (int index = 0; index < MSHRS; index++) begin
      if (mshr_busy[index] && mshr_addr[index] == mshr.lookup_addr) begin
        mshr.lookup_hit  = 1'b1;
        mshr.lookup_idx  = MSHR_IDX_W'(index);
        mshr.lookup_full = mshr_targets[index] >= 3'(MSHR_TARGETS);
      end
    end
  end

  assign mshr.free_vec = ~mshr_busy;
  assign mshr_alloc_valid = mshr.alloc_valid;
  assign mshr_alloc_new = mshr.alloc_new;
  assign mshr_alloc_idx = mshr.alloc_idx;

  // WRITE-BACK BUFFER STUB
  // Entries are taken lowest first, as in the buffer, and freed by the testbench's B responses.
  logic [WB_SLOTS-1:0] wb_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_busy <= '0;
    end else begin
      if (wb_b_valid) begin
        wb_busy[wb_b_idx] <= 1'b0;
      end
      if (wb.alloc_valid && wb.free_valid) begin
        wb_busy[wb.free_idx] <= 1'b1;
      end
    end
  end

  always_comb begin
    wb.free_idx = '0;
    for (int i = WB_SLOTS - 1; i >= 0; i--) begin
      if (!wb_busy[i]) wb.free_idx = WB_IDX_W'(i);
    end
  end

  assign wb.pool_avail = pool_avail;
  assign wb.free_valid = ~&wb_busy;
  assign wb_alloc_valid = wb.alloc_valid;
  assign wb_alloc_addr = wb.alloc_addr;
  assign wb_alloc_use_resv = wb.alloc_use_resv;
  assign wb_resv_return = wb.resv_return;

  // RESOLUTION
  assign res = res_bus.res;
  assign res_tags = res_bus.set_tags;
  assign res_free = res_bus.free_map;

  coo_tag_pipe u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       ('{alloc_en: 1'b1, comp_en: 1'b0, compact_en: 1'b1}),
      .engine_op (engine_op),
      .commit_op (commit_op),
      .mshr_op   (mshr_op),
      .maint_op  (maint_op),
      .front_op  (front_op),
      .res       (res_bus),
      .fg        (fg),
      .mshr      (mshr),
      .wb        (wb),
      .engine    (engine),
      .status_out(status_out),
      .status    (status)
  );

endmodule
