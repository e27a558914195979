// Data accesses decided by the metadata pipeline.
interface coo_mcc_dp_cmd_if;
  import coo_mcc_pkg::*;

  logic    valid;
  dp_cmd_t cmd;
  logic    space;  // room for every command the pipeline can still send

  modport meta(output valid, output cmd, input space);
  modport datapath(input valid, input cmd, output space);
endinterface
