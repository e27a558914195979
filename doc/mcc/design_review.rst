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
