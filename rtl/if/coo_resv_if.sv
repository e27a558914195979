// Fill reservation and write-back address check between the MSHR file and write-back buffer.
interface coo_resv_if;
  import coo_pkg::*;

  logic       req;
  logic       gnt;
  line_addr_t check_addr;
  logic       check_hit;   // a write-back of check_addr is still waiting for B

  modport mshr(output req, input gnt, output check_addr, input check_hit);
  modport wb(input req, output gnt, input check_addr, output check_hit);
endinterface
