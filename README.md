# Cooma-LLC and Cooma-MCC

This repository holds two blocks for the cache hierarchy of a many-core research chip, each usable without the other: Cooma-LLC, a compressed last-level cache slice, and Cooma-MCC, an inline main-memory compression controller. Both are written in SystemVerilog for one clock of 533 MHz on ASAP7, and they share the line compressor and decompressor, the RAM wrappers, the constraints and the build. The tools behind each make target are named in `tools/README.rst`.

## Cooma-LLC

Cooma-LLC is a 1 MiB compressed last-level cache slice in SystemVerilog for a many-core research chip. It has 1,024 sets of 64-byte lines. Each set has 8 super-block tags covering 4 lines each and a data region of 64 segments of 16 bytes, so a set tracks up to 32 lines in the storage of 16. Lines are stored in runs of 0 to 4 segments, and a set is compacted in place when its free segments suffice but no run fits. The slice faces the L2 crossbar with an AXI4 slave port and the memory controller with an AXI4 master port, both 256 bits wide, and has an APB register port.

Release 1.0. The VERSION register reads major 1, minor 0 (0x00010000). Since the release the compaction engine, the engine and eviction pool turns, the release of a compacting set's held requests and the number of R slots have changed, and the layout is made unit by unit. The VERSION register is unchanged.

### Block diagram


```text
                    AXI4 slave, 256 bits (L2 crossbar)
                                     |
   +---------------+      +----------v----------+
   | compressor    |<-----| front end           |    R data
   | 2 stages      |----->| request table (64), |<-------------------------------+
   +---------------+      | W buffer (16),      |                                |
       ^      |      +--->| merge, R and B      |                                |
       |      |      |    +---------------------+                                |
 fills |      |      |          |           ^ results                            |
       |      v      |          v ops       |                                    |
   +---------------+ |    +---------------------+            +-----------------+ |
   | MSHRs (32)    |-+    | tag pipeline        | foreground | data controller | |
 +-| fill buffers  |<---->| T0 to T4, tags,     |----------->| 4 banks x 64    | |
 ^ |               |   +--| RRIP, first fit     |       +--->| sub-arrays      | |
 | +---------------+   |  +---------------------+       |    +-----------------+ |
 |        ^            |        |           ^           |             |          |
 |        v            |        v           |           |             v          |
 | +---------------+   |  +---------------------+       |    +-----------------+ |
 | | write-back    |<--+  | compaction engine   |-------+    | decompressor    | |
 | | buffer (16),  |      | set lock, evictions | background | 2 stages,       |-+
 | | eviction pool |<+    +---------------------+            | raw bypass      |
 | +---------------+ |                                       +-----------------+
 |        ^          |                                                |
 |        |          +------------------------------------------------+
 v        v                             victim lines
+-------------------------+                                  +-----------------+
| AXI master              |                                  | registers       |
+-------------------------+                                  | enables, clean, |
             |                                               | flush, error    |
             v                                               | log, counters   |
    AXI4 master, 256 bits (memory)                           +-----------------+
                                                                 ^        |
                                                                 |        v
                                                                APB      irq
```

Every operation that reads or changes a set passes through the tag pipeline in order, one per cycle. Write data are compressed before their commit enters the pipeline, and a filled line is compressed from its MSHR fill buffer before its INSTALL does. One compressor serves both. The pipeline drives the foreground port of the data controller and the compaction engine drives the background port. Read data and victim lines leave the data array through the decompressor. The register block sends clean and flush commands into the tag pipeline and receives the error and counter events of the units.

### Features


