// W data RAM, the merge of partial writes and the compressor request.
module coo_mcc_fe_comp
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // W beats
    input logic                  beat_valid,
    input logic [ REQ_IDX_W-1:0] beat_entry,
    input logic                  beat_half,
    input logic [AXI_DATA_W-1:0] beat_data,
    input logic [AXI_STRB_W-1:0] beat_strb,

    // Entries waiting for compression
    input  logic       [REQ_ENTRIES-1:0] grant,
    output logic       [REQ_ENTRIES-1:0] take,
    input  logic       [REQ_ENTRIES-1:0] old_zero,
    input  line_strb_t [REQ_ENTRIES-1:0] strb,
    input  line_t      [REQ_ENTRIES-1:0] line_store,

    // Compressor
    output logic      comp_valid,
    output comp_req_t comp_req
);

  localparam int unsigned Entries = REQ_ENTRIES;

  // W DATA
  line_t beat_bits;
  line_t wdata;
  logic [REQ_IDX_W-1:0] pick_tag;

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      beat_bits[8*b+:8] = {8{(beat_half ? b >= AXI_STRB_W : b < AXI_STRB_W)
          && beat_strb[b%AXI_STRB_W]}};
    end
  end

  always_comb begin
    pick_tag = '0;
    for (int i = 0; i < Entries; i++) begin
      if (grant[i]) pick_tag = pick_tag | REQ_IDX_W'(i);
    end
  end

  // The pick is registered before the RAM read, which keeps the age matrix off the macro pins.
  logic                 read_valid;
  logic [REQ_IDX_W-1:0] read_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= |grant;
    end
  end

  always_ff @(posedge clk) begin
    if (|grant) read_tag <= pick_tag;
  end

  coo_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(LINE_W)
  ) u_wdata_ram (
      .clk    (clk),
      .rd_en  (read_valid),
      .rd_addr(read_tag),
      .rd_data(wdata),
      .wr_en  (beat_valid),
      .wr_addr(beat_entry),
      .wr_data({beat_data, beat_data}),
      .wr_mask(beat_bits)
  );

  // The compressor takes a request every cycle, so every grant is taken.
  assign take = grant;

  // MERGE
  logic                  merge_valid;
  logic  [REQ_IDX_W-1:0] merge_tag;
  line_t                 merged;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_valid <= 1'b0;
    end else begin
      merge_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) merge_tag <= read_tag;
  end

  // Bytes without a strobe hold stale W data, so they take the old line or zero.
  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      merged[8*b+:8] = strb[merge_tag][b] ? wdata[8*b+:8]
          : (old_zero[merge_tag] ? 8'h00 : line_store[merge_tag][8*b+:8]);
    end
  end

  // COMPRESSOR REQUEST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      comp_valid <= 1'b0;
    end else begin
      comp_valid <= merge_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (merge_valid) begin
      comp_req.data    <= merged;
      comp_req.dst     <= CDST_WRITE;
      comp_req.dst_idx <= TAG_ID_W'(merge_tag);
    end
  end

endmodule
