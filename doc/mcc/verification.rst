Cooma-MCC verification
======================

The controller is verified at its ports against a transaction-level reference model. The model and the tests are written from the Cooma-MCC interface specification and the port list of ``coo_mcc``, without reading the RTL. Where a test and the design disagree, the specification decides which one is fixed, and expected values always come from the model.

Environment
-----------

The testbench (``dv/tests/common/mcc_env.py``) runs cocotb with cocotbext-axi and cocotbext-apb around ``coo_mcc``, with the bound checker modules compiled in, at a clock period of 1.876 ns. Every figure is counted in clock cycles.

- The upstream agent is the slice's cycle-exact AXI4 master on ``s_axi_*``, with the model and the scoreboard in its clock loop. An AR and an AW accepted in the same cycle reach the model read first.
- Main memory is a cocotbext-axi ``AxiRam`` on ``m_axi_*``, reset together with the controller. Errors are injected by address range and direction on its read and write paths, for a number of beats or until cleared. A test that injects an error also fails when the error was never met, because the case it stands for did not run.
- A downstream monitor checks the burst forms (32-byte INCR beats, aligned addresses, lock, cache and prot at 0), that every access lies in the metadata table, a free-list stack or a block given to the controller, two beats with all strobes for metadata, one beat for a free-list transfer, one to three beats with whole-segment strobes for a line, and that RREADY and BREADY stay 1. It fails a read and a write of the same metadata or free-list bytes in flight together, a second write-back of one entry before the first one's B, and a second transfer of one free list while one is open. It counts metadata fills, write-backs, spills and refills, and keeps the handshake and last-beat cycle of every burst for the latency tests.
- The APB side has a cycle-exact driver. Every register access is checked against the model, PSLVERR included, for the bits the specification fixes.
- ``setup`` programs MD_BASE, PAGE_COUNT, the free-list bases, capacities and low-water marks with ENABLE at 0, writes the stacks into memory and sets FL_COUNT (or pushes every number through FL_PUSH), runs FORMAT and sets CTRL. ``setup_again`` restarts a flushed controller after a reset on the table and the stacks that memory holds.
- Back-pressure comes from pause generators on all ten channels. A test can also hold a downstream channel completely and release it later.
- A watchdog fails the test when a request has been presented for longer than its bound (6,000 cycles unless the test sets another) without its last response. READY on AR, AW and W and PREADY must be low during reset. A request offered in the first cycle after reset must be accepted within 256 cycles. READY that stays low with nothing offered is not an error, because AXI lets READY wait for VALID.
- Every suite runs from random initial state (``SUITE_RANDOM_INIT``) with a fixed seed, and the seed alone decides the stimulus.

Reference model
---------------

The model (``dv/model/coo_model/mcc.py``) has no simulator dependency. It keeps the upstream contents as the truth, one 64-byte line at a time, and computes every line's encoding, size and payload with the slice's ``compression`` module. Requests take effect at their address handshakes, in handshake order.

- A write is merged into the old line and placed by the cases of the section Write placement, in their order. The model keeps every page's entry (MAPPED, CLASS, BLOCK, STORED, SLOT and the inflation slots) and applies the class rule of a repack, the fall-back to a larger class, and POOL_EMPTY when no list of the needed class or above has a block.
- The free lists are stacks of block numbers, and a repack takes the top one. The controller may take any other, so the model compares layouts and counts, never numbers, and adopts the numbers that memory holds after each image check.
- An old block that a repack pushes onto a list already holding FL_CAP numbers, cached ones included, is dropped and logged as PUSH_REFUSED with its block number.
- The model cannot see free-list transfers. A test that holds a list's transfer in flight tells the model, which then expects PSLVERR for a write to that list's FL_BASE, FL_CAP or FL_COUNT. A taken FL_COUNT write drops the numbers that the test names from the stack above the written count. STATUS.FL_BUSY is not predicted.
- The numbers of a failed free-list transfer are named by the test, from the stack in memory. When the model had given one of them to a page, that page takes the top number that was not lost, because the controller can only have given it a number it held.
- Writes to different lines of one page may be placed in another order than their requests (the Cooma-MCC design review, row P3). When the environment sees a write accepted while a write to another line of the same page is still open, it marks the page. Contents and stored sizes stay exact, while the page's class, slots and inflation slots, CNT_MAPPED, CNT_INFLATIONS, CNT_REPACKS and the free blocks of each class are left open until the next image check. That check accepts any layout that keeps the invariants and the blocks of each class (free plus owned) as the model counts them, and the model then carries on from the layout in memory and from the counters read at that point.
- Unsupported requests, ENABLE at 0 and pages at or above PAGE_COUNT give their SLVERR or DECERR beats and change nothing.
- A test tells the model which downstream error it injected (data read, data write, metadata fill, repack gather or write-out). The model then predicts the response, what changes and what is logged. A line whose write failed is undefined until it is written again, and its reads are not compared.
- The model predicts CTRL, PAGE_COUNT, MD_BASE, the free-list registers, IRQ_ENABLE, IRQ_STATUS, ERR_INFO and ERR_ADDR, CNT_MAPPED, CNT_INFLATIONS, CNT_REPACKS and CNT_POOL_EMPTY, and the sum FL_COUNT + FL_CACHED at rest. CNT_MD_MISSES must be at least the number of metadata fills the monitor saw, because a miss can also take its entry back from the write-back buffer. A LOW_WATER bit must be set while its count is below the mark, and may be set within 9 blocks of it, because a repack takes its block before it frees the old one and a transfer holds up to 8 numbers.
- ERR_INFO is predicted with its CODE, VALID and OVERFLOW, and ERR_ADDR with the address the specification names for the first error. A data error logs the downstream address of the line's first segment, which the model knows once an image check has bound the page's block number.

The image checker walks the memory image after a FLUSH issued with ENABLE cleared, because an enabled controller may refill its free-list caches as soon as FLUSH ends (the Cooma-MCC design review, row P2). CTRL is restored afterwards. The checker reads FL_COUNT and FL_CACHED, the stacks and every entry of the table, and asserts:

- FL_CACHED is 0 and FL_COUNT is at most FL_CAP for every class;
- every block is held by exactly one free list or exactly one page, never both, and was given to the controller;
- every entry equals the model's entry (all fields but BLOCK, or only MAPPED and STORED for a marked page), its reserved bits are zero, and an unmapped entry is all zeros;
- the packed slots and the inflation slots lie inside the block and never overlap, slots are taken in order, and a class 3 page has every SLOT at 4 and no inflation slot;
- every stored line's payload in memory is exactly the model's payload;
- the pages of each class and the free blocks of each list are as many as the model expects, or for marked pages the free and owned blocks of each class add up as the model expects.

Model self-checks run with ``python -m pytest dv/model/tests/test_mcc.py``. They check the entry field positions against the table of the specification, line locations, the class boundaries, every placement case, the inflation limits in classes 0 and 2, the fall-back to a larger class, POOL_EMPTY, the fault cases and their logged addresses, the access rules, refused pushes, LOW_WATER and FORMAT. The checker is run on images written by the model after random traffic, on an image with another legal block choice, on an image written in another placement order, and on images with a flipped payload bit, a block both free and owned, a cached number, a wrong STORED field, a reserved bit and a block never given, each of which it must report.

Test plan
---------

Every test fails on any scoreboard, monitor, watchdog or register mismatch. Most tests end with a check of the registers at rest and a FLUSH with the image check. Tests named after a finding of the design review of the controller plan carry its number.

