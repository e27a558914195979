// Read return from the data array in segment order.
interface coo_rdret_if;
  import coo_pkg::*;

  logic    valid;
  rd_ret_t ret;

  modport data(output valid, output ret);
  modport sink(input valid, input ret);
endinterface
