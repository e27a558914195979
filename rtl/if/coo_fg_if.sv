// Foreground data array access issued from T4.
interface coo_fg_if;
  import coo_pkg::*;

  logic    valid;
  fg_req_t req;
  logic    stall;  // background took the bank this cycle, repeat next cycle
  logic    next_valid;  // access of the next cycle, a victim read even if no entry is free
  fg_req_t next_req;

  modport pipe(output valid, output req, output next_valid, output next_req, input stall);
  modport data(input valid, input req, input next_valid, input next_req, output stall);
endinterface
