// Two-port RAM with one read and one masked write port, on ASAP7 register file macros when large.
module coo_ram_1r1w #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic [ WIDTH-1:0] wr_mask
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned SHALLOW_DEPTH = 32;

  // Arrays of up to 32 rows take the 32 x 46 macro, deeper ones the 128 x 64 macro.
  localparam bit SHALLOW = DEPTH <= SHALLOW_DEPTH;
  localparam int unsigned MACRO_DEPTH = SHALLOW ? 32 : 128;
  localparam int unsigned MACRO_WIDTH = SHALLOW ? 46 : 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
      end
    end

  end else begin : g_macros

    localparam int unsigned ROW_GROUPS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PAD_W = COLUMNS * MACRO_WIDTH;
    localparam int unsigned GROUP_W = ROW_GROUPS > 1 ? $clog2(ROW_GROUPS) : 1;
    localparam int unsigned GROUP_SLOTS = ROW_GROUPS > 1 ? 1 << GROUP_W : 1;
    localparam int unsigned WIDE_ADDR_W = MACRO_ADDR_W + GROUP_W;

    logic [WIDE_ADDR_W-1:0] wide_rd_addr;
    logic [WIDE_ADDR_W-1:0] wide_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [GROUP_W-1:0] rd_group;
    logic [GROUP_W-1:0] wr_group;
    logic [PAD_W-1:0] wr_data_padded;
    logic [PAD_W-1:0] wr_mask_padded;
    logic [GROUP_SLOTS-1:0][PAD_W-1:0] group_data;

    // ADDRESS SPLIT
    always_comb begin
      wide_rd_addr = '0;
      wide_rd_addr[ADDR_W-1:0] = rd_addr;
      wide_wr_addr = '0;
      wide_wr_addr[ADDR_W-1:0] = wr_addr;
    end

    assign macro_rd_addr = wide_rd_addr[MACRO_ADDR_W-1:0];
    assign macro_wr_addr = wide_wr_addr[MACRO_ADDR_W-1:0];
    assign rd_group = wide_rd_addr[WIDE_ADDR_W-1:MACRO_ADDR_W];
    assign wr_group = wide_wr_addr[WIDE_ADDR_W-1:MACRO_ADDR_W];

    // Padding columns are written with a zero mask, so their read data stay unused.
    always_comb begin
      wr_data_padded = '0;
      wr_data_padded[WIDTH-1:0] = wr_data;
      wr_mask_padded = '0;
      wr_mask_padded[WIDTH-1:0] = wr_mask;
    end

    // MACRO ARRAY
    for (genvar row = 0; row < ROW_GROUPS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (SHALLOW) begin : g_shallow
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (rd_en && rd_group == GROUP_W'(row)),
              .raddr_in (macro_rd_addr),
              .rdata_out(group_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (wr_en && wr_group == GROUP_W'(row)),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wr_mask_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_deep
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (rd_en && rd_group == GROUP_W'(row)),
              .raddr_in (macro_rd_addr),
              .rdata_out(group_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk     (clk),
              .wen_in   (wr_en && wr_group == GROUP_W'(row)),
              .waddr_in (macro_wr_addr),
              .wdata_in (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wr_mask_padded[column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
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
        if (rd_en) begin
          read_group <= rd_group;
        end
      end

      assign rd_data = group_data[read_group][WIDTH-1:0];
    end

  end

endmodule
