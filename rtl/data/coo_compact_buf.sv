// Set buffer of the compaction engine, packed in place one row of segments per cycle.
module coo_compact_buf
  import coo_pkg::*;
#(
    parameter  int unsigned SET_SEGS = SEGS,              // 8 in the proofs
    parameter  int unsigned ENTRIES  = WAYS * SB_LINES,
    parameter  int unsigned BITS     = SEG_BITS,          // bits of a segment
    localparam int unsigned IDX_W    = $clog2(SET_SEGS),
    localparam int unsigned ROWS     = SET_SEGS / BANKS,
    localparam int unsigned ROW_W    = $clog2(ROWS),
    localparam int unsigned BANK_W   = $clog2(BANKS),
    localparam int unsigned COUNT_W  = IDX_W + 1
) (
    input logic clk,
    input logic rst_n,
    // Background reads
    input logic [BANKS-1:0][ROW_W-1:0] read_row,
    input logic [BANKS-1:0] rvalid,
    input logic [BANKS-1:0][BITS-1:0] rdata,
    // Packing
    input logic pack_clear,
    input logic pack,
    input logic [ROW_W-1:0] pack_row,
    input logic [ENTRIES-1:0] live,
    input logic [ENTRIES-1:0][IDX_W-1:0] old_start,
    input logic [ENTRIES-1:0][SIZE_W-1:0] size,
    input logic [ENTRIES-1:0][IDX_W-1:0] new_start,
    input logic [COUNT_W-1:0] used,
    input logic [SIZE_W-1:0] held_size,
    input logic [RAW_SEGS*BITS-1:0] payload,
    output logic [ROWS-1:0] packed_rows,  // includes the row written this cycle
    // Background writes
    input logic [BANKS-1:0][ROW_W-1:0] write_row,
    input logic [BANKS-1:0][ROW_W-1:0] write_second_row,
    input logic [BANKS-1:0] write_second,  // late choice of the second row
    output logic [BANKS-1:0][BITS-1:0] wdata
);

  logic [SET_SEGS-1:0][BITS-1:0] segs;
  logic [BANKS-1:0][ROW_W-1:0] read_row_1;
  logic [BANKS-1:0][ROW_W-1:0] read_row_2;
  logic [ROWS-1:0] packed_q;

  logic pack_1;
  logic [ROW_W-1:0] row_1;
  logic [BANKS-1:0][ENTRIES-1:0] hit_1;
  logic [BANKS-1:0] pay_1;
  logic [BANKS-1:0][BANK_W-1:0] pay_seg_1;

  logic pack_2;
  logic [ROW_W-1:0] row_2;
  logic [BANKS-1:0] move_2;
  logic [BANKS-1:0][IDX_W-1:0] source_2;
  logic [BANKS-1:0] pay_2;
  logic [BANKS-1:0][BANK_W-1:0] pay_seg_2;

  logic [BANKS-1:0][BITS-1:0] pack_data;

  // READ RETURN ROWS
  always_ff @(posedge clk) begin
    read_row_1 <= read_row;
    read_row_2 <= read_row_1;
  end

  // PACK STAGE 1: LINE COVERING EACH NEW SEGMENT
  always_ff @(posedge clk) begin
    row_1 <= pack_row;
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [  IDX_W-1:0] seg;
      logic [COUNT_W-1:0] above_used;
      seg = {pack_row, BANK_W'(bank)};
      above_used = COUNT_W'(seg) - used;
      for (int i = 0; i < ENTRIES; i++) begin
        logic [IDX_W-1:0] offset;
        offset = seg - new_start[i];
        hit_1[bank][i] <= live[i] && size[i] != '0 && seg >= new_start[i]
            && COUNT_W'(offset) < COUNT_W'(size[i]);
      end
      pay_1[bank] <= COUNT_W'(seg) >= used && above_used < COUNT_W'(held_size);
      pay_seg_1[bank] <= above_used[BANK_W-1:0];
    end
  end

  // PACK STAGE 2: SOURCE SEGMENT
  always_ff @(posedge clk) begin
    row_2 <= row_1;
    pay_2 <= pay_1;
    pay_seg_2 <= pay_seg_1;
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [ IDX_W-1:0] base;
      logic [BANK_W-1:0] offset;
      base   = '0;
      offset = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (hit_1[bank][i]) begin
          base |= old_start[i];
          offset |= BANK_W'(bank) - new_start[i][BANK_W-1:0];
        end
      end
      move_2[bank]   <= |hit_1[bank];
      source_2[bank] <= base + IDX_W'(offset);
    end
  end

  // PACK STAGE 3: IN-PLACE MOVE
  // A packed segment never comes from below its new position, so rewriting rows in
  // ascending order reads only segments that still hold their old contents.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_pack_data
    assign pack_data[bank] = pay_2[bank] ? payload[pay_seg_2[bank]*BITS+:BITS]
        : segs[source_2[bank]];
  end

  for (genvar seg = 0; seg < SET_SEGS; seg++) begin : g_seg
    localparam int unsigned Bank = seg % BANKS;
    localparam int unsigned Row = seg / BANKS;

    always_ff @(posedge clk) begin
      if (rvalid[Bank] && read_row_2[Bank] == ROW_W'(Row)) begin
        segs[seg] <= rdata[Bank];
      end else if (pack_2 && row_2 == ROW_W'(Row) && (pay_2[Bank] || move_2[Bank])) begin
        segs[seg] <= pack_data[Bank];
      end
    end
  end

  // PACK PROGRESS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pack_1   <= 1'b0;
      pack_2   <= 1'b0;
      packed_q <= '0;
    end else begin
      pack_1 <= pack && !pack_clear;
      pack_2 <= pack_1 && !pack_clear;
      if (pack_clear) begin
        packed_q <= '0;
      end else begin
        packed_q <= packed_rows;
      end
    end
  end

  assign packed_rows = packed_q | (pack_2 ? ROWS'(1) << row_2 : '0);

  // ROW WRITE DATA
  // The row is the request of the next cycle, so its segment is taken as it will be after this
  // edge, with the same priority as the buffer update above. Both rows of a bank are read, and
  // the choice between them is the last select, because it arrives late.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_write
    logic [1:0][ROW_W-1:0] rows;
    logic [1:0][ BITS-1:0] words;

    assign rows = {write_second_row[bank], write_row[bank]};

    always_comb begin
      for (int choice = 0; choice < 2; choice++) begin
        if (rvalid[bank] && read_row_2[bank] == rows[choice]) begin
          words[choice] = rdata[bank];
        end else if (pack_2 && row_2 == rows[choice] && (pay_2[bank] || move_2[bank])) begin
          words[choice] = pack_data[bank];
        end else begin
          words[choice] = segs[{rows[choice], BANK_W'(bank)}];
        end
      end
    end

    assign wdata[bank] = write_second[bank] ? words[1] : words[0];
  end

endmodule
