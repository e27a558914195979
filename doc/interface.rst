Cooma-LLC interface specification
=================================

Cooma-LLC is a 1 MiB write-back, write-allocate last-level cache slice that stores lines compressed. Both AXI ports see uncompressed 64-byte lines. This document gives what is visible at the ports and registers, which is what a testbench needs to check the slice. The slice runs on one clock (``clk``, 533 MHz) with one synchronous active-low reset (``rst_n``), and has no other clock domain.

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
     - 40-bit address, 256-bit data, 5-bit IDs
   * - APB4 slave
     - ``s_apb_paddr[11:0]``, ``psel``, ``penable``, ``pwrite``, ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot``, ``prdata[31:0]``, ``pready``, ``pslverr``
     - registers
   * - Interrupt
     - ``irq``
     - level, active high

``cache`` and ``prot`` are accepted and ignored upstream. Downstream they are driven 0, as is ``lock``. Neither port has QOS, REGION or USER signals.

Organization
------------

Every address is cacheable, and main memory behind the downstream port holds uncompressed data. An address splits into these fields.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [5:0]
     - byte within the 64-byte line
   * - [7:6]
     - line within its super-block of 4 aligned lines
   * - [17:8]
     - set (1,024 sets)
   * - [39:18]
     - tag (22 bits)

Each set has 8 super-block tags and a data region of 64 segments of 16 bytes, so a set tracks up to 32 lines in the storage of 16 raw lines. A line takes 0 to 4 segments depending on its encoding, and its segments form one contiguous run that never wraps. Replacement works on super-blocks with RRIP (2-bit re-reference values). A new super-block takes the lowest way that holds no valid line and is inserted with value 2, and a hit or a line fill sets 0. A victim is chosen only when every way holds a valid line, and it is the first way with value 3 after all ways are aged by the amount needed. A line can be filled into a resident super-block without evicting its tag. A line is placed in the lowest free run of its size (first fit). A line that grows may take a run that overlaps its own old run, which counts as free. A write that does not grow its line keeps its start and frees the segments past its new size. When a line needs more segments than any free run offers and the set's free segments suffice, the set is compacted in place, which slides its live runs down and takes the line's run above them. When the free segments do not suffice, or compaction is disabled, other lines of the set are evicted first, whole super-blocks last. Evicted dirty lines are written back uncompressed. The data array holds row r (0 to 15, four segments each) of set s in sub-array (s + r) mod 64 of each bank, so two sets share sub-arrays when their indices differ by less than 16 modulo 64. This matters only for the timing of compaction.

Upstream transfers
------------------

The slice supports these transfers on the upstream port:

- INCR or WRAP bursts of 32-byte beats (``size`` 5) with ``len`` 0 or 1 that stay within one line. An INCR burst of 2 beats must start in the first half of its line, and a WRAP burst of 2 beats must start at a 32-byte boundary.
- Single-beat narrow transfers (``size`` below 5, ``len`` 0) of any burst type other than FIXED.

A WRAP burst with ``len`` 0, which AXI does not define, is performed as a single-beat transfer.

Every other request (FIXED bursts, the reserved burst type, longer bursts, bursts that cross a line, or ``size`` 5 bursts that are not aligned as above) is answered with SLVERR. A read gets ``len`` + 1 beats with RRESP SLVERR, RDATA zero and RLAST on the last. A write gets BRESP SLVERR after all its W beats have been accepted, and its data are discarded. Such a request never touches the cache or the downstream port.

Read data appear on the byte lanes given by the address, as AXI defines. A 2-beat burst returns the two halves of its line in burst order, so a WRAP burst that starts in the upper half returns the upper half first. A single-beat transfer returns the 32-byte half of the line that holds its address, on the full bus.

A write changes exactly the bytes whose strobes are set. A partial write that misses gets its B response after its fill has returned and the merged line is stored. A write whose strobes cover all 64 bytes of its line is a full-line write. Every other write is a partial write, which the slice merges into the line. An exclusive access (``lock`` 1) is performed as a normal access and answered OKAY, which AXI defines as an exclusive failure, so the slice never reports EXOKAY.

BRESP and RRESP are OKAY for supported transfers, except where a fill fails (see Errors).

Ordering
--------

