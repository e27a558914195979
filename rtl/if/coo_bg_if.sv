// Background data array port of the compaction engine, one row per bank.
interface coo_bg_if;
  import coo_pkg::*;

  localparam int unsigned SET_ROW_W = 4;

  logic     [BANKS-1:0]                 valid;
  logic     [BANKS-1:0]                 write;
  logic     [BANKS-1:0]                 force_grant;  // last remaining row was refused
  set_idx_t                             set;
  logic     [BANKS-1:0][SET_ROW_W-1:0]  row;
  logic     [BANKS-1:0]                 next_valid;   // request of the next cycle
  logic     [BANKS-1:0]                 next_write;
  logic     [BANKS-1:0]                 next_force_grant;
  logic     [BANKS-1:0][SET_ROW_W-1:0]  next_row;
  logic     [BANKS-1:0][SEG_BITS-1:0]   next_wdata;
  logic     [BANKS-1:0]                 grant;
  logic     [BANKS-1:0]                 rvalid;       // two cycles after a granted read
  logic     [BANKS-1:0][SEG_BITS-1:0]   rdata;

  modport engine(
      output valid,
      output write,
      output force_grant,
      output set,
      output row,
      output next_valid,
      output next_write,
      output next_force_grant,
      output next_row,
      output next_wdata,
      input grant,
      input rvalid,
      input rdata
  );
  modport data(
      input valid,
      input write,
      input force_grant,
      input set,
      input row,
      input next_valid,
      input next_write,
      input next_force_grant,
      input next_row,
      input next_wdata,
      output grant,
      output rvalid,
      output rdata
  );
endinterface
