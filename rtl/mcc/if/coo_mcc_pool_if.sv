// Block pops and pushes of the repack engine, and the free-list levels the pipeline checks.
interface coo_mcc_pool_if;
  import coo_mcc_pkg::*;

  logic                 pop_valid;  // held until pop_ack
  class_t               pop_class;  // smallest class that will do
  logic                 pop_ack;
  block_t               pop_block;
  class_t               pop_got_class;

  logic                 push_valid;
  logic                 push_ready;
  block_t               push_block;
  class_t               push_class;

  logic [CLASSES-1:0]   avail;      // a cached block can be popped now
  logic [CLASSES-1:0]   empty;      // no block cached or in memory, and no refill in flight
  logic                 refilling;  // a refill of any list is in flight

  modport alloc(
      input pop_valid,
      input pop_class,
      output pop_ack,
      output pop_block,
      output pop_got_class,
      input push_valid,
      output push_ready,
      input push_block,
      input push_class,
      output avail,
      output empty,
      output refilling
  );
  modport repack(
      output pop_valid,
      output pop_class,
      input pop_ack,
      input pop_block,
      input pop_got_class,
      output push_valid,
      input push_ready,
      output push_block,
      output push_class
  );
  modport observer(input avail, input empty, input refilling);
endinterface
