// One client's share of the downstream AXI4 master. R and B are always accepted.
interface coo_mcc_dn_if;
  import coo_pkg::AXI_DATA_W;
  import coo_pkg::AXI_STRB_W;
  import coo_mcc_pkg::*;

  logic                  ar_valid;
  logic                  ar_ready;
  logic [ DN_ID_W-1:0]   ar_id;
  mem_addr_t             ar_addr;
  logic [DN_LEN_W-1:0]   ar_len;

  logic                  r_valid;
  logic [ DN_ID_W-1:0]   r_id;
  logic [AXI_DATA_W-1:0] r_data;
  logic [           1:0] r_resp;
  logic                  r_last;

  logic                  aw_valid;
  logic                  aw_ready;
  logic [ DN_ID_W-1:0]   aw_id;
  mem_addr_t             aw_addr;
  logic [DN_LEN_W-1:0]   aw_len;

  logic                  w_valid;
  logic                  w_ready;
  logic [AXI_DATA_W-1:0] w_data;
  logic [AXI_STRB_W-1:0] w_strb;
  logic                  w_last;

  logic                  b_valid;
  logic [ DN_ID_W-1:0]   b_id;
  logic [           1:0] b_resp;

  modport client(
      output ar_valid,
      input ar_ready,
      output ar_id,
      output ar_addr,
      output ar_len,
      input r_valid,
      input r_id,
      input r_data,
      input r_resp,
      input r_last,
      output aw_valid,
      input aw_ready,
      output aw_id,
      output aw_addr,
      output aw_len,
      output w_valid,
      input w_ready,
      output w_data,
      output w_strb,
      output w_last,
      input b_valid,
      input b_id,
      input b_resp
  );
  modport master(
      input ar_valid,
      output ar_ready,
      input ar_id,
      input ar_addr,
      input ar_len,
      output r_valid,
      output r_id,
      output r_data,
      output r_resp,
      output r_last,
      input aw_valid,
      output aw_ready,
      input aw_id,
      input aw_addr,
      input aw_len,
      input w_valid,
      output w_ready,
      input w_data,
      input w_strb,
      input w_last,
      output b_valid,
      output b_id,
      output b_resp
  );
endinterface