A request takes effect at its address handshake. The order of requests is the order of their AR and AW handshakes, and an AR and an AW accepted in the same cycle are ordered read first. A write takes effect at its AW handshake even though its data arrive later.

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
   * - Request after a write of its line whose B has not been taken
     - Waits until the write is stored, never for the B handshake, so it goes on while BREADY is low or the B waits behind an older write of its ID
   * - Requests to different lines
     - Independent. The order of their responses is free
   * - Same ID, same direction
     - Responses return in request order (R bursts per ID, B per ID)
   * - Different IDs, or a read and a write
     - The order of responses is free
   * - Read beats
     - The beats of one burst are never interleaved with another burst
   * - Read hitting a line whose fill is outstanding
     - Answered with the fill's data, and the fill is requested downstream once
   * - Write to a line whose fill is outstanding
     - Waits until the filled line is stored, then applies
   * - Requests to the same set
     - No ordering beyond the line rules above. They compete for tags and segments, which only changes which lines stay cached
   * - Reads behind a miss
     - A hit to any line is never held behind an older miss of another ID. A hit behind an older miss of the same ID gives its first R beat at most its class's hit latency limit (10 or 12 cycles) after the miss's last beat

Responses carry the request's ID. Flow control is by the READY signals only. The slice accepts up to 64 requests at once (reads and writes together):

- Write data wait in a W buffer of 16 lines, from a write's first W beat until the write is stored or, for a partial write that misses, until its miss takes them. AWREADY waits only for room for the request, never for a free line, and WREADY stays low while every line is taken and the next beat starts a new write.
- The AR and the AW are accepted in the order in which they were offered, which matters only while requests wait for room. A request is never accepted before a request of the other channel whose VALID rose in an earlier cycle and that still waits. Of an AR and an AW whose VALID rose in the same cycle, the AR counts as offered first.

Downstream traffic
------------------

The slice reads a whole line from memory on a miss (a fill) and writes a whole line back when a dirty line leaves the cache (a write-back). A full-line write that misses takes its line without a fill.

.. list-table::
   :header-rows: 1

   * - Transfer
     - Form
   * - Fill
     - AR with ``len`` 1, ``size`` 5, INCR, line-aligned address, ARID 0 to 31
   * - Write-back
     - AW with ``len`` 1, ``size`` 5, INCR, line-aligned address, AWID 0 to 15, two W beats with all strobes set, lower half first

ARID values are unique among outstanding fills, and AWID values among outstanding write-backs. RREADY and BREADY are always high. The slice never issues a fill of a line while a write-back of that line has not received its B response, and never issues a second write-back of a line before the first one's B, so memory always returns the newest data. At most 12 fills and 16 write-backs are outstanding downstream at once. Each fill holds a write-back reservation for the victim it may evict, which limits fills to 12, while up to 32 misses wait inside the slice.

The other 4 write-back entries form an eviction pool, which fill reservations never take. Pool entries are used by a write or a fill that evicts a super-block with dirty lines (a fill pays for the first of them with its reservation), by the compaction engine's evictions, by a clean or flush, and by a write that misses with allocation disabled. A partial write that missed pays for that write-back with its fill reservation instead. An operation takes pool entries only when the pool holds its whole need. An operation that is refused for lack of pool entries waits in a rotation of 98 places, one each for the engine, the maintenance port, every MSHR and every request table entry. While any operation waits, only the one whose turn it is takes pool entries, and the turn passes in rotation order. The bounds that tests check are these:

- From the cycle after an operation's replay for the pool is resolved to its source, at most 97 other operations take pool entries before it does.
- From the same cycle, it takes its pool entries before 6,732 cycles pass in which all 4 pool entries are free. In the other cycles of its wait the pool waits for the B responses of write-backs granted earlier, which memory decides.

The turn passes to the next waiter after 64 cycles with the pool full, even if its operation has not taken its entries, for example while its set is compacted again and again. That operation keeps its place in the rotation, and both bounds above start again for it.

A fill reservation needs 5 free entries beyond the reservations held and the pool entries already granted, so that the pool keeps its 4. While a fill is refused for that reason and fewer than 12 reservations are held, the pool is closed to new grants, and the entries freed by B responses go to the reservation. After every reservation the pool may make one grant before it closes again. The bound that tests check is this one:

- From the cycle after a fill is refused its reservation with fewer than 12 held, at most one operation takes pool entries before a reservation is granted.

An operation stays in the rotation while it is refused for the pool, and the one whose turn it is also stays, and keeps its turn within the 64 cycles above, while it is refused by the compaction lock of its set. Refused for any other reason (a set reservation, a busy engine, a busy MSHR), it leaves the rotation and joins again at its own place if it is later refused for the pool. An operation that finds no run and goes to the compaction engine is never refused for the pool. A reset empties the rotation.

Latency and throughput
----------------------

