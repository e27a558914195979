// Reference first fit of a run of free segments, shared by the allocator checkers.
module coo_first_fit_ref #(
    parameter  int unsigned SEGS  = 64,
    localparam int unsigned IDX_W = $clog2(SEGS)
) (
    input  logic [ SEGS-1:0] free_map,
    input  logic [      2:0] size,
    input  logic [IDX_W-1:0] start,     // the allocator's answer, for the lower-fit check
    output logic [ SEGS-1:0] fits_at,
    output logic             any_fit,
    output logic             lower_fit  // a fit exists below start
);

  localparam int unsigned MaxRun = 4;

  always_comb begin
    fits_at = '0;
    for (int seg = 0; seg < SEGS; seg++) begin
      if (seg + int'(size) <= SEGS) begin
        fits_at[seg] = 1'b1;
        for (int k = 0; k < int'(size); k++) begin
          fits_at[seg] &= free_map[seg+k];
        end
      end
    end
    any_fit   = size <= 3'(MaxRun) && |fits_at;
    lower_fit = 1'b0;
    for (int seg = 0; seg < SEGS; seg++) begin
      if (seg < int'(start)) begin
        lower_fit |= fits_at[seg];
      end
    end
  end

endmodule
