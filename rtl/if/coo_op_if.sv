// Operation request from one source into the tag pipeline arbiter.
interface coo_op_if;
  import coo_pkg::*;

  logic valid;
  logic ready;
  op_t  op;

  modport source(output valid, output op, input ready);
  modport pipe(input valid, input op, output ready);
endinterface
