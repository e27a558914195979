// Uncompressed line leaving the decompressor.
interface coo_line_out_if;
  import coo_pkg::*;

  logic      valid;
  line_out_t line;

  modport source(output valid, output line);
  modport sink(input valid, input line);
endinterface
