// R channel register, loaded with the oldest read whose response is known and whose ID is free.
module coo_mcc_fe_rret
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entries
    input  logic  [REQ_ENTRIES-1:0]             grant,
    output logic  [REQ_ENTRIES-1:0]             take,
    output logic  [REQ_ENTRIES-1:0]             free,
    input  logic  [REQ_ENTRIES-1:0][S_ID_W-1:0] id,
    input  logic  [REQ_ENTRIES-1:0]             half,
    input  logic  [REQ_ENTRIES-1:0][       7:0] len,
    input  logic  [REQ_ENTRIES-1:0][       1:0] resp,
    input  logic  [REQ_ENTRIES-1:0]             zero,
    input  logic  [REQ_ENTRIES-1:0]             zero_hit,
    input  logic  [REQ_ENTRIES-1:0]             byp_hit,
    input  logic  [REQ_ENTRIES-1:0]             full_hit,
    input  line_t [REQ_ENTRIES-1:0]             line_store,

    // Lines arriving now, taken straight to R when their entry is picked
    input line_t byp_data,
    input line_t full_data,

    // R channel
    output logic [    S_ID_W-1:0] s_axi_rid,
    output logic [AXI_DATA_W-1:0] s_axi_rdata,
    output logic [           1:0] s_axi_rresp,
    output logic                  s_axi_rlast,
    output logic                  s_axi_rvalid,
    input  logic                  s_axi_rready
);

  localparam int unsigned Entries = REQ_ENTRIES;

  // BURST STATE
  logic                  out_open;
  logic                  burst_active;  // beats of the current burst left to load
  logic [ REQ_IDX_W-1:0] burst_tag;
  logic [           7:0] burst_beat;
  logic [           7:0] burst_len;
  logic                  burst_zero;
  logic [    S_ID_W-1:0] burst_id;
  logic [           1:0] burst_resp;
  logic [AXI_DATA_W-1:0] burst_rest;  // other half of a two-beat burst
  logic [ REQ_IDX_W-1:0] out_tag;

  assign out_open = !s_axi_rvalid || s_axi_rready;
  assign take     = out_open && !burst_active ? grant : '0;

  // PICK
  logic  [REQ_IDX_W-1:0] pick_tag;
  logic  [   S_ID_W-1:0] pick_id;
  logic  [          7:0] pick_len;
  logic  [          1:0] pick_resp;
  logic                  pick_half;
  logic                  pick_zero;
  logic                  pick_byp;
  logic                  pick_full;
  line_t                 pick_store;
  line_t                 pick_line;

  always_comb begin
    pick_tag   = '0;
    pick_id    = '0;
    pick_len   = '0;
    pick_resp  = '0;
    pick_half  = 1'b0;
    pick_zero  = 1'b0;
    pick_store = '0;
    for (int i = 0; i < Entries; i++) begin
      if (grant[i]) begin
        pick_tag   = pick_tag | REQ_IDX_W'(i);
        pick_id    = pick_id | id[i];
        pick_len   = pick_len | len[i];
        pick_resp  = pick_resp | (zero_hit[i] ? AXI_RESP_OKAY : resp[i]);
        pick_half  = pick_half | half[i];
        pick_zero  = pick_zero | zero_hit[i] | (zero[i] & ~byp_hit[i] & ~full_hit[i]);
        pick_store = pick_store | line_store[i];
      end
    end
  end

  assign pick_byp  = |(grant & byp_hit);
  assign pick_full = |(grant & full_hit);

  always_comb begin
    if (pick_zero) begin
      pick_line = '0;
    end else if (pick_byp) begin
      pick_line = byp_data;
    end else if (pick_full) begin
      pick_line = full_data;
    end else begin
      pick_line = pick_store;
    end
  end

  // OUTPUT REGISTER
  logic load_new;
  logic load_next;

  assign load_next = out_open && burst_active;
  assign load_new  = out_open && !burst_active && |grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axi_rvalid <= 1'b0;
      burst_active <= 1'b0;
    end else if (out_open) begin
      s_axi_rvalid <= burst_active || |grant;
      if (load_next) begin
        burst_active <= burst_beat != burst_len;
      end else if (load_new) begin
        burst_active <= pick_len != '0;
      end
    end
  end

  // ID, response and LAST are reset too, so that they are known from reset on and not only with RVALID.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axi_rid   <= '0;
      s_axi_rresp <= '0;
      s_axi_rlast <= 1'b0;
    end else if (load_next) begin
      s_axi_rid   <= burst_id;
      s_axi_rresp <= burst_resp;
      s_axi_rlast <= burst_beat == burst_len;
    end else if (load_new) begin
      s_axi_rid   <= pick_id;
      s_axi_rresp <= pick_resp;
      s_axi_rlast <= pick_len == '0;
    end
  end

  // Beats past the second of an error burst are zero like the first two.
  always_ff @(posedge clk) begin
    if (load_next) begin
      s_axi_rdata <= burst_zero ? '0 : burst_rest;
      out_tag     <= burst_tag;
      burst_beat  <= burst_beat + 1'b1;
    end else if (load_new) begin
      s_axi_rdata <= pick_half ? pick_line[LINE_W-1:AXI_DATA_W] : pick_line[AXI_DATA_W-1:0];
      out_tag     <= pick_tag;
      burst_tag   <= pick_tag;
      burst_beat  <= 8'd1;
      burst_len   <= pick_len;
      burst_zero  <= pick_zero;
      burst_id    <= pick_id;
      burst_resp  <= pick_resp;
      burst_rest  <= pick_half ? pick_line[AXI_DATA_W-1:0] : pick_line[LINE_W-1:AXI_DATA_W];
    end
  end

  // The entry is freed at the handshake of its last beat.
  for (genvar i = 0; i < Entries; i++) begin : gen_free
    assign free[i] = s_axi_rvalid && s_axi_rready && s_axi_rlast && out_tag == REQ_IDX_W'(i);
  end

endmodule
