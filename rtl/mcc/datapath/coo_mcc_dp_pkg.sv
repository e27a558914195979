// Queue entries and beat arithmetic of the data path.
package coo_mcc_dp_pkg;
  import coo_pkg::AXI_DATA_W;
  import coo_pkg::AXI_STRB_W;
  import coo_pkg::SEG_BITS;
  import coo_pkg::SIZE_W;
  import coo_pkg::RAW_SEGS;
  import coo_pkg::line_t;
  import coo_mcc_pkg::*;

  // BEAT GEOMETRY
  localparam int unsigned BEAT_SEGS = AXI_DATA_W / SEG_BITS;  // 2
  localparam int unsigned SEG_STRB = SEG_BITS / 8;  // 16
  localparam int unsigned BEAT_IDX_W = 2;
  localparam int unsigned BEAT_OFFSET_W = $clog2(AXI_STRB_W);  // 5

  typedef logic [AXI_DATA_W-1:0] beat_t;
  typedef logic [AXI_STRB_W-1:0] beat_strb_t;
  typedef logic [BEAT_IDX_W-1:0] beat_idx_t;

  // QUEUE AND TABLE ENTRIES
  typedef struct packed {
    logic              repack;  // gather read of the repack engine
    logic              merge;   // old line of a partial write, else a read for R
    req_idx_t          tag;
    page_line_t        line;    // repack line
    mem_addr_t         addr;
    logic [SIZE_W-1:0] size;
  } dp_read_info_t;

  // The page is kept apart from the rest, because only the drain check reads it.
  typedef struct packed {
    page_t         page;
    dp_read_info_t info;
  } dp_read_t;

  typedef struct packed {
    logic       repack;  // write-out of the repack engine
    req_idx_t   tag;
    page_line_t line;
    page_t      page;
    mem_addr_t  addr;
  } dp_write_info_t;

  typedef struct packed {
    dp_write_info_t    info;
    logic [SIZE_W-1:0] size;
  } dp_write_head_t;

  typedef struct packed {
    dp_write_head_t head;
    line_t          payload;  // segment 0 in bits [127:0]
  } dp_write_t;

  // BURST ARITHMETIC
  // A line starts in the upper half of its first beat when address bit 4 is set.
  function automatic logic seg_offset(mem_addr_t addr);
    return addr[4];
  endfunction

  function automatic mem_addr_t burst_addr(mem_addr_t addr);
    return {addr[MEM_ADDR_W-1:BEAT_OFFSET_W], BEAT_OFFSET_W'(0)};
  endfunction

  // Beats minus one: (offset + size - 1) / 2, for 1 to 4 segments.
  function automatic logic [DN_LEN_W-1:0] burst_len(mem_addr_t addr, logic [SIZE_W-1:0] size);
    logic [SIZE_W:0] last_seg;
    last_seg = {1'b0, size} + {{SIZE_W{1'b0}}, seg_offset(addr)} - 1'b1;
    return DN_LEN_W'(last_seg >> 1);
  endfunction

  // Segments of a line that arrive before its last beat, in line order (at most 3).
  localparam int unsigned EARLY_SEGS = RAW_SEGS - 1;
  typedef logic [EARLY_SEGS-1:0][SEG_BITS-1:0] early_segs_t;

  // Line segment held by half h of beat index, or an index past the early segments.
  function automatic int early_index(beat_idx_t index, int h, logic offset);
    return BEAT_SEGS * int'(index) + h - int'(offset);
  endfunction

  // Line in segment order from the early segments and the last beat, segments past size cleared.
  function automatic line_t align_line(beat_t last_beat, early_segs_t early, beat_idx_t last_index,
                                       logic offset, logic [SIZE_W-1:0] size);
    line_t line;
    for (int j = 0; j < RAW_SEGS; j++) begin
      int position;
      logic [SEG_BITS-1:0] segment;
      position = j + int'(offset);
      if (position / BEAT_SEGS == int'(last_index)) begin
        segment = last_beat[SEG_BITS*(position%BEAT_SEGS)+:SEG_BITS];
      end else if (position / BEAT_SEGS < int'(last_index) && j < EARLY_SEGS) begin
        segment = early[j];
      end else begin
        segment = '0;
      end
      line[SEG_BITS*j+:SEG_BITS] = (SIZE_W'(j) < size) ? segment : '0;
    end
    return line;
  endfunction

  // One write beat of a line placed at its byte lanes, with strobes on its segments only.
  function automatic beat_t place_beat(line_t payload, beat_idx_t index, logic offset);
    logic [BEAT_SEGS*(2**BEAT_IDX_W)-1:0][SEG_BITS-1:0] window;
    beat_t beat;
    window = '0;
    for (int j = 0; j < RAW_SEGS; j++) window[j+int'(offset)] = payload[SEG_BITS*j+:SEG_BITS];
    for (int h = 0; h < BEAT_SEGS; h++) beat[SEG_BITS*h+:SEG_BITS] = window[BEAT_SEGS*index+h];
    return beat;
  endfunction

  function automatic beat_strb_t place_strb(beat_idx_t index, logic offset,
                                            logic [SIZE_W-1:0] size);
    beat_strb_t strb;
    for (int h = 0; h < BEAT_SEGS; h++) begin
      logic [SIZE_W:0] position;
      logic covered;
      position = (SIZE_W + 1)'(BEAT_SEGS * int'(index) + h);
      covered = position >= {{SIZE_W{1'b0}}, offset} &&
          position < {1'b0, size} + {{SIZE_W{1'b0}}, offset};
      strb[SEG_STRB*h+:SEG_STRB] = {SEG_STRB{covered}};
    end
    return strb;
  endfunction

endpackage
