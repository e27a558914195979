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
  logic  [         7:0]             beat;  // next beat of the head slot to load
  logic                             head_live;
  logic                             head_skip;
  logic                             pop;
  logic  [ R_SLOTS-1:0]             byp_hit;
  logic  [ R_SLOTS-1:0]             full_hit;

  // The free flag is formed from the used flags, which keeps a slot count and its adder off the
  // late alloc.
  assign last_free = $countones(~used) == 1;

  // NEXT BEAT
  logic        next_stored;
  logic        next_byp;
  logic        next_full;
  logic        next_alloc;
  logic        next_valid;
  logic        next_zero;
  logic        next_half;
  logic  [7:0] next_len;
  line_t       next_line;
  logic        out_open;
  logic        load;
  logic        load_last;
  logic        pass;

  assign head_live = used[head] && !voided[head];
  assign head_skip = used[head] && voided[head];

  // An empty ring has its head at the tail, so an answer allocated there goes out at once.
  assign next_stored = head_live && filled[head];
  assign next_byp = head_live && byp_hit[head];
  assign next_full = head_live && full_hit[head];
  assign next_alloc = !used[head] && alloc_fill;
  assign next_valid = next_stored || next_byp || next_full || next_alloc;

  assign next_zero = used[head] ? zero[head] : alloc_zero;
  assign next_half = used[head] ? half[head] : alloc_half;
  assign next_len = used[head] ? len[head] : alloc_len;

  always_comb begin
    if (next_stored) begin
      next_line = data[head];
    end else if (next_byp) begin
      next_line = byp_line.line.data;
    end else if (next_full) begin
      next_line = full_line.line.data;
    end else begin
      next_line = alloc_data;
    end
  end

  // DRAIN
  assign out_open = !s_axi_rvalid || s_axi_rready;
  assign load = out_open && next_valid;
  assign load_last = beat == next_len;
  assign pop = head_skip || (load && load_last);
  assign pass = load && next_alloc && load_last;

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axi_rvalid <= 1'b0;
    end else if (out_open) begin
      s_axi_rvalid <= next_valid;
    end
  end

  // The payload loads whenever the register is open, which keeps the late fill and answer terms
  // off its enable. It is only read while RVALID is set.
  always_ff @(posedge clk) begin
    if (out_open) begin
      s_axi_rid <= used[head] ? id[head] : alloc_id;
      s_axi_rresp <= used[head] ? resp[head] : alloc_resp;
      s_axi_rlast <= load_last;
      s_axi_rdata <= next_zero ? '0
          : (next_half ^ beat[0]) ? next_line[LINE_W-1:AXI_DATA_W] : next_line[AXI_DATA_W-1:0];
    end
  end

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
      end else if (load) begin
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
  // No return or void can name a free slot. A single-beat answer that goes straight out to the
  // output register (pass) leaves its slot free.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used   <= '0;
      filled <= '0;
      voided <= '0;
      zero   <= '0;
    end else begin
      for (int s = 0; s < R_SLOTS; s++) begin
        if (avail && tail == R_SLOT_W'(s)) begin
          used[s]   <= alloc && !pass;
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
