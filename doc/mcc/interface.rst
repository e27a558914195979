Cooma-MCC interface specification
=================================

Cooma-MCC is an inline main-memory compression controller. It sits between the last-level caches (or any AXI4 master) and the memory controller, and keeps main memory compressed. Upstream it behaves as plain memory of 64-byte lines. Downstream it keeps, for every 4 KiB page, a 64-byte metadata entry and one block of 512 B, 1 KiB, 2 KiB or 4 KiB that holds the page's lines compressed. This document gives what is visible at the ports, the registers and in the memory image, which is what a testbench needs to check the controller. The controller runs on one clock (``clk``, 533 MHz) with one synchronous active-low reset (``rst_n``), and has no other clock domain.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Group
     - Signals
     - Notes
   * - Clock and reset
     - ``clk``, ``rst_n``
     - ``rst_n`` is sampled on the rising edge of ``clk``
   * - Upstream AXI4 slave
     - ``s_axi_aw*``, ``s_axi_w*``, ``s_axi_b*``, ``s_axi_ar*``, ``s_axi_r*``
     - 40-bit address, 256-bit data, 32 strobes, 8-bit IDs, with ``len``, ``size``, ``burst``, ``lock``, ``cache`` and ``prot``
   * - Downstream AXI4 master
     - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - 40-bit address, 256-bit data, 6-bit IDs
   * - APB4 slave
     - ``s_apb_paddr[11:0]``, ``psel``, ``penable``, ``pwrite``, ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot``, ``prdata[31:0]``, ``pready``, ``pslverr``
     - registers
   * - Interrupt
     - ``irq``
     - level, active high

``cache`` and ``prot`` are accepted and ignored upstream. Downstream they are driven 0, as is ``lock``. Neither port has QOS, REGION or USER signals.

Memory organization
-------------------

An upstream address splits into byte [5:0], line within the page [11:6] and page [39:12]. Pages 0 to PAGE_COUNT-1 are served. Every other address is answered with DECERR.

The controller owns three kinds of downstream memory, whose addresses software sets in the registers:

- The metadata table, PAGE_COUNT entries of 64 bytes at MD_BASE + 64 x page.
- Blocks. A block of class c (0 to 3) is 512 x 2^c bytes, aligned to its own size. It is named by its block number, which is its address divided by 512.
- Four free lists, one per class, each a stack of block numbers in memory.

Nothing else is read or written downstream. Software must keep these regions apart, and must not touch them while the controller is enabled.

Metadata entry
~~~~~~~~~~~~~~

An entry is one 64-byte line. Bit *b* of the entry is bit b mod 8 of byte b div 8, so the entry reads as a 512-bit little-endian vector.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [0]
     - MAPPED
     - 0: the page has no block and every line reads as zeros. The other fields are then ignored and written as zero
   * - [2:1]
     - CLASS
     - block size 512 x 2^CLASS bytes
   * - [33:3]
     - BLOCK
     - block number
   * - [34+3i+2:34+3i]
     - STORED[i]
     - encoded size of line i in segments (0 to 4), i = 0 to 63
   * - [226+3i+2:226+3i]
     - SLOT[i]
     - segments reserved for line i in the packed area (0 to 4)
   * - [418+7k+5:418+7k]
     - INFL_LINE[k]
     - line held by inflation slot k, k = 0 to 7
   * - [418+7k+6]
     - INFL_VALID[k]
     - inflation slot k is taken
   * - [511:474]
     - reserved
     - written as zero, ignored when read

A segment is 16 bytes. Lines are stored in the encodings of the Cooma-LLC interface specification (section Compression encodings), with the same payload layout, header positions and choice order, and a payload of STORED[i] segments. With compression disabled every line is encoded RAW (4 segments), zero lines included.

Line location
~~~~~~~~~~~~~

For a mapped page with block number N and class c, line i lies at:

