// Per-entry check of the set lock and of the condition a replayed request waits on.
module coo_fe_retry
  import coo_pkg::*;
#(
    parameter int unsigned ENTRIES = 64
) (
    coo_status_if.reader status,
    input logic engine_hold,  // this source claims the engine and the turn is another's
    input set_idx_t [ENTRIES-1:0] set,
    input rsn_t [ENTRIES-1:0] reason,
    input logic [ENTRIES-1:0][MSHR_IDX_W-1:0] mshr_idx,
    input logic [ENTRIES-1:0] read,
    input logic [ENTRIES-1:0] reads_set,  // only reads the set: a read or a partial write's first pass
    input logic [ENTRIES-1:0] waiting,
    input logic [ENTRIES-1:0][RT_IDX_W-1:0] entry,  // request table entry, the pool identity
    output logic [ENTRIES-1:0] clear,
    output logic lock_wait  // a waiting entry's set is locked
);

  logic               mshr_free;
  logic               pool_full;
  logic               pool_front;
  logic [ENTRIES-1:0] lock_hit;

  assign mshr_free  = ~(&status.mshr_busy);
  // A write refused for the pool retries only in its own turn of the pool.
  assign pool_full  = status.pool_avail >= WB_CNT_W'(WB_POOL);
  assign pool_front = pool_full && status.pool_turn_valid && status.pool_turn_src == SRC_FRONT;

  for (genvar i = 0; i < ENTRIES; i++) begin : gen_entry
    logic set_locked;
    logic locked;
    logic mshr_ready;
    logic condition;

    // A read also retries when the lingering MSHR it waits on has a free target again.
    assign mshr_ready = ~status.mshr_busy[mshr_idx[i]] | (read[i] & status.mshr_open[mshr_idx[i]]);

    // Reads and the first passes of partial writes are held only from shortly before the CCOMMIT,
    // because the tag pipeline lets them through a reservation and through a lock until the
    // CCOMMIT has left T2. The merge and compression of a partial write then run during the lock,
    // and only its commit waits for the release.
    assign set_locked = status.lock_valid && status.lock_set == set[i]
        && (!reads_set[i] || status.lock_reads);

    // The pool turn holder is sent in although its set is reserved. The reservation then replays
    // it and takes it out of the rotation. Held here, it would keep the turn that the engine needs
    // to end the reservation, and neither would move again.
    assign locked = !status.lock_ending && (set_locked || (status.resv_valid && !reads_set[i]
        && status.resv_set == set[i] && reason[i] != RSN_WB_POOL));

    always_comb begin
      case (reason[i])
        RSN_MSHR_FULL:   condition = mshr_free;
        RSN_MSHR_BUSY:   condition = mshr_ready;
        RSN_WB_POOL:     condition = pool_front && status.pool_turn_tag == entry[i];
        RSN_ENGINE_BUSY: condition = ~status.engine_busy & ~engine_hold;
        default:         condition = 1'b1;
      endcase
    end

    assign clear[i] = ~locked & condition;
    assign lock_hit[i] = waiting[i] && set_locked;
  end

  assign lock_wait = |lock_hit;

endmodule