.. list-table:: mcc_basic
   :header-rows: 1

   * - Test
     - Checks
   * - test_every_size_read_write
     - Lines of every stored size in four pages, read with eleven burst shapes (full, WRAP from either half, unaligned INCR, halves, narrow sizes 1 to 16 bytes)
   * - test_zero_lines_and_pages
     - An unmapped page reads zeros and a zero write to it maps nothing, both without block traffic. A zero line in a mapped page is read without memory, and lines turn zero and nonzero again
   * - test_partial_writes
     - Narrow writes of every size at aligned offsets, strobed halves and strobed 2-beat bursts, on mapped, unmapped, REP8 and RAW lines
   * - test_unsupported_bursts
     - FIXED, reserved, 3-, 4- and 256-beat, line-crossing, misaligned WRAP and narrow 2-beat requests get SLVERR beats with zero data and reach no block
   * - test_decerr_and_disabled
     - Pages at and above PAGE_COUNT answer DECERR, ENABLE at 0 answers SLVERR without traffic, and a larger PAGE_COUNT takes effect
   * - test_exclusive_okay
     - Exclusive reads and writes are performed and answered OKAY
   * - test_apb_map
     - Reset values of ID and VERSION, PSLVERR in one access cycle at unmapped offsets, register masks, and the configuration registers refused while enabled
   * - test_compression_disabled
     - With COMP_EN at 0 every line is stored RAW, a zero line included
   * - test_thirty_two_requests_at_once
     - With the downstream AR held, no more than 32 reads and writes of cached pages are accepted at once, and all complete once it is released. The number accepted is reported
   * - test_backpressure_mix
     - 600 random requests to six pages with back-pressure on both ports

.. list-table:: mcc_place
   :header-rows: 1

   * - Test
     - Checks
   * - test_first_write_to_unmapped_page
     - The first nonzero write maps the page by a repack, for every size
   * - test_in_place_writes
     - Writes of every size up to a line's slot stay in place without a repack. Done one at a time, each write and the read after it cover exactly the line's STORED segments, with strobes on exactly those segments
   * - test_inflation_until_exhausted
     - Seven inflation slots above one packed line in class 0, eight in a class 2 page, in-place writes to inflated lines, and the repack once slots or room run out
   * - test_repack_same_class_and_class_change
     - A page grown line by line repacks in its class, changes class up to class 3, and inflates on the way
   * - test_m1_small_integer_page_packs_to_2k
     - A page of 64 small-integer lines packs 128 segments into a 2 KiB block, and a RAW line then moves it to class 3
   * - test_class3_page
     - Writes of every size to a class 3 page always stay in place
   * - test_larger_class_when_needed_class_empty
     - As the lists of classes 0, 1 and 2 run empty, repacks that need class 0 or 1 take class 1, 2 and then 3
   * - test_repack_to_smaller_class
     - Pages of classes 1 and 2 whose lines mostly turned zero repack into a smaller class at their next overflow
   * - test_requests_wait_for_repack
     - Reads and writes of other lines of a page follow its overflowing write at once and see the new layout
   * - test_two_overflowing_writes_to_one_page
     - Two overflowing writes to one page, 0 to 3 cycles apart, with a third to another page

.. list-table:: mcc_meta
   :header-rows: 1

   * - Test
     - Checks
   * - test_miss_then_hit
     - The first access after FORMAT issues one metadata fill, and eight more reads of the page issue none and count as hits
   * - test_many_pages
     - 1,024 pages with writes, reads and rewrites under downstream back-pressure, with dirty entries written back
   * - test_m5_writeback_order
     - A dirty entry is evicted behind 512 other pages while the downstream AW is held, then filled again and changed. It is then evicted again behind 512 more pages while B is held, and filled once more while its write-back waits for B. Each hold is released after 8,000 cycles, and the time the first fill waited is reported
   * - test_m5_evict_refill_change_repeat
     - Four rounds of change, eviction behind 1,024 pages and read-back of one page, with AW and B slow
   * - test_fill_merge_many_waiters
     - After a reset of a flushed controller, 24 reads of one page wait on its fill

.. list-table:: mcc_pool
   :header-rows: 1

   * - Test
     - Checks
   * - test_m4_refill_waits_for_spill
     - Six waves of eight pages mapped in class 0 and grown to class 1, with pushes, so the class 0 list spills and refills many times while the downstream B is slow. Ownership is checked after every second wave
   * - test_m2_pool_empty_traffic_continues
     - A write with no block free gets SLVERR, POOL_EMPTY and ERROR are logged and ``irq`` rises. 160 requests to that page and to mapped pages then complete, and after a push the overflow succeeds
   * - test_low_water
     - LOW_WATER of class 0 is set and raises ``irq`` once the count falls below the mark, and clears once blocks are pushed
   * - test_push_refused
     - Pushes of 2^31 and above, of misaligned numbers and past FL_CAP end with PSLVERR and log PUSH_REFUSED, and the lists keep working
   * - test_push_waits_while_spill_in_flight
     - With the downstream B held, an FL_PUSH waits with PREADY low once the cache is full and its spill is open, and completes when B is released

.. list-table:: mcc_errors
   :header-rows: 1

   * - Test
     - Checks
   * - test_data_read_error
     - A failing line read gives SLVERR on every beat and logs DATA_READ with the downstream address of the line's first segment, and a partial write of the line fails unapplied
   * - test_data_write_error
     - A failing line write, in place and into a new inflation slot, gets SLVERR, logs DATA_WRITE with the line's downstream address and leaves the line undefined until it is written again
   * - test_md_fill_error
     - A failing metadata fill answers the waiting read and then a write with SLVERR, logs MD_FILL with the entry's address and caches nothing
   * - test_md_writeback_error
     - A failing write-back in FLUSH logs MD_WRITEBACK and memory keeps the older entry, which a reset then exposes
   * - test_m3_repack_gather_error
     - A gather read error abandons the repack with SLVERR and REPACK_READ. Every line of the page reads as before, the new block is back on its list, and the next overflow succeeds
   * - test_m3_repack_write_error
     - A write-out error on every free block of the needed class abandons the repack the same way, with REPACK_WRITE
   * - test_free_list_transfer_error
     - A failing refill and a failing spill of class 0 lose at most 8 numbers, invent none, log FREE_LIST, and the list keeps serving repacks
   * - test_errors_then_traffic
     - A read error in the middle of 20 reads of the same page fails only its own read

.. list-table:: mcc_cmd
   :header-rows: 1

   * - Test
     - Checks
   * - test_flush_then_image
     - Random traffic, FLUSH and the image check, and more traffic on the same state
   * - test_flush_under_traffic
     - Three FLUSH commands while random traffic with downstream back-pressure keeps arriving
   * - test_format_under_traffic
     - FORMAT while random traffic arrives. Requests accepted before the command see the old contents and later ones see unmapped pages
   * - test_enable_under_traffic
     - ENABLE is cleared and set twice while random traffic arrives. Requests accepted before each CTRL write are performed, later ones get SLVERR while ENABLE is 0. COMP_EN is then cleared and set at rest, with traffic in between
   * - test_command_while_busy
     - During a FORMAT of 4,096 pages STATUS.BUSY is 1, and CMD and the configuration registers refuse writes
   * - test_format_enabled_and_disabled
     - FORMAT with ENABLE at 1 and at 0 clears CNT_MAPPED and unmaps every page