- Super-block tags with per-line valid, dirty, start and size, RRIP replacement over super-blocks, and line fills into a resident super-block.
- Compression with ZERO, REP8 and six base-delta-immediate encodings in two fixed stages, a two-stage decompressor with a bypass for raw lines, and a fixed hit latency per class.
- First-fit placement of variable runs, eviction for space under a set reservation, and in-place compaction under a set lock.
- 32 MSHRs with merging, a 16-entry write-back buffer with fill reservations and an eviction pool granted in rotation, and a downstream AXI4 master.
- Same-ID ordering, same-line hazards, partial-write merging, SLVERR for unsupported bursts, and fill and write-back error handling.
- Registers for the enables, clean and flush by set and way, an error log with an interrupt, and occupancy and compaction counters.
- One clock and one synchronous active-low reset, after which the slice empties every set before it accepts requests.
- Checker modules with concurrent assertions on the handshakes, queues and set invariants of every unit, bound in simulation.

### Using the block


The top level is `coo_llc` in `rtl/top/coo_llc.sv`, with flat ports. `doc/interface.rst` is the specification of everything visible at the ports and registers, and the table below only summarizes the ports.

| Group | Signals | Use |
|---|---|---|
| Clock and reset | `clk`, `rst_n` | 533 MHz, reset synchronous and active low |
| Upstream AXI4 slave | `s_axi_aw*`, `s_axi_w*`, `s_axi_b*`, `s_axi_ar*`, `s_axi_r*` | requests from the L2 crossbar, 256-bit data, 8-bit IDs |
| Downstream AXI4 master | `m_axi_aw*`, `m_axi_w*`, `m_axi_b*`, `m_axi_ar*`, `m_axi_r*` | line fills and write-backs to memory, 256-bit data, 5-bit IDs |
| APB4 slave | `s_apb_*` | register access, 12-bit address |
| Interrupt | `irq` | error interrupt, level, active high |

The files an integrator needs are listed below.

- `rtl/coo_llc.f` lists the product sources in compile order.
- Every RAM sits behind a wrapper in `rtl/ram`, which maps arrays over 4,096 bits to the ASAP7 `fakeram_256x128`, `fakeregfile_128x64` and `fakeregfile_32x46` macros. `rtl/ram/models.f` adds simulation models of those macros and is not part of the netlist.
- `rtl/coo_llc_chk.f` lists the checker modules, which are bound for simulation only.
- `include/coo_llc_regs.h` gives the register offsets and field masks for software. `make lint` checks it against the register map of `doc/interface.rst`.
- `syn/constraints.sdc` holds the clock and the port budgets that synthesis and layout use.

The shipped slice has 1,024 sets. The define `COO_SET_W` sets the width of the set index (9 gives 512 sets) and is used only for the layout of the tag pipeline, the netlist test and the suite `top_bounds_512` at reduced size.

### Measured results


