Design review
=============

The architecture was reviewed before design work by readers who had only the requirements and the plan. They worked concrete cases through it and kept only faults they could demonstrate. A second review later checked the revised rules for the request table, the write-back buffer, maintenance, the compaction engine and the MSHR lifetime. Findings of the protocol models are listed with them. Model A and model B are the Murphi models run by ``make model``.

Serious findings
----------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Every victim super-block has 4 dirty lines and 16 misses to new super-blocks hold all 16 write-back slots, so no INSTALL can place its extra victims and all are replayed for ever
     - deadlock
     - Fixed. At most 12 slots are fill reservations. The other 4 are an eviction pool, checked at T3 against the claims of the operation in T4 and never held across a replay
     - top_stress::test_r1_dirty_superblocks_wb_stalled, model A
   * - R2
     - The compaction engine locks a set and then waits for a write-back slot, while the fills for that set hold every slot and are replayed on the lock
     - deadlock
     - Fixed. Evictions for space run before the lock under a set reservation that refuses only allocating operations. The engine takes the pool in its turn of the rotation, and a waiter that is refused by the reservation or needs the engine leaves the rotation
     - top_stress::test_r2_misses_to_growing_set
   * - R3
     - A partial write that grows a line from 1 to 4 segments in a full fragmented set needs three evictions under the lock, which pushes the lock past 48 cycles
     - target missed
     - Fixed. The lock covers only LOCK, the data moves and CCOMMIT
     - top_compaction::test_grow_one_to_four_fragmented
   * - R4
     - Hits to other sets that share a sub-array with the compacting set always win the data array, so the lock grows without bound
     - target missed
     - Fixed. Row r of set s is placed in sub-array (s + r) mod 64. The engine reads and writes rows in any order, steers them around the foreground access of the next cycle and forces only last rows, all of a pass in one cycle
     - top_compaction::test_compaction_under_hit_stream, compactor::test_compact_worst_traffic
   * - R5
     - An INSTALL replayed as engine busy in the cycle the engine goes idle misses that one-cycle event, and a read merged into its MSHR is never answered
     - hang
     - Fixed. Sources retry only on conditions they re-check in every cycle
     - model B, top_stress::test_random_watchdog
   * - R6
     - A fill answers its read, a full-line write to the line then installs and completes, and the late INSTALL writes the old fill data over it
     - data corruption
     - Fixed. The MSHR owns its line until its INSTALL. Reads that match are answered from the fill buffer and writes that match are replayed until the MSHR is freed
     - top_order::test_r6_write_after_fill_before_install, model A
   * - R7
     - Two misses to one line in consecutive cycles both miss the MSHR match and allocate two MSHRs, and the second INSTALL overwrites a later write
     - data corruption
     - Fixed. An op is held in T1 while an older miss, INSTALL or RELEASE of its line is in T2 to T4. An MSHR's AR is gated by the write-back buffer at the moment of issue
     - top_order::test_r7_back_to_back_miss, model B
   * - R8
     - Two writes with one AWID, the older one handed to the compaction engine, so the younger one's B is sent first
     - protocol violation
     - Fixed. A B is sent only when no older write with the same ID still owes its B
     - top_order::test_same_id_order_random, model A
   * - R9
     - All 8 tags are valid and free segments exist but no run, and a fill for a new super-block reaches the engine, which frees segments but never a tag
     - hang
     - Fixed. The engine first evicts the RRIP victim super-block when the line needs a tag and none is free
     - top_compaction::test_new_tag_no_run
   * - R10
     - Back-to-back read hits with one ARID each wait for the previous one to resolve, which gives one request every five cycles
     - target missed
     - Fixed. Same-ID reads issue back to back and return in R-slot order. A read behind a same-ID read that missed or was replayed is itself replayed
     - top_order::test_same_id_order_random (one ID), top_perf::test_throughput_mixed_one_per_cycle, model B
   * - R11
     - Each write needs a LOOKUP and a COMMIT, so a mix of reads and writes cannot reach one request per cycle
     - target missed
     - Fixed. Full-line writes are compressed in the front end and placed in one pass. Partial writes keep two passes
     - top_perf::test_throughput_mixed_one_per_cycle

