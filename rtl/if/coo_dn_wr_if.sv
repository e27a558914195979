// Write-backs towards the downstream AXI master.
interface coo_dn_wr_if;
  import coo_pkg::*;

  logic              req_valid;
  logic              req_ready;  // line taken, both W beats will follow
  logic [M_ID_W-1:0] req_id;
  line_addr_t        req_addr;
  line_t             req_data;

  logic              b_valid;
  logic [M_ID_W-1:0] b_id;
  logic [1:0]        b_resp;

  modport wb(
      output req_valid,
      input req_ready,
      output req_id,
      output req_addr,
      output req_data,
      input b_valid,
      input b_id,
      input b_resp
  );
  modport master(
      input req_valid,
      output req_ready,
      input req_id,
      input req_addr,
      input req_data,
      output b_valid,
      output b_id,
      output b_resp
  );
endinterface