| Quantity | Limit | Measured | Target that measured it |
|---|---|---|---|
| Read hit latency, raw line | at most 10 cycles, identical | 9 cycles on every raw hit | `make test-top_perf` |
| Read hit latency, compressed line | at most 12 cycles, identical | 11 cycles on every compressed hit | `make test-top_perf` |
| Request acceptance with hits | one per cycle | 1.000 per cycle, one ID and many, and for single-beat hits of compressed lines | `make test-top_perf` |
| Read hit bandwidth | one line every two cycles | 1.000 line per two cycles | `make test-top_perf` |
| Compaction, wait in its own set | at most 48 cycles | 17 cycles for the set's own requests during a compaction, 1 for reads of the set under hits at full rate on its sub-arrays, 31 and 34 for the 52 requests that one lock wakes in a fixed and a drawn mix, 23 for 11 writes and 41 reads offered on AW and AR in the same cycles (at 1,024 and at 512 sets), 35 at 512 sets for a listed stream of 22 writes and 30 reads whose writes outnumber the W buffer during the lock, 42 with four growing partial writes among the woken requests, 35 for a write held with requests of the set in flight at the hand-off and hits at full rate on its sub-arrays, and 38 over 159 drawn stream shapes (beyond the same stream without compaction). Missed with 67 cycles at 512 sets for a listed stream of 6 writes and 46 reads whose writes form chains on two lines, with 50 cycles when the kinds, lines and IDs of the AW and AR stream are drawn (both known issues), with 49 and 51 cycles in 2 of the 496 shapes of the longer search, and the sum of parts exceeds the limit for some mixes of woken requests | `make test-top_compaction`, `make test-top_bounds`, `make test-top_bounds_512`, `make test-top_review`, `make test-top_own_set`, `make search-own-set` |
| Compaction, added to hits in other sets | at most 2 cycles | 0 cycles with hits every cycle sweeping the set's sub-arrays or holding one shared sub-array, on a packed set and on a set with holes of 2, and 2 cycles when requests to the compacting set are in flight at the hand-off as well. The sum of parts exceeds the limit for some patterns (a known issue) | `make test-top_compaction`, `make test-top_bounds` |
| Eviction pool wait | at most 97 other grants, and at most 6,732 cycles with the pool full | within both in every test, the bound checker asserting them on every waiter; 110 cycles with the pool full for writes waiting while the turn holder's set compacts again and again | `make test-top_pool` |
| Valid lines under the generated mix | at least 27,853 (1.7 x 16,384) | 32,765 (2.0 x), against 16,384 with compression disabled | `make test-top_capacity` |
| Setup slack at 533 MHz, slow corner, full size | at least 0 | +28.9 ps in the report, at high effort, with the port clock of the unit layouts, in plain `make synth` on 8 threads (+71.3 ps on 4 threads on the same RTL) | `make synth` |
| Cells, full size | none | 527,154 with 256 + 80 + 84 macros, 72,849 registers | `make synth` |
| Unit layouts: every net routed, no DRC violation, no negative setup or hold slack at 533 MHz at WC and BC, reset paths included | every unit | all 10 units meet every check on the current RTL with the reset timed: the register block, decompressor, compressor, AXI master, write-back buffer, MSHR file, front end (+6.0 ps hold at BC), compaction engine (+12.5 ps setup at WC, +6.8 ps hold at BC), tag pipeline (at 512 sets, with via blockages at its macro pin edges and its macros 0.096 um apart) and data controller (at full size as one layout, +24.5 ps setup at WC, +17.9 ps hold at BC), all in one run of plain `make pnr` | `make pnr` (`make pnr-unit-<unit>`) |
| Routed netlist of each unit against its RTL | proved equal | proved equal on the current RTL for every unit, in the same run | `make pnr` (`make pnr-eq-<unit>`) |
| Synthesized netlist at 512 sets from X, one top-level test | passes, every control output known after reset | passes, with 9 and 11 cycle hits, on the netlist of 525,855 cells synthesized with the port clock, every checked output of both AXI ports and the APB port known on every edge where it is checked from the second edge of reset on (2,014 edges) | `make pnr` (`make pnr-synth`, `make test-gl_smoke`) |
| Line and branch coverage of the slice | at least 90% | 98.3% lines, 97.1% branches, every cover point hit | `make coverage` |
| Planted faults in the slice (39 rows) | every one killed, proved equivalent or waived, at most two waived | 34 killed, 3 proved equivalent, 2 waived | `make mutants` |

The netlist test ran in the same plain `make pnr` as the unit layouts, after `make venv`. The coverage and planted-fault rows come from a run of `.ci/run` on the current RTL.

### Known issues


