// Gather reads, write-outs and the drain check of the repack engine.
interface coo_mcc_rp_dp_if;
  import coo_mcc_pkg::*;

  logic       cmd_valid;
  logic       cmd_ready;
  rp_dp_cmd_t cmd;

  logic       gather_valid;
  rp_gather_t gather;

  logic       wdone_valid;
  page_line_t wdone_line;
  logic [1:0] wdone_resp;

  page_t      drain_page;
  logic       drain_busy;  // a data access to drain_page is queued or in flight

  modport repack(
      output cmd_valid,
      input cmd_ready,
      output cmd,
      input gather_valid,
      input gather,
      input wdone_valid,
      input wdone_line,
      input wdone_resp,
      output drain_page,
      input drain_busy
  );
  modport datapath(
      input cmd_valid,
      output cmd_ready,
      input cmd,
      output gather_valid,
      output gather,
      output wdone_valid,
      output wdone_line,
      output wdone_resp,
      input drain_page,
      output drain_busy
  );
endinterface
