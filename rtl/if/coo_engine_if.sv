// Hand-off of an operation that found no run from T4 to the compaction engine.
interface coo_engine_if;
  import coo_pkg::*;

  logic      handoff_valid;
  op_t       handoff_op;
  set_tags_t handoff_tags;
  free_map_t handoff_free;
  logic      idle;           // can take a hand-off

  modport pipe(output handoff_valid, output handoff_op, output handoff_tags, output handoff_free, input idle);
  modport engine(input handoff_valid, input handoff_op, input handoff_tags, input handoff_free, output idle);
endinterface
