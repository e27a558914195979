// Hand-off of an operation that found no run from T4 to the compaction engine.
interface coo_engine_if;
  import coo_pkg::*;

  localparam int unsigned SUB_W = $clog2(SUBARRAYS);

  logic                      handoff_valid;
  op_t                       handoff_op;
  set_tags_t                 handoff_tags;
  free_map_t                 handoff_free;
  logic                      idle;  // can take a hand-off
  op_src_t                   turn_src;  // only this source may hand off while turn_valid
  logic                      turn_valid;
  logic                      next_valid;  // foreground access of the next cycle
  logic      [    SUB_W-1:0] next_sub_base;  // its set modulo 64, the sub-array of row 0
  logic      [SEG_IDX_W-1:0] next_start;
  logic      [   SIZE_W-1:0] next_size;
  logic                      set_busy;  // an op of the reserved set may still change its state

  modport pipe(
      output handoff_valid,
      output handoff_op,
      output handoff_tags,
      output handoff_free,
      input idle,
      input turn_src,
      input turn_valid,
      output next_valid,
      output next_sub_base,
      output next_start,
      output next_size,
      output set_busy
  );
  modport engine(
      input handoff_valid,
      input handoff_op,
      input handoff_tags,
      input handoff_free,
      output idle,
      output turn_src,
      output turn_valid,
      input next_valid,
      input next_sub_base,
      input next_start,
      input next_size,
      input set_busy
  );
endinterface
