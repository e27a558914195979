// Stage records and entry helpers of the metadata pipeline.
package coo_mcc_md_pkg;
  import coo_pkg::SIZE_W;
  import coo_pkg::line_t;
  import coo_mcc_pkg::*;

  localparam int unsigned GROUPS = 8;
  localparam int unsigned GROUP_LINES = PAGE_LINES / GROUPS;
  localparam int unsigned GROUP_SUM_W = 6;  // 0 to 32 segments
  localparam int unsigned RRPV_W = 2;
  localparam int unsigned WB_IDX_W = 2;
  localparam int unsigned MD_POS_W = MD_SET_W + MD_WAY_W;
  localparam int unsigned MD_LINE_W = 512;
  localparam int unsigned MD_BEAT_W = 256;
  localparam int unsigned MD_PAD_W = MD_LINE_W - MD_ENTRY_W;
  localparam int unsigned DELTA_W = SIZE_W + 1;

  localparam logic [RRPV_W-1:0] RRPV_INSERT = 2'd2;
  localparam logic [RRPV_W-1:0] RRPV_MAX = 2'd3;

  // Downstream IDs of the metadata client
  localparam logic [DN_ID_W-1:0] FORMAT_ID = 4'd8;

  typedef logic [MD_SET_W-1:0] md_set_t;
  typedef logic [MD_TAG_W-1:0] md_tag_t;
  typedef logic [MD_WAY_W-1:0] md_way_t;
  typedef logic [MD_MSHR_W-1:0] mshr_idx_t;
  typedef logic [WB_IDX_W-1:0] wb_idx_t;
  typedef logic [PAGE_SEG_W-1:0] seg_count_t;

  typedef enum logic [2:0] {
    MD_LOOKUP     = 3'd0,
    MD_INSTALL    = 3'd1,  // fill data from an MSHR
    MD_RP_INSTALL = 3'd2,  // new entry from the repack engine
    MD_RP_UNLOCK  = 3'd3,
    MD_FLUSH      = 3'd4   // write back one dirty way
  } md_kind_t;

  typedef enum logic [1:0] {
    CASE_NONE    = 2'd0,  // read, or zero write to an unmapped page
    CASE_INPLACE = 2'd1,
    CASE_INFL    = 2'd2,
    CASE_REPACK  = 2'd3
  } md_case_t;

  // STAGE RECORD
  typedef struct packed {
    logic              valid;
    md_kind_t          kind;
    mop_kind_t         mop;
    req_idx_t          tag;
    page_t             page;
    page_line_t        line;
    logic [SIZE_W-1:0] size;
    line_t             payload;
    md_entry_t         entry;    // installs carry theirs from M0, the others from M1
    logic              dirty;    // install taken back from the write-back buffer
    mshr_idx_t         mshr;
    md_way_t           way;      // flush walk position
  } md_op_t;

  // Update of one line by a write, forwarded to younger ops of the page
  typedef struct packed {
    logic                      valid;
    logic                      infl;
    page_line_t                line;
    logic [SIZE_W-1:0]         size;
    logic [INFL_IDX_W-1:0]     infl_idx;
    logic signed [DELTA_W-1:0] delta;     // new size minus old STORED
  } md_patch_t;

  typedef struct packed {
    logic              locked;
    logic              zero;        // read of a zero line or unmapped page
    md_case_t          wcase;
    seg_count_t        offset;      // line location in segments from the block start
    logic [SIZE_W-1:0] size;
    class_t            need_class;
  } md_plan_t;

  // HELPERS
  function automatic md_entry_t apply_patch(md_entry_t entry, md_patch_t patch);
    md_entry_t result;
    result = entry;
    if (patch.valid) begin
      result.stored[patch.line] = patch.size;
      if (patch.infl) begin
        result.infl[patch.infl_idx].valid = 1'b1;
        result.infl[patch.infl_idx].line  = patch.line;
      end
    end
    return result;
  endfunction

  function automatic md_set_t page_set(page_t page);
    return page[MD_SET_W-1:0];
  endfunction

  function automatic md_tag_t page_tag(page_t page);
    return page[PAGE_W-1:MD_SET_W];
  endfunction

  function automatic mem_addr_t entry_addr(mem_addr_t base, page_t page);
    return base + {6'd0, page, 6'd0};
  endfunction

endpackage
