# Cooma-LLC

Cooma-LLC is a 1 MiB compressed last-level cache slice in SystemVerilog for a many-core research chip. It has 1,024 sets of 64-byte lines. Each set has 8 super-block tags covering 4 lines each and a data region of 64 segments of 16 bytes, so a set tracks up to 32 lines in the storage of 16. Lines are stored in runs of 0 to 4 segments, and a set is compacted in place when its free segments suffice but no run fits. The slice faces the L2 crossbar with an AXI4 slave port and the memory controller with an AXI4 master port, both 256 bits wide, and has an APB register port.

```
            AXI4 slave (L2 crossbar)                      APB
                     |                                     |
            +--------v---------+                    +------v-----+
            |    front end     |<-- R data ------+  |  registers |--> irq
            | request table,   |                 |  +------------+
            | W buffer, merge  |--+              |
            +--------+---------+  | compress     |
                     | ops        v              |
  +-----------+ +----v---------------+   +-------+--------+
  | compaction|>|   tag pipeline     |-->|  data array    |
  |  engine   |<| T0..T4, tags, RRIP |   | 4 banks x 64   |
  +-----------+ +----+-----------+---+   | sub-arrays     |
                     |           |       +-------+--------+
                +----v----+ +----v------+        | decompress
                |  MSHRs  | | write-back|<-------+
                |   (32)  | | buffer(16)|
                +----+----+ +----+------+
                     +-----+-----+
                           v
                 AXI4 master (memory)
```

## Features

- Super-block tags with per-line valid, dirty, start and size, RRIP replacement over super-blocks, and line fills into a resident super-block.
- Compression with ZERO, REP8 and six base-delta-immediate encodings in two fixed stages, a two-stage decompressor with a bypass for raw lines, and a fixed hit latency per class.
- First-fit placement of variable runs, eviction for space under a set reservation, and in-place compaction under a set lock.
- 32 MSHRs with merging, a 16-entry write-back buffer with fill reservations and an eviction pool granted in rotation, and a downstream AXI4 master.
- Same-ID ordering, same-line hazards, partial-write merging, SLVERR for unsupported bursts, and fill and write-back error handling.
- Registers for the enables, clean and flush by set and way, an error log with an interrupt, and occupancy and compaction counters. The C header is `include/coo_llc_regs.h`.

## Documents

- `doc/interface.rst`: the specification of everything visible at the ports and registers.
- `doc/microarchitecture.rst`: units, pipeline, timing and compaction.
- `doc/design_review.rst`: the review findings and the tests that cover them.
- `doc/verification.rst`: the test plan, coverage and formal proofs, and how to run them.
- `doc/models.rst`: the protocol models.
- `doc/synthesis.rst`: constraints and synthesis results.
- `doc/mutants.rst`: the planted-fault table and how it is run.
- `tools/README.rst`: the tools behind each make target, with their versions.

## Running

`make ci` is the test command. It runs `make lint`, `make test`, `make elab`, `make coverage`, `make formal` and `make mutants` and prints the time of each step, and `.ci/run` installs what they need before calling it. `make help` lists the other targets. `make synth`, `make pnr` and `make model` run outside CI (`make model` needs the Debian package rumur).

`make pnr` lays the slice out at 512 sets, the smallest set count the RTL takes, because a block past 40,000 cells is laid out at a reduced size. The set count moves few cells, so the layout still has about 615,000 cells and 296 macros. `make pnr` then runs the equivalence check of the routed netlist against the RTL and the netlist test on the synthesized netlist, and fails today (see Known issues). `doc/synthesis.rst` gives the reasons for the size and what it leaves unchanged, and `tools/README.rst` names the tool behind each step.

## Measured results