These limits are measured by the tests. A hit's latency is counted from the cycle of the AR handshake (cycle 0) to the cycle in which the first R beat is valid, with the slice otherwise idle and RREADY high.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Limit
   * - Read hit latency, raw line (4 segments)
     - at most 10 cycles, identical on every raw hit
   * - Read hit latency, compressed line (0 to 3 segments)
     - at most 12 cycles, identical on every compressed hit
   * - Request acceptance with hits
     - one request per cycle, reads and full-line writes mixed, for hits of one latency class to lines with no older write in flight. R beats leave in request order, so a compressed hit behind a raw one leaves up to two R cycles empty, and a request behind an older write of its line waits in the request table
   * - Read hit bandwidth
     - one 64-byte line every two cycles
   * - Compaction, own set
     - requests to the set wait at most 48 cycles, counted from each request's address handshake, against the same stream without the compaction
   * - Compaction, other sets
     - at most 2 cycles added to a hit
   * - Capacity under the generated mix
     - at least 1.7 times the 16,384 lines of an uncompressed cache of the same data size

The two compaction limits apply to every traffic pattern, including hits at full rate to sets that share sub-arrays with the compacting set. One set is compacted or evicted for space at a time. A write or fill that needs this while another set is being handled waits its turn, and the waiting kinds of request (partial-write merges, fills, maintenance commands and full-line writes) are served in rotation. Such a request therefore waits for at most the set in progress and one set for each other kind. A turn that is not taken within 32 cycles passes to the next kind, which keeps the slice live but can cost a request one more round. Requests of one kind are served in the order that kind keeps.

The capacity mix is built from 4 KiB pages in equal shares of three kinds:

- zero pages, every byte zero;
- small-integer pages, 4-byte signed integers drawn uniformly from -100 to 100;
- pointer pages, 8-byte values equal to a page base plus 8 times an integer drawn uniformly from 0 to 15, where the page base is a multiple of 4,096 below 2^47.

With compression disabled every line takes 4 segments, which makes the slice an uncompressed cache of the same data size.

Compression encodings
---------------------

A line is 64 bytes. Byte *j* of a line is the byte at offset *j* from the line address, and as a 512-bit vector it occupies bits [8j+7:8j]. A line is stored as a payload of *size* segments of 16 bytes, and payload bit *p* lies in segment p div 128. Payload bits beyond the encoding's last field are zero, up to the end of the last segment.

For a base-delta encoding BkDd the line is read as n = 64/k elements of k bytes, little-endian, so element *i* is bytes [k*i, k*i+k-1]. The base B is element 0. Each element is coded in d bytes:

- as an immediate (mask bit 0) when the element, read as a signed k-byte number, lies in [-2^(8d-1), 2^(8d-1)-1]; the code is the element's low 8d bits;
- otherwise as a delta from the base (mask bit 1) when the element minus B, taken modulo 2^(8k) and read as a signed k-byte number, lies in the same range; the code is the low 8d bits of that difference;
- otherwise the encoding does not apply to the line.

An element that fits as an immediate is always coded as an immediate, so every line has exactly one payload for each encoding that applies.

.. list-table:: Encodings
   :header-rows: 1

   * - Encoding
     - Applies when
     - Size (segments)
     - Header
     - Payload layout
   * - ZERO
     - every byte is zero
     - 0
     - none
     - none
   * - REP8
     - all eight 8-byte elements are equal
     - 1
     - none
     - [63:0] the element
   * - B8D1
     - n = 8, d = 1
     - 2
     - 0
     - see below
   * - B8D2
     - n = 8, d = 2
     - 2
     - 1
     - see below
   * - B4D1
     - n = 16, d = 1
     - 2
     - 2
     - see below
   * - B8D4
     - n = 8, d = 4
     - 3
     - 3
     - see below
   * - B4D2
     - n = 16, d = 2
     - 3
     - 4
     - see below
   * - B2D1
     - n = 32, d = 1
     - 3
     - 5
     - see below
   * - RAW
     - always
     - 4
     - none
     - [511:0] the line

A base-delta payload holds, from bit 0 upward:

- [2:0] the header;
- [3+n-1:3] the mask, bit 3+i for element i;
- [3+n+8k-1:3+n] the base B;
- [3+n+8k+8d*(i+1)-1:3+n+8k+8d*i] the code of element i.

