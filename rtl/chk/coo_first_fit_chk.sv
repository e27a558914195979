// Clocked first-fit check of a segment allocator where a unit uses it.
module coo_first_fit_chk #(
    parameter  int unsigned SEGS  = 64,
    localparam int unsigned IDX_W = $clog2(SEGS)
) (
    input logic             clk,
    input logic             rst_n,
    input logic [ SEGS-1:0] free_map,
    input logic [      2:0] size,
    input logic             found,
    input logic [IDX_W-1:0] start
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic [SEGS-1:0] fits_at;
  logic            any_fit;
  logic            lower_fit;
  logic            known;

  // REFERENCE FIT
  coo_first_fit_ref #(
      .SEGS(SEGS)
  ) u_ref (
      .free_map (free_map),
      .size     (size),
      .start    (start),
      .fits_at  (fits_at),
      .any_fit  (any_fit),
      .lower_fit(lower_fit)
  );

  // Data registers in front of the allocator are not reset, so unknown inputs are skipped.
  assign known = !$isunknown({free_map, size});

  // PROPERTIES
  a_size_zero :
  assert property (known && size == 3'd0 |-> found && start == '0)
  else $error("size 0 gave found %0b start %0d", found, start);

  a_found :
  assert property (known |-> found == any_fit)
  else $error("size %0d found %0b, expected %0b", size, found, any_fit);

  a_in_range :
  assert property (known && found |-> int'(start) + int'(size) <= SEGS)
  else $error("size %0d start %0d passes the last segment", size, start);

  a_run_free :
  assert property (known && found && size != 3'd0 |-> fits_at[start])
  else $error("size %0d start %0d is not a free run", size, start);

  a_lowest :
  assert property (known && found && size != 3'd0 |-> !lower_fit)
  else $error("size %0d start %0d is not the lowest fit", size, start);

endmodule

bind coo_tag_pipe coo_first_fit_chk #(
    .SEGS(coo_pkg::SEGS)
) u_first_fit_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .free_map(u_place.u_seg_alloc.free_map),
    .size    (u_place.u_seg_alloc.size),
    .found   (u_place.u_seg_alloc.found),
    .start   (u_place.u_seg_alloc.start)
);

bind coo_compactor coo_first_fit_chk #(
    .SEGS(coo_pkg::SEGS)
) u_first_fit_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .free_map(u_fit.free_map),
    .size    (u_fit.size),
    .found   (u_fit.found),
    .start   (u_fit.start)
);