| Quantity | Limit | Measured | Target that measured it |
|---|---|---|---|
| Read hit latency, raw line | at most 10 cycles, identical | 9 cycles on every raw hit | `make test-top_perf` |
| Read hit latency, compressed line | at most 12 cycles, identical | 11 cycles on every compressed hit | `make test-top_perf` |
| Request acceptance with hits | one per cycle | 1.000 per cycle, one ID and many | `make test-top_perf` |
| Read hit bandwidth | one line every two cycles | 1.000 line per two cycles | `make test-top_perf` |
| Compaction, wait in its own set | at most 48 cycles | 44 cycles, 46 while hits to other sets hold a sub-array it shares or sweep its sub-arrays, and 54 with four growing partial writes of the same set waiting behind the lock (a known issue) | `make test-top_compaction`, `make test-top_bounds`, `make test-top_review` |
| Compaction, added to hits in other sets | at most 2 cycles | 1 cycle with hits every cycle sweeping the set's sub-arrays, 3 cycles with hits every cycle holding one shared sub-array (a known issue) | `make test-top_compaction`, `make test-top_bounds` |
| Valid lines under the generated mix | at least 27,853 (1.7 x 16,384) | 32,765 (2.0 x), against 16,384 with compression disabled | `make test-top_capacity` |
| Setup slack at 533 MHz, slow corner, full size | at least 0 | +92.2 ps in the report, at high effort | `make synth` |
| Cells, full size | none | 489,605 with 256 + 80 + 84 macros, 64,918 registers | `make synth` |
| Layout at 512 sets: unrouted nets and DRC violations | none | the router stopped with 10 open M1 pins and 4,481 DRC violations | `make pnr` |
| Layout at 512 sets: setup and hold slack at 533 MHz, WC and BC | at least 0 | after global routing -846.9 ps setup (WC), +16.5 ps hold (BC); no final figures | `make pnr` |
| Routed netlist against the RTL | proved equal | no routed netlist; the synthesized netlist and the layout's netlist after global routing, at 512 sets, are proved equal | `make pnr` |
| Synthesized netlist at 512 sets from X, one top-level test | passes, every control output known after reset | passes, with 9 and 11 cycle hits | `make pnr` (`make test-gl_smoke`) |
| Line and branch coverage | at least 90% | 98.3% lines, 96.4% branches, every cover point hit | `make coverage` |
| Planted faults (31 rows) | every one killed, proved equivalent or waived, at most two waived | 26 killed, 3 proved equivalent, 2 waived | `make mutants` |

## Known issues

| Item | Reason |
|---|---|
| Layout not met | `make pnr` fails. At 512 sets the router leaves 4,481 DRC violations and 10 opens at the edges of the sub-array macros, where the macro channels are short of tracks. After global routing the worst setup slack is -846.9 ps, a register-to-port path of the R data that carries the 966 ps clock tree delay, and the compaction port's row into the sub-array write data misses by -549.4 ps. doc/synthesis.rst (Layout) gives the causes in the RTL. One layout round was run, on a netlist synthesized at the default effort before the last RTL changes |
| Routed netlist not proved | The flow stopped before it wrote a routed netlist, so the equivalence check of `make pnr` has nothing to prove. The synthesized netlist and the layout's netlist after global routing, written by hand, are proved equal to the RTL at 512 sets |
| Compaction wait behind woken partial writes | The lock lasts at most 40 cycles from the LOCK's T2 under any traffic, but a read replayed on the lock is re-issued after the unlock behind the second passes of partial writes to the same set woken with it, which take the pipeline first. With four of them the read waits 54 cycles over its unloaded latency against the limit of 48, and 40 without them (`top_review::test_review_lock_wait_with_commits_behind`) |
| Compaction delay of hits in other sets | Hits to other sets offered at one per cycle while one of them holds a sub-array the compacting set shares take up to 3 cycles more than the same stream without compaction, once the hits replayed on the lock retry at the unlock, against the limit of 2 (`top_bounds::test_lock_shared_subarray_other_sets`) |
| Eviction pool turn held through locks | The pool is granted in rotation with a bound of 97 other grants (`doc/interface.rst`). The holder of the pool turn keeps it while it is replayed by a compaction lock of its own set. If that set is compacted again and again, the other waiters get no pool entries meanwhile. The bound in grants holds, but no bound in cycles is stated, and no test runs this case at the top level |
| Compaction proof size | The formal proof of the compaction layout covers 4 of the 32 line entries at a time. Proofs over all entries did not finish (doc/verification.rst, Formal proofs) |
