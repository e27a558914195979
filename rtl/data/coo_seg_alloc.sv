// First-fit finder for a run of 0 to 4 free segments in one set.
module coo_seg_alloc #(
    parameter  int unsigned SEGS  = 64,
    localparam int unsigned IDX_W = $clog2(SEGS)
) (
    input  logic [ SEGS-1:0] free_map,
    input  logic [      2:0] size,
    output logic             found,
    output logic [IDX_W-1:0] start
);

  localparam int unsigned MAX_RUN = 4;

  logic [MAX_RUN:1][SEGS-1:0] run_free;  // [k][i]: k free segments from i
  logic [SEGS-1:0] candidates;

  if (SEGS < MAX_RUN || (SEGS & (SEGS - 1)) != 0) begin : g_bad_segs
    $error("coo_seg_alloc: SEGS must be a power of two of at least 4");
  end

  // RUN AVAILABILITY
  for (genvar run = 1; run <= MAX_RUN; run++) begin : g_run
    for (genvar seg = 0; seg < SEGS; seg++) begin : g_seg
      if (seg + run <= SEGS) begin : g_inside
        assign run_free[run][seg] = &free_map[seg+:run];
      end else begin : g_wraps
        assign run_free[run][seg] = 1'b0;
      end
    end
  end

  always_comb begin
    case (size)
      3'd1: candidates = run_free[1];
      3'd2: candidates = run_free[2];
      3'd3: candidates = run_free[3];
      3'd4: candidates = run_free[4];
      default: candidates = '0;
    endcase
  end

  // LOWEST START
  // Each level of the tree halves the candidates with 2:1 picks, so the encoder is IDX_W mux levels deep.
  // Every level is its own vector to keep simulators from seeing a combinational loop.
  for (genvar level = 0; level <= IDX_W; level++) begin : g_level
    localparam int unsigned NODES = SEGS >> level;

    logic [NODES-1:0] any;
    logic [NODES-1:0][IDX_W-1:0] lowest;

    for (genvar node = 0; node < NODES; node++) begin : g_node
      if (level == 0) begin : g_leaf
        assign any[node] = candidates[node];
        assign lowest[node] = IDX_W'(node);
      end else begin : g_pick
        assign any[node] = g_level[level-1].any[2*node] | g_level[level-1].any[2*node+1];
        assign lowest[node] = g_level[level-1].any[2*node] ? g_level[level-1].lowest[2*node]
            : g_level[level-1].lowest[2*node+1];
      end
    end
  end

  assign found = size == 3'd0 || g_level[IDX_W].any[0];
  assign start = size == 3'd0 ? '0 : g_level[IDX_W].lowest[0];

endmodule
