// One whole compaction pass of an eight-segment set, from the locked state to the pointer update.
module coo_compact_pass #(
    parameter int unsigned SEGS = 8,
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned BITS = 4,  // bits of a segment, enough to tell segments apart
    localparam int unsigned IDX_W = $clog2(SEGS),
    localparam int unsigned COUNT_W = IDX_W + 1,
    localparam int unsigned SIZE_W = coo_pkg::SIZE_W,
    localparam int unsigned BANKS = coo_pkg::BANKS,
    localparam int unsigned ROWS = SEGS / BANKS,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned PAY_SEGS = coo_pkg::RAW_SEGS
) (
    input logic                            clk,
    input logic                            rst_n,
    // Locked set, taken in the first cycle after reset
    input logic [ ENTRIES-1:0]             valid,
    input logic [ ENTRIES-1:0][ IDX_W-1:0] start,
    input logic [ ENTRIES-1:0][SIZE_W-1:0] size,
    input logic [ ENTRIES-1:0]             held,
    input logic [  SIZE_W-1:0]             held_size,
    input logic [    SEGS-1:0]             free,
    input logic [    SEGS-1:0][  BITS-1:0] contents,
    input logic [PAY_SEGS-1:0][  BITS-1:0] payload,
    // Rows read out of the buffer for the write pass, any two rows and either of them in any cycle
    input logic [   BANKS-1:0][ ROW_W-1:0] write_row,
    input logic [   BANKS-1:0][ ROW_W-1:0] write_second_row,
    input logic [   BANKS-1:0]             write_second
);

  localparam int unsigned CountW = 8;
  localparam int unsigned LockStep = 1;
  localparam int unsigned ReadStep = LockStep + 1;  // row r requested in step ReadStep + r
  localparam int unsigned DataStep = ReadStep + 2;  // its data two steps later
  localparam int unsigned PackStep = DataStep + ROWS;  // row r packed in step PackStep + r
  localparam int unsigned DoneStep = PackStep + ROWS + 2;
  localparam int unsigned StepW = 5;

  typedef struct packed {
    logic [ENTRIES-1:0]             valid;
    logic [ENTRIES-1:0][IDX_W-1:0]  start;
    logic [ENTRIES-1:0][SIZE_W-1:0] size;
    logic [ENTRIES-1:0]             held;
    logic [SIZE_W-1:0]              held_size;
    logic [SEGS-1:0]                free;
  } set_t;

  logic                           first;
  logic [   StepW-1:0]            step;
  set_t                           locked;
  logic [    SEGS-1:0][ BITS-1:0] data;
  logic [PAY_SEGS-1:0][ BITS-1:0] held_data;
  logic                           lock;
  logic                           ready;
  logic [ ENTRIES-1:0][IDX_W-1:0] new_start;
  logic [ COUNT_W-1:0]            used;
  logic [    SEGS-1:0]            new_free;
  logic [    SEGS-1:0]            moved;
  logic [    ROWS-1:0]            packed_rows;
  logic [   BANKS-1:0][ BITS-1:0] wdata;
  logic [   BANKS-1:0][ROW_W-1:0] chosen_row;
  logic [   BANKS-1:0][ROW_W-1:0] read_row;
  logic [   BANKS-1:0]            rvalid;
  logic [   BANKS-1:0][ BITS-1:0] rdata;
  logic                           pack;
  logic [   ROW_W-1:0]            pack_row;
  logic                           done;

  function automatic logic [SEGS-1:0] run_mask(int unsigned first_seg, int unsigned length);
    logic [2*SEGS-1:0] wide;
    wide = ((2 * SEGS)'(1) << length) - 1'b1;
    wide = wide << first_seg;
    return wide[SEGS-1:0];
  endfunction

  // PASS SEQUENCE
  // The set is locked in step LockStep, its rows are read and the layout computed, the buffer is
  // packed in ascending rows, and from DoneStep on the buffer and the updated set are checked.
  always_ff @(posedge clk) begin
    first <= 1'b0;
    if (!rst_n) begin
      step <= '0;
    end else if (step != StepW'(DoneStep)) begin
      step <= step + 1'b1;
    end
  end

  assign lock = step == StepW'(LockStep);

  always_ff @(posedge clk) begin
    if (lock) begin
      locked    <= '{valid, start, size, held, held_size, free};
      data      <= contents;
      held_data <= payload;
    end
  end

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      read_row[bank] = ROW_W'(step - StepW'(ReadStep));
      rvalid[bank]   = step >= StepW'(DataStep) && step < StepW'(DataStep + ROWS);
      rdata[bank]    = data[{ROW_W'(step - StepW'(DataStep)), BANK_W'(bank)}];
    end
  end

  assign pack = step >= StepW'(PackStep) && step < StepW'(PackStep + ROWS);
  assign pack_row = ROW_W'(step - StepW'(PackStep));
  assign done = step == StepW'(DoneStep);

  // UNITS UNDER PROOF
  coo_compact_layout #(
      .SEGS   (SEGS),
      .ENTRIES(ENTRIES)
  ) u_layout (
      .clk      (clk),
      .rst_n    (rst_n),
      .calc     (step == StepW'(ReadStep)),
      .valid    (locked.valid),
      .start    (locked.start),
      .size     (locked.size),
      .held     (locked.held),
      .held_size(locked.held_size),
      .ready    (ready),
      .new_start(new_start),
      .used     (used),
      .free_map (new_free),
      .moved    (moved)
  );

  coo_compact_buf #(
      .SET_SEGS(SEGS),
      .ENTRIES (ENTRIES),
      .BITS    (BITS)
  ) u_buf (
      .clk        (clk),
      .rst_n      (rst_n),
      .read_row   (read_row),
      .rvalid     (rvalid),
      .rdata      (rdata),
      .pack_clear (lock),
      .pack       (pack),
      .pack_row   (pack_row),
      .live       (locked.valid & ~locked.held),
      .old_start  (locked.start),
      .size       (locked.size),
      .new_start  (new_start),
      .used       (used),
      .held_size  (locked.held_size),
      .payload    (held_data),
      .packed_rows(packed_rows),
      .write_row  (write_row),
      .write_second_row(write_second_row),
      .write_second(write_second),
      .wdata      (wdata)
  );

  // LOCKED SET
  // The set meets the set invariant, with the free map its complement, and the held line's old
  // run counted as free. The held size fits the set's free segments with that run.
  logic              set_ok;
  logic [CountW-1:0] held_room;

  always_comb begin
    logic [SEGS-1:0] taken;
    logic [SEGS-1:0] mask;
    logic [CountW-1:0] kept;
    logic twice;
    logic past_end;
    taken    = '0;
    kept     = '0;
    twice    = 1'b0;
    past_end = 1'b0;
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      if (valid[index]) begin
        mask = run_mask(start[index], size[index]);
        past_end |= int'(start[index]) + int'(size[index]) > SEGS;
        twice |= (taken & mask) != '0;
        taken |= mask;
        if (!held[index]) begin
          kept += CountW'(size[index]);
        end
      end
    end
    held_room = CountW'(SEGS) - kept;
    set_ok = $countones(held) == 1 && !twice && !past_end && free == ~taken &&
        CountW'(held_size) <= held_room && held_size <= SIZE_W'(PAY_SEGS);
  end

  // The initial value only marks the solver's first state, where reset is assumed.
  initial first = 1'b1;

  always_comb begin
    if (first) begin
      initial_reset : assume (!rst_n);
    end else begin
      no_later_reset : assume (rst_n);
    end
    if (lock) begin
      locked_set_ok : assume (set_ok);
    end
  end

  // POINTER UPDATE
  // As the CCOMMIT applies it: kept lines take their new starts, the held entry becomes valid with
  // its new start and size, and the free map is replaced.
  set_t                      updated;
  logic [SEGS-1:0]           expect_mask;
  logic [SEGS-1:0][BITS-1:0] expected;

  always_comb begin
    updated      = locked;
    updated.free = new_free;
    expect_mask  = '0;
    expected     = '0;
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      if (locked.held[index]) begin
        updated.valid[index] = 1'b1;
        updated.size[index]  = locked.held_size;
      end
      if (locked.valid[index] || locked.held[index]) begin
        updated.start[index] = new_start[index];
      end
      if (locked.valid[index] && !locked.held[index]) begin
        for (int unsigned k = 0; k < PAY_SEGS; k++) begin
          if (k < locked.size[index]) begin
            expected[(int'(new_start[index])+k)%SEGS] = data[(int'(locked.start[index])+k)%SEGS];
            expect_mask[(int'(new_start[index])+k)%SEGS] = 1'b1;
          end
        end
      end
    end
    for (int unsigned k = 0; k < PAY_SEGS; k++) begin
      if (k < locked.held_size) begin
        expected[(int'(used)+k)%SEGS] = held_data[k];
        expect_mask[(int'(used)+k)%SEGS] = 1'b1;
      end
    end
  end

  logic [CountW-1:0] updated_count;
  logic              updated_twice;
  logic              updated_past_end;
  logic [  SEGS-1:0] updated_taken;
  logic              data_lost;

  always_comb begin
    logic [SEGS-1:0] mask;
    updated_count    = CountW'($countones(updated.free));
    updated_twice    = 1'b0;
    updated_past_end = 1'b0;
    updated_taken    = '0;
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      if (updated.valid[index]) begin
        mask = run_mask(updated.start[index], updated.size[index]);
        updated_count += CountW'(updated.size[index]);
        updated_past_end |= int'(updated.start[index]) + int'(updated.size[index]) > SEGS;
        updated_twice |= (updated_taken & mask) != '0;
        updated_taken |= mask;
      end
    end
    data_lost = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      chosen_row[bank] = write_second[bank] ? write_second_row[bank] : write_row[bank];
      if (expect_mask[chosen_row[bank]*BANKS+bank]) begin
        data_lost |= wdata[bank] != expected[chosen_row[bank]*BANKS+bank];
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (done && !first) begin
      a_pass_count : assert (updated_count == CountW'(SEGS));
      a_pass_overlap : assert (!updated_twice);
      a_pass_valid_free : assert ((updated_taken & updated.free) == '0);
      a_pass_wrap : assert (!updated_past_end);
      a_pass_data : assert (!data_lost);
      a_pass_packed : assert (packed_rows == '1);
    end
  end

endmodule
