// The segment allocator at product size and at proof size side by side.
module tb_seg_alloc (
    input  logic [63:0] free_map_64,
    input  logic [ 2:0] size_64,
    output logic        found_64,
    output logic [ 5:0] start_64,
    input  logic [ 7:0] free_map_8,
    input  logic [ 2:0] size_8,
    output logic        found_8,
    output logic [ 2:0] start_8
);

  coo_seg_alloc #(
      .SEGS(64)
  ) u_alloc_64 (
      .free_map(free_map_64),
      .size    (size_64),
      .found   (found_64),
      .start   (start_64)
  );

  coo_seg_alloc #(
      .SEGS(8)
  ) u_alloc_8 (
      .free_map(free_map_8),
      .size    (size_8),
      .found   (found_8),
      .start   (start_8)
  );

endmodule
