// One data bank of 64 one-port sub-arrays shared by the foreground and background ports.
module coo_data_bank
  import coo_pkg::*;
#(
    localparam int unsigned SUB_W = $clog2(SUBARRAYS),
    localparam int unsigned ROW_ADDR_W = $clog2(SUB_ROWS)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  fg_en,
    input  logic                  fg_write,
    input  logic [     SUB_W-1:0] fg_sub,
    input  logic [ROW_ADDR_W-1:0] fg_addr,
    input  logic [  SEG_BITS-1:0] fg_wdata,
    output logic [  SEG_BITS-1:0] fg_rdata,   // loaded two edges after a foreground read
    input  logic                  bg_en,
    input  logic                  bg_write,
    input  logic [     SUB_W-1:0] bg_sub,
    input  logic [ROW_ADDR_W-1:0] bg_addr,
    input  logic [  SEG_BITS-1:0] bg_wdata,
    output logic                  bg_rvalid,
    output logic [  SEG_BITS-1:0] bg_rdata
);

  logic [SUBARRAYS-1:0] fg_hit;
  logic [SUBARRAYS-1:0] bg_hit;
  logic [SUBARRAYS-1:0][SEG_BITS-1:0] sub_rdata;
  logic fg_read_q;
  logic bg_read_q;
  logic [SUB_W-1:0] fg_sub_q;
  logic [SUB_W-1:0] bg_sub_q;

  // SUB-ARRAYS
  // The controller never lets both ports address one sub-array in a cycle.
  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_sub
    assign fg_hit[sub] = fg_en && fg_sub == SUB_W'(sub);
    assign bg_hit[sub] = bg_en && bg_sub == SUB_W'(sub);

    coo_ram_1p #(
        .DEPTH(SUB_ROWS),
        .WIDTH(SEG_BITS)
    ) u_ram (
        .clk    (clk),
        .en     (fg_hit[sub] || bg_hit[sub]),
        .wr     (bg_hit[sub] ? bg_write : fg_write),
        .addr   (bg_hit[sub] ? bg_addr : fg_addr),
        .wr_data(bg_hit[sub] ? bg_wdata : fg_wdata),
        .rd_data(sub_rdata[sub])
    );
  end

  // READ SELECT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fg_read_q <= 1'b0;
      bg_read_q <= 1'b0;
      bg_rvalid <= 1'b0;
    end else begin
      fg_read_q <= fg_en && !fg_write;
      bg_read_q <= bg_en && !bg_write;
      bg_rvalid <= bg_read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fg_en && !fg_write) begin
      fg_sub_q <= fg_sub;
    end
    if (bg_en && !bg_write) begin
      bg_sub_q <= bg_sub;
    end
  end

  // OUTPUT REGISTERS
  always_ff @(posedge clk) begin
    if (fg_read_q) begin
      fg_rdata <= sub_rdata[fg_sub_q];
    end
    if (bg_read_q) begin
      bg_rdata <= sub_rdata[bg_sub_q];
    end
  end

endmodule
