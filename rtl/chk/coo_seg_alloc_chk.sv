// First-fit result check of the segment allocator.
module coo_seg_alloc_chk #(
    parameter  int unsigned SEGS  = 64,
    localparam int unsigned IDX_W = $clog2(SEGS)
) (
    input logic [ SEGS-1:0] free_map,
    input logic [      2:0] size,
    input logic             found,
    input logic [IDX_W-1:0] start
);

  logic [SEGS-1:0] fits_at;
  logic any_fit;
  logic lower_fit;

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

  // The allocator has no clock, so these are deferred immediate assertions on known inputs.
  always_comb begin
    if (!$isunknown({free_map, size})) begin
      a_size_zero :
      assert final (size != 3'd0 || (found && start == '0))
      else $error("size 0 gave found %0b start %0d", found, start);

      a_found :
      assert final (found == any_fit)
      else $error("size %0d found %0b, expected %0b", size, found, any_fit);

      a_run_free :
      assert final (!found || size == 3'd0 || fits_at[start])
      else $error("size %0d start %0d is not a free run", size, start);

      a_lowest :
      assert final (!found || size == 3'd0 || !lower_fit)
      else $error("size %0d start %0d is not the lowest fit", size, start);
    end
  end

endmodule

bind coo_seg_alloc coo_seg_alloc_chk #(
    .SEGS(SEGS)
) u_seg_alloc_chk (
    .free_map(free_map),
    .size    (size),
    .found   (found),
    .start   (start)
);
