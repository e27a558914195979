// Fill reads towards the downstream AXI master.
interface coo_dn_rd_if;
  import coo_pkg::*;

  logic                      ar_valid;
  logic                      ar_ready;
  logic [M_ID_W-1:0]         ar_id;
  line_addr_t                ar_addr;

  logic                      r_valid;
  logic [M_ID_W-1:0]         r_id;
  logic [AXI_DATA_W-1:0]     r_data;
  logic [1:0]                r_resp;
  logic                      r_last;

  modport mshr(
      output ar_valid,
      input ar_ready,
      output ar_id,
      output ar_addr,
      input r_valid,
      input r_id,
      input r_data,
      input r_resp,
      input r_last
  );
  modport master(
      input ar_valid,
      output ar_ready,
      input ar_id,
      input ar_addr,
      output r_valid,
      output r_id,
      output r_data,
      output r_resp,
      output r_last
  );
endinterface
