Cooma-MCC design review
=======================

The controller's plan was reviewed before design work by a reviewer who had no part in it and had only the requirements and the plan. The reviewer worked concrete cases through the plan and recomputed its budgets. The metadata entry (474 of 512 bits) and the latency goal were found to hold. Each finding below gives the failing case, its severity, the fix now in the design, and the test or run that covers it. Later rows come from the protocol models and from integration.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 30 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - M1
     - A small-integer line takes 2 segments, so such a page packs to exactly 2 KiB. With one inflation slot of headroom the page needs 2,112 B and takes 4 KiB, and so does a pointer page. The equal page mix then gives 1.47 times against the target of 1.7
     - target missed
     - The class is chosen from the packed area alone, and inflation room is whatever the class has left, possibly none
     - ``mcc_place::test_m1_small_integer_page_packs_to_2k``, ``mcc_perf::test_m1_footprint_mix``
   * - M2
     - The free lists are empty and a repack of page P locks P and waits for a push. The master keeps sending to P, 32 replayed requests fill the request table, both READY signals fall for every page, and the interrupt handler can never fetch its code
     - deadlock
     - The lock is taken in the pipeline step that decides the repack, and only when a block of the needed class or a larger one is cached. With none left, the write gets SLVERR, the error is logged and POOL_EMPTY is raised, and nothing is locked
     - ``mcc_pool::test_m2_pool_empty_traffic_continues``, model A
   * - M3
     - A gather read of line 7 returns SLVERR, the repack completes with undefined data for line 7 and frees the old block, which held the only good copy
     - data corruption
     - A repack always writes a fresh block, and any gather or write-out error abandons it: the fresh block goes back on its list, the entry and old block stay, and the triggering write gets SLVERR
     - ``mcc_errors::test_m3_repack_gather_error``, ``mcc_errors::test_m3_repack_write_error``, model A
   * - M4
     - A spill writes stack words c to c+7, the next pop makes room, and a refill reads the same words before the spill's B. Memory does not order a read against a write, so the refill returns old numbers already owned by pages and two pages share a block
     - data corruption
     - At most one memory transfer per list is in flight, so a refill waits for the B of an earlier spill
     - ``mcc_pool::test_m4_refill_waits_for_spill``, model B
   * - M5
     - Entry P (v1) is evicted and its AW waits. A fill of P takes it from the buffer, P changes (v2) and is evicted again, both write-backs go out, and memory applies v1 last, so a later fill reads a stale layout
     - data corruption
     - At most one write-back per page is in flight. A fill that finds the entry in the write-back buffer before its AW cancels that write-back and keeps the entry dirty. A fill that finds it after the AW waits for the B
     - ``mcc_meta::test_m5_writeback_order``, ``mcc_meta::test_m5_evict_refill_change_repeat``, model A
   * - M6
     - A pushed block number that does not fit the 31-bit block field, or is not aligned to its class, would give a page a block that overlaps another
     - data corruption
     - Such a push is refused with PSLVERR and logged as PUSH_REFUSED
     - ``mcc_pool::test_push_refused``
   * - P1
     - The repack engine takes a snapshot of the entry when the write overflows, and other writes to the page change its slots and sizes before the engine locks it, so the new layout is built from a stale entry
     - data corruption
     - The pipeline sets the lock in the same step as the decision, and hands the engine the entry as it stands after every older operation. No later operation reaches the page until the unlock
     - model A, ``mcc_place::test_requests_wait_for_repack``
   * - P2
     - After FLUSH with ENABLE set, the allocator refills its caches at once, so memory no longer holds every free block when software takes it as the whole state
     - specification gap
     - The specification says that software clears ENABLE before a FLUSH whose memory image it relies on
     - ``mcc_cmd::test_flush_then_image``, ``mcc_reset::test_reset_after_flush_keeps_data``
   * - P3
     - Writes to different lines of one page are placed in the order the pipeline takes them, which can differ from their request order after a replay or a partial write, so the layout, class and inflation count depend on timing
     - specification gap
     - The specification leaves that order to the controller, and every outcome follows the placement rules for the order taken
     - ``mcc_random::test_random_seeds``, ``mcc_basic::test_backpressure_mix``
   * - I1
     - Class 0 has blocks only in memory while its refill is held, and a write that needs class 0 overflows. The pipeline saw a cached class 1 block and took it, although the needed list was not empty
     - specification not met
     - A larger class is taken only when every list from the needed class up to it has no block at all, cached, in memory or in a refill. Otherwise the write waits for the refill
     - ``mcc_review::test_needed_class_taken_while_its_cache_refills``
   * - I2
     - A write waits for a refill, software clears ENABLE, and the refill fails. Refills ran only while ENABLE was set, so the write was replayed without end and a later FLUSH never started
     - hang
     - A request that waits for a refill keeps refills running whatever ENABLE holds (``pool_waiting`` from the front end to the allocator)
     - ``mcc_review::test_write_waiting_for_refill_answered_with_enable_cleared``
   * - I3
     - Software writes FL_COUNT while ENABLE is 0 and a refill is still in flight. The landing refill lowered the count that software had written, which wrapped below zero
     - register corruption
     - A count written during a transfer stood, and the transfer left it alone. Such a write is now refused (I10)
     - ``mcc_review::test_fl_count_written_while_refill_in_flight``
   * - I4
     - Software gives a class more blocks than FL_CAP, and repacks push old blocks onto a list already at its cap
     - specification gap
     - The specification forbids more blocks than FL_CAP in a class, and an old block pushed onto a full list is dropped and logged as PUSH_REFUSED
     - ``mcc_review::test_old_blocks_pushed_past_the_cap_stay_free``
   * - I5
     - A narrow write refused for want of a block logged the address of its line where the specification named the write's address, and CNT_MD_MISSES counted a take-back from the write-back buffer that the specification did not count
     - specification gap
     - The specification names the line address for POOL_EMPTY and counts every lookup that takes a metadata MSHR
     - ``mcc_review::test_pool_empty_logs_the_write_address``, ``mcc_review::test_md_misses_count_fills_issued``
   * - I6
     - A line read whose burst covers a neighbouring segment that is being written in place has a read and a write of the same bytes in flight, against the rule of the specification
     - specification gap
     - The rule is stated by segment, and the read discards the neighbouring bytes
     - end-to-end data checks of every top-level suite
   * - I7
     - Page P is repacked from block B1 to B2 and B1 goes back to its free list. P's entry is then evicted and its write-back fails, so memory keeps the entry that names B1, which another page may take
     - data corruption after a memory error
     - Not fixed. The specification tells software to treat the page as lost after MD_WRITEBACK. A retried write-back would remove the hazard
     - none (a known issue)
   * - I8
     - With ENABLE 0, old blocks of a late repack fill a cache and the spill falls due in the cycle of an FL_COUNT write, or a write waiting for a block starts a refill in that cycle. The transfer was addressed from the old count and applied to the new one. The spill's numbers went above the old count and a failed spill took its words off the written count. A refill of 4 words landed on a written count of 2, which read 0xFFFFFFFE, and the list then refilled from beyond its stack
     - data corruption
     - No transfer of a list starts in the cycle of a count write to it, so the transfer starts a cycle later from the written count. The specification now tells software to clear ENABLE and run FLUSH before it rewrites a list, and states what a count write does to a transfer already in flight
     - ``mcc_alloc::test_count_written_as_spill_is_due``, ``mcc_alloc::test_count_written_as_refill_is_due``, ``mcc_alloc::test_count_written_as_failed_spill_is_due``, ``mcc_alloc::test_count_written_during_spill``, proof mcc_list_stack
   * - I9
     - Software gives class 0 FL_CAP0 numbers through FL_PUSH, which stay in the cache, and a repack then frees a fifth class 0 block. The engine push was dropped only when the cache was full and the memory stack was at its cap, so the list held FL_CAP + 16 numbers without an error, and FLUSH could not move every cached number to memory
     - specification not met
     - Engine and software pushes follow one rule on FL_COUNT + FL_CACHED against FL_CAP. The engine's test is registered with a one-cycle wait after any change of the list's counts or cap, so it is exact at every push without a new path on the handshake
     - ``mcc_plan::test_old_block_dropped_on_full_list``, ``mcc_alloc::test_engine_push_past_cap``, ``mcc_alloc::test_engine_push_cap_rule``, ``a_push_drop_at_cap`` and ``a_push_put_below_cap``
   * - I10
     - With ENABLE 0, a spill starts a cycle or more before its AWVALID, and FL_COUNT is written with the count that memory held before it. The written count stood, the spill did not add its words, and 8 numbers left the list without an error
     - silent loss of free blocks
     - A write to FL_BASE, FL_CAP or FL_COUNT of a list ends with PSLVERR and changes nothing while a transfer of that list is in flight in the write's access cycle. STATUS.FL_BUSY shows a transfer of any list in flight, and a transfer due in the cycle of a taken set-up write still starts a cycle later
     - ``mcc_review::test_fl_count_written_as_spill_starts``, ``mcc_review::test_fl_count_written_while_refill_in_flight``, ``mcc_regs::test_setup_refused_during_transfer``, ``a_list_setup_idle`` and ``a_list_setup_refused``
