// Bank use, background arbitration and read return timing of the data array controller.
module coo_data_ctrl_chk
  import coo_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             fg_valid,
    input logic                                             fg_write,
    input logic                                             fg_pass,
    input line_t                                            fg_data,
    input set_idx_t                                         fg_set,
    input logic      [SEG_IDX_W-1:0]                        fg_start,
    input logic      [   SIZE_W-1:0]                        fg_size,
    input data_dst_t                                        fg_dst,
    input logic      [ TAG_ID_W-1:0]                        fg_dst_idx,
    input logic                                             fg_stall,
    input logic      [    BANKS-1:0]                        next_fg_use,
    input logic      [    BANKS-1:0]                        next_fg_en,
    input logic                                             next_fg_write,
    input logic      [    BANKS-1:0][$clog2(SUBARRAYS)-1:0] next_fg_sub,
    input logic      [    BANKS-1:0][ $clog2(SUB_ROWS)-1:0] next_fg_addr,
    input logic      [    BANKS-1:0][         SEG_BITS-1:0] next_fg_wdata,
    input logic      [    BANKS-1:0]                        bg_valid,
    input logic      [    BANKS-1:0]                        bg_write,
    input logic      [    BANKS-1:0]                        bg_force,
    input set_idx_t                                         bg_set,
    input logic      [    BANKS-1:0][                  3:0] bg_row,
    input logic      [    BANKS-1:0]                        bg_grant,
    input logic      [    BANKS-1:0]                        bg_next_valid,
    input logic      [    BANKS-1:0]                        bg_next_write,
    input logic      [    BANKS-1:0]                        bg_next_force,
    input logic      [    BANKS-1:0][                  3:0] bg_next_row,
    input logic      [    BANKS-1:0]                        bg_rvalid,
    input logic                                             ret_valid,
    input rd_ret_t                                          ret
);

  localparam int unsigned SubW = $clog2(SUBARRAYS);
  localparam int unsigned RowAddrW = $clog2(SUB_ROWS);
  localparam int unsigned ReadLatency = 2;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [BANKS-1:0] expect_use;
  logic [BANKS-1:0][SubW-1:0] expect_sub;
  logic [BANKS-1:0][RowAddrW-1:0] expect_addr;
  logic [BANKS-1:0][SEG_BITS-1:0] expect_wdata;
  logic [BANKS-1:0] use_q;  // decode registered for this cycle
  logic [BANKS-1:0] en_q;
  logic write_q;
  logic [BANKS-1:0][SubW-1:0] sub_q;
  logic [BANKS-1:0][RowAddrW-1:0] addr_q;
  logic [BANKS-1:0][SEG_BITS-1:0] wdata_q;
  logic [BANKS-1:0][SubW-1:0] bg_sub;
  logic [BANKS-1:0] conflict;
  logic fg_read;

  // DECODE OF THIS CYCLE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      use_q <= '0;
      en_q  <= '0;
    end else begin
      use_q <= next_fg_use;
      en_q  <= next_fg_en;
    end
    write_q <= next_fg_write;
    sub_q   <= next_fg_sub;
    addr_q  <= next_fg_addr;
    wdata_q <= next_fg_wdata;
  end

  // EXPECTED MAPPING
  always_comb begin
    expect_use   = '0;
    expect_sub   = '0;
    expect_addr  = '0;
    expect_wdata = '0;
    for (int k = 0; k < RAW_SEGS; k++) begin
      int segment;
      int bank;
      segment = int'(fg_start) + k;
      bank = segment % BANKS;
      if (fg_valid && !fg_pass && k < int'(fg_size)) begin
        expect_use[bank] = 1'b1;
        expect_sub[bank] = SubW'((int'(fg_set) + segment / BANKS) % SUBARRAYS);
        expect_addr[bank] = RowAddrW'((int'(fg_set) / SUBARRAYS) * (SEGS / BANKS) + segment / BANKS);
        expect_wdata[bank] = fg_data[k*SEG_BITS+:SEG_BITS];
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      bg_sub[bank]   = SubW'((int'(bg_set) + int'(bg_row[bank])) % SUBARRAYS);
      conflict[bank] = use_q[bank] && bg_valid[bank] && sub_q[bank] == bg_sub[bank];
    end
  end

  assign fg_read = fg_valid && (!fg_write || fg_pass) && !fg_stall;

  // FOREGROUND REQUEST
  a_fg_size :
  assert property (fg_valid |-> fg_size <= SIZE_RAW)
  else $error("foreground size %0d above raw", fg_size);

  a_fg_no_wrap :
  assert property (fg_valid |-> int'(fg_start) + int'(fg_size) <= SEGS)
  else $error("foreground run at %0d of %0d wraps", fg_start, fg_size);

  // BANKS
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    a_fg_decode :
    assert property (expect_use[bank] |-> use_q[bank] && sub_q[bank] == expect_sub[bank]
        && addr_q[bank] == expect_addr[bank] && write_q == fg_write)
    else
      $error(
          "bank %0d foreground sub-array %0d row %0d, expected %0d row %0d",
          bank,
          sub_q[bank],
          addr_q[bank],
          expect_sub[bank],
          expect_addr[bank]
      );

    a_fg_wdata :
    assert property (expect_use[bank] && fg_write |-> wdata_q[bank] == expect_wdata[bank])
    else $error("bank %0d foreground write data differ from the request", bank);

    // A victim read may be decoded and then find no write-back entry free.
    a_fg_unused_read :
    assert property (use_q[bank] && !expect_use[bank] |-> !fg_valid && !write_q)
    else $error("bank %0d decoded for an access that did not come", bank);

    a_fg_enable :
    assert property (en_q[bank] == (use_q[bank] && !fg_stall))
    else $error("bank %0d foreground enable wrong", bank);

    a_one_access :
    assert property (en_q[bank] && bg_grant[bank] |-> sub_q[bank] != bg_sub[bank])
    else $error("bank %0d sub-array %0d taken by both ports", bank, bg_sub[bank]);

    a_bg_ahead :
    assert property (bg_valid[bank] == $past(bg_next_valid[bank]))
    else $error("bank %0d background request differs from the one announced", bank);

    a_bg_ahead_fields :
    assert property (bg_valid[bank] |-> bg_row[bank] == $past(
        bg_next_row[bank]
    ) && bg_write[bank] == $past(
        bg_next_write[bank]
    ) && bg_force[bank] == $past(
        bg_next_force[bank]
    ) && $stable(
        bg_set
    ))
    else $error("bank %0d background row or set differs from the one announced", bank);

    a_grant_needs_valid :
    assert property (bg_grant[bank] |-> bg_valid[bank])
    else $error("bank %0d background grant without request", bank);

    a_grant_free :
    assert property (bg_valid[bank] && !conflict[bank] |-> bg_grant[bank])
    else $error("bank %0d background refused without a conflict", bank);

    a_grant_forced :
    assert property (bg_grant[bank] && conflict[bank] |-> bg_force[bank] && fg_stall)
    else $error("bank %0d background granted over the foreground without force", bank);

    a_bg_rvalid :
    assert property (bg_rvalid[bank] == $past(bg_grant[bank] && !bg_write[bank], ReadLatency))
    else $error("bank %0d background read valid out of step with its grant", bank);
  end

  a_stall_cause :
  assert property (fg_stall == |(conflict & bg_force))
  else $error("foreground stall without a forced conflict, or missing");

  // READ RETURN
  a_ret_latency :
  assert property (fg_read |-> ##ReadLatency ret_valid)
  else $error("foreground read without a return two cycles later");

  a_ret_spurious :
  assert property (ret_valid |-> $past(fg_read, ReadLatency))
  else $error("read return without a foreground read two cycles earlier");

  a_ret_fields :
  assert property (ret_valid |-> ret.size == $past(
      fg_size, ReadLatency
  ) && ret.dst == $past(
      fg_dst, ReadLatency
  ) && ret.dst_idx == $past(
      fg_dst_idx, ReadLatency
  ))
  else $error("read return fields differ from the request");

  a_ret_zero_tail :
  assert property (ret_valid |-> (ret.data >> (int'(ret.size) * SEG_BITS)) == '0)
  else $error("read return has data past size %0d", ret.size);

  // PASS-THROUGH
  a_pass_data :
  assert property (fg_pass && !fg_stall |-> ##ReadLatency ret_valid && ret.data == ($past(
      fg_data, ReadLatency
  ) & ~({LINE_W{1'b1}} << (int'(ret.size) * SEG_BITS))))
  else $error("pass-through return differs from the request data");

endmodule

bind coo_data_ctrl coo_data_ctrl_chk u_data_ctrl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fg_valid     (fg.valid),
    .fg_write     (fg.req.write),
    .fg_pass      (fg_pass),
    .fg_data      (fg.req.data),
    .fg_set       (fg.req.set),
    .fg_start     (fg.req.start),
    .fg_size      (fg.req.size),
    .fg_dst       (fg.req.dst),
    .fg_dst_idx   (fg.req.dst_idx),
    .fg_stall     (fg.stall),
    .next_fg_use  (fg_use),
    .next_fg_en   (fg_en),
    .next_fg_write(fg.next_req.write),
    .next_fg_sub  (fg_sub),
    .next_fg_addr (fg_addr),
    .next_fg_wdata(fg_wdata),
    .bg_valid     (bg.valid),
    .bg_write     (bg.write),
    .bg_force     (bg.force_grant),
    .bg_set       (bg.set),
    .bg_row       (bg.row),
    .bg_grant     (bg.grant),
    .bg_next_valid(bg.next_valid),
    .bg_next_write(bg.next_write),
    .bg_next_force(bg.next_force_grant),
    .bg_next_row  (bg.next_row),
    .bg_rvalid    (bg.rvalid),
    .ret_valid    (rd_ret.valid),
    .ret          (rd_ret.ret)
);
