// Request table entry states, shared by the table and its parts.
package coo_fe_pkg;

  typedef enum logic [3:0] {
    ST_IDLE   = 4'd0,
    ST_WAIT   = 4'd1,  // waiting for issue, W data or a retry condition
    ST_ISSUE  = 4'd2,  // in the issue register or the tag pipeline
    ST_MISS   = 4'd3,  // taken by an MSHR, answer pending
    ST_MERGE  = 4'd4,  // partial write between its two passes
    ST_ENGINE = 4'd5,  // held by the compaction engine
    ST_RET    = 4'd6,  // error read placed in an R slot, freed next cycle
    ST_DONE   = 4'd7,  // write done, B not yet sent
    ST_BRESP  = 4'd8   // B presented
  } entry_state_t;

endpackage