| Item | Reason |
|---|---|
| Hold of register-driven outputs at BC | The port budgets run on a virtual clock with 370 ps of latency, which stands for the neighbouring unit's tree and is the same at both corners. At BC the trees reach their registers in about half that time, so register-driven outputs need added delay. Hold is repaired to a margin of 60 ps in the tag pipeline and the controller's metadata pipeline, 50 ps in the front end, 40 ps in the MSHR file, the compaction engine and the other controller units and 20 ps elsewhere. Every unit that routes meets hold, the tightest with +6.0 ps at BC (front end) |
| Supply vias skipped at macro edges | Where an M5 strap of the power grid covers only the ends of a macro's M4 supply stripes, the grid leaves out the M4 to M5 via. The plain `make pnr` run skipped 1,001 such vias in the data controller, 308 in the tag pipeline, 132 in the controller's metadata pipeline and 22 in the MSHR file. The other straps over those macros still connect the stripes, and both DRC checks are clean, but no step of the flow analyses the supply network, so the effect on IR drop is not measured. Placing the macros on the 2.16 um pitch of the straps would remove the gaps; this was not tried |
| Compaction limits under a full-rate hit stream | Hits offered at one per cycle lose every pipeline slot that the compaction takes. The lock takes none, and reads of the set keep theirs until shortly before the CCOMMIT, so the stream loses the CCOMMIT's slot and the write pass's forced row (2 cycles). By the sum of parts in doc/microarchitecture.rst (Hits in other sets), a stall that moves the CCOMMIT's T4 off the read pass's last rows forces one of them as well (3 cycles), a request to the set behind a handed-off operation that evicts waits 2 cycles in T1, and a request of the set held or replayed while the stream has none waiting costs a slot when it re-enters. Every lock test meets the limit (`make test-top_bounds`) |
| Own-set wait of woken requests | A compaction holds the requests of its set for about 33 cycles, which leaves about 15 cycles of the limit for what the lock sets in motion after the release, and four effects can take more. First, the requests that one compaction wakes re-enter the tag pipeline at one per cycle while the stream goes on, so each operation among them without a request of its own (the COMMIT of a partial write, an INSTALL) delays every younger request of the set by a cycle. By the sum of parts in doc/microarchitecture.rst (Own set), a write or a commit behind sixteen such operations waits 49 cycles, and four fewer suffice when foreground traffic makes packing wait for the end of the read pass. Second, a chain of partial writes to one line completes one link of about 20 cycles at a time from the release. Third, reads of one ID issue in order, so a read that waits for nothing but the lock still waits for an older read of its ID behind such a chain, and then for the other reads freed in the same cycles, which issue at one per cycle and share the R channel at one beat per cycle. Fourth, a lock shifts a chain whose first writes went on during it (partial writes) by less than one it held whole, so two chains that end close together can swap, and a young read freed by the later one then waits for every R beat of the older reads freed by the other. Ready reads issue oldest first, so a shorter lock narrows these cases but cannot remove them. `top_bounds::test_lock_woken_port_drawn` measures 50 cycles (`make test-top_bounds`, seed 1010, either simulator) and `top_bounds_512::test_lock_woken_line_chain_stream` 67 cycles (`make test-top_bounds_512`, seed 1010), both listed in `dv/known_issues.txt`, and `make search-own-set` (500 trials, seed 1010, not part of CI) finds 49 and 51 cycles for a two-beat read and a partial write behind such chains. Two changes that compact only the top rows that the held line needs were built and measured, and neither met the limit in every suite (Design review, Own-set waits behind a shifted chain) |
| Order of B responses within one ID | The scoreboard gives each B response to the oldest open write of its ID and checks its BRESP and that the write's last W beat came first. B carries no data, so two OKAY responses of one ID sent in the wrong order look alike at the port. The tests see such a swap only where they check the timing of B themselves, as `top_order::test_hit_behind_written_line_under_miss` does |

## Cooma-MCC

Cooma-MCC sits between the last-level caches (or any AXI4 master) and the memory controller and keeps main memory compressed. Upstream it behaves as plain memory of 64-byte lines. Downstream it keeps, for every 4 KiB page, a 64-byte metadata entry and one block of 512 B, 1 KiB, 2 KiB or 4 KiB that holds the page's lines in the slice's encodings. A line that grows is rewritten in place while it fits its slot, then moves to an inflation slot at the top of the block, and a page that overflows is repacked into a fresh block of the class its packed lines need. Free blocks come from four free lists that software sets up in memory.

Release 1.0. The VERSION register reads major 1, minor 0 (0x00010000).

### Block diagram