.. list-table:: Field positions
   :header-rows: 1

   * - Encoding
     - Mask
     - Base
     - Codes
     - Last used bit
   * - B8D1
     - [10:3]
     - [74:11]
     - [138:75]
     - 138
   * - B8D2
     - [10:3]
     - [74:11]
     - [202:75]
     - 202
   * - B4D1
     - [18:3]
     - [50:19]
     - [178:51]
     - 178
   * - B8D4
     - [10:3]
     - [74:11]
     - [330:75]
     - 330
   * - B4D2
     - [18:3]
     - [50:19]
     - [306:51]
     - 306
   * - B2D1
     - [34:3]
     - [50:35]
     - [306:51]
     - 306

The compressor picks the first encoding in the order ZERO, REP8, B8D1, B8D2, B4D1, B8D4, B4D2, B2D1, RAW that applies to the line. The order is sorted by size, so this is the smallest encoding, and ties between encodings of one size go to the earlier one in the list. With compression disabled every line is stored RAW, zero lines included.

Decoding takes the size from the line entry. Size 0 gives a zero line, size 1 repeats payload bits [63:0] eight times and size 4 is the payload itself. For sizes 2 and 3 the header names the encoding, and element i is its sign-extended code when mask bit i is 0, or B plus the sign-extended code, modulo 2^(8k), when mask bit i is 1.

A line whose size is 4 belongs to the raw latency class, and every other line, zero lines included, to the compressed class.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Behavior
   * - Unsupported upstream request
     - SLVERR as described under Upstream transfers, cache untouched
   * - Fill answered with SLVERR or DECERR
     - A fill fails when any of its beats carries SLVERR or DECERR. Every read waiting for the line gets the first such response on all its beats, with RDATA undefined, a partial write waiting for it gets BRESP SLVERR and is not applied, nothing is stored, and the error is logged when the fill's last beat arrives. A full-line write waiting for the line is then performed and answered OKAY
   * - Write-back answered with SLVERR or DECERR
     - The line's data are lost, so a later read returns memory's older data. The error is logged with the line address and raises the interrupt if enabled
   * - APB access to an unmapped address
     - PSLVERR

Registers
---------

The register block is an APB4 slave with a 12-bit address and 32-bit registers at word-aligned offsets. It holds the enables, the clean and flush command, the error log, the interrupt and the occupancy and compaction counters. Every transfer completes in its first access cycle, because PREADY is low only while reset is asserted and is high from the first rising edge of ``clk`` at which ``rst_n`` is sampled high. A transfer whose setup phase falls in the first cycle after reset is handled normally. PRDATA and PSLVERR are decided in the cycle before the last access cycle, which is the setup phase once PREADY is high. A read therefore returns the register values of that cycle, and a write to MAINT_CMD fails when BUSY was set in it.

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
     - 0x434F4F31
     - [31:0] identification value, ASCII "COO1"
   * - 0x004
     - VERSION
     - RO
     - 0x00010000
     - [31:16] MAJOR, [15:0] MINOR
   * - 0x010
     - CTRL
     - RW
     - 0x00000007
     - [0] ALLOC_EN, [1] COMP_EN, [2] COMPACT_EN
   * - 0x020
     - MAINT_CMD
     - WO
     - 0x00000000
     - [9:0] SET, [18:16] WAY, [24] FLUSH (1 flush, 0 clean)
   * - 0x024
     - MAINT_STATUS
     - RO
     - 0x00000000
     - [0] BUSY
   * - 0x030
     - IRQ_STATUS
     - RW1C
     - 0x00000000
     - [0] FILL_ERR, [1] WB_ERR
   * - 0x034
     - IRQ_ENABLE
     - RW
     - 0x00000000
     - [0] FILL_ERR, [1] WB_ERR
   * - 0x040
     - ERR_INFO
     - RO, RW1C on bit 0
     - 0x00000000
     - [0] VALID, [1] TYPE (0 fill, 1 write-back), [15:8] COUNT
   * - 0x044
     - ERR_ADDR_LO
     - RO
     - 0x00000000
     - [31:0] byte address bits [31:0] of the logged error
   * - 0x048
     - ERR_ADDR_HI
     - RO
     - 0x00000000
     - [7:0] byte address bits [39:32] of the logged error
   * - 0x050
     - CNT_LINES
     - RO
     - 0x00000000
     - [15:0] valid lines stored, 0 to 32,768
   * - 0x054
     - CNT_SEGS
     - RO
     - 0x00000000
     - [16:0] segments in use, 0 to 65,536
   * - 0x058
     - CNT_COMPACTIONS
     - WC
     - 0x00000000
     - [31:0] compactions finished
   * - 0x05C
     - CNT_COMPACT_STALL
     - WC
     - 0x00000000
     - [31:0] cycles in which a request to a locked set is replayed or waits

Bits not named in the table read as zero and ignore writes. MAINT_CMD reads as zero.

