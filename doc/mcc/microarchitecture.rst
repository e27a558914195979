Cooma-MCC microarchitecture
===========================

The controller is built around one metadata pipeline. Every lookup, fill install and change of a page's entry passes through it in order, one per cycle, and the entry it reads is forwarded from the operations ahead of it. A write that overflows its page is handed to a repack engine, which moves the page into a fresh block while the pipeline holds the page locked. Lines are stored compressed in 16-byte segments with the slice's compressor and decompressor, and the upstream port sees plain 64-byte lines.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - Request front end
     - ``coo_mcc_frontend``, ``coo_mcc_fe_intake``, ``coo_mcc_fe_table``, ``coo_mcc_fe_age``, ``coo_mcc_fe_issue``, ``coo_mcc_fe_comp``, ``coo_mcc_fe_rret``, ``coo_mcc_fe_bret``
     - AXI4 slave and address checks, 32-entry request table with line hazards and per-ID order, W data RAM, partial-write merge, compressor requests, R and B return
   * - Metadata pipeline
     - ``coo_mcc_meta``, ``coo_mcc_md_arb``, ``coo_mcc_md_tags``, ``coo_mcc_md_locate``, ``coo_mcc_md_decide``, ``coo_mcc_md_fill``, ``coo_mcc_md_wb``
     - stages M0 to M4, 512-entry metadata cache, forwarding, placement, page lock, 8 MSHRs, 4-slot write-back buffer, FORMAT and FLUSH of entries
   * - Data path
     - ``coo_mcc_datapath``, ``coo_mcc_dp_read``, ``coo_mcc_dp_write``
     - line reads and writes and the repack engine's gathers and write-outs, beat alignment, drain check
   * - Compressor and decompressor
     - ``coo_compressor``, ``coo_decompressor`` (the slice's, unchanged)
     - compression of full and merged lines, decompression with a bypass for raw lines to R
   * - Repack engine
     - ``coo_mcc_repack``, ``coo_mcc_rp_walk``
     - block pop, drain, gather into the page buffer, write-out, install or abandon, old block push
   * - Block allocator
     - ``coo_mcc_alloc``, ``coo_mcc_al_list``, ``coo_mcc_al_port``
     - four free lists with 16-number caches, refill and spill, engine and software pushes
   * - Downstream AXI master
     - ``coo_mcc_axi_master``
     - one AXI4 master port shared by the data path, the metadata pipeline and the allocator
   * - Registers
     - ``coo_mcc_regs``
     - APB slave, access rules, FORMAT and FLUSH sequencing, error log, interrupt and counters

Units are connected by SystemVerilog interfaces (``rtl/mcc/if``) and share the types of ``coo_mcc_pkg``. The top level ``coo_mcc`` has flat ports and no logic of its own.

.. list-table::
   :header-rows: 1

   * - Interface
     - From
     - To
     - Carries
   * - ``coo_mcc_lookup_if``
     - front end
     - metadata pipeline
     - one lookup per cycle (MOP_READ, MOP_MREAD, MOP_WRITE) with tag, page, line, size and payload
   * - ``coo_mcc_result_if``
     - metadata pipeline
     - front end
     - one result per lookup, 4 cycles after it is taken, and the retry levels
   * - ``coo_mcc_dp_cmd_if``
     - metadata pipeline
     - data path
     - line access (DPD_READ, DPD_MERGE, DPD_WRITE) with address and size, and ``space``
   * - ``coo_mcc_trigger_if``
     - metadata pipeline
     - repack engine
     - overflowing write with the page's entry and the needed class, and ``busy``
   * - ``coo_mcc_rp_op_if``
     - repack engine
     - metadata pipeline
     - RPOP_INSTALL of the new entry or RPOP_UNLOCK, and ``done``
   * - ``coo_mcc_rp_dp_if``
     - repack engine
     - data path
     - gathers, write-outs, their responses, and the drain check of the locked page
   * - ``coo_mcc_pool_if``
     - repack engine
     - allocator
     - pops and pushes of block numbers, and the levels ``avail``, ``empty`` and ``refilling`` that the pipeline reads
   * - ``coo_rdret_if``, ``coo_line_out_if``
     - data path, decompressor
     - decompressor, front end
     - stored line in segment order, uncompressed line (bypass and full path)
   * - ``coo_mcc_done_if``
     - data path, repack engine
     - front end
     - read errors, write completions, repack completions, by tag
   * - ``coo_mcc_dn_if``
     - data path, pipeline, allocator
     - AXI master
     - each client's share of the downstream port with a 4-bit local ID
   * - ``coo_mcc_ctl_if``, ``coo_mcc_fl_regs_if``, ``coo_mcc_event_if``
     - registers and units
     - units and registers
     - command hold and pulses, free-list set-up, set-up write pulses, pushes and ``xfer_busy`` levels, errors and counter events

Request flow
------------

A request takes a request table entry at its address handshake. An unsupported request, a request with ENABLE at 0 and a page at or above PAGE_COUNT are checked in ``coo_mcc_fe_intake`` and go straight to their response (SLVERR or DECERR), with W beats counted and dropped. Every other request waits in the table until it is the oldest entry ready to issue, which needs its retry condition met and no older pending request of its line in the way. Reads wait only for older writes of their line, and writes wait for every older request of their line. A read holds its line until its data are back, and a write until its completion.

**Read.** The lookup (MOP_READ) resolves in M4. A zero line or a line of an unmapped page gives MRES_ZERO, and the front end loads zeros into the R register in the same cycle when the entry is picked. A stored line gives MRES_ISSUED and a DPD_READ command. The data path reads the beats that cover the line's segments, aligns the line to segment order and hands it to the decompressor. A raw line comes back on the bypass in that cycle and any other line two cycles later. The line is taken into the R register when the entry is picked, or else into the entry's line store.

**Full-line write.** W beats go into the W data RAM (32 x 512 bits, bit-masked) under their strobes. When the last beat has set all 64 strobes the entry is queued for the compressor. The RAM read, the merge and the compressor request take one cycle each, and the compressor's size and payload are kept in the entry's line store. The entry then issues MOP_WRITE. The result is MRES_DONE (zero write to an unmapped page, or size 0 in place), MRES_ISSUED with a DPD_WRITE whose B gives the response, MRES_REPACK whose completion comes from the engine, or MRES_ERROR with SLVERR when no block can be had.

**Partial write.** A write whose strobes do not cover the line first issues MOP_MREAD. The old line comes back through the decompressor's full path as a DPD_MERGE (or as zeros on MRES_ZERO), the merge takes strobed bytes from the W RAM and the others from the old line, and the merged line is compressed and issued as MOP_WRITE. The entry stays pending for its line through every step, so no other request of the line passes it. A read error on the old line ends the write with SLVERR and nothing is written.

A replayed lookup returns the entry to the wait state with a reason and an MSHR index. The front end registers the retry condition from the levels in ``result.retry`` every cycle (MSHR busy or failed, MSHRs full, page locked, engine busy, refill in flight), so an entry replayed in one cycle is held for the next one and no retry waits on a pulse. Replays keep the entry's age.

Read timing
~~~~~~~~~~~

Cycles are counted from the AR handshake, with the entry cached, no other traffic and RREADY high. L is the memory's latency from the downstream AR handshake to the last beat the line needs.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Metadata-hit read of a stored line
     - Zero-line read
   * - 0
     - AR handshake, table entry written
     - same
   * - 1
     - issue pick, lookup register loaded
     - same
   * - 2
     - M0, arbitration, tag and entry RAM read address
     - same
   * - 3
     - M1, tag compare, entry forwarding
     - same
   * - 4
     - M2, locate
     - same
   * - 5
     - M3, patches, placement and location
     - same
   * - 6
     - M4, result and DPD_READ, read queue bypass, downstream AR register loaded
     - M4, MRES_ZERO, R register loaded with zeros
   * - 7
     - downstream AR handshake
     - first R beat
   * - 8 + L
     - last beat registered in the AXI master, line aligned
     -
   * - 9 + L
     - read return register valid, a raw line passes the bypass into the R register
     -
   * - 10 + L
     - first R beat of a raw line, decompressor stage 1 of a compressed line
     -
   * - 11 + L
     - decompressor output register, R register loaded
     -
   * - 12 + L
     - first R beat of a compressed line
     -

The zero-line read takes 7 cycles, a raw line 10 cycles plus L and a compressed line 12 cycles plus L, as ``mcc_perf::test_read_latency`` measures.

Metadata pipeline
-----------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - M0
     - fixed-priority arbitration (repack operation, fill install, FLUSH walk, lookup), read address of the tag RAM and the four entry RAMs
   * - M1
     - tag compare with the tag written in the cycle before, hit way, RRIP victim and tag write of an install, RRPV update, entry from the RAM or forwarded
   * - M2
     - locate: group sums of the slots below the line, of all slots and of the other lines' sizes, inflation slot match
   * - M3
     - patches of the updates in M4 and M5, prefix and totals from the group sums, placement case, line location, needed class, lock check
   * - M4
     - resolution (hit or MSHR, lock, placement against the engine and the pool), result, data path command, trigger and lock, entry RAM and dirty bit write, write-back push, MSHR release
   * - M5
     - entry and update of the M4 operation kept for forwarding

A lookup is admitted in M0 only while the data path shows ``space``, no FORMAT or FLUSH runs and no install waits for its set to drain. A repack operation always wins M0 (``rp_op.ready`` is constant 1). An install needs a free write-back slot, no other install or FLUSH operation in M1 to M4 (so the slot it saw stays free until its M4), and no operation of its set in M1 to M4. While the install waits only for its set, lookups are held back so that hits to that set cannot keep it out.

Forwarding
~~~~~~~~~~

The entry RAMs are written in M4 and read in M0, so an operation in M1 misses the writes of the operations then in M4 and M5 and the updates of those in M2 and M3. We close the gap in two places:

- In M1 a lookup takes its entry from an install of its page (fill or repack) in M2 or M3, else from the operation of its page in M4 (entry after its update) or M5 (entry written in the last cycle), in that order, else from the RAM.
- A lookup in M2 or M3 has not decided yet, so its update reaches younger operations as a patch. A patch holds the line, the new size, the inflation slot taken and the change in size. In M3 the patches of M4 and M5 for the same page are applied to the entry, and their size changes are added to the packed size that M2 summed without them.

Slots change only by a repack install, which reaches younger lookups through the first rule, so the slot sums of M2 need no patch. An install carries its entry from M0, and a repack install replaces the entry whole.

Locate and placement
~~~~~~~~~~~~~~~~~~~~

The 64-line sums are split over two stages. M2 forms eight group sums of eight lines each (6 bits) for the slots below the line, for all slots and for the sizes of the other lines, and registers them. M3 adds the eight groups, so the prefix, the packed total and the new packed size each cost one 8-input add there. The packed size for the class choice is the write's size plus the other lines' sizes plus the patch deltas, and it is taken as 256 when larger.

.. list-table::
   :header-rows: 1

   * - Case (in this order)
     - Test in M3
     - Line location in segments from the block start
   * - Zero write to an unmapped page
     - not mapped and size 0
     - none, MRES_DONE
   * - In place
     - mapped, and the line holds an inflation slot or its size fits its SLOT
     - slot prefix, or 32 x 2^CLASS - 4 (k + 1) for inflation slot k
   * - Inflation
     - mapped, fewer than 8 slots taken, and SLOT total + 4 (taken + 1) fits 32 x 2^CLASS
     - 32 x 2^CLASS - 4 (taken + 1)
   * - Repack
     - every other write
     - none

A read is a zero read when the page is unmapped or the line's size is 0, and otherwise reads STORED segments at the line's location. The data path command's address is the block number times 512 plus 16 times the location, added in M4.

Repack decision and lock
~~~~~~~~~~~~~~~~~~~~~~~~

A write in the repack case is resolved in M4 in this order: replay (MRSN_REPACK_BUSY) while the engine is busy, trigger when a class at or above the needed one has a cached block and every list from the needed class up to it is ``empty``, MRES_ERROR with POOL_EMPTY logged when every list from the needed class up is ``empty``, and replay (MRSN_POOL_WAIT) otherwise. A list that still has numbers in memory or a refill in flight or due is not ``empty``, so the write waits for it rather than move up to a larger class. The trigger sets ``lock_valid`` and ``lock_page`` at the end of that cycle and passes the entry as it stands after every older operation. Lookups of the locked page are replayed with MRSN_LOCKED from M3 on. The operation directly behind a write that may trigger (repack case in M4, not locked) is treated as locked too, because it decides in the cycle the lock is set. The locked page is never an RRIP victim. The lock is cleared in M4 of the engine's RPOP_INSTALL or RPOP_UNLOCK, and ``rp_op.done`` follows one cycle later.

Metadata cache
--------------

The cache holds 512 entries in 128 sets of 4 ways, indexed by page[6:0] with page[27:7] as tag. Tags sit in one ``coo_ram_1r1w`` of 128 x 84 bits and entries in four of 128 x 474 bits, one per way. Valid, dirty and RRPV bits are flip-flops, reset to 0, so the cache is empty in the first cycle after reset and needs no walk.

Replacement is RRIP with 2-bit RRPV. A hit sets its way to 0. An install takes the lowest invalid way, or else the lowest way with the highest RRPV, raises the other valid ways by the difference to 3, and inserts at 2. The locked page is left out of the choice. An install whose victim is dirty pushes the victim's entry into the write-back buffer in M4. FORMAT clears every valid and dirty bit at its start pulse.

MSHRs and fills
~~~~~~~~~~~~~~~

A lookup that misses in M4 is replayed with MRSN_MD_MISS on the MSHR of its page if there is one, otherwise on a newly allocated MSHR, or with MRSN_MSHR_FULL when all 8 are busy. An MSHR whose last fill failed is reused only when no other is free.

.. list-table::
   :header-rows: 1

   * - MSHR state
     - Meaning
   * - CHECK
     - looks for its page in the write-back buffer. A queued write-back is taken back (the entry is installed dirty, no read), in a cycle without a metadata R beat. A sent write-back is waited for until its B. Otherwise the AR is sent
   * - READ
     - 2-beat read at MD_BASE + 64 x page, ID = MSHR index, beats written to the low and high fill buffers (8 x 256 bits each)
   * - READY
     - entry in the fill buffer, waiting for the staging register
   * - STAGED
     - install requested or in the pipeline. The MSHR is freed in the install's M4
   * - FREE
     - also after a fill error, with ``mshr_err`` set until the MSHR is reused. MD_FILL is logged with the entry's address and nothing is installed

Waiting lookups retry when their MSHR is no longer busy, and get SLVERR when its error bit is then set.

Write-back buffer
~~~~~~~~~~~~~~~~~

Four slots hold entries pushed in M4 by dirty victims and by the FLUSH walk. A slot is QUEUED until the write channel picks it and SENT from its AW offer to its B. One write channel sends one AW and two W beats at a time with all strobes and the slot index as ID. A take-back by a fill frees a queued slot and stops it from being sent in the same cycle, which is the cancellation, so at most one write-back per page is ever in flight and a fill never passes a write of its own entry. A B error frees the slot and logs MD_WRITEBACK.

FORMAT waits until the buffer is empty and then writes two beats of zeros for pages 0 to PAGE_COUNT-1 with ID 8, up to 16 in flight. FLUSH walks all 512 ways in order and sends every valid dirty way through M0 as a FLUSH operation, one at a time, which pushes the entry and clears its dirty bit in M4. Both keep ``md_busy`` high until the last B.

Data path
---------

Reads and writes have their own queues of 8 commands. A pipeline command and a repack command can enter in one cycle. ``space`` is registered from the free places less this cycle's pushes and is high when both queues keep 5, which covers a lookup admitted in M0 and the four ahead of it. A repack command enters only when its queue keeps 6 places besides a pipeline command of the same cycle, so it never takes the pipeline's reserve. An empty read queue passes its first command straight to AR.

Outstanding reads sit in a 64-entry table taken in ring order, with the low 3 bits of the index as ID, so the reads of one ID complete in table order. Beats of different IDs may interleave, and each ID keeps its own beat count and the segments that arrive before the last beat. The line is aligned to segment order in the cycle of the last beat and registered toward the decompressor (DPD_READ to R, DPD_MERGE to the merge), to the front end as an error (any beat not OKAY), or to the engine as a gather. Writes take a 32-entry table with the low 4 bits as ID, issue AW in queue order, send W beats from the queue head with strobes on the line's segments only, and complete at B. A line at a 16-byte location with s segments takes 1 to 3 beats from the 32-byte beat that holds its first segment.

``drain_busy`` is high while any pipeline command of ``drain_page`` is queued, outstanding or arriving in this cycle. Repack commands are left out. The unit reports DATA_READ and DATA_WRITE with the line's first-segment address, one per cycle, holding a second error of the same cycle for the next one.

Repack engine
-------------

.. list-table::
   :header-rows: 1

   * - State
     - Work
   * - IDLE
     - capture the trigger, write its payload into the page buffer at its line
   * - POP
     - pop a block of the needed class or larger, take the block and the class it came from
   * - DRAIN
     - wait at least 4 cycles from the capture and then for ``drain_busy`` low
   * - GATHER
     - for every other line with a nonzero size in a mapped page, read it at its old location (slot prefix or inflation slot) into the page buffer
   * - WRITE_OUT
     - write every line with a nonzero new size at its new location, from the page buffer
   * - INSTALL
     - send RPOP_INSTALL with the new entry, wait for ``done``, then answer the write with OKAY and report the repack and the class change
   * - PUSH_OLD
     - push the old block on its list, if the page was mapped
   * - ABANDON, PUSH_NEW, UNLOCK
     - after a gather or write-out error, wait for the accesses in flight, push the new block back, send RPOP_UNLOCK, answer SLVERR and log REPACK_READ or REPACK_WRITE with the failing line's first-segment address

The new entry is mapped with the class of the block taken, STORED with the written line's new size, SLOT equal to STORED in classes 0 to 2 and 4 everywhere in class 3, and no inflation slot. ``coo_mcc_rp_walk`` steps through the lines one per cycle and keeps the prefix of the slots walked, so neither phase needs a wide sum. A command stage register sits between the walk and the data path, and the page buffer (``coo_ram_1p``, 64 x 512) holds its read data while the stage waits. The engine counts commands sent against responses and moves on when the walk is done and nothing is outstanding.

The engine never sets the lock, which the pipeline sets with the trigger. ``trigger.busy`` (and STATUS.REPACK) is high from the cycle after the trigger until the old block is pushed or the unlock is done, so one page is repacked at a time.

Block allocator
---------------

Each class has a ``coo_mcc_al_list`` with a 16-number stack in flip-flops, the memory count (FL_COUNT) and one memory transfer at a time.

.. list-table::
   :header-rows: 1

   * - Transfer
     - When
     - What
   * - Refill
     - ENABLE 1 or a request of the front end waiting with MRSN_POOL_WAIT, no FLUSH, fewer than 8 numbers cached, memory count above 0
     - reads the beat at FL_BASE that holds word count-1 and takes its words from the beat start up to that word (1 to 8). Room for them is reserved in the cache, and the count falls when the beat is installed
   * - Spill
     - 16 numbers cached, or FLUSH with any cached
     - writes the top numbers into the words from the count to the end of their beat, at most the room left under FL_CAP, with strobes on those words. The count rises and the cache shrinks when the spill starts
   * - Failed refill or spill
     - beat or B not OKAY
     - the numbers are lost, the count is lowered by them for a spill, FREE_LIST is logged with the beat address

Refills also run with ENABLE 0 while a write accepted before ENABLE fell waits for one, so that the write gets its answer.

Software writes FL_BASE, FL_CAP and FL_COUNT with ENABLE 0, when a list can still be moving numbers. We keep the set-up and the stack in step as follows:

- Each list drives ``xfer_busy`` in ``coo_mcc_fl_regs_if`` while its transfer is in flight (``xfer_q`` not idle). The register block refuses a set-up write to that list with PSLVERR, so no count, cap or base changes under a transfer. Without this, a spill that started before a count write was left out of the written count, and its numbers left the list without an error.
- No transfer of a list starts in the cycle of a set-up write to it (``setup_wr``). A spill or refill that falls due then starts one cycle later, addressed from the written values. When it started in the same cycle, it was addressed from the old count but applied to the new one.
- The list still defines a count written while a transfer is in flight (``count_set_q``), so that the unit is complete on its own. The register block never makes such a write, and ``coo_mcc_regs_chk`` asserts it.

Only the start is held back. ``can_take`` and ``can_put`` still see the spill as due, so the APB write adds no path into the pop and push handshakes. ``coo_mcc_al_list_chk`` asserts that a transfer in flight covers the top words of the count (``a_refill_at_top``, ``a_spill_at_top``).

A pop takes the top of the smallest list at or above the requested class that has a cached number, and is acknowledged in the next cycle with the number and its class. Engine and software pushes follow one capacity rule: a push is not taken while the list's cached and memory counts together reach FL_CAP. An engine push onto such a list is dropped and logged as PUSH_REFUSED with the block number, and otherwise goes into the cache of its class, waiting while the cache has no room. A drop and a put never happen for one push. A software push is refused for a value of 2^31 or more, a value not aligned to its class, or a list at its cap, and otherwise waits for room like an engine push. Its answer is registered, so an FL_PUSH write holds PREADY low for at least two cycles.

The engine's cap test is registered (``at_cap_q``), so the 33-bit sum and compare stay off the push handshake. The flag is used only when the list's counts and cap did not move in the cycle before (``level_moved_q``: a put, a take or a set-up write, or a transfer that ended), and the push waits one cycle otherwise. Spills and refills that succeed move both counts in one cycle and keep the sum, and a failed one lowers it as it ends. The rule is therefore exact at every push, also while a transfer of the list is in flight. The software push keeps its combinational test, which is off the engine handshake. Since no push takes a list past its cap, the list can always spill its cache during FLUSH, and the former drop test of a full cache over a full stack (``overfull``) is gone.

The levels toward the pipeline are ``avail`` (a number is cached), ``empty`` (nothing cached, nothing in memory and no refill in flight or due) and ``refilling`` (some list has a refill in flight or due). ``coo_mcc_al_port`` shares the allocator's client among the lists in round-robin order, one AR and one AW with its W beat at a time, with the class as ID. ``below_low`` is registered.

Downstream AXI master
---------------------

AR and AW are granted round robin among the three clients and registered toward the port. Each granted AW enters a 4-deep order queue with its client and length, and W beats are taken only from the client at the head, with WLAST from the granted length. R and B are registered once and routed by ID[5:4]. RREADY and BREADY are constant 1, and size, burst, lock, cache and prot are constants.

.. list-table::
   :header-rows: 1

   * - ID[5:4]
     - Client
     - ID[3:0] on reads
     - ID[3:0] on writes
   * - 0
     - data path
     - read table index mod 8 (0 to 7)
     - write table index mod 16 (0 to 15)
   * - 1
     - metadata pipeline
     - MSHR index (0 to 7)
     - write-back slot (0 to 3), 8 for FORMAT
   * - 2
     - allocator
     - class (0 to 3)
     - class (0 to 3)
   * - 3
     - unused
     -
     -

Registers and commands
----------------------

PRDATA and the registered error of ``coo_mcc_regs`` come from flip-flops loaded in the cycle before the last access cycle, normally the setup phase. A write changes a register only when PSLVERR is 0, and an FL_PUSH write holds PREADY low until the allocator answers. The set-up registers refuse writes while ENABLE or BUSY is 1, and CMD refuses writes while BUSY is 1.

A write to FL_BASE_LO, FL_BASE_HI, FL_CAP or FL_COUNT of a list is also refused while ``xfer_busy`` of that list is high in its access cycle. A transfer can start at the end of the setup phase, so this test cannot be registered there. The setup phase registers only that the access writes a list's set-up (``list_setup_q``), and PSLVERR is the registered error ORed with that flag ANDed with the list's ``xfer_busy``. The path runs from ``xfer_q`` through a 4-to-1 select to the port and to the write enables. A taken set-up write pulses ``setup_wr`` of its list. STATUS.FL_BUSY reads the OR of the four ``xfer_busy`` levels, so software can wait for it, although a transfer may still start between that read and the write.

A CMD write runs the sequence below. BUSY is high from the cycle after the write to the end of RUN.

.. list-table::
   :header-rows: 1

   * - State
     - Work
   * - DRAIN
     - ``hold`` closes the upstream READY registers, wait for ``fe_idle`` (no request in the table) and ``rp_idle``
   * - START
     - one-cycle pulse of ``md_format``, ``md_flush`` (FLUSH without FORMAT) and ``fl_flush`` (FLUSH)
   * - RUN
     - wait for ``md_busy`` and ``fl_busy`` to fall, which rise in the cycle after the pulse

FORMAT also clears CNT_MAPPED at its pulse. Counters take the events of all four units in one cycle. Each unit sends at most one error per cycle and queues its own (the pipeline sends fills first, then write-backs, then POOL_EMPTY). The log takes the error of the first unit in the order pipeline, data path, engine, allocator, and every further error of the cycle or while the log is valid sets OVERFLOW. An error in the cycle of a clear is logged after it. IRQ_STATUS bits are set by their events and win over a clear in the same cycle.

Reset
-----

``rst_n`` is synchronous and resets every control register of every unit, the request table, the MSHRs, the write-back slots, the queues and tables of the data path, the engine's state, the allocator's counts and transfers and every register of the map. RAM contents (W data, entries, tags, fill buffers, page buffer) are not reset, and no unit uses a RAM word before writing it. The cache's valid bits are flip-flops, so ARREADY, AWREADY and PREADY rise at the first clock edge with ``rst_n`` high.

Checkers
--------

Each unit has a checker bound from ``rtl/coo_mcc_chk.f`` (simulation only).

.. list-table::
   :header-rows: 1

   * - Checker
     - Asserts
   * - ``coo_mcc_frontend_chk``
     - handshake stability, at most 32 requests held, per-ID response order, no lookup of a line that meets another request of its line in the pipeline or the data path, completions only for waiting entries
   * - ``coo_mcc_meta_chk``
     - one result per lookup after the fixed latency, commands only with space, line addresses inside the block, trigger only with the engine idle and no lock, repack operations on a cached page, no install of a cached page or of the locked page's way, no write and lookup of one line together, one MSHR per page, one write-back per page, no fill AR that meets a write-back, layout of every stored entry
   * - ``coo_mcc_datapath_chk``
     - command form, pipeline commands within the reserve, queue bounds, ID ranges, beat counts, W lengths in AW order, every command completed exactly once
   * - ``coo_mcc_axi_master_chk``
     - stable payloads, burst form and 4 KiB bound, W bursts matching AW lengths in order, response routing per client
   * - ``coo_mcc_repack_chk``
     - one page at a time, every trigger answered once, handshakes, order of the steps, install and unlock only with nothing outstanding, pushes of the right block, addresses inside the old and new blocks
   * - ``coo_mcc_al_list_chk``, ``coo_mcc_alloc_chk``
     - no number lost or duplicated in a list, cache bounds, one transfer per list from AW or AR to its response, pop and push handshakes, an engine push dropped exactly when the list holds FL_CAP numbers and put otherwise, ``xfer_busy`` high through every transfer, downstream form
   * - ``coo_mcc_regs_chk``
     - APB sequencing, PREADY low in reset, command pulses after the drain, set-up values stable while enabled, no list set-up written during its transfer and PSLVERR for such a write, push handshake, ``irq``
