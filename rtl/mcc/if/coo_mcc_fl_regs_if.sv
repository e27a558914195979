// Free-list set-up, software pushes and levels between the registers and the allocator.
interface coo_mcc_fl_regs_if;
  import coo_mcc_pkg::*;

  fl_cfg_t     [CLASSES-1:0]       cfg;
  logic        [CLASSES-1:0][31:0] low_water;

  logic                            count_wr_valid;  // sets the memory count, only while disabled
  class_t                          count_wr_class;
  logic        [31:0]              count_wr_value;
  logic        [CLASSES-1:0]       setup_wr;        // FL_BASE, FL_CAP or FL_COUNT written, in force next cycle

  logic                            push_valid;      // held until push_ready
  logic                            push_ready;
  logic                            push_ok;         // with push_ready: pushed, else refused
  class_t                          push_class;
  logic        [31:0]              push_value;

  logic        [CLASSES-1:0][31:0] mem_count;
  logic        [CLASSES-1:0][ 4:0] cached_count;
  logic        [CLASSES-1:0]       below_low;       // cached plus memory count under low_water
  logic        [CLASSES-1:0]       xfer_busy;       // a transfer of the list is in flight

  modport regs(
      output cfg,
      output low_water,
      output count_wr_valid,
      output count_wr_class,
      output count_wr_value,
      output setup_wr,
      output push_valid,
      input push_ready,
      input push_ok,
      output push_class,
      output push_value,
      input mem_count,
      input cached_count,
      input below_low,
      input xfer_busy
  );
  modport alloc(
      input cfg,
      input low_water,
      input count_wr_valid,
      input count_wr_class,
      input count_wr_value,
      input setup_wr,
      input push_valid,
      output push_ready,
      output push_ok,
      input push_class,
      input push_value,
      output mem_count,
      output cached_count,
      output below_low,
      output xfer_busy
  );
endinterface
