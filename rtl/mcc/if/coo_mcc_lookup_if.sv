// Lookup from the front end into the metadata pipeline.
interface coo_mcc_lookup_if;
  import coo_mcc_pkg::*;

  logic        valid;
  logic        ready;
  mcc_lookup_t op;

  modport frontend(output valid, output op, input ready);
  modport meta(input valid, input op, output ready);
endinterface
