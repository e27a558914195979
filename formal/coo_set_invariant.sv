// Eight-segment set placed through the segment allocator, for the set invariant proof.
module coo_set_invariant #(
    parameter  int unsigned SEGS   = 8,
    parameter  int unsigned LINES  = 4,
    localparam int unsigned IDX_W  = $clog2(SEGS),
    localparam int unsigned LINE_W = $clog2(LINES),
    localparam int unsigned SIZE_W = 3
) (
    input logic              clk,
    input logic [       1:0] kind,
    input logic [LINE_W-1:0] line,
    input logic [SIZE_W-1:0] size
);

  localparam int unsigned CountW = 8;

  typedef enum logic [1:0] {
    STEP_PLACE,
    STEP_FREE,
    STEP_GROW,
    STEP_SHRINK
  } step_t;

  step_t                          step;
  logic                           first;
  logic  [  SEGS-1:0]             free_map;
  logic  [ LINES-1:0]             valid;
  logic  [ LINES-1:0][ IDX_W-1:0] starts;
  logic  [ LINES-1:0][SIZE_W-1:0] sizes;
  logic  [  SEGS-1:0]             next_free_map;
  logic  [ LINES-1:0]             next_valid;
  logic  [ LINES-1:0][ IDX_W-1:0] next_starts;
  logic  [ LINES-1:0][SIZE_W-1:0] next_sizes;
  logic  [  SEGS-1:0]             line_mask;
  logic  [  SEGS-1:0]             fit_free;
  logic                           found;
  logic  [ IDX_W-1:0]             start;
  logic  [  SEGS-1:0]             placed_mask;
  logic  [  SEGS-1:0]             tail_mask;
  logic  [CountW-1:0]             used_count;
  logic  [CountW-1:0]             free_count;
  logic                           overlap;
  logic                           valid_free;
  logic                           wraps;
  logic                           set_ok;

  function automatic logic [SEGS-1:0] run_mask(int unsigned first_seg, int unsigned length);
    logic [2*SEGS-1:0] wide;
    wide = ((2 * SEGS)'(1) << length) - 1'b1;
    wide = wide << first_seg;
    return wide[SEGS-1:0];
  endfunction

  assign step = step_t'(kind);

  // PLACEMENT
  // A grow counts the line's old run as free, as the tag pipeline does.
  assign line_mask = valid[line] ? run_mask(starts[line], sizes[line]) : '0;
  assign fit_free = step == STEP_GROW ? free_map | line_mask : free_map;

  coo_seg_alloc #(
      .SEGS(SEGS)
  ) u_seg_alloc (
      .free_map(fit_free),
      .size    (size),
      .found   (found),
      .start   (start)
  );

  assign placed_mask = run_mask(start, size);
  assign tail_mask   = run_mask(starts[line] + size, sizes[line] - size);

  // NEXT SET STATE
  always_comb begin
    next_free_map = free_map;
    next_valid    = valid;
    next_starts   = starts;
    next_sizes    = sizes;
    case (step)
      STEP_PLACE: begin
        if (!valid[line] && found) begin
          next_free_map     = free_map & ~placed_mask;
          next_valid[line]  = 1'b1;
          next_starts[line] = start;
          next_sizes[line]  = size;
        end
      end
      STEP_FREE: begin
        if (valid[line]) begin
          next_free_map    = free_map | line_mask;
          next_valid[line] = 1'b0;
        end
      end
      STEP_GROW: begin
        if (valid[line] && found) begin
          next_free_map     = fit_free & ~placed_mask;
          next_starts[line] = start;
          next_sizes[line]  = size;
        end
      end
      STEP_SHRINK: begin
        if (valid[line] && size <= sizes[line]) begin
          next_free_map    = free_map | tail_mask;
          next_sizes[line] = size;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    first    <= 1'b0;
    free_map <= next_free_map;
    valid    <= next_valid;
    starts   <= next_starts;
    sizes    <= next_sizes;
  end

  // SET INVARIANT
  always_comb begin
    logic [SEGS-1:0] taken;
    logic [SEGS-1:0] mask;
    taken      = '0;
    used_count = '0;
    overlap    = 1'b0;
    valid_free = 1'b0;
    wraps      = 1'b0;
    for (int unsigned index = 0; index < LINES; index++) begin
      if (valid[index]) begin
        mask = run_mask(starts[index], sizes[index]);
        used_count += CountW'(sizes[index]);
        wraps |= int'(starts[index]) + int'(sizes[index]) > SEGS;
        overlap |= (taken & mask) != '0;
        valid_free |= (free_map & mask) != '0;
        taken |= mask;
      end
    end
    free_count = CountW'($countones(free_map));
    set_ok = used_count + free_count == CountW'(SEGS) && !overlap && !valid_free && !wraps;
  end

  // The initial value only marks the solver's first state, where the invariant is assumed.
  initial first = 1'b1;

  always_comb begin
    if (first) begin
      initial_set_ok : assume (set_ok);
    end
  end

  // PROPERTIES
  always_comb begin
    a_set_count : assert (used_count + free_count == CountW'(SEGS));
    a_set_overlap : assert (!overlap);
    a_set_valid_free : assert (!valid_free);
    a_set_wrap : assert (!wraps);
  end

endmodule
