# Cooma-LLC

Cooma-LLC is a 1 MiB last-level cache slice in SystemVerilog for a many-core research chip. It has 1,024 sets of 64-byte lines, each set with 8 super-block tags covering 4 lines and a data region of 64 segments of 16 bytes, so a set tracks up to 32 lines in the storage of 16. It faces the L2 crossbar with an AXI4 slave port and the memory controller with an AXI4 master port, both 256 bits wide.

```
            AXI4 slave (L2 crossbar)                      APB
                     |                                     |
            +--------v---------+                    +------v-----+
            |    front end     |<-- R data ------+  |  registers |--> irq
            | request table,   |                 |  +------------+
            | W buffer, merge  |--+              |
            +--------+---------+  | compress     |
                     | ops        v              |
  +---------+   +----v---------------+   +-------+--------+
  | engine  |-->|   tag pipeline     |-->|  data array    |
  | (evict) |<--| T0..T4, tags, RRIP |   | 4 banks x 64   |
  +---------+   +----+-----------+---+   | sub-arrays     |
                     |           |       +-------+--------+
                +----v----+ +----v-----+         | decompress
                |  MSHRs  | | write-back|<-------+
                |   (32)  | | buffer(16)|
                +----+----+ +----+------+
                     +-----+-----+
                           v
                 AXI4 master (memory)
```

## Features that work now

- The whole path from the AXI slave through the tag pipeline, data array, MSHRs, write-back buffer and AXI master, with every line stored raw (4 segments).
- Super-block tags with per-line state, RRIP replacement over super-blocks, line fills into a resident super-block, eviction of whole super-blocks with their dirty lines, and eviction for space by the engine under a set reservation.
- Read and write hits, read misses with merging into 32 MSHRs, full-line writes in one pass, partial writes merged in a second pass, same-ID ordering, SLVERR for unsupported bursts, fill and write-back error handling.
- The compressor and decompressor exist with their own testbenches and sit in the data path, but compression is switched off in this release, so every line is stored raw.

Not built yet: compaction, the register block (every APB access answers PSLVERR) and maintenance commands. See the known issues below.

## Documents

- `doc/interface.rst`: the specification of everything visible at the ports.
- `doc/microarchitecture.rst`: units, pipeline and timing.
- `doc/design_review.rst`: the review findings and the tests that cover them.
- `doc/verification.rst`: the test plan and how to run the tests.
- `doc/models.rst`: the protocol models.
- `tools/README.rst`: the tools behind each make target and their versions.

## Running

`make ci` is the test command. It runs `make lint`, `make test`, `make elab` and `make mutants` in that order. `.ci/run` installs what they need and calls it. `make help` lists the other targets, and `make model` runs the protocol models outside CI.

## Measured results

| Quantity | Limit | Measured | Target that measured it |
|---|---|---|---|

## Known issues

| Item | Reason |
|---|---|