- N x 512 + 512 x 2^c - 64 x (k + 1), when inflation slot k is valid and holds line i;
- otherwise N x 512 + 16 x (SLOT[0] + ... + SLOT[i-1]).

A line with STORED[i] = 0 has no data in memory and reads as zeros. The packed area is the first 16 x (SLOT[0] + ... + SLOT[63]) bytes of the block. Inflation slots are taken in the order k = 0, 1, 2 and so on, from the top of the block down, and a valid slot always lies above the packed area. In class 3 every SLOT is 4, line i lies at N x 512 + 64 i, and no inflation slot is ever valid.

Write placement
~~~~~~~~~~~~~~~

Every write is performed as a write of a whole line (a partial write merges its bytes into the old line first, see Upstream transfers). The new line is compressed to a size s, and then exactly one of these cases applies, in this order:

.. list-table::
   :header-rows: 1

   * - Case
     - Condition
     - Outcome
   * - Zero write to an unmapped page
     - the page is unmapped and s = 0
     - nothing changes
   * - In place
     - the page is mapped, and line i holds an inflation slot or s <= SLOT[i]
     - the payload is written at the line's location and STORED[i] becomes s. With s = 0 nothing is written downstream
   * - Inflation
     - the page is mapped, k is the number of valid inflation slots, k < 8, and 16 x (sum of SLOT) + 64 x (k + 1) <= 512 x 2^CLASS
     - slot k is taken for line i, the payload is written there, and STORED[i] becomes s
   * - Repack
     - every other case, including the first nonzero write to an unmapped page
     - the page is repacked as below

An inflation slot is released only by a repack, so a page never shrinks except by a repack. Class 3 pages always take the in-place case.

Repack
~~~~~~

A repack gives the page a new layout in a fresh block. Let STORED' be STORED with line i set to s (all zeros but line i for an unmapped page), and P = STORED'[0] + ... + STORED'[63].

- The needed class is the smallest of 0, 1 and 2 for which 16 x P <= 512 x 2^c, or 3 when none is.
- A block is taken from the free list of the needed class, or when that list has no block, from the smallest larger class that has one. The page takes the class of the block taken.
- In classes 0 to 2 the new SLOT equals STORED'. In class 3 every SLOT is 4. No inflation slot is valid. The new entry is mapped, with the new class and block.
- Every line with STORED' > 0 is written to its location in the new block. The triggering write's B response is sent after every line has been written and the new entry is in force.
- The old block, if there was one, is pushed on the free list of its class.

The repack always uses a fresh block, also when the class does not change, so the page's old block and entry stay intact until the new ones are complete. If no list of the needed class or a larger one has a block, the write is answered with SLVERR, nothing changes, the error is logged (POOL_EMPTY, with the address of the write's line) and the POOL_EMPTY interrupt status is set. A repack that meets a downstream error on any of its reads or writes is abandoned: the new block is pushed back on its list, the page keeps its old block and entry, the triggering write gets SLVERR and the error is logged. The repack needs no software action while it runs, so it always ends.

Free lists
~~~~~~~~~~

The free list of class c is a stack of 32-bit block numbers in memory at FL_BASE[c], which must be 32-byte aligned. Entry j (0 at the bottom) is the little-endian word at FL_BASE[c] + 4 j, and the stack holds FL_COUNT[c] entries, never more than FL_CAP[c]. The controller caches up to 16 numbers of each list on chip. It moves numbers between the cache and the top of the stack in memory, at most 8 at a time, in one beat with strobes, and has at most one such transfer per list in flight. A number in the cache is not in memory, so the free blocks of class c are FL_COUNT[c] + FL_CACHED[c] in all.

A block number N on the list of class c must be a multiple of 2^c and below 2^31. Which free block a repack takes is not specified.

