// Compacted layout of an eight-segment set checked against the set invariant.
module coo_compact_invariant #(
    parameter int unsigned SEGS = 8,
    parameter int unsigned ENTRIES = coo_pkg::WAYS * coo_pkg::SB_LINES,
    parameter logic [31:0] ACTIVE = 32'h8000_0203,  // entries that may hold a line
    localparam int unsigned IDX_W = $clog2(SEGS),
    localparam int unsigned COUNT_W = IDX_W + 1,
    localparam int unsigned SIZE_W = coo_pkg::SIZE_W
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           calc,
    input logic [ENTRIES-1:0]             valid,
    input logic [ENTRIES-1:0][ IDX_W-1:0] start,
    input logic [ENTRIES-1:0][SIZE_W-1:0] size,
    input logic [ENTRIES-1:0]             held,
    input logic [ SIZE_W-1:0]             held_size
);

  localparam int unsigned Latency = 4;  // stages of coo_compact_layout
  localparam int unsigned CountW = 8;

  typedef struct packed {
    logic [ENTRIES-1:0]             valid;
    logic [ENTRIES-1:0][IDX_W-1:0]  start;
    logic [ENTRIES-1:0][SIZE_W-1:0] size;
    logic [ENTRIES-1:0]             held;
    logic [SIZE_W-1:0]              held_size;
  } set_t;

  logic                          first;
  set_t                          current;
  set_t [Latency-1:0]            history;
  set_t                          old;  // inputs of the result now ready
  logic                          ready;
  logic [ENTRIES-1:0][IDX_W-1:0] new_start;
  logic [COUNT_W-1:0]            used;
  logic [   SEGS-1:0]            free_map;
  logic [   SEGS-1:0]            moved;
  logic                          input_ok;
  logic                          check;
  logic [ CountW-1:0]            live_count;
  logic [   SEGS-1:0]            live_runs;
  logic [   SEGS-1:0]            held_run;
  logic [   SEGS-1:0]            rewritten;  // held run and runs of moved lines
  logic [  IDX_W-1:0]            held_start;
  logic                          overlap;
  logic                          wraps;
  logic                          order_lost;
  logic                          rises;
  logic                          invalid_start;

  function automatic logic [SEGS-1:0] run_mask(int unsigned first_seg, int unsigned length);
    logic [2*SEGS-1:0] wide;
    wide = ((2 * SEGS)'(1) << length) - 1'b1;
    wide = wide << first_seg;
    return wide[SEGS-1:0];
  endfunction

  coo_compact_layout #(
      .SEGS   (SEGS),
      .ENTRIES(ENTRIES)
  ) u_layout (
      .clk      (clk),
      .rst_n    (rst_n),
      .calc     (calc),
      .valid    (valid),
      .start    (start),
      .size     (size),
      .held     (held),
      .held_size(held_size),
      .ready    (ready),
      .new_start(new_start),
      .used     (used),
      .free_map (free_map),
      .moved    (moved)
  );

  // INPUT HISTORY
  // The inputs may change every cycle, so each result is checked against the set it was computed from.
  assign current = '{valid, start, size, held, held_size};
  assign old = history[Latency-1];

  always_ff @(posedge clk) begin
    first   <= 1'b0;
    history <= {history[Latency-2:0], current};
  end

  // SET BEFORE COMPACTION
  // Lines are kept to the ACTIVE entries, because the solver does not finish with all 32 of the
  // shipped entry count free. The default puts two lines in group 0 of the summing stage and one
  // each in groups 1 and 3. With the 4 entries of an 8-segment set every entry is active.
  always_comb begin
    logic [SEGS-1:0] taken;
    logic [SEGS-1:0] mask;
    logic [CountW-1:0] kept_count;
    logic taken_twice;
    logic past_end;
    taken       = '0;
    kept_count  = '0;
    taken_twice = 1'b0;
    past_end    = 1'b0;
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      if (valid[index]) begin
        mask = run_mask(start[index], size[index]);
        past_end |= int'(start[index]) + int'(size[index]) > SEGS;
        taken_twice |= (taken & mask) != '0;
        taken |= mask;
        if (!held[index]) begin
          kept_count += CountW'(size[index]);
        end
      end
    end
    input_ok = $countones(held) == 1 && ((valid | held) & ~ENTRIES'(ACTIVE)) == '0 &&
        !taken_twice && !past_end && kept_count + CountW'(held_size) <= CountW'(SEGS);
  end

  // The initial value only marks the solver's first state, where reset is assumed.
  initial first = 1'b1;

  always_comb begin
    if (first) begin
      initial_reset : assume (!rst_n);
    end
    if (calc) begin
      calc_set_ok : assume (input_ok);
    end
  end

  // LAYOUT AFTER COMPACTION
  always_comb begin
    logic [SEGS-1:0] mask;
    logic [ENTRIES-1:0] live;
    live          = old.valid & ~old.held;
    live_count    = '0;
    live_runs     = '0;
    rewritten     = '0;
    held_start    = '0;
    overlap       = 1'b0;
    wraps         = 1'b0;
    order_lost    = 1'b0;
    rises         = 1'b0;
    invalid_start = 1'b0;
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      if (old.held[index]) begin
        held_start = new_start[index];
      end
      if (live[index]) begin
        mask = run_mask(new_start[index], old.size[index]);
        live_count += CountW'(old.size[index]);
        wraps |= int'(new_start[index]) + int'(old.size[index]) > SEGS;
        overlap |= (live_runs & mask) != '0;
        live_runs |= mask;
        if (new_start[index] != old.start[index]) begin
          rewritten |= mask;
        end
      end
      if (!old.valid[index] && !old.held[index]) begin
        invalid_start |= new_start[index] != '0;
      end
    end

    // A zero-size line holds no segment, so its start carries no order.
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      if (live[index] && old.size[index] != '0) begin
        rises |= new_start[index] > old.start[index];
        for (int unsigned other = 0; other < ENTRIES; other++) begin
          if (live[other] && old.size[other] != '0 && old.start[other] < old.start[index]) begin
            order_lost |= new_start[other] >= new_start[index];
          end
        end
      end
    end

    held_run = run_mask(held_start, old.held_size);
    rewritten |= held_run;
    wraps |= int'(held_start) + int'(old.held_size) > SEGS;
    overlap |= (live_runs & held_run) != '0;
  end

  assign check = ready && !first;

  // PROPERTIES
  always_comb begin
    if (check) begin
      a_layout_overlap : assert (!overlap);
      a_layout_wrap : assert (!wraps);
      a_layout_free_map : assert (free_map == ~(live_runs | held_run));
      a_layout_count :
      assert (live_count + CountW'(old.held_size) + CountW'($countones(free_map)) == CountW'(SEGS));
      a_layout_order : assert (!order_lost);
      a_layout_no_rise : assert (!rises);
      a_layout_packed : assert (live_runs == run_mask(0, used));
      a_layout_used : assert (CountW'(used) == live_count);
      a_layout_held_start : assert (held_start == IDX_W'(used));
      a_layout_invalid : assert (!invalid_start);
      a_layout_moved : assert ((rewritten & ~moved) == '0);
      a_layout_moved_used : assert ((moved & free_map) == '0);
    end
  end

endmodule
