// Live conditions that replayed operations re-check before they retry.
interface coo_status_if;
  import coo_pkg::*;

  logic                    init_done;
  logic     [   MSHRS-1:0] mshr_busy;
  logic     [   MSHRS-1:0] mshr_open;  // lingering without allocation, with a free target
  logic     [WB_CNT_W-1:0] pool_avail;
  logic                    engine_busy;
  logic                    engine_hold_mshr;  // MSHRs hold an engine claim and it is not their turn
  logic                    engine_hold_maint;
  logic                    engine_hold_commit;  // registered, one cycle behind the turn
  logic                    engine_hold_front;
  logic                    pool_turn_valid;  // the eviction pool is kept for one waiter
  op_src_t                 pool_turn_src;
  logic     [TAG_ID_W-1:0] pool_turn_tag;
  logic                    lock_valid;
  logic                    lock_ending;  // held requests of the set may be sent again
  logic                    lock_open;  // the tag pipeline no longer replays the set
  logic                    lock_reads;  // reads of the lock's set are held as well
  set_idx_t                lock_set;
  logic                    resv_valid;
  set_idx_t                resv_set;

  modport pipe(
      output init_done,
      output pool_turn_valid,
      output pool_turn_src,
      output pool_turn_tag
  );
  modport mshr(output mshr_busy, output mshr_open);
  modport wb(output pool_avail);
  modport engine(
      output engine_busy,
      output engine_hold_mshr,
      output engine_hold_maint,
      output engine_hold_commit,
      output engine_hold_front,
      output lock_valid,
      output lock_ending,
      output lock_open,
      output lock_reads,
      output lock_set,
      output resv_valid,
      output resv_set
  );
  modport reader(
      input init_done,
      input mshr_busy,
      input mshr_open,
      input pool_avail,
      input engine_busy,
      input engine_hold_mshr,
      input engine_hold_maint,
      input engine_hold_commit,
      input engine_hold_front,
      input pool_turn_valid,
      input pool_turn_src,
      input pool_turn_tag,
      input lock_valid,
      input lock_ending,
      input lock_open,
      input lock_reads,
      input lock_set,
      input resv_valid,
      input resv_set
  );
endinterface
