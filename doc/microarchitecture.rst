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
     - ``coo_frontend`` and its parts ``coo_fe_*``
     - AXI4 slave, 64-entry request table, 16-line W buffer, issue selection, partial-write merge and commit queue, R and B return
   * - Tag pipeline
     - ``coo_tag_pipe``, ``coo_tp_arb``, ``coo_tp_lookup``, ``coo_tp_decide``, ``coo_tp_place``, ``coo_tp_pool``
     - arbiter, initialization walk, tag and free-map arrays, forwarding, hit and miss decision, RRIP, placement, replay
   * - Segment allocator and data array
     - ``coo_seg_alloc``, ``coo_data_ctrl``, ``coo_data_bank``
     - single-cycle first-fit over the free map, 4 banks of 64 sub-arrays with a foreground and a background port
   * - Compaction engine
     - ``coo_compactor``, ``coo_compact_layout``, ``coo_compact_port``, ``coo_compact_buf``
     - eviction for space under a set reservation, in-place compaction under a set lock, placement of the held operation
   * - Compressor and decompressor
     - ``coo_compress_unit``, ``coo_compressor``, ``coo_comp_bdi``, ``coo_decompressor``, ``coo_decomp_bdi``, ``coo_prefix_add``
     - two fixed stages each, one shared compressor, a decompressor bypass for raw lines
   * - Misses and write-backs
     - ``coo_mshr``, ``coo_mshr_install``, ``coo_mshr_arb``, ``coo_wb_buf``, ``coo_axi_master``
     - 32 MSHRs with fill buffers, 16-entry write-back buffer with fill reservations and an eviction pool, downstream AXI4 master
   * - Registers
     - ``coo_regs``
     - APB slave with enables, clean and flush, error log, interrupt and counters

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
     - T1 to T4. The data array decodes the T4 access in T3 and drives the macros from its own registers in T4
   * - 7
     - macro read, sub-array select and rotation into segment order, registered
   * - 8
     - a raw line is loaded into the R output register and its R slot at the end of the cycle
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
     - hit or miss, merge, RRIP victim and dirty victim count, MSHR index, lock checks, same-ID check
   * - T3
     - runs and dirty lines freed by an eviction, first fit on the free map, eviction pool check and turn, new set state, placed run cleared from the free map
   * - T4
     - whole-row write of tags and free map, data access, MSHR and write-back allocation, resolution to the source

Forwarding follows these rules:

- An operation in T1 takes its set state from the youngest older operation to the same set in T4 or T5, or from the arrays.
- An older operation in T2 or T3 that only changes RRPV values and line entries in place (a read hit, a write that does not grow its line, a replay) is forwarded too.
- Behind an older operation in T2 or T3 that allocates (takes a tag or a run, evicts), the operation waits in T1 until that one reaches T4. This costs at most 2 cycles and only hits operations to the same set directly behind an allocation. Read hits never allocate, so a stream of hits to one set runs at one per cycle.
- A READ, PWRITE or RELEASE, and a WRITE, COMMIT or INSTALL whose super-block is resident, does not wait behind a WRITE, COMMIT, INSTALL or PLACE of another line that evicts nothing (in T2, one whose super-block is resident). Such a placement changes only its own line entry, the RRPV values and the free map. The passing operation takes no tag and evicts nothing, so its T2 decision depends on none of these. Its first fit in T3 runs on the free map of the row ahead, which is the row that the operation in T4 leaves, or the row last written when that operation is of another set. Which of these rows it takes, and the free map of its fit, are chosen as it enters T3, and T4 holds its row with the placed run already cleared, so the first fit starts at a register. As it enters T4 its way's RRPV, its own line entry and the free map of its fit are applied to that row. A passing read or in-place write is forwarded from T2 or T3 as the row ahead with its own T2 update, so the operations behind it do not wait for it.
- An operation waits in T1 while an older miss, INSTALL or RELEASE of the same line, or the engine's PLACE or CCOMMIT of an INSTALL, is in T2 to T4. A second miss to a line therefore always finds the first one's MSHR.

An operation that cannot complete is replayed. It returns to its source with a reason, and the source retries when a condition it re-checks every cycle holds (a free MSHR, a given MSHR freed, its own turn of the eviction pool with the pool full, the engine idle, the set neither locked nor reserved). No retry waits on a one-cycle event, so no wake-up is lost. A read that misses or replays is decided in T2, and a younger read with the same ID that reaches T2 while such an older read is in T3 to T7 is replayed too, which keeps per-ID response order without ever holding a hit behind a miss.