Software sets a list up while the controller is disabled, either by writing the numbers into the stack and then FL_COUNT, or by writing them one at a time to FL_PUSH at any time. Every push, from FL_PUSH or from a repack, follows one capacity rule: it is not taken when FL_COUNT[c] + FL_CACHED[c] is already FL_CAP[c] or more. A number written to FL_PUSH that is 2^31 or more, or not a multiple of 2^c, or that meets that rule, is refused: the APB write ends with PSLVERR and the error is logged (PUSH_REFUSED, with the written number as address). An old block that a repack pushes onto a list whose FL_COUNT[c] + FL_CACHED[c] is FL_CAP[c] or more is dropped and logged as PUSH_REFUSED with the block number as address. Pushes therefore never take a list past FL_CAP[c], and FLUSH can always move every cached number to memory. Software must give a class no more blocks in all, counting those owned by pages, than FL_CAP[c]. An FL_PUSH write holds PREADY low until the number is taken or refused, which takes at least two cycles, and longer while the list's cache is full and its transfer to memory is in flight.

A list can still move numbers to or from memory while ENABLE is 0. A spill starts when the old blocks of a repack that ends after ENABLE was cleared fill the cache, and a refill starts while a write waits for one. A transfer is in flight from its start, which can come some cycles before its AR or AW, until at most two cycles after its R or B, and STATUS.FL_BUSY is 1 while a transfer of any list is in flight. A write to FL_BASE_LO[c], FL_BASE_HI[c], FL_CAP[c] or FL_COUNT[c] that completes while a transfer of list c is in flight ends with PSLVERR and changes nothing, and is not logged. When such a write is taken, a transfer of the list that falls due in its cycle starts one cycle later, from the written values. Software that rewrites a stack in memory, or a list's set-up, therefore first clears ENABLE and then runs FLUSH, and repeats a set-up write that ends with PSLVERR. BUSY falls after every list transfer has its response, and the lists then stay still until FL_PUSH writes fill a cache.

Upstream transfers
------------------

The controller supports these transfers on the upstream port:

- INCR or WRAP bursts of 32-byte beats (``size`` 5) with ``len`` 0 or 1 that stay within one line. An INCR burst of 2 beats must start in the first half of its line, and a WRAP burst of 2 beats must start at a 32-byte boundary.
- Single-beat narrow transfers (``size`` below 5, ``len`` 0) of any burst type other than FIXED.

A WRAP burst with ``len`` 0 is performed as a single-beat transfer. Every other request is answered with SLVERR. A read gets ``len`` + 1 beats with RRESP SLVERR, RDATA zero and RLAST on the last. A write gets BRESP SLVERR after all its W beats have been accepted, and its data are discarded. Read data appear on the byte lanes given by the address. A 2-beat burst returns the two halves of its line in burst order, and a single-beat transfer returns the 32-byte half that holds its address.

A write changes exactly the bytes whose strobes are set. A write whose strobes cover all 64 bytes of its line is a full-line write. Every other write is a partial write, which the controller performs as a read of the old line, a merge and a full-line write, with the line held against every other request meanwhile. An exclusive access is performed as a normal access and answered OKAY.

While ENABLE is 0, every request is answered with SLVERR in the same way and nothing is touched. An access to a page at or above PAGE_COUNT is answered with DECERR in the same way. The checks apply the values of ENABLE and PAGE_COUNT at the request's address handshake. When more than one applies, ENABLE 0 decides first and an unsupported burst second (both SLVERR), and the page range (DECERR) last. A change of COMP_EN applies to the lines compressed after the APB write completes, so a write accepted just before it may be stored either way, and lines already stored keep their encoding.

Ordering
--------