Less serious findings
---------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - An unsupported write burst of 256 beats fills the W buffer
     - hang
     - Fixed. W beats of an unsupported burst are accepted and discarded
     - top_basic::test_unsupported_long_write_burst
   * - L2
     - A clean or flush that needs 4 write-back slots never gets them while fills keep taking slots
     - hang
     - Fixed. Fill reservations are granted only while the pool keeps its 4 entries beyond the claims in flight. Operations refused for the pool are served in a rotation, so at most 97 other operations take pool entries first
     - top_regs::test_maint_under_miss_stream, tag_pipe::test_pool_turn
   * - L3
     - Miss answers and error responses wait for R slots behind new hits while RREADY is throttled
     - hang
     - Fixed. Waiting answers are served before new reads issue
     - top_order::test_rslot_starvation
   * - L4
     - An error response for an unsupported burst overtakes an older same-ID read on the miss path
     - protocol violation
     - Fixed. Error responses follow the same-ID rules
     - top_basic::test_error_behind_same_id_miss
   * - L5
     - COMMITs keep the engine busy and INSTALLs never reach it
     - hang
     - Fixed. The engine serves waiting sources in rotation
     - compactor::test_handoff_rotation
   * - L6
     - A write-back that gets an error response loses the dirty data, and a later read returns memory's older data
     - minor
     - Closed without a change, because this is how a write-back cache behaves. The specification states it, and the error is logged with the line address and raises the interrupt
     - top_regs::test_writeback_error_logged
   * - L7
     - Fill reservations limit fills in flight to 12
     - minor
     - Closed without a change, because the limit follows from the reservation rule and is stated in the specification
     - top_stress::test_mshr_wb_full_backpressure
   * - L8
     - Without zero lines the capacity gain is about 1.6, below the 1.7 target
     - target missed
     - Closed without a change in the design. The specification states the generated mix, with page types in equal shares, under which the target is met
     - top_capacity::test_capacity_mix
   * - L9
     - T2 as first drawn was about 20 gate levels deep
     - target missed
     - Fixed. T2 is split into T2 and T3, which leaves one cycle of margin on each hit latency limit
     - top_perf::test_raw_hit_latency, synthesis timing
   * - L10
     - Two write-backs of one line could reach memory out of order
     - data corruption
     - Fixed. Write-backs of one line go downstream one at a time in allocation order
     - model A, top_stress::test_mshr_wb_full_backpressure
   * - L11
     - An op directly behind an allocating op on its set loses up to 2 cycles, where the plan allowed 1
     - minor
     - Closed without a change. The interlock waits until the allocating op reaches T4, and the throughput targets still hold
     - top_perf::test_throughput_mixed_one_per_cycle

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A write-back entry loses its address before the B while its data slot is reused, so a fill of the line reads stale memory
     - data corruption
     - Fixed. An entry is freed only at its B response
     - model A, top_review::test_review_fill_waits_for_writeback_b, top_stress::test_mshr_wb_full_backpressure
   * - S2
     - A clean or flush reports completion while older dirty data of its set are still in the write-back buffer
     - protocol violation
     - Fixed. A clean or flush completes only when every write-back of its set allocated before or by it has its B. The write-back buffer takes a snapshot of those entries when the operation resolves
     - top_review::test_review_flush_with_writeback_in_buffer, top_regs::test_clean_and_flush
   * - S3
     - Replayed writes lose every B slot to younger same-ID writes and the write port hangs
     - hang
     - Fixed. A write holds its request table entry as its B slot from AW acceptance to its B handshake
     - model A, top_review::test_review_full_mshrs_partial_then_full_write
   * - S4
     - The engine compacts a set that no longer has room for the held line, because a younger op took segments or the last tag before the reservation took effect
     - data corruption
     - Fixed. The engine checks the state returned by LOCK, and if it is short, unlocks and returns to eviction
     - compactor::test_lock_check_fails, top_review::test_review_grow_without_run
   * - S5
     - An MSHR that ends without an INSTALL is freed while a read merges into it
     - hang
     - Fixed. Every MSHR release is a pipeline operation (INSTALL or RELEASE)
     - model A, model B, top_review::test_review_no_allocate_double_read, top_review::test_review_release_under_read_stream

Compaction lock and hand-off order
----------------------------------

