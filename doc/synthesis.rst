Cooma-LLC synthesis
===================

The slice is synthesized flat, at full size (1,024 sets), for ASAP7 at the slow corner. Standard cells are the RVT SS libraries that the platform uses, without the cells that the platform marks as not to be used. The RAM wrappers map every array over 4,096 bits to the platform's macros, and smaller arrays become flip-flops. The clock is the specification's 533 MHz and is never relaxed to make a result pass.

``make synth`` writes the netlist, the log and the report of ``coo_llc`` into ``build/synth/``. It then runs ``syn/check_timing.py`` on the report, which prints the worst setup slack, the cell count and the instance count of each macro. The check fails on negative setup slack, on a missing report section and on a line it cannot read. The tool that runs this step and its script are described in ``tools/README.rst``.

Synthesis builds buffer trees on wide nets before it reports. A net that reaches four or more data pins of registers or macros is buffered, and so is every net over the fan-out limit of the constraints. The report therefore times the sub-array write data and the wide selects through buffers, as layout will build them, and not as single nets.

Constraints
-----------

The constraints are in ``syn/constraints.sdc``. Times are in picoseconds, the unit of the ASAP7 libraries.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 1,876 ps (533 MHz)
   * - Input delay, every input but ``clk``
     - 563 ps maximum (30%), 94 ps minimum (5%)
   * - Output delay, every output
     - 563 ps maximum (30%), 94 ps minimum (5%)
   * - Maximum fan-out, whole design
     - 16
   * - Timing exceptions
     - none

The reset ``rst_n`` is synchronous and is timed like any other input. Hold is not checked in synthesis, so the minimum delays matter only for layout.

Results
-------

We measured the figures below with ``make synth`` on the RTL that carries the bit-wise fit test of the compressor.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, macros included
     - 619,445
   * - Registers
     - 95,379
   * - Cell area
     - 457,530 um²
   * - ``fakeram_256x128`` instances
     - 256
   * - ``fakeregfile_128x64`` instances
     - 80
   * - Worst setup slack in the report
     - −219.6 ps
   * - Worst setup slack against the layout estimate
     - +13 ps

The clock is not met. ``make synth`` fails on the report slack, which is the figure the check reads. The layout estimate meets the clock by 13 ps, which is well inside the spread between the estimate and a real layout.

Compression is now enabled by a register, so the encoders of ``coo_compressor`` stay in the slice and are timed with it. The buffer trees and the fan-out limit added about 51,000 cells over a run without them.

Critical paths
--------------

The table gives the worst endpoint of each unit in the same build. Depth counts the cells after the launching register.

.. list-table::
   :header-rows: 1

   * - Unit
     - Startpoint
     - Endpoint
     - Slack (ps)
     - Depth
     - Cause in the RTL
   * - Front end
     - ``u_frontend.u_rret.count``
     - ``u_frontend.u_rret.zero``
     - −219.6
     - 29
     - The R slot count of ``coo_fe_rret`` reaches the slot zero flags in the same cycle.
   * - Tag pipeline T2 to T3
     - ``u_tag_pipe.t2_state``
     - ``u_tag_pipe.t3_plan``
     - −94.8
     - 44
     - ``coo_tp_decide`` builds the whole ``t2_plan``, the free map of the evicted runs included, from ``t2_state`` in one cycle.
   * - Decompressor
     - ``u_decompressor.s1_payload``
     - ``u_decompressor.full_out.line``
     - −71.8
     - 27
     - Stage 2 of ``coo_decomp_bdi`` increments and decrements the base before the element select.
   * - Compressor
     - ``u_compress_unit.fill_turn``
     - ``u_compressor.gen_bdi[3].u_bdi.fit_q``
     - −64.0
     - 40
     - The arbiter grant selects ``in_req`` ahead of the low-part subtraction and the fit test of ``coo_comp_bdi``.
   * - Compaction engine
     - ``u_wb_buf.valid_q``
     - ``u_compactor.u_port.row``
     - +8.5
     - 38
     - A free write-back entry decides whether T4 waits, which selects the next foreground access. Its avoided row then picks one of the two candidate rows of ``coo_compact_port``.
   * - Sub-array write data
     - ``u_tag_pipe.t4_ret``
     - ``u_data_ctrl`` macro ``wd_in``
     - +15.1
     - 27
     - Met once the T4 write data and the per-sub-array selects are buffered.
   * - MSHR
     - ``u_tag_pipe.t4_ret``
     - ``u_mshr.fill_q``
     - +140.7
     - 33
     -
   * - Write-back buffer
     - ``u_tag_pipe.t4_ret``
     - ``u_wb_buf.resv_q``
     - +218.0
     - 36
     -
   * - Register block
     - ``u_tag_pipe.t4_ret``
     - ``u_regs.maint_state_q``
     - +307.3
     - 28
     -
   * - AXI master
     - ``u_tag_pipe.t4_ret``
     - ``u_axi_master.m_axi_arid``
     - +380.2
     - 23
     -
   * - Data controller
     - ``u_tag_pipe.t4_ret``
     - ``u_data_ctrl.read_info_q``
     - +455.5
     - 28
     -

The compaction rows come from a later ``make synth`` run than the rest of the table, on the RTL that steers the engine's rows around the next foreground access. Because the report lists only its 20 worst endpoints, all in the front end, we timed that run's netlist again with the synthesis tool's own path report to read the compaction endpoints. The layout partition of ``coo_compact_layout`` (``entries_1`` to ``part_2``), which was at −57.6 ps with four groups of eight entries, is at +659.4 ps with eight groups of four, and the layout's worst endpoint is at +389.3 ps. In the layout estimate of that run the path from T3 (``u_tag_pipe.t3_op``) through the predicted access to ``u_compactor.u_port.row`` has +27.2 ps and is among the four latest.