.. list-table:: mcc_reset
   :header-rows: 1

   * - Test
     - Checks
   * - test_reset_values
     - Every readable register reads its reset value in one access cycle, after power-up and after a reset that follows traffic
   * - test_access_in_first_cycle_after_reset
     - An APB read of ID in the first cycle after reset completes in one access cycle, and an AXI read and write offered in the first cycle get SLVERR (ENABLE is 0)
   * - test_reset_mid_traffic
     - Four resets at random points of random traffic with back-pressure on both ports, each followed by a fresh setup
   * - test_reset_during_repack_and_format
     - Resets 3, 12 and 40 cycles after an overflowing write and during a FORMAT of 2,048 pages
   * - test_reset_after_flush_keeps_data
     - After FLUSH and a reset, software sets the lists up again from memory and every line reads back

.. list-table:: mcc_perf
   :header-rows: 1

   * - Test
     - Checks
   * - test_read_latency
     - With the entry cached, a zero line or an unmapped page answers within 10 cycles without a memory access, and a stored line of size s takes one fixed number of cycles over the memory's own latency for each s, at most 14. Each line read covers exactly the line's STORED segments
   * - test_lookup_per_cycle
     - 1,024 single-beat reads of one-beat lines with cached entries, offered one per cycle on 32 IDs, are accepted at one per cycle and go downstream at one per cycle (2% allowed for filling and draining)
   * - test_m1_footprint_mix
     - The slice's generated page mix (zero pages, small-integer arrays and pointer arrays in equal shares, 30 pages) takes at most 1/1.7 of its uncompressed size in blocks and metadata. Blocks per class are reported

.. list-table:: mcc_random
   :header-rows: 1

   * - Test
     - Checks
   * - test_random_seeds
     - Per seed, a footprint of pages, IDs, write and full-line shares, unsupported and out-of-range requests, compression and back-pressure, and 1,500 random requests in three parts, each followed by a register check and an image check. A failing seed prints the make command that repeats it

.. list-table:: mcc_stress
   :header-rows: 1

   * - Test
     - Checks
   * - test_repack_every_class
     - Ten pages take small lines, two of them then fill up to class 3 while the others grow with mixed lines, shrink with zero lines and grow again (800 requests, 4 to 32 open). With lists of 3 and 2 blocks in classes 0 and 1, 60 more writes go one at a time with reads alongside, so repacks fall back to a larger class. The test fails unless repacks entered every class and left classes 0, 1 and 2
   * - test_inflation_limits
     - Each write is the one of six random candidates that takes the most inflation slots or lands nearest a class boundary, with one write per page open. 250 requests run with class 0 blocks and 250 without, when small pages take class 1 and all eight slots fit. The test fails unless a page took its eighth inflation slot
   * - test_sparse_partial_writes
     - Partial writes of every shape with 2%, 10%, 30% and none of their strobes set, among full-line writes and reads of 16 lines in six pages, with back-pressure on both ports
   * - test_one_page_many_ids
     - Bursts of 24 to 47 reads, full-line writes and partial writes to one, two or four lines of one page from 8 to 64 IDs, so that requests to one line are in flight together. One read or partial write in ten is exclusive
   * - test_metadata_thrash
     - 1,200 pages, more than twice the metadata cache. Scattered writes map pages across the table, then reads stride through all of it while mapped and hot pages are rewritten, under downstream back-pressure. The test fails unless the stride caused fills and write-backs
   * - test_free_list_churn
     - Twelve pages grow into class 1 and shrink back in four waves of 240 requests, with FL_PUSH writes during the traffic, low-water marks of 24 blocks in classes 0 and 1, every interrupt enabled, and slow R and B. The test fails unless the lists of classes 0 and 1 both spilled and refilled
   * - test_flush_with_enable_cleared_under_traffic
     - Four times during random traffic (unsupported and out-of-range requests included), ENABLE is cleared, FLUSH runs and the registers and the image are checked while requests keep arriving and get SLVERR, and ENABLE is set again
   * - test_pool_empty_under_traffic
     - First writes, one at a time, give every block to a page. 300 requests then run with one write per page open, so every repack is refused with POOL_EMPTY whatever the order of pages, while in-place and inflation writes go on. After blocks are pushed, 200 more requests run
   * - test_high_addresses
     - The table, three of the stacks and the blocks lie where addresses carry into bit 32 or reach the top of the 40-bit space. PAGE_COUNT is 2^28 - 16 and the table starts as zeros without FORMAT. Random traffic goes to nine pages from 0 to the last served page and to pages above PAGE_COUNT
   * - test_table_and_stacks_end_at_the_address_top
     - Five rounds of 80 random requests to six pages, the first with the last metadata entry and each other with one free-list stack ending at 2^40. Each round starts from a flushed controller, a new table and new lists
   * - test_repack_into_block_below_the_address_top
     - With one class 3 block, ending one block below 2^40, and no smaller block, the first write maps a page into it, and two in-place writes and four reads follow
   * - test_stalls_and_errors_under_traffic
     - Two rounds of random traffic on eight pages while random sets of downstream channels are held for 20 to 1,500 cycles. Each round starts with a reset and setup from the flushed image. Four quiet pages then meet an error on the metadata fill of their first request, and on a line read, an in-place write and the gather read of a repack, each checked for its response, code and address

Every test draws all its stimulus from the suite seed and prints the make command that repeats it when it fails. ``STRESS_SCALE=N`` multiplies the requests and rounds of every test, and a run above 1 needs ``SUITE_TIMEOUT`` raised. At scale 1 the suite took 128 s of simulation (``make test-mcc_stress``), measured on the shared 8-core build machine at a load average of about 15, so a free core takes less. test_metadata_thrash prints ``thrash_sweep_md_fills`` and ``thrash_sweep_md_writebacks``, and test_free_list_churn prints ``churn_spills`` and ``churn_refills``, as ``RESULT`` lines. Writes that compete for the last blocks of a list, or that go to different lines of one page, take a free order, so the tests that empty a list or watch a page's layout keep writes to one page one at a time. The quiet pages of test_stalls_and_errors_under_traffic get no other traffic, so the injected ranges are known from the last image check. A repack write-out error is not injected there, because the block it writes is only known to the controller and the busy pages repack into the same lists. In test_pool_empty_under_traffic the first POOL_EMPTY logged is only required to name a line of a served page, because refused writes of different pages may be handled in another order than their requests.

.. list-table:: mcc_address_top
   :header-rows: 1

   * - Test
     - Checks
   * - test_repack_into_last_block_of_address_space
     - The same as test_repack_into_block_below_the_address_top, with the class 3 block 0x7FFF_FFF8 that ends exactly at 2^40. Its first write made the repack checker report the write-out at 0xFF_FFFF_F000 as outside the new block, although every port check and the image check passed, because the checker's end of the block wrapped at 2^40. The checker now adds in one bit more, and the test passes

Random runs
~~~~~~~~~~~

We ran ``mcc_random`` beyond the CI's seeds 1 to 3, and ``mcc_stress`` with other seeds, one seed per make call and at most two runs at a time on the shared 8-core build machine. The seconds are the wall time of each make run in seed order, build included. They follow the load of the machine (a load average of 15 to 20 during these runs) as much as the seed.

