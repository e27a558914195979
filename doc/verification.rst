Cooma-LLC verification
======================

The slice is verified at its ports against a transaction-level reference model. The model and the top-level tests are written from the Cooma-LLC interface specification alone, and where a test and the design disagree, the specification decides which one is fixed. Expected values always come from the model, never from the design.

Environment
-----------

The testbench runs cocotb with cocotbext-axi and cocotbext-apb around ``coo_llc``, with the bound checker modules compiled in. The clock period is 1.876 ns and every measurement counts clock cycles.

- The upstream agent is our own cycle-exact AXI4 master on ``s_axi_*``. It drives every channel from one clock loop, so an AR and an AW accepted in the same cycle reach the model read first. Requests can be held back to a given cycle, which lets a test offer one request per cycle or place two requests in consecutive cycles.
- Main memory is a cocotbext-axi ``AxiRam`` on ``m_axi_*``. Addresses with bit 39 set answer SLVERR to reads and writes, and addresses with bit 38 set answer SLVERR to writes only. This is how we inject fill errors and write-back errors of lines that were filled normally. A failing address that also has bit 37 set answers DECERR instead of SLVERR. A test can also make only the next fill of one line fail, with SLVERR or DECERR on both beats (``fail_next_fill``), so that a later fill of the line succeeds. Every test preloads the model and the memory with the same contents.
- A downstream monitor checks the fill and write-back forms, the uniqueness of ARID and AWID among outstanding transfers, that no fill of a line is issued while its write-back awaits B, that no line has two write-backs open, the outstanding limits (12 fills, 16 write-backs) and that RREADY and BREADY stay high. It also counts fills and write-backs per line, and records when each fill is issued and ends, any fill of a line issued while another fill of it is open, when each write-back is offered, when its W beats and its B complete, and the cycles of error responses. The random and pool suites fail on an overlapping fill.
- The APB side has a cycle-exact driver for accesses placed on a given cycle and the cocotbext-apb master for ordinary accesses. The master expects PSLVERR exactly where the register model predicts it.
- Back-pressure comes from pause generators on all five upstream channels (VALID gaps on AW, W and AR, READY gaps on R and B) and on all five channels of the memory model. A test can also hold a downstream channel completely and release it later.
- A test can give the memory a response latency instead, drawn for every burst from a range: R data a number of cycles after the fill's AR and B a number of cycles after the write-back's last W beat. Bursts with shorter draws overtake older ones.
- A watchdog fails the test when any request has been presented for longer than its bound (4,000 cycles unless the test sets another) without its last response. It is checked every 16 cycles and stops the test at the next cycle the test waits, so a hang fails within the bound plus 16 cycles. Its message names the stuck requests and gives the cycle of the last response and the fills, write-backs and memory responses still open, which tells a stopped slice from a slow memory.
- Every top-level suite runs from random initial state (``SUITE_RANDOM_INIT``) with a fixed seed.

Reference model
---------------

The model lives in ``dv/model/coo_model`` and has no simulator dependency.

- ``compression`` encodes and decodes a line bit-exactly as the section Compression encodings defines, and gives the latency class of a stored size. The compressor and decompressor unit testbenches import it too.
- ``registers`` holds the register map with reset values, access types and field masks, and predicts which APB accesses answer PSLVERR.
- ``llc`` holds memory contents as the truth. A request takes effect at its address handshake, in handshake order, and a write takes effect at its AW handshake with the data the testbench will send. It gives the beats and response of every read, the BRESP of every write, the SLVERR rules for unsupported bursts and the fill-error rules.
- ``scoreboard`` keeps one queue per ID and direction. It checks that R bursts per ID and B responses per ID return in request order, that bursts are never interleaved, RLAST, the response codes, the full 256-bit data of every beat and that B follows the last W beat. When data arrive that belong to a younger read of the same ID, it names the order violation.

After a reset the slice has dropped its dirty lines, so the model reloads its truth from the memory model, and COMP_EN is 1 again because CTRL resets to 0x7.

A line's stored size is the size of its current data under the COMP_EN that was in force when the line was last stored, which is its first read or its latest write. Its latency class follows from that size. Tests that change CTRL write it through ``set_ctrl``, so the model follows COMP_EN from the same point. A failed write-back makes memory's older data the truth of the line again, which a test applies once the monitor has seen the error.

A line whose write-backs always fail can lose its dirty data at any eviction, which the port does not show. For such lines ``FailingWritebackLine`` keeps memory's data and the writes in handshake order. A read is accepted when its data equal memory's data merged with a suffix of the writes ordered before it, and that suffix must be all of them unless a write-back of the line has failed before the read completed. The random suite checks its reads of these lines this way.

The model does not follow cache residency. Hits and misses are told apart only by latency, and the tests that need a hit make the line resident first and keep the working set small. A test that evicts or flushes lines tells the model, so their next fill stores them again. A full-line write to a failing address is not modeled, because its outcome depends on when the line is evicted, and the model refuses it.

Model self-checks run with ``python -m pytest dv/model/tests``. They check the encodings against payloads worked out by hand from the field tables, a random round trip over every encoding, the burst rules, merging, the stored size under changing COMP_EN, the response of a failing fill, the suffixes of a line whose write-backs fail and the scoreboard.

Test plan
---------

Most tests end by reading back the lines they touched and comparing them with the model. Every test fails on any scoreboard, monitor or watchdog error.

.. list-table:: top_basic
   :header-rows: 1

   * - Test
     - Checks
   * - test_read_miss_then_hit
     - Read misses fill once, and later hits with WRAP bursts and other IDs return the same data without a second fill
   * - test_write_full_then_read
     - Full-line writes to absent lines, upper half first included, allocate without a fill
   * - test_partial_write_merge
     - Strobed and narrow writes to cached and absent lines merge, a line written to zeros and then made nonzero again
   * - test_narrow_and_wrap
     - Every narrow size at aligned and odd offsets, WRAP from either half and single beats return the 32-byte half on the full bus
   * - test_exclusive_okay
     - Exclusive reads and writes act as normal accesses and get OKAY, never EXOKAY
   * - test_unsupported_bursts
     - FIXED, reserved, long, line-crossing, misaligned WRAP and narrow multi-beat requests get SLVERR with zero data and leave cache and memory untouched
   * - test_unsupported_long_write_burst
     - A 256-beat INCR write is accepted in full and gets one SLVERR, a 256-beat read gets 256 SLVERR beats, and the same ID works afterwards
   * - test_error_behind_same_id_miss
     - An SLVERR for an unsupported request waits behind an older miss of the same ID, for reads and writes
   * - test_fill_error
     - A failing fill gives SLVERR to every waiting read and to a partial write, which is not applied, and nothing is stored
   * - test_reset_mid_traffic
     - Three resets under traffic on both ports, READY low during reset and the initialization walk, a read of ID in the first cycle after reset, and a read and a write accepted in the first cycle READY is high
   * - test_apb_unmapped_pslverr
     - Unmapped and unaligned offsets and writes to RO registers complete in their access phase with PSLVERR, a read among them returns zero, and they change nothing. Reads of every mapped register answer OKAY

.. list-table:: top_order
   :header-rows: 1

   * - Test
     - Checks
   * - test_same_id_order_random
     - Random reads and writes to a few lines and sets with one ID, then three IDs, under back-pressure, for per-ID order and data
   * - test_r6_write_after_fill_before_install
     - A full-line or partial write to a line whose fill has just returned, placed 0 to 7 cycles later, is not lost to the install
   * - test_r7_back_to_back_miss
     - Two reads of an absent line 0 to 2 cycles apart, with equal or different IDs and bursts, cause exactly one fill
   * - test_rslot_starvation
     - With RREADY throttled, hits and misses of eight IDs all complete within the watchdog
   * - test_hit_under_miss
     - Hits of other IDs complete while an older miss waits for memory, and a hit of the same ID stays behind it
   * - test_hit_behind_written_line_under_miss
     - A partial write of ID 0x11 misses and waits for its held fill, and a full-line or partial write of the same ID hits another line. Reads and a write of other IDs to that line, offered at once or 24 cycles later, complete within 300 cycles while both B responses wait, and the two B responses return in order
   * - test_write_to_filling_line
     - Narrow writes and reads queued behind outstanding fills of the same lines apply in order, with one fill per line

.. list-table:: top_stress
   :header-rows: 1

   * - Test
     - Checks
   * - test_r1_dirty_superblocks_wb_stalled
     - Four sets full of dirty super-blocks take 32 misses to new super-blocks while the downstream AW, W and B channels are held for 2,000 cycles and then released
   * - test_r2_misses_to_growing_set
     - One set receives 40 super-blocks one after another with mixed reads and writes, so evictions of dirty lines repeat
   * - test_random_watchdog
     - Three seeds of 2,500 random requests with 1, 4 or 16 IDs and back-pressure on both ports, each started from a reset
   * - test_mshr_wb_full_backpressure
     - 64 misses and partial writes to sets full of dirty lines. Fill data and write-back responses are held first, then fill data are released so that evictions fill the write-back side, and finally everything drains under back-pressure on both ports
   * - test_evict_dirty_sblock_sibling_hit
     - A dirty super-block is evicted by a miss while a hit to a sibling line arrives 4 cycles before to 4 cycles after it
   * - test_write_stream_slow_writeback
     - Only writes, 45% full-line and 55% two-beat with random strobes, to 11 super-blocks in each of sets 825 and 862, with 256 IDs and up to 64 requests pending, offered back to back. Memory answers R 1 to 80 cycles after AR and B 1 to 300 cycles after the last W beat. Every request must be answered within a watchdog of 12,000 cycles, and every line is read back
   * - test_write_stream_fill_stalls
     - As test_write_stream_slow_writeback, with the downstream AR channel held for 100 to 600 cycles at a time and released for as long, and a watchdog of 16,000 cycles
   * - test_write_stream_clean_flush
     - As test_write_stream_slow_writeback, with a clean or flush of one way of either set every 100 to 500 cycles under the traffic
   * - test_mixed_stream_three_sets
     - As test_write_stream_slow_writeback on sets 825, 862 and 900, with 30% of the requests full-line reads

.. list-table:: top_checkers
   :header-rows: 1

   * - Test
     - Checks
   * - test_fg_held_adjacent_sets
     - Full-line and strobed two-beat writes and full-line reads (30%) to 11 super-blocks in each of the adjacent sets 825 and 826, which share sub-arrays, with 256 IDs and up to 64 requests pending, offered back to back. Memory answers R and B 1 to 5 cycles after AR and the last W beat. No checker may fire, and every line is read back
   * - test_fg_held_adjacent_write_stream
     - The same stream with writes only, 4,200 of them
   * - test_retry_outside_turn_slow_writeback
     - The stream of test_write_stream_slow_writeback with 8,000 writes, seed 2: full-line and strobed two-beat writes to 11 super-blocks in each of sets 825 and 862, with 256 IDs and up to 64 requests pending, offered back to back, while memory answers R 1 to 80 cycles after AR and B 1 to 300 cycles after the last W beat. No checker may fire (``a_retry_outside_turn`` in particular), every request must be answered within a watchdog of 12,000 cycles, and every line is read back
   * - test_retry_outside_turn_released_installs
     - Three trials, each on 16 sets of 23 lines of 2 segments and 8 zero lines with holes of 2. Reads of the absent line of 14 sets miss one per cycle, and memory answers each fill with raw data 40 cycles after its AR, so that every INSTALL needs a compaction. A full-line write of raw data that compacts the 15th set is offered 36 to 52 cycles after the first read, so the INSTALLs are replayed as engine busy, and a second one 4 cycles later to the last set gives the front end a claim. When the engine goes idle, every waiting INSTALL is released at once and the turn passes to the front end after the first hand-off. No checker may fire (``a_retry_outside_turn`` in particular), every read must return the model's data, every request must be answered within a watchdog of 3,000 cycles, each trial must count 16 compactions, and every line is read back
   * - test_layout_checks_two_busy_sets
     - Four streams side by side, each of 3,000 reads, full-line and strobed two-beat writes with 256 IDs on two sets of 11 super-blocks, with clean and flush commands and counter reads among them (about 1 in 100 operations) and fills answered in order 20 to 60 cycles after their AR. Every line is read back at the end. The stream is of the kind that fired ``a_layout_wrap`` and ``a_layout_count`` when the engine waited under a lock whose analysis had failed, but at the suite's seed it did not reach that case on the RTL before the fix, which compactor::test_lock_on_stale_analysis builds directly

A checker that fires makes the simulator exit nonzero, which the suite runner reports as ``simulator-exit`` for the whole suite and not for the test that was running. Tests aimed at one checker are therefore kept in this suite.