Access rules
~~~~~~~~~~~~

Writes honour PSTRB, so a byte lane whose strobe is low keeps its old bits, and a write-1-to-clear bit is cleared only when its lane is strobed. PPROT is ignored. These accesses answer PSLVERR and have no effect, and a read among them returns zero:

- any access to an offset that is not in the table, including offsets that are not word aligned;
- a write to a register that is RO;
- a write to MAINT_CMD while MAINT_STATUS.BUSY is 1.

CNT_COMPACTIONS and CNT_COMPACT_STALL are write-to-clear (WC). A write with at least one strobe set clears the whole counter to zero, whatever the data, and a write with no strobe set changes nothing.

A written value takes effect from the cycle after the write's access phase, for the enables and the counters alike. When an event arrives in the same cycle as a write that clears the register it feeds, the clear is applied first and the event is kept. The counter then reads 1, the IRQ_STATUS bit stays set, and the error log holds the new event.

Enables
~~~~~~~

The enables can be changed while traffic runs. Lines already stored stay valid and are read as usual.

- With ALLOC_EN at 0, hits are still served. A miss is served from the fill buffer and its line is not stored, so a written line goes back to memory as a write-back. Reads of an absent line share its fill as they do with ALLOC_EN at 1. With the slice otherwise idle, a read of the line whose AR handshake comes at most 16 cycles after the fill's last beat, or after the AR handshake of the last read that shared the fill, shares it too. No read whose AR handshake comes 255 or more cycles after the fill's last beat shares it. A write to the line waits until the slice lets the line go, and a read that comes later starts a new fill.
- With COMP_EN at 0, every new line is stored raw (4 segments). Lines stored compressed before the change keep their encoding.
- With COMPACT_EN at 0, the compaction engine evicts further lines until a run fits instead of compacting the set.

Clean and flush
~~~~~~~~~~~~~~~

A write to MAINT_CMD starts a command on one super-block, named by its set and way. A clean (FLUSH 0) writes back the dirty lines of the super-block and leaves them valid and clean. A flush (FLUSH 1) writes back the dirty lines and then invalidates the super-block. The fields follow PSTRB, and a lane that is not written keeps the value of the previous command.

A command acts on the super-block as it is when the command reaches the tag pipeline, so a write whose B response software has not yet received can land in the set after the command. BUSY is set by the write and stays set until the command is finished, which is when every write-back of its set that was allocated before or by the command has received its B response. The slice retries a command that meets a locked set or a full eviction pool by itself, so software only waits for BUSY to clear. Only one command is held at a time.

Interrupt and error log
~~~~~~~~~~~~~~~~~~~~~~~

A fill or a write-back answered with SLVERR or DECERR sets FILL_ERR or WB_ERR in IRQ_STATUS. ``irq`` is a registered level equal to the OR of IRQ_STATUS AND IRQ_ENABLE in the previous cycle. The status bit is set three cycles after the handshake of the fill's last R beat or of the failing B response, so ``irq`` is asserted four cycles after it. ``irq`` falls two cycles after the write that clears the last enabled bit.

The error log holds the first error since it was last cleared. VALID is set by that error, TYPE and ERR_ADDR give its kind and byte address (the line address shifted left by 6), and COUNT counts every error since the clear and saturates at 255. When a fill error and a write-back error arrive in the same cycle, the fill error is logged first and both are counted. A write with bit 0 set (lane 0 strobed) to ERR_INFO clears VALID, TYPE, COUNT and the address, and other bits of that write are ignored. Clearing the log does not clear IRQ_STATUS.

Counters
~~~~~~~~

CNT_LINES and CNT_SEGS give the live occupancy of the whole slice, summed over every set. They are updated from every tag write, so once the slice is idle they equal the valid lines and the used segments of all sets. They cannot be cleared. CNT_COMPACTIONS counts compactions that have finished, and CNT_COMPACT_STALL counts the cycles in which a set is locked for compaction while at least one accepted request to that set, other than the one being placed, waits or is replayed. A request counts from its address handshake. Both are 32 bits wide and wrap to zero.

Reset and initialization
------------------------

A reset clears all state of the slice. It drops every outstanding transaction on both AXI ports, every cached line and all dirty data, so the AXI agents on both ports must be reset with the slice, as AXI requires. ARREADY, AWREADY and WREADY are low during reset and while the slice writes every set empty, one set per cycle. They rise in the 1,025th cycle after the first cycle with ``rst_n`` high. PREADY is low during reset. The slice never relies on the contents of its memories at reset, and a request in the first cycle in which the READY signals are high is handled normally.