A third review checked the row steering of the compaction engine and its hand-off order before their RTL was written, with the same rules as the first.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - While the engine holds the turn for a front-end write, six MSHR INSTALLs refused as engine busy retry at once, take every T0 slot ahead of the front end, and the turn passes on after 32 cycles in every rotation
     - hang
     - Fixed. While their source holds a claim, MSHR INSTALLs and maintenance retry an engine-busy replay only in their own turn. The commit queue and the front end cannot fill T0 alone
     - compactor::test_handoff_rotation checks the turn. top_review::test_review_engine_turn_under_install_stream builds the case with eight fills and a full-line write, and the write is served second. It is served second also without this fix and without the rotation, because the refused INSTALLs do not fill T0 in this RTL, so the test does not show the starvation
   * - C2
     - The limit of 48 cycles is on a request's wait, not on the lock. A read replayed on the lock is re-issued after the unlock behind up to four COMMITs of the same set that the unlock wakes too, which take T0 first and hold it in T1 behind their allocations, for about 51 cycles
     - target missed
     - Fixed for the case (W1). The lock ends in the cycle of the engine's last row requests, one cycle earlier, and after the unlock the set's reads go ahead of its commits for 4 cycles
     - top_review::test_review_lock_wait_with_commits_behind builds the case with four growing partial writes behind the lock and a read at several offsets from it, and the read waits at most 1 cycle beyond its unloaded latency on the current RTL (``make test-top_review``, seed 606). top_compaction::test_grow_one_to_four_fragmented measures the wait without the waiting COMMITs
   * - C3
     - An INSTALL that needs pool entries at T2 and the engine at T3 loses the engine turn after 32 cycles while it waits for the pool, and the pool turn on its engine-busy replay, and alternates between the two for ever
     - hang
     - Fixed. The turn is kept without a time limit while its operation was last replayed for the pool, and a pool waiter never waits for the engine turn. The pool is now decided only for operations that find a run in T3 (P1), which removes the case a second time
     - compactor::test_handoff_rotation

Eviction pool order
-------------------

The rotation of the eviction pool was reviewed before its design work by a reader who had the specification, the microarchitecture and a note of the change, and who worked concrete cases through it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - An INSTALL to a full set whose victim has 4 dirty lines is refused for the pool at T2 while another operation holds the turn. When its turn comes the engine is busy, so T3 replays it as engine busy and it leaves the rotation. When the engine is free again another holder has the pool, and the two waits alternate for ever
     - hang
     - Fixed. The pool is checked in T3 after the first fit. An operation that finds no run goes to the engine or is replayed as engine busy whatever the pool holds, and never joins the rotation
     - tag_pipe::test_pool_turn
   * - P2
     - A flush of a super-block with 4 dirty lines reaches its turn while its set is locked for compaction, leaves the rotation on the lock replay and joins again behind every other waiter. Repeated compactions of the set can repeat this for ever
     - hang
     - Fixed. The holder keeps its turn through a replay on the compaction lock, which ends within its own bound and needs nothing from the pool. A set reservation still takes the holder out, because the engine may need the pool to end it. While compactions of the holder's set follow each other, other operations wait for the pool, but none is granted ahead of the holder, so the bound in grants holds. The turn now also ends after 64 cycles with the pool full (W5)
     - tag_pipe::test_pool_turn, top_pool::test_pool_waiters_against_repeated_compaction
   * - P3
     - Write-backs leave slowly, full-line raw writes to full sets each need an engine eviction with one pool entry, and then a read misses. The engine takes each entry as soon as it is freed, so the free count never rises above the reservations, the claims and the pool, and the read's fill reservation is refused for as long as the writes keep coming
     - hang
     - Fixed. A fill refused for room with fewer than 12 reservations held closes the pool, whose count is then shown as 0, until the next reservation is granted. After every reservation one pool grant is let through before the pool can close again, so neither side starves
     - top_pool::test_fill_reservation_under_pool_stream, coo_wb_buf_chk (a_fill_not_starved)

P3 was not found by the review. A top-level test found it after the RTL was written. Without the fix that test fails its bound of 1,000 cycles, and with the bound lifted its fill was issued 5,116 cycles after the read (``make test-top_pool``, seed 1313). With the fix the same run gives 358 cycles.

Compaction limits and release 1.0
---------------------------------