```text
              AXI4 slave, 256 bits (caches)
                          |
  +-------------+   +-----v-----------------+   R data  +----------------+
  | compressor  |<--| front end             |<----------| decompressor   |
  | 2 stages    |-->| request table (32),   |           | 2 stages, raw  |
  +-------------+   | W data, merge, R, B   |           | bypass         |
                    +-----------------------+           +----------------+
                       | lookups    ^ results                    ^
                       v            |                            |
  +-------------+   +-----------------------+  commands  +----------------+
  | repack      |<--| metadata pipeline     |----------->| data path      |
  | engine      |-->| M0 to M4, cache 512,  |            | line reads and |
  | page buffer |   | MSHRs 8, write-back 4,|            | writes, align  |
  +-------------+   | locate, placement     |            +----------------+
     |       |      +-----------------------+                    |
     |       +---------------------------------------------------+ gather, write-out
     v                          |                                |
  +-------------+               |                                |
  | block       |               |                                |
  | allocator   |               |                                |
  | 4 lists     |               |                                |
  +-------------+               |                                |
         |                      |                                |
         v                      v                                v
  +-------------------------------------------------------------------+
  | AXI master: data, metadata and free-list clients, 6-bit IDs       |
  +-------------------------------------------------------------------+
                                |                      +-------------+
                                v                      | registers   |<-- APB
                   AXI4 master, 256 bits (memory)      | irq         |--> irq
                                                       +-------------+
```

The front end compresses full-line writes before their lookup and runs partial writes as a read, a merge and a full-line write. The metadata pipeline finds the page's entry, decides each write's placement and sends the data path its line reads and writes. A write that overflows its page locks the page in the pipeline and goes to the repack engine, which gathers the page's lines through the data path into its page buffer and writes them to a fresh block taken from the allocator.

### Features

- Upstream AXI4 slave with 256-bit data and 8-bit IDs, same-ID order, same-line hazards, partial writes by read-modify-write, DECERR outside the page window and SLVERR for unsupported bursts and while disabled.
- A metadata cache of 512 entries (128 sets of 4 ways, RRIP), one lookup per cycle with forwarding between operations on one entry, 8 metadata MSHRs with merging and a 4-entry write-back buffer with at most one write-back per page in flight.
- In-place writes, 8 inflation slots per page, and repack into a fresh block with the class chosen from the packed lines alone, abandoned without change on any downstream error.
- Four free lists with 16-entry on-chip caches, one memory transfer per list in flight, low-water and pool-empty interrupts, and software pushes checked for range, alignment and capacity.
- FORMAT and FLUSH commands, counters of mapped pages per class, inflations, repacks, metadata hits and misses and refused writes, and an error log with an interrupt.
- One clock and one synchronous active-low reset. Checker modules with concurrent assertions on every unit, bound in simulation.

### Using the block

The top level is `coo_mcc` in `rtl/mcc/top/coo_mcc.sv`, with flat ports and no parameters. `doc/mcc/interface.rst` is the specification of everything visible at the ports, the registers and the memory image, and the table below only summarizes the ports.

| Group | Signals | Use |
|---|---|---|
| Clock and reset | `clk`, `rst_n` | 533 MHz, reset synchronous and active low |
| Upstream AXI4 slave | `s_axi_aw*`, `s_axi_w*`, `s_axi_b*`, `s_axi_ar*`, `s_axi_r*` | requests, 256-bit data, 8-bit IDs |
| Downstream AXI4 master | `m_axi_aw*`, `m_axi_w*`, `m_axi_b*`, `m_axi_ar*`, `m_axi_r*` | compressed lines, metadata and free lists, 256-bit data, 6-bit IDs |
| APB4 slave | `s_apb_*` | register access, 12-bit address |
| Interrupt | `irq` | level, active high |

The files an integrator needs are listed below. None of them needs an include directory or a define.