The layout estimate ranks the paths differently. Its latest path runs from ``u_frontend.u_commit.merge_req.valid`` to the compressor fit test (+13 ps), followed by the read return rotation of ``coo_data_ctrl`` into the stage 1 sums of ``coo_decomp_bdi`` (+15 ps) and the compaction port row counter (+24 ps).

Timing changes
--------------

* The compressor matches the high part of each element against the base bit by bit. A difference of +1 is recognised because ``elem_high + ~base_high`` is zero exactly when every bit of ``elem_high ^ ~base_high`` equals the bit below it of ``elem_high | ~base_high``, and -1 likewise with the operands swapped. No incrementer of the base sits behind the request select any more. The fit test was the worst report path before this change (−200.9 ps, without the buffer trees) and is now at −64.0 ps.
* The compaction port first found its second candidate row by a second search with the first one masked out, which put two searches in series behind the packed rows (−100.6 ps). Both candidates now come from one rotated mask, the second after clearing its lowest bit, and the search starts at the row requested last instead of the row after it, which removes the incrementer from the shift amount. The port's worst endpoint went to −3.5 ps and then to +8.5 ps.
* We also formed the incremented and decremented base of the decompressor in stage 1 and registered them. The report slack of stage 2 improved, but the stage 1 sums behind the read return rotation then missed the layout estimate by 180 ps, so the change was not kept.

No cycle was added to the read path, so the read hit latencies are those of the previous release.

Line storage
------------

The MSHR fill buffers, the W buffer lines and the write-back lines are each larger than 4,096 bits, so they sit behind ``coo_ram_1r1w``, which takes the platform's ``fakeregfile_32x46`` for arrays of up to 32 rows. The macro has one read port and one write port with a bit mask, and its read data follow the clock edge by 218 ps at the slow corner. A 512-bit row takes 12 macros side by side, of which 40 bits stay unused. For the 16-row buffers we also considered ``fakeregfile_64x64``, which needs only 8 macros per row but is 2.8 times larger each, so the 12 smaller macros take less area.

.. list-table::
   :header-rows: 1

   * - Array
     - Rows x bits
     - RAMs
     - Macros
   * - MSHR write data (``coo_mshr``)
     - 32 x 512
     - 1
     - 12
   * - MSHR fill beats (``coo_mshr``)
     - 32 x 512
     - 2 copies
     - 24
   * - W buffer data (``coo_fe_wbuf``)
     - 16 x 512
     - 2 copies
     - 24
   * - W buffer compressed payload (``coo_fe_wbuf``)
     - 16 x 512
     - 1
     - 12
   * - Write-back lines (``coo_wb_buf``)
     - 16 x 512
     - 1
     - 12

The MSHR buffer and the W buffer each have two writers that can meet in one cycle, a T4 allocation and an R beat, or a W beat and a compressor result, so each writer has a RAM of its own. The MSHR fill beats are kept twice, one copy for the INSTALL path and one for the answers, because a shared read port put the take's checks in front of the answer register. The W data are kept twice because issue and the merge path can read in the same cycle. The W buffer strobes (16 x 64 bits), sizes and flags stay in flip-flops, because they are small and the full-line check reads the strobes in the cycle of the beat.

The compaction set buffer of ``coo_compact_buf`` (64 segments of 128 bits, 8,192 bits) stays in flip-flops. In one cycle it takes a row from each of the four banks, in any row order, and the packing step reads four source segments from anywhere in the set while the write-back step reads four more. No register-file macro has that many ports, and banking it would not remove the arbitrary segment reads.

Each consumer issues its read a cycle ahead or takes the data a cycle later, as the section Memories of the microarchitecture describes. No cycle was added to a hit.

The table compares ``make synth`` on the commit before this change with the change. We ran both on the same day, and the first column also gives the figures of the Results section where they differ.

.. list-table::
   :header-rows: 1

   * - Figure
     - Flip-flop buffers
     - Buffers in RAMs
   * - Registers
     - 95,379
     - 64,152
   * - Cells, macros included
     - 619,526 (619,445 in Results)
     - 476,734
   * - Cell area
     - 457,589 um² (457,530 in Results)
     - 443,393 um²
   * - ``fakeram_256x128`` instances
     - 256
     - 256
   * - ``fakeregfile_128x64`` instances
     - 80
     - 80
   * - ``fakeregfile_32x46`` instances
     - 0
     - 84
   * - Worst setup slack in the report
     - −178.4 ps (−219.6 in Results)
     - −170.3 ps
   * - Worst setup slack against the layout estimate
     - +17 ps
     - +40 ps

The worst report path stays in the front end. With the change it runs from the MSHR answer register ``u_mshr.ans.write`` into the R slot count of ``coo_fe_rret``. The layout estimate's latest path is the read return of ``coo_data_ctrl`` into ``coo_decomp_bdi`` in both runs.

Three intermediate versions of the change were worse, and each was changed before the final run:

* With one read port shared by the answers and the INSTALL path, the answer load waited for the take's checks, and the answer register missed by 237.9 ps in the report.
* With the issue register's load as the read enable of the W buffer's issue RAMs, the issue selection's paths into the commit queue missed by up to 518.4 ps.
* With the compression request taken from the RAM output in its first cycle, the layout estimate's latest path ran from the W buffer into the compressor fit test and met the clock by only 4 ps.

The report slack of the front end moved by up to 80 ps between our runs of nearly the same RTL, so we read only larger differences as caused by a change.