.. list-table::
   :header-rows: 1

   * - Suite
     - Seeds
     - Length
     - Result
     - Seconds
   * - mcc_random
     - 4 to 50
     - 1,500 requests
     - pass
     - 19, 35, 23, 49, 23, 36, 33, 49, 48, 28, 29, 23, 42, 34, 19, 27, 29, 12, 28, 20, 30, 20, 42, 37, 22, 21, 30, 20, 13, 24, 18, 27, 28, 22, 60, 29, 29, 21, 16, 22, 28, 45, 46, 57, 66, 46, 67
   * - mcc_random
     - 14 to 20
     - 7,500 requests
     - pass
     - 78, 69, 88, 223, 41, 91, 60
   * - mcc_random
     - 4 to 20
     - 15,000 requests
     - pass
     - 90, 115, 181, 202, 121, 212, 121, 459, 230, 181, 142, 95, 134, 239, 91, 140, 131
   * - mcc_stress
     - 1 to 4, 7 and 8
     - scale 1
     - pass
     - 161, 155, 241, 236, 157, 165
   * - mcc_stress
     - 5 and 6
     - scale 1, before the exclusive accesses and the two address-top tests were added, so 10 tests
     - pass
     - 144, 131
   * - mcc_stress
     - 12
     - scale 3
     - pass
     - 467
   * - mcc_stress
     - 11
     - scale 4, 10 tests as above
     - fail, simulator exit 1 on the repack checker report below
     - 539

A longer run of ``mcc_random`` looks like ``make VENV=<venv> test-mcc_random RANDOM_SEEDS=11 RANDOM_REQUESTS=15000 SUITE_TIMEOUT=7200``, and one of ``mcc_stress`` like ``make VENV=<venv> test-mcc_stress SEED=12 STRESS_SCALE=3 SUITE_TIMEOUT=3600``.

With ``STRESS_SCALE=4`` and ``SEED=11``, test_high_addresses took the class 3 block that ends at 2^40 and the simulator exited 1 on the repack checker's report, while every test passed its own checks. test_repack_into_last_block_of_address_space in ``mcc_address_top`` repeats this with one write. The report came from the checker's end of the block, which wrapped at 2^40, and it passes since the checker was widened by one bit. The scale 4 run of seed 11 was not repeated after the fix.

.. list-table:: mcc_plan
   :header-rows: 1

   * - Test
     - Checks
   * - test_zero_line_and_unmapped_page
     - An unmapped page reads zeros and zero writes to it change nothing. A line of a mapped page written as zero stays in place. Neither takes block traffic
   * - test_in_place_same_and_smaller_size
     - Writes of the slot's size and of every smaller size, zero included, stay in place and keep the slot, and each write and read covers exactly the line's STORED segments
   * - test_inflation_slot_taken_reused_and_exhausted
     - A line that outgrows its slot takes inflation slot 0 and keeps it through writes of every size. Six more lines use up the room of a class 0 block and the next growth repacks
   * - test_raw_lines
     - With COMP_EN at 0 a zero line is stored RAW and maps its page. Once COMP_EN is set, the old lines keep RAW and an incompressible line is stored RAW
   * - test_partial_writes_in_every_case
     - Partial writes (narrow, strobed beat, strobed burst) chosen with the model take every case: zero write to an unmapped page, first write, in place in a RAW slot and in an inflation slot, inflation, repack, and in place in class 3
   * - test_repack_class_changes
     - One page grows through the repacks 0 to 0, 0 to 1, 1 to 1, 1 to 2, 2 to 2 (after eight slots taken by count) and 2 to 3. Pages whose lines turn zero repack 1 to 0, 2 to 1 and 2 to 0
   * - test_repack_to_larger_class_when_lists_are_empty
     - The lists get exactly the blocks each step needs, so first writes take classes 1, 2 and 3 and overflows go 0 to 2, 0 to 3 and 1 to 3
   * - test_unsupported_disabled_and_out_of_range
     - Every unsupported shape gets SLVERR, also to pages at or above PAGE_COUNT, supported requests to those pages get DECERR, and with ENABLE at 0 every request gets SLVERR. None reaches a block or is logged
   * - test_enable_cleared_with_requests_open
     - Reads and a partial write accepted before ENABLE is cleared wait at the held downstream AR and complete with OKAY, and requests accepted after it get SLVERR
   * - test_apb_refusals
     - PSLVERR at unmapped offsets, for the configuration registers while enabled, and for CMD and PAGE_COUNT during a FORMAT
   * - test_data_read_error
     - DATA_READ on a read and on the merge read of a partial write, with SLVERR, the line's downstream address and ``irq``
   * - test_data_write_error
     - DATA_WRITE in place and into a new inflation slot. Both lines are undefined until they are written again
   * - test_md_fill_error_answers_every_waiter
     - A read, a write and a partial write wait on one held fill, which fails. All three get SLVERR and one MD_FILL is logged
   * - test_md_writeback_error_in_flush_and_format
     - A failing write-back in FLUSH leaves the older entry in memory, and a failing FORMAT write leaves the page mapped. Both log MD_WRITEBACK with the entry's address
   * - test_md_writeback_error_on_eviction
     - A dirty entry evicted by four other pages of its set meets a write-back error. MD_WRITEBACK is logged with the entry's address and memory keeps the older entry
   * - test_repack_read_and_write_errors
     - A gather read error and a write-out error each abandon their repack with SLVERR and REPACK_READ or REPACK_WRITE, the page reads as before, and the retry succeeds
   * - test_pool_empty
     - A narrow write to an unmapped page and an overflow find no block. Both get SLVERR, the first line address is logged with OVERFLOW, POOL_EMPTY raises ``irq``, CNT_POOL_EMPTY counts both, and pushed blocks let both through
   * - test_push_refused
     - FL_PUSH of numbers of 2^31 and above, of misaligned numbers and past FL_CAP ends with PSLVERR and logs PUSH_REFUSED
   * - test_old_block_dropped_on_full_list
     - Class 0 is given more blocks than FL_CAP0, against the rule of the specification, and the extra ones stay in the cache, so a page moving to class 1 pushes its old block onto a list whose FL_COUNT + FL_CACHED is FL_CAP0. The block is dropped and logged as PUSH_REFUSED with its number
   * - test_free_list_transfer_errors
     - A failed refill loses exactly the numbers of its beat, and a failed spill loses one to eight numbers. FREE_LIST is logged with an address in the failing beat
   * - test_error_log_keeps_first
     - After DATA_READ, PUSH_REFUSED and POOL_EMPTY the log holds the first code and address with OVERFLOW. Clearing VALID empties it, IRQ_STATUS bits clear one at a time, and the next error is logged afresh
   * - test_request_table_full
     - With the downstream AR held, 60 requests to cached pages leave at most 32 accepted and open, and AR and AW stop accepting until the release
   * - test_every_mshr_busy
     - After a reset, 24 pages (three times the 8 metadata MSHRs) miss at once with their fills held, each with a read and a partial write
   * - test_writeback_buffer_full
     - With the downstream AW held, zero writes make 12 entries of one metadata set dirty, so evictions fill the 4 write-back slots and later writes wait
   * - test_data_queues_full_with_memory_stalled
     - 40 line writes with the downstream W held, then 40 line reads with R held. None completes while the channel is held, and all complete after
   * - test_repack_busy_while_another_page_overflows
     - Three pages overflow together against a slow memory. STATUS.REPACK reads 1 meanwhile, and all three complete
   * - test_free_list_empty_and_refilling
     - With its refill held, the class 0 cache runs dry and a write waits for the refill. The list then runs empty (POOL_EMPTY) and refills from pushes

Every mcc_plan test checks its responses and read data, and ends with the registers at rest and the memory image after FLUSH.

