// Overflowing write handed from the metadata pipeline to the repack engine.
interface coo_mcc_trigger_if;
  import coo_mcc_pkg::*;

  logic        valid;
  rp_trigger_t trigger;
  logic        busy;  // the engine holds a page, so no trigger may be sent

  modport meta(output valid, output trigger, input busy);
  modport repack(input valid, input trigger, output busy);
endinterface
