Cooma-MCC protocol models
=========================

Two Murphi models check the controller's page, metadata, repack and free-list protocol. Both are run by ``make model`` (outside CI) through ``model/run.sh``, which translates each model to C with rumur, compiles it with ``-O2 -mcx16`` and runs it. A run fails on a compile error, a failed assertion or invariant, a deadlock, a failed liveness property, or a run longer than five minutes. Fields of a record that are not in use are undefined, so idle entries do not multiply the state count. Liveness is checked as rumur defines it: from every reachable state, a state with no outstanding work can still be reached.

Model A, page protocol
----------------------

``model/mcc_protocol.m`` follows requests to one page as messages. Each metadata pipeline operation is one atomic step, taken in request order.

.. list-table::
   :header-rows: 1

   * - Item
     - Size in the model
   * - Page
     - 2 lines, each stored in 0, 1 or 2 segments (2 is a raw line)
   * - Blocks
     - 3: two of a class of 3 segments with one inflation slot of 2, and one of the fixed class of 4 segments (2 per line)
   * - Request table
     - 2 entries, reads and full-line writes of any size, one ID
   * - Metadata cache
     - 1 entry for the page, evicted at any time by other traffic unless locked
   * - Metadata write-back and fill
     - 1 write-back and 1 fill. Memory takes a write-back at any time before its B, and a fill reads memory at any time before its data return
   * - Repack engine
     - the whole sequence: lock at the decision, block taken, drain, gather, write-out, install, old block pushed, or abandon on an error
   * - Free lists
     - one set of free blocks per class, with no memory transfers (model B covers those)
   * - Errors
     - any metadata fill and any gather read can fail

Data are tracked per segment of every block as the line whose last write it holds, or nothing of use. A write makes every other copy of its line useless. A read, and every gather, checks that the segments it reads hold its line's last write. Each copy of the metadata entry (cache, write-back, memory, fill) is tracked as equal to the entry in force or not, and the entry in force is changed only by pipeline steps.

The model contains these rules of the design:

- A read, or a write to the same line, waits until every older request to that line is answered, except that reads after reads proceed.
- A lookup that misses starts a fill. A fill of a page whose write-back has not sent its AW takes the entry from the write-back and cancels it. A fill of a page whose write-back was sent waits for its B.
- A write that overflows its page locks the page in the same pipeline step that decides the repack, and only when the engine is idle and a block of the needed class or a larger one is free. With no such block the write is answered with an error and nothing is locked.
- Lookups to a locked page wait. The locked entry is never evicted.
- The engine waits until no data access of the page is in flight, gathers the other lines with a nonzero size, writes every line out to the fresh block, and installs the new entry only after every write-out has its B. The old block goes back to its list after the install. An error abandons the repack and pushes the fresh block back.

.. list-table::
   :header-rows: 1

   * - Property
     - Form
   * - Data
     - Assertions: every read and every gather finds its line's last write. Assertion: every lookup uses an entry equal to the one in force
   * - Metadata copies
     - Invariant: the newest copy of the entry (the cache, else the write-back, else memory) equals the entry in force, and a cached entry has no write-back beside it. Assertion: a fill never installs an entry that is cached
   * - Block ownership
     - Invariant: every block is exactly one of free, owned by the page, held by the engine as the fresh block, or held as the old block until it is pushed
   * - Layout
     - Invariant: every line with a nonzero size lies inside its block, fits its slot or inflation slot, and overlaps no other line. Assertion: no write passes the end of its block
   * - Lock
     - Invariant: the page is locked exactly while the engine holds it, from the decision to the install or abandon
   * - Deadlock and progress
     - Deadlock detection, and liveness: every request can still be answered and every transfer can end

The run takes about two minutes on 8 cores (4.76 million states, ``make model``).

What the model leaves out, to stay under five minutes: partial writes (a read and a write of the same line held together), data read and write errors (which answer the request and change no state the model tracks), metadata write-back errors (which lose the entry's changes by the specification's own rule), more than one page (other pages appear only as evictions), more than one ID, FORMAT and FLUSH, and the free-list memory transfers.

Model B, free list
------------------

``model/mcc_freelist.m`` follows one free list with a cache of 2 numbers, a stack of 3 words in memory and 3 blocks, against pops and pushes in any order. Memory takes a spill at any time before its B and answers a refill at any time before its data return, and a word keeps its old number after a refill, so a refill that passed an older spill would read a number that a page already owns. The model contains the design's rule that a list has at most one transfer in flight, so a refill waits for the B of an earlier spill.

.. list-table::
   :header-rows: 1

   * - Property
     - Form
   * - Block ownership
     - Invariant: every block is exactly one of cached, in the stack below the count, in a transfer in flight, or owned
   * - Capacity
     - Invariant: the stack count stays within the stack
   * - Progress
     - Liveness: from every state, every block can come back to the list and every transfer can end

The run takes under a second (251 states, ``make model``).

Findings
--------

Both models passed as listed above, with no counterexample left to turn into a test. Two rules were decided while the models were written and are part of the specification: the lock is taken in the same pipeline step as the repack decision, after the block check, so the engine never waits on software while it holds a page, and a refill waits for the B of an earlier spill of its list.