.. list-table:: mcc_review
   :header-rows: 1

   * - Test
     - Checks
   * - test_needed_class_taken_while_its_cache_refills
     - A write that needs class 0 waits for the class 0 refill instead of taking a cached class 1 block
   * - test_write_waiting_for_refill_answered_with_enable_cleared
     - A write waiting for a refill is answered after ENABLE is cleared and the refill fails. The lost numbers are read from memory and bound in the model, and the image is checked
   * - test_fl_count_written_while_refill_in_flight
     - FL_COUNT written while a refill is held at the downstream AR ends with PSLVERR, and the count stays within FL_CAP
   * - test_pool_empty_logs_the_write_address
     - POOL_EMPTY logs the line address of a narrow write
   * - test_old_blocks_pushed_past_the_cap_stay_free
     - Class 0 gets its 24 blocks in three batches, within FL_CAP0. Every page moves to class 1 and the old blocks fill the list to exactly its cap, with none dropped
   * - test_md_misses_count_fills_issued
     - An entry taken back from the write-back buffer counts as a miss without a fill
   * - test_fl_count_written_as_spill_starts
     - With ENABLE at 0, a second spill of class 0 waits for the B of the first. FL_COUNT is written with the stack that memory holds, in each of 12 cycles around the second spill's first AWVALID. A write that completes up to the first B, or from that AWVALID to the second B, must end with PSLVERR, and one that completes two or more cycles after the second B must be taken. The model is left alone by a refused write and drops the spill's numbers for a write taken after the second B, and FL_COUNT + FL_CACHED must match it

.. list-table:: mcc_cover
   :header-rows: 1

   * - Test
     - Checks
   * - test_class_zero_falls_back_to_three
     - With one block of class 0, none of classes 1 and 2 and four of class 3, page 0 grows by lines of 4 segments until it leaves class 0, and its repack takes a class 3 block. Later writes of sizes 0 to 4 take the in-place case of a class 3 page
   * - test_class_zero_falls_back_to_two
     - The same growth with one block of class 2 and none of class 1 repacks the page from class 0 into class 2
   * - test_class_one_falls_back_to_three
     - The same growth with one block each of classes 0 and 1 and none of class 2 repacks the page from class 0 into class 1 and then from class 1 into class 3
   * - test_class_two_shrinks_to_one
     - 64 lines of 2 segments fill a class 2 page with no room for an inflation slot, 40 of them are written as zero lines in place, and a line growing to 4 segments repacks the page into class 1
   * - test_eighth_inflation_slot
     - 64 lines of 1 segment fill class 1, the first line growing to 4 segments moves the page to class 2, the next eight take inflation slots 0 to 7, and a ninth repacks within class 2
   * - test_write_queue_full_behind_held_aw
     - With AR, AW and W held downstream, 8 reads fill the read queue so that lookups stop, and 16 in-place writes to cached pages are compressed and wait. AR is released after 200 cycles, the writes then issue one per cycle and fill the write queue, and AW and W are released 200 cycles later. Every request completes and every line reads back

Cover points
------------

Cover points are sampled with cocotb-coverage and written to ``cover_points.yml`` in each run folder. ``make coverage`` reads the names in the table below and fails when a bin of one of them stays empty over all controller suites. Most points are sampled from what the testbench sees at the ports: the requests and their responses, the case the model gives each write at its handshake, register accesses and the downstream bursts. The full levels of the MSHRs, the write-back buffer, the data path's queues and the AXI master's W order queue, and the replays of a lookup, show only inside the controller, so ``QueueProbe`` in ``dv/tests/common/mcc_cover.py`` reads them from hierarchical signals every cycle until each bin has been hit.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Sampled from
   * - mcc.request.form
     - read and write of every supported and unsupported shape
     - ports
   * - mcc.request.response
     - OKAY, SLVERR and DECERR, for reads and writes
     - ports
   * - mcc.request.partial_write
     - full-line and partial writes
     - ports
   * - mcc.write.case
     - every placement case, POOL_EMPTY, each error case, refused and DECERR writes
     - ports and model
   * - mcc.write.placement
     - zero write to an unmapped page, first nonzero write to an unmapped page, in place (nonzero, zero line, line holding an inflation slot, class 3 page), inflation (slots 0 to 6, and the eighth slot), repack keeping or changing the class, repack falling back to a larger class than needed, POOL_EMPTY
     - ports and model
   * - mcc.repack.classes
     - old class (unmapped, 0, 1 or 2, since a class 3 page never repacks) and new class of every repack
     - ports and model
   * - mcc.read.stored
     - reads of unmapped pages and of lines of each stored size
     - ports and model
   * - mcc.error.logged
     - every kind of logged error (ERR_INFO.CODE 1 to 9)
     - register reads
   * - mcc.error.response
     - each cause of SLVERR or DECERR in the section Errors of the interface specification: for reads unsupported, ENABLE 0, page out of range, metadata fill and line read; for writes the same first four, merge read, line write, repack gather, repack write-out and POOL_EMPTY
     - ports and model
   * - mcc.apb.error
     - PSLVERR on a read and a write of an unmapped address, a set-up write while ENABLE or BUSY is 1, CMD while BUSY is 1, a refused FL_PUSH
     - ports
   * - mcc.queue.full
     - request table (32 requests open), all 8 MSHRs busy, write-back buffer full, data path read and write queues full, W order queue full, replays for repack busy, page locked and refill in flight, POOL_EMPTY
     - ports for the request table and POOL_EMPTY, hierarchical signals for the rest
   * - mcc.free_list.transfer
     - spill and refill of each class
     - ports
   * - mcc.command
     - FORMAT and FLUSH, with and without traffic
     - ports
   * - mcc.apb.access
     - read and write, with and without PSLVERR
     - ports
   * - mcc.reset.traffic
     - reset when idle, with upstream requests open, with downstream bursts open
     - ports

Running
-------

Each suite runs with ``make VENV=<venv> test-mcc_basic`` (likewise ``mcc_place``, ``mcc_meta``, ``mcc_pool``, ``mcc_errors``, ``mcc_cmd``, ``mcc_reset``, ``mcc_perf``, ``mcc_random``, ``mcc_plan``, ``mcc_review``, ``mcc_cover``, ``mcc_stress`` and ``mcc_address_top``). ``SEED=N`` changes the seed and ``TEST_FILTER=REGEX`` picks tests. ``RANDOM_SEEDS`` and ``RANDOM_REQUESTS`` set the seeds and length of ``mcc_random``, and a failing seed prints its own command line. ``COO_TRACE_LINES`` logs every request and response of the listed upstream line addresses.

Measured figures are printed as ``RESULT name value unit`` lines in ``build/test/<suite>/sim.log``:

- ``latency_zero_max`` and ``latency_added_size1`` to ``latency_added_size4`` from test_read_latency
- ``lookups_per_cycle`` and ``downstream_reads_per_cycle`` from test_lookup_per_cycle
- ``footprint_blocks_class0`` to ``footprint_blocks_class3``, ``footprint_bytes`` and ``footprint_ratio`` from test_m1_footprint_mix
- ``requests_accepted_with_memory_held`` from test_thirty_two_requests_at_once, ``md_fills`` and ``md_writebacks`` from test_many_pages, ``m5_fill_with_writeback_aw_held``, ``m5_fill_done_before_aw_release`` and ``m5_second_sweep_under_held_b`` from test_m5_writeback_order, ``class0_spills`` and ``class0_refills`` from test_m4_refill_waits_for_spill, and ``ready_after_reset`` after every reset

Limits
------

