// Reservations, victim arrivals, same-line order and entry lifetime of the write-back buffer.
module coo_wb_buf_chk
  import coo_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic       [WB_SLOTS-1:0] valid_q,
    input logic       [WB_SLOTS-1:0] loaded_q,
    input logic       [WB_SLOTS-1:0] sent_q,
    input line_addr_t                addr_q        [WB_SLOTS],
    input logic       [WB_CNT_W-1:0] resv_q,
    input logic       [WB_CNT_W-1:0] free_count_q,
    input logic                      alloc_valid,
    input logic                      alloc_use_resv,
    input logic                      resv_return,
    input logic                      resv_req,
    input logic                      resv_gnt,
    input logic                      pool_grant,
    input logic                      free_valid,
    input logic       [WB_IDX_W-1:0] free_idx,
    input logic                      victim_valid,
    input data_dst_t                 victim_dst,
    input logic       [TAG_ID_W-1:0] victim_idx,
    input logic                      req_valid,
    input logic                      req_ready,
    input logic       [  M_ID_W-1:0] req_id,
    input line_addr_t                req_addr,
    input line_t                     req_data,
    input logic                      b_valid,
    input logic       [  M_ID_W-1:0] b_id,
    input logic                      maint_done,
    input set_idx_t                  maint_set,
    input logic       [WB_SLOTS-1:0] maint_wait_q
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int unsigned AgeW = 16;

  logic [    AgeW-1:0] alloc_count_q;
  logic [    AgeW-1:0] age_q         [WB_SLOTS];
  logic [WB_IDX_W-1:0] req_idx;
  logic                older_waiting;
  logic                victim_wb;

  assign req_idx   = WB_IDX_W'(req_id);
  assign victim_wb = victim_valid && victim_dst == DST_WB;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_count_q <= '0;
    end else if (alloc_valid) begin
      alloc_count_q <= alloc_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) age_q[free_idx] <= alloc_count_q;
  end

  // Allocation numbers are compared modulo 2^16, enough for any entry's lifetime in a test.
  always_comb begin
    older_waiting = 1'b0;
    for (int j = 0; j < WB_SLOTS; j++) begin
      if (valid_q[j] && j != int'(req_idx) && addr_q[j] == addr_q[req_idx] && $signed(
              age_q[j] - age_q[req_idx]
          ) < 0) begin
        older_waiting = 1'b1;
      end
    end
  end

  // RESERVATIONS
  a_resv_max :
  assert property (resv_q <= WB_CNT_W'(WB_FILL_RESV_MAX))
  else $error("%0d fill reservations", resv_q);

  a_resv_backed :
  assert property (free_count_q >= resv_q)
  else $error("%0d reservations but %0d free entries", resv_q, free_count_q);

  a_resv_spent :
  assert property ((alloc_valid && alloc_use_resv) || resv_return |-> resv_q != '0)
  else $error("reservation used or returned with none held");

  a_free_count :
  assert property (free_count_q == WB_CNT_W'($countones(~valid_q)))
  else $error("free count %0d does not match the entries", free_count_q);

  // A fill refused for room below the reservation limit is passed by at most one pool grant
  // before the next reservation is granted.
  logic       fill_waits_q;
  logic [1:0] passed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_waits_q <= 1'b0;
      passed_q     <= '0;
    end else begin
      fill_waits_q <= resv_req && !resv_gnt && resv_q < WB_CNT_W'(WB_FILL_RESV_MAX);
      if (resv_req && resv_gnt || !fill_waits_q) begin
        passed_q <= '0;
      end else if (pool_grant && passed_q != 2'd3) begin
        passed_q <= passed_q + 1'b1;
      end
    end
  end

  a_fill_not_starved :
  assert property (passed_q <= 2'd1)
  else $error("%0d pool grants passed a waiting fill reservation", passed_q);

  // ALLOCATION AND DATA
  a_alloc_free :
  assert property (alloc_valid |-> free_valid)
  else $error("write-back allocated with no free entry");

  a_victim_target :
  assert property (victim_wb |-> valid_q[WB_IDX_W'(victim_idx)] && !loaded_q[WB_IDX_W'(victim_idx)])
  else $error("victim data for entry %0d, which does not wait for data", victim_idx);

  // The data array and the decompressor keep their order, so victim data reach the entries in
  // the order of allocation.
  logic victim_older_waiting;

  always_comb begin
    victim_older_waiting = 1'b0;
    for (int j = 0; j < WB_SLOTS; j++) begin
      if (valid_q[j] && !loaded_q[j] && j != int'(WB_IDX_W'(victim_idx)) && $signed(
              age_q[j] - age_q[WB_IDX_W'(victim_idx)]
          ) < 0) begin
        victim_older_waiting = 1'b1;
      end
    end
  end

  a_victim_order :
  assert property (victim_wb |-> !victim_older_waiting)
  else $error("victim data for entry %0d while an older entry waits for its data", victim_idx);

  // DOWNSTREAM
  a_req_stable :
  assert property (req_valid && !req_ready |=> req_valid && $stable({req_id, req_addr, req_data}))
  else $error("write-back offer changed before it was taken");

  a_req_entry :
  assert property (req_valid |-> valid_q[req_idx] && loaded_q[req_idx] && sent_q[req_idx] &&
      addr_q[req_idx] == req_addr)
  else $error("write-back offer of entry %0d, which is not ready", req_idx);

  a_same_line_order :
  assert property (req_valid |-> !older_waiting)
  else $error("write-back of entry %0d overtakes an older one of its line", req_idx);

  a_b_sent :
  assert property (b_valid |-> valid_q[WB_IDX_W'(b_id)] && sent_q[WB_IDX_W'(b_id)] &&
      b_id < M_ID_W'(WB_SLOTS))
  else $error("B for entry %0d, which has no write-back out", b_id);

  // ENTRIES FREED AT B ONLY
  for (genvar i = 0; i < WB_SLOTS; i++) begin : g_entry
    a_held_until_b :
    assert property (valid_q[i] && !(b_valid && b_id == M_ID_W'(i)) |=> valid_q[i])
    else $error("write-back entry %0d freed without its B", i);
  end

  // CLEAN AND FLUSH COMPLETION
  for (genvar i = 0; i < WB_SLOTS; i++) begin : g_maint
    a_maint_snapshot :
    assert property (maint_done && valid_q[i] && addr_set(
        addr_q[i]
    ) == maint_set && !(b_valid && b_id == M_ID_W'(i)) |=> maint_wait_q[i])
    else $error("write-back entry %0d of the cleaned set left out of the snapshot", i);

    a_maint_until_b :
    assert property (maint_wait_q[i] && !(b_valid && b_id == M_ID_W'(i)) && !maint_done
        |=> maint_wait_q[i])
    else $error("write-back entry %0d dropped from the snapshot without its B", i);
  end

endmodule

bind coo_wb_buf coo_wb_buf_chk u_wb_buf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .valid_q       (valid_q),
    .loaded_q      (loaded_q),
    .sent_q        (sent_q),
    .addr_q        (addr_q),
    .resv_q        (resv_q),
    .free_count_q  (free_count_q),
    .alloc_valid   (pipe.alloc_valid),
    .alloc_use_resv(pipe.alloc_use_resv),
    .resv_return   (pipe.resv_return),
    .resv_req      (resv.req),
    .resv_gnt      (resv.gnt),
    .pool_grant    (pipe.pool_grant),
    .free_valid    (pipe.free_valid),
    .free_idx      (pipe.free_idx),
    .victim_valid  (victim.valid),
    .victim_dst    (victim.line.dst),
    .victim_idx    (victim.line.dst_idx),
    .req_valid     (dn.req_valid),
    .req_ready     (dn.req_ready),
    .req_id        (dn.req_id),
    .req_addr      (dn.req_addr),
    .req_data      (dn.req_data),
    .b_valid       (dn.b_valid),
    .b_id          (dn.b_id),
    .maint_done    (pipe.maint_done),
    .maint_set     (pipe.maint_set),
    .maint_wait_q  (maint_wait_q)
);
