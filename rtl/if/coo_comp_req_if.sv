// Line offered to the shared compressor.
interface coo_comp_req_if;
  import coo_pkg::*;

  logic      valid;
  logic      ready;
  comp_req_t req;

  modport requester(output valid, output req, input ready);
  modport arbiter(input valid, input req, output ready);
endinterface
