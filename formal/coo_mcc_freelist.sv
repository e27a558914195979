// One free list at reduced size with free inputs, following one block number through its cache for the free-list proof.
module coo_mcc_freelist
  import coo_pkg::AXI_DATA_W;
  import coo_pkg::AXI_STRB_W;
  import coo_mcc_pkg::*;
#(
    parameter  int unsigned ENTRIES    = 4,
    parameter  int unsigned BEAT_WORDS = 2,
    localparam int unsigned COUNT_W    = $clog2(ENTRIES) + 1,
    localparam int unsigned WORD_W     = 32
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       enable,
    input logic                       flushing,
    input mem_addr_t                  base,
    input logic      [          31:0] cap,
    input logic                       take,
    input logic                       put,
    input block_t                     put_block,
    input logic                       rd_sent,
    input logic                       r_valid,
    input logic      [AXI_DATA_W-1:0] r_data,
    input logic      [           1:0] r_resp,
    input logic                       wr_sent,
    input logic                       b_valid,
    input logic      [           1:0] b_resp,
    input block_t                     watch
);

  block_t                     top;
  logic                       can_take;
  logic                       can_put;
  logic      [   COUNT_W-1:0] cached;
  logic      [          31:0] mem_count;
  logic                       refilling;
  logic                       empty;
  logic                       busy;
  logic                       xfer_busy;
  logic                       rd_valid;
  mem_addr_t                  rd_addr;
  logic                       wr_valid;
  mem_addr_t                  wr_addr;
  logic      [AXI_DATA_W-1:0] wr_data;
  logic      [AXI_STRB_W-1:0] wr_strb;
  logic                       err_valid;
  mem_addr_t                  err_addr;

  logic                       first;
  block_t                     watch_q;
  logic                       reading_q;
  logic                       writing_q;
  logic      [           3:0] refill_words_q;
  logic      [           3:0] fill_words_q;
  logic                       fill_q;
  logic      [AXI_DATA_W-1:0] fill_data_q;
  logic      [     COUNT_W:0] shadow_q;
  logic                       duplicate_q;
  logic      [     COUNT_W:0] entering;
  logic      [     COUNT_W:0] leaving;
  logic      [     COUNT_W:0] spilled;
  logic                       spill_seen;

  coo_mcc_al_list #(
      .ENTRIES   (ENTRIES),
      .BEAT_WORDS(BEAT_WORDS)
  ) u_list (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .flushing      (flushing),
      .base          (base),
      .cap           (cap),
      .setup_wr      (1'b0),
      .count_wr      (1'b0),
      .count_wr_value(32'd0),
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

  // ENVIRONMENT
  // The initial value only marks the solver's first state, where reset is assumed.
  initial first = 1'b1;

  always_comb begin
    if (first) begin
      initial_reset : assume (!rst_n);
    end else begin
      watch_held : assume (watch == watch_q);
    end
    take_ready : assume (!take || can_take);
    put_ready : assume (!put || can_put);
    one_port_op : assume (!(take && put));
    sent_when_valid : assume ((!rd_sent || rd_valid) && (!wr_sent || wr_valid));
    response_when_waiting : assume ((!r_valid || reading_q) && (!b_valid || writing_q));
  end

  // TRANSFERS SEEN AT THE PORTS
  always_ff @(posedge clk) begin
    first   <= 1'b0;
    watch_q <= watch;
    if (!rst_n) begin
      reading_q <= 1'b0;
      writing_q <= 1'b0;
      fill_q <= 1'b0;
    end else begin
      if (rd_valid && rd_sent) begin
        reading_q <= 1'b1;
        refill_words_q <= 4'(mem_count - ((mem_count - 32'd1) & ~(BEAT_WORDS - 1)));
      end else if (r_valid) begin
        reading_q <= 1'b0;
      end
      if (wr_valid && wr_sent) begin
        writing_q <= 1'b1;
      end else if (b_valid) begin
        writing_q <= 1'b0;
      end
      fill_q <= r_valid && r_resp == 2'b00;
      fill_words_q <= refill_words_q;
      fill_data_q <= r_data;
    end
  end

  // The spilled words leave the cache at the first cycle of their beat.
  always_ff @(posedge clk) begin
    spill_seen <= rst_n && wr_valid && !wr_sent;
  end

  always_comb begin
    entering = '0;
    leaving  = '0;
    spilled  = '0;
    if (put && put_block == watch) begin
      entering += 1'b1;
    end
    if (fill_q) begin
      for (int word = 0; word < BEAT_WORDS; word++) begin
        if (word < int'(fill_words_q) && fill_data_q[word*WORD_W+:BLOCK_W] == watch) begin
          entering += 1'b1;
        end
      end
    end
    if (take && top == watch) begin
      leaving += 1'b1;
    end
    if (wr_valid && !spill_seen) begin
      for (int word = 0; word < BEAT_WORDS; word++) begin
        if (wr_strb[word*4] && wr_data[word*WORD_W+:BLOCK_W] == watch) begin
          spilled += 1'b1;
        end
      end
    end
    leaving += spilled;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_q <= '0;
      duplicate_q <= 1'b0;
    end else begin
      shadow_q <= shadow_q + entering - leaving;
      duplicate_q <= duplicate_q || leaving > shadow_q + entering;
    end
  end

  // NOTHING LOST, NOTHING DUPLICATED
  // The block leaves the cache no more often than it entered, and an empty cache holds no copy of it.
  // A spill takes its words out of the cache a cycle before its beat shows them.
  always_comb begin
    if (!first && rst_n) begin
      a_watch_kept : assert (!duplicate_q && shadow_q <= (COUNT_W + 1)'(cached) + spilled);
    end
  end

endmodule
