// One free list over an abstract memory stack, for the proof that no block number is lost or duplicated.
module coo_mcc_list_stack
  import coo_pkg::AXI_DATA_W;
  import coo_pkg::AXI_STRB_W;
  import coo_mcc_pkg::*;
#(
    parameter  int unsigned ENTRIES    = 4,
    parameter  int unsigned BEAT_WORDS = 2,
    localparam int unsigned COUNT_W    = $clog2(ENTRIES) + 1,
    localparam int unsigned WORDS_W    = $clog2(BEAT_WORDS) + 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                enable,
    input logic                                flushing,
    input logic       [                  31:0] cap,
    input logic                                count_wr,
    input logic       [                  31:0] count_wr_value,
    input logic                                take,
    input logic                                put,
    input block_t                              put_block,
    input block_t                              watch,
    input logic                                rd_sent,
    input logic                                r_valid,
    input logic       [                   1:0] r_resp,
    input logic       [BEAT_WORDS-1:0][31:0]   r_other,   // words of the beat other than the followed one
    input logic                                wr_sent,
    input logic                                b_valid,
    input logic       [                   1:0] b_resp
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned COPIES_W = 4;
  localparam int unsigned OFFSET_W = $clog2(BEAT_WORDS);

  // Transfer states of the list
  localparam logic [2:0] XFER_IDLE = 3'd0;
  localparam logic [2:0] XFER_READ = 3'd1;
  localparam logic [2:0] XFER_READ_WAIT = 3'd2;
  localparam logic [2:0] XFER_INSTALL = 3'd3;
  localparam logic [2:0] XFER_WRITE = 3'd4;
  localparam logic [2:0] XFER_WRITE_WAIT = 3'd5;

  typedef logic [COPIES_W-1:0] copies_t;

  logic                      first;
  block_t                    watch_q;  // the followed number, fixed from the first cycle
  logic                      owned_q;  // the followed number was pushed and not yet popped or lost
  logic                      stored_q;  // memory holds the followed number at stored_index_q
  logic      [         31:0] stored_index_q;
  logic                      read_out_q;  // transfers handed to memory and not yet answered
  logic                      write_out_q;

  block_t                    top;
  logic                      can_take;
  logic                      can_put;
  logic      [  COUNT_W-1:0] cached;
  logic      [         31:0] mem_count;
  logic                      refilling;
  logic                      empty;
  logic                      busy;
  logic                      xfer_busy;
  logic                      rd_valid;
  mem_addr_t                 rd_addr;
  logic      [AXI_DATA_W-1:0] r_data;
  logic                      wr_valid;
  mem_addr_t                 wr_addr;
  logic      [AXI_DATA_W-1:0] wr_data;
  logic      [AXI_STRB_W-1:0] wr_strb;
  logic                      err_valid;
  mem_addr_t                 err_addr;

  logic      [         31:0] live_words;  // stack words in memory and not in flight
  copies_t                   in_cache;
  copies_t                   in_flight;
  copies_t                   in_stack;
  copies_t                   spill_copies;
  logic      [         31:0] spill_index;
  logic                      refill_lost;
  logic                      spill_lost;
  logic                      xfer_idle;

  // DESIGN UNDER PROOF
  // The stack starts at address 0, so a word's index is its address over four.
  coo_mcc_al_list #(
      .ENTRIES   (ENTRIES),
      .BEAT_WORDS(BEAT_WORDS)
  ) u_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .flushing      (flushing),
      .base          ('0),
      .cap           (cap),
      .setup_wr      (count_wr),
      .count_wr      (count_wr),
      .count_wr_value(count_wr_value),
      .take          (take),
      .top           (top),
      .put           (put),
      .put_block     (put_block),
      .can_take      (can_take),
      .can_put       (can_put),
      .cached        (cached),
      .mem_count     (mem_count),
      .refilling     (refilling),
      .empty         (empty),
      .busy          (busy),
      .in_flight     (xfer_busy),
      .rd_valid      (rd_valid),
      .rd_addr       (rd_addr),
      .rd_sent       (rd_sent),
      .r_valid       (r_valid),
      .r_data        (r_data),
      .r_resp        (r_resp),
      .wr_valid      (wr_valid),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_strb       (wr_strb),
      .wr_sent       (wr_sent),
      .b_valid       (b_valid),
      .b_resp        (b_resp),
      .err_valid     (err_valid),
      .err_addr      (err_addr)
  );

  // ABSTRACT MEMORY STACK
  // Memory holds the followed number in at most one word, and any other number elsewhere.
  always_comb begin
    r_data = '0;
    for (int word = 0; word < BEAT_WORDS; word++) begin
      r_data[word*WORD_W+:WORD_W] = r_other[word];
      if (stored_q && stored_index_q == 32'(rd_addr[MEM_ADDR_W-1:2]) + 32'(word)) begin
        r_data[word*WORD_W+:WORD_W] = {1'b0, watch_q};
      end
    end
  end

  // Followed number in the spill beat
  always_comb begin
    spill_copies = '0;
    spill_index  = '0;
    for (int word = 0; word < BEAT_WORDS; word++) begin
      if (wr_strb[word*WORD_BYTES] && wr_data[word*WORD_W+:BLOCK_W] == watch_q) begin
        spill_copies += copies_t'(1);
        spill_index = 32'(wr_addr[MEM_ADDR_W-1:2]) + 32'(word);
      end
    end
  end

  assign refill_lost = r_valid && r_resp != 2'b00 && stored_q
      && stored_index_q >= 32'(rd_addr[MEM_ADDR_W-1:2])
      && stored_index_q < mem_count;
  assign spill_lost = b_valid && b_resp != 2'b00 && spill_copies != '0;

  always_ff @(posedge clk) begin
    watch_q <= first ? watch : watch_q;
    if (!rst_n) begin
      owned_q     <= 1'b0;
      stored_q    <= 1'b0;
      read_out_q  <= 1'b0;
      write_out_q <= 1'b0;
    end else begin
      if (put && put_block == watch_q) owned_q <= 1'b1;
      if ((take && top == watch_q) || refill_lost || spill_lost) owned_q <= 1'b0;

      // A spill that ends OKAY writes its words, and a write over the followed number's word
      // replaces it.
      if (b_valid && b_resp == 2'b00 && wr_strb[stored_index_q[OFFSET_W-1:0]*WORD_BYTES]
          && stored_index_q[31:OFFSET_W] == 32'(wr_addr[MEM_ADDR_W-1:2+OFFSET_W])) begin
        stored_q <= 1'b0;
      end
      if (b_valid && b_resp == 2'b00 && spill_copies != '0) begin
        stored_q       <= 1'b1;
        stored_index_q <= spill_index;
      end
      if (count_wr) stored_q <= 1'b0;

      if (rd_sent) read_out_q <= 1'b1;
      if (r_valid) read_out_q <= 1'b0;
      if (wr_sent) write_out_q <= 1'b1;
      if (b_valid) write_out_q <= 1'b0;
    end
  end

  // The initial value only marks the solver's first state, where reset is assumed.
  initial first = 1'b1;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  // WHERE THE FOLLOWED NUMBER IS
  assign xfer_idle = u_list.xfer_q == XFER_IDLE;

  always_comb begin
    in_cache = '0;
    for (int index = 0; index < ENTRIES; index++) begin
      if (index < int'(u_list.count_q) && u_list.entry_q[index] == watch_q) begin
        in_cache += copies_t'(1);
      end
    end

    // Refill beat captured, or spill beat not yet answered
    in_flight = '0;
    if (u_list.installing && u_list.beat_ok_q) begin
      for (int word = 0; word < BEAT_WORDS; word++) begin
        if (word < int'(u_list.words_q) && u_list.beat_data_q[word*WORD_W+:BLOCK_W] == watch_q) begin
          in_flight += copies_t'(1);
        end
      end
    end
    if (u_list.xfer_q inside {XFER_WRITE, XFER_WRITE_WAIT}) begin
      in_flight = spill_copies;
    end

    // The words of a refill beat and of a spill in flight are counted in flight, not in memory.
    live_words = mem_count;
    if (u_list.installing || u_list.xfer_q inside {XFER_WRITE, XFER_WRITE_WAIT}) begin
      live_words = mem_count - 32'(u_list.words_q);
    end
    in_stack = copies_t'(stored_q && stored_index_q < live_words);
  end

  // ENVIRONMENT
  always_comb begin
    if (first) begin
      initial_reset : assume (!rst_n);
    end
    port_take : assume (!take || can_take);
    port_put : assume (!put || can_put);
    port_one : assume (!(take && put));
    push_once : assume (!put || put_block != watch_q || !owned_q);
    setup_idle : assume (!count_wr || (xfer_idle && !owned_q));
    read_sent : assume (!rd_sent || rd_valid);
    read_answer : assume (!r_valid || (read_out_q && !rd_sent));
    write_sent : assume (!wr_sent || wr_valid);
    write_answer : assume (!b_valid || (write_out_q && !wr_sent));
  end

  for (genvar word = 0; word < BEAT_WORDS; word++) begin : g_other
    always_comb begin
      other_words : assume (r_other[word][BLOCK_W-1:0] != watch_q);
    end
  end

  // STATE OF THE LIST
  // Reachable states of the list, which close the induction.
  logic                  refill_state;
  logic                  spill_state;
  logic [          31:0] beat_first;
  logic [          31:0] spill_start;
  logic [AXI_STRB_W-1:0] spill_strobes;

  assign refill_state = u_list.xfer_q inside {XFER_READ, XFER_READ_WAIT, XFER_INSTALL};
  assign spill_state = u_list.xfer_q inside {XFER_WRITE, XFER_WRITE_WAIT};
  assign beat_first = 32'(wr_addr[MEM_ADDR_W-1:2]);
  assign spill_start = mem_count - 32'(u_list.words_q);

  always_comb begin
    spill_strobes = '0;
    for (int word = 0; word < BEAT_WORDS; word++) begin
      if (33'(beat_first) + 33'(word) >= 33'(spill_start) && 33'(beat_first) + 33'(word) < 33'(mem_count)) begin
        spill_strobes[word*WORD_BYTES+:WORD_BYTES] = '1;
      end
    end
  end

  always_comb begin
    if (rst_n && !first) begin
      a_state : assert (u_list.xfer_q <= XFER_WRITE_WAIT && u_list.count_q <= COUNT_W'(ENTRIES)
          && read_out_q == (u_list.xfer_q == XFER_READ_WAIT)
          && write_out_q == (u_list.xfer_q == XFER_WRITE_WAIT)
          && !u_list.count_set_q
          && (xfer_idle || (u_list.words_q != '0 && u_list.words_q <= WORDS_W'(BEAT_WORDS)
          && wr_addr[MEM_ADDR_W-1:34] == '0 && wr_addr[1:0] == '0)));
      a_refill_state : assert (!refill_state || (32'(u_list.count_q) + 32'(u_list.words_q) <= ENTRIES
          && beat_first % BEAT_WORDS == 0 && 33'(beat_first) + 33'(u_list.words_q) == 33'(mem_count)));
      a_spill_state : assert (!spill_state || (beat_first % BEAT_WORDS == 0
          && mem_count >= 32'(u_list.words_q) && spill_start >= beat_first
          && 33'(mem_count) <= 33'(beat_first) + 33'(BEAT_WORDS) && wr_strb == spill_strobes));
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n && !first) begin
      a_kept_once : assert (in_cache + in_flight + in_stack == copies_t'(owned_q));
      a_one_in_flight : assert (!(rd_valid && wr_valid) && !(read_out_q && write_out_q)
          && (!(rd_valid || wr_valid) || !(read_out_q || write_out_q)));
      a_pop_owned : assert (!take || top != watch_q || owned_q);
    end
  end

endmodule
