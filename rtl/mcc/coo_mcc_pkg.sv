// Shared widths, metadata format and unit transaction types of the compression controller.
package coo_mcc_pkg;
  import coo_pkg::SIZE_W;
  import coo_pkg::line_t;

  // ADDRESS FIELDS
  localparam int unsigned MEM_ADDR_W = 40;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned PAGE_W = MEM_ADDR_W - PAGE_OFFSET_W;  // 28
  localparam int unsigned PAGE_LINES = 64;
  localparam int unsigned PAGE_LINE_W = 6;
  localparam int unsigned PAGE_COUNT_W = PAGE_W + 1;  // up to 2^28 pages
  localparam int unsigned SEG_BYTES = 16;
  localparam int unsigned PAGE_SEG_W = 9;  // 0 to 256 segments
  localparam int unsigned BLOCK_W = 31;
  localparam int unsigned BLOCK_SHIFT = 9;  // block numbers count 512-byte units
  localparam int unsigned CLASSES = 4;
  localparam int unsigned CLASS_W = 2;
  localparam int unsigned INFL_SLOTS = 8;
  localparam int unsigned INFL_IDX_W = 3;
  localparam int unsigned MD_LINE_BEATS = 2;

  typedef logic [MEM_ADDR_W-1:0] mem_addr_t;
  typedef logic [PAGE_W-1:0] page_t;
  typedef logic [PAGE_LINE_W-1:0] page_line_t;
  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [CLASS_W-1:0] class_t;  // 0: 512 B, 1: 1 KiB, 2: 2 KiB, 3: 4 KiB
  typedef logic [PAGE_COUNT_W-1:0] page_count_t;

  localparam class_t CLASS_FIXED = 2'd3;  // 4 KiB, every slot 4 segments

  function automatic page_t addr_page(mem_addr_t addr);
    return addr[PAGE_OFFSET_W+:PAGE_W];
  endfunction

  function automatic page_line_t addr_page_line(mem_addr_t addr);
    return addr[6+:PAGE_LINE_W];
  endfunction

  // METADATA ENTRY
  // Packed from bit 0 upwards as it lies in memory: mapped [0], class [2:1], block [33:3],
  // stored[i] at [34+3i+:3], slot[i] at [226+3i+:3], infl[k] at [418+7k+:7]; bits [511:474] are zero.
  typedef struct packed {
    logic       valid;
    page_line_t line;
  } infl_t;

  typedef struct packed {
    infl_t [INFL_SLOTS-1:0]             infl;
    logic  [PAGE_LINES-1:0][SIZE_W-1:0] slot;
    logic  [PAGE_LINES-1:0][SIZE_W-1:0] stored;
    block_t                             block;
    class_t                             cls;
    logic                               mapped;
  } md_entry_t;

  localparam int unsigned MD_ENTRY_W = $bits(md_entry_t);  // 474

  // CONFIGURATION FROM THE REGISTERS
  typedef struct packed {
    logic        enable;
    logic        comp_en;
    mem_addr_t   md_base;     // 64-byte aligned
    page_count_t page_count;
  } mcc_cfg_t;

  typedef struct packed {
    mem_addr_t   base;  // 32-byte aligned
    logic [31:0] cap;   // entries
  } fl_cfg_t;

  // REQUEST TABLE AND METADATA QUEUES
  localparam int unsigned REQ_ENTRIES = 32;
  localparam int unsigned REQ_IDX_W = 5;
  localparam int unsigned MD_SETS = 128;
  localparam int unsigned MD_SET_W = 7;
  localparam int unsigned MD_WAYS = 4;
  localparam int unsigned MD_WAY_W = 2;
  localparam int unsigned MD_TAG_W = PAGE_W - MD_SET_W;  // 21
  localparam int unsigned MD_MSHRS = 8;
  localparam int unsigned MD_MSHR_W = 3;
  localparam int unsigned MD_WB_SLOTS = 4;
  localparam int unsigned FL_CACHE_ENTRIES = 16;
  localparam int unsigned FL_BEAT_WORDS = 8;

  typedef logic [REQ_IDX_W-1:0] req_idx_t;

  // LOOKUPS FROM THE FRONT END
  typedef enum logic [1:0] {
    MOP_READ  = 2'd0,  // read, line to the R return
    MOP_MREAD = 2'd1,  // old line of a partial write, to the merge
    MOP_WRITE = 2'd2   // compressed full line
  } mop_kind_t;

  typedef struct packed {
    mop_kind_t         kind;
    req_idx_t           tag;      // request table entry
    page_t             page;
    page_line_t        line;
    logic [SIZE_W-1:0] size;     // writes: compressed size
    line_t             payload;  // writes: segment 0 in bits [127:0]
  } mcc_lookup_t;

  // LOOKUP RESULTS
  typedef enum logic [2:0] {
    MRES_ISSUED = 3'd0,  // data path access queued, completion from the data path
    MRES_ZERO   = 3'd1,  // read or merge read of a zero line, no access
    MRES_DONE   = 3'd2,  // write complete with no data access
    MRES_REPACK = 3'd3,  // write taken by the repack engine, completion from the engine
    MRES_REPLAY = 3'd4,  // retry once the reason's condition clears
    MRES_ERROR  = 3'd5   // answer with resp
  } mres_kind_t;

  typedef enum logic [2:0] {
    MRSN_NONE        = 3'd0,
    MRSN_MD_MISS     = 3'd1,  // waits for metadata MSHR mshr
    MRSN_MSHR_FULL   = 3'd2,  // no free metadata MSHR
    MRSN_LOCKED      = 3'd3,  // page locked by a repack
    MRSN_REPACK_BUSY = 3'd4,  // repack engine holds another page
    MRSN_POOL_WAIT   = 3'd5   // no cached block yet, a refill is in flight
  } mrsn_t;

  typedef struct packed {
    req_idx_t                tag;
    mres_kind_t             res;
    mrsn_t                  reason;
    logic [MD_MSHR_W-1:0]   mshr;
    logic [1:0]             resp;
  } mcc_result_t;

  // Replayed requests retry on these levels, never on one-cycle events.
  typedef struct packed {
    logic [MD_MSHRS-1:0] mshr_busy;
    logic [MD_MSHRS-1:0] mshr_err;     // last fill of the MSHR failed, held until it is reused
    logic                mshr_full;
    logic                lock_valid;
    page_t               lock_page;
    logic                repack_busy;
    logic                pool_refilling;
  } mcc_retry_t;

  // COMPLETIONS TO THE FRONT END
  typedef struct packed {
    req_idx_t    tag;
    logic [1:0] resp;
  } mcc_done_t;

  // DATA PATH COMMANDS
  typedef enum logic [1:0] {
    DPD_READ  = 2'd0,  // line to the decompressor for the R return
    DPD_MERGE = 2'd1,  // old line to the decompressor for the merge
    DPD_WRITE = 2'd2   // payload write, completion to the front end
  } dp_dst_t;

  typedef struct packed {
    dp_dst_t           dst;
    req_idx_t           tag;
    page_t             page;     // for the repack drain
    mem_addr_t         addr;     // first segment, 16-byte aligned
    logic [SIZE_W-1:0] size;     // 1 to 4 segments
    line_t             payload;  // writes
  } dp_cmd_t;

  typedef struct packed {
    logic              write;    // write-out, else gather read
    page_line_t        line;
    mem_addr_t         addr;
    logic [SIZE_W-1:0] size;
    line_t             payload;
  } rp_dp_cmd_t;

  typedef struct packed {
    page_line_t line;
    line_t      payload;  // segment order, segments past the size read as zero
    logic [1:0] resp;
  } rp_gather_t;

  // REPACK
  typedef struct packed {
    req_idx_t           tag;
    page_t             page;
    page_line_t        line;
    logic [SIZE_W-1:0] size;
    line_t             payload;
    md_entry_t         entry;       // entry before the write, taken with the lock
    class_t            need_class;  // smallest class that holds the new packed area
  } rp_trigger_t;

  typedef enum logic {
    RPOP_INSTALL = 1'b0,  // write the new entry and unlock
    RPOP_UNLOCK  = 1'b1   // abandon, entry unchanged
  } rp_op_kind_t;

  typedef struct packed {
    rp_op_kind_t kind;
    page_t       page;
    md_entry_t   entry;
  } rp_op_t;

  // ERRORS AND EVENTS
  typedef enum logic [3:0] {
    ERR_NONE         = 4'd0,
    ERR_DATA_READ    = 4'd1,
    ERR_DATA_WRITE   = 4'd2,
    ERR_MD_FILL      = 4'd3,
    ERR_MD_WRITEBACK = 4'd4,
    ERR_REPACK_READ  = 4'd5,
    ERR_REPACK_WRITE = 4'd6,
    ERR_POOL_EMPTY   = 4'd7,
    ERR_PUSH_REFUSED = 4'd8,
    ERR_FREE_LIST    = 4'd9
  } err_code_t;

  typedef struct packed {
    logic      valid;
    err_code_t code;
    mem_addr_t addr;
  } mcc_err_t;

  typedef struct packed {
    logic md_hit;
    logic md_miss;
    logic inflation;
    logic repack;
    logic pool_empty;
    logic map_valid;    // a page took a block of map_class
    class_t map_class;
    logic unmap_valid;  // a page gave back a block of unmap_class
    class_t unmap_class;
  } mcc_count_t;

  // DOWNSTREAM CLIENTS
  localparam int unsigned DN_ID_W = 4;  // client-local ID
  localparam int unsigned DN_LEN_W = 2;  // beats minus one, up to 3 beats
  localparam int unsigned MCC_M_ID_W = 6;
  typedef enum logic [1:0] {
    DN_CLIENT_DATA = 2'd0,
    DN_CLIENT_META = 2'd1,
    DN_CLIENT_POOL = 2'd2
  } dn_client_t;

  // CLASS RULES
  function automatic logic [PAGE_SEG_W+4-1:0] class_bytes(class_t cls);
    return (PAGE_SEG_W + 4)'(512) << cls;
  endfunction

  function automatic class_t class_for_segments(logic [PAGE_SEG_W-1:0] segments);
    if (segments <= 9'd32) return 2'd0;
    if (segments <= 9'd64) return 2'd1;
    if (segments <= 9'd128) return 2'd2;
    return CLASS_FIXED;
  endfunction

endpackage
