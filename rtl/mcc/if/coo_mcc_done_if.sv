// Completion of a request by tag, with its AXI response.
interface coo_mcc_done_if;
  import coo_mcc_pkg::*;

  logic      valid;
  mcc_done_t done;

  modport source(output valid, output done);
  modport sink(input valid, input done);
endinterface
