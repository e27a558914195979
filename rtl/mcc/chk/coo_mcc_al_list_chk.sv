// Free-list cache bookkeeping: every block number that enters the cache leaves it exactly once.
module coo_mcc_al_list_chk
  import coo_pkg::AXI_DATA_W;
  import coo_pkg::AXI_STRB_W;
  import coo_mcc_pkg::*;
#(
    parameter  int unsigned ENTRIES    = FL_CACHE_ENTRIES,
    parameter  int unsigned BEAT_WORDS = FL_BEAT_WORDS,
    localparam int unsigned COUNT_W    = $clog2(ENTRIES) + 1,
    localparam int unsigned WORDS_W    = $clog2(BEAT_WORDS) + 1
) (
    input logic                    clk,
    input logic                    rst_n,
    input block_t                  watch,              // block number followed exactly
    input block_t [   ENTRIES-1:0] entry_q,
    input logic   [   COUNT_W-1:0] count_q,
    input logic                    take,
    input block_t                  top,
    input logic                    put,
    input block_t                  put_block,
    input logic                    installing,
    input logic                    beat_ok_q,
    input logic   [   WORDS_W-1:0] words_q,
    input logic   [AXI_DATA_W-1:0] beat_data_q,
    input logic                    spill_start,
    input logic   [AXI_DATA_W-1:0] spill_data,
    input logic   [AXI_STRB_W-1:0] spill_strb,
    input logic                    rd_valid,
    input logic                    wr_valid,
    input logic                    refill_reserved_ok,
    // memory stack
    input mem_addr_t               base,
    input logic                    count_wr,
    input logic   [          31:0] mem_count_q,
    input logic   [           2:0] xfer_q,
    input mem_addr_t               beat_addr_q,
    input logic   [AXI_STRB_W-1:0] beat_strb_q,
    input logic                    rd_sent,
    input logic                    r_valid,
    input logic   [AXI_DATA_W-1:0] r_data,
    input logic   [           1:0] r_resp,
    input logic                    wr_sent,
    input logic                    b_valid,
    input logic   [           1:0] b_resp
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned SUM_W = 64;
  localparam int unsigned WATCH_W = COUNT_W + 1;

  logic [WATCH_W-1:0] watch_held;
  logic [WATCH_W-1:0] watch_in;
  logic [WATCH_W-1:0] watch_out;
  logic [WATCH_W-1:0] watch_shadow_q;
  logic [  SUM_W-1:0] sum_held;
  logic [  SUM_W-1:0] square_held;
  logic [  SUM_W-1:0] sum_in;
  logic [  SUM_W-1:0] sum_out;
  logic [  SUM_W-1:0] square_in;
  logic [  SUM_W-1:0] square_out;
  logic [  SUM_W-1:0] sum_shadow_q;
  logic [  SUM_W-1:0] square_shadow_q;
  logic [  COUNT_W:0] count_shadow_q;
  logic [  COUNT_W:0] count_in;
  logic [  COUNT_W:0] count_out;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic [SUM_W-1:0] square(block_t value);
    return SUM_W'(value) * SUM_W'(value);
  endfunction

  // HELD NUMBERS
  always_comb begin
    watch_held = '0;
    sum_held = '0;
    square_held = '0;
    for (int index = 0; index < ENTRIES; index++) begin
      if (index < int'(count_q)) begin
        watch_held += WATCH_W'(entry_q[index] == watch);
        sum_held += SUM_W'(entry_q[index]);
        square_held += square(entry_q[index]);
      end
    end
  end

  // NUMBERS IN AND OUT THIS CYCLE
  always_comb begin
    watch_in = '0;
    watch_out = '0;
    sum_in = '0;
    sum_out = '0;
    square_in = '0;
    square_out = '0;
    count_in = '0;
    count_out = '0;
    if (installing && beat_ok_q) begin
      for (int word = 0; word < BEAT_WORDS; word++) begin
        if (word < int'(words_q)) begin
          watch_in += WATCH_W'(beat_data_q[word*WORD_W+:BLOCK_W] == watch);
          sum_in += SUM_W'(beat_data_q[word*WORD_W+:BLOCK_W]);
          square_in += square(beat_data_q[word*WORD_W+:BLOCK_W]);
          count_in += 1'b1;
        end
      end
    end
    if (put) begin
      watch_in += WATCH_W'(put_block == watch);
      sum_in += SUM_W'(put_block);
      square_in += square(put_block);
      count_in += 1'b1;
    end
    if (take) begin
      watch_out += WATCH_W'(top == watch);
      sum_out += SUM_W'(top);
      square_out += square(top);
      count_out += 1'b1;
    end
    if (spill_start) begin
      for (int word = 0; word < BEAT_WORDS; word++) begin
        if (spill_strb[word*4]) begin
          watch_out += WATCH_W'(spill_data[word*WORD_W+:BLOCK_W] == watch);
          sum_out += SUM_W'(spill_data[word*WORD_W+:BLOCK_W]);
          square_out += square(spill_data[word*WORD_W+:BLOCK_W]);
          count_out += 1'b1;
        end
      end
    end
  end

  // SHADOW OF THE CACHE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_shadow_q  <= '0;
      sum_shadow_q    <= '0;
      square_shadow_q <= '0;
      count_shadow_q  <= '0;
    end else begin
      watch_shadow_q  <= watch_shadow_q + watch_in - watch_out;
      sum_shadow_q    <= sum_shadow_q + sum_in - sum_out;
      square_shadow_q <= square_shadow_q + square_in - square_out;
      count_shadow_q  <= count_shadow_q + count_in - count_out;
    end
  end

  // NOTHING LOST, NOTHING DUPLICATED
  a_watch_kept :
  assert property (watch_held == watch_shadow_q)
  else $error("block %0d held %0d times, %0d expected", watch, watch_held, watch_shadow_q);

  a_count_kept :
  assert property ((COUNT_W + 1)'(count_q) == count_shadow_q)
  else $error("cache holds %0d numbers, %0d entered and not left", count_q, count_shadow_q);

  a_sum_kept :
  assert property (sum_held == sum_shadow_q && square_held == square_shadow_q)
  else $error("cache contents differ from the numbers that entered and left");

  // CACHE PORT RULES
  a_capacity :
  assert property (count_q <= COUNT_W'(ENTRIES))
  else $error("cache count %0d", count_q);

  a_one_port_op :
  assert property (!(take && put) && !((installing || spill_start) && (take || put)))
  else $error("two cache operations in one cycle");

  a_take_nonempty :
  assert property (take |-> count_q != '0)
  else $error("take from an empty cache");

  a_refill_room :
  assert property (installing && beat_ok_q |-> refill_reserved_ok)
  else $error("refill beat does not fit the cache");

  a_one_transfer :
  assert property (!(rd_valid && wr_valid))
  else $error("read and write of one list at once");

  // CACHE, TRANSFERS AND MEMORY STACK
  // The followed number is counted wherever the list keeps it, and must be found exactly once
  // from its push to its pop. A transfer that ends in error loses its numbers, as specified.
  // A number the stack already held when software set the count is taken on when a refill
  // brings it in, and a spill that meets a count write leaves its words out of the stack.
  localparam int unsigned OFFSET_W = $clog2(BEAT_WORDS);
  localparam logic [2:0] XFER_IDLE = 3'd0;
  localparam logic [2:0] XFER_READ = 3'd1;
  localparam logic [2:0] XFER_READ_WAIT = 3'd2;
  localparam logic [2:0] XFER_INSTALL = 3'd3;
  localparam logic [2:0] XFER_WRITE = 3'd4;
  localparam logic [2:0] XFER_WRITE_WAIT = 3'd5;

  logic                owned_q;
  logic                stored_q;
  logic [        31:0] stored_index_q;
  logic                read_out_q;
  logic                write_out_q;
  logic                count_set_q;  // software set the count during the transfer
  logic [        31:0] beat_first;
  logic [        31:0] live_words;
  logic [WATCH_W-1:0]  in_flight;
  logic [WATCH_W-1:0]  in_stack;
  logic [WATCH_W-1:0]  spill_copies;
  logic [        31:0] spill_index;
  logic                spill_state;
  logic                refill_found;
  logic                refill_lost;
  logic                spill_lost;
  mem_addr_t           start_base_q;  // base the transfer in flight was addressed from
  logic [        31:0] start_first;
  logic                refill_state;
  logic [AXI_STRB_W-1:0] top_strobes;

  assign beat_first = 32'((beat_addr_q - base) >> 2);
  assign spill_state = xfer_q inside {XFER_WRITE, XFER_WRITE_WAIT};

  always_comb begin
    spill_copies = '0;
    spill_index  = '0;
    for (int word = 0; word < BEAT_WORDS; word++) begin
      if (beat_strb_q[word*4] && beat_data_q[word*WORD_W+:BLOCK_W] == watch) begin
        spill_copies += 1'b1;
        spill_index = beat_first + word;
      end
    end

    refill_found = 1'b0;
    for (int word = 0; word < BEAT_WORDS; word++) begin
      if (beat_first + word < mem_count_q && r_data[word*WORD_W+:BLOCK_W] == watch) begin
        refill_found = 1'b1;
      end
    end

    in_flight = '0;
    if (installing && beat_ok_q) begin
      for (int word = 0; word < BEAT_WORDS; word++) begin
        if (word < int'(words_q)) in_flight += WATCH_W'(beat_data_q[word*WORD_W+:BLOCK_W] == watch);
      end
    end
    if (spill_state) in_flight = spill_copies;

    live_words = installing || spill_state ? mem_count_q - 32'(words_q) : mem_count_q;
    in_stack = WATCH_W'(stored_q && stored_index_q < live_words);
  end

  assign refill_lost = r_valid && r_resp != 2'b00 && stored_q && stored_index_q >= beat_first
      && stored_index_q < mem_count_q;
  assign spill_lost = b_valid && (b_resp != 2'b00 || count_set_q) && spill_copies != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owned_q     <= 1'b0;
      stored_q    <= 1'b0;
      read_out_q  <= 1'b0;
      write_out_q <= 1'b0;
      count_set_q <= 1'b0;
    end else begin
      if (put && put_block == watch) owned_q <= 1'b1;
      if (r_valid && r_resp == 2'b00 && refill_found && !owned_q) owned_q <= 1'b1;
      if ((take && top == watch) || refill_lost || spill_lost) owned_q <= 1'b0;

      // Software that sets the count drops what the stack held.
      if (count_wr && in_stack != '0) owned_q <= 1'b0;

      if (b_valid && b_resp == 2'b00 && beat_strb_q[stored_index_q[OFFSET_W-1:0]*4]
          && stored_index_q[31:OFFSET_W] == beat_first[31:OFFSET_W]) begin
        stored_q <= 1'b0;
      end
      if (b_valid && b_resp == 2'b00 && !count_set_q && spill_copies != '0) begin
        stored_q       <= 1'b1;
        stored_index_q <= spill_index;
      end
      if (count_wr) stored_q <= 1'b0;
      if (xfer_q == XFER_IDLE) count_set_q <= 1'b0;
      else if (count_wr) count_set_q <= 1'b1;

      if (rd_sent) read_out_q <= 1'b1;
      if (r_valid) read_out_q <= 1'b0;
      if (wr_sent) write_out_q <= 1'b1;
      if (b_valid) write_out_q <= 1'b0;
    end
  end

  // TRANSFER AT THE STACK TOP
  // Until software writes the count, a transfer in flight covers the top words of the count: a refill
  // the words up to it, and a spill the words it added. A transfer that started from a count replaced
  // in the same cycle fails here.
  always_ff @(posedge clk) begin
    if (xfer_q == XFER_IDLE) start_base_q <= base;
  end

  assign start_first = 32'((beat_addr_q - start_base_q) >> 2);
  assign refill_state = xfer_q inside {XFER_READ, XFER_READ_WAIT, XFER_INSTALL};

  always_comb begin
    top_strobes = '0;
    for (int word = 0; word < BEAT_WORDS; word++) begin
      if (33'(start_first) + 33'(word) >= 33'(mem_count_q) - 33'(words_q)
          && 33'(start_first) + 33'(word) < 33'(mem_count_q)) begin
        top_strobes[word*4+:4] = '1;
      end
    end
  end

  a_refill_at_top :
  assert property (refill_state && !count_set_q |-> 33'(start_first) + 33'(words_q) == 33'(mem_count_q))
  else $error("refill of %0d words from word %0d with %0d in the stack", words_q, start_first, mem_count_q);

  a_spill_at_top :
  assert property (spill_state && !count_set_q |-> mem_count_q >= 32'(words_q) && beat_strb_q == top_strobes)
  else $error("spill of %0d words from word %0d with %0d in the stack", words_q, start_first, mem_count_q);

  a_kept_once :
  assert property (watch_held + in_flight + in_stack == WATCH_W'(owned_q))
  else $error("block %0d found %0d times in cache, transfer and stack", watch,
              watch_held + in_flight + in_stack);

  a_one_in_flight :
  assert property (!(read_out_q && write_out_q) && (!(rd_valid || wr_valid) || !(read_out_q || write_out_q)))
  else $error("two transfers of one list in flight");

  a_pop_owned :
  assert property (take && top == watch |-> owned_q)
  else $error("block %0d popped but never pushed", watch);

endmodule

bind coo_mcc_al_list coo_mcc_al_list_chk #(
    .ENTRIES   (ENTRIES),
    .BEAT_WORDS(BEAT_WORDS)
) u_al_list_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .watch             (BLOCK_W'(8)),
    .entry_q           (entry_q),
    .count_q           (count_q),
    .take              (take),
    .top               (top),
    .put               (put),
    .put_block         (put_block),
    .installing        (installing),
    .beat_ok_q         (beat_ok_q),
    .words_q           (words_q),
    .beat_data_q       (beat_data_q),
    .spill_start       (spill_start),
    .spill_data        (spill_data),
    .spill_strb        (spill_strb),
    .rd_valid          (rd_valid),
    .wr_valid          (wr_valid),
    .refill_reserved_ok(32'(count_q) + 32'(words_q) <= ENTRIES),
    .base              (base),
    .count_wr          (count_wr),
    .mem_count_q       (mem_count_q),
    .xfer_q            (xfer_q),
    .beat_addr_q       (beat_addr_q),
    .beat_strb_q       (beat_strb_q),
    .rd_sent           (rd_sent),
    .r_valid           (r_valid),
    .r_data            (r_data),
    .r_resp            (r_resp),
    .wr_sent           (wr_sent),
    .b_valid           (b_valid),
    .b_resp            (b_resp)
);
