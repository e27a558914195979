// Foreground data array access issued from T4.
interface coo_fg_if;
  import coo_pkg::*;

  logic    valid;
  fg_req_t req;
  logic    stall;  // background took the bank this cycle, repeat next cycle

  modport pipe(output valid, output req, input stall);
  modport data(input valid, input req, output stall);
endinterface
