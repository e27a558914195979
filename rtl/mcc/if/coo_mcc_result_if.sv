// Resolution of a lookup, one per lookup accepted, with the replay levels.
interface coo_mcc_result_if;
  import coo_mcc_pkg::*;

  logic        valid;
  mcc_result_t result;
  mcc_retry_t  retry;

  modport meta(output valid, output result, output retry);
  modport frontend(input valid, input result, input retry);
endinterface
