// Write-back buffer with fill reservations, an eviction pool and in-order same-line write-backs.
module coo_wb_buf
  import coo_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
           coo_wb_if.wb         pipe,
           coo_resv_if.wb       resv,
           coo_line_out_if.sink victim,
           coo_dn_wr_if.wb      dn,
           coo_status_if.wb     status_out,
    output logic                maint_pending,
    output logic                wb_err_valid,
    output line_addr_t          wb_err_addr
);

  // ENTRY STATE
  logic [WB_SLOTS-1:0] valid_q;  // allocated until its B
  logic [WB_SLOTS-1:0] loaded_q;  // victim data arrived
  logic [WB_SLOTS-1:0] sent_q;  // taken by the master
  logic [WB_SLOTS-1:0] after_q[WB_SLOTS];  // older same-line entries still waiting for B
  line_addr_t addr_q[WB_SLOTS];

  logic [WB_CNT_W-1:0] free_count_q;
  logic [WB_CNT_W-1:0] resv_q;

  // FREE ENTRY
  always_comb begin
    pipe.free_idx = '0;
    for (int i = WB_SLOTS - 1; i >= 0; i--) begin
      if (!valid_q[i]) pipe.free_idx = WB_IDX_W'(i);
    end
  end

  // The flag is registered from the entries of the next cycle, because T4's wait for an entry
  // selects the next foreground access, which the compaction engine steers its rows around.
  logic [WB_SLOTS-1:0] valid_next;
  logic                free_valid_q;

  assign pipe.free_valid = free_valid_q;

  // ALLOCATION AND B
  logic [WB_SLOTS-1:0] alloc_sel;
  logic [WB_SLOTS-1:0] b_sel;
  logic [WB_SLOTS-1:0] same_line;
  logic                alloc;

  assign alloc = pipe.alloc_valid && pipe.free_valid;

  always_comb begin
    for (int i = 0; i < WB_SLOTS; i++) begin
      alloc_sel[i] = alloc && pipe.free_idx == WB_IDX_W'(i);
      b_sel[i]     = dn.b_valid && dn.b_id == M_ID_W'(i);
      same_line[i] = valid_q[i] && !b_sel[i] && addr_q[i] == pipe.alloc_addr;
    end
  end

  // RESERVATIONS AND POOL
  logic take_resv;
  logic use_resv;
  logic resv_wait_q;  // a fill was refused for room below the reservation limit
  logic pool_due_q;  // one pool grant may pass before the pool closes for a waiting fill
  logic pool_closed;
  logic [WB_CNT_W:0] resv_claims;

  // A fill that is refused for room closes the pool, so that the entries freed next go to its
  // reservation. One pool grant is let through after every reservation, to keep the pool live
  // against a stream of fills. A closed pool refuses the op in T3, so only T4 claims count then.
  assign pool_closed = resv_wait_q && !pool_due_q;
  assign resv_claims = pool_closed ? {1'b0, pipe.pool_claims_t4} : pipe.pool_claims;

  // A reservation is granted only while the eviction pool keeps WB_POOL entries beyond the
  // claims of operations between their pool check in T3 and their allocation in T4.
  assign resv.gnt = resv_q < WB_CNT_W'(WB_FILL_RESV_MAX)
      && {1'b0, free_count_q} > {1'b0, resv_q} + resv_claims + (WB_CNT_W + 1)'(WB_POOL);
  assign take_resv = resv.req && resv.gnt;
  assign use_resv = alloc && pipe.alloc_use_resv;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resv_q       <= '0;
      free_count_q <= WB_CNT_W'(WB_SLOTS);
      resv_wait_q  <= 1'b0;
      pool_due_q   <= 1'b0;
    end else begin
      resv_q <= resv_q + WB_CNT_W'(take_resv) - WB_CNT_W'(use_resv) - WB_CNT_W'(pipe.resv_return);
      free_count_q <= free_count_q + WB_CNT_W'($countones(b_sel)) - WB_CNT_W'(alloc);
      resv_wait_q <= resv.req && !resv.gnt && resv_q < WB_CNT_W'(WB_FILL_RESV_MAX);
      if (take_resv) begin
        pool_due_q <= 1'b1;
      end else if (pipe.pool_grant) begin
        pool_due_q <= 1'b0;
      end
    end
  end

  assign pipe.pool_avail = free_count_q > resv_q && !pool_closed ? free_count_q - resv_q : '0;
  assign status_out.pool_avail = pipe.pool_avail;

  // FILL ADDRESS CHECK
  logic [WB_SLOTS-1:0] check_match;

  always_comb begin
    for (int i = 0; i < WB_SLOTS; i++) begin
      check_match[i] = valid_q[i] && addr_q[i] == resv.check_addr;
    end
  end

  assign resv.check_hit = |check_match || (pipe.alloc_valid && pipe.alloc_addr == resv.check_addr);

  // VICTIM DATA
  logic                victim_valid;
  logic [WB_IDX_W-1:0] victim_idx;

  assign victim_valid = victim.valid && victim.line.dst == DST_WB;
  assign victim_idx   = WB_IDX_W'(victim.line.dst_idx);

  // DOWNSTREAM OFFER
  logic [WB_SLOTS-1:0] ready_vec;
  logic [WB_IDX_W-1:0] pick;
  logic                found;
  logic                load;
  logic [WB_IDX_W-1:0] offer_idx_q;

  always_comb begin
    for (int i = 0; i < WB_SLOTS; i++) begin
      ready_vec[i] = valid_q[i] && loaded_q[i] && !sent_q[i] && ~|after_q[i];
    end
  end

  coo_mshr_arb #(
      .N(WB_SLOTS)
  ) u_offer_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ready_vec),
      .advance(load),
      .found  (found),
      .pick   (pick)
  );

  assign load = found && (!dn.req_valid || dn.req_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dn.req_valid <= 1'b0;
    end else if (load) begin
      dn.req_valid <= 1'b1;
    end else if (dn.req_ready) begin
      dn.req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      offer_idx_q <= pick;
      dn.req_addr <= addr_q[pick];
    end
  end

  assign dn.req_id = M_ID_W'(offer_idx_q);

  // LINE DATA
  // The offered line is read when the offer is loaded, and the data hold until the next load.
  coo_ram_1r1w #(
      .DEPTH(WB_SLOTS),
      .WIDTH(LINE_W)
  ) u_line_ram (
      .clk    (clk),
      .rd_en  (load),
      .rd_addr(pick),
      .rd_data(dn.req_data),
      .wr_en  (victim_valid),
      .wr_addr(victim_idx),
      .wr_data(victim.line.data),
      .wr_mask('1)
  );

  // ENTRY UPDATE
  assign valid_next = (valid_q | alloc_sel) & ~b_sel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_valid_q <= 1'b1;
    end else begin
      free_valid_q <= ~&valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= '0;
      loaded_q <= '0;
      sent_q   <= '0;
      for (int i = 0; i < WB_SLOTS; i++) after_q[i] <= '0;
    end else begin
      for (int i = 0; i < WB_SLOTS; i++) begin
        after_q[i] <= after_q[i] & ~b_sel;
        if (alloc_sel[i]) begin
          valid_q[i]  <= 1'b1;
          loaded_q[i] <= 1'b0;
          sent_q[i]   <= 1'b0;
          after_q[i]  <= same_line;
        end
        if (victim_valid && victim_idx == WB_IDX_W'(i)) loaded_q[i] <= 1'b1;
        if (load && pick == WB_IDX_W'(i)) sent_q[i] <= 1'b1;
        if (b_sel[i]) valid_q[i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < WB_SLOTS; i++) begin
      if (alloc_sel[i]) addr_q[i] <= pipe.alloc_addr;
    end
  end

  // CLEAN AND FLUSH COMPLETION
  // The entries of the set that are still waiting for their B when the command resolves are
  // watched until each has had it. Entries the command allocated itself are among them.
  logic [WB_SLOTS-1:0] maint_wait_q;
  logic [WB_SLOTS-1:0] maint_snap;

  always_comb begin
    for (int i = 0; i < WB_SLOTS; i++) begin
      maint_snap[i] = valid_q[i] && !b_sel[i] && addr_set(addr_q[i]) == pipe.maint_set;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      maint_wait_q <= '0;
    end else if (pipe.maint_done) begin
      maint_wait_q <= maint_snap;
    end else begin
      maint_wait_q <= maint_wait_q & ~b_sel;
    end
  end

  assign maint_pending = |maint_wait_q;

  // WRITE-BACK ERRORS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_err_valid <= 1'b0;
    end else begin
      wb_err_valid <= dn.b_valid && dn.b_resp[1];
    end
  end

  always_ff @(posedge clk) begin
    wb_err_addr <= addr_q[WB_IDX_W'(dn.b_id)];
  end

  logic unused;
  assign unused = dn.b_resp[0];

endmodule
