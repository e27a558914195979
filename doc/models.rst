Protocol models
===============

Two Murphi models check the request, miss and write-back protocol and the tag pipeline before their RTL is written. Both are run by ``make model`` (outside CI), which calls ``model/run.sh``. The script translates each model to C with rumur, compiles it with ``-O2 -mcx16`` and runs it. A run fails on a missing rumur or model, a compile error, a failed assertion or invariant, a deadlock, a failed liveness property, or a run longer than five minutes. Each model runs on the smallest configuration at which requests collide, and symmetric indices (lines, IDs, MSHRs, write-back entries) are scalarsets where the model allows it. Every field of a record that is not in use is undefined, so idle entries do not multiply the state count.

Liveness is checked as rumur defines it: from every reachable state, a state with no outstanding work can still be reached. Together with deadlock detection this finds a request that can never be answered. It does not assume fairness, so it does not show that every schedule makes progress.

Model A, protocol
-----------------

``model/protocol.m`` follows requests as messages, with each tag pipeline operation taken as one atomic step in request order.

.. list-table::
   :header-rows: 1

   * - Item
     - Size in the model
   * - Lines
     - 2, both in one set of 1 way holding 1 line
   * - Line data
     - 2 halves, so a partial write can merge stale data
   * - Request table
     - 2 entries, which are also the B slots
   * - Upstream requests
     - reads, full-line writes and partial writes, 2 IDs
   * - MSHRs
     - 2
   * - Write-back buffer
     - 2 entries, 1 for fill reservations and 1 for the eviction pool
   * - Downstream
     - fills answered in any order, with OKAY or an error; write data reach memory at any time before a B that can lag without bound

Data are tracked per half as a flag that the copy equals the last write. A write marks every other copy of the half it wrote as stale, in memory, write-back entries, data on the downstream bus, fill buffers and partial writes waiting for their COMMIT.

The model contains these rules of the design:

- The front end issues a read only with no older write to its line pending, and a write only with no older request to its line pending other than answered reads. Same-ID requests of one direction issue in order, and a read waits while an older same-ID read has not been answered.
- A request that would be replayed is not issued until its retry condition holds, so a replay is never a step that changes nothing.
- A read that finds an MSHR for its line becomes its target, and a write that finds one waits until the MSHR is freed. An MSHR owns its line until its INSTALL or RELEASE, and is freed when that operation is done and every target has been answered.
- An MSHR reserves a write-back entry before its AR, and sends the AR only while no write-back entry holds the line. The INSTALL uses the reservation for its dirty victim, or returns it unused.
- A write-back entry is freed only at its B. Same-line write-backs go downstream in allocation order.
- A partial write whose line was evicted between its LOOKUP and its COMMIT installs the merged line as a dirty line, taking a pool slot for a dirty victim.
- A B is sent only when no older write with the same ID is still in the table. R data return in the order in which answers were produced.

The model checks these properties:

.. list-table::
   :header-rows: 1

   * - Property
     - Form
   * - Ownership
     - Invariants: at most one MSHR owns a line, and a cached line has no owning MSHR. Assertion: an INSTALL never finds its line cached
   * - Data
     - Assertions: every read answer and every fill is current, and a COMMIT never merges a stale half. Invariant: the newest copy of every line (the cache, else the youngest write-back entry, else memory) is current
   * - Order
     - Assertion: no R leaves while an older same-ID read is in the table
   * - Credits
     - Invariant: reservations and pool entries stay within their limits
   * - Unexpected messages
     - An R for an MSHR that did not send an AR, a B for an entry that did not send an AW, or an ID reused while outstanding is an error
   * - Progress
     - Deadlock detection, and the liveness property that the table, the MSHRs and the write-back buffer can always drain

Model A leaves out super-blocks, segments and compaction (model B and the SymbiYosys proofs cover the set state), the compaction engine, maintenance operations, unsupported bursts and their error responses, and write-back errors. With 3 request table entries the model did not finish within five minutes (more than 23 million states), so it runs with 2. Collisions that need three requests in flight at once are therefore left to the top-level tests.

