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
  localparam int unsigned NODES = 2 * SEGS - 1;

  logic [MAX_RUN:1][SEGS-1:0] run_free;  // [k][i]: k free segments from i
  logic [SEGS-1:0] candidates;
  logic [NODES-1:0] node_any;
  logic [NODES-1:0][IDX_W-1:0] node_start;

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
  // A binary tree of 2:1 picks keeps the encoder at log2(SEGS) mux levels.
  // Leaf i sits at node SEGS-1+i, and node n has children 2n+1 and 2n+2.
  for (genvar seg = 0; seg < SEGS; seg++) begin : g_leaf
    assign node_any[SEGS-1+seg]   = candidates[seg];
    assign node_start[SEGS-1+seg] = IDX_W'(seg);
  end

  for (genvar node = 0; node < SEGS - 1; node++) begin : g_node
    assign node_any[node]   = node_any[2*node+1] | node_any[2*node+2];
    assign node_start[node] = node_any[2*node+1] ? node_start[2*node+1] : node_start[2*node+2];
  end

  assign found = size == 3'd0 || node_any[0];
  assign start = size == 3'd0 ? '0 : node_start[0];

endmodule
