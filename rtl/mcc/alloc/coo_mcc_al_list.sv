// One free list: a stack of block numbers in flops over the stack in memory.
module coo_mcc_al_list
  import coo_pkg::AXI_DATA_W;
  import coo_pkg::AXI_STRB_W;
  import coo_mcc_pkg::*;
#(
    parameter  int unsigned ENTRIES    = FL_CACHE_ENTRIES,
    parameter  int unsigned BEAT_WORDS = FL_BEAT_WORDS,
    localparam int unsigned COUNT_W    = $clog2(ENTRIES) + 1,
    localparam int unsigned WORDS_W    = $clog2(BEAT_WORDS) + 1,
    localparam int unsigned OFFSET_W   = $clog2(BEAT_WORDS)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       enable,
    input  logic                       flushing,
    input  mem_addr_t                  base,
    input  logic      [          31:0] cap,
    input  logic                       setup_wr,
    input  logic                       count_wr,
    input  logic      [          31:0] count_wr_value,
    // Cache port, at most one of take and put per cycle
    input  logic                       take,
    output block_t                     top,
    input  logic                       put,
    input  block_t                     put_block,
    output logic                       can_take,
    output logic                       can_put,
    // Levels
    output logic      [   COUNT_W-1:0] cached,
    output logic      [          31:0] mem_count,
    output logic                       refilling,
    output logic                       empty,
    output logic                       busy,
    output logic                       in_flight,
    // Memory transfers
    output logic                       rd_valid,
    output mem_addr_t                  rd_addr,
    input  logic                       rd_sent,
    input  logic                       r_valid,
    input  logic      [AXI_DATA_W-1:0] r_data,
    input  logic      [           1:0] r_resp,
    output logic                       wr_valid,
    output mem_addr_t                  wr_addr,
    output logic      [AXI_DATA_W-1:0] wr_data,
    output logic      [AXI_STRB_W-1:0] wr_strb,
    input  logic                       wr_sent,
    input  logic                       b_valid,
    input  logic      [           1:0] b_resp,
    output logic                       err_valid,
    output mem_addr_t                  err_addr
);

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(ENTRIES);
  localparam logic [COUNT_W-1:0] REFILL_BELOW = COUNT_W'(ENTRIES - BEAT_WORDS);

  typedef enum logic [2:0] {
    XFER_IDLE       = 3'd0,
    XFER_READ       = 3'd1,  // AR waits for the port
    XFER_READ_WAIT  = 3'd2,
    XFER_INSTALL    = 3'd3,  // beat captured, words go into the cache
    XFER_WRITE      = 3'd4,  // AW and W wait for the port
    XFER_WRITE_WAIT = 3'd5
  } xfer_t;

  xfer_t xfer_q;
  block_t [ENTRIES-1:0] entry_q;
  logic [COUNT_W-1:0] count_q;
  logic [31:0] mem_count_q;
  logic [WORDS_W-1:0] words_q;  // words of the transfer in flight
  mem_addr_t beat_addr_q;
  logic [AXI_DATA_W-1:0] beat_data_q;
  logic [AXI_STRB_W-1:0] beat_strb_q;
  logic beat_ok_q;
  logic count_set_q;  // software wrote the count during the transfer


  logic [31:0] room;
  logic [WORDS_W-1:0] beat_room;
  logic [WORDS_W-1:0] spill_words;
  logic [OFFSET_W-1:0] spill_offset;
  logic spill_go;
  logic refill_go;
  logic spill_start;
  logic refill_start;
  logic [31:0] refill_last;
  logic [WORDS_W-1:0] refill_words;
  logic installing;
  logic [COUNT_W-1:0] reserved;
  logic [COUNT_W-1:0] occupied;
  logic [BEAT_WORDS-1:0][INDEX_W-1:0] spill_index;
  logic [AXI_DATA_W-1:0] spill_data;
  block_t [BEAT_WORDS-1:0] beat_word;
  block_t [ENTRIES-1:0] fill_word;
  logic [AXI_STRB_W-1:0] spill_strb;

  // SPILL SIZE
  // A spill fills the rest of the beat that holds the next free word, and never takes the stack past cap.
  assign room = cap > mem_count_q ? cap - mem_count_q : '0;
  assign spill_offset = mem_count_q[OFFSET_W-1:0];
  assign beat_room = WORDS_W'(BEAT_WORDS) - WORDS_W'(spill_offset);

  always_comb begin
    spill_words = beat_room;
    if (COUNT_W'(spill_words) > count_q) begin
      spill_words = WORDS_W'(count_q);
    end
    if (room < 32'(spill_words)) begin
      spill_words = WORDS_W'(room);
    end
  end

  // TRANSFER START
  assign installing = xfer_q == XFER_INSTALL;
  assign spill_go = xfer_q == XFER_IDLE && spill_words != '0 && (count_q == FULL || (flushing && count_q != '0));
  assign refill_go = xfer_q == XFER_IDLE && enable && !flushing && count_q < REFILL_BELOW && mem_count_q != '0;

  // A set-up write holds back a transfer that is due in its cycle, so the transfer starts one cycle
  // later from the written base, cap and count instead of being addressed from the old ones.
  assign spill_start = spill_go && !setup_wr;
  assign refill_start = refill_go && !setup_wr;

  // The refill takes the beat holding the top word, from its first word up to the top.
  assign refill_last = mem_count_q - 32'd1;
  assign refill_words = WORDS_W'(refill_last[OFFSET_W-1:0]) + WORDS_W'(1);

  // SPILL BEAT
  for (genvar word = 0; word < BEAT_WORDS; word++) begin : g_spill_index
    assign spill_index[word] = INDEX_W'(count_q) - spill_words + INDEX_W'(word) - INDEX_W'(spill_offset);
  end

  always_comb begin
    spill_data = '0;
    spill_strb = '0;
    for (int word = 0; word < BEAT_WORDS; word++) begin
      if (word >= int'(spill_offset) && word < int'(spill_offset) + int'(spill_words)) begin
        spill_data[word*WORD_W+:WORD_W] = {1'b0, entry_q[spill_index[word]]};
        spill_strb[word*WORD_BYTES+:WORD_BYTES] = '1;
      end
    end
  end

  // CACHE ROOM
  // Pushes leave room for the words of a refill in flight, so the beat always fits when it returns.
  assign reserved = xfer_q == XFER_READ || xfer_q == XFER_READ_WAIT || installing ? COUNT_W'(words_q) : '0;
  assign occupied = count_q + reserved;
  assign can_take = count_q != '0 && !installing && !spill_go;
  assign can_put = occupied < FULL && !installing && !spill_go;
  assign top = entry_q[INDEX_W'(count_q-COUNT_W'(1))];

  // TRANSFER STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xfer_q <= XFER_IDLE;
      words_q <= '0;
      beat_ok_q <= 1'b0;
    end else begin
      case (xfer_q)
        XFER_IDLE: begin
          if (spill_start) begin
            xfer_q  <= XFER_WRITE;
            words_q <= spill_words;
          end else if (refill_start) begin
            xfer_q  <= XFER_READ;
            words_q <= refill_words;
          end
        end
        XFER_READ: begin
          if (rd_sent) begin
            xfer_q <= XFER_READ_WAIT;
          end
        end
        XFER_READ_WAIT: begin
          if (r_valid) begin
            xfer_q <= XFER_INSTALL;
            beat_ok_q <= r_resp == 2'b00;
          end
        end
        XFER_INSTALL: begin
          xfer_q <= XFER_IDLE;
        end
        XFER_WRITE: begin
          if (wr_sent) begin
            xfer_q <= XFER_WRITE_WAIT;
          end
        end
        XFER_WRITE_WAIT: begin
          if (b_valid) begin
            xfer_q <= XFER_IDLE;
          end
        end
        default: begin
          xfer_q <= XFER_IDLE;
        end
      endcase
    end
  end

  // TRANSFER ADDRESS AND DATA
  always_ff @(posedge clk) begin
    if (spill_start) begin
      beat_addr_q <= base + MEM_ADDR_W'({mem_count_q[31:OFFSET_W], {OFFSET_W{1'b0}}, 2'b00});
      beat_data_q <= spill_data;
      beat_strb_q <= spill_strb;
    end else if (refill_start) begin
      beat_addr_q <= base + MEM_ADDR_W'({refill_last[31:OFFSET_W], {OFFSET_W{1'b0}}, 2'b00});
    end else if (xfer_q == XFER_READ_WAIT && r_valid) begin
      beat_data_q <= r_data;
    end
  end

  // CACHE AND COUNTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      mem_count_q <= '0;
    end else begin
      if (installing) begin
        if (beat_ok_q) begin
          count_q <= count_q + COUNT_W'(words_q);
        end
      end else if (spill_start) begin
        count_q <= count_q - COUNT_W'(spill_words);
      end else if (take) begin
        count_q <= count_q - COUNT_W'(1);
      end else if (put) begin
        count_q <= count_q + COUNT_W'(1);
      end

      // A failed transfer loses its words. A failed spill also gives back the count it took, so the
      // stack in memory holds only words that were written. A count written while a transfer is in
      // flight stands, and the transfer leaves it alone. The register block refuses such a write, so
      // this case is kept only to define the list on its own.
      if (count_wr) begin
        mem_count_q <= count_wr_value;
      end else if (installing && !count_set_q) begin
        mem_count_q <= mem_count_q - 32'(words_q);
      end else if (spill_start) begin
        mem_count_q <= mem_count_q + 32'(spill_words);
      end else if (xfer_q == XFER_WRITE_WAIT && b_valid && b_resp != 2'b00 && !count_set_q) begin
        mem_count_q <= mem_count_q - 32'(words_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_set_q <= 1'b0;
    end else if (xfer_q == XFER_IDLE) begin
      count_set_q <= 1'b0;
    end else if (count_wr) begin
      count_set_q <= 1'b1;
    end
  end

  // Entry count + k takes word k of the refill beat.
  for (genvar word = 0; word < BEAT_WORDS; word++) begin : g_beat_word
    assign beat_word[word] = beat_data_q[word*WORD_W+:BLOCK_W];
  end

  for (genvar index = 0; index < ENTRIES; index++) begin : g_fill_word
    assign fill_word[index] = beat_word[OFFSET_W'(COUNT_W'(index)-count_q)];
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < ENTRIES; index++) begin
      if (installing) begin
        if (beat_ok_q && index >= int'(count_q) && index < int'(count_q) + int'(words_q)) begin
          entry_q[index] <= fill_word[index];
        end
      end else if (put && !take && index == int'(count_q)) begin
        entry_q[index] <= put_block;
      end
    end
  end

  // ERRORS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
    end else begin
      err_valid <= (installing && !beat_ok_q) || (xfer_q == XFER_WRITE_WAIT && b_valid && b_resp != 2'b00);
    end
  end

  assign err_addr = beat_addr_q;

  // OUTPUTS
  assign cached = count_q;
  assign mem_count = mem_count_q;
  assign refilling = xfer_q == XFER_READ || xfer_q == XFER_READ_WAIT || installing
      || (enable && !flushing && count_q == '0 && mem_count_q != '0);
  assign empty = count_q == '0 && mem_count_q == '0 && !refilling;
  assign busy = xfer_q != XFER_IDLE || (count_q != '0 && spill_words != '0);
  assign in_flight = xfer_q != XFER_IDLE;
  assign rd_valid = xfer_q == XFER_READ;
  assign rd_addr = beat_addr_q;
  assign wr_valid = xfer_q == XFER_WRITE;
  assign wr_addr = beat_addr_q;
  assign wr_data = beat_data_q;
  assign wr_strb = beat_strb_q;

endmodule