The limits that release 1.0 missed, the eviction pool's wait in cycles and the loose ends of the release were worked through again with traces of the failing tests.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - A read replayed on the lock waits 54 cycles, because the unlock wakes three growing COMMITs of the set first, each holding the next operation in T1 for two cycles behind its allocation, and a partial write that found the commit queue full
     - target missed
     - Fixed. The held commits of the set are now released ahead of the held requests, with no hold for reads, and the read waits 1 cycle
     - top_review::test_review_lock_wait_with_commits_behind
   * - W2
     - The lock wakes as many requests as the channels bring in its time: reads, full-line writes, growing partial writes and one that finds the commit queue full
     - target missed
     - Improved, then met in the tests. The held requests are released before the lock ends, and woken operations pass the allocations of other lines ahead of them (row K1). Open on paper for some mixes
     - top_review::test_review_lock_wait_woken_requests
   * - W3
     - Hits at one per cycle to the sets that share row 15's sub-array take 3 cycles more than without the compaction. The trace shows no replay of hits to the locked set. The stream loses the LOCK's and the CCOMMIT's slots and a forced row in each pass
     - target missed
     - Fixed (row K4). The lock takes no slot and reads of the set keep theirs until shortly before the CCOMMIT, so the stream loses the CCOMMIT's slot and at most one forced row
     - top_bounds::test_lock_shared_subarray_other_sets, top_bounds::test_lock_rows_still_needed
   * - W4
     - The same stream with requests to the compacting set in flight when the LOCK is decided
     - target missed
     - Fixed for this stream (rows K1 and K4). Hits to other sets take 2 cycles more and a write to the set waits 41 cycles
     - top_bounds::test_lock_stream_with_own_set_in_flight
   * - W5
     - The pool turn holder keeps its turn while one compaction of its set follows another, so the other waiters get no entries in that time. The bound in grants holds, but none in cycles (P2)
     - starvation
     - Fixed. A turn ends after 64 cycles with the pool full, and its holder keeps its place. A waiter takes its entries within 6,732 such cycles, which ``coo_tag_pipe_chk`` asserts
     - top_pool::test_pool_waiters_against_repeated_compaction, where one turn passed on and the waiting writes were answered 122 cycles after the release against 149 on a copy without the limit
   * - W6
     - The layout proof covers 4 of the 32 line entries at a time, and nothing proves the set across a whole pass
     - proof incomplete
     - Fixed. The entry count is a parameter, and the layout is proved with all 4 entries of an 8-segment set. A bounded proof of depth 16 runs the layout, the set buffer and the pointer update of one whole pass
     - compact_layout_all, compact_pass (``make formal``)
   * - W7
     - ``make elab`` prints clean with a warning in its log, a 7-bit index into the 98 waiting bits of the pool
     - process
     - Fixed. The turn and the pick are kept one-hot as well, and ``make elab`` fails on any warning that ``ELAB_WAIVED`` does not list with a reason
     - ``make elab``
   * - W8
     - A seed of the random suite draws other stimulus in the wide test and after other seeds, and a failure does not say how to repeat it
     - process
     - Fixed. Each run seeds the environment's generator from its own seed, and a failing seed prints its make command
     - top_random::test_random_small, top_random::test_random_wide
   * - W9
     - The CI step times for 2 cores were estimates
     - process
     - Removed from the CI section of the verification document
     - none

Write hang, read rate and lock wait
----------------------------------

Top-level traffic found the first four cases below after release 1.0, and the fifth was found by reading the layout flow. Each fix was worked through with the failing test.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - Writes to two sets with slow B responses. A full-line write in the front end holds the engine turn while four merged partial writes in the commit queue, each needing the engine, retry whenever the engine is idle. Commits to one set allocate and hold the next operation in T1, so T0 takes an operation only every two or three cycles, and a commit takes each of them. The turn's holder never reaches T0, and the pool turn waits behind it
     - hang
     - Fixed. Every source that holds an engine claim waits for its own turn before it retries an engine-busy replay, so no source ranked above the turn's holder at T0 can keep it out. The commit queue and the request table read the wait from a register
     - top_stress::test_write_stream_slow_writeback, coo_compactor_chk (a_retry_outside_turn)
   * - H2
     - Single-beat hits of compressed lines hold an R slot for about 10 cycles, so 8 slots accept 0.8 hits per cycle
     - target missed
     - Fixed. The front end has 16 R slots
     - top_perf::test_single_beat_compressed_acceptance
   * - H3
     - 52 requests woken by the compaction of a set of 2-segment lines wait up to 52 cycles beyond the same stream without it, because each woken operation of the set that allocates holds the next one in T1 for two cycles
     - target missed
     - Improved, then met in the tests (row K1). Open on paper for some mixes
     - top_bounds::test_lock_woken_requests_of_every_kind
   * - H4
     - An INSTALL's victim read is stalled by a forced background row, and a B response frees a write-back entry in that cycle, so the stalled access names another entry and ``a_fg_held`` fires. No data went astray
     - checker false alarm
     - Fixed in the checker. ``a_fg_held`` leaves out the entry index of a stalled write-back access, ``a_fg_wb_entry`` checks that a completed one names the entry allocated in its cycle, and ``a_victim_order`` checks that victim data reach their entries in allocation order
     - top_checkers::test_fg_held_adjacent_sets, tag_pipe::test_victim_stall_wb_entry
   * - H5
     - The false path on ``rst_n`` set after synthesis stays in force through the whole unit layout, because the step that was to take it back writes no constraints file
     - sign-off gap
     - Fixed. The exception is taken back before the clock tree, whose step writes the constraints for every later step, and the final checks report and check the reset paths at both corners
     - ``make pnr``

