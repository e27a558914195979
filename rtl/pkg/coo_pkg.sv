// Shared widths, encodings and transaction types of the compressed LLC slice.
package coo_pkg;

  // ORGANIZATION
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned LINE_W = 512;
  localparam int unsigned OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - OFFSET_W;  // 34
  localparam int unsigned SB_LINES = 4;
  localparam int unsigned SB_LINE_W = 2;
  // Layout at reduced size defines COO_SET_W, which also sets the sub-array depth below.
`ifdef COO_SET_W
  localparam int unsigned SET_W = `COO_SET_W;
`else
  localparam int unsigned SET_W = 10;
`endif
  localparam int unsigned SETS = 1 << SET_W;
  localparam int unsigned TAG_W = LINE_ADDR_W - SB_LINE_W - SET_W;  // 22
  localparam int unsigned WAYS = 8;
  localparam int unsigned WAY_W = 3;
  localparam int unsigned SEGS = 64;
  localparam int unsigned SEG_IDX_W = 6;
  localparam int unsigned SEG_BITS = 128;
  localparam int unsigned SIZE_W = 3;
  localparam int unsigned RAW_SEGS = 4;
  localparam int unsigned BANKS = 4;
  localparam int unsigned SUBARRAYS = 64;
  localparam int unsigned SUB_ROWS = SETS * SEGS / (BANKS * SUBARRAYS);
  localparam int unsigned RRPV_W = 2;
  localparam logic [RRPV_W-1:0] RRPV_MAX = 2'd3;
  localparam logic [RRPV_W-1:0] RRPV_INSERT = 2'd2;

  // UPSTREAM AND DOWNSTREAM PORTS
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned S_ID_W = 8;
  localparam int unsigned M_ID_W = 5;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // QUEUES AND CREDITS
  localparam int unsigned RT_ENTRIES = 64;
  localparam int unsigned RT_IDX_W = 6;
  localparam int unsigned WBUF_LINES = 16;
  localparam int unsigned WBUF_IDX_W = 4;
  localparam int unsigned R_SLOTS = 16;
  localparam int unsigned R_SLOT_W = 4;
  localparam int unsigned CQ_ENTRIES = 4;
  localparam int unsigned MSHRS = 32;
  localparam int unsigned MSHR_IDX_W = 5;
  localparam int unsigned MSHR_TARGETS = 4;
  localparam int unsigned WB_SLOTS = 16;
  localparam int unsigned WB_IDX_W = 4;
  localparam int unsigned WB_CNT_W = 5;
  localparam int unsigned WB_FILL_RESV_MAX = 12;
  localparam int unsigned WB_POOL = WB_SLOTS - WB_FILL_RESV_MAX;
  localparam int unsigned TAG_ID_W = 6;

  // ADDRESS FIELDS
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [SET_W-1:0] set_idx_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [LINE_W-1:0] line_t;
  typedef logic [LINE_BYTES-1:0] line_strb_t;
  typedef logic [SEGS-1:0] free_map_t;

  function automatic set_idx_t addr_set(line_addr_t addr);
    return addr[SB_LINE_W+:SET_W];
  endfunction

  function automatic tag_t addr_tag(line_addr_t addr);
    return addr[SB_LINE_W+SET_W+:TAG_W];
  endfunction

  function automatic logic [SB_LINE_W-1:0] addr_sb_line(line_addr_t addr);
    return addr[SB_LINE_W-1:0];
  endfunction

  // SET STATE
  typedef struct packed {
    logic valid;
    logic dirty;
    logic [SEG_IDX_W-1:0] start;
    logic [SIZE_W-1:0] size;
  } line_state_t;

  // A super-block is resident while any of its lines is valid.
  typedef struct packed {
    tag_t tag;
    logic [RRPV_W-1:0] rrpv;
    line_state_t [SB_LINES-1:0] lines;
  } sblock_t;

  typedef sblock_t [WAYS-1:0] set_tags_t;

  localparam int unsigned SBLOCK_W = $bits(sblock_t);  // 68
  localparam int unsigned SET_TAGS_W = $bits(set_tags_t);  // 544

  // COMPRESSION ENCODINGS
  // The header occupies payload bits [2:0] of two- and three-segment lines.
  typedef enum logic [2:0] {
    ENC_B8D1 = 3'd0,
    ENC_B8D2 = 3'd1,
    ENC_B4D1 = 3'd2,
    ENC_B8D4 = 3'd3,
    ENC_B4D2 = 3'd4,
    ENC_B2D1 = 3'd5
  } bdi_enc_t;

  localparam logic [SIZE_W-1:0] SIZE_ZERO = 3'd0;
  localparam logic [SIZE_W-1:0] SIZE_REP8 = 3'd1;
  localparam logic [SIZE_W-1:0] SIZE_RAW = 3'd4;

  // PIPELINE OPERATIONS
  typedef enum logic [2:0] {
    SRC_INIT = 3'd0,
    SRC_ENGINE = 3'd1,
    SRC_COMMIT = 3'd2,
    SRC_MSHR = 3'd3,
    SRC_MAINT = 3'd4,
    SRC_FRONT = 3'd5
  } op_src_t;

  typedef enum logic [3:0] {
    OP_INIT = 4'd0,
    OP_EVICT = 4'd1,
    OP_PLACE = 4'd2,
    OP_LOCK = 4'd3,
    OP_CCOMMIT = 4'd4,
    OP_COMMIT = 4'd5,
    OP_INSTALL = 4'd6,
    OP_RELEASE = 4'd7,
    OP_MAINT = 4'd8,
    OP_READ = 4'd9,
    OP_WRITE = 4'd10,
    OP_PWRITE = 4'd11
  } op_kind_t;

  typedef enum logic [1:0] {
    EVICT_LINE = 2'd0,
    EVICT_SBLOCK = 2'd1
  } evict_mode_t;

  typedef struct packed {
    op_kind_t kind;
    op_src_t src;                 // source that receives the resolution
    logic [TAG_ID_W-1:0] tag_id;  // request table entry or MSHR index
    logic [R_SLOT_W-1:0] rslot;   // reads: reserved R slot
    logic [S_ID_W-1:0] axi_id;    // reads: same-ID replay check
    line_addr_t addr;
    logic [SIZE_W-1:0] size;      // compressed size of data
    line_t data;                  // compressed payload, or raw W data of a partial write
    line_strb_t strb;             // partial write byte strobes
    logic dirty;                  // INSTALL and PLACE: store the line dirty
    logic flush;                  // MAINT: invalidate after write-back
    logic [WAY_W-1:0] way;        // MAINT: way to clean or flush
    evict_mode_t evict_mode;      // EVICT: victim choice
    op_kind_t orig_kind;          // PLACE: kind of the operation held by the engine
  } op_t;

  // RESOLUTIONS
  typedef enum logic [2:0] {
    RES_DONE = 3'd0,        // write placed, or a non-request operation finished
    RES_HIT = 3'd1,         // read hit, line follows on the read return
    RES_MISS = 3'd2,        // read or partial write taken by an MSHR
    RES_MERGE_READ = 3'd3,  // partial write hit, old line follows to the merge path
    RES_ENGINE = 3'd4,      // handed to the compaction engine
    RES_REPLAY = 3'd5
  } res_kind_t;

  typedef enum logic [3:0] {
    RSN_NONE = 4'd0,
    RSN_MSHR_FULL = 4'd1,      // no free MSHR
    RSN_MSHR_BUSY = 4'd2,      // line owned by MSHR res.mshr_idx (write, or read with full targets)
    RSN_WB_POOL = 4'd3,        // not enough eviction pool slots
    RSN_ENGINE_BUSY = 4'd4,    // compaction engine holds another operation
    RSN_SET_LOCKED = 4'd5,     // set locked or reserved by the engine
    RSN_SAME_ID = 4'd6,        // older read with the same ID missed or replayed
    RSN_NO_RESV = 4'd7         // INSTALL without a fill reservation for a dirty victim
  } rsn_t;

  typedef struct packed {
    logic valid;
    op_src_t src;
    op_kind_t kind;
    logic [TAG_ID_W-1:0] tag_id;
    res_kind_t res;
    rsn_t reason;
    logic [MSHR_IDX_W-1:0] mshr_idx;
    logic [SIZE_W-1:0] size;         // hits: stored size of the line
    line_addr_t addr;
  } res_t;

  // DATA ARRAY ACCESS
  typedef enum logic [1:0] {
    DST_NONE = 2'd0,
    DST_R = 2'd1,      // read hit into R slot dst_idx
    DST_MERGE = 2'd2,  // partial write old line, request table entry dst_idx
    DST_WB = 2'd3      // dirty victim into write-back entry dst_idx
  } data_dst_t;

  // A pass-through is a write whose data skip the macros and come back on the read return.
  typedef struct packed {
    logic pass;           // with write and dst DST_WB
    logic write;
    set_idx_t set;
    logic [SEG_IDX_W-1:0] start;
    logic [SIZE_W-1:0] size;
    line_t data;          // segment order, segment 0 in bits [127:0]
    data_dst_t dst;
    logic [TAG_ID_W-1:0] dst_idx;
  } fg_req_t;

  typedef struct packed {
    line_t data;          // segment order, segments past size read as zero
    logic [SIZE_W-1:0] size;
    data_dst_t dst;
    logic [TAG_ID_W-1:0] dst_idx;
  } rd_ret_t;

  typedef struct packed {
    line_t data;          // uncompressed line
    data_dst_t dst;
    logic [TAG_ID_W-1:0] dst_idx;
  } line_out_t;

  // COMPRESSOR TRAFFIC
  typedef enum logic [1:0] {
    CDST_WRITE = 2'd0,   // full-line write, W buffer line dst_idx
    CDST_COMMIT = 2'd1,  // merged partial write, request table entry dst_idx
    CDST_FILL = 2'd2     // fill payload, MSHR dst_idx
  } comp_dst_t;

  typedef struct packed {
    line_t data;
    comp_dst_t dst;
    logic [TAG_ID_W-1:0] dst_idx;
  } comp_req_t;

  typedef struct packed {
    line_t payload;
    logic [SIZE_W-1:0] size;
    comp_dst_t dst;
    logic [TAG_ID_W-1:0] dst_idx;
  } comp_res_t;

  // CONFIGURATION AND EVENTS
  typedef struct packed {
    logic alloc_en;
    logic comp_en;
    logic compact_en;
  } cfg_t;

endpackage