T2 decides only what its outcome needs. It picks the victim way or line and the pool entries that its dirty lines need, because the pool check needs that number. The need is formed for every way before the victim is known (one less for an INSTALL, which pays its first victim with its fill reservation), so only a select follows the victim search. A placement also takes from T2 the runs it may reuse (its own old run and the victim super-block's runs), because the first fit in T3 needs them. The rest of what an eviction, clean or flush writes is formed in T3 from the way and line that T2 chose, namely the runs it frees, the dirty lines it writes back and whether an INSTALL uses its reservation or returns it. Those runs join the free map after the first fit, which they never feed. T2 changes the state in place only for the hit way of a read or an in-place write, and a victim is never that way, so T3 reads the victim's lines as T2 saw them.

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
   * - CCOMMIT
     - engine
     - writes every start pointer, the free map and the held line's entry of a compacted set in one tag write
   * - MAINT
     - registers
     - cleans or flushes one super-block, each dirty line taking a victim cycle and a write-back entry from the pool

When no run fits, the operation is handed untouched to the compaction engine. The engine reserves the set (only operations that would allocate there are replayed), evicts the RRIP victim super-block first if the line needs a tag and none is free, then evicts single lines of other super-blocks in RRIP order until a run fits, and places the operation with a PLACE. A PLACE resolves to the original source.

Misses and write-backs
----------------------

An MSHR owns its line from allocation until a pipeline operation (INSTALL or RELEASE) releases it. Reads that match it are answered from its fill buffer, and writes that match it are replayed until it is free. Once its fill has failed it takes no further reads either, because a read that arrives after the last beat waits for no fill. Such a read is replayed until the RELEASE and then misses. Releasing through the pipeline means a read merged ahead of the release is always answered, and a read behind it sees no MSHR.

Before an MSHR sends its AR it takes a fill reservation in the write-back buffer (at most 12), and it sends the AR only while no write-back of the same line waits for its B. The remaining 4 write-back entries form the eviction pool for dirty victims that no reservation covers. A write-back entry (data, address and AWID) is freed only at its B response, so a later fill of that line cannot overtake it in memory.

Every output of ``coo_axi_master`` is a flip-flop or a constant. When the write-back buffer hands over a line, the AW registers and the W registers load together, the W data register with the first half of the line and a holding register with the second half. When the first beat is taken, the holding register moves into the W data register and WLAST is set, so the second beat follows in the next cycle. A new line can be taken in the cycle its last beat is accepted, which keeps two beats per line back to back while WREADY is high. The payload does not change while WVALID is high and WREADY low.

Eviction pool
-------------

The pool is checked in T3, after the first fit, against the pool count less the entries still owed to the operation in T4. An operation that finds no run goes to the engine (or is replayed as engine busy) without asking the pool, because the engine evicts for it with its own EVICTs. A refused operation holds no entry and no claim, and entries are taken only in T4 by an operation that passed the check.

``coo_tp_pool`` keeps a waiting bit for each of 98 identities: the engine (0), the maintenance port (1), MSHR i (2 + i) and request table entry e (34 + e). The front-end and commit ports share the entry's identity, since an entry carries one operation at a time. The bit is set when an operation resolves as replayed for the pool and cleared by any other resolution of that identity. The one exception is the holder of the turn when it is replayed by the compaction lock of its set. It keeps the turn, because the lock ends within its own bound and needs nothing from the pool, so losing the turn there would only send it to the back.

A turn lasts at most 64 cycles in which the pool count shows all 4 entries. If the holder has not taken its entries by then, the turn passes to the next waiter, and the holder keeps its bit and so its place in the rotation. A holder that is held in its source or replayed while one compaction of its set follows another would otherwise keep the turn for as long as the compactions go on, and every other waiter with it. A holder that can take the pool does so within a few cycles of the pool count reaching 4, so the limit ends a turn only in that case. The turn is kept as a register of 98 one-hot bits beside its 7-bit identity, so that the turn and the pick read the waiting bits with a one-hot mask and never index past the last identity.

When no turn is held and some bit is set, the turn goes to the first waiting identity after the last holder, in rotation order. The engine has a place in the rotation like any other source, with no claim ahead of the others. While any bit is set, the check refuses every operation that needs pool entries except the holder. The holder's bit clears at its resolution, usually after its grant. The turn is released one cycle later, and the pick of the next holder is registered, so the next turn starts two cycles after the release if the picked op still waits. Nobody is granted in those cycles while others wait. This keeps the T4 resolution and the 98-way pick in cycles of their own. A waiter that joined in the cycle before a pick can be passed over once, but the rotation reaches it before it reaches that holder again. Each other identity can therefore hold the turn at most once while an operation waits, which gives the bound of 97 grants in the specification. In cycles, a waiter sees at most 99 turns (97 others, one passed over and its own), each of at most 64 cycles with the pool full and 4 cycles between turns, so it waits at most 99 x 68 = 6,732 cycles in which the pool holds its 4 entries. The other cycles wait for the B responses of write-backs already granted, which memory decides. A holder whose turn ended without a grant starts both counts again. ``coo_tag_pipe_chk`` asserts the turn, the bound in grants, the turn's 64 cycles (``a_pool_turn_cycles``) and the bound in cycles (``a_pool_wait_cycles``).

An MSHR, the maintenance port and a request table entry replayed for the pool retry only when the tag pipeline's status shows the turn as theirs and the pool count has reached 4, so waiting costs no pipeline slots. This relies on every source being able to present any of its waiting operations, which holds because the MSHR file, the commit queue and the request table each pick among their ready entries. A quiet waiter at the head of a source therefore never blocks the holder behind it. The engine retries on the pool count alone. Until the turn is its own, its EVICT is refused again, which costs a T0 slot every few cycles and nothing more.

The holder must also get through T0, where it may rank below every other source. Every source ahead of it retries a pool replay only in its own turn of the pool and an engine-busy replay only in its own turn of the engine (section Hand-off order), and the engine's refused EVICT is the only retry that repeats while nothing else moves. No source can therefore keep the holder out of T0 for good. The turn's 64 cycles end a turn that is kept out for a while all the same, and the holder then waits for its next turn.

A fill reservation is granted only while the pool keeps 4 entries beyond the claims in T3 and T4. Without more, pool users that take every entry as soon as it is freed keep the free count at that line, and a fill waits as long as they keep coming (P3). ``coo_wb_buf`` therefore closes the pool while a fill waits. When the MSHR file's request is refused for room with fewer than 12 reservations held, the refusal is registered, and from the next cycle the buffer shows a pool count of 0. The T3 check then refuses every need and no waiter retries, so the grant counts only the claim in T4. Entries freed by B responses go to the reservation. After every reservation one pool grant is let through before the pool can close again, and ``pool_grant`` from the tag pipeline ends that allowance, so a stream of fills cannot starve the pool either. Waiting MSHRs take reservations in round-robin order. ``coo_wb_buf_chk`` asserts that at most one pool grant passes a waiting fill between two reservations.

The rotation cannot deadlock. A holder waits only for B responses of write-backs already allocated, and those need nothing from the pipeline. Reservations never take the entries a holder waits for. A closed pool adds only the wait for a reservation, which needs nothing but the same B responses and the T4 claim, and the pool opens again at 12 reservations. A holder that needs the engine, a set the engine has reserved, or an MSHR leaves the rotation at that replay, so the engine can always reach its own turn (R2). For that reason the request table and the commit queue, which otherwise hold back an entry while its set is locked or reserved, send the holder in while its set is only reserved. Held back, it would keep the turn that the engine needs to end the reservation, and both would wait for ever. ``coo_frontend_chk`` asserts that a front-end holder is free to retry once the pool count reaches 4, unless its set is locked. A reset clears the bits and the turn with the sources.

A clean or flush finishes when every write-back of its set that was allocated before or by it has its B response. The write-back buffer takes a snapshot of those entries when the MAINT resolves and keeps the register block's BUSY set until each of them has had its B.

With allocation disabled, a filled read MSHR lingers before its RELEASE, so that a stream of reads to one absent line shares one fill instead of making one fill per 4 targets. It stays in READY while reads of its line keep merging, and lets go after 15 cycles without a merge or 255 cycles after its fill, whichever comes first. The second bound keeps the wait of a write to the line finite. Reads merged into it are answered from the fill buffer at once, which frees their targets again. A read replayed with RSN_MSHR_BUSY normally retries only when that MSHR is freed. While the MSHR lingers with a free target, it also drives ``mshr_open`` for that MSHR in the status interface, and a waiting read (not a write) retries on it. A lingering MSHR holds its fill reservation until the RELEASE returns it. An MSHR whose fill failed or that holds a write does not linger.

With allocation disabled, a write that misses is not stored. Its payload goes to the write-back buffer through the data controller's read return, flagged so that the macros are not touched, and the decompressor expands it as for a victim.

Credits
-------

A read reserves one of 16 R slots, and a partial write one of 4 commit queue entries, before it issues. A write keeps its request table entry, which is its B slot, from AW acceptance until its B handshake, through every replay. MSHR answers and error responses that wait for an R slot are served before new reads issue.

A read frees its request table entry when its answer takes an R slot, which is before its last beat is taken, so the table alone does not bound the requests held while R is stalled. The intake therefore counts every accepted request, unsupported ones included, from its AR or AW handshake to the handshake of its last R beat or of its B response. The next count is formed from the handshakes of the current cycle, and the ready registers are loaded from it:

- ARREADY is high only while fewer than 64 requests are held,
- AWREADY is high only while fewer than 63 are held.

A write thus leaves the last place to an AR of the same cycle, as it does with the table entries, and an AR and an AW accepted together never bring the count above 64. Writes offered alone stop at 63. While responses are taken the count frees a place in the cycle of the answer, so reads are still accepted at one per cycle below the limit. ``coo_frontend_chk`` keeps its own count from the port handshakes and asserts that it never exceeds 64.

A write takes its W buffer line with its first W beat, not at its AW, so AWREADY waits only for room for the request. The W order queue has 64 places, one for every write the count allows, and holds each accepted write until its last W beat. Only the write at its head allocates a line. WREADY is high while the queue is not empty and its head holds its line, sinks an unsupported burst, or finds a line free for its first beat. A write whose data are not in yet waits in the table as it always has, and the table learns its line when the line is allocated. While a compaction lock holds lines until the release, W stops at the head and AW keeps accepting requests.

Holding W cannot deadlock. W data arrive in AW order, so every write older than the head has all of its data in a line, and every held line belongs to one of those writes or to the head. An older write waits only for older requests and, in a locked set, for the release, which the front end does not hold up. Those writes are therefore stored and free their lines, and the head then takes one.

The AR and the AW are accepted in the order in which they were offered. The intake registers for each channel whether its offer was left waiting, and which of two waiting offers rose first, the AR when both rose in the same cycle. ARREADY is loaded low when an AW will still wait in the next cycle and no AR that rose before it waits too. AWREADY needs no such term, because room for a write is always room for a read. An AR offered before the AW is therefore accepted in the same cycle or earlier, and an AR and an AW of one cycle are ordered read first. A waiting AW needs only the room that responses free, so the AR behind it is delayed but never held for good. ``coo_frontend_chk`` dates every offer by the cycle its VALID rose and asserts the order of acceptance (``a_ar_order``, ``a_aw_order``), and it asserts that WREADY is high only with a line for the head (``a_w_line``).

Slave port outputs
------------------

Every output of the AXI4 slave port is driven by a register with no logic behind it. After clock-tree synthesis the clock reaches the front end's registers close to 1 ns after it reaches the ports, which leaves an output path room for little more than a clock-to-output delay and the wire.

.. list-table::
   :header-rows: 1

   * - Ports
     - Register
     - Loaded with
   * - ``s_axi_rvalid``, ``s_axi_rid``, ``s_axi_rdata``, ``s_axi_rresp``, ``s_axi_rlast``
     - R output register of ``coo_fe_rret``
     - the next beat to present, whenever the register is empty or its beat is taken
   * - ``s_axi_arready``
     - ``coo_fe_intake``
     - ``init_done``, a free request table entry, fewer than 64 requests held and no AW waiting that was offered before the AR, all in the next cycle
   * - ``s_axi_awready``
     - ``coo_fe_intake``
     - ``init_done``, two free table entries and fewer than 63 requests held, all in the next cycle
   * - ``s_axi_wready``
     - ``coo_fe_intake``
     - ``init_done`` and a W order queue that is not empty, with a head that holds its W buffer line, sinks an unsupported burst or finds a free line, all in the next cycle
   * - ``s_axi_bvalid``, ``s_axi_bid``, ``s_axi_bresp``
     - B register of ``coo_fe_bret``
     - the next B response, whenever the register is empty or its response is taken

The table, the W buffer, the W order queue, the request count and the waiting offers form their next state from the handshakes of the current cycle, and the intake registers it. The ready registers are therefore high in exactly the cycles with room and no older offer of the other channel waiting, and one request per cycle is still accepted on each channel.

R return
~~~~~~~~

Reads drain from the 16 R slots in reservation order, one beat at a time, through the R output register. The register holds its beat on the port until RREADY and takes the next one in the cycle the beat leaves. The next beat comes from one of three places:

- the head slot's stored line, when that slot is filled,
- a line from the decompressor bypass or the decompressor output that fills the head slot in this cycle, which is also written into the slot,
- an MSHR answer or error response that is allocated into an empty ring in this cycle.

A hit's line thus reaches RVALID in the cycle after it arrives, as it would from a filled slot, and the register adds no cycle to a hit. The second beat of a line always comes from the slot, so the two beats go out in consecutive cycles while RREADY is high, and back-to-back lines go out at one line every two cycles.

The head slot is freed when its last beat is loaded, not when that beat is taken, so the register does not cost a slot. A single-beat answer that goes straight to the register never takes its slot. A voided slot at the head is dropped in one cycle without a load. An error response loads zero data, and a half-line read starts with the half of its address.

A hit holds its slot from issue selection (cycle 1 of the read hit timing) until its last beat is loaded, and the free flag is registered, so the slot can be reserved again 8 cycles after a raw single-beat hit took it and 10 cycles after a compressed one did. Single-beat hits at one per cycle therefore need 8 slots when the lines are raw and 10 when they are compressed. We keep 16, a power of two, so the ring pointers wrap without extra logic and a stream of hits has slots to spare after a lost pipeline cycle.

Memories
--------

Every RAM sits behind a wrapper, ``coo_ram_1p`` (one port, no write mask) or ``coo_ram_1r1w`` (one read and one write port, bit write mask). An array over 4,096 bits maps to the ASAP7 platform macros, and smaller arrays become flip-flops. The data array uses one 256 x 128 macro per sub-array, 256 in all. Row r of set s lies in sub-array (s + r) mod 64 of its bank at address {s[9:6], r}, so the 16 rows of one set lie in 16 different macros of each bank. The tag array (1,024 x 544 bits) and the free map (1,024 x 64 bits) tile 128 x 64 register-file macros. ``coo_ram_1r1w`` takes the 32 x 46 register-file macro instead for arrays of up to 32 rows.

The line buffers of the MSHR file, the W buffer and the write-back buffer are such shallow arrays. Each macro has one write port, so a buffer with two writers that can meet in one cycle is split into one RAM per writer, and a buffer read by several consumers in one cycle has one copy per read port.

.. list-table::
   :header-rows: 1

   * - Buffer
     - RAMs (rows x bits)
     - Written by
     - Read by
   * - MSHR fill buffer
     - write data (32 x 512), fill beats twice (32 x 512 each)
     - allocation of a partial write miss, R beats under a beat mask
     - INSTALL take (write data and one copy of the beats), answers (the other copy)
   * - W buffer
     - W data twice (16 x 512 each), compressed payload (16 x 512)
     - W beats under their strobes, compressor results of full lines
     - merge and compression queue (shared, the merge first), issue
   * - Write-back buffer
     - lines (16 x 512)
     - dirty victims
     - the downstream offer

A read gives its data in the next cycle, and every consumer issues it one cycle early or takes the data one cycle later:

- A read MSHR holds no write data, so an answer reads only its copy of the fill beats, when the answer is loaded, and the data hold while R is stalled. The INSTALL path merges the write data and the beats under the write strobes, loads its compressor request a cycle after the take and takes no entry in that next cycle.
- The W buffer's issue copy and payload RAM are read every cycle at the line that the issue selection picks, so the data reach the issue register's output with a newly loaded entry. A register holds them while the entry waits, and the issue register's load drives no macro. The partial-write merge reads in the cycle of the old line's arrival and merges in the next cycle. The compression queue pops only in cycles without a merge read and not in two cycles in a row, and its request register is loaded with the line in the cycle after the pop.
- The write-back buffer reads the offered line when the offer is loaded, and the output holds until the next load.

The write strobes, sizes and flags of these buffers stay in flip-flops. Hits use none of these buffers, so their latency and throughput do not depend on them.

Data array
----------

``coo_data_ctrl`` serves a foreground port from T4 of the tag pipeline and a background port from the compaction engine. Each of the four banks holds 64 one-port sub-arrays, and a foreground run of up to four segments takes at most one sub-array per bank.

The 64 macros of a bank are spread over about 1.2 mm in layout, so nothing is decoded in the cycle of an access. Both ports announce their request a cycle ahead (``next_valid`` and ``next_req`` on ``coo_fg_if``, ``next_valid``, ``next_row``, ``next_write``, ``next_force_grant`` and ``next_wdata`` on ``coo_bg_if``). In that earlier cycle the controller forms the sub-array sums, compares the two ports, decides the grant and the stall, and registers the result in each bank:

- an enable and a port select for each sub-array,
- the address, write flag and write data of each port.

In the access cycle every macro input is one of these registers, behind a 2:1 select whose select is itself a register. The grant (``bg.grant``) and the stall (``fg.stall``) are registers too, and each belongs to the request of its own cycle.

The foreground request of the next cycle is the current T4 access while T4 holds (stall, write-back wait or further victims, with the victim read in this cycle taken off), and the T3 access when T4 advances. A victim read is announced before the tag pipeline knows that a write-back entry will be free. If none is free, the sub-arrays are read and nothing returns. Every other access reaches the macros as announced, which the checker asserts.

A stalled access is presented again in the next cycle with every field unchanged, except the write-back index of a victim read or a pass-through write. That index is always the write-back buffer's lowest free entry in the current cycle, and a B response can free a lower entry while the access is stalled, so the index may move to it. The data array takes the index only in the cycle the access completes, and the tag pipeline allocates the write-back entry in that same cycle, so the read return carries the index of the allocated entry. Nothing else allocates write-back entries while T4 holds, so the entry the access first named stays free and the access stays valid. ``coo_tag_pipe_chk`` asserts the hold of the other fields (``a_fg_held``) and the index at completion (``a_fg_wb_entry``), and ``coo_wb_buf_chk`` asserts that victim data reach the entries in the order of their allocation (``a_victim_order``).

Each bank selects the read data of each port within every group of 16 sub-arrays first and then among the four groups. A group holds the two macro columns that face one routing channel in layout, so the wide partial selects stay beside their macros. The foreground line is rotated into segment order in the same cycle and registered in ``coo_data_ctrl``, so the read return leaves the controller from registers. The rotation takes the values that the banks' output registers, the return information and the pass-through data take at that edge, so the returned line is the same in every cycle as a rotation behind those registers would give.

The background set does not change during a pass, so the controller uses ``bg.set`` for the next request as well. The set buffer gives the write data of the next row as the row will hold it after the current cycle, including a segment packed or read in this cycle.

Compaction
----------

When the held operation's size fits in the set's free segments but no run fits, we compact the set in place instead of evicting. The held line's old run counts as free when a WRITE or COMMIT grows a valid line. With compaction disabled (``compact_en`` 0) the engine keeps evicting single lines until a run fits.

The engine locks the set itself, without a pipeline operation. When it decides to compact, it drives ``lock_valid`` and ``lock_set`` from the next cycle, and T2 then replays every operation to the set with RSN_SET_LOCKED, except reads and PWRITEs (see below) and the engine's own operations. Only operations that passed T2 before the lock can still change the set state, and the engine waits for them:

- Its copy of the set state follows every resolution of the set that is not a read, a PWRITE or a replay, from the hand-off on.
- The tag pipeline raises ``set_busy`` on ``coo_engine_if`` (registered) while an operation of the reserved set that is neither a read, a PWRITE nor the engine's, and that changes the set state, is in T3 or T4.
- Under the lock the engine analyses the state again (ANALYZE, MEASURE and CHOOSE). In CHOOSE, cycle 2 of the lock, ``set_busy`` covers every operation that was still in T2 before the lock. When the set passes its checks, the engine starts the row reads if ``set_busy`` is low and no such resolution came during the analysis. It waits while ``set_busy`` alone is high, and analyses again after such a resolution.
- If the usable free segments are now fewer than the held size, or the line needs a tag and no way is free, the engine drops the lock in that CHOOSE, even while ``set_busy`` is high, and returns to eviction. The operations still in T3 or T4 then resolve on an unlocked set, as before the lock, and the engine analyses the set again. The engine also locks on a verdict that a resolution during ANALYZE or MEASURE has made stale, and when the set no longer fits, that lock ends this way after 3 cycles.

Every operation of the set that writes the array has then made its access, and the set state is final.

Reads of the set go on during the lock until the CCOMMIT has left T2, and so do PWRITEs, the first passes of partial writes, which only read their line. They see the old layout, change nothing but an RRPV (which the CCOMMIT keeps), and make their data access before the CCOMMIT's T4, while the rows still hold the old layout. The engine therefore requests no row write until the CCOMMIT has resolved. The tag pipeline replays reads and PWRITEs of the set from the cycle after the CCOMMIT leaves T2. The request table holds full-line writes to the set from the hand-off on, and reads and partial writes from ``lock_reads``, which the engine raises two cycles before it sends the CCOMMIT. Reads that the front end issued before it saw ``lock_reads`` thus reach T0 ahead of the CCOMMIT, and any read behind the CCOMMIT is replayed. The merge and compression of a partial write that passed run during the lock, and its COMMIT waits in the commit queue for the release.

Compaction then runs as four overlapping steps:

- The 16 rows of each bank are read into a 1 KiB set buffer on the background port, one row per bank per cycle, from the cycle after the check.
- ``coo_compact_layout`` computes the new layout in four pipeline stages. Every valid line except the held one keeps its order by old start and is packed from segment 0, so its new start is the sum of the sizes of the valid lines below it. The held line takes ``[used, used + size)``, where ``used`` is the total size of the packed lines. A held line without a resident super-block takes the lowest free way.
- ``coo_compact_buf`` packs the buffer in place, one row of four segments per cycle in ascending order, with the held operation's payload written into its run. This is safe because a packed segment never comes from below its new position.
- Every segment whose contents change is written back, taking rows in any order as soon as they are packed. Segments that become free are not written.

Packing keeps pace with the read pass. A segment moves down by at most the set's non-live segments (64 − ``used``), so new row r takes its segments from old rows r to r + reach, where reach is (67 − ``used``) / 4 rounded down and at most 15. Row r is packed once every bank has requested those rows. The engine forms this from the port's pending rows into a registered flag, so a row is packed two cycles after its last source row was requested, and that row's data have been in the buffer for a cycle when the pack reads them. Row r is thus packed in cycle 5 + min(r + reach, 15) at the earliest, and every row can be packed from cycle 20 on. A set rewritten whole has at most 4 non-live segments and a reach of 1, so its rows are packed in cycles 6 to 21.

The engine raises ``lock_reads`` once the layout is known and every bank has 8 rows left to read, and sends the CCOMMIT two cycles later, with 6 rows left. Each bank reads a row per cycle until its last one, so the CCOMMIT's T4 then falls in the cycle of the read pass's last row requests (a cycle to load the engine's op register, four from T0 to T4 and one for the port's request register). The CCOMMIT makes no data access in T4, so a last row whose sub-array a stream of hits takes in every other cycle is read there without a forced grant. A pipeline stall that delays the CCOMMIT moves its T4 off that cycle, and the row is then forced as before. The write pass is loaded in the cycle of the read pass's last row requests. It requests a packed row only after the CCOMMIT has resolved, so its first rows are written two cycles after the last rows are read. The engine unlocks when the writes and the CCOMMIT are both done, pulses ``compaction_done`` and goes idle.

The layout module has a ``SEGS`` parameter (64 in the product, 8 for proofs) and is checked at 8 segments against the model in the unit testbench.

Background port
~~~~~~~~~~~~~~~

The background port yields to the foreground port, but the engine steers its row requests so that the foreground never refuses one. The tag pipeline gives the engine the access that T4 will present in the next cycle (``next_valid``, ``next_sub_base``, ``next_start`` and ``next_size`` on ``coo_engine_if``). That is the current T4 access while T4 waits for a write-back entry, the next victim or the own access once a victim read completes, and the first access of T3 otherwise. Its start and size are defined only while ``next_valid`` is set, and an operation that T3 refuses for the pool or for want of a run clears only ``next_valid``. It is formed as if the current cycle had no stall, which is always true when it matters, because a stall comes only from a forced row and a forced row ends its pass.

A foreground access takes at most one sub-array per bank, so the engine has at most one row per bank to avoid. Each bank picks its next two candidate rows in rotating order (pending rows, and during writes only packed ones), starting after the row it requested last, and takes the second when the first is the avoided row. A bank whose only candidate is avoided requests nothing in that cycle. At the start of the read pass row 1 is requested in place of an avoided row 0. The announced access arrives late in the cycle, so the candidates' sub-arrays are formed from registers and the set buffer reads the write data of both candidates. The compare with the access then only chooses between two words.

A bank's last row is held back until every bank has at most one pending row and every pending row is packed. A bank with no row to write counts as done. The last rows are then requested in the same cycle, and a last row whose sub-array the next foreground access takes is forced at once, which stalls that access for one cycle. Every forced grant of a pass therefore falls in one cycle, and a foreground access waits at most once per pass. A background request is never refused, which the checker asserts.

Hand-off order
~~~~~~~~~~~~~~

An operation that reaches T3 without a run while the engine is busy is replayed with RSN_ENGINE_BUSY, and its source retries when the engine goes idle. Because T0 has fixed priority, the engine serves the waiting sources in rotation so that none of them loses every time.

- A source holds a claim from the first RSN_ENGINE_BUSY replay of one of its operations. The claim records that operation's ``tag_id``.
- The claim ends when a hand-off from that source is accepted, or when the recorded operation resolves with anything other than a replay for RSN_ENGINE_BUSY, RSN_WB_POOL or RSN_SET_LOCKED. Those three never wait for the engine's turn, while any other replay (an MSHR or a same-ID wait, for example) may wait for an operation that itself needs the engine, so the claim is given up.
- While claims are held, the turn belongs to the first claiming source at or after the rotation start (``turn_valid``, ``turn_src``), and T3 hands off only an operation of that source. Others are replayed as engine busy. An accepted hand-off moves the rotation start past its source.
- No source retries an engine-busy replay while it holds a claim and the turn is another's. The status interface carries this condition for each source (``engine_hold_mshr``, ``engine_hold_maint``, ``engine_hold_commit``, ``engine_hold_front``). The MSHR and maintenance signals are formed from the claim and turn registers. The commit queue and the request table read registers of their own, one cycle behind the turn, so that no logic of the rotation lies on the front end's paths. The wait is checked again each time a waiting operation is presented, not only when its replay ends. The commit queue and the request table check it in every pick, and an MSHR that left REPLAY on the engine is not taken for its INSTALL while the wait holds again. The MSHR file reads the wait from a register. An operation that was presented before its source saw the wait is refused once more, which costs one T0 slot for each such operation. A source without a claim retries as before, so an operation that waits while its source's claim ended another way still reaches T3 and claims again.
- If the turn is not taken within 32 idle cycles, the rotation start moves past that source and its claim stays. This keeps the engine live when the turn's source cannot reach T3 for reasons of its own. The count stops while the turn's operation was last replayed for the eviction pool, so that such an operation cannot lose the engine turn while it waits for the pool and the pool while it waits for the engine.

The rule holds for every source, because no source's share of T0 can be relied on to leave slots to the sources below it. T0 takes an operation only when T1 moves, and each commit to a set that allocates holds the next operation of that set in T1 for two cycles, so four commits retried whenever the engine is idle can take every slot. With the rule, the operations ahead of the turn's source at T0 are new requests, fills and operations retried on conditions other than the engine, and none of them repeats without some other progress. ``coo_compactor_chk`` asserts the rule as a bound (``a_retry_outside_turn``). After each change of the turn, of the source's claim or of the engine's idle state, at most 8 operations of a claiming source other than the turn's are replayed as engine busy for the second time in a row. Only operations presented before the source saw the change can be refused, which are at most 7 for a front-end source (T0 to T3, the issue register and two cycles of registered status), 6 for the MSHR file (T0 to T3 and the two INSTALLs taken ahead of T0) and 1 for maintenance.

Four sources can hand off (the commit queue, the MSHRs, maintenance and the front end), so a claiming source waits for at most the job in progress and one job of each of the other three, provided its retry reaches T3 within 32 cycles of its turn. A turn that waits for the pool is bounded by the pool's own order, not by the engine, because its holder can reach T0 in its own turn of the pool (section Eviction pool). The order among the operations of one source is that source's own. The engine has no first claim on the eviction pool. Its EVICTs wait in the pool's rotation like every other operation (section Eviction pool), and an engine claim survives a pool replay, so an INSTALL that needs both the pool and the engine cannot lose the turn it waits for to the pool.

CCOMMIT operation
~~~~~~~~~~~~~~~~~

The CCOMMIT carries the held operation's ``src``, ``tag_id``, ``addr`` and ``size``, with ``orig_kind`` set to the held kind. ``dirty`` is 1 for a WRITE or COMMIT and the held INSTALL's own ``dirty`` otherwise. The new layout is carried in ``op.data``.

.. list-table::
   :header-rows: 1

   * - Bits of ``op.data``
     - Field
   * - ``[6*(4*way+line) +: 6]``
     - new start of each line entry (way 0 to 7, line 0 to 3), the held line included and 0 for invalid entries
   * - ``[255:192]``
     - new free map
   * - ``[258:256]``
     - way of the held line
   * - ``259``
     - set when that way is newly taken for the held line's tag

The tag pipeline applies it as one tag write. Starts of valid lines and the free map are replaced, the held line's entry is set to valid with the new start and size, and the way's tag is written with RRPV 2 for a new super-block and 0 otherwise. The resolution (RES_DONE, kind CCOMMIT) goes to the original source, which treats it as it treats a PLACE, and an INSTALL returns its fill reservation.

Events
~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``compaction_done``
     - one-cycle pulse in the first cycle after the unlock
   * - ``compaction_stall``
     - high in every cycle of a lock that follows the first RES_REPLAY with reason RSN_SET_LOCKED for the locked set

The register block counts ``compaction_stall`` ORed with the front end's ``lock_wait``. That flag follows, one cycle late, whether a waiting request table entry or commit queue entry has its set locked. Such a request is held in the front end and is never replayed by the pipeline, so the engine alone would not count it.

Lock timing
~~~~~~~~~~~

Cycles are counted from the first cycle of ``lock_valid``, four cycles after the engine takes the held operation in the cycle of its T4. The specification's interval starts there too, because T2 replays the set from that cycle on.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - 0
     - ``lock_valid`` asserted, second analysis of the set state (ANALYZE, MEASURE, CHOOSE)
   * - 3 to 18
     - row reads, one row per bank per cycle (layout ready in cycle 4)
   * - 6 to 23
     - packing, one row per cycle (row 0 written into the buffer in cycle 8, row 15 packed in cycle 21)
   * - 12
     - ``lock_reads``, the request table holds reads of the set
   * - 14
     - CCOMMIT granted in T0 (resolved in cycle 18, in the cycle of the read pass's last row requests)
   * - 20 to 35
     - row writes, one row per bank per cycle
   * - 30
     - ``lock_ending``, the front end sends the set's held requests again
   * - 34
     - ``lock_open``, the tag pipeline no longer replays the set, and the first released request is in T2
   * - 36
     - ``lock_valid`` low and ``compaction_done`` pulse

The table is for a set rewritten whole with no foreground traffic. The engine leaves COMPACT in the cycle of its last row requests, because a request is never refused. The set's own operations are let in a few cycles before that (section Own set). The lock lasts 36 cycles when row 15 is written. The unit testbench delays the CCOMMIT's grant by up to 2 cycles, and ``make test-compactor`` (seed 1) measured up to 36 cycles in ``test_compact_quiet`` and 38 in ``test_compact_full``, with either simulator.

Foreground traffic can lengthen the lock in two places. A bank whose next row in the read pass is avoided reads the row after it and leaves the avoided row to the end of its pass. The rows that are packed from it then wait for the end of the read pass and are packed from cycle 20 on. From there one row becomes eligible per cycle, and a bank whose only packed row is the avoided one writes nothing in that cycle. Its backlog never exceeds two rows, so it ends the pass at most one cycle late. A write that passed T2 before the lock adds a second analysis (3 cycles) and its own time in the pipeline. The worst case without such a write is the sum below. ``compactor::test_compact_worst_traffic``, where every foreground access takes the sub-array of the row the engine needs most, measured 39 cycles (``make test-compactor``, seed 1).

.. list-table::
   :header-rows: 1

   * - Part
     - Cycles
   * - second analysis of the set state
     - 3
   * - read pass, 16 rows per bank, last rows forced in the same cycle
     - 16
   * - last read data, packing start and first packed row, when a bank read row 0 last
     - 4
   * - write pass, 16 rows per bank
     - 16
   * - write lag behind an avoided packed row
     - 1
   * - Total
     - 40

Hits in other sets
~~~~~~~~~~~~~~~~~~

A hit in another set is delayed by the pipeline slots that the compaction takes from the stream. When hits are offered at one per cycle a lost slot is never made up, so every later hit of the stream is late by the sum of the slots lost so far. The lock itself takes no slot, reads of the set keep their slots until shortly before the CCOMMIT, and a request into a resident super-block passes the handed-off operation in T1 when that operation evicts nothing (section Tag pipeline). The parts are listed below.

.. list-table::
   :header-rows: 1

   * - Part
     - Cycles
   * - CCOMMIT's T0 slot
     - 1
   * - forced row of the read pass, unless it falls in the CCOMMIT's T4
     - 0 or 1
   * - forced row of the write pass
     - 1
   * - T1 wait of a request to the set directly behind a handed-off operation that evicts, or behind one that allocates the request's own line
     - 0 or 2
   * - slot taken back by a request to the set that the front end held or T2 replayed, when the stream had no request waiting as it was held
     - 1 each
   * - Total without requests to the set
     - 2, or 3 when a stall moves the CCOMMIT's T4

A request to the set that the front end holds gives its slot to the stream only when the stream has a request waiting, and it takes a slot back when it re-enters. At full rate it can thus cost one slot, and so can a write to the set that T2 replays, because it is sent again after the lock. Full-line writes are held from the hand-off on, and reads and partial writes only from ``lock_reads``. A stall of another operation (a victim read or a write-back wait) can move the CCOMMIT's T4 off the read pass's last rows, which are then forced as well. The specification's 2 cycles therefore hold while no stall moves the CCOMMIT, no request to the set waits behind an evicting hand-off and no request of the set is held or replayed at a moment when the stream has none waiting. They are not met on paper for every pattern.

In every lock test the limit is met (``make test-top_bounds``). The hits of ``test_lock_shared_subarray_other_sets``, the three sweeps of ``test_lock_rows_still_needed`` and the holed set of ``test_lock_holed_set_shared_subarray`` with row 15, 0 or 8 held took no cycle more than without the compaction. In the first and the last the stream sends four reads to the set during the lock, which pass before ``lock_reads``. With requests to the set in every cycle up to the hand-off, ``test_lock_stream_with_own_set_in_flight`` measured 2 cycles.

Own set
~~~~~~~

The front end holds every full-line write to a set from the cycle after the engine takes an operation of that set, every read from ``lock_reads`` on, and every partial write from ``lock_reads`` on or while the commit queue has fewer than two free entries. The last rule keeps an entry for partial writes of other sets, because the COMMIT of a partial write that passes during the lock holds its entry until the release. The pipeline replays the set's WRITEs from the first cycle of ``lock_valid``, and its reads and PWRITEs from the cycle after the CCOMMIT leaves T2. The held requests are sent again before the lock ends, timed from what the write pass has left:

- The engine raises ``lock_ending`` in the cycle after one in which the CCOMMIT has resolved, every bank has at most six rows left to write, and the highest row that the write pass changes is packed or is packed within two cycles (cycle P). Packing does not pause once the read pass is over, so every row left is eligible from P + 2 on. The last row requests then come at most six cycles after that cycle, or by P + 4 if that is later, and the macros take them in their own cycle. Each bank's count is registered in the port.
- The request table sends its held requests from ``lock_ending``, so that they reach T2 four cycles later and make their data access after the last row requests. The commit queue, whose operations reach T2 a cycle sooner, sends its held commits a cycle later.
- The engine raises ``lock_open`` four cycles after ``lock_ending``. From then on the tag pipeline neither replays the set for the lock nor holds its allocations for the reservation, although ``lock_valid`` stays high until the cycle after the last row requests.
- Nothing is released before the CCOMMIT has resolved, so every released operation sees the new layout.

``coo_compactor_chk`` asserts that no row request of the pass comes two or more cycles after ``lock_open``.

In a set rewritten whole the release comes in cycle 30. When foreground traffic makes packing wait for the end of the read pass (section Lock timing), the highest row is packed by cycle 35 and every bank is down to six rows by cycle 33. With the CCOMMIT resolved in cycle 18 the release then comes in cycle 34 at the latest.

After the release the set's waiting operations re-enter in age order. The held commits are the oldest, and because the commit queue is ahead of the request table in T0 they reach T2 first. Each operation takes one pipeline slot. An operation into a resident super-block passes an allocating operation of another line of the set that evicts nothing (section Tag pipeline), so the woken requests are not held behind the woken writes. An operation still waits in T1 behind an eviction, behind an allocation of its own line, or when it places a new super-block, for 2 cycles when it follows directly and 1 when one operation lies between, and every younger request of the set waits with it.

The held requests re-enter at one per cycle while the stream goes on offering one per cycle, so the backlog does not shrink before the stream ends. Every operation that takes a slot without a request of its own (the COMMIT of a partial write, an INSTALL) therefore delays every younger request of the set by one cycle. A write waits, beyond the same request in a stream without the compaction, for the parts below. A read is held only from ``lock_reads`` (cycle 12), so a read whose handshake falls in that cycle reaches T2 in cycle 34 instead of cycle 16 and waits 18 cycles before the last two parts.

.. list-table::
   :header-rows: 1

   * - Part
     - Cycles
   * - engine takes the operation to ``lock_valid`` (the front end holds the set's full-line writes from the first of these)
     - 3
   * - ``lock_valid`` to the release of the held requests (row 15 written)
     - 30
   * - release to T2, against handshake to T2 of a request that is not held (4 each)
     - 0
   * - slots of older operations of the set without a request of their own that enter after the release
     - 1 each
   * - T1 waits of older woken operations behind an eviction or an allocation of their own line
     - 2 each
   * - Total for a write or commit with no such operation ahead
     - 33

The commits held at the release are at most four, the size of the commit queue. A partial write woken by the release makes its first pass then, so its COMMIT enters at least 19 cycles later. The INSTALLs waiting at the release are bounded only by the 32 MSHRs. The sum stays within 48 cycles for a write or commit behind at most fifteen such operations and for a read behind at most 30. Foreground traffic that makes packing wait for the end of the read pass adds up to 4 cycles, and the bounds then fall to eleven and 26. A write or commit behind sixteen such operations can therefore exceed it, so the specification's limit is not met on paper for every mix of woken requests.

The sum follows one request through the pipeline. It leaves out the R channel, which carries one beat per cycle, and the chains of writes to one line. A partial write whose first pass went during the lock has only its COMMIT left at the release, but a second partial write of the same line makes its first pass only after that COMMIT, and each link of such a chain takes 19 to 21 cycles. A read waits for every older write of its line and, because reads of one ID issue in order, for the issue of every older read of its ID. A read that waits for nothing but the lock therefore still waits for an older read of its ID behind such a chain. When the chain ends, the reads it frees issue at one per cycle in age order, together with every other read freed in those cycles, and their beats follow each other on R. In the worst trial of ``test_lock_woken_port_drawn`` a full-line write held from the hand-off heads a chain of its line, stored 33 cycles later than without the compaction. A young read of an ID behind a read of that line then gives its last beat 50 cycles later (a known issue).

A chain need not hold a read for longer than the lock to take it past the limit. The lock shifts a chain of writes by up to its own length, but a chain whose first writes went on during the lock (partial writes, whose first passes read only) shifts by less. When two chains end close together in the stream without the compaction, the shift can swap their order. Ready reads issue oldest first, so a young read freed by the later chain then waits for every beat of the older reads freed by the other, which in the stream without the compaction it had passed. In ``test_lock_woken_line_chain_stream`` the writes of one line are stored 33 cycles late and those of another 16 to 18 cycles late. A two-beat read of the first line, the stream's youngest request, is freed one cycle after 23 reads of the second line and ends 67 cycles late, 34 of them spent behind their 35 beats on R (a known issue). The swap needs only a shift larger than the gap between the two chains, so a shorter lock narrows the cases but does not remove them, and the limit is not met on paper for every pattern.

The W buffer does not reorder the requests of a locked set. A write keeps its W buffer line until it is stored, so the set's writes fill the buffer during the lock. AWREADY waits only for room for the request and the intake takes AR and AW in the order offered (section Credits), so a write offered before a read of its line is still accepted first and never waits for that read.

The measured waits below are beyond the same stream without the compaction, at seed 1010 of ``make test-top_bounds``, ``make test-top_bounds_512`` and ``make test-top_own_set`` and seed 606 of ``make test-top_review``, with the default simulator. Two of the 496 shapes of the longer search exceed the limit, with 49 and 51 cycles, both behind chains of partial writes.

.. list-table::
   :header-rows: 1

   * - Test
     - Worst wait
   * - ``test_lock_woken_requests_of_every_kind``, 52 requests of every kind on a set of 2-segment lines with holes of 2
     - 31
   * - ``test_lock_woken_drawn_mix``, the same with the kind of each request drawn on its own
     - 34
   * - ``test_lock_woken_port_stream``, 11 writes on AW and 41 reads on AR offered in the same cycles, at 1,024 and at 512 sets
     - 23
   * - ``test_lock_woken_port_drawn``, the same shape with kinds, lines and IDs drawn over 16 trials
     - 50
   * - ``test_lock_stream_with_own_set_in_flight``, a write held from the hand-off with hits at full rate on the set's sub-arrays
     - 35
   * - ``test_review_lock_wait_woken_requests``, four growing partial writes committing one behind the other among the woken requests
     - 42
   * - ``test_lock_woken_held_aw_stream``, 22 writes on AW and 30 reads on AR at 512 sets, more writes than the W buffer holds during the lock
     - 35
   * - ``test_lock_woken_search``, 159 drawn stream shapes (``make test-top_own_set``)
     - 38
   * - ``test_lock_woken_line_chain_stream``, 6 writes and 46 reads at 512 sets, with chains of three writes to two lines (``make test-top_bounds_512``)
     - 67
   * - ``test_lock_woken_search``, 496 drawn stream shapes (``make search-own-set``, not part of CI)
     - 51

Register block
--------------

PREADY, PRDATA and PSLVERR of ``coo_regs`` come from flip-flops. The response is loaded in the cycle before the last access cycle of a transfer, which is the setup phase except after reset, when PREADY is still low. The read select and the error check take PADDR and PWRITE straight from the port, and APB holds both from the setup phase on. A read therefore returns the registers as they were in the setup phase, one cycle before the access phase, and a write to MAINT_CMD is refused when BUSY was set in its setup phase. The write strobes use the registered PSLVERR, so a write changes a register only when it completes without an error. Every transfer still completes in its first access cycle.