Lock slots, failed fills and the retry bound
--------------------------------------------

Top-level traffic found the first four cases below after the lock release changes, and the fifth is the compaction engine's layout, which had missed its timing since release 1.0. Each fix was worked through with a test that fails before it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - K1
     - 52 requests woken by one compaction, each of a kind drawn on its own, wait up to 54 cycles beyond the same stream without it, because each woken operation of the set that allocates still holds the next one in T1 for two cycles
     - target missed
     - Improved, met in the tests. An operation into a resident super-block passes an allocation of another line that evicts nothing, and takes its first fit from the row ahead, so only evictions, allocations of the operation's own line and new super-blocks hold the set in T1. The test measures 31 cycles on the current RTL, and row N1 gives the cases that still miss
     - top_bounds::test_lock_woken_drawn_mix, tag_pipe::test_reads_pass_placements, tag_pipe::test_writes_pass_placements
   * - K2
     - MSHRs released together from an engine-busy replay stay ready and are presented one after another after the first has taken the engine, so up to 31 INSTALLs are refused a second time while the turn and the claims stand still, and ``a_retry_outside_turn`` fires
     - checker failure
     - Fixed. A ready MSHR whose last replay was for the engine is not taken while the engine is busy or the turn is another source's, and the bound of 8 is stated with the refusals each source can still take
     - top_checkers::test_retry_outside_turn_released_installs
   * - K3
     - A read accepted after its line's fill has failed merges into the MSHR of that fill while its RELEASE waits for a compaction of the set, and is answered with the fill's error without a fill of its own
     - data error
     - Fixed. An MSHR whose fill has failed counts as full, so a later read is replayed until the MSHR is released and then misses
     - top_ports::test_read_after_failed_fill, top_ports::test_read_after_failed_fill_under_compaction, top_ports::test_read_after_failed_fill_under_compaction_decerr
   * - K4
     - Hits in other sets take up to 5 cycles more during a compaction of a set with holes of 2, because the LOCK and the CCOMMIT take slots, held reads of the set return their slots later and a forced row of the write pass stalls the stream
     - target missed
     - Improved, met in the tests. The engine locks the set itself without a LOCK operation, reads of the set pass until the CCOMMIT has left T2, and rows are written only after it has resolved. The sum of parts (Cooma-LLC microarchitecture, section Hits in other sets) is 2 without requests to the set, 3 when a stall moves the CCOMMIT's T4, and one more for each request of the set held at a moment when the stream has none waiting
     - top_bounds::test_lock_holed_set_shared_subarray, top_bounds::test_lock_stream_with_own_set_in_flight
   * - K5
     - The compaction engine's unit layout misses setup at WC by 88.9 ps on the steering of its background port, the reset's setup by 16.4 ps on the same path and hold at BC by 3.2 ps
     - timing
     - Fixed. The set buffer reads the write data of both candidate rows and the steering chooses between them at the end, and the engine's hold is repaired to a margin of 40 ps
     - ``make pnr-unit-coo_compactor``

Woken writes, a failed lock and the announced access
----------------------------------------------------

