// Error reports and counter events of one unit.
interface coo_mcc_event_if;
  import coo_mcc_pkg::*;

  mcc_err_t   err;
  mcc_count_t count;

  modport source(output err, output count);
  modport sink(input err, input count);
endinterface
