// Handshake, ordering, occupancy and lookup checks of the compression controller's front end.
module coo_mcc_frontend_chk
  import coo_pkg::*;
  import coo_mcc_pkg::*;
  import coo_mcc_fe_pkg::*;
#(
    parameter int unsigned RESULT_LIMIT = 64  // cycles from a lookup to its result
) (
    input logic clk,
    input logic rst_n,

    // AXI4 slave
    input logic [    S_ID_W-1:0] s_axi_awid,
    input logic                  s_axi_awvalid,
    input logic                  s_axi_awready,
    input logic                  s_axi_wready,
    input logic [    S_ID_W-1:0] s_axi_bid,
    input logic [           1:0] s_axi_bresp,
    input logic                  s_axi_bvalid,
    input logic                  s_axi_bready,
    input logic [    S_ID_W-1:0] s_axi_arid,
    input logic                  s_axi_arvalid,
    input logic                  s_axi_arready,
    input logic [    S_ID_W-1:0] s_axi_rid,
    input logic [AXI_DATA_W-1:0] s_axi_rdata,
    input logic [           1:0] s_axi_rresp,
    input logic                  s_axi_rlast,
    input logic                  s_axi_rvalid,
    input logic                  s_axi_rready,

    // Pipeline side
    input logic                       lookup_valid,
    input logic                       lookup_ready,
    input mcc_lookup_t                lookup_op,
    input logic                       result_valid,
    input req_idx_t                   result_tag,
    input logic                       rd_err_valid,
    input req_idx_t                   rd_err_tag,
    input logic                       wr_done_valid,
    input req_idx_t                   wr_done_tag,
    input logic                       rp_done_valid,
    input req_idx_t                   rp_done_tag,
    input logic                       byp_valid,
    input logic        [TAG_ID_W-1:0] byp_idx,
    input logic                       full_valid,
    input logic        [TAG_ID_W-1:0] full_idx,

    // Command drain
    input logic fe_idle,

    // Internal state
    input fe_state_t  [REQ_ENTRIES-1:0]      state,
    input logic       [REQ_ENTRIES-1:0]      valid,
    input logic       [REQ_ENTRIES-1:0]      is_write,
    input line_addr_t [REQ_ENTRIES-1:0]      line,
    input logic       [REQ_ENTRIES-1:0]      ar_slot,
    input logic       [REQ_ENTRIES-1:0]      aw_slot,
    input logic       [REQ_ENTRIES-1:0][7:0] len,
    input req_idx_t                          r_out_tag,
    input req_idx_t                          b_out_tag,
    input logic       [    REQ_IDX_W:0]      w_queue_count
);

  localparam int unsigned Entries = REQ_ENTRIES;
  localparam int unsigned SeqW = 16;
  localparam int unsigned HeldW = REQ_IDX_W + 2;

  logic ar_take;
  logic aw_take;
  logic r_take;
  logic r_end;
  logic b_take;

  assign ar_take = s_axi_arvalid && s_axi_arready;
  assign aw_take = s_axi_awvalid && s_axi_awready;
  assign r_take  = s_axi_rvalid && s_axi_rready;
  assign r_end   = r_take && s_axi_rlast;
  assign b_take  = s_axi_bvalid && s_axi_bready;

  // HANDSHAKE STABILITY
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid
      && $stable(
      {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
      {s_axi_bid, s_axi_bresp}
  ));

  a_lookup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && !lookup_ready |=> lookup_valid && $stable(
      lookup_op
  ));

  a_ready_low_in_reset :
  assert property (@(posedge clk)
      !rst_n |=> !s_axi_arready && !s_axi_awready && !s_axi_wready && !s_axi_rvalid
      && !s_axi_bvalid && !lookup_valid);

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_wready |-> w_queue_count != '0);

  a_idle_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_idle |-> !(|valid) && !s_axi_arready && !s_axi_awready);

  // REQUEST LIMIT
  // The checker counts requests from their address handshake to their last R beat or B.
  logic [HeldW-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + HeldW'(ar_take) + HeldW'(aw_take) - HeldW'(r_end) - HeldW'(b_take);
    end
  end

  a_request_limit :
  assert property (@(posedge clk) disable iff (!rst_n) held <= HeldW'(Entries));

  a_held_matches_table :
  assert property (@(posedge clk) disable iff (!rst_n) held == HeldW'($countones(valid)));

  // PER-ID ORDER
  // Every request gets a sequence number at its handshake. A burst or B may only start while no
  // older request of the same ID and direction is still unanswered.
  logic [   SeqW-1:0]             seq_count;
  logic [Entries-1:0][  SeqW-1:0] seq;
  logic [Entries-1:0]             live_read;
  logic [Entries-1:0]             live_write;
  logic [Entries-1:0][S_ID_W-1:0] live_id;
  logic                           r_mid;  // a burst has sent some beats
  logic [        7:0]             r_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_count  <= '0;
      live_read  <= '0;
      live_write <= '0;
      r_mid      <= 1'b0;
      r_beat     <= '0;
    end else begin
      seq_count <= seq_count + SeqW'(ar_take) + SeqW'(aw_take);
      for (int i = 0; i < Entries; i++) begin
        if (ar_take && ar_slot[i]) begin
          live_read[i] <= 1'b1;
          seq[i]       <= seq_count;
          live_id[i]   <= s_axi_arid;
        end
        if (aw_take && aw_slot[i]) begin
          live_write[i] <= 1'b1;
          seq[i]        <= seq_count + SeqW'(ar_take);
          live_id[i]    <= s_axi_awid;
        end
        if (r_end && r_out_tag == REQ_IDX_W'(i)) begin
          live_read[i] <= 1'b0;
        end
        if (b_take && b_out_tag == REQ_IDX_W'(i)) begin
          live_write[i] <= 1'b0;
        end
      end
      if (r_take) begin
        r_mid  <= !s_axi_rlast;
        r_beat <= s_axi_rlast ? '0 : r_beat + 1'b1;
      end
    end
  end

  logic r_order_ok;
  logic b_order_ok;

  // At most 32 requests are live, so the wrapped difference of two numbers gives their order.
  function automatic logic older(logic [SeqW-1:0] first, logic [SeqW-1:0] second);
    logic [SeqW-1:0] difference;
    difference = first - second;
    return difference[SeqW-1];
  endfunction

  always_comb begin
    r_order_ok = 1'b1;
    b_order_ok = 1'b1;
    for (int j = 0; j < Entries; j++) begin
      if (live_read[j] && live_id[j] == s_axi_rid && older(seq[j], seq[r_out_tag])) begin
        r_order_ok = 1'b0;
      end
      if (live_write[j] && live_id[j] == s_axi_bid && older(seq[j], seq[b_out_tag])) begin
        b_order_ok = 1'b0;
      end
    end
  end

  a_r_owner_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> live_read[r_out_tag] && live_id[r_out_tag] == s_axi_rid);

  a_b_owner_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_bvalid |-> live_write[b_out_tag] && live_id[b_out_tag] == s_axi_bid);

  a_r_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_rvalid && !r_mid |-> r_order_ok);

  a_b_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> b_order_ok);

  a_r_burst_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axi_rvalid |-> s_axi_rlast == (r_beat == len[r_out_tag]));

  // LOOKUPS AND RESULTS
  logic [Entries-1:0]      outstanding;
  logic [Entries-1:0][6:0] wait_cycles;
  logic                    lookup_take;

  assign lookup_take = lookup_valid && lookup_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      wait_cycles <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (lookup_take && lookup_op.tag == REQ_IDX_W'(i)) begin
          outstanding[i] <= 1'b1;
          wait_cycles[i] <= '0;
        end else if (result_valid && result_tag == REQ_IDX_W'(i)) begin
          outstanding[i] <= 1'b0;
        end else if (outstanding[i] && wait_cycles[i] != '1) begin
          wait_cycles[i] <= wait_cycles[i] + 1'b1;
        end
      end
    end
  end

  a_one_lookup_per_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_take |-> !outstanding[lookup_op.tag] && state[lookup_op.tag] == ST_LOOKUP);

  a_result_for_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_valid |-> outstanding[result_tag] && state[result_tag] == ST_LOOKUP);

  for (genvar i = 0; i < Entries; i++) begin : gen_result_limit
    a_result_in_time :
    assert property (@(posedge clk) disable iff (!rst_n)
        outstanding[i] |-> wait_cycles[i] < 7'(RESULT_LIMIT));
  end

  // LINE HAZARDS AT THE PIPELINE
  // A read lookup finds no write of its line at the pipeline or the data path, and a write lookup
  // finds no other request of its line there.
  logic [Entries-1:0] line_busy;
  logic               lookup_clear;

  always_comb begin
    lookup_clear = 1'b1;
    for (int j = 0; j < Entries; j++) begin
      line_busy[j] = line[j] == line[lookup_op.tag] && REQ_IDX_W'(j) != lookup_op.tag
          && state[j] inside {ST_LOOKUP, ST_DATA};
      if (line_busy[j] && (is_write[j] || lookup_op.kind != MOP_READ)) begin
        lookup_clear = 1'b0;
      end
    end
  end

  a_lookup_line_clear :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_take |-> lookup_clear);

  // COMPLETIONS
  a_rd_err_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_err_valid |-> state[rd_err_tag] == ST_DATA);

  a_wr_done_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_done_valid |-> state[wr_done_tag] == ST_DATA);

  a_rp_done_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      rp_done_valid |-> state[rp_done_tag] == ST_DATA);

  a_line_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!byp_valid || !byp_idx[TAG_ID_W-1]) && (!full_valid || !full_idx[TAG_ID_W-1]));

  a_byp_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      byp_valid |-> state[REQ_IDX_W'(byp_idx)] == ST_DATA);

  a_full_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      full_valid |-> state[REQ_IDX_W'(full_idx)] == ST_DATA);

endmodule

bind coo_mcc_frontend coo_mcc_frontend_chk u_frontend_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axi_awid(s_axi_awid),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_wready(s_axi_wready),
    .s_axi_bid(s_axi_bid),
    .s_axi_bresp(s_axi_bresp),
    .s_axi_bvalid(s_axi_bvalid),
    .s_axi_bready(s_axi_bready),
    .s_axi_arid(s_axi_arid),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_rid(s_axi_rid),
    .s_axi_rdata(s_axi_rdata),
    .s_axi_rresp(s_axi_rresp),
    .s_axi_rlast(s_axi_rlast),
    .s_axi_rvalid(s_axi_rvalid),
    .s_axi_rready(s_axi_rready),
    .lookup_valid(lookup.valid),
    .lookup_ready(lookup.ready),
    .lookup_op(lookup.op),
    .result_valid(result.valid),
    .result_tag(result.result.tag),
    .rd_err_valid(rd_err.valid),
    .rd_err_tag(rd_err.done.tag),
    .wr_done_valid(wr_done.valid),
    .wr_done_tag(wr_done.done.tag),
    .rp_done_valid(rp_done.valid),
    .rp_done_tag(rp_done.done.tag),
    .byp_valid(byp_line.valid && byp_line.line.dst == coo_pkg::DST_R),
    .byp_idx(byp_line.line.dst_idx),
    .full_valid(full_line.valid && full_line.line.dst inside {coo_pkg::DST_R, coo_pkg::DST_MERGE}),
    .full_idx(full_line.line.dst_idx),
    .fe_idle(ctl.fe_idle),
    .state(state),
    .valid(valid),
    .is_write(u_table.is_write),
    .line(line),
    .ar_slot(ar_slot),
    .aw_slot(aw_slot),
    .len(len),
    .r_out_tag(u_rret.out_tag),
    .b_out_tag(u_bret.out_tag),
    .w_queue_count(w_queue_count)
);
