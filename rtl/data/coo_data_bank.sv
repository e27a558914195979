// One data bank of 64 one-port sub-arrays shared by the foreground and background ports.
module coo_data_bank
  import coo_pkg::*;
#(
    localparam int unsigned SUB_W = $clog2(SUBARRAYS),
    localparam int unsigned ROW_ADDR_W = $clog2(SUB_ROWS),
    localparam int unsigned GROUP_SUBS = 16,
    localparam int unsigned GROUPS = SUBARRAYS / GROUP_SUBS,
    localparam int unsigned GROUP_W = $clog2(GROUP_SUBS)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  next_fg_en,     // access of the next cycle
    input  logic                  next_fg_write,
    input  logic [     SUB_W-1:0] next_fg_sub,
    input  logic [ROW_ADDR_W-1:0] next_fg_addr,
    input  logic [  SEG_BITS-1:0] next_fg_wdata,
    output logic [  SEG_BITS-1:0] next_fg_rdata,  // foreground read data after the next edge
    input  logic                  next_bg_en,
    input  logic                  next_bg_write,
    input  logic [     SUB_W-1:0] next_bg_sub,
    input  logic [ROW_ADDR_W-1:0] next_bg_addr,
    input  logic [  SEG_BITS-1:0] next_bg_wdata,
    output logic                  bg_rvalid,
    output logic [  SEG_BITS-1:0] bg_rdata
);

  logic [SUBARRAYS-1:0] sub_en_q;
  logic [SUBARRAYS-1:0] bg_sel_q;  // sub-array taken by the background port
  logic fg_write_q;
  logic [ROW_ADDR_W-1:0] fg_addr_q;
  logic [SEG_BITS-1:0] fg_wdata_q;
  logic bg_write_q;
  logic [ROW_ADDR_W-1:0] bg_addr_q;
  logic [SEG_BITS-1:0] bg_wdata_q;
  logic [SEG_BITS-1:0] fg_rdata;  // loaded two edges after a foreground read
  logic [SUBARRAYS-1:0][SEG_BITS-1:0] sub_rdata;
  logic [GROUPS-1:0][GROUP_SUBS-1:0][SEG_BITS-1:0] group_rdata;
  (* keep *) logic [GROUPS-1:0][SEG_BITS-1:0] fg_group_rdata;  // select of each group
  (* keep *) logic [GROUPS-1:0][SEG_BITS-1:0] bg_group_rdata;
  logic fg_access_q;
  logic bg_access_q;
  logic [SUB_W-1:0] fg_access_sub_q;
  logic [SUB_W-1:0] bg_access_sub_q;
  logic fg_read_q;
  logic bg_read_q;
  logic [SUB_W-1:0] fg_sub_q;
  logic [SUB_W-1:0] bg_sub_q;

  // SUB-ARRAY DECODE
  // The decode is registered so that every macro input is a flop behind at most one 2:1
  // select, because the macros of a bank are spread too far to decode in the access cycle.
  // The controller never lets both ports address one sub-array in a cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sub_en_q <= '0;
      bg_sel_q <= '0;
    end else begin
      for (int sub = 0; sub < SUBARRAYS; sub++) begin
        sub_en_q[sub] <= (next_fg_en && next_fg_sub == SUB_W'(sub))
            || (next_bg_en && next_bg_sub == SUB_W'(sub));
        bg_sel_q[sub] <= next_bg_en && next_bg_sub == SUB_W'(sub);
      end
    end
  end

  always_ff @(posedge clk) begin
    fg_write_q <= next_fg_write;
    fg_addr_q  <= next_fg_addr;
    fg_wdata_q <= next_fg_wdata;
    bg_write_q <= next_bg_write;
    bg_addr_q  <= next_bg_addr;
    bg_wdata_q <= next_bg_wdata;
  end

  // SUB-ARRAYS
  for (genvar sub = 0; sub < SUBARRAYS; sub++) begin : g_sub
    coo_ram_1p #(
        .DEPTH(SUB_ROWS),
        .WIDTH(SEG_BITS)
    ) u_ram (
        .clk    (clk),
        .en     (sub_en_q[sub]),
        .wr     (bg_sel_q[sub] ? bg_write_q : fg_write_q),
        .addr   (bg_sel_q[sub] ? bg_addr_q : fg_addr_q),
        .wr_data(bg_sel_q[sub] ? bg_wdata_q : fg_wdata_q),
        .rd_data(sub_rdata[sub])
    );
  end

  // READ SELECT
  assign group_rdata = sub_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fg_access_q <= 1'b0;
      bg_access_q <= 1'b0;
      fg_read_q   <= 1'b0;
      bg_read_q   <= 1'b0;
      bg_rvalid   <= 1'b0;
    end else begin
      fg_access_q <= next_fg_en && !next_fg_write;
      bg_access_q <= next_bg_en && !next_bg_write;
      fg_read_q   <= fg_access_q;
      bg_read_q   <= bg_access_q;
      bg_rvalid   <= bg_read_q;
    end
  end

  always_ff @(posedge clk) begin
    fg_access_sub_q <= next_fg_sub;
    bg_access_sub_q <= next_bg_sub;
    if (fg_access_q) begin
      fg_sub_q <= fg_access_sub_q;
    end
    if (bg_access_q) begin
      bg_sub_q <= bg_access_sub_q;
    end
  end

  // GROUP SELECT
  // Each port selects within every group of 16 sub-arrays first and then among the groups.
  // A group is the two macro columns that face one routing channel, so its partial select
  // stays in that channel. A select over all 64 sub-arrays at once mixed the columns, and its
  // partial sums could not be routed. The group selects are kept as nets, because synthesis
  // otherwise merges both steps into one select over all sub-arrays again.
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    assign fg_group_rdata[group] = group_rdata[group][fg_sub_q[GROUP_W-1:0]];
    assign bg_group_rdata[group] = group_rdata[group][bg_sub_q[GROUP_W-1:0]];
  end

  // OUTPUT REGISTERS
  assign next_fg_rdata = fg_read_q ? fg_group_rdata[fg_sub_q[SUB_W-1:GROUP_W]] : fg_rdata;

  always_ff @(posedge clk) begin
    fg_rdata <= next_fg_rdata;
    if (bg_read_q) begin
      bg_rdata <= bg_group_rdata[bg_sub_q[SUB_W-1:GROUP_W]];
    end
  end

endmodule
