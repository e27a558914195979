// R return slots drained in reservation order.
module coo_fe_rret
  import coo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Reservation and fill
    output logic                                             avail,
    output logic                [R_SLOT_W-1:0]               tail,
    input  logic                                             alloc,
    input  logic                                             alloc_fill,
    input  logic                                             alloc_zero,
    input  logic                [  S_ID_W-1:0]               alloc_id,
    input  logic                [         7:0]               alloc_len,
    input  logic                                             alloc_half,
    input  logic                [         1:0]               alloc_resp,
    input  line_t                                            alloc_data,
    input  logic                [         1:0]               void_valid,
    input  logic                [         1:0][R_SLOT_W-1:0] void_idx,
           coo_line_out_if.sink                              byp_line,
           coo_line_out_if.sink                              full_line,

    // R channel
    output logic [    S_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready
);

  // SLOT STORAGE
  logic  [ R_SLOTS-1:0]             used;
  logic  [ R_SLOTS-1:0]             filled;
  logic  [ R_SLOTS-1:0]             voided;
  logic  [ R_SLOTS-1:0]             zero;
  logic  [ R_SLOTS-1:0][S_ID_W-1:0] id;
  logic  [ R_SLOTS-1:0][       7:0] len;
  logic  [ R_SLOTS-1:0]             half;
  logic  [ R_SLOTS-1:0][       1:0] resp;
  line_t [ R_SLOTS-1:0]             data;

  logic                             last_free;  // one slot left
  logic  [R_SLOT_W-1:0]             head;
  logic                             head_filled;
  logic  [         7:0]             beat;
  logic                             head_skip;
  logic                             beat_take;
  logic                             pop;
  logic  [ R_SLOTS-1:0]             byp_hit;
  logic  [ R_SLOTS-1:0]             full_hit;

  // The free flag is formed from the used flags, which keeps a slot count and its adder off the
  // late alloc.
  assign last_free = $countones(~used) == 1;

  // DRAIN
  assign head_filled = used[head] && filled[head] && !voided[head];
  assign head_skip = used[head] && voided[head];
  assign beat_take = s_axi_rvalid && s_axi_rready;
  assign pop = head_skip || (beat_take && s_axi_rlast);

  assign s_axi_rvalid = head_filled;
  assign s_axi_rid = id[head];
  assign s_axi_rresp = resp[head];
  assign s_axi_rlast = beat == len[head];
  assign s_axi_rdata  = zero[head] ? '0
      : (half[head] ^ beat[0]) ? data[head][LINE_W-1:AXI_DATA_W] : data[head][AXI_DATA_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      avail <= 1'b1;
      beat  <= '0;
    end else begin
      if (alloc) begin
        tail <= tail + 1'b1;
      end
      if (pop) begin
        head <= head + 1'b1;
        beat <= '0;
      end else if (beat_take) begin
        beat <= beat + 1'b1;
      end
      // The free flag is registered because issue selection and the answer handshake read it
      // first thing. Its next values are formed ahead, so the late alloc only picks one.
      if (alloc && !pop) begin
        avail <= !last_free;
      end else if (!alloc && pop) begin
        avail <= 1'b1;
      end
    end
  end

  // SLOT UPDATE
  for (genvar s = 0; s < R_SLOTS; s++) begin : gen_hit
    assign byp_hit[s] = byp_line.valid && byp_line.line.dst == DST_R
        && R_SLOT_W'(byp_line.line.dst_idx) == R_SLOT_W'(s);
    assign full_hit[s] = full_line.valid && full_line.line.dst == DST_R
        && R_SLOT_W'(full_line.line.dst_idx) == R_SLOT_W'(s);
  end

  // The free slot at the tail is loaded every cycle, whether or not it is allocated, and only
  // used waits for alloc. This keeps the issue selection behind alloc off the wide slot fields.
  // A free slot is never read, and no return, void or pop can name it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used   <= '0;
      filled <= '0;
      voided <= '0;
      zero   <= '0;
    end else begin
      for (int s = 0; s < R_SLOTS; s++) begin
        if (avail && tail == R_SLOT_W'(s)) begin
          used[s]   <= alloc;
          filled[s] <= alloc_fill;
          voided[s] <= 1'b0;
          zero[s]   <= alloc_zero;
        end else begin
          if (pop && head == R_SLOT_W'(s)) begin
            used[s] <= 1'b0;
          end
          if (byp_hit[s] || full_hit[s]) begin
            filled[s] <= 1'b1;
          end
          if ((void_valid[0] && void_idx[0] == R_SLOT_W'(s))
              || (void_valid[1] && void_idx[1] == R_SLOT_W'(s))) begin
            voided[s] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < R_SLOTS; s++) begin
      if (avail && tail == R_SLOT_W'(s)) begin
        id[s]   <= alloc_id;
        len[s]  <= alloc_len;
        half[s] <= alloc_half;
        resp[s] <= alloc_resp;
      end
    end
  end

  // Only an MSHR answer brings data at allocation, and an answer always takes a slot, so the
  // data load skips the issue selection behind alloc. A free slot has no read return pending.
  always_ff @(posedge clk) begin
    for (int s = 0; s < R_SLOTS; s++) begin
      if (alloc_fill && !alloc_zero && tail == R_SLOT_W'(s)) begin
        data[s] <= alloc_data;
      end else if (byp_hit[s]) begin
        data[s] <= byp_line.line.data;
      end else if (full_hit[s]) begin
        data[s] <= full_line.line.data;
      end
    end
  end

endmodule
