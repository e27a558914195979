// Line ownership, reservations and fill traffic of the MSHR file.
module coo_mshr_chk
  import coo_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic       [     MSHRS-1:0] owns,
    input logic       [     MSHRS-1:0] in_use,
    input logic       [     MSHRS-1:0] write_q,
    input line_addr_t                  addr_q       [MSHRS],
    input logic                        alloc_valid,
    input logic                        alloc_new,
    input logic       [MSHR_IDX_W-1:0] alloc_idx,
    input line_addr_t                  alloc_addr,
    input logic                        alloc_write,
    input logic                        resv_req,
    input logic                        resv_gnt,
    input logic       [MSHR_IDX_W-1:0] resv_idx,
    input line_addr_t                  check_addr,
    input logic                        check_hit,
    input logic                        ar_valid,
    input logic                        ar_ready,
    input logic       [    M_ID_W-1:0] ar_id,
    input line_addr_t                  ar_addr,
    input logic                        r_valid,
    input logic       [    M_ID_W-1:0] r_id,
    input logic                        r_last,
    input logic                        install_valid,
    input logic                        install_ready,
    input op_t                         install,
    input logic                        fill_valid,
    input logic                        fill_ready,
    input comp_req_t                   fill,
    input logic                        ans_valid,
    input logic                        ans_ready,
    input logic       [  TAG_ID_W-1:0] ans_tag_id,
    input logic                        ans_write,
    input logic       [           1:0] ans_resp,
    input line_t                       ans_data,
    input logic       [     MSHRS-1:0] status_busy,
    input logic       [     MSHRS-1:0] status_open
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [MSHRS-1:0] reserved_q;
  logic [MSHRS-1:0] pending_q;  // AR sent, beats outstanding
  logic [MSHRS-1:0] second_q;
  logic             ar_fire;
  logic             duplicate;

  assign ar_fire = ar_valid && ar_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved_q <= '0;
      pending_q  <= '0;
      second_q   <= '0;
    end else begin
      if (resv_req && resv_gnt) reserved_q[resv_idx] <= 1'b1;
      if (ar_fire) begin
        reserved_q[ar_id] <= 1'b0;
        pending_q[ar_id]  <= 1'b1;
      end
      if (r_valid) begin
        second_q[r_id] <= !second_q[r_id];
        if (second_q[r_id]) pending_q[r_id] <= 1'b0;
      end
    end
  end

  always_comb begin
    duplicate = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = i + 1; j < MSHRS; j++) begin
        if (owns[i] && owns[j] && addr_q[i] == addr_q[j]) duplicate = 1'b1;
      end
    end
  end

  // LINE OWNERSHIP
  a_one_per_line :
  assert property (!duplicate)
  else $error("two MSHRs own one line");

  a_alloc_free :
  assert property (alloc_valid && alloc_new |-> !in_use[alloc_idx])
  else $error("MSHR %0d allocated while in use", alloc_idx);

  a_merge_owner :
  assert property (alloc_valid && !alloc_new |-> owns[alloc_idx] && !write_q[alloc_idx] &&
      !alloc_write && addr_q[alloc_idx] == alloc_addr)
  else $error("read merged into MSHR %0d, which cannot take it", alloc_idx);

  // RESERVATIONS AND AR
  a_resv_once :
  assert property (resv_req && resv_gnt |-> in_use[resv_idx] && !reserved_q[resv_idx])
  else $error("MSHR %0d reserved twice", resv_idx);

  a_ar_reserved :
  assert property (ar_fire |-> reserved_q[ar_id])
  else $error("MSHR %0d sent AR without a reservation", ar_id);

  a_ar_no_write_back :
  assert property (ar_valid |-> check_addr == ar_addr && !check_hit)
  else $error("AR of line %h while its write-back waits for B", ar_addr);

  a_ar_owner :
  assert property (ar_valid |-> owns[ar_id] && addr_q[ar_id] == ar_addr)
  else $error("AR of MSHR %0d does not match its line", ar_id);

  // FILL BEATS
  a_r_expected :
  assert property (r_valid |-> pending_q[r_id])
  else $error("R beat for MSHR %0d without an AR", r_id);

  a_r_last :
  assert property (r_valid |-> r_last == second_q[r_id])
  else $error("RLAST of MSHR %0d not on the second beat", r_id);

  // OUTPUT HANDSHAKES
  a_install_stable :
  assert property (install_valid && !install_ready |=> install_valid && $stable(install))
  else $error("install operation changed before it was taken");

  a_install_owner :
  assert property (install_valid |-> in_use[install.tag_id[MSHR_IDX_W-1:0]] &&
      install.src == SRC_MSHR && install.addr == addr_q[install.tag_id[MSHR_IDX_W-1:0]])
  else $error("install operation for MSHR %0d does not match it", install.tag_id);

  a_fill_stable :
  assert property (fill_valid && !fill_ready |=> fill_valid && $stable(fill))
  else $error("fill request changed before it was taken");

  a_ans_stable :
  assert property (ans_valid && !ans_ready |=> ans_valid && $stable(
      {ans_tag_id, ans_write, ans_resp, ans_data}
  ))
  else $error("answer changed before it was taken");

  // NO-ALLOCATE LINGER
  a_open_busy :
  assert property ((status_open & ~status_busy) == '0)
  else $error("MSHR invites reads back while it is free");

endmodule

bind coo_mshr coo_mshr_chk u_mshr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .owns         (owns),
    .in_use       (in_use),
    .write_q      (write_q),
    .addr_q       (addr_q),
    .alloc_valid  (pipe.alloc_valid),
    .alloc_new    (pipe.alloc_new),
    .alloc_idx    (pipe.alloc_idx),
    .alloc_addr   (pipe.alloc_addr),
    .alloc_write  (pipe.alloc_write),
    .resv_req     (resv.req),
    .resv_gnt     (resv.gnt),
    .resv_idx     (resv_idx),
    .check_addr   (resv.check_addr),
    .check_hit    (resv.check_hit),
    .ar_valid     (dn.ar_valid),
    .ar_ready     (dn.ar_ready),
    .ar_id        (dn.ar_id),
    .ar_addr      (dn.ar_addr),
    .r_valid      (dn.r_valid),
    .r_id         (dn.r_id),
    .r_last       (dn.r_last),
    .install_valid(install_op.valid),
    .install_ready(install_op.ready),
    .install      (install_op.op),
    .fill_valid   (fill_req.valid),
    .fill_ready   (fill_req.ready),
    .fill         (fill_req.req),
    .ans_valid    (ans.valid),
    .ans_ready    (ans.ready),
    .ans_tag_id   (ans.tag_id),
    .ans_write    (ans.write),
    .ans_resp     (ans.resp),
    .ans_data     (ans.data),
    .status_busy  (status_out.mshr_busy),
    .status_open  (status_out.mshr_open)
);
