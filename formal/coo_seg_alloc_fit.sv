// First-fit results of the segment allocator against a mask reference.
module coo_seg_alloc_fit #(
    parameter  int unsigned SEGS  = 8,
    localparam int unsigned IDX_W = $clog2(SEGS)
) (
    input logic [SEGS-1:0] free_map,
    input logic [     2:0] size
);

  localparam int unsigned MaxRun = 4;

  logic             found;
  logic [IDX_W-1:0] start;
  logic [ SEGS-1:0] fits;
  logic [ SEGS-1:0] start_mask;
  logic [ SEGS-1:0] below_start;
  logic             in_range;

  coo_seg_alloc #(
      .SEGS(SEGS)
  ) u_seg_alloc (
      .free_map(free_map),
      .size    (size),
      .found   (found),
      .start   (start)
  );

  // REFERENCE FIT
  function automatic logic [SEGS-1:0] run_mask(int unsigned first, int unsigned length);
    logic [2*SEGS-1:0] wide;
    wide = ((2 * SEGS)'(1) << length) - 1'b1;
    wide = wide << first;
    return wide[SEGS-1:0];
  endfunction

  always_comb begin
    for (int unsigned seg = 0; seg < SEGS; seg++) begin
      fits[seg] = seg + size <= SEGS && (free_map & run_mask(seg, size)) == run_mask(seg, size);
    end
    start_mask  = run_mask(start, size);
    below_start = run_mask(0, start);
    in_range    = int'(start) + int'(size) <= SEGS;
  end

  // PROPERTIES
  always_comb begin
    a_found : assert (found == (size <= MaxRun && fits != '0));
    a_lowest : assert (!found || (fits & below_start) == '0);
    a_in_range : assert (!found || in_range);
    a_run_free : assert (!found || (free_map & start_mask) == start_mask);
    a_size_zero : assert (size != '0 || (found && start == '0));
  end

endmodule
