// Block allocator: four free lists with on-chip caches, pops and pushes, flush and levels.
module coo_mcc_alloc
  import coo_pkg::AXI_DATA_W;
  import coo_pkg::AXI_STRB_W;
  import coo_mcc_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input mcc_cfg_t                cfg,
          coo_mcc_pool_if.alloc    pool,
          coo_mcc_fl_regs_if.alloc fl_regs,
          coo_mcc_dn_if.client     dn,
          coo_mcc_ctl_if.alloc     ctl,
          coo_mcc_event_if.source  event_out
);

  localparam int unsigned COUNT_W = $clog2(FL_CACHE_ENTRIES) + 1;
  localparam int unsigned ERR_SOURCES = CLASSES + 2;  // the lists, refused and dropped pushes
  localparam int unsigned ERR_PUSH = CLASSES;
  localparam int unsigned ERR_DROP = CLASSES + 1;

  // List ports
  logic      [    CLASSES-1:0]                 take;
  block_t    [    CLASSES-1:0]                 top;
  logic      [    CLASSES-1:0]                 put;
  block_t    [    CLASSES-1:0]                 put_block;
  logic      [    CLASSES-1:0]                 can_take;
  logic      [    CLASSES-1:0]                 can_put;
  logic      [    CLASSES-1:0][   COUNT_W-1:0] cached;
  logic      [    CLASSES-1:0][          31:0] mem_count;
  logic      [    CLASSES-1:0]                 refilling;
  logic      [    CLASSES-1:0]                 empty;
  logic      [    CLASSES-1:0]                 list_busy;
  logic      [    CLASSES-1:0]                 in_flight;
  logic      [    CLASSES-1:0]                 count_wr;
  logic      [    CLASSES-1:0]                 setup_wr;
  logic      [    CLASSES-1:0]                 rd_valid;
  mem_addr_t [    CLASSES-1:0]                 rd_addr;
  logic      [    CLASSES-1:0]                 rd_sent;
  logic      [    CLASSES-1:0]                 r_valid;
  logic      [    CLASSES-1:0]                 wr_valid;
  mem_addr_t [    CLASSES-1:0]                 wr_addr;
  logic      [    CLASSES-1:0][AXI_DATA_W-1:0] wr_data;
  logic      [    CLASSES-1:0][AXI_STRB_W-1:0] wr_strb;
  logic      [    CLASSES-1:0]                 wr_sent;
  logic      [    CLASSES-1:0]                 b_valid;
  logic      [    CLASSES-1:0]                 list_err;
  mem_addr_t [    CLASSES-1:0]                 list_err_addr;

  // Pops and pushes
  logic                                        pop_ack_q;
  block_t                                      pop_block_q;
  class_t                                      pop_class_q;
  logic                                        pop_found;
  class_t                                      pop_from;
  logic                                        pop_take;
  logic                                        engine_put;
  logic                                        engine_drop;
  logic      [    CLASSES-1:0]                 at_cap_q;
  logic      [    CLASSES-1:0]                 at_cap_fresh;
  logic      [    CLASSES-1:0]                 level_moved_q;
  logic      [    CLASSES-1:0]                 in_flight_q;
  logic                                        sw_wait;
  logic                                        sw_bad_value;
  logic                                        sw_misaligned;
  logic                                        sw_at_cap;
  logic                                        sw_refuse;
  logic                                        sw_put;
  logic                                        sw_ready_q;
  logic                                        sw_ok_q;
  logic      [           32:0]                 sw_total;
  logic                                        flushing_q;

  // Errors
  logic      [ERR_SOURCES-1:0]                 err_pend_q;
  mem_addr_t [ERR_SOURCES-1:0]                 err_addr_q;
  err_code_t [ERR_SOURCES-1:0]                 err_code_q;
  logic      [ERR_SOURCES-1:0]                 err_new;
  mem_addr_t [ERR_SOURCES-1:0]                 err_new_addr;
  err_code_t [ERR_SOURCES-1:0]                 err_new_code;
  logic      [ERR_SOURCES-1:0]                 err_pick;
  mcc_err_t                                    err_q;
  logic      [    CLASSES-1:0]                 below_low_q;

  // LISTS
  for (genvar list = 0; list < CLASSES; list++) begin : g_list
    assign count_wr[list] = fl_regs.count_wr_valid && fl_regs.count_wr_class == class_t'(list);
    assign setup_wr[list] = fl_regs.setup_wr[list] || count_wr[list];

    coo_mcc_al_list u_list (
        .clk           (clk),
        .rst_n         (rst_n),
        .enable        (cfg.enable || ctl.pool_waiting),
        .flushing      (flushing_q),
        .base          (fl_regs.cfg[list].base),
        .cap           (fl_regs.cfg[list].cap),
        .setup_wr      (setup_wr[list]),
        .count_wr      (count_wr[list]),
        .count_wr_value(fl_regs.count_wr_value),
        .take          (take[list]),
        .top           (top[list]),
        .put           (put[list]),
        .put_block     (put_block[list]),
        .can_take      (can_take[list]),
        .can_put       (can_put[list]),
        .cached        (cached[list]),
        .mem_count     (mem_count[list]),
        .refilling     (refilling[list]),
        .empty         (empty[list]),
        .busy          (list_busy[list]),
        .in_flight     (in_flight[list]),
        .rd_valid      (rd_valid[list]),
        .rd_addr       (rd_addr[list]),
        .rd_sent       (rd_sent[list]),
        .r_valid       (r_valid[list]),
        .r_data        (dn.r_data),
        .r_resp        (dn.r_resp),
        .wr_valid      (wr_valid[list]),
        .wr_addr       (wr_addr[list]),
        .wr_data       (wr_data[list]),
        .wr_strb       (wr_strb[list]),
        .wr_sent       (wr_sent[list]),
        .b_valid       (b_valid[list]),
        .b_resp        (dn.b_resp),
        .err_valid     (list_err[list]),
        .err_addr      (list_err_addr[list])
    );
  end

  // DOWNSTREAM PORT
  coo_mcc_al_port u_port (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_valid(rd_valid),
      .rd_addr (rd_addr),
      .rd_sent (rd_sent),
      .r_valid (r_valid),
      .wr_valid(wr_valid),
      .wr_addr (wr_addr),
      .wr_data (wr_data),
      .wr_strb (wr_strb),
      .wr_sent (wr_sent),
      .b_valid (b_valid),
      .dn      (dn)
  );

  // POP
  // The pop waits for the smallest list that holds a block, also in a cycle in which that list is busy.
  always_comb begin
    pop_found = 1'b0;
    pop_from  = pool.pop_class;
    for (int list = CLASSES - 1; list >= 0; list--) begin
      if (class_t'(list) >= pool.pop_class && cached[list] != '0) begin
        pop_found = 1'b1;
        pop_from  = class_t'(list);
      end
    end
  end

  assign pop_take = pool.pop_valid && !pop_ack_q && pop_found && can_take[pop_from];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_ack_q <= 1'b0;
    end else begin
      pop_ack_q <= pop_take;
    end
  end

  always_ff @(posedge clk) begin
    if (pop_take) begin
      pop_block_q <= top[pop_from];
      pop_class_q <= pop_from;
    end
  end

  assign pool.pop_ack = pop_ack_q;
  assign pool.pop_block = pop_block_q;
  assign pool.pop_got_class = pop_class_q;

  // CAP LEVEL
  // The cap test of engine pushes is registered to keep the count sum off the push handshake. The
  // flag is trusted only when nothing moved the list's counts or cap in the cycle before, and a push
  // waits one cycle otherwise, so it always sees the current FL_COUNT + FL_CACHED.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_cap_q <= '0;
      level_moved_q <= '1;
      in_flight_q <= '0;
    end else begin
      for (int list = 0; list < CLASSES; list++) begin
        at_cap_q[list] <= 33'(cached[list]) + 33'(mem_count[list]) >= 33'(fl_regs.cfg[list].cap);
        level_moved_q[list] <= put[list] || take[list] || setup_wr[list];
      end
      in_flight_q <= in_flight;
    end
  end

  // A transfer keeps the sum as it starts, but a failed one takes its words away as it ends.
  assign at_cap_fresh = ~level_moved_q & ~(in_flight_q & ~in_flight);

  // ENGINE PUSH
  // An old block pushed onto a list that already holds FL_CAP numbers is dropped and logged.
  assign engine_drop = pool.push_valid && at_cap_fresh[pool.push_class] && at_cap_q[pool.push_class];
  assign engine_put = pool.push_valid && at_cap_fresh[pool.push_class] && !at_cap_q[pool.push_class]
      && can_put[pool.push_class] && !take[pool.push_class];
  assign pool.push_ready = engine_put || engine_drop;

  // SOFTWARE PUSH
  assign sw_wait = fl_regs.push_valid && !sw_ready_q;
  assign sw_bad_value = fl_regs.push_value[31];
  assign sw_misaligned = (fl_regs.push_value[CLASS_W:0] & ((3'd1 << fl_regs.push_class) - 3'd1)) != '0;
  assign sw_total = 33'(cached[fl_regs.push_class]) + 33'(mem_count[fl_regs.push_class]);
  assign sw_at_cap = sw_total >= 33'(fl_regs.cfg[fl_regs.push_class].cap);
  assign sw_refuse = sw_wait && (sw_bad_value || sw_misaligned || sw_at_cap);
  assign sw_put = sw_wait && !sw_refuse && can_put[fl_regs.push_class] && !take[fl_regs.push_class]
      && !(engine_put && pool.push_class == fl_regs.push_class);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sw_ready_q <= 1'b0;
      sw_ok_q <= 1'b0;
    end else begin
      sw_ready_q <= sw_refuse || sw_put;
      sw_ok_q <= sw_put;
    end
  end

  assign fl_regs.push_ready = sw_ready_q;
  assign fl_regs.push_ok = sw_ok_q;

  // CACHE PORTS
  for (genvar list = 0; list < CLASSES; list++) begin : g_take
    assign take[list] = pop_take && pop_from == class_t'(list);
  end

  always_comb begin
    for (int list = 0; list < CLASSES; list++) begin
      put[list] = 1'b0;
      put_block[list] = pool.push_block;
      if (engine_put && pool.push_class == class_t'(list)) begin
        put[list] = 1'b1;
      end else if (sw_put && fl_regs.push_class == class_t'(list)) begin
        put[list] = 1'b1;
        put_block[list] = fl_regs.push_value[BLOCK_W-1:0];
      end
    end
  end

  // FLUSH
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushing_q <= 1'b0;
    end else if (ctl.fl_flush) begin
      flushing_q <= 1'b1;
    end else if (flushing_q && list_busy == '0) begin
      flushing_q <= 1'b0;
    end
  end

  assign ctl.fl_busy = flushing_q;

  // LEVELS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      below_low_q <= '0;
    end else begin
      for (int list = 0; list < CLASSES; list++) begin
        below_low_q[list] <= 33'(cached[list]) + 33'(mem_count[list]) < 33'(fl_regs.low_water[list]);
      end
    end
  end

  always_comb begin
    for (int list = 0; list < CLASSES; list++) begin
      fl_regs.mem_count[list] = mem_count[list];
      fl_regs.cached_count[list] = cached[list];
      pool.avail[list] = cached[list] != '0;
      pool.empty[list] = empty[list];
    end
  end

  assign fl_regs.below_low = below_low_q;
  assign fl_regs.xfer_busy = in_flight;
  assign pool.refilling = |refilling;

  // ERROR QUEUE
  // Each source holds one error until the event port takes it, so errors of one cycle are all reported.
  always_comb begin
    for (int source = 0; source < CLASSES; source++) begin
      err_new[source] = list_err[source];
      err_new_addr[source] = list_err_addr[source];
      err_new_code[source] = ERR_FREE_LIST;
    end
    err_new[ERR_PUSH] = sw_refuse;
    err_new_code[ERR_PUSH] = ERR_PUSH_REFUSED;
    err_new_addr[ERR_PUSH] = MEM_ADDR_W'(fl_regs.push_value);
    err_new[ERR_DROP] = engine_drop;
    err_new_code[ERR_DROP] = ERR_PUSH_REFUSED;
    err_new_addr[ERR_DROP] = MEM_ADDR_W'(pool.push_block);
    err_pick = '0;
    for (int source = ERR_SOURCES - 1; source >= 0; source--) begin
      if (err_pend_q[source]) begin
        err_pick = '0;
        err_pick[source] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_pend_q  <= '0;
      err_q.valid <= 1'b0;
    end else begin
      err_pend_q  <= (err_pend_q & ~err_pick) | err_new;
      err_q.valid <= |err_pick;
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < ERR_SOURCES; source++) begin
      if (err_new[source]) begin
        err_addr_q[source] <= err_new_addr[source];
        err_code_q[source] <= err_new_code[source];
      end
      if (err_pick[source]) begin
        err_q.addr <= err_addr_q[source];
        err_q.code <= err_code_q[source];
      end
    end
  end

  assign event_out.err   = err_q;
  assign event_out.count = '0;

endmodule
