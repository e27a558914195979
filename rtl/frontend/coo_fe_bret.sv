// B response register of the request table, loaded from the oldest done write.
module coo_fe_bret
  import coo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [RT_ENTRIES-1:0]             b_grant,
    input  logic [RT_ENTRIES-1:0][S_ID_W-1:0] id,
    input  logic [RT_ENTRIES-1:0][       1:0] resp,
    output logic                              b_open,
    output logic                              b_take,
    output logic [  RT_IDX_W-1:0]             b_entry,

    // B channel
    output logic [S_ID_W-1:0] s_axi_bid,
    output logic [       1:0] s_axi_bresp,
    output logic              s_axi_bvalid,
    input  logic              s_axi_bready
);

  localparam int unsigned Entries = RT_ENTRIES;

  // B REGISTER
  logic [RT_IDX_W-1:0] b_pick_entry;
  logic [S_ID_W-1:0] b_pick_id;
  logic [1:0] b_pick_resp;

  always_comb begin
    b_pick_entry = '0;
    b_pick_id    = '0;
    b_pick_resp  = '0;
    for (int i = 0; i < Entries; i++) begin
      if (b_grant[i]) begin
        b_pick_entry = b_pick_entry | RT_IDX_W'(i);
        b_pick_id    = b_pick_id | id[i];
        b_pick_resp  = b_pick_resp | resp[i];
      end
    end
  end

  assign b_take = s_axi_bvalid && s_axi_bready;
  assign b_open = !s_axi_bvalid || s_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_axi_bvalid <= 1'b0;
    end else if (b_open) begin
      s_axi_bvalid <= |b_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (b_open && |b_grant) begin
      b_entry     <= b_pick_entry;
      s_axi_bid   <= b_pick_id;
      s_axi_bresp <= b_pick_resp;
    end
  end

endmodule
