// Request table entry states of the compression controller's front end.
package coo_mcc_fe_pkg;

  typedef enum logic [2:0] {
    ST_FREE   = 3'd0,
    ST_WDATA  = 3'd1,  // write waiting for its W beats
    ST_WAIT   = 3'd2,  // waiting for issue, a line hazard or a retry condition
    ST_LOOKUP = 3'd3,  // in the issue register or the metadata pipeline
    ST_DATA   = 3'd4,  // waiting for the line, the old line or the write completion
    ST_COMP   = 3'd5,  // line waiting for or inside the compressor
    ST_RESP   = 3'd6,  // response known, waiting for the R or B register
    ST_OUT    = 3'd7   // last beat or B loaded, freed at its handshake
  } fe_state_t;

endpackage