- `rtl/coo_mcc.f` lists the product sources in compile order, including the package, RAM wrappers, compressor and decompressor that the controller shares with the slice.
- Every RAM sits behind a wrapper in `rtl/ram`. The controller needs 4 `fakeram_256x128` macros (the repack engine's page buffer), 34 `fakeregfile_128x64` (the metadata tags and entries) and 12 `fakeregfile_32x46` (the W data of the request table) from the ASAP7 platform. `rtl/ram/models.f` adds simulation models of those macros and is not part of the netlist.
- `rtl/coo_mcc_chk.f` lists the checker modules, each of which binds itself to its unit for simulation only.
- `include/coo_mcc_regs.h` gives the register offsets, field masks and error codes for software. `make lint BLOCK=mcc` checks it against the register map of `doc/mcc/interface.rst`, and checks the register block's decoded offsets and its ID and VERSION constants against the same table.
- `syn/constraints.sdc` holds the clock and the port budgets that `make synth BLOCK=mcc` uses.

After reset ENABLE is 0, and every request is answered with SLVERR. Software first sets MD_BASE, PAGE_COUNT and, for each class, FL_BASE, FL_CAP and FL_LOW_WATER. It fills each free list, either by writing block numbers into the stack in memory and then FL_COUNT, or one at a time through FL_PUSH, runs FORMAT unless the metadata table in memory was written by a FLUSH before the reset, and then sets ENABLE and COMP_EN in CTRL. Before a reset it clears ENABLE and runs FLUSH, so that memory alone describes the compressed pages. The controller's top-level testbench sets it up the same way.

`make lint BLOCK=mcc`, `make elab BLOCK=mcc`, `make synth BLOCK=mcc` and `make pnr-synth BLOCK=mcc` take the controller alone. Synthesis of the controller took about 12 minutes with `SYNTH_THREADS=2` on the shared build machine. Its suites are those named `mcc_*` in `make help`, and each runs on its own with `make test-NAME` (`make test-mcc_basic`). `make test` runs the suites of both blocks.

### Measured results

| Quantity | Limit | Measured | Target that measured it |
|---|---|---|---|
| Read latency, zero line or unmapped page | at most 10 cycles | 7 cycles | `make test-mcc_perf` |
| Read latency added over the memory's, stored line | fixed per size, at most 14 cycles | 12 cycles for sizes 1 to 3, 10 for a raw line | `make test-mcc_perf` |
| Lookups with cached metadata | one per cycle | 1.000 per cycle | `make test-mcc_perf` |
| One-beat line reads sent downstream with cached metadata | one per cycle | 0.993 per cycle over a stream of 1,024 reads, counted from the first request to the last beat | `make test-mcc_perf` |
| Memory in use on the generated page mix | at most 1/1.7 of uncompressed | 1/2.87 (42,880 bytes for 30 pages, 20 blocks of 2 KiB) | `make test-mcc_perf` |
| Setup slack at 533 MHz, slow corner, full size | at least 0 | +383.3 ps in the report on the final RTL, 1,104 ps period by the layout estimate; 375,909 cells with 4 + 34 + 12 macros, 69,546 registers | `make pnr-synth BLOCK=mcc`, the same synthesis as `make synth BLOCK=mcc` |
| Protocol models | no error, deadlock or failed property | pass, 4.76 million states and 251 states | `make model` |
| Formal proofs of placement and one free list | proved | placement at 8 lines per page (depth 1, complete for logic without state), the free-list cache by induction at depth 4, and a bounded free-list check at depth 13 | `make formal` |
| Line and branch coverage of the controller | at least 90% | 100% lines (1,093), 99.6% branches (811 of 814), every cover point hit | `make coverage` |
| Planted faults in the controller (30 rows) | every one killed, proved equivalent or waived, at most two waived | 30 killed | `make mutants` |
| Unit layouts: every net routed, no DRC violation, no negative setup or hold slack at 533 MHz at WC and BC, reset paths included | every unit | all 9 units meet every check on the current RTL with the reset timed: the metadata pipeline (with via blockages at its macro pin edges, +12.8 ps hold at BC), front end, data path, repack engine, allocator, compressor, decompressor, AXI master and register block, the tightest being the front end's +5.9 ps hold at BC. The three units with macros were laid out again with their macros 0.096 um apart, and the six layouts made before the shared package grew to 16 R slots were proved equal to the current RTL | `make pnr BLOCK=mcc` (`make pnr-unit-<unit>`) |
| Routed netlist of each unit against its RTL | proved equal | proved equal for every unit | `make pnr BLOCK=mcc` |
| Synthesized netlist at full size from X, one top-level test | passes, every control output known after reset | passes on the netlist of the plain `make pnr` run (375,909 cells), every VALID, READY, ID, RESP, LAST, APB output and `irq` known from the first edge after reset. The environment's probe of internal queue levels, added with the full-queue cover points, had made the suite fail on the flat netlist, and the netlist environment now leaves it out | `make pnr` (`make test-gl_mcc_smoke`) |

### Known issues

| Item | Reason |
|---|---|
| Failed metadata write-back | A downstream error on a metadata write-back leaves memory with the older entry, which can name a block that a repack has freed since. The specification tells software to treat the page as lost. A retried write-back would remove the hazard and is not built |
| Thin hold slack at BC | The port clock has one latency at both corners, so register-driven outputs need added delay at BC. The controller's units are repaired to a 40 ps margin, the metadata pipeline to 60 ps, and meet hold, the front end by +5.9 ps |
| Error log and a clear in the same cycle | Where an error of a kind that is already waiting is dropped (the metadata pipeline and the data path hold one event of each kind), a software clear of the log in exactly that cycle can miss OVERFLOW. Found by reading, not simulated |

## Getting started

The flow needs the simulator, synthesis and equivalence tools named in `tools/README.rst`, together with Verilator, slang, Yosys, SymbiYosys with its solvers, and Python 3 with `venv`. `FLOW_HOME` must point to OpenROAD-flow-scripts, because `make elab`, `make synth` and `make pnr` read the ASAP7 cell and macro libraries from its platform folder. On a fresh clone, run these steps in order:

```sh
make venv                # Python packages for the testbenches, in build/venv
make help                # targets and suites
make lint
make elab
make test-top_basic      # one short suite of the slice
make test-mcc_basic      # one short suite of the controller
make formal
```

`make venv` installs the packages of `dv/scripts/requirements.txt` from the Python package index, and every simulation target needs them. Each of these steps took under two minutes on a fresh clone on the 8-core build machine.

`make lint`, `make elab`, `make synth`, `make pnr` and `make test` cover both blocks, and `BLOCK=llc` or `BLOCK=mcc` takes one of them for lint, elab, synth and pnr. `make test` runs every suite but the netlist suites. `make ci` is the test command. It runs `make lint`, `make test`, `make elab`, `make coverage`, `make formal` and `make mutants`, stops at the first step that fails and prints the time of each step. `.ci/run` installs the system packages and the Python environment before calling it. `make synth`, `make pnr` and `make model` run outside CI (`make model` needs the Debian package rumur). The tool behind each make target, and its version, is given in `tools/README.rst`.

`make pnr` lays out both blocks unit by unit, because the whole slice has about 490,000 cells and 420 macros and the whole controller about 375,000 cells, and a block past 40,000 cells is laid out at a reduced size or unit by unit. Each of the ten units of `coo_llc` and the nine of `coo_mcc` is synthesized, placed and routed on its own behind a flat-port wrapper in `syn/units`, from one `syn/config.mk` and the same `syn/constraints.sdc` as `make synth`, and its routed netlist is proved equal to its RTL. The tag pipeline is laid out at 512 sets and every other unit at full size. The units of both blocks share one pool, in which each layout takes `PNR_UNIT_CORES` threads (2 by default) and as many run at once as fit into `PNR_CORES` (the machine's cores by default). `make pnr` then runs the netlist test of each block, on the whole slice synthesized at 512 sets and on the whole controller synthesized at full size, and fails if any unit or test failed. The earlier layout of the whole slice at 512 sets left the flow after two rounds in which detailed routing did not close. `doc/synthesis.rst` (Layout and Controller layout) gives the checks, the floorplans, the figures of every unit and those of the whole-slice rounds. Every unit figure given comes from one run of plain `make synth` and then plain `make pnr` on a clean checkout of the current RTL on 8 cores, in which all 18 layouts (the decompressor serves both blocks) passed every check; that `make pnr` took 64 minutes. Its netlist suites need the Python environment of `make venv`, like every simulation target, and fail without it.

## Verification

The testbenches are written in cocotb from the interface specification, and expected values come from the reference model in `dv/model`. Details are in `doc/verification.rst`.

- 19 top-level suites (`dv/tests/top_*`) run the whole slice under the simulator with the checker modules bound, from a random initial state with a fixed seed. Outside CI, seeds 4 to 7 of the random suite's small and wide tests, with 12,000 requests each, passed on the current RTL (`make test-top_random RANDOM_SEEDS="4 5 6 7" RANDOM_REQUESTS=12000 SUITE_TIMEOUT=3600`, doc/verification.rst).
- 7 unit suites (`dv/unit`) test the tag pipeline, the data controller, the compaction engine, the segment allocator, the compressor, the decompressor and the register block on their own.
- The netlist suite `gl_smoke` runs one top-level test on the synthesized netlist at 512 sets. It runs in `make pnr`, not in `make test`. `gl_mcc_smoke` runs the controller's netlist at full size from unknown values, in `make pnr` too, or alone with `make test-gl_mcc_smoke` after `make pnr-synth BLOCK=mcc` (Cooma-MCC verification, Netlist simulation).
- `make formal` proves the segment allocator at 8 and 64 segments, the set invariant, the compaction layout over all 4 line entries of an 8-segment set and on four of the shipped 32 at a time, and one whole compaction pass (layout, set buffer and pointer update) at 8 segments in a bounded proof of depth 16. For the controller it proves the locate and placement logic at 8 lines per page and one free list at a small size.
- `make model` checks two Murphi models of the request, miss and write-back protocol and of the tag pipeline (`doc/models.rst`), and two of the controller's page, repack and free-list protocol (`doc/mcc/models.rst`).
- `make coverage` runs the suites of both blocks under Verilator for line, branch and cover-point coverage, and judges each block on its own (`BLOCK=llc` or `BLOCK=mcc` for one). Each block must reach 90% of its lines and branches after exclusions and hit every bin of its test plan's cover points.
- `make mutants` runs the planted faults of `dv/mutants/mutants.tsv` against their suites (`doc/mutants.rst`).
- 11 top-level suites (`dv/tests/mcc_*`) run the whole controller against its own reference model (`dv/model/coo_model/mcc.py`), which also walks the memory image after FLUSH and checks block ownership, slot placement and every line (`doc/mcc/verification.rst`). 6 unit suites (`dv/unit/mcc_*`) test the front end, the metadata pipeline, the data path with the AXI master, the repack engine, the allocator and the register block on their own.
- Tests that fail on a known issue are listed in `dv/known_issues.txt` with the errors that each entry excuses. Any other error of such a test fails the suite.

## Documents

- `doc/interface.rst`: the specification of everything visible at the ports and registers.
- `doc/microarchitecture.rst`: units, pipeline, timing and compaction.
- `doc/design_review.rst`: the review findings and the tests that cover them.
- `doc/verification.rst`: the test plan, coverage and formal proofs, and how to run them.
- `doc/models.rst`: the protocol models.
- `doc/synthesis.rst`: constraints, synthesis and layout results.
- `doc/mutants.rst`: the planted-fault table and how it is run.
- `tools/README.rst`: the tools behind each make target, with their versions.
- `doc/mcc/`: the controller's specification (`interface.rst`), microarchitecture, design review, verification and protocol models.
