// B channel register, loaded with the oldest write whose response is known and whose ID is free.
module coo_mcc_fe_bret
  import coo_pkg::*;
  import coo_mcc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [REQ_ENTRIES-1:0]             grant,
    output logic [REQ_ENTRIES-1:0]             take,
    output logic [REQ_ENTRIES-1:0]             free,
    input  logic [REQ_ENTRIES-1:0][S_ID_W-1:0] id,
    input  logic [REQ_ENTRIES-1:0][       1:0] resp,

    // B channel
    output logic [S_ID_W-1:0] s_axi_bid,
    output logic [       1:0] s_axi_bresp,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready
);

  localparam int unsigned Entries = REQ_ENTRIES;

  logic                 open;
  logic [REQ_IDX_W-1:0] out_tag;
  logic [REQ_IDX_W-1:0] pick_tag;
  logic [   S_ID_W-1:0] pick_id;
  logic [          1:0] pick_resp;

  always_comb begin
    pick_tag  = '0;
    pick_id   = '0;
    pick_resp = '0;
    for (int i = 0; i < Entries; i++) begin
      if (grant[i]) begin
        pick_tag  = pick_tag | REQ_IDX_W'(i);
        pick_id   = pick_id | id[i];
        pick_resp = pick_resp | resp[i];
      end
    end
  end

  assign open = !s_axi_bvalid || s_axi_bready;
  assign take = open ? grant : '0;

  // B REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axi_bvalid <= 1'b0;
    end else if (open) begin
      s_axi_bvalid <= |grant;
    end
  end

  // ID and response are reset too, so that they are known from reset on and not only with BVALID.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axi_bid   <= '0;
      s_axi_bresp <= '0;
    end else if (open && |grant) begin
      s_axi_bid   <= pick_id;
      s_axi_bresp <= pick_resp;
    end
  end

  always_ff @(posedge clk) begin
    if (open && |grant) begin
      out_tag <= pick_tag;
    end
  end

  for (genvar i = 0; i < Entries; i++) begin : gen_free
    assign free[i] = s_axi_bvalid && s_axi_bready && out_tag == REQ_IDX_W'(i);
  end

endmodule