A stream of woken requests offered on both address channels and the layout checkers under random traffic found the first two cases below after the lock changes, and whole-slice synthesis the third. Each fix was worked through with a test that fails before it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - N1
     - 11 writes on AW and 41 reads on AR, offered in the same cycles to a compacting set with their kinds, lines and IDs drawn, wait up to 56 cycles beyond the same stream without the compaction. Partial writes were held through the lock although their first pass only reads the line, the commit queue held the set's commits back after the release for reads that were themselves waiting for those commits, and the held requests were released only after packing, which began when the whole read pass was over
     - target missed
     - Improved. The first pass of a partial write passes the lock like a read until the CCOMMIT has left T2, while the commit queue keeps a free entry for other sets. The commit queue holds commits back only for reads that wait for nothing but the lock. Packing keeps pace with the read pass, and the release is timed from the rows the write pass has left, about 4 cycles earlier. The stream with the issue's order measures 23 cycles (48 before), and the drawn stream 50, which is still over the limit and listed as a known issue. The rest comes from chains of partial writes to one line and from the R channel (Cooma-LLC microarchitecture, section Own set)
     - top_bounds::test_lock_woken_port_stream, top_bounds::test_lock_woken_port_drawn, top_bounds_512, compactor::test_compact_full, the suite top_lock_partial
   * - N2
     - The engine locks on an analysis that a resolution during ANALYZE or MEASURE has made stale. When the analysis under the lock then finds the set too full while ``set_busy`` is high, the engine waits in CHOOSE with the lock held, the layout of a set that does not fit comes out under the lock, and ``a_layout_wrap`` and ``a_layout_count`` fire
     - checker failure
     - Fixed. A set that fails its check under the lock is unlocked in that CHOOSE, whatever ``set_busy`` shows, and the operations still in T3 or T4 resolve on an unlocked set as before the lock. The engine still locks on a stale verdict, because refusing to would cost every such compaction 3 cycles and could repeat for as long as in-place writes of the set resolve
     - compactor::test_lock_on_stale_analysis. top_checkers::test_layout_checks_two_busy_sets runs random traffic of the same kind but did not reproduce the case
   * - N3
     - Whole-slice synthesis misses 533 MHz by 133.4 ps on paths from the write-back buffer's free count through the eviction pool check of T3, which chose between a victim and the operation's own access in the announced foreground access, and through the compaction engine's steering into a bank's background write data
     - timing
     - Fixed. The write-back buffer registers its free-entry flag from the entries of the next cycle, T3 finds the first victim in every way and selects by the operation's way last, and a missing run or a pool refusal clears only the valid of the announced access. ``make synth`` gives +72.7 ps
     - ``make synth``

Own-set waits through the W buffer and the woken chains
-------------------------------------------------------

A listed stream of 22 writes and 30 reads at 512 sets, and a search over drawn stream shapes, found the cases below in the own-set limit of a compaction. The first two were worked through with tests that fail before the fix.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O1
     - The set's writes keep their W buffer lines through the lock, so AWREADY fell with the buffer full. A write offered before a read of its line was accepted after it and waited for that read, which waited through its ID for the partial writes of another line. The read behind the write waited 53 cycles beyond the stream without the compaction
     - target missed
     - Fixed. A write takes its W buffer line at its first W beat, AWREADY waits only for room for the request, and the intake accepts AR and AW in the order offered. The stream measures 35 cycles
     - top_bounds_512::test_lock_woken_held_aw_stream, top_ports::test_writes_beyond_data_room, top_ports::test_offer_order_with_room_full, top_own_set::test_lock_woken_search
   * - O2
     - For 4 cycles after a release the commit queue held the set's commits back behind reads that waited only for the lock. The commits are the oldest operations of the set, so by the sum of parts a commit behind eight operations without a request of their own exceeded the limit
     - open on paper
     - Improved. The hold is removed and the commits re-enter first, in age order. On paper a write or commit now exceeds the limit behind sixteen such operations. Two fixed mixes of woken requests wait 2 and 3 cycles longer than with the hold (31 and 34), within the limit
     - top_bounds::test_lock_woken_requests_of_every_kind, top_bounds::test_lock_woken_drawn_mix, top_review::test_review_lock_wait_with_commits_behind
   * - O3
     - Reads of one ID issue in order, so a read that waits only for the lock still waits for an older read of its ID behind a chain of writes to that read's line. The reads freed when the chain ends issue at one per cycle in age order and share R at one beat per cycle. The drawn port stream waits 50 cycles, and 2 of 496 searched shapes 49 and 51 cycles
     - target missed
     - Open. A mend needs reads of one ID that issue out of order with their R data kept in order, or partial writes that merge into an older write of their line, and neither was made
     - top_bounds::test_lock_woken_port_drawn (a known issue), ``make search-own-set``

