Cooma-LLC microarchitecture
===========================

The slice is built around one tag pipeline. Every operation that reads or changes a set's state passes through it in order, one per cycle, and the set state it reads is forwarded from the operations ahead of it. Atomicity of a set update therefore comes from pipeline order. Data are stored compressed in runs of 16-byte segments, and both AXI ports see uncompressed lines.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Modules
     - Job
   * - Request front end
     - ``coo_frontend``
     - AXI4 slave, 64-entry request table, 16-line W buffer, issue selection, partial-write merge and commit queue, R and B return
   * - Tag pipeline
     - ``coo_tag_pipe``
     - arbiter, initialization walk, tag and free-map arrays, forwarding, hit and miss decision, RRIP, placement, replay
   * - Segment allocator and data array
     - ``coo_seg_alloc``, ``coo_data_ctrl``
     - single-cycle first-fit over the free map, 4 banks of 64 sub-arrays with a foreground and a background port
   * - Compaction engine
     - ``coo_compactor``
     - eviction for space under a set reservation, placement of the held operation
   * - Compressor and decompressor
     - ``coo_compress_unit``, ``coo_compressor``, ``coo_decompressor``
     - two fixed stages each, one shared compressor, a decompressor bypass for raw lines
   * - Misses and write-backs
     - ``coo_mshr``, ``coo_wb_buf``, ``coo_axi_master``
     - 32 MSHRs with fill buffers, 16-entry write-back buffer with fill reservations and an eviction pool, downstream AXI4 master
   * - Registers
     - ``coo_regs``
     - APB slave (not built yet, answers PSLVERR)

Units are connected by SystemVerilog interfaces (``rtl/if``) and share the types of ``coo_pkg``. The top level ``coo_llc`` has flat ports.

Read hit timing
---------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - AR handshake, request table entry written
   * - 1
     - issue selection loads the front end's issue register
   * - 2
     - T0, arbitration and tag and free-map read address
   * - 3 to 6
     - T1 to T4, data array address driven from the T4 register
   * - 7
     - macro read and 64:1 sub-array output mux, registered
   * - 8
     - rotation into segment order. A raw line is written into its R slot at the end of the cycle
   * - 9
     - first R beat of a raw hit
   * - 8 to 10
     - decompressor stages and output register of a compressed line
   * - 11
     - first R beat of a compressed hit

Each limit (10 and 12 cycles) keeps one cycle of margin. Because R slots drain in reservation order, a raw hit never overtakes an older compressed hit.

Tag pipeline
------------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - T0
     - fixed-priority arbitration (initialization walk, engine, commit queue, MSHR file, maintenance, front end), tag and free-map read address
   * - T1
     - RAM data, forwarding, 8 tag compares, MSHR match
   * - T2
     - hit or miss, merge, RRIP victim, MSHR index, eviction pool and lock checks, same-ID check
   * - T3
     - first-fit on the free map forwarded again from T4 and T5, new set state
   * - T4
     - whole-row write of tags and free map, data access, MSHR and write-back allocation, resolution to the source

Forwarding follows these rules:

- An operation in T1 takes its set state from the youngest older operation to the same set in T4 or T5, or from the arrays.
- An older operation in T2 or T3 that only changes RRPV values and line entries in place (a read hit, a write that does not grow its line, a replay) is forwarded too.
- Behind an older operation in T2 or T3 that allocates (takes a tag or a run, evicts), the operation waits in T1 until that one reaches T4. This costs at most 2 cycles and only hits operations to the same set directly behind an allocation. Read hits never allocate, so a stream of hits to one set runs at one per cycle.
- An operation waits in T1 while an older miss, INSTALL or RELEASE of the same line is in T2 to T4. A second miss to a line therefore always finds the first one's MSHR.

An operation that cannot complete is replayed. It returns to its source with a reason, and the source retries when a condition it re-checks every cycle holds (a free MSHR, a given MSHR freed, enough eviction pool slots, the engine idle, the set neither locked nor reserved). No retry waits on a one-cycle event, so no wake-up is lost. A read that misses or replays is decided in T2, and a younger read with the same ID that reaches T2 while such an older read is in T3 to T7 is replayed too, which keeps per-ID response order without ever holding a hit behind a miss.

An operation that evicts dirty lines reads each victim in an extra T4 cycle (one data access and one write-back allocation per victim) and then makes its own access. It holds T4 for those cycles and stalls the stages behind it, so data accesses stay in pipeline order.

Operations
----------

.. list-table::
   :header-rows: 1

   * - Operation
     - Source
     - Effect
   * - INIT
     - walk after reset
     - writes one set empty and all free, 1,024 cycles in all
   * - READ
     - front end
     - hit, merge into a matching MSHR, or allocate an MSHR
   * - WRITE
     - front end
     - full-line write placed in one pass (in place, new run, line fill or new super-block)
   * - PWRITE
     - front end
     - partial write, first pass: reads the old line for the merge, or allocates an MSHR on a miss
   * - COMMIT
     - commit queue
     - merged partial write, placed like WRITE
   * - INSTALL
     - MSHR file
     - stores a fill, evicting a victim super-block if needed, and frees the MSHR
   * - RELEASE
     - MSHR file
     - frees an MSHR that stores nothing (fill error, allocation disabled)
   * - EVICT, PLACE
     - engine
     - evicts lines or a super-block for space, then places the held operation
   * - LOCK, COMPACT_COMMIT
     - engine
     - reserved for compaction, resolved with no effect in this release
   * - MAINT
     - registers
     - reserved for clean and flush, resolved with no effect in this release

When no run fits, the operation is handed untouched to the compaction engine. The engine reserves the set (only operations that would allocate there are replayed), evicts the RRIP victim super-block first if the line needs a tag and none is free, then evicts single lines of other super-blocks in RRIP order until a run fits, and places the operation with a PLACE. A PLACE resolves to the original source.

Misses and write-backs
----------------------

An MSHR owns its line from allocation until a pipeline operation (INSTALL or RELEASE) releases it. Reads that match it are answered from its fill buffer, and writes that match it are replayed until it is free. Releasing through the pipeline means a read merged ahead of the release is always answered, and a read behind it sees no MSHR.

Before an MSHR sends its AR it takes a fill reservation in the write-back buffer (at most 12), and it sends the AR only while no write-back of the same line waits for its B. The remaining 4 write-back entries form the eviction pool for operations with more than one dirty victim. The engine has first claim on the pool. A write-back entry (data, address and AWID) is freed only at its B response, so a later fill of that line cannot overtake it in memory.

Credits
-------

A read reserves one of 8 R slots, and a partial write one of 4 commit queue entries, before it issues. A write keeps its request table entry, which is its B slot, from AW acceptance until its B handshake, through every replay. MSHR answers and error responses that wait for an R slot are served before new reads issue.

Memories
--------

Every RAM sits behind a wrapper, ``coo_ram_1p`` (one port, no write mask) or ``coo_ram_1r1w`` (one read and one write port, bit write mask). An array over 4,096 bits maps to the ASAP7 platform macros, and smaller arrays become flip-flops. The data array uses one 256 x 128 macro per sub-array, 256 in all. Row r of set s lies in sub-array (s + r) mod 64 of its bank at address {s[9:6], r}, so the 16 rows of one set lie in 16 different macros of each bank. The tag array (1,024 x 544 bits) and the free map (1,024 x 64 bits) tile 128 x 64 register-file macros.