- The specification leaves the size of the metadata cache open, so the eviction tests touch 1,024 pages. test_many_pages fails if no entry was written back. test_m5_writeback_order cannot see the evictions themselves, and relies on the monitor (one write-back per entry in flight, no fill while the entry's write-back is open), the image check and the read-back. The specification does not say whether a fill may take an entry whose write-back has not sent its AW, so the test releases the held AW after a fixed time instead of requiring the fill to go ahead.
- The specification forbids a read and a write of the same segment in flight together, and a line read may cover a neighbouring segment that is being written. The monitor cannot tell which segments of its beats a read needs, so overlapping bursts in blocks are counted but not failed. Data integrity there is checked end to end.
- The specification gives no address for a refused FL_PUSH, so that address is not compared. A FREE_LIST address is accepted anywhere in the failing beat, because the memory model sees the first strobed word of a spill. A repack error's address is accepted anywhere in the injected range.
- An old block dropped on a full list is seen only in test_old_block_dropped_on_full_list, which breaks the rule of the specification on purpose.
- A transfer starts some cycles before its AR or AW and ends up to two cycles after its R or B, and the ports show neither edge exactly. test_fl_count_written_as_spill_starts accepts either answer for a count write between the first B and the second spill's AWVALID and in the cycle after the second B. The model cannot see transfers, so the tests tell it which list they hold in flight.
- The full-queue tests of mcc_plan size their traffic from the controller's package (8 metadata MSHRs, 4 write-back slots, 128 metadata sets of 4 ways), which the specification leaves open. From the ports they show that requests wait while a queue is full and complete once it drains, not that a queue holds exactly its size.
- Whether an entry whose write-back failed stays cached is not specified, so test_md_writeback_error resets the controller before it reads the page again. It changes the page in place only, because after a failed write-back of a repacked page the specification treats the page as lost.
- A request accepted in the cycle that completes a CMD or CTRL write is taken as accepted before the write.
- The specification ties ENABLE and PAGE_COUNT to the address handshake but says nothing of COMP_EN for a write in flight, so COMP_EN is changed only at rest.
- CNT_INFLATIONS counts "writes placed in an inflation slot", which may or may not take in the in-place writes to a line that already holds a slot. The model accepts either count.
- A failed free-list transfer loses numbers that the ports do not name. test_free_list_transfer_error takes the stack in memory after FLUSH as the list, once it has lost one to eight numbers and gained none.
- Repacks of different pages that compete for the last blocks take them in a free order, and so do writes to different lines of one page. The tests that empty a list keep such writes apart, and test_m2_pool_empty_traffic_continues rewrites only line 0 of its mapped pages while no block is left.

Results
-------

The model self-checks pass (86 tests, ``python -m pytest dv/model/tests``, the slice's included). Every suite from mcc_basic to mcc_random was run on the integrated RTL with its own seed, and all 53 tests pass. mcc_plan and mcc_review were run with their own seeds and with ``SEED=7`` and ``SEED=23``, when every one of their tests passed but test_old_block_dropped_on_full_list and test_fl_count_written_as_spill_starts. After the free-list rules were changed (one cap rule for every push, set-up writes refused during a transfer), every suite from mcc_basic to mcc_random and mcc_plan and mcc_review were run again with their own seeds, and mcc_plan and mcc_review also with ``SEED=7`` and ``SEED=23``. Every test passes, those two included, and the figures of mcc_perf are unchanged. ``mcc_random`` ran only its own seed on that build. On earlier builds of the integrated RTL, before the latest changes to the metadata pipeline, every suite also passed with ``SEED=7`` and ``SEED=23``, and ``mcc_random`` passed seeds 4 to 27 with 2,000 requests each. On the latest build it passed seeds 28 to 35 with 2,000 requests each. The suite mcc_cover came later, and its 6 tests pass as well. The times are the simulation times of one make run on one core.

.. list-table::
   :header-rows: 1

   * - Suite
     - Tests
     - Result
     - Seconds
   * - mcc_basic
     - 10
     - pass
     - 26
   * - mcc_place
     - 10
     - pass
     - 23
   * - mcc_meta
     - 5
     - pass
     - 82
   * - mcc_pool
     - 5
     - pass
     - 18
   * - mcc_errors
     - 8
     - pass
     - 14
   * - mcc_cmd
     - 6
     - pass
     - 35
   * - mcc_reset
     - 5
     - pass
     - 39
   * - mcc_perf
     - 3
     - pass
     - 54
   * - mcc_random
     - 1
     - pass
     - 56
   * - mcc_plan
     - 27
     - pass
     - 70
   * - mcc_review
     - 7
     - pass
     - 17
   * - mcc_cover
     - 6
     - pass
     - 18

The measured figures against the specification's limits:

.. list-table::
   :header-rows: 1

   * - Figure
     - Measured
     - Limit
     - Make target
   * - Zero line or unmapped page, AR to first R beat
     - 7 cycles at most
     - 10 cycles
     - ``make test-mcc_perf``
   * - Stored line over the memory's own latency, sizes 1, 2, 3 and 4
     - 12, 12, 12 and 10 cycles, the same every time
     - fixed per size, at most 14
     - ``make test-mcc_perf``
   * - Cached reads accepted per cycle
     - 1.000
     - 1 (2% allowed)
     - ``make test-mcc_perf``
   * - One-beat line reads sent downstream per cycle
     - 0.993
     - 1 (2% allowed)
     - ``make test-mcc_perf``
   * - Footprint of the page mix (30 pages), blocks of classes 0 to 3
     - 1/2.866 of uncompressed, 0, 0, 20 and 0 blocks
     - at most 1/1.7
     - ``make test-mcc_perf``
   * - Requests open at once with the downstream AR held
     - 32
     - 32
     - ``make test-mcc_basic``

With AW held, the fill of a page whose metadata write-back had not sent its AW waited 5,435 cycles, until the AW was released (``m5_fill_with_writeback_aw_held``). The specification allows this. With B held, the second eviction sweep of test_m5_writeback_order completed before the release.

Other seeds run as, for example, ``make test-mcc_random RANDOM_SEEDS="4 5 6 7 8 9" RANDOM_REQUESTS=2000``.

Coverage
--------

``make coverage`` runs every controller suite under Verilator (``SIM=verilator``, built with ``--assert --timing --coverage-line --coverage-user``) beside the slice's suites, and judges the controller on its own by the rules of the Cooma-LLC verification notes, section Coverage, which also holds the figures of each unit. Every suite named ``mcc_`` takes part by its name, so a new one needs no change to the Makefile. The units are the folders under ``rtl/mcc/``, and ``coo_mcc_pkg`` is counted as ``mcc``. The checkers under ``rtl/mcc/chk`` are left out, and so are the slice's codec, package and RAM wrappers, which the slice's own figures count.

Code that cannot be reached is excluded in ``dv/coverage/mcc_exclusions.txt``, each entry with its reason:

- the default items of the state machines of a free list's transfers and of the register block's FL_PUSH and command sequences, which no state reaches;
- the branch of the repack engine's INSTALL state that takes a done in the cycle the operation is offered, because the pipeline takes the operation at once and answers at least five cycles later;
- ``addr_page_line`` and ``class_for_segments`` in ``coo_mcc_pkg``, which no module calls.

Three branches stay uncovered although the suites take them, because Verilator records no hit for an ``if`` that ends in ``return`` inside a function: both checks of ``check_resp`` in ``coo_mcc_fe_intake`` and the first line of ``beat_mask`` in ``coo_mcc_fe_table``. They are not excluded.

Before the controller ran under Verilator, seven checker properties were written as the ``and`` of several implications. Verilator 5.052 can report such a property once more for each further part that fails in a cycle, and these extra reports ignore ``disable iff``. From a random initial state, four suites therefore stopped at the first clock edge of reset. All seven are now written as one boolean expression of the same terms, which checks the same.

We timed ``make coverage JOBS=4`` from an empty model cache on the 8-core build machine, while other jobs kept its load average between 16 and 19. Both blocks together took 2,765 s, with the two top-level models ready after 533 s and the unit suites still started after the short top-level suites, and the controller's suites used 2,988 of the 8,561 job-seconds that the suites spent building and running (1,220 s of unit model builds, 1,768 s of simulation). ``make coverage BLOCK=mcc JOBS=4`` took 928 s alone, with the model of ``coo_mcc`` ready after 160 s, and the six unit models, of which the front end's is the longest at about 6 minutes, took 1,362 job-seconds. The longest controller suites under Verilator were mcc_meta (407 s), mcc_perf (244 s) and mcc_random (220 s), all at their ``make test`` settings. ``make coverage BLOCK=llc JOBS=4`` took 1,188 s in a later run, while the load average fell from 18 to 10, so its difference to the run of both blocks mixes the controller's share with the change in load. No run on an idle machine or on 2 cores has been timed, so the time the controller adds on 8 idle cores is not measured.

The holes left by the suites of the test plan were the repacks from class 0 to classes 2 and 3, from class 1 to class 3 and from class 2 to class 1, a repack that falls back to a larger class from a mapped page, and a full write queue of the data path. The suite mcc_cover closes them with directed tests, and no exclusion was needed for a cover point.

Netlist simulation
------------------

The suite ``gl_mcc_smoke`` runs the controller's synthesized netlist with the platform's ASAP7 cell models and our own models of the RAM macros. ``make pnr-synth BLOCK=mcc`` writes the netlist into ``build/pnr/mcc_synth/``, at full size and with the same libraries, macros, script and constraints as ``make synth BLOCK=mcc``, and ``make test-gl_mcc_smoke`` then runs the suite. Like the slice's ``gl_smoke`` it stays out of ``make test`` and ``make coverage``. Suites named ``gl_mcc_`` run on the controller's netlist and every other ``gl_`` suite on the slice's.

- The netlist starts from unknown values in four-state simulation, with no random two-state start and with the specify blocks of the cell models off, so it runs at zero delay. The clock starts low, so that its first edge already samples the reset.
- The testbench is the one of the RTL suites, and expected values come from the reference model. The checker modules are not bound, because the netlist is flat.

The suite lists the control outputs by name from the port list of ``coo_mcc``, and each must be 0 or 1 at every edge that samples ``rst_n`` high. The second test checks the ID, RESP and LAST outputs only while their VALID is high, as AXI requires.

.. list-table::
   :header-rows: 1

   * - Port
     - Outputs
     - Checked after reset
   * - Upstream AXI
     - ``s_axi_awready``, ``s_axi_wready``, ``s_axi_bvalid``, ``s_axi_arready``, ``s_axi_rvalid``
     - at every edge
   * - Upstream AXI
     - ``s_axi_bid``, ``s_axi_bresp``, ``s_axi_rid``, ``s_axi_rresp``, ``s_axi_rlast``
     - at every edge in the first test, with VALID in the second
   * - Downstream AXI
     - ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``, ``m_axi_bready``, ``m_axi_rready``
     - at every edge
   * - Downstream AXI
     - ``m_axi_awid``, ``m_axi_wlast``, ``m_axi_arid``
     - at every edge in the first test, with VALID in the second
   * - APB
     - ``s_apb_pready``, ``s_apb_pslverr``, ``s_apb_prdata``
     - at every edge
   * - Interrupt
     - ``irq``
     - at every edge

The environment's own checks also hold: READY on AR, AW and W and PREADY low during reset, RREADY and BREADY at 1, and the downstream burst forms. Address, data, strobe and burst-form outputs are checked at their handshakes only.

.. list-table:: gl_mcc_smoke
   :header-rows: 1

   * - Test
     - Checks
   * - test_controls_known_from_reset
     - From the unknown start, reset is held for 8 cycles. The controller then idles for 300 cycles, past the 256 cycles of the metadata cache walk, every readable register and one unmapped offset are read against the model's reset values and PSLVERR, and a read and a write with ENABLE at 0 must get SLVERR
   * - test_short_traffic
     - After a second reset, 4 pages are set up with 16 blocks in each free list, followed by FORMAT and ENABLE. Eight writes of lines of 1, 2 and 3 segments, raw lines and zero lines go to three pages, then a compressed line is rewritten raw and a raw line zero. Every written line is read back with a never-written line of a mapped page and a line of an unmapped page. The test ends with the registers at rest, a FLUSH with ENABLE cleared and the memory image check

Results
~~~~~~~

We ran ``make pnr-synth BLOCK=mcc PNR_CORES=2`` and then ``make test-gl_mcc_smoke`` (seed 11) on the final RTL of this round. Synthesis passed with 375,909 cells, 69,546 registers and 4 + 34 + 12 macros. The suite took 5 s to build and 702 s to run on 2 threads, so the traffic was not shortened.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Cycles
     - Run time
   * - test_controls_known_from_reset
     - pass
     - 408
     - 266 s, with the settling of the unknown values at time zero
   * - test_short_traffic
     - pass
     - 1,118
     - 411 s

Every output of the table above was known at every edge after reset. The first run of the suite found eight outputs unknown from the first edge after reset until the first transfer of their channel (``s_axi_bid``, ``s_axi_bresp``, ``s_axi_rid``, ``s_axi_rresp``, ``s_axi_rlast``, ``m_axi_awid``, ``m_axi_wlast`` and ``m_axi_arid``). Each was driven by a flip-flop with an enable and no reset, loaded only with a transfer. AXI lets them take any value while VALID is low, but a neighbour's netlist simulation would see them unknown, so their registers in ``coo_mcc_fe_bret``, ``coo_mcc_fe_rret`` and ``coo_mcc_axi_master`` are now reset. The RTL suites start from random two-state values and could not see this.

Not covered by the suite: timing (the netlist runs at zero delay), the checker modules, a start from unknown values for the second test (it begins after the first test's reset), and a routed netlist, because the controller is laid out unit by unit.

Formal proofs
-------------

We prove two parts of the controller with SymbiYosys at small sizes: the locate and write placement logic of the metadata pipeline, and one free list of the block allocator. The proofs sit beside the slice's under ``formal/``, and ``make formal`` runs them with the slice's proofs and fails on any result but a pass. As for the slice, Yosys reads the sources through ``read_slang``, so every proved property is an immediate assertion in a proof wrapper. The same rule is also a concurrent assertion in the unit's bound checker, where it runs at full size in every simulation.

.. list-table:: Proofs
   :header-rows: 1

   * - Proof
     - Wrapper
     - Size
     - Method
     - Assertions
     - Time
   * - mcc_placement
     - ``coo_mcc_placement``, ``WRITES`` 0
     - 8 lines per page
     - bounded, depth 1
     - 8
     - 17 s
   * - mcc_placement_write
     - ``coo_mcc_placement``, ``WRITES`` 1
     - 8 lines per page
     - bounded, depth 1
     - 11
     - 15 s
   * - mcc_list_stack
     - ``coo_mcc_list_stack``
     - 4-entry cache, 2-word beats
     - k-induction, depth 4
     - 6
     - 6 s

The times are from one ``make formal`` run on the shared 8-core build machine. The same run also passed ``mcc_freelist`` (``coo_mcc_freelist``), a bounded proof of depth 13 at the same list size that follows one number through the cache, in 153 s.

Placement
~~~~~~~~~

``coo_mcc_md_locate`` and ``coo_mcc_md_decide`` take the number of lines per page as the parameter ``LINES`` (64 by default) and ``coo_mcc_md_decide`` takes the entry type as a type parameter. The wrapper instantiates both with 8 lines and an 8-line entry, connected as M2 and M3 connect them, with no lock and no forwarded update. The sizes are scaled so that class 3 still holds every line at 4 segments: a block of class c holds 4 x 2^c segments (4, 8, 16 and 32), an inflation slot is still one line of 4 segments, and an entry still has 8 inflation slots. At 64 lines both modules were shown equal to their versions before the parameter was added, with a Yosys miter and a SAT proof of each.

The op (read, merge read or write), the line, the size (0 to 4), the class taken by a repack and every field of the entry are free. A mapped entry is assumed to meet the layout rules of the specification:

- every SLOT and STORED is at most 4, and a line without an inflation slot has STORED at most SLOT;
- the valid inflation slots are slots 0 to k-1, each holds a different line of the page, and 4 x k segments fit above the packed area;
- in class 3 every SLOT is 4.

The wrapper computes every line location from the entry as the specification gives it, and checks:

- ``a_layout_apart``: in an entry that meets the rules, every line with STORED above 0 lies inside the block and shares no segment with another.
- ``a_read_location`` and ``a_read_zero``: a read or merge read is located at the line's location with size STORED, or answered as zero exactly when the page is unmapped or STORED is 0.
- ``a_place_case`` and ``a_repack_exact``: a write takes the case of the specification's Write placement. A repack is decided exactly when the page is unmapped and the size is not 0, or when the line fits neither its slot (or its inflation slot) nor a new inflation slot.
- ``a_patch``: the update of the entry names the write's line and size, and is made for the in-place and inflation cases only.
- ``a_placed_layout``: the entry after an in-place or inflation write meets the rules again, and its live lines are apart.
- ``a_write_location``, ``a_write_inside`` and ``a_write_apart``: the write goes to the line's location in that new entry, inside the block, and meets no other live line.
- ``a_need_class``: the needed class is the smallest whose block holds the new packed area.
- ``a_repack_layout``: the entry a repack gives (SLOT equal to the new STORED in classes 0 to 2, every SLOT 4 in class 3, no inflation slot) meets the rules in any class from the needed one up.

The logic holds no state, so depth 1 covers every entry and every op, and the proof is complete at 8 lines. It is split in two by ``WRITES`` to keep each run short. With every assertion in one run the proof took 56 s with Bitwuzla and 2 min with Yices. We ran both halves on a copy of ``coo_mcc_md_decide`` with the inflation offset one segment too high and a room check that leaves out the valid inflation slots. It fails ``a_placed_layout`` and ``a_write_location`` in mcc_placement_write, and ``a_place_case`` and ``a_repack_exact`` in mcc_placement.

Free list
~~~~~~~~~

The wrapper holds one ``coo_mcc_al_list`` with a cache of 4 entries and beats of 2 words, so a refill starts below 2 cached numbers and a spill at 4. The stack in memory starts at address 0 and is modelled abstractly. The wrapper follows one block number, chosen freely in the first cycle. Memory holds that number in at most one word, which a spill that ends OKAY writes, and a refill beat carries it at that word and any other number in its other words. Pushes, pops, ``enable``, ``flushing``, ``cap``, the memory's answers and their responses (OKAY or an error) are free in every cycle, within these assumptions:

- reset in the first cycle;
- a pop only with ``can_take`` and a push only with ``can_put``, never both in one cycle, as the allocator drives the port;
- the followed number is pushed only while the list does not hold it;
- a count write only while no transfer is in flight, and while the list does not hold the followed number. A transfer may fall due in the cycle of the write;
- memory answers only a transfer it was sent, with one beat or one B.

The assertions are:

- ``a_kept_once``: from its push to its pop, the followed number is found exactly once in the cache (entries below the count), the refill beat being installed, the spill beat not yet answered, or the stack in memory below its count. It is found nowhere before its push and after its pop. The only other way out is a transfer that ends in error, which loses its numbers as the specification says.
- ``a_one_in_flight``: at most one transfer is in flight, and no new one is requested while one is.
- ``a_pop_owned``: a pop never gives the followed number while the list does not hold it.
- ``a_state``, ``a_refill_state`` and ``a_spill_state``: the transfer state, the words and address of the transfer, the count flag and the strobes of the spill agree with the counts. These hold the induction, and they fail on a list that starts a transfer from the count that a write in the same cycle replaces.

k-induction closes at depth 4, so the proof covers every length of run. A copy of the list whose spill ignores the word offset in its beat fails ``a_kept_once`` in the base case, and a copy that installs the refill beat one word off ends undecided, which ``make formal`` counts as a failure.

Simulation checks
~~~~~~~~~~~~~~~~~

.. list-table:: Proved properties and their simulation checks
   :header-rows: 1

   * - Proof
     - Assertions in the checker
     - Checker
   * - mcc_placement, mcc_placement_write
     - ``a_layout_apart``, ``a_read_location``, ``a_read_zero``, ``a_place_case``, ``a_repack_exact``, ``a_patch``, ``a_write_location``, ``a_write_inside``, ``a_write_apart``, ``a_need_class``, ``a_repack_layout``. ``a_placed_layout`` is checked by ``a_entry_layout`` with ``a_layout_apart``
     - ``coo_mcc_meta_chk``, on every lookup in M4 that found its entry and is not locked, and on every entry written to the cache
   * - mcc_list_stack
     - ``a_kept_once``, ``a_one_in_flight``, ``a_pop_owned``
     - ``coo_mcc_al_list_chk``, on every list, following block 8

The checkers run at 64 lines, a 16-entry cache and 8-word beats. The placement checks apply to the entry each op decided with, which includes every older update of its page. ``coo_mcc_al_list_chk`` follows the stack in memory as the proof does. A number that the stack held when software set its count is taken on when a refill brings it in, a count write drops a number held in the stack, and a spill that meets a count write leaves its words out of the stack. ``a_refill_at_top`` and ``a_spill_at_top`` check in simulation what ``a_refill_state`` and ``a_spill_state`` prove, on every transfer until software writes the count. A copy of ``coo_mcc_md_decide`` that records an inflation write in the next slot fails ``a_write_location`` and ``a_write_apart`` in the metadata pipeline's unit testbench.

The proofs leave out the following:

- The placement proof is at 8 lines per page. At 64 lines the rules are checked only in simulation.
- Forwarding between ops of one page and the page lock are outside the placement proof. They are checked by ``coo_mcc_meta_chk`` in simulation.
- The free-list proof covers one list at reduced size with its base at 0. The choice of list for a pop, the push refusals and the downstream port are not proved.
- A count write while a transfer of the list is in flight is left out. The register block refuses such a write, and ``coo_mcc_regs_chk`` asserts that none reaches a list. The allocator's unit testbench still drives such writes, because the list defines them on its own.
- The engine's cap rule lives in ``coo_mcc_alloc`` and is not proved. ``a_push_drop_at_cap`` and ``a_push_put_below_cap`` check it in every simulation.