Own-set waits behind a shifted chain
------------------------------------

A listed stream of 6 writes and 46 reads at 512 sets found the case below. Two changes to the compaction were built and measured against it on a branch that did not land, and both are listed with the reason. A reviewer who had only the plan worked cases through the first of them, and its findings are in the last row.

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O4
     - Runs 12 and 16 of a compacting set take three writes each. The lock holds the set's writes from the hand-off to the release, so run 12's writes give their B 33 cycles late, while run 16's partial writes make their first passes during the lock and lose 16 to 18 cycles. A two-beat read of run 12, the youngest request, is then freed one cycle after the 23 reads of run 16, issues behind them and waits for their 35 beats on R. It ends 67 cycles later than without the compaction
     - target missed
     - Open. Any delay that moves a young read from before a group of older reads to after it adds the whole group's R beats, because ready reads issue oldest first. A shorter lock narrows the cases but cannot bound them for every pattern, and no change below met the limit in this stream without breaking it in another
     - top_bounds_512::test_lock_woken_line_chain_stream (a known issue)
   * - W1
     - Trial: compact only the smallest window of rows that takes the held line, anywhere in the set, and leave the lines outside it in place
     - target missed
     - Not landed. The stream of O4 measured 27 cycles, but the window packed lines around holes in the middle of the set, which those lines needed to grow in place. top_bounds_512::test_lock_woken_held_aw_stream then compacted four times instead of once and waited 75 cycles (35 before), and top_compaction::test_compaction_counters counted three compactions where the set needs two
     - top_bounds_512, top_compaction, measured on the branch
   * - W2
     - Trial: the window always ends at the top of the set (rows a to 15, the highest a that fits), reads of lines below the window pass the lock, and a window of 8 rows or fewer sends its CCOMMIT without holding the set's reads
     - target missed
     - Not landed. The stream of O4 measured 15 cycles, the drawn port stream 31 (50 before) and the held-AW stream 29. But four growing partial writes in a set with holes spread over every row now compacted it five times, one window each, and top_review::test_review_lock_wait_woken_requests waited 105 cycles (42 before). Requiring the window to gather 4, 8 or 12 usable segments beyond the held size gave 81, 55 and 48 cycles there, and 42, 43 and 57 in the held-AW stream and 15, 16 and 58 in the stream of O4, so no reserve met all three
     - top_review, top_bounds_512, measured on the branch
   * - W3
     - Review of the W1 plan: the release could come a cycle early when the CCOMMIT resolves in the cycle that would start it, the window was needed by the read pass before the layout gave it, zero-size lines had no side, the pack pace was stated for the whole set, ``lock_open`` could come after the lock had ended, and the proofs at 8 segments reach no window inside the set
     - minor
     - Answered in the trial. The first and fifth did not occur in its RTL, the window was given two cycles after the layout's start, a line was placed by its start, the pace was taken from the window and a proof at 16 segments was added. None applies to the landed RTL, which compacts the whole set
     - compactor unit suite and proofs on the branch

Model findings
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 10 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - A younger same-ID read waits in the front end's issue register while other sources win T0. The older read misses and leaves T7 before the younger one reaches T2, so the younger one hits and is answered first
     - protocol violation
     - Fixed. The front end returns a read from its issue register to the request table when an older same-ID read is resolved as a miss or a replay
     - model B, top_order::test_same_id_order_random
   * - M2
     - A younger same-ID read granted in the cycle the older one resolves waits in T1 behind a same-line interlock and reaches T2 when the older read is in T8
     - protocol violation
     - Fixed. A read held in T1 latches every match with the delayed copies (T3 to T6) while it waits, and carries it to its T2 decision. The model's own fix kept the copies up to T9
     - model B, top_order::test_same_id_order_random
   * - M3
     - A read replayed by the same-ID rule returns to T2 while the copy of its own replayed pass is still kept, matches it, and is replayed again on every pass
     - hang
     - Fixed. The same-ID check ignores copies of the read's own earlier pass and of any read that used its request table entry. The front end holds a read sent back to the table until its younger same-ID reads have left the pipeline. The model's own fix compared ages
     - model B, top_order::test_same_id_order_random
