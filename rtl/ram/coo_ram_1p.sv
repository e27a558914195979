// One-port RAM with one-cycle read latency, on ASAP7 macros when large.
module coo_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              wr,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wr_data,
    output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned MACRO_DEPTH = 256;
  localparam int unsigned MACRO_WIDTH = 128;
  localparam int unsigned MACRO_ADDR_W = 8;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (wr) begin
          mem[addr] <= wr_data;
        end else begin
          rd_data <= mem[addr];
        end
      end
    end

  end else begin : g_macros

    localparam int unsigned ROW_GROUPS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PAD_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned GROUP_W = ROW_GROUPS > 1 ? $clog2(ROW_GROUPS) : 1;
    localparam int unsigned GROUP_SLOTS = ROW_GROUPS > 1 ? 1 << GROUP_W : 1;
    localparam int unsigned WIDE_ADDR_W = MACRO_ADDR_W + GROUP_W;

    logic [WIDE_ADDR_W-1:0] wide_addr;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [GROUP_W-1:0] group;
    logic [PAD_W-1:0] wr_data_padded;
    logic [GROUP_SLOTS-1:0][PAD_W-1:0] group_data;

    // ADDRESS SPLIT
    always_comb begin
      wide_addr = '0;
      wide_addr[ADDR_W-1:0] = addr;
      wr_data_padded = '0;
      wr_data_padded[WIDTH-1:0] = wr_data;
    end

    assign macro_addr = wide_addr[MACRO_ADDR_W-1:0];
    assign group = wide_addr[WIDE_ADDR_W-1:MACRO_ADDR_W];

    // MACRO ARRAY
    for (genvar row = 0; row < ROW_GROUPS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram_256x128 u_macro (
            .clk    (clk),
            .ce_in  (en && group == GROUP_W'(row)),
            .we_in  (wr),
            .addr_in(macro_addr),
            .wd_in  (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (group_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // READ MUX
    if (ROW_GROUPS == 1) begin : g_one_group
      assign rd_data = group_data[0][WIDTH-1:0];
    end else begin : g_group_mux
      logic [GROUP_W-1:0] read_group;

      // Unused select values read zeros, so the mux is fully defined.
      for (genvar slot = ROW_GROUPS; slot < GROUP_SLOTS; slot++) begin : g_empty
        assign group_data[slot] = '0;
      end

      always_ff @(posedge clk) begin
        if (en && !wr) begin
          read_group <= group;
        end
      end

      assign rd_data = group_data[read_group][WIDTH-1:0];
    end

  end

endmodule
