// Metadata install or unlock from the repack engine, applied in pipeline order.
interface coo_mcc_rp_op_if;
  import coo_mcc_pkg::*;

  logic   valid;
  logic   ready;
  rp_op_t op;
  logic   done;  // the operation has written the entry and released the lock

  modport repack(output valid, output op, input ready, input done);
  modport meta(input valid, input op, output ready, output done);
endinterface
