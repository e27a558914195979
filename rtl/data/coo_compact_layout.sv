// Packed layout of one set with the held line placed just above the live data.
module coo_compact_layout #(
    parameter  int unsigned SEGS    = 64,
    parameter  int unsigned ENTRIES = coo_pkg::WAYS * coo_pkg::SB_LINES,  // a multiple of 4
    localparam int unsigned IDX_W   = $clog2(SEGS),
    localparam int unsigned COUNT_W = IDX_W + 1,
    localparam int unsigned SIZE_W  = coo_pkg::SIZE_W
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           calc,
    input  logic [ENTRIES-1:0]             valid,
    input  logic [ENTRIES-1:0][ IDX_W-1:0] start,
    input  logic [ENTRIES-1:0][SIZE_W-1:0] size,
    input  logic [ENTRIES-1:0]             held,       // one-hot, old run given up
    input  logic [ SIZE_W-1:0]             held_size,
    output logic                           ready,
    output logic [ENTRIES-1:0][ IDX_W-1:0] new_start,  // held entry at used, invalid entries 0
    output logic [COUNT_W-1:0]             used,
    output logic [   SEGS-1:0]             free_map,
    output logic [   SEGS-1:0]             moved       // segments whose contents change
);

  localparam int unsigned LATENCY = 4;
  localparam int unsigned GROUP_SIZE = 4;  // entries per stage 2 sum, to keep the sums short
  localparam int unsigned GROUPS = ENTRIES / GROUP_SIZE;
  localparam int unsigned PART_W = $clog2(GROUP_SIZE * coo_pkg::RAW_SEGS + 1);

  typedef struct packed {
    logic [ENTRIES-1:0]             live;
    logic [ENTRIES-1:0][IDX_W-1:0]  start;
    logic [ENTRIES-1:0][SIZE_W-1:0] size;
    logic [ENTRIES-1:0]             held;
    logic [SIZE_W-1:0]              held_size;
  } entries_t;

  logic     [LATENCY-1:0]                          calc_q;
  entries_t                                        entries;
  entries_t                                        entries_1;
  entries_t                                        entries_2;
  entries_t                                        entries_3;
  logic     [ENTRIES-1:0][ENTRIES-1:0]             below_1;  // [i][j]: j lies below i
  logic     [ENTRIES-1:0][ GROUPS-1:0][PART_W-1:0] part_2;
  logic     [ GROUPS-1:0][ PART_W-1:0]             used_part_2;
  logic     [ENTRIES-1:0][COUNT_W-1:0]             packed_3;
  logic     [COUNT_W-1:0]                          used_3;

  // STAGE 1: ORDER BY OLD START
  assign entries.live = valid & ~held;
  assign entries.start = start;
  assign entries.size = size;
  assign entries.held = held;
  assign entries.held_size = held_size;

  always_ff @(posedge clk) begin
    entries_1 <= entries;
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        below_1[i][j] <= entries.live[j] && start[j] < start[i];
      end
    end
  end

  // STAGE 2: GROUP SUMS
  always_ff @(posedge clk) begin
    entries_2 <= entries_1;
    for (int group = 0; group < GROUPS; group++) begin
      logic [PART_W-1:0] total;
      total = '0;
      for (int j = group * GROUP_SIZE; j < (group + 1) * GROUP_SIZE; j++) begin
        if (entries_1.live[j]) begin
          total += PART_W'(entries_1.size[j]);
        end
      end
      used_part_2[group] <= total;

      for (int i = 0; i < ENTRIES; i++) begin
        logic [PART_W-1:0] sum;
        sum = '0;
        for (int j = group * GROUP_SIZE; j < (group + 1) * GROUP_SIZE; j++) begin
          if (below_1[i][j]) begin
            sum += PART_W'(entries_1.size[j]);
          end
        end
        part_2[i][group] <= sum;
      end
    end
  end

  // STAGE 3: NEW STARTS
  always_ff @(posedge clk) begin
    logic [COUNT_W-1:0] total;
    entries_3 <= entries_2;
    total = '0;
    for (int group = 0; group < GROUPS; group++) begin
      total += COUNT_W'(used_part_2[group]);
    end
    used_3 <= total;

    for (int i = 0; i < ENTRIES; i++) begin
      logic [COUNT_W-1:0] sum;
      sum = '0;
      for (int group = 0; group < GROUPS; group++) begin
        sum += COUNT_W'(part_2[i][group]);
      end
      packed_3[i] <= sum;
    end
  end

  // STAGE 4: FREE MAP AND MOVED SEGMENTS
  always_ff @(posedge clk) begin
    logic [COUNT_W-1:0] held_end;
    logic [SEGS-1:0] change;
    held_end = used_3 + COUNT_W'(entries_3.held_size);
    change   = '0;

    for (int seg = 0; seg < SEGS; seg++) begin
      free_map[seg] <= COUNT_W'(seg) >= held_end;
      if (COUNT_W'(seg) >= used_3 && COUNT_W'(seg) < held_end) begin
        change[seg] = 1'b1;
      end
    end

    for (int i = 0; i < ENTRIES; i++) begin
      logic [IDX_W-1:0] packed_start;
      packed_start = IDX_W'(packed_3[i]);
      new_start[i] <= '0;
      if (entries_3.held[i]) begin
        new_start[i] <= IDX_W'(used_3);
      end else if (entries_3.live[i]) begin
        new_start[i] <= packed_start;
        if (packed_start != entries_3.start[i]) begin
          change |= ((SEGS'(1) << entries_3.size[i]) - SEGS'(1)) << packed_start;
        end
      end
    end

    moved <= change;
    used  <= used_3;
  end

  // RESULT TIMING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      calc_q <= '0;
    end else begin
      calc_q <= {calc_q[LATENCY-2:0], calc};
    end
  end

  assign ready = calc_q[LATENCY-1];

endmodule