.. list-table:: top_perf
   :header-rows: 1

   * - Test
     - Checks
   * - test_raw_hit_latency
     - Unloaded read hits of every burst shape and many IDs, on lines of both classes (zero lines included). Raw hits take at most 10 cycles from AR handshake to first R beat and compressed hits at most 12, each the same number every time. A raw hit issued one cycle behind a compressed hit of the same ID returns after it
   * - test_throughput_mixed_one_per_cycle
     - 3,000 hits offered one per cycle, two single-beat reads to one full-line write, are accepted at one per cycle with one ID, with 64 IDs, and with one ID on lines visited in turn so that no two requests of a pass meet on a line
   * - test_hit_every_two_cycles
     - 1,000 full-line read hits with RREADY high return one line every two cycles
   * - test_single_beat_compressed_acceptance
     - 16 lines stored in 1 to 3 segments (sizes from the model's encoder) are read in turn by 1,000 single-beat hits with one ID and ARVALID held. They must be accepted in 1,000 cycles, first to last AR handshake
   * - test_single_beat_raw_acceptance
     - The same stream on raw lines, accepted in 1,000 cycles
   * - test_two_beat_compressed_bandwidth
     - The same stream with full-line reads, which R limits to one line every two cycles. The 1,000 lines must return in 2,000 cycles, first to last R beat

We allow 2% below one request per cycle and one line per two cycles for filling and draining the pipeline over a run. The mix in the acceptance test keeps R and W below their bus limits, so only the acceptance of requests is measured. The three streams with ARVALID held are counted from their first handshake or beat to their last, so they get no allowance. Single-beat reads use half of the R bandwidth, which leaves acceptance as the only limit.

.. list-table:: top_regs
   :header-rows: 1

   * - Test
     - Checks
   * - test_reset_values_and_access
     - Every register reads its reset value. RO registers refuse writes, CTRL and IRQ_ENABLE honour PSTRB and keep only their fields, RW1C bits and the log ignore ones with nothing logged, a counter write clears it, MAINT_CMD reads zero
   * - test_apb_first_cycle_after_reset
     - A read of ID, a write of CTRL and a read of CTRL placed in the first cycle after reset complete in one access cycle with the expected data
   * - test_enables_mid_traffic
     - CTRL is changed eight times under random traffic with back-pressure, with each enable cleared alone, all cleared, COMP_EN and ALLOC_EN each set alone, and all set. Every read matches the model, and after flushing every set memory holds every line
   * - test_error_log_and_irq
     - A fill error and a write-back error released together set both IRQ_STATUS bits, COUNT 2, the first error's type and address and ``irq``. The written data are lost as specified. Clearing the log keeps IRQ_STATUS, and clearing the last enabled bit drops ``irq``
   * - test_writeback_error_logged
     - Two dirty lines whose write-backs fail are logged as write-back errors with the first address and COUNT 2, WB_ERR is set, ``irq`` stays low while disabled, and the lines read back memory's older data
   * - test_occupancy_counters
     - CNT_LINES and CNT_SEGS equal the distinct lines and the sum of their stored sizes after fills, full-line and partial writes, writes with COMP_EN 0 and a flush of one set, with nothing evicted
   * - test_clean_and_flush
     - Four sets hold a clean super-block, a dirty one, a dirty one of compressed and zero lines, and a dirty one while a fill of another super-block of the set is outstanding. Every way of the first three sets is cleaned, and every way of all four is flushed. Memory holds every dirty line afterwards, cleaned lines hit and flushed lines miss
   * - test_maint_under_miss_stream
     - A flush of every way of a set under a steady stream of misses to that set finishes within the watchdog

.. list-table:: top_compress
   :header-rows: 1

   * - Test
     - Checks
   * - test_zero_line_transitions
     - Full-line and partial writes turn lines to all zeros and back, on cached and absent lines, and CNT_SEGS follows
   * - test_every_encoding_round_trip
     - One line of each encoding is written whole and another is filled, and both read back twice with the counters as the model predicts
   * - test_partial_grow_and_shrink
     - Partial writes take a line from 1 segment to 2, 3 and 4 and back, next to compressed neighbours, with a read-back and a counter check after each step
   * - test_grow_in_fragmented_set_dirty_victims
     - In a set with all eight tags in use and lines of 1 to 3 segments, all dirty, strobed partial writes grow single-segment lines to four segments
   * - test_r2_misses_to_growing_set_compressed
     - As test_r2_misses_to_growing_set with compressible contents only
   * - test_evict_dirty_sblock_sibling_hit_compressed
     - As test_evict_dirty_sblock_sibling_hit with compressible dirty lines and all eight tags in use

.. list-table:: top_review
   :header-rows: 1

   * - Test
     - Checks
   * - test_review_fill_waits_for_writeback_b
     - A dirty line is evicted and its write-back's B is held after its W beats, a second dirty victim follows, then the line is read. No fill of it is issued before its B and the read returns its written data
   * - test_review_flush_with_writeback_in_buffer
     - A dirty line is evicted while AWREADY is low, then every way of its set is flushed. BUSY stays set while the write-back is held, and when it clears memory holds the line
   * - test_review_full_mshrs_partial_then_full_write
     - With 32 misses waiting on held fill data, each of IDs 0 to 7 sends a partial write that misses and a full-line write that hits. Odd IDs write to lines whose fill fails, so the per-ID B order shows in BRESP
   * - test_review_grow_without_run
     - A set with 63 of 64 segments used has a run of 3 freed, then one line grows from 3 to 4 segments while two more writes to the set follow one cycle apart. Data are checked, and the number of compactions is reported
   * - test_review_no_allocate_double_read
     - With ALLOC_EN 0, two reads of one absent line with different IDs one and two cycles apart are both answered, with data and with a failing fill
   * - test_review_release_under_read_stream
     - With ALLOC_EN 0, reads of one absent line aim at the moment the slice lets the line go, 15 cycles after the last read it took on or 255 cycles after the fill's last beat. Each episode offers reads of the line every cycle for 8 to 16 cycles while its fill data are held, releases them, and holds fill data again from the fill's last beat, so a read that starts a new fill stays unanswered. Probe episodes then read the line every 8 cycles, leave a gap of 6 to 28 cycles and read it twice more, 3 and 6 cycles after the probe. Limit episodes read it every 5 to 9 cycles until 300 cycles after the fill, with one read offered 255 cycles after it. Hits to other lines run in between. Reads taken while a fill is open share it, reads inside the bounds share the kept fill, reads past them start exactly one new fill that the later reads share, and no two fills of the line are open at once. At least one probe must land within 2 cycles of the 15-cycle bound and one probe must be followed by a new fill. Lines whose fill fails are run as well, with responses checked only. Every read is answered with the model's data and response
   * - test_review_engine_turn_under_install_stream
     - Nine sets each hold 21 lines of 3 segments with one of them zeroed, so 4 segments are free in runs of 3 and 1. Reads miss on an absent raw line in eight of them while fill data are held, the data are released together so that the INSTALLs reach the engine one behind the other, and 12 cycles later a full-line write of a raw line arrives for the ninth set. Each of the nine lines must cause one compaction, and the write's B may follow at most two of the fills' compactions
   * - test_review_lock_wait_with_commits_behind
     - A partial write grows a line from 1 segment to 4 in a set with 21 free segments in runs of 3, so the set compacts. Four partial writes that grow other lines of the set to 4 segments follow it 1 to 8 cycles later, and their second passes wait for the lock. A read of another line of the set follows 8 to 32 cycles after the first write. Its first R beat less its AR handshake and less its unloaded latency must be at most 48 cycles, and the set must compact exactly once. Four more trials leave out the four writes, so the two waits can be compared
   * - test_review_lock_wait_woken_requests
     - The set and writes of test_review_lock_wait_with_commits_behind, with one of the four growing partial writes finding the commit queue full. Single-beat reads of the other lines of the set follow every cycle from 10 to 49 cycles after the first write, and eight full-line writes every 4 cycles from 12 on, one of them growing a line into a new run, so the lock wakes 52 requests of every kind. The same stream runs first on a set with the same lines packed, where every write finds a run. Each request's latency from its first offered cycle, less its latency in that stream, must be at most 48 cycles, and the set must compact once

.. list-table:: top_compaction
   :header-rows: 1

   * - Test
     - Checks
   * - test_grow_one_to_four_fragmented
     - In four full sets of dirty lines of 1 to 3 segments with holes of 1, 2 and 3 segments, a strobed partial write grows a line from 1 segment to 4. A hit to the set follows in the same or the next cycle, and single-beat hits to the other lines follow every 3 cycles for about 80 cycles. Each must finish within its unloaded latency plus 48 cycles
   * - test_compaction_under_hit_stream
     - Three compactions run under a stream of two-beat hits to 48 other sets, one every 4 cycles. Each hit may take at most 2 cycles more than the same line unloaded
   * - test_new_tag_no_run
     - A line of a new super-block arrives in a set with all eight tags valid, enough free segments and no run of 4, once as a full-line write and once as a read miss. Exactly one super-block is written back, all four of its lines, and memory holds them
   * - test_compaction_with_fill_outstanding
     - A set compacts while a miss to it waits on held fill data. The hits behind the growing write finish within the same limit while the fill is held, and the line is filled once
   * - test_two_sets_need_the_engine
     - Growing writes to two fragmented sets, then to three, are offered one cycle apart, so a write needs the compaction engine while it compacts another set. Every write is answered within the watchdog, every line reads back, and CNT_COMPACTIONS advances once per growing write
   * - test_fill_returns_during_compaction
     - A miss to a fragmented set waits on held fill data, a growing write to the set is accepted, and the fill is released 1, 3 or 6 cycles later, so the filled line must wait for the compaction. Reads and writes to the set and to other sets follow. Every request is answered within the watchdog with the model's data, and the line is filled once
   * - test_compaction_counters
     - CNT_COMPACTIONS advances once for each compaction that the first-fit layout predicts over six growing and zeroing writes. CNT_COMPACT_STALL stays put on hits to a set that is not compacting and grows while hits wait on a compacting set. With COMPACT_EN at 0 the same growth evicts dirty lines, is not counted and loses no data

Every test in top_compaction ends with a read-back, a flush of every way of the sets it used with a memory check as soon as BUSY clears, and a second read-back from memory.

.. list-table:: top_lock_partial
   :header-rows: 1

   * - Test
     - Checks
   * - test_lock_partial_cases
     - A fragmented set with two lines left out is compacted by a growing partial write, and in three more trials by a growing full-line write. From the first cycle of the lock the following are offered one per cycle: a full-line write held since the hand-off with a partial write to its line behind it, a partial write that keeps its size, a miss with a read and a second partial write of its line behind it, a partial write to the growing line, two partial writes to one line, a partial write that grows its line, a partial write followed by a full-line write of its line, and misses to the other absent line and to a new super-block. Each trial starts the list at another case. At least one partial write must meet a lock before ``lock_reads``, and at least one miss must send its fill while the lock lasts
   * - test_lock_partial_fill_in_flight
     - A read miss to a fragmented set has its fill data held, a growing write compacts the set, and from the first cycle of the lock a partial write to that line, a partial write miss and a partial write hit are offered. The fills are released 0, 15, 30 or 90 cycles after the growing write. Each absent line is filled once
   * - test_lock_partial_commit_queue_full
     - A growing write compacts a set while growing writes to two more fragmented sets wait for the engine, and partial writes to four other sets, hits and misses, follow as fast as AW takes them. For 45 cycles from the start of the lock every third write goes to the locked set, and in one trial the first three do too. The run is bounded by a watchdog of 2,500 cycles
   * - test_lock_partial_random_mix
     - In four trials a set of 23 lines of 2 segments and 8 zero lines is compacted by a growing full-line write, and 64 requests follow about one per cycle: reads, full-line writes and partial writes that keep, grow or change their line's size, two thirds to the set (with an absent line and a new super-block) and the rest to the sets beside it. Memory answers in 20 to 60 cycles

The lock of a set is not visible at the ports, so top_lock_partial reads ``lock_valid``, ``lock_set`` and ``lock_reads`` from the slice's status interface. The tests use these only to time their requests and to count those that met a lock, never for an expected value. Every test checks each read against the model and ends with a read-back, a flush of the sets it used with a memory check, and a read-back from memory.

.. list-table:: top_capacity
   :header-rows: 1

   * - Test
     - Checks
   * - test_capacity_mix
     - 2.25 MiB of the page mix (576 pages in equal shares of zero, small-integer and pointer pages, nine super-blocks for each set) is preloaded into memory only and read once, line by line, over all sets. Once idle, CNT_LINES must be at least 1.7 times 16,384. Every line must be filled exactly once and nothing written back. A run with COMP_EN written to 0 after reset over the first five super-blocks of each set (1.25 MiB, 20 lines for the 16 raw lines a set holds) is reported beside it

The capacity runs read their lines instead of writing them, and the run without compression reads five super-blocks of each set instead of nine. Once a set is full without compression, every new line waits for the compaction engine to evict a line for space, one line at a time, which took 450,000 cycles for the full mix against 111,000 for the compressed run. Five super-blocks still overfill every set, and the stored size of a line is the same whether it was read or written, because a line is stored under the COMP_EN in force at its first read or latest write. The compressed run still covers the whole mix over all 1,024 sets.

.. list-table:: top_bounds
   :header-rows: 1

   * - Test
     - Checks
   * - test_sixteen_writebacks_slow_b
     - With the downstream B channel held, read misses to new super-blocks of 16 sets evict super-blocks with one dirty line each, and a full-line write evicts a super-block of four dirty lines. The largest number of write-backs outstanding at once is reported, and no downstream rule may break. After B is released every request is answered and every line reads back
   * - test_grow_waits_for_busy_engine
     - Sixteen times, a growing write to one fragmented set starts a compaction and a growing write to a second one follows 8 to 23 cycles later, so it finds the engine busy. The offsets cover every phase of its retries against the end of the first compaction. Both writes must be answered within a watchdog of 1,500 cycles, and CNT_COMPACTIONS must advance by two
   * - test_lock_with_shared_subarray_held
     - Raw lines of four neighbouring sets whose rows share one sub-array with row 15, 0 or 8 of a compacting set are read at one request per cycle for 96 cycles from just after the growing write. Hits to the compacting set, offered 18 to 27 cycles after the write, may wait at most 48 cycles beyond unloaded
   * - test_lock_shared_subarray_other_sets
     - The stream of test_lock_with_shared_subarray_held for row 15 of one set. Each hit to another set may take at most 2 cycles more than in the same stream with a write that needs no compaction.
   * - test_lock_rows_still_needed
     - The same stream sweeps the 16 sub-arrays of the compacting set's rows in ascending order from row 0 or 8, or descending from row 15. Hits to the compacting set may wait at most 48 cycles, and each other hit may take at most 2 cycles more than in the same stream with a write that needs no compaction.
   * - test_lock_stream_with_own_set_in_flight
     - The stream of test_lock_shared_subarray_other_sets, with a request to the compacting set in every cycle from 8 to 18 after the growing write, reads and full-line writes that keep their size in turn, so that the pipeline and the issue register hold requests to the set when the engine decides to lock the set. Each other hit may take at most 2 cycles more than in the same stream with a write that needs no compaction, and each request to the set may wait at most 48 cycles beyond its unloaded latency.
   * - test_lock_woken_requests_of_every_kind
     - A set holds 23 lines of 2 segments and 8 zero lines, written in order and then zeroed so that every free run has 2 segments. A full-line write grows a line with no free run beside it to 4 segments, which compacts the set, and 52 requests to the other lines of the set follow one per cycle from 8 cycles after its AW handshake: 21 single-beat and 21 two-beat reads, 5 full-line writes of 2-segment data and 5 two-beat writes that strobe 16 bytes and keep the line at 2 segments, with IDs 2 to 9. The same stream runs first on a set with the same contents whose growing write fits beside a hole. Each request's cycles from its address handshake to its last R beat or its B may exceed those in the stream without the compaction by at most 48. Sixteen trials draw the holes, lines, order and IDs from the seed, and only trials with exactly one compaction, read from CNT_COMPACTIONS, are compared
   * - test_lock_woken_drawn_mix
     - The sets and streams of test_lock_woken_requests_of_every_kind, except that each request is drawn on its own as a read with probability 0.8 and as a write otherwise, each half of one form and half of the other. The number of writes thus varies from trial to trial, and some trials wake more writes ahead of a read than the fixed mix holds. The same limit of 48 cycles applies over 32 trials
   * - test_lock_woken_port_stream
     - The set of test_lock_woken_requests_of_every_kind with holes at lines 1, 5, ..., 29 of set 297, grown at line 19, which compacts it. Eleven strobed and full-line writes are offered on AW in cycles 8 to 18 after the growing write's AW handshake, and 41 reads on AR in cycles 8 to 48, all to line 0 of super-blocks 1 to 7. The same stream then runs in the set 64 away, whose growing write to line 0 fits beside a hole. CNT_COMPACTIONS must advance by one and then by none, and each request may take at most 48 cycles more than its counterpart
   * - test_lock_woken_port_drawn
     - The set of test_lock_woken_port_stream is built in two fresh sets per trial, 16 apart, and the same growing writes compact one and fit in place in the other. In each of 16 trials a burst of 11 writes, strobed or full-line, is offered on AW one per cycle from a cycle drawn between 8 and 11 after the growing write's AW handshake, and 41 single-beat or two-beat reads on AR in cycles 8 to 48. The kinds, the IDs (2 to 9) and the lines are drawn from the seed, and a trial takes its lines either from line 0 of super-blocks 1 to 7 or from every line that is neither a hole nor grown. Each request may take at most 48 cycles more than its counterpart, and only trials where CNT_COMPACTIONS advances by one and then by none are compared
   * - test_lock_holed_set_shared_subarray
     - For row 15, 0 and 8 of three sets that each hold 23 lines of 2 segments and 8 zero lines with holes of 2, four empty neighbours whose rows share the row's sub-array take raw lines up to the sharing row. The last line of each is read by 16-byte hits offered one per cycle in turn for 96 cycles from 2 cycles after a full-line write that grows a line with no hole beside it, and hits to the set take the stream's place 18, 21, 24 and 27 cycles after the write. The same stream runs first in the set 64 away, which holds the same contents and maps its rows to the same sub-arrays, after a growing write with a hole above it that needs no compaction. Each hit to another set may take at most 2 cycles more than its counterpart there.

.. list-table:: top_bounds_512
   :header-rows: 1

   * - Test
     - Checks
   * - test_lock_woken_port_stream
     - The test of top_bounds, on the slice built at 512 sets
   * - test_lock_woken_held_aw_stream
     - Set 85 is built like the set of test_lock_woken_port_stream, with holes at lines 1, 5, ..., 29, and is compacted by a full-line write of raw data to line 19. From 8 cycles after its AW handshake, 22 strobed and full-line writes are offered on AW in cycles 8 to 31, and 30 single-beat and two-beat reads on AR one per cycle in cycles 8 to 37, all to line 0 of super-blocks 1 to 7 with the kinds, IDs, strobed quarters and byte offsets that the test lists. Each write must find its line at its listed size and leave it at the next, and most strobed writes make their line raw. Without the compaction every request is accepted in the cycle it is offered. With it the set's writes fill the W buffer during the lock, so the last writes wait for room for their W data, while their AW handshakes keep the order offered. The same stream then runs in the set 64 away, whose growing write to line 0 fits beside a hole. CNT_COMPACTIONS must advance by one and then by none, each request may take at most 48 cycles more than its counterpart, and every line must read back
   * - test_lock_woken_line_chain_stream
     - Set 178 holds the lines of super-blocks of tags 100 to 107 like the set above and is compacted by a full-line write of raw data to line 19. From 8 cycles after its AW handshake, 6 writes are offered on AW in cycles 8 to 13 (three each to runs 12 and 16, full-line writes of 2-segment data and strobed writes that copy 16 bytes of another 2-segment line and make their line raw) and 46 reads on AR one per cycle in cycles 8 to 53, with the IDs and byte offsets that the test lists. The set is then flushed, built again in the super-blocks of tags 110 to 117, and the same stream runs after a growing write to line 0, which fits beside a hole. CNT_COMPACTIONS must advance by one and then by none, each request may take at most 48 cycles more than its counterpart, and every line must read back. It fails with 67 cycles and is listed in ``dv/known_issues.txt``

The suite top_own_set searches for request streams that miss the own-set limit of a compaction, against the same stream without it. Each trial draws its stream shape from its own generator, seeded from the suite's seed and the trial number, so a trial draws the same stream whichever trials run with it. CI runs 160 trials, which take about 2.5 minutes on one core. ``OWN_SET_TRIALS=N`` on the make command line runs more, and ``OWN_SET_PICK="N ..."`` runs only the trials listed, which is how a failing trial is run alone. ``make search-own-set`` runs 500 trials (``SEARCH_TRIALS=N`` for another count) and is not part of ``make test`` or ``make ci``. The slice at 1,024 sets has room for 512 trials, because every trial takes two fresh sets. The log gives each trial's shape, a table of every request of a trial over the limit, the ten worst trials and the spread of worst waits over the trials.

BREADY is held low in a quarter of the trials, for a number of cycles after a number of B responses of the run. A stretch at a fixed cycle would charge the slice with the whole stretch for a B that the compaction moves into it, and so would a stretch after a fixed number of responses once the compaction changes the order of the B responses. The cycles in which a valid B is refused are therefore taken off the wait of every write whose B comes in or after them, in both runs. This can hide up to the length of the stretch of a write's own wait, so only the trials with BREADY high bound the wait exactly.

.. list-table:: top_own_set
   :header-rows: 1

   * - Test
     - Checks
   * - test_lock_woken_search
     - Each trial builds the set of top_bounds::test_lock_woken_port_stream in two fresh sets 64 apart. A full-line write of raw data to line 19 compacts the first, and one to line 0 grows into the hole above it in the second. The same drawn stream follows each. The shape drawn per trial is: 32 to 56 requests, 0 to 60% of them writes, full-line writes of 2-segment data or two-beat strobed writes (strobing one element in each half, which keeps 2 segments, or one aligned 16-byte quarter with bytes of another 2-segment line, which can turn up to four lines with a hole above them raw), 1 to 8 lines drawn either from line 0 of super-blocks 1 to 7 or from every line that is neither a hole nor grown, 1 to 8 IDs from 2 to 9, single-beat reads at any byte offset and two-beat reads, writes on AW in a burst at one per cycle or with gaps, reads on AR at one per cycle with or without gaps of up to 6 cycles, a first request 0 to 40 cycles after the growing write's AW handshake (writes up to 3 cycles later), and BREADY held low for 8 to 60 cycles after 0 to 12 B responses in a quarter of the trials. RREADY stays high. Each request's cycles from its address handshake to its last R beat or its B, less the cycles in which a valid B was refused in between, may exceed those of its counterpart by at most 48. Only trials where CNT_COMPACTIONS advances by one and then by none are compared, and the worst request of every failing trial is one error. Every read is checked against the model, and every line of both sets is read back after each trial

.. list-table:: top_buffers
   :header-rows: 1

   * - Test
     - Checks
   * - test_buffers_fill_and_write_data
     - 32 misses (partial writes and reads with two targets) wait on held fill data, then the fill data stream under R pauses while 24 more partial-write misses and reads arrive, and upstream R pauses hold the answers. Every read and every merged line matches the model
   * - test_buffers_write_mix
     - 160 writes to 16 cached and 16 absent lines, full-line in both beat orders and partial, back to back on random IDs with upstream pauses, then a read-back
   * - test_buffers_writebacks_held_b
     - 32 full-line writes to a full set evict dirty lines while B is held and AW and W pause, and the largest number of write-backs open at once is reported. The lines read back from memory with the written data
   * - test_buffers_no_allocate_read_stream
     - With ALLOC_EN 0, 48 reads of one absent line are offered one per cycle, with its fill data held for the first 30 cycles, and a full-line write to the line follows 20 cycles after the release. The reads must share one fill, and the line reads back with the model's data with ALLOC_EN 0 and 1

The tag pipeline's unit testbench drives the five sources directly, with stubs for the MSHR file and the write-back buffer, and compares every resolution, set row and data access with its own set model.

.. list-table:: tag_pipe (unit)
   :header-rows: 1

   * - Test
     - Checks
   * - test_init_walk
     - No source is granted during the 1,024-cycle walk, which leaves every set empty and free
   * - test_hit_latency_and_rate
     - Read hits to one set are granted every cycle and resolve 4 cycles after their grant
   * - test_random_stream
     - Reads, writes and commits over three sets with data-array stalls match the model
   * - test_reads_pass_placements
     - Reads behind placements of new lines in resident super-blocks are granted every cycle, and reads behind a placement that evicts a super-block miss on it as the model gives
   * - test_writes_pass_placements
     - Writes behind placements of other lines of their set, each placing a new line, growing a line to a new run or writing in place, are granted every cycle, and a random stream of reads, writes and commits to the same super-blocks with data-array stalls matches the model
   * - test_install_victims
     - INSTALLs that evict dirty super-blocks pay their first victim with the fill reservation
   * - test_evict_and_maint
     - Line and super-block EVICTs, cleans and flushes free the runs and write back the dirty lines that the model gives, with writes to the same sets in between
   * - test_pool_turn
     - An INSTALL that finds no run is replayed as engine busy with the pool empty. A flush refused for the pool takes the turn, a single-line EVICT that would fit is refused behind it, a read miss to the set passes, the turn survives a lock replay, and it passes to the engine when the flush is granted
   * - test_pool_rotation_and_reset
     - The turn goes to the waiters in rotation order after the last holder, and a reset in the middle leaves no turn
   * - test_victim_stall_wb_entry
     - INSTALLs of dirty super-blocks into two full sets, with half of the data accesses stalled and every write-back entry freed 1 to 5 cycles after its allocation, match the model. A stalled victim read keeps every field but its write-back index, which may move to a lower entry freed in the meantime, and each victim read names the entry allocated in the cycle it completes. The test fails unless some stalled victim read moved

The other unit suites each drive one unit with its checker bound.

.. list-table:: Other unit suites
   :header-rows: 1

   * - Suite
     - Tests
     - Checks
   * - compactor
     - test_compact_quiet, test_compact_traffic, test_compact_full, test_compact_aimed, test_compact_worst_traffic, test_place_when_run_fits, test_evict_when_disabled, test_lock_check_fails, test_layout_small, test_handoff_rotation, test_lock_on_stale_analysis
     - The engine on the data array controller, against a layout model. Random sets are compacted without traffic, beside traffic to sets that share their sub-arrays, full after compaction, with every foreground access on one row of the set, and with every foreground access on the row the engine needs most, where the lock must end within 40 cycles of its first cycle. The held requests must never be released before the CCOMMIT resolves, and in quiet sets rewritten whole they must be released at most 12 cycles after it. A held operation that finds a run is placed without a lock, COMPACT_EN 0 evicts a line, a lock whose second analysis finds too few free segments goes back to eviction, the layout at 8 segments matches the model, and engine-busy sources are served in rotation
   * - compressor
     - every_class_back_to_back, compression_disabled, comp_en_per_line, random_three_requesters, request_taken_at_grant, reset_drops_lines_in_flight
     - The shared compressor and its arbiter against the reference model, with lines of every class, ``comp_en`` low and changing per line, random lines from all three requesters, and a reset in the middle of the pipeline
   * - decompressor
     - model_payloads_back_to_back, raw_lines_every_destination, crafted_payloads, base_carry_runs, bypass_beside_full_path, rtl_round_trip, reset_drops_lines_in_flight
     - Payloads of the model and random legal payloads of every size decoded against the model, carries of every length in adding the base, raw lines on the bypass and the full path in the same cycle, round trips through the RTL compressor, and a reset in the middle of the pipeline
   * - data_ctrl
     - test_every_start_and_size, test_size_zero, test_back_to_back, test_forced_grant_stall, test_background_mixed, test_reset_drops_returns
     - The data array controller against a model of segment storage, with every run of every start and size, size 0, random accesses every cycle over sets that share sub-arrays, a forced background grant that stalls the foreground for one cycle, background rows beside foreground traffic, and reads in flight at reset
   * - regs
     - test_reset_values, test_access_types, test_unmapped, test_interrupt, test_error_log, test_counters, test_counter_wrap, test_random_mix, test_maint, test_access_after_reset, test_header, test_register_table
     - The register block against a cycle model of the map, with reset values, PSTRB and access types, unmapped offsets, the interrupt, the error log, both ends of the occupancy counters, the wrap of the event counters, random APB traffic against random events, the maintenance command and its retries, an access in the first cycle after reset, the C header against the table, and the reset value and write-back of every field as the register map of the interface specification gives them
   * - seg_alloc
     - test_exhaustive_8, test_edges_64, test_random_64
     - The allocator against a plain first-fit search, with every free map and size at 8 segments and edge and random maps at 64 segments

.. list-table:: top_random
   :header-rows: 1

   * - Test
     - Checks
   * - test_random_small
     - Each seed of ``RANDOM_SEEDS`` sends ``RANDOM_REQUESTS`` requests to three sets that share sub-arrays, with ten super-blocks per set for eight ways and one to three IDs. The requests are reads, full and partial writes of every shape, exclusive accesses and unsupported bursts, and a tenth of them go to lines whose fills fail or whose write-backs fail, with SLVERR and DECERR. Pauses on all ten channels change at random, whole downstream channels are held for up to 900 cycles, CTRL takes random values, and single ways are cleaned or flushed, all under traffic. The second of three phases ends in a reset with requests open, after which a read, a write and an APB read wait for the first cycle they can be accepted. Every read is checked against the model. The run ends with a read-back of every line, a flush of every set in use with memory compared to the model, CNT_LINES and CNT_SEGS at zero, and IRQ_STATUS, ERR_INFO, the error address and ``irq`` compared with the errors seen on the bus
   * - test_random_wide
     - As test_random_small on twelve sets (two pairs of them sharing sub-arrays) with twenty super-blocks each and 48 IDs. The working set of 160 lines moves every 500 requests, so that super-blocks and single lines are evicted and sets are compacted

CI runs three seeds of each test with 3,000 requests each. The seed alone decides a run's stimulus: the environment's own generator, which draws the pauses and the AXI side fields, is seeded from the run's seed at its start, so a seed gives the same requests alone or after others. A failing seed prints the make command that runs it alone, for example ``make test-top_random RANDOM_SEEDS=34 RANDOM_REQUESTS=12000 TEST_FILTER=test_random_wide``. Before this change the wide test added 1,000 to its seeds and the generator ran on from the seeds before, so the runs listed below drew other stimulus than the same seeds do now. A make run of the suite answers and checks about 15,700 requests, read-backs included, in about 100 seconds on one core (``make test-top_random``). ``RANDOM_SEEDS`` and ``RANDOM_REQUESTS`` on the make command line run other seeds and lengths, for example ``make test-top_random RANDOM_SEEDS="4 5 6 7" RANDOM_REQUESTS=10000``.

Beyond CI we ran seeds 4 to 35 of both tests in sets of eight, seeds 4 to 27 with 6,000 requests (20 to 27 under Verilator) and seeds 28 to 35 with 12,000. A set answered and checked about 76,000 requests at 6,000 and 146,000 at 12,000, in 6 to 7 and 12.5 minutes on one core. Seeds 4 to 27 ran before the front end counted the requests it held. On that RTL seed 34 of test_random_wide with 12,000 requests stopped the slice with 48 requests accepted, their write data all taken and nothing outstanding downstream, while a clean command kept BUSY set. With the count in place seeds 28 to 35 pass (``make test-top_random RANDOM_SEEDS="28 29 30 31 32 33 34 35" RANDOM_REQUESTS=12000``). The cause of that stop has since been found, and the count only changed the order of requests around it. A front-end write held the eviction pool turn while the compaction engine reserved its set. The request table held the write back because of the reservation, and the engine's EVICT was refused because the write held the turn. The holder is now sent in while its set is only reserved, and ``top_pool::test_pool_holder_in_reserved_set`` builds the case directly. It stops without the change and passes with it. After the changes to the commit queue, the pool turn and the CCOMMIT timing, and with the seed alone deciding the stimulus, we ran seeds 4 to 35 of both tests with 12,000 requests again, in four sets of eight seeds side by side (``make test-top_random RANDOM_SEEDS="4 5 6 7 8 9 10 11" RANDOM_REQUESTS=12000`` and likewise, with ``SUITE_TIMEOUT=3600`` because the machine's load average stood between 10 and 20). Every seed passed, and the four sets answered and checked 579,042 requests in 42 to 44 minutes each. The RTL was the current one, but the checkers had not yet ``a_pass_data``. The other top-level suites ran with one to six further seeds each (7, 23, 31, 47, 101 and 211), thirteen of them also under Verilator, and passed apart from their known issues. On the current RTL, with the engine turn wait of every source, the early release of a compacting set's held requests and 16 R slots, seeds 4 to 11 of test_random_small and seeds 4 to 7 of test_random_wide passed with 12,000 requests each (``make test-top_random RANDOM_SEEDS="4 5 6 7" RANDOM_REQUESTS=12000 SUITE_TIMEOUT=2400``, the longer time limit because eight seeds of both tests ran past the suite's 1,200 s on the loaded machine). On the current RTL, with partial writes that pass a compaction lock, seeds 4 to 7 of both tests with 12,000 requests passed (``make test-top_random RANDOM_SEEDS="4 5 6 7" RANDOM_REQUESTS=12000 SUITE_TIMEOUT=3600``, on a loaded machine, where the suite's own limit of 1,200 s was too short for them).

.. list-table:: top_replace
   :header-rows: 1

   * - Test
     - Checks
   * - test_rrip_victim_order
     - In three sets, eight new super-blocks with one dirty line each are cleaned way by way to learn which way holds which tag, and then made dirty again by write hits. Sixty random steps follow in each set: read and write hits, line fills into resident super-blocks, new super-blocks by full-line writes and by partial writes that miss, and flushes of single ways. Every line takes one segment, so only tags cause evictions. An RRIP model of the set, written from the specification, predicts every victim, and the lines written back must be exactly the victim's dirty lines. Hits and line fills must write nothing back, and each request must cause exactly the fills the model expects

.. list-table:: top_pool
   :header-rows: 1

   * - Test
     - Checks
   * - test_line_buffers_full
     - Sixteen sets hold super-blocks with one dirty line each, and a further set is dirty in every line. With fill data and B held and pauses on the other channels of both ports, 32 misses to new super-blocks are accepted and exactly 12 fills go out. Full-line writes to 16 of the missing lines must all have their W data accepted while they wait for the MSHRs, and a 17th write is offered beside them. Fill data are released, so each install evicts one dirty line into its reservation, and a clean of a super-block with four dirty lines takes the pool, so 16 write-backs wait for B. No-allocate writes offered then must wait as well. Everything drains under pauses, every line reads back, and memory holds every line after a flush
   * - test_misses_while_pool_short
     - A clean holds the whole pool while AW is held. 40 no-allocate misses, a second read of each line and hits, and then 8 misses that each evict one dirty line, must finish within 3,000 cycles while AW stays held
   * - test_dropped_fills_while_pool_short
     - Misses take all 12 fill reservations while fill data are held, then a clean takes the whole pool and AW keeps it. Allocation is disabled before the misses in one round and after their fills are requested in the other. The fill data return and the lines are dropped, and 24 more misses must finish within 3,000 cycles while AW stays held
   * - test_pool_installs_wait_while_pool_short
     - With the pool held by a clean, twelve misses evict super-blocks of four dirty lines each, so their installs need pool entries and wait. The reads are answered from the fill buffers, and hits to other sets finish meanwhile. Once AW is released every line reads back, and memory holds every line after a flush
   * - test_pool_install_against_eviction_stream
     - A miss evicts a super-block of four dirty lines, so its install needs three pool entries. Its fill data are held until a stream of writes that each need an engine eviction and of misses whose installs each need one pool entry keeps the pool busy, with AW and B slowed. The install must finish while the stream runs, and at most 98 writes of the stream may be answered meanwhile, since each of them needs at least one pool grant and the specification allows 97 grants to others after the install is refused, one more being allowed for a grant just before
   * - test_no_allocate_reads_merge
     - With allocation disabled, 32 IDs read four absent lines in turn, one read per cycle, once with fill data held and once with them slow. While the data are held each line has exactly one fill, and no fill of a line is ever issued while another fill of it is open or within 15 cycles of the last beat of the one before. A write behind a read of a line every 2 cycles must be answered within 255 + 64 cycles of the line's fill. Every read returns the model's data, and the fills per line are reported
   * - test_engine_two_sets_against_handoff_stream
     - Growing writes to two fragmented sets need compactions while four other sets full of two-segment lines hand the engine a growing partial write every 3 to 7 cycles, each line written once. Both writes must be answered while the stream runs, and at most 13 writes of the stream may be answered between the last W beat of either and its B, which is the set in progress and two rounds of the three other kinds for each of the two writes of one kind. The count starts at the last W beat, because a write needs the engine only once its data are in, and its beats can wait for a W buffer line that the stream's writes hold
   * - test_fill_reservation_under_pool_stream
     - Four sets are full of dirty raw lines, and with AW slowed a stream of eight full-line writes to new lines of those sets keeps the engine taking a pool entry for each eviction. One read miss to an empty set then needs only its fill reservation. Its fill must go out within 1,000 cycles of its AR handshake, and the read must return the model's data. One pool grant may pass the waiting fill, so only a few write-backs beyond five need their B first
   * - test_pool_waiters_against_repeated_compaction
     - Misses hold every fill reservation and, with AW held, a new super-block takes the whole pool. A clean of a set full of dirty lines then takes the pool turn, new super-blocks of three sets full of dirty lines wait behind it, and four growing partial writes compact that set one after another, each leaving one segment less free. AW is released once the first compaction holds the lock. Each waiting write may see at most 6,732 cycles with the pool full (read inside the slice, since the pool count is not at the ports) before its B, the set must compact more than once, and every line reads back and reaches memory on a flush
   * - test_pool_holder_in_reserved_set
     - Two sets are full of dirty two-segment lines. With fill data and AW held, misses take every fill reservation and a new super-block in one set takes the whole pool. A new super-block in the other set is then refused for the pool and must hold the turn, and a growing write to that set must give the engine a reservation of it while the turn stays with the front end. Once AW and fill data are released, both writes must be answered within 3,000 cycles and every line reads back

.. list-table:: top_ports
   :header-rows: 1

   * - Test
     - Checks
   * - test_r_channel_rready_patterns
     - Reads of every supported shape, FIXED reads and writes among them, to zero, compressed and raw lines that hit or miss and to lines whose fills fail with SLVERR or DECERR, are offered one per cycle on four IDs under six RREADY patterns: held low for 400 cycles, toggling in either phase, short random gaps, long random gaps and bursts of 7 low cycles and 2 high. RVALID and RID, RDATA, RRESP and RLAST must hold from RVALID until RREADY, and every pattern must stall a valid beat
   * - test_hit_latency_exact
     - With RREADY high every raw hit takes exactly 9 cycles and every compressed hit exactly 11, alone in six burst shapes, right after RREADY was held low for 1 to 40 cycles, and in streams of one two-beat hit every two cycles of one class, whose lines must start exactly two cycles apart. The two beats of a line are never apart, and 300 hits offered at once return one line every two cycles
   * - test_slave_ready_full_rate
     - 900 hits offered one per cycle, two single-beat reads to one full-line write, are accepted at one per cycle. AR and AW with W are then both offered every cycle with misses and R and B pauses, and the slice must refuse some. Every accepted AR ends in exactly one R burst and every AW in exactly one B
   * - test_request_limit_with_responses_held
     - RREADY and BREADY are held low for 160 to 300 cycles while requests are offered every cycle: a mix of reads and writes, reads of every shape, two-beat reads, full-line writes and partial writes. The slice must refuse requests, hold at most 64 supported requests unanswered, and answer every request after the release. The test counts supported requests only, while the slice counts unsupported ones against its 64 as well
   * - test_read_of_written_line_with_b_held
     - With RREADY high and BREADY held low, eight resident lines in four sets take full-line, 32-byte half and narrow writes on shared and separate AWIDs, three of them twice, and an absent line takes a partial write that needs a fill. Reads on several ARIDs follow each write one cycle after its AW or 30 to 50 cycles later. Every read must return the newest data within 200 cycles of its AR handshake while BREADY is still low, and every B must arrive once BREADY rises
   * - test_writeback_w_throttled
     - Full-line writes of 12 super-blocks into each of four sets that share sub-arrays evict dirty super-blocks while the downstream WREADY is held for 600 cycles, toggles in either phase or pauses at random, and the sets are then flushed under random pauses. WVALID, WDATA, WSTRB and WLAST must hold until WREADY, each write-back's beats must equal the model's line, and memory must hold every line
   * - test_apb_reads
     - Back-to-back APB transfers with PSEL held: every register and 14 unmapped or unaligned offsets after reset, then reads of every register mixed with writes of CTRL and IRQ_ENABLE under random strobes and refused writes, under 900 random requests. Every transfer completes in its first access cycle, PSLVERR and PRDATA are as the register map predicts, CNT_LINES never falls and stays within the lines requested, and both counters equal the model once idle. A flush held busy by a held B reads BUSY at once and refuses a second command
   * - test_compaction_array_conflicts
     - Six fragmented sets compact in turn while requests arrive every cycle for 200 cycles, starting 12 cycles before to 8 cycles after the growing write: hits and same-size writes to the compacting set, and hits, full-line writes and partial writes to the sets 64 and 128 above it, the set 512 apart and two neighbours. Each set must compact exactly once, at least 20 requests must be accepted while the growing write is open, every read must match the model, and every line must read back, reach memory on a flush and read back again
   * - test_read_after_failed_fill_under_compaction
     - Set 311 holds 23 lines of 2 segments and 8 zero lines in all 8 super-blocks, with every free run 2 segments long, and memory answers fills 30 cycles after AR. A two-beat read of the set's absent line (ID 1) misses and its fill fails with SLVERR on both beats, and 14 cycles after the read a full-line write of raw data to a line with no free run beside it compacts the set. The read gets SLVERR on both beats. A second read of the line (ID 2) accepted 12 cycles after the failed fill's last beat must send a fill of its own and return the line's data with OKAY, and the set must compact once
   * - test_read_after_failed_fill_under_compaction_decerr
     - As test_read_after_failed_fill_under_compaction, with the fill answered DECERR
   * - test_read_after_failed_fill
     - Without a compaction, eight absent lines in turn have their fills fail, alternately with SLVERR and DECERR, and a second read of each is accepted 1 to 8 cycles after the failed fill's last beat. Each second read must send a fill of its own and return the line's data with OKAY
   * - test_writes_beyond_data_room
     - With the downstream R channel held, 24 absent lines take a read miss each and then a full-line write each, offered back to back, so no write can be stored. AWREADY must stay high in every cycle with AWVALID high and fewer than 63 requests held, the W beats of exactly 16 writes must be taken and the first beat of the 17th must wait. Reads of every line follow the AWs, and once R is released every write and read must end with the model's data and every line must read back
   * - test_partial_write_misses_data_room
     - As test_writes_beyond_data_room, with partial writes of one or two beats to the 24 absent lines and no reads ahead of them, so each write waits for a fill of its own. A partial write that misses frees its W buffer line when its miss takes the data, so the test requires the data of at least 16 writes rather than exactly 16, and reports how many were taken (24 in our runs)
   * - test_offer_order_with_room_full
     - With the downstream R channel held, 64 reads of 16 absent lines fill the request room. A full-line write of a resident line and a two-beat read of that line are then offered, the AW 1 or 6 cycles ahead, the AR 1 or 6 cycles ahead, or both in the same cycle, and R is released 40 cycles later. Neither may be accepted while the room is full. The one offered first must be accepted first, an AR offered with the AW must not be accepted after it, and the read must return the write's data exactly when the AW was offered first
   * - test_w_before_aw
     - The W beats of full-line and 32-byte writes to resident lines are offered 1 to 30 cycles before their AW, with a read of the line offered ahead of the AW and one after it. The read accepted before the AW must return the old data. The W of a further write is then offered 40 cycles before its AW while 16 full-line writes hold their data behind held fills, and none of its beats may be taken until R is released

The port checks of top_ports run in the environment's clock loop. They also check the downstream AR and AW channels and the upstream B channel for stable payloads, and flag an X on any VALID or READY output. The exact hit figures are what the slice reaches today, one cycle inside the specification's limits, so that a stage added on the R path fails. The limits are checked as well. The suite runs in about 50 s on one core (``make test-top_ports JOBS=1``).

Cover points
------------

Cover points are sampled with cocotb-coverage and written to ``cover_points.yml`` in each run folder.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
   * - top.request.form
     - read and write of every supported shape (line, line WRAP from the upper half, half, narrow, narrow WRAP) and every unsupported shape (FIXED, reserved, long, crossing, misaligned WRAP)
   * - top.request.response
     - OKAY and SLVERR, for reads and writes
   * - top.request.exclusive
     - exclusive read, exclusive write
   * - top.request.same_id_depth
     - 1, 2, 3 and 4 or more requests of one ID open at the handshake, for reads and writes
   * - top.request.read_latency
     - at most 10 cycles, miss, miss over 400 cycles
   * - top.downstream.fills
     - 1, 2 to 11 and 12 fills outstanding
   * - top.downstream.writebacks
     - 1, 2 to 15 and 16 write-backs outstanding
   * - top.apb.access
     - read and write, with and without PSLVERR
   * - top.reset.traffic
     - reset when idle, with requests open, with requests and write-backs open

Running
-------

Each top-level suite is a folder under ``dv/tests`` and runs with ``make test-top_basic`` (likewise ``top_order``, ``top_stress``, ``top_perf``, ``top_regs``, ``top_compress``, ``top_review``, ``top_compaction``, ``top_lock_partial``, ``top_capacity``, ``top_bounds``, ``top_bounds_512``, ``top_own_set``, ``top_buffers``, ``top_random``, ``top_replace``, ``top_pool``, ``top_ports`` and ``top_checkers``). The unit suites are folders under ``dv/unit`` and run the same way (``make test-tag_pipe``, likewise ``compactor``, ``compressor``, ``data_ctrl``, ``decompressor``, ``regs`` and ``seg_alloc``). ``make test`` runs all of them but the netlist suite ``gl_smoke``. ``SEED=N`` changes the seed and ``TEST_FILTER=REGEX`` picks tests. Setting ``COO_TRACE_LINES`` to a comma-separated list of line addresses logs every request, response, fill and write-back of those lines, which is the quickest way to turn a failure into a short case.

A suite passes when every test passes or fails only on a known issue. The environment fails a test with the number of its errors on the first line of the failure message and each error on a line of its own, at most 200 of them. A missed limit is one error that begins with ``limit missed:`` and gives the figure and the limit. ``dv/known_issues.txt`` lists each known issue as the test's name and its reason, followed by ``excuse:`` lines, each a regular expression that must match a whole error line. A listed test fails the suite when any of its errors matches no excuse, when its failure does not list its errors (an exception, or more than 200 errors) and when its entry has no excuse. A listed test that passes is reported by the suite and in the summary of ``make test``, so that its entry can be removed. Mutant m079 checks that the read-back of a listed test still fails the suite (see the mutant notes, section Known-issue row).

Measured figures are printed as ``RESULT name value unit`` lines in the suite log (``build/test/<suite>/sim.log``):

- ``raw_hit_latency`` and ``compressed_hit_latency`` from test_raw_hit_latency
- ``accepted_requests_per_cycle_one_id``, ``accepted_requests_per_cycle_many_ids`` and ``accepted_requests_per_cycle_one_id_distinct_lines`` from test_throughput_mixed_one_per_cycle
- ``hit_lines_per_two_cycles_one_id`` and ``hit_lines_per_two_cycles_many_ids`` from test_hit_every_two_cycles
- ``single_beat_compressed_acceptance_cycles``, ``single_beat_raw_acceptance_cycles`` and ``two_beat_compressed_bandwidth_cycles`` from the three tests of the same names
- ``init_cycles`` after every reset, and the largest numbers of outstanding fills and write-backs from the stress tests
- ``capacity_lines_compressed``, ``capacity_lines_raw`` and ``capacity_ratio`` from test_capacity_mix
- ``occupancy_lines``, ``flush_under_miss_stream`` and ``review_grow_compactions`` from the register and review suites
- ``review_engine_turn_compactions_ahead_of_write`` and ``review_engine_turn_compactions`` from test_review_engine_turn_under_install_stream
- ``review_release_near_bound_probes``, ``review_release_longest_kept_gap``, ``review_release_shortest_released_gap`` and ``review_release_kept_after_fill`` from test_review_release_under_read_stream, and ``review_lock_wait`` and ``review_lock_wait_without_commits`` (the longest wait of the read beyond its unloaded latency, with and without the four writes) from test_review_lock_wait_with_commits_behind, and ``review_woken_requests`` and ``review_woken_<kind>_added`` (the largest latency added by the compaction to each kind of request) from test_review_lock_wait_woken_requests
- ``buffers_writebacks_open_max`` and ``buffers_no_allocate_fills`` from the buffer suite
- ``compaction_own_set_wait`` (the longest wait beyond the unloaded latency of a hit to a compacting set), ``compaction_first_hit_wait`` and ``compaction_grow_write_response`` from test_grow_one_to_four_fragmented, ``compaction_fill_outstanding_wait`` from test_compaction_with_fill_outstanding
- ``compaction_other_set_added`` and ``hit_stream_idle_added`` (the same stream without a compaction) from test_compaction_under_hit_stream
- ``random_small_requests`` and ``random_wide_requests`` (requests answered and checked over all seeds) from the random suite, and ``rrip_checked_evictions`` from test_rrip_victim_order
- ``buffers_fills_outstanding_with_32_misses``, ``buffers_w_lines_held``, ``buffers_writebacks_outstanding``, the cycles the misses took with the pool short, ``pool_install_wait_under_eviction_stream``, ``fill_reservation_wait_under_pool_stream``, ``no_allocate_merge_fills_held`` and ``no_allocate_merge_fills_slow`` (fills for 128 reads of four lines) and ``engine_wait_against_handoff_stream``, and from test_pool_waiters_against_repeated_compaction ``pool_chain_compactions``, ``pool_chain_turns_passed_on`` (turns that ended without a grant), ``pool_chain_waiter_answered_max`` (cycles from the AW release to the last waiting write's B) and ``pool_chain_waiter_full_cycles_max``, from the pool suite
- ``lock_woken_added`` (the largest latency added by the compaction to a request of the stream) and ``lock_woken_trials_compared`` from test_lock_woken_requests_of_every_kind, ``lock_woken_drawn_added`` from test_lock_woken_drawn_mix, and ``lock_woken_port_drawn_added`` and ``lock_woken_port_drawn_trials_compared`` from test_lock_woken_port_drawn, ``lock_woken_held_aw_added`` from test_lock_woken_held_aw_stream, ``lock_woken_line_chain_added`` from test_lock_woken_line_chain_stream, and ``lock_woken_search_added`` (the largest over all compared trials), ``lock_woken_search_over_limit``, ``lock_woken_search_trials``, ``lock_woken_search_compared`` and ``lock_woken_search_left_out`` from test_lock_woken_search
- ``compact_stall_with_followers``, ``compact_stall_longest_follower_wait`` and ``compact_disabled_evictions`` from test_compaction_counters, and the number of compactions in every compaction test
- ``writebacks_outstanding_with_b_held`` from test_sixteen_writebacks_slow_b and ``engine_busy_follower_response`` from test_grow_waits_for_busy_engine
- ``lock_held_subarray_own_set_wait``, ``lock_held_subarray_other_set_over_unloaded`` and ``lock_held_subarray_other_set_added`` from test_lock_with_shared_subarray_held, ``lock_held_subarray_one_set_added`` from test_lock_shared_subarray_other_sets, the same three with the prefix ``lock_sweep`` from test_lock_rows_still_needed, ``lock_in_flight_other_set_added`` and ``lock_in_flight_own_set_wait`` from test_lock_stream_with_own_set_in_flight, and ``lock_holed_row<row>_other_set_added`` for rows 15, 0 and 8 from test_lock_holed_set_shared_subarray. The first is the longest wait of a hit to the compacting set beyond unloaded, the second the largest latency of a hit to another set beyond unloaded, and the third the largest difference to the same stream with a write that needs no compaction
- ``r_stalled_cycles_<pattern>`` (cycles a valid R beat waited for RREADY), ``raw_hit_cycles``, ``compressed_hit_cycles`` and ``hit_lines_per_two_cycles``, ``accepted_requests_per_cycle`` and ``refused_cycles_saturated_<channel>``, ``requests_held_unanswered_<mix>_<round>``, ``read_after_write_b_held_worst_cycles`` (the longest read from AR handshake to last beat with BREADY low), ``writeback_w_stalled_cycles_<pattern>`` and ``writebacks_compared``, ``cnt_lines_reads_under_traffic``, ``compactions_per_episode``, ``requests_during_growing_write``, ``held_writes_<kind>_aw_accepted`` and ``held_writes_<kind>_data_taken`` (AWs accepted and writes whose W beats were taken with every store held), ``offer_order_ar_minus_aw_handshake`` and ``w_before_aw_taken_early`` (writes whose W beats were all taken before their AW) from top_ports

Limits
------

- The compaction tests build their sets line by line from an empty set and predict the layout with the placement rules of the specification (section Organization). A test that needs a compaction checks that the prediction forces one whatever the placement of the growing line's own old run. Only test_compaction_counters fails on a count that differs from the prediction, and the other tests report it.
- A hit's wait on a compacting set is counted from the first cycle its AR is offered, so a wait for ARREADY counts as well. In our runs a hit offered with the growing write or one cycle later reached the set before it was locked, so the followers every 3 cycles are what meet the lock.
- test_compaction_under_hit_stream spreads its hits to other sets over many sets, the sets 64, 128, 256 and 512 apart from the compacting one included. The top_bounds lock tests aim at the sets whose rows share sub-arrays with the compacting set, as the section Organization of the specification gives them.
- A stream of single-beat hits offered at one per cycle is accepted at that rate, but its hits are not all as fast as on an idle slice. In the lock tests of ``top_bounds`` the stream without any compaction was up to 3 cycles over unloaded. The specification bounds latency only for an otherwise idle slice, so the lock tests compare each hit to another set with its counterpart in the same stream with a write that needs no compaction, and report the latency over unloaded as well. Hits to the locked set are replayed and retried, and each retry takes a pipeline slot from the stream, which is part of what the comparison counts.
- The order of a fill error and a write-back error in the log is checked only when their responses are apart by more than the fill's two beats, because the specification does not say which beat of a fill carries its error. Inside that window either order is accepted.
- The memory model takes one read burst and one write burst at a time and answers each at once, unless the test gives it a latency. Its address queues are deepened to 64 reads and 32 writes. Apart from the latency ranges, long memory latency is imitated by holding and pausing its channels.
- Write-back data are compared as they leave the slice only in test_writeback_w_throttled, where no line is written again after it is stored. Elsewhere lost or stale write-backs show up in the read-back at the end of each test, and in the memory checks after a clean or flush.
- The limit of 12 fills in flight is checked as the number of fill ARs open on the downstream port.
- The specification does not say whether a clean changes a re-reference value. The replacement test learns the ways by cleaning each one once, and assumes that a clean leaves the values alone.
- The ports do not show when a write is stored or when a miss takes a partial write's data. The W buffer limit is therefore checked only where no write can be stored: test_writes_beyond_data_room holds full-line writes behind held fills and requires exactly 16 writes' data, and test_line_buffers_full of the pool suite requires the data of 16 full-line writes behind misses to be taken. A partial write that misses may give up its line before its fill returns, so test_partial_write_misses_data_room checks only that at least 16 writes have their data taken. We read the rule for WREADY as the only reason for it to stay low, which is what the lower bound of 16 rests on.
- An AR accepted in the same cycle as an AW is ordered before it, so test_offer_order_with_room_full counts an AR accepted together with an AW that was offered earlier as accepted out of order.
- The specification does not say whether W beats offered before their AW may be taken. test_w_before_aw reports how many writes had their W beats taken early and checks only that such a write takes effect at its AW handshake and that no beat is taken beyond the data of 16 writes.
- When a no-allocate line is let go cannot be seen at the ports, and the specification gives no time for the release to take effect. test_review_release_under_read_stream takes a read as taken on between its AR handshake and its first R beat less the quickest latency of a merged read, counts the next read from its handshake, and allows 5 cycles either side of the 15-cycle bound and 10 either side of the 255-cycle bound. Inside those margins either outcome passes.
- The case of test_review_lock_wait_with_commits_behind cannot place its read on the lock directly, because the lock is not visible at the ports. The test varies the read's offset from the first growing write instead.
- A request that waits behind other requests to its own set waits for them as well as for the lock. test_review_lock_wait_woken_requests therefore compares each request with the same stream on a set whose writes all find a run, so that only the compaction's share is counted.
- The pool count is not visible at the ports. test_pool_waiters_against_repeated_compaction reads it inside the slice to count the cycles with the pool full, and the bound checker asserts the same bound on every waiter.

Formal proofs
-------------

We prove the segment allocator, the set invariant, the compaction layout and a whole compaction pass with SymbiYosys on an 8-segment set. Yosys reads the sources through ``read_slang``, whose proofs take immediate assertions or a clocked assertion of one expression, so every proved property is written as an immediate assertion in a proof wrapper under ``formal/``. Each of them also runs in simulation as a concurrent assertion of the same name in a bound checker. The allocator has no clock, so ``coo_first_fit_chk`` is bound to the tag pipeline and to the compaction engine and checks their allocator instance at every clock edge. ``coo_seg_alloc_chk`` keeps deferred immediate assertions of the same properties on every allocator instance, the clockless unit testbench included. The set invariant is asserted on every tag write by ``coo_tag_pipe_chk``, and the layout properties on every layout result the engine uses by ``coo_compactor_chk``.

.. list-table:: Proofs
   :header-rows: 1

   * - Proof
     - Wrapper
     - Segments
     - Method
     - Assertions
     - Time
   * - seg_alloc_fit
     - coo_seg_alloc_fit
     - 8
     - bounded, depth 1
     - 5
     - 4 s
   * - seg_alloc_fit_64
     - coo_seg_alloc_fit
     - 64
     - bounded, depth 1
     - 5
     - 11 s
   * - set_invariant
     - coo_set_invariant
     - 8
     - k-induction, depth 2
     - 4
     - 169 s
   * - compact_invariant
     - coo_compact_invariant
     - 8
     - k-induction, depth 6
     - 12
     - 55 s
   * - compact_invariant_groups
     - coo_compact_invariant
     - 8
     - k-induction, depth 6
     - 12
     - 50 s
   * - compact_layout_all
     - coo_compact_invariant
     - 8
     - k-induction, depth 6
     - 12
     - 5 s
   * - compact_pass
     - coo_compact_pass
     - 8
     - bounded, depth 16
     - 6
     - 133 s

The times are from one ``make formal`` run on the 8-core build machine while other jobs kept its load average between 10 and 20, 7 min 7 s in all. An idle machine is faster.

.. list-table:: Proved properties and their simulation checks
   :header-rows: 1

   * - Assertions (same name in wrapper and checker)
     - Proofs
     - Checker
   * - ``a_found``, ``a_lowest``, ``a_in_range``, ``a_run_free``, ``a_size_zero``
     - seg_alloc_fit, seg_alloc_fit_64 (``formal/coo_seg_alloc_fit.sv``)
     - ``coo_first_fit_chk``, concurrent, on the allocators of ``coo_tp_place`` and ``coo_compactor``. ``coo_seg_alloc_chk`` has the same names as deferred immediate assertions, except ``a_in_range``, which its ``a_run_free`` includes
   * - ``a_set_count``, ``a_set_overlap``, ``a_set_valid_free``, ``a_set_wrap``
     - set_invariant (``formal/coo_set_invariant.sv``)
     - ``coo_tag_pipe_chk``, concurrent, on every tag write
   * - ``a_layout_overlap``, ``a_layout_wrap``, ``a_layout_free_map``, ``a_layout_count``, ``a_layout_order``, ``a_layout_no_rise``, ``a_layout_packed``, ``a_layout_used``, ``a_layout_held_start``, ``a_layout_invalid``, ``a_layout_moved``, ``a_layout_moved_used``
     - compact_invariant, compact_invariant_groups, compact_layout_all (``formal/coo_compact_invariant.sv``)
     - ``coo_compactor_chk``, concurrent, on every layout result read under the lock
   * - ``a_pass_count``, ``a_pass_overlap``, ``a_pass_valid_free``, ``a_pass_wrap``, ``a_pass_data``, ``a_pass_packed``
     - compact_pass (``formal/coo_compact_pass.sv``)
     - ``coo_compactor_chk``, concurrent ``a_pass_data`` at the end of every pass, against the segments as they returned from the read pass. The set after the CCOMMIT is checked by ``a_set_count``, ``a_set_overlap``, ``a_set_valid_free`` and ``a_set_wrap`` of ``coo_tag_pipe_chk`` on its tag write, and ``a_pass_packed`` has no checker of its own, because the write pass cannot end before every row is packed

The allocator proof leaves ``free_map`` and all eight codes of ``size`` free. The wrapper computes its reference from shifted run masks and asserts:

- ``a_found``: ``found`` is 1 exactly when ``size`` is at most 4 and some run of ``size`` free segments fits without wrapping.
- ``a_lowest``: no such run starts below ``start``.
- ``a_in_range`` and ``a_run_free``: the run [``start``, ``start`` + ``size``) lies inside the set and every segment of it is free.
- ``a_size_zero``: size 0 gives ``found`` 1 and ``start`` 0.

The allocator holds no state, so a bounded proof of depth 1 covers every input and is complete. We run it at the shipped 64 segments as well, which takes a few seconds.

The set proof holds a free map and four line entries (valid, start and size). Its first state is arbitrary apart from the assumption that it meets the set invariant. Each cycle applies one operation to one entry, with any size from 0 to 7, and the allocator places the run:

- A place gives an invalid entry the first-fit run, when one is found.
- A free returns the run of a valid entry.
- A grow moves a valid entry to a new first-fit run with its old run counted as free, as the tag pipeline does. The new size may be any size, not only a larger one.
- A shrink keeps the start of a valid entry and returns the segments past its new size.

An operation whose condition fails leaves the set unchanged. The invariant has four assertions: ``a_set_count`` (the sizes of valid lines plus the free segments equal 8), ``a_set_overlap`` (no segment in two lines), ``a_set_valid_free`` (no segment of a valid line is free) and ``a_set_wrap`` (no valid run past the last segment). The last one is needed for induction, because a run past the end would hand back fewer segments than its size when freed. Induction at depth 1 already succeeds. We run depth 2 so that the base case covers one whole operation, and a broken step then ends in a counterexample from a valid set instead of an undecided induction. The set proof uses Bitwuzla, which decides it in about half the time Yices needs.

The compaction proof drives ``coo_compact_layout`` as the engine does, with a reset in the first cycle and ``calc`` and the set inputs free in every cycle after it. The wrapper keeps the inputs of the last ``Latency`` cycles and checks each result when ``ready`` is asserted, ``Latency`` cycles after its ``calc``, against the set it was computed from. ``Latency`` is a constant of the wrapper equal to the layout's four stages, and nothing else in the proofs depends on it. A set given with ``calc`` is assumed to meet the set invariant. Exactly one entry is held, no two valid runs overlap (the held line's old run included), no valid run wraps, and the sizes of the kept lines (valid and not held) plus the held size are at most 8. The layout has no free map input, so the count part of the invariant reduces to that bound.

The shipped module has 32 line entries, and a proof over all of them does not finish. Every result compares the 32 new starts pairwise, and the summing stage adds up to 32 sizes into every start, which is too wide for the solvers we have. We tried the following, on a machine shared with other jobs:

- k-induction with Bitwuzla and all 32 entries free, stopped after 10 minutes;
- a bounded run of depth 6 with all 32 entries free, which is complete for this feed-forward pipeline, stopped after 10 minutes in step 5 (the first step with a result) with Bitwuzla and with ABC's ``bmc3``;
- k-induction with eight entries, two in each of the four groups the summing stage had then, stopped after 11 minutes;
- ABC's ``pdr`` on the four-entry proof below, stopped undecided after 8 minutes.

The entry count is now a parameter of the layout (``ENTRIES``, a multiple of 4, 32 in the product), and the summing stage has one group for every four entries. A set of 64 segments has 32 entries, so a set of 8 segments has 4, and ``compact_layout_all`` proves the layout with all 4 entries of such a set free, in a few seconds. With 8 entries at 8 segments the same proof did not finish within 5 minutes.

``compact_invariant`` and ``compact_invariant_groups`` keep checking the shipped 32 entries, which the whole proof does not, because its summing stage has a single group. Each confines lines to the four entries in the wrapper's ``ACTIVE`` parameter, and the other 28 entries are assumed invalid and not held. ``compact_invariant`` uses entries 0, 1, 9 and 31, which puts two lines in one group of the summing stage, and ``compact_invariant_groups`` uses entries 4, 13, 22 and 31, each in a different group (the stage has eight groups of four entries). Sizes range over 0 to 7. Sets of more than four lines at 32 entries are checked only in simulation, by ``coo_compactor_chk`` on every compaction and by the model comparison of the layout in the compactor unit testbench. The assertions of all three proofs are:

- ``a_layout_overlap``: no two runs of the new layout overlap, the held run included.
- ``a_layout_wrap``: no run passes segment 7.
- ``a_layout_free_map``: ``free_map`` is exactly the complement of the runs.
- ``a_layout_count``: the kept sizes, the held size and the free segments add up to 8, so every line keeps its size.
- ``a_layout_order``: two kept lines keep the order of their old starts.
- ``a_layout_no_rise``: no kept line gets a new start above its old one.
- ``a_layout_packed`` and ``a_layout_used``: the kept runs fill exactly [0, ``used``) and ``used`` is the sum of the kept sizes.
- ``a_layout_held_start``: the held entry starts at ``used``.
- ``a_layout_invalid``: an entry that is neither valid nor held gets start 0.
- ``a_layout_moved`` and ``a_layout_moved_used``: ``moved`` holds the held run and every run of a kept line whose start changed, and no free segment.

A line of size 0 holds no segment, so ``a_layout_order`` and ``a_layout_no_rise`` skip it. Without that exception the proof fails on a size-0 line whose old start lies inside another line's run, which then gets the same new start as the next line. Nothing is moved for such a line, so the result is harmless. Depth 6 lets the base case run one result from reset to ``ready``. Induction needs a depth of at least ``Latency``, so the same depth also proves a layout with a fifth stage, where the base case then ends before the first result. We tried this on a copy of the module with an extra output stage: with ``Latency`` set to 5 the proof passes, and with ``Latency`` left at 4 the induction fails on ``a_layout_used`` and the proof ends undecided, which ``make formal`` counts as a failure. Adding a stage to the layout therefore needs only the ``Latency`` line of the wrapper changed. A copy of the module with ``<=`` in the order compare, and one with ``>`` in the free map compare, each end in a counterexample.

The pass proof takes the layout and the set buffer (``coo_compact_buf``, with its segment count, entry count and segment width as parameters) at 8 segments, 4 entries and 4 bits per segment, and runs one compaction from reset as the engine does. In the first cycle after reset the locked set, its free map, the contents of its 8 segments and the held line's payload are free, and the set is assumed to meet the set invariant with its free map the complement of its runs, one entry held and the held size no larger than the free segments with the held line's old run counted. The wrapper then reads the 2 rows of each bank into the buffer, computes the layout, packs the rows in ascending order and applies the pointer update as the CCOMMIT does: kept lines take their new starts, the held entry becomes valid with its new start and size, and the free map is replaced. From then on it checks:

- ``a_pass_count``, ``a_pass_overlap``, ``a_pass_valid_free`` and ``a_pass_wrap``: the updated set meets the set invariant;
- ``a_pass_data``: every segment of a kept line's new run holds the segment of its old run at the same offset, and every segment of the held run holds the payload, as the row writes read it from the buffer, for any two rows of every bank and either choice between them;
- ``a_pass_packed``: every row is marked packed.

The wrapper runs one pass and then holds still, so the bounded run of depth 16, five cycles past the first check, covers every pass of such a set. A copy of the buffer that takes each source segment one place too high ends in a counterexample on ``a_pass_data`` at depth 12, and fails ``a_pass_data`` of ``coo_compactor_chk`` in compactor::test_compact_quiet. The proof covers the layout, the buffer and the pointer update. The row requests, the lock and the CCOMMIT's path through the tag pipeline are left to simulation. So is the packing of rows while the read pass goes on, which ``a_pack_source_read`` and ``a_read_before_pack`` of ``coo_compactor_chk`` check on every pass.

``make formal`` runs every proof under ``formal/`` and prints one line per proof with its result, method, depth, number of assertions and run time. It fails on any result other than PASS, on a proof whose model holds no assertion, on a missing tool or solver, and on a time-out (``FORMAL_TIMEOUT``, 900 s by default). Logs are written to ``build/formal/``. ``make ci`` runs it after ``make coverage``. The release run of the first five proofs took 5 min 16 s of wall time (the sum of their times) and 2 min 33 s of processor time.

The proofs leave out the following:

- The layout is proved over every entry only at 4 entries. At the shipped 32 entries the proofs cover four entries at a time (see above).
- The pass proof takes the row reads and the packing order as the engine issues them, and does not prove the engine's own sequencing, the row steering or the CCOMMIT's path through the tag pipeline.
- The layout is checked only in the cycle of ``ready``. The engine reads it later, which is correct only while the engine holds the set inputs unchanged. That is not proved, and ``a_layout_inputs_held`` in ``coo_compactor_chk`` asserts it in simulation.
- The set proof checks the allocator inside a model of the set update. The tag pipeline's own update, which forms the free map in T3 and clears the placed run in T4, is checked only by ``coo_tag_pipe_chk`` in simulation.

Coverage
--------

``make coverage`` runs every suite of the slice under Verilator in parallel, merges the coverage data of all runs with ``verilator_coverage`` and reports line and branch coverage for each unit (one folder under ``rtl/``) and in total. The checker modules and the RAM models are left out. The merged data, an annotated copy of the sources and the list of uncovered lines and branches (``uncovered.txt``) are written to ``build/cov/``.

The compression controller is measured in the same run and judged on its own. Every suite named ``mcc_`` joins by its name, and the top-level ones share one Verilator model of ``coo_mcc``, built beside the slice's model before the suites start. The controller's data are merged apart from the slice's and counted over the folders under ``rtl/mcc/`` but ``rtl/mcc/chk``, so the codec, package and RAM wrappers that the controller reuses are counted from the slice's own suites only. Its exclusions are listed in ``dv/coverage/mcc_exclusions.txt`` and its cover points in the Cooma-MCC verification notes, section Cover points, and its report goes to ``build/cov/mcc/``. The rules below apply to each block alone, and ``make coverage BLOCK=llc`` or ``BLOCK=mcc`` measures one of them.

We count as follows:

- A line counts when it lies in a procedural block, and it is covered when any block containing it ran. Continuous assignments carry no coverage point in Verilator, so they are not counted.
- A branch is one arm of an ``if`` or a ``?:``, or one ``case`` item. Instances of a module are summed, so a branch is covered when any instance took it.

The target fails when total line or branch coverage after exclusions is below 90%, when a suite does not build, run or pass (known issues count as passing, as in ``make test``), when a suite leaves no coverage data, or when an RTL source changed after the runs began. It also fails when a bin of a cover point in the table of section Cover points stays empty over all suites.

Exclusions are listed in ``dv/coverage/exclusions.txt``, one per line with the file and line, the metrics left out, the text of the line and the reason. Only code that cannot be reached by design is excluded. An entry whose line text has changed, or whose code was run, fails the target, so a stale or wrong exclusion cannot hide code.

Every suite that sets ``SUITE_RANDOM_INIT`` (the top-level suites and data_ctrl) runs from random initial state under Verilator too, built with ``--x-initial unique`` and ``--x-assign unique`` and run with ``+verilator+rand+reset+2`` and the suite's seed. Two effects of Verilator's random start had kept the top-level suites at zeros:

- A clock that starts high counts as a rising edge at time 0, and the testbench drove reset only after that edge, so the checkers could see random state at it. The environment now drives ``rst_n`` low before the simulator first evaluates the design.
- The same edge entered the history of ``a_not_ready_in_reset`` in ``coo_regs_chk`` as a reset edge, while PREADY kept its random value through it, so the property failed at the first real edge. The property now samples PREADY at the falling edge after a reset edge, and counts a rising edge only once a falling edge has been seen.

We take neither for a fault of the design, because the simulator of ``make test`` runs the same suites from random state without either failure and has no edge at time 0.

Verilator records no hit for a ``case`` or ``if`` item that ends in ``return`` inside a function. The 15 items of ``decode`` in ``coo_regs`` therefore show as uncovered although the register tests read every offset, and so do the items of ``pool_id``, ``pool_src`` and ``pool_tag`` in ``coo_tp_pkg``, which the pool tests reach. They are not excluded.

.. list-table:: Coverage after exclusions (``make coverage``)
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - compress
     - 83/83 (100%)
     - 29/29 (100%)
   * - data
     - 288/288 (100%)
     - 184/185 (99.5%)
   * - frontend
     - 340/341 (99.7%)
     - 281/284 (98.9%)
   * - mshr
     - 226/226 (100%)
     - 158/159 (99.4%)
   * - pkg
     - 6/6 (100%)
     - none
   * - ram
     - 17/17 (100%)
     - 2/2 (100%)
   * - regs
     - 77/92 (83.7%)
     - 77/92 (83.7%)
   * - tagpipe
     - 453/463 (97.8%)
     - 208/217 (95.9%)
   * - total
     - 1490/1516 (98.3%)
     - 939/968 (97.0%)

Every bin of every cover point in the section Cover points is hit. test_sixteen_writebacks_slow_b reaches the bin of 16 write-backs outstanding. The rest of the uncovered code is a few single branches and the replay of a partial write on a locked set in the tag pipeline's decision.

.. list-table:: Coverage of the controller after exclusions (``make coverage``)
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - alloc
     - 123/123 (100%)
     - 80/80 (100%)
   * - axi
     - 38/38 (100%)
     - 38/38 (100%)
   * - datapath
     - 86/86 (100%)
     - 82/82 (100%)
   * - frontend
     - 233/233 (100%)
     - 173/176 (98.3%)
   * - mcc (package)
     - 4/4 (100%)
     - none
   * - meta
     - 385/385 (100%)
     - 228/228 (100%)
   * - regs
     - 151/151 (100%)
     - 117/117 (100%)
   * - repack
     - 73/73 (100%)
     - 93/93 (100%)
   * - total
     - 1093/1093 (100%)
     - 811/814 (99.6%)

The controller's figures are from the ``make coverage`` run of the final rehearsal of ``.ci/run`` that the section Continuous integration gives, on the controller's final RTL, in which the slice's figures were 98.6% of lines (1,442 of 1,462) and 96.6% of branches (881 of 912). The slice's table above comes from ``make coverage BLOCK=llc`` on its current RTL. Every bin of the controller's cover points is hit, and 13 exclusions apply. The three uncovered branches are function returns that Verilator does not record, as the Cooma-MCC verification notes explain in their section Coverage, together with the exclusions and the run time of the controller's part.

Suites with the same top level and the same sources share one Verilator model. ``dv/scripts/verilator_model.sh`` builds it under ``build/verilator/`` in a folder named by a hash of the options and of every source file, and a later run or another suite reuses it until a source changes. ``make coverage`` builds the top-level model first with every job and then runs all suites, the longest first. The times of the whole run are in the section Continuous integration.

Continuous integration
----------------------

``make ci`` runs ``lint``, ``test``, ``elab``, ``coverage``, ``formal`` and ``mutants`` in that order, stops at the first step that fails and prints the wall-clock time of each. ``.ci/run`` installs the system packages and the Python environment and then calls it.

``make elab`` reads the design with the synthesis front end, which refuses latches, loops, undriven and multiply driven nets. It fails as well on any warning of that front end that ``ELAB_WAIVED`` in the Makefile does not list with its reason, and none is listed.

``make lint`` ends with ``dv/scripts/check_regs_header.py``, which compares the C header ``include/coo_llc_regs.h`` with the register map table in the section Registers of the interface specification. It reads offsets, field positions, access types and reset values from the table, and offsets, ``_SHIFT`` and ``_MASK`` pairs and value constants from the header. The step fails on every difference, on a mask that is not contiguous, on two registers at one offset and on a table row or ``#define`` that it cannot parse. A header field named by a prefix that several registers share (``COO_LLC_IRQ_FILL_ERR_MASK`` for IRQ_STATUS and IRQ_ENABLE) must match the field in each of them. The unit test ``test_register_table`` of the regs suite reads the same table through the script, checks the reset value of every register and writes and reads back every writable field of the register block. The same step compares ``include/coo_mcc_regs.h`` with the register map of the compression controller's interface specification. Its rows that repeat per class (offset ``0x100 + 0x20 c``, name ``FL_CAP[c]``) are read for classes 0 to 3 and must appear in the header as a macro of the class (``COO_MCC_FL_CAP(c)``). Every named value of a field wider than one bit must have its constant in the header (``COO_MCC_ERR_INFO_CODE_FREE_LIST``), while a one-bit field is given by its mask alone.

For the controller the step also reads the register block ``rtl/mcc/regs/coo_mcc_regs.sv``. The offsets that its ``decode`` function selects, with the wildcard bits of the per-class labels expanded, must be exactly the offsets of the table, each selecting the register of its row. Every ``NAME_VALUE`` constant of the block must equal the reset value of register NAME in the table, and a read-only register with a nonzero reset (ID and VERSION) must have such a constant. The reset values of the other registers are not read from the RTL, because they are reset by assignments of zero, and the unit test ``test_reset_values`` of the mcc_regs suite reads them at the APB port. The slice's register block builds VERSION from two package constants and is not compared this way.

We timed ``.ci/run`` on a fresh clone of the released RTL with an empty HOME on the 8-core build machine, while an equivalence check finished beside it in the first minute. The run started with no Verilator model, no simulator build and no Python environment, and took 16.5 minutes from the package install to the end of ``mutants``. The table is of that release run, and the end of this section gives a later run on 2 cores. The tests and proofs added since are timed in their own sections.

.. list-table:: Time of each step of ``make ci``
   :header-rows: 1

   * - Step
     - Wall clock, 8 cores
   * - lint
     - 15 s
   * - test
     - 5.3 min
   * - elab
     - 1 s
   * - coverage
     - 5.3 min
   * - formal
     - 1.3 min
   * - mutants
     - 3.8 min (31 rows)
   * - total
     - 16 min, and 16.5 min with the install

The mutants figures are for the slice's 31 rows. With the controller's 30 rows added, ``make mutants JOBS=2`` took 21.5 min on the shared build machine while other simulations ran beside it.

The longest single jobs are the simulation of top_capacity (5.3 min under the simulator in this run) and the build of the top-level Verilator model (1.9 min), so more cores shorten ``test`` and ``coverage`` only down to those. The coverage figures in the section Coverage come from a ``make coverage`` run on the release RTL. A run on the final RTL of the compaction and pool changes, on a fresh clone with an empty HOME, passed with 98.6% of lines (1,442 of 1,462) and 96.6% of branches (881 of 912) and every cover point, in 337 s on 8 cores. In that run ``make test`` took 562 s with the controller's suites, ``make lint`` 27 s, ``make elab`` 2 s, ``make formal`` 385 s with the controller's proofs, and ``make mutants`` 336 s for the 61 rows of both blocks (56 killed, 3 proved equivalent, 2 waived). The coverage step first failed on two exclusions whose compactor lines had moved, and passed once they were updated, so ``coverage``, ``formal`` and ``mutants`` were run again on that clone after the fix. With the controller in ``make coverage`` and its new suites (mcc_plan, mcc_cover, mcc_stress, mcc_address_top), the final rehearsal of ``.ci/run`` on a fresh clone with an empty HOME on 8 cores passed in about 32 minutes from the package install: ``make lint`` 22 s, ``make test`` 516 s, ``make elab`` 2 s, ``make coverage`` 609 s for both blocks, ``make formal`` 375 s and ``make mutants`` 360 s for the 61 rows (56 killed, 3 proved equivalent, 2 waived). A rehearsal just before it had failed ``coverage`` on four controller exclusions whose lines had moved, and the final one was started afresh after the fix. No run on fewer cores has been timed. On the current RTL, with the 512-set suite and top_lock_partial, a rehearsal on a fresh clone with an empty HOME on 8 cores, with a unit layout and a netlist synthesis and simulation beside it for part of the run, passed ``make lint`` in 26 s, ``make test`` in 706 s and ``make elab`` in 2 s, and failed ``make coverage`` after 780 s on two exclusions whose compactor lines had moved. After the fix, ``coverage``, ``formal`` and ``mutants`` were run again on that clone and passed in 470 s (the slice at 98.3% of lines and 97.0% of branches), 405 s and 491 s. The whole ``.ci/run`` was not run again after that fix. With the two tests of written lines and the row m081, ``.ci/run`` on a fresh clone with an empty HOME on 8 cores passed in 37.4 min from the package install: ``make lint`` 28 s, ``make test`` 593 s (with the known issue), ``make elab`` 3 s, ``make coverage`` 764 s (the slice at 98.3% of lines and 97.0% of branches), ``make formal`` 408 s and ``make mutants`` 413 s for the 63 rows (58 killed, 3 proved equivalent, 2 waived). With the W buffer line taken at a write's first W beat, the suite top_own_set and the rows m083 to m088, ``.ci/run`` on a fresh clone with an empty HOME on 8 cores, with a netlist synthesis and simulation beside it, passed in 16.6 min from the package install: ``make lint`` 12 s, ``make test`` 243 s (with the known issue), ``make elab`` 1 s, ``make coverage`` 353 s (the slice at 98.3% of lines and 97.0% of branches, the controller at 100% and 99.6%), ``make formal`` 168 s and ``make mutants`` 203 s for the 69 rows (64 killed, 3 proved equivalent, 2 waived). The same run on a fresh clone limited to 2 cores (``taskset -c 0,1``, so that ``nproc`` gives 2) passed in 48.6 min: ``make lint`` 17 s, ``make test`` 795 s, ``make elab`` 1 s, ``make coverage`` 1,336 s, ``make formal`` 166 s and ``make mutants`` 579 s.

Netlist simulation
------------------

The suite ``gl_smoke`` runs one top-level test on the netlist that ``make pnr`` synthesizes at 512 sets, with the platform's ASAP7 cell models and our own models of the RAM macros. Suites named ``gl_`` stay out of ``make test`` and ``make coverage``, and ``make pnr`` runs them after the layout. Once ``make pnr-synth`` has written the netlist, ``make test-gl_smoke`` runs the suite alone. Suites named ``gl_mcc_`` run on the controller's netlist of ``make pnr-synth BLOCK=mcc`` instead, as Cooma-MCC verification describes under Netlist simulation.

- The netlist starts from unknown values in four-state simulation, with the specify blocks of the cell models off, so it runs at zero delay. The clock starts low, so that its first edge already samples the reset.
- The test checks the control outputs of both AXI ports and the APB port, listed by name from the port list of ``coo_llc`` in the table below. Each must be 0 or 1 at every edge from the second edge of reset to the end of the test, or at every such edge where its qualifiers are all 1. An unknown output fails the test with its name and cycle, and so does a qualified output that was never checked because its qualifiers never rose. The environment's own checks of the READY outputs during reset and initialization also hold.
- The test reads lines that miss and then hit, writes full and partial lines, and reads back a compressible line as a compressed hit, with both hit latencies checked against the specification's limits. It then fills one set with 16 dirty raw lines and misses in it, so that a dirty line must be written back, and grows a line in a fragmented set, so that the set must compact. Data and responses are checked against the reference model, the compaction count against the first-fit layout of the compaction suite, and every touched line is read back at the end.
- The environment waits one cycle per set for the initialization walk, so the test takes its set count from ``COO_SET_W``, which the suite sets from the Makefile.

.. list-table:: Control outputs of ``gl_smoke``
   :header-rows: 1

   * - Port
     - Outputs
     - Checked
   * - Upstream AXI
     - ``s_axi_awready``, ``s_axi_wready``, ``s_axi_bvalid``, ``s_axi_arready``, ``s_axi_rvalid``
     - at every edge
   * - Upstream AXI
     - ``s_axi_bid``, ``s_axi_bresp``
     - with ``s_axi_bvalid``
   * - Upstream AXI
     - ``s_axi_rid``, ``s_axi_rresp``, ``s_axi_rlast``
     - with ``s_axi_rvalid``
   * - Downstream AXI
     - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``m_axi_arvalid``, ``m_axi_rready``
     - at every edge
   * - Downstream AXI
     - ``m_axi_awid``, ``m_axi_awlen``, ``m_axi_awsize``, ``m_axi_awburst``, ``m_axi_awlock``, ``m_axi_awcache``, ``m_axi_awprot``
     - with ``m_axi_awvalid``
   * - Downstream AXI
     - ``m_axi_wlast``
     - with ``m_axi_wvalid``
   * - Downstream AXI
     - ``m_axi_arid``, ``m_axi_arlen``, ``m_axi_arsize``, ``m_axi_arburst``, ``m_axi_arlock``, ``m_axi_arcache``, ``m_axi_arprot``
     - with ``m_axi_arvalid``
   * - APB
     - ``s_apb_pready``, ``s_apb_pslverr``
     - at every edge
   * - APB
     - ``s_apb_prdata``
     - with ``s_apb_psel`` and ``s_apb_pready``
   * - Interrupt
     - ``irq``
     - at every edge

Addresses, data and strobes are not in the table. The environment checks the downstream addresses, WSTRB and burst forms at their handshakes and the upstream data against the reference model. The checker modules are not bound, because the netlist is flat.

We ran ``make test-gl_smoke`` (seed 7) on the netlist of ``make pnr-synth``, 615,475 cells. The test passed after 1,977 cycles in 753 s of run time, of which about six minutes went to settling the unknown values at time zero. Every control output was known from the second edge of reset on, and the raw and compressed hits took 9 and 11 cycles, the same as in RTL simulation. The test also passed on the netlists of two later versions of the RTL, with the line buffers in RAMs (476,080 and 486,136 cells), and in ``make pnr`` on the netlist of the second layout round (489,835 cells, with every output port driven by a register and the sub-array decode a cycle ahead), where it took 380 s of run time with the same 9 and 11 cycle hits. With 16 R slots it passed on the netlist of ``make pnr-synth`` (518,178 cells) in 692 s of run time, on the RTL with the compaction lock taken without a pipeline operation on a netlist of 520,842 cells in 668 s, on the RTL with partial writes that pass a lock and the engine's early packing on a netlist of 520,028 cells in 759 s, on the RTL whose placement derives the op's dirty victims from those of every way on a netlist of 519,309 cells in 741 s, and on the current RTL, whose front end takes the W buffer line at a write's first W beat, on a netlist of 527,196 cells in 318 s of simulation, each with the same 9 and 11 cycle hits.

Those runs checked only the VALID and READY outputs, PREADY, PSLVERR and irq. With the checks of the table above we ran ``make pnr-synth PNR_CORES=2`` (527,196 cells, 72,365 registers) and then ``make test-gl_smoke`` (seed 7) on the current RTL. The suite took 6 s to build and 532 s to run. The test ran its traffic to the end with the same 9 and 11 cycle hits and checked 2,014 edges from the second edge of reset. It found one unknown output, ``s_apb_prdata`` in the setup phase of the first APB read after reset (cycle 1,765), with PSEL and PREADY high and PENABLE low. PRDATA was known in both access phases, and every other output was known wherever it was checked. We also ran the same test with the RTL in place of the netlist, from unknown values and without the checker modules, by overriding the suite's sources on the command line, and it found the same error and no other. The register block now clears its PRDATA register at reset. The same RTL run then passed with no unknown output, and so did ``make test-gl_smoke`` on the netlist of plain ``make pnr`` on the current RTL (525,855 cells), with 9 and 11 cycle hits and 2,014 edges checked.

The traffic checks the qualified outputs at few edges. The write-back's address-channel outputs were checked at 1 edge, WLAST at 2, PRDATA at 4, the fill's address-channel outputs at 7, the upstream B outputs at 58 and the upstream R outputs at 134.