A request takes effect at its address handshake. The order of requests is the order of their AR and AW handshakes, and an AR and an AW accepted in the same cycle are ordered read first.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Read after write, same line
     - The read returns the write's data, or the data of a later write accepted before the read
   * - Write after read, same line
     - The read returns the data from before the write
   * - Write after write, same line
     - Bytes written by both hold the later write's data
   * - Requests to different lines of one page
     - Independent. Writes to different lines are placed in an order the controller chooses, which can differ from their request order, so the page's layout (slots, inflation slots, class and block) and the counts of CNT_INFLATIONS and CNT_REPACKS can differ from those that request order would give. Every outcome follows Write placement for the order taken, and the order of responses is free
   * - Requests to a page under repack
     - Wait until the repack ends, then are performed with the new layout, in their order
   * - Two writes that both overflow one page
     - Performed one after the other, each with its own repack when it still needs one
   * - Repacks of different pages
     - One at a time. The order in which pages take blocks from a list is free
   * - Same ID, same direction
     - Responses return in request order (R bursts per ID, B per ID)
   * - Different IDs, or a read and a write
     - The order of responses is free
   * - Read beats
     - The beats of one burst are never interleaved with another burst

Responses carry the request's ID. The controller accepts up to 32 requests at once, reads and writes together. Flow control is by the READY signals only.

Downstream traffic
------------------

Every downstream burst uses 32-byte beats (``size`` 5), INCR, and 32-byte aligned addresses. Reads are accepted in any order across IDs and in order per ID. RREADY and BREADY are always 1.

.. list-table::
   :header-rows: 1

   * - Traffic
     - Bursts
   * - Line read
     - 1 to 3 beats covering the line's STORED segments
   * - Line write
     - 1 to 3 beats with strobes on exactly the line's STORED segments
   * - Metadata fill and write-back
     - 2 beats at MD_BASE + 64 x page, all strobes on writes
   * - FORMAT
     - 2 beats of zeros per page
   * - Free-list transfer
     - 1 beat, with strobes on the words written

The downstream memory is not assumed to order reads against writes. The controller never has a read and a write to the same segment in flight at once (a line read can cover the bytes of a neighbouring segment that is being written, and discards them), and it has at most one metadata write-back per page in flight.

Latency and throughput
----------------------

Latencies are counted in ``clk`` cycles from the AR handshake to the first R beat, with the metadata entry in the controller's cache, no other traffic and RREADY high.

.. list-table::
   :header-rows: 1

   * - Case
     - Limit
   * - Zero line, or any line of an unmapped page
     - at most 10 cycles
   * - Line with STORED = s (1 to 4)
     - a fixed number of cycles for each s, at most 14, plus the memory's own latency from the downstream AR handshake to the last beat the line needs

The controller takes one lookup per cycle. A stream of reads whose entries are cached, against a memory that answers every cycle, loses no downstream beat slot to the controller.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Behavior
   * - Unsupported upstream request, ENABLE 0, page at or above PAGE_COUNT
     - SLVERR, SLVERR or DECERR as under Upstream transfers, nothing touched, not logged
   * - Downstream error on a line read
     - The read gets SLVERR on every beat (a partial write gets BRESP SLVERR and is not applied). Logged as DATA_READ with the downstream address of the line's first segment
   * - Downstream error on a line write
     - BRESP SLVERR. STORED already holds the new size, so the line's contents are undefined until it is written again. Logged as DATA_WRITE with the downstream address of the line's first segment
   * - Downstream error on a metadata fill
     - Every request waiting for that entry gets SLVERR and nothing is cached. Logged as MD_FILL with the entry's address
   * - Downstream error on a metadata write-back or a FORMAT write
     - The entry's changes are lost, so memory keeps the older entry. That entry can name a block that a repack has since freed and another page may take, so software must treat the page as lost and rewrite its entry before it is used again. Logged as MD_WRITEBACK with the entry's address
   * - Downstream error in a repack
     - The repack is abandoned as under Repack. Logged as REPACK_READ or REPACK_WRITE with the failing downstream address
   * - No block for a repack
     - SLVERR, logged as POOL_EMPTY with the address of the write's line
   * - Downstream error on a free-list transfer
     - The numbers of that transfer are lost to the list. Logged as FREE_LIST with the downstream address
   * - APB access to an unmapped address, or a write refused under Access rules
     - PSLVERR