We checked that the model can fail. With the write-back gate on the AR removed, it reports a fill that returns data older than a write-back. With a B that waits for every MSHR to go idle, it reports a deadlock.

Model B, tag pipeline
---------------------

``model/tag_pipe.m`` steps the tag pipeline one clock at a time on one set. T1 to T5 are registers that hold the operation and the set state it works on. Four delayed copies (T6 to T9) of reads that missed or were replayed follow T5 for the same-ID rule. The tag RAM is written at the end of T4 and read one cycle before T1, so an operation in T1 does not see the write made in that cycle.

.. list-table::
   :header-rows: 1

   * - Item
     - Size in the model
   * - Set
     - 2 super-block ways of 1 line and 4 segments, lines of 1 or 2 segments
   * - Sources
     - MSHR file (INSTALL), maintenance (EVICT of one line), front end (read, full-line write) with an issue register
   * - Request table
     - 2 entries, one ID
   * - MSHRs
     - 2, fills of one segment

The model contains the arbiter priorities, the T1 forwarding from the youngest older operation in T2 to T5, the stall of T1 behind an allocating operation in T2 or T3, the same-line interlock (an older miss or INSTALL of the line in T2 to T4), the MSHR match in T1, the MSHR credit check at T2 against allocations in T3 and T4, first fit at T3, MSHR allocation at T4, and replays with reasons whose retry conditions are re-checked in every cycle on committed state. An operation in T4 or T5 that writes nothing forwards the state it saw.

The same-ID check at T2 matches only delayed copies of reads older than the read in T2, and a copy is dropped when its read is answered.

It checks that every operation at T4 works on exactly the state in the tag RAM (so it saw every older write), the set invariant on the RAM (free segments and runs of valid lines cover the set exactly once, and every valid line has its tag), one MSHR per line, no line cached while an MSHR owns it, the order of same-ID read answers, that an MSHR is never freed with a target unanswered, deadlock, and that every request and every MSHR can always drain (no lost wake-up).

Model B leaves out RRIP, dirty bits and write-backs (model A covers them), partial writes and the commit queue, the compaction engine and its lock, a second set, RELEASE, and INIT. Fills take one segment and only writes grow a line. With super-blocks of 2 lines the run did not finish within five minutes (more than 50 million states), so each super-block holds 1 line, and sibling lines sharing a tag are left to the tests and the assertions.

We checked that the model can fail. Without forwarding from T5 it reports an operation that missed an older write.

Findings and rules chosen
-------------------------

Model B found that the same-ID rule needs more than the delayed copies up to T7. Three counterexamples led to the rules below, which the specification and the RTL must carry.

- A younger same-ID read can sit in the front end's issue register while the MSHR file and maintenance win T0 for several cycles. If the older read misses or is replayed meanwhile, the younger one reaches T2 after the older one has left T7, hits, and is answered first. The front end must therefore return a read from its issue register to the request table when an older same-ID read is resolved as a miss or a replay.
- Even so, the younger read can be granted in the cycle in which the older one resolves, and then wait in T1 behind a same-line interlock. The older read is then in T8 when the younger one reaches T2. The delayed copies must reach T9. With copies up to T8 the model still finds the reordering, and with copies up to T9 it passes.
- A read replayed for the same-ID rule comes back to T2 within a few cycles, while the copy of its own replayed pass is still in the window. If the check matches any same-ID copy, the read replays itself for ever (found as a failed liveness property). The check must match only reads older than the read in T2, by request table age, and must ignore copies of reads already answered.

These rules were chosen where the decisions leave a point open:

- A stalled operation in T1 takes its state afresh in each cycle from the youngest older operation in T2 to T5, or from its own RAM read, and an operation in T4 or T5 that writes nothing forwards the state it saw.
- The same-line interlock, like the stall behind an allocating operation, stops T0 as well.
- A read that finds an MSHR whose fill has arrived is answered at T4 from the fill buffer.
- In model A a partial write that finds an MSHR for its line at its COMMIT is an error. The front-end line rules make this unreachable, and the model confirms it.
