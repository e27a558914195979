// Compressed payload broadcast from the compressor.
interface coo_comp_res_if;
  import coo_pkg::*;

  logic      valid;
  comp_res_t res;

  modport source(output valid, output res);
  modport sink(input valid, input res);
endinterface