Nothing hangs on an error. Every logged error raises the ERROR interrupt status bit.

Registers
---------

The register block is an APB4 slave with a 12-bit address and 32-bit registers at word-aligned offsets. PREADY is low during reset. A transfer completes in its first access cycle, except an FL_PUSH write, which waits for the allocator as described under Free lists. Bits not named read as zero.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x434F4D43
     - [31:0] identification value, ASCII "COMC"
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - [31:16] MAJOR, [15:0] MINOR
   * - 0x008
     - CTRL
     - RW
     - 0x0
     - [0] ENABLE, [1] COMP_EN
   * - 0x00C
     - CMD
     - WO
     - 0x0
     - [0] FORMAT, [1] FLUSH: write 1 to start
   * - 0x010
     - STATUS
     - RO
     - 0x0
     - [0] BUSY (a command is running), [1] REPACK (a repack is running), [2] FL_BUSY (a free-list transfer is in flight)
   * - 0x014
     - MD_BASE_LO
     - RW
     - 0x0
     - [31:6] metadata table address bits [31:6]
   * - 0x018
     - MD_BASE_HI
     - RW
     - 0x0
     - [7:0] metadata table address bits [39:32]
   * - 0x01C
     - PAGE_COUNT
     - RW
     - 0x0
     - [28:0] number of pages served
   * - 0x020
     - IRQ_STATUS
     - RW1C
     - 0x0
     - [0] ERROR, [1] POOL_EMPTY, [5:2] LOW_WATER for classes 0 to 3
   * - 0x024
     - IRQ_ENABLE
     - RW
     - 0x0
     - same fields as IRQ_STATUS
   * - 0x028
     - ERR_INFO
     - RW1C
     - 0x0
     - [3:0] CODE (1 DATA_READ, 2 DATA_WRITE, 3 MD_FILL, 4 MD_WRITEBACK, 5 REPACK_READ, 6 REPACK_WRITE, 7 POOL_EMPTY, 8 PUSH_REFUSED, 9 FREE_LIST), [8] VALID, [9] OVERFLOW (a further error while VALID). Writing 1 to VALID clears the log
   * - 0x02C
     - ERR_ADDR_LO
     - RO
     - 0x0
     - [31:0] address of the logged error, bits [31:0]
   * - 0x030
     - ERR_ADDR_HI
     - RO
     - 0x0
     - [7:0] address bits [39:32]
   * - 0x100 + 0x20 c
     - FL_BASE_LO[c]
     - RW
     - 0x0
     - [31:5] free-list base address bits [31:5]
   * - 0x104 + 0x20 c
     - FL_BASE_HI[c]
     - RW
     - 0x0
     - [7:0] base address bits [39:32]
   * - 0x108 + 0x20 c
     - FL_CAP[c]
     - RW
     - 0x0
     - [31:0] capacity of the stack in entries
   * - 0x10C + 0x20 c
     - FL_COUNT[c]
     - RW
     - 0x0
     - [31:0] entries in the stack in memory
   * - 0x110 + 0x20 c
     - FL_CACHED[c]
     - RO
     - 0x0
     - [4:0] entries in the on-chip cache
   * - 0x114 + 0x20 c
     - FL_PUSH[c]
     - WO
     - 0x0
     - [31:0] block number to free
   * - 0x118 + 0x20 c
     - FL_LOW_WATER[c]
     - RW
     - 0x0
     - [31:0] LOW_WATER is set when FL_COUNT + FL_CACHED falls below this value
   * - 0x200 + 4 c
     - CNT_MAPPED[c]
     - RO
     - 0x0
     - [31:0] pages mapped with a block of class c
   * - 0x210
     - CNT_INFLATIONS
     - RO
     - 0x0
     - [31:0] writes placed in an inflation slot
   * - 0x214
     - CNT_REPACKS
     - RO
     - 0x0
     - [31:0] repacks completed
   * - 0x218
     - CNT_MD_HITS
     - RO
     - 0x0
     - [31:0] lookups that found their entry cached
   * - 0x21C
     - CNT_MD_MISSES
     - RO
     - 0x0
     - [31:0] lookups that missed the cache and took a metadata MSHR, whether the MSHR read the entry from memory or took it back from the write-back buffer
   * - 0x220
     - CNT_POOL_EMPTY
     - RO
     - 0x0
     - [31:0] writes refused for want of a block

