// Answer from the MSHR file to the front end for a merged target.
interface coo_ans_if;
  import coo_pkg::*;

  logic                valid;
  logic                ready;
  logic [TAG_ID_W-1:0] tag_id;
  logic                write;   // write target: B only
  logic [1:0]          resp;
  line_t               data;

  modport mshr(output valid, output tag_id, output write, output resp, output data, input ready);
  modport front(input valid, input tag_id, input write, input resp, input data, output ready);
endinterface