Access rules
~~~~~~~~~~~~

MD_BASE_LO, MD_BASE_HI, PAGE_COUNT, FL_BASE_LO, FL_BASE_HI, FL_CAP and FL_COUNT can be written only while ENABLE is 0 and BUSY is 0. FL_BASE_LO[c], FL_BASE_HI[c], FL_CAP[c] and FL_COUNT[c] also need no transfer of list c in flight in the cycle the write completes (see Free lists). A write to them at another time, and a write to CMD while BUSY is 1, ends with PSLVERR and changes nothing. An access to an offset not in the map ends with PSLVERR. A write to an RO register ends without PSLVERR and changes nothing, and WO registers read as zero.

Writes honour PSTRB per byte lane, so a lane whose strobe is low keeps its old bits. FL_PUSH has no old value and takes zeros on such a lane, and an FL_PUSH write with no strobe set pushes nothing.

Commands
~~~~~~~~

FORMAT writes every metadata entry of pages 0 to PAGE_COUNT-1 as an unmapped page, drops the cached entries, and clears CNT_MAPPED. It does not change the free lists. FLUSH writes every cached entry that differs from memory back to memory and moves every cached block number to its stack in memory, so that memory alone describes the compressed state and FL_CACHED reads 0. While a command runs, the upstream port accepts no new request, and the command starts once every request already accepted has its response. BUSY falls when the command has its last downstream response. A write with both bits set formats the table and moves every cached block number to memory, and the cached entries are dropped without being written back. A write with neither bit set starts nothing. FORMAT and FLUSH can be issued with ENABLE 0 or 1. While ENABLE is 1 the free-list caches refill as soon as FLUSH ends, so software that needs memory alone to describe the state (before a reset, for example) clears ENABLE before the FLUSH.

Counters
~~~~~~~~

The counters count from 0 after reset and wrap at 2^32. A lookup is one pass of a request through the metadata pipeline, and a replayed request passes again. A request whose entry misses therefore counts a miss and then a hit on its replay, or only the hit when it waits on the MSHR of an earlier request, and a pass that finds every MSHR busy counts in neither. A partial write makes two lookups, one for the old line and one for the write. CNT_MAPPED counts pages mapped since reset or the last FORMAT, so it gives the memory in use only when the controller was reset on a formatted table. A repack that changes a page's class counts the page out of the old class and into the new one.

Interrupt and error log
~~~~~~~~~~~~~~~~~~~~~~~

``irq`` is high while any bit of IRQ_STATUS is set whose IRQ_ENABLE bit is set. ERROR is set whenever an error is logged. POOL_EMPTY is set when a write is refused for want of a block. LOW_WATER[c] is set in every cycle in which FL_COUNT[c] + FL_CACHED[c] is below FL_LOW_WATER[c]. The error log keeps the first error after it was cleared, and a later error only sets OVERFLOW.

Reset
-----

The controller has one reset domain. Reset clears all control state and every register, drops every outstanding transaction on both AXI ports, and loses the cached metadata entries and cached block numbers. AXI requires both sides of each port to be reset together. Software therefore runs FLUSH before a reset and sets the free lists and counts up again after it, as memory then describes. ARREADY and AWREADY are low during reset and for at most 256 cycles after it, and PREADY is low during reset. WREADY is low during reset and afterwards rises only while an accepted AW still expects W beats, so W beats are taken from the cycle after their AW handshake. After reset ENABLE is 0, so requests are answered with SLVERR until software enables the controller.
