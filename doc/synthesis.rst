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

We measured the figures below with ``make synth`` on the released RTL, with the line buffers in register-file macros, at high effort with the speed goal.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, macros included
     - 491,502
   * - Registers
     - 66,886
   * - Cell area
     - 447,087 um²
   * - ``fakeram_256x128`` instances
     - 256
   * - ``fakeregfile_128x64`` instances
     - 80
   * - ``fakeregfile_32x46`` instances
     - 84
   * - Worst setup slack in the report
     - +18.5 ps
   * - Period by the layout estimate
     - 1,498 ps

The clock is met in the report, and ``make synth`` passes. The worst report path runs from the eviction pool's turn register (``u_tag_pipe.u_pool.turn_q``) through the compaction engine into the background write data register of a bank (``u_data_ctrl.g_bank[2].u_bank.bg_wdata_q``), which the data controller now loads a cycle ahead of the sub-array access. The layout estimate puts its latest path from the T3 plan of the tag pipeline (``u_tag_pipe.t3_plan``) through the announced foreground access into a sub-array enable register of a bank (``sub_en_q``). The run before the changes that register the ports and the sub-array decode (the figures of the first layout round) had +92.2 ps in the report, 489,605 cells and 64,918 registers.

Synthesis runs at high effort with the speed goal, which also builds at the default effort and keeps the better netlist. At the default effort the RTL before its last change (which only narrows the pool claims of the tag pipeline) gave −208.1 ps in the report, on the T2 decision of the tag pipeline into ``t3_plan``, and results of unchanged logic moved by up to 100 ps from build to build. The rows of the next section were timed at the default effort, each on the RTL of its own change, so they show where each unit stood before the effort change. The tool notes in ``tools/README.rst`` give the run time.

Compression is enabled by a register, so the encoders of ``coo_compressor`` stay in the slice and are timed with it. The buffer trees and the fan-out limit added about 51,000 cells over a run without them.

Critical paths
--------------

The table gives the worst endpoint of each unit. The two front end rows were timed with the synthesis tool's own path report on the netlist of a ``make synth`` run on the RTL with the issue selection changes under Timing changes, which did not yet have the T2 and eviction pool changes of the tag pipeline. The tag pipeline rows come from the run that those changes describe. The decompressor and compressor rows were timed the same way on an earlier run with the line buffers in RAMs. The compaction rows are described below, and the other rows come from the build of the results above. Depth counts the cells after the launching register.

.. list-table::
   :header-rows: 1

   * - Unit
     - Startpoint
     - Endpoint
     - Slack (ps)
     - Depth
     - Cause in the RTL
   * - Front end, W beats
     - ``u_frontend.u_intake.queue_head``
     - ``u_frontend.u_wbuf.queue_count``
     - −123.5
     - 33
     - The head of the AW queue names the W buffer line whose strobes the full-line check reads in the cycle of the beat, and the result passes through the compression queue's count adder. The same check reaches ``data_ready`` and ``full`` of the table at −121.4 ps. This logic was not changed, and the first of our two runs had it at −19.6 ps.
   * - Front end, issue selection
     - ``u_frontend.u_table.is_write``
     - ``u_frontend.u_table.u_deps.id_block``
     - +144.2
     - 28
     - The eligibility, the age matrix of ``coo_fe_issue`` with a buffer tree on each request and grant bit, and the ID block OR of ``coo_fe_deps``. The write pick's fields into the commit queue have +93.7 ps and the R slot fields +100.0 ps.
   * - Tag pipeline T2 to T3
     - ``u_tag_pipe.t2_state``
     - ``u_tag_pipe.t3_plan``
     - −74.0
     - 32
     - The RRIP victim search of ``coo_tp_decide`` ahead of the select of the runs a placement reuses.
   * - Tag pipeline T3 to T4
     - ``u_tag_pipe.t3_op``
     - ``u_tag_pipe.t4_state``
     - −51.7
     - 32
     - The first fit of ``coo_tp_place`` on the size of the op, ahead of the new line entry.
   * - Eviction pool turn
     - ``u_tag_pipe.u_pool.waiting_q``
     - ``u_tag_pipe.u_pool.pick_q``
     - −35.6
     - not read
     - The 98-way round-robin pick of ``coo_tp_pool``, which has a cycle of its own.
   * - Decompressor
     - ``u_data_ctrl.ret_info_q``
     - ``u_decompressor.gen_bdi[3].u_bdi.sum_q``
     - +110.3
     - 23
     - The read return rotation of ``coo_data_ctrl`` into the stage 1 sums. Stage 2 has +358.6 ps.
   * - Compressor
     - ``u_compressor.req_line``
     - ``u_compressor.gen_bdi[3].u_bdi.fit_q``
     - +357.8
     - 23
     - The registered request into the low-part subtraction and the fit test of ``coo_comp_bdi``.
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

The compaction rows come from a later ``make synth`` run than the decompressor and compressor rows, on the RTL that steers the engine's rows around the next foreground access. Because the report lists only its 20 worst endpoints, all in the front end, we timed that run's netlist again with the synthesis tool's own path report to read the compaction endpoints. The layout partition of ``coo_compact_layout`` (``entries_1`` to ``part_2``), which was at −57.6 ps with four groups of eight entries, is at +659.4 ps with eight groups of four, and the layout's worst endpoint is at +389.3 ps. In the layout estimate of that run the path from T3 (``u_tag_pipe.t3_op``) through the predicted access to ``u_compactor.u_port.row`` has +27.2 ps and is among the four latest.

The layout estimate ranks the paths differently. In the build of the results above its latest path runs from ``u_frontend.u_commit.merge_req.valid`` to the compressor fit test (+13 ps), followed by the read return rotation of ``coo_data_ctrl`` into the stage 1 sums of ``coo_decomp_bdi`` (+15 ps) and the compaction port row counter (+24 ps). In the run of the front end rows the estimate meets the clock by 112 ps, and its latest path is the row counter of ``coo_compact_port``.

Timing changes
--------------

* The compressor matches the high part of each element against the base bit by bit. A difference of +1 is recognised because ``elem_high + ~base_high`` is zero exactly when every bit of ``elem_high ^ ~base_high`` equals the bit below it of ``elem_high | ~base_high``, and -1 likewise with the operands swapped. No incrementer of the base sits behind the request select any more. The fit test was the worst report path before this change (−200.9 ps, without the buffer trees) and then stood at −64.0 ps.
* The compaction port first found its second candidate row by a second search with the first one masked out, which put two searches in series behind the packed rows (−100.6 ps). Both candidates now come from one rotated mask, the second after clearing its lowest bit, and the search starts at the row requested last instead of the row after it, which removes the incrementer from the shift amount. The port's worst endpoint went to −3.5 ps and then to +8.5 ps.
* We also formed the incremented and decremented base of the decompressor in stage 1 and registered them. The report slack of stage 2 improved, but the stage 1 sums behind the read return rotation then missed the layout estimate by 180 ps, so the change was not kept.
* The compressor registers the granted request and its enable ahead of the zero, REP8 and base-delta checks, so the arbiter grant no longer reaches the fit test. The result leaves the stage 1 registers through the packing without a register of its own. A request therefore still has its result two cycles after its grant, and the merge path keeps its fixed timing, its first priority and its one-cycle request.
* Once the request was registered, synthesis mapped the low-part subtractions to ripple chains of full adders (−169.1 ps in one run). The subtractions of the compressor and the stage 1 sums of the decompressor are therefore written as prefix adders (``coo_prefix_add``).
* The decompressor forms base + 1 and base − 1 in stage 2 by flipping the bits whose lower bits are all ones or all zeros, with both masks built as prefix trees. Synthesis had built the increment as a ripple chain of AND gates (−134.2 ps in a run before these changes). The stage registers are unchanged.
* We also moved the low sums of the decompressor into stage 2, so that stage 1 only registered the read return. Two runs left stage 2 at −1.9 ps and −50.8 ps, against +63.3 ps and −6.5 ps for the stage 1 sums in two runs with the sums in stage 1, so the sums stay in stage 1.
* The R return registers its free flag (``slot_avail``) and forms its next value from the used flags, so issue selection and the MSHR answer handshake read a register. The free tail slot loads its fields every cycle, and only ``used`` and ``tail`` wait for the allocation. The free commit queue entry likewise loads its fields and clears its reason every cycle.
* Issue selection ORs its fields from the two picks of the age matrix, the oldest ready request and the oldest ready write, and the read credit chooses last. A write is always the oldest ready write when it issues, so the write buffer and commit fields come from that pick alone, and the R slot fields come from the oldest request, the only source of a read. Only reads hold an ID block, so the ID blocks take the oldest-request pick straight from the age matrix. The issue register loads whenever it is open.
* The request table is split into ``coo_fe_table`` (entries, states and fields), ``coo_fe_issue``, ``coo_fe_deps`` and ``coo_fe_bret``, with no change in behaviour.
* T2 of the tag pipeline now forms only what its decision needs. The runs and dirty lines that an eviction, clean or flush frees, and the use or return of an INSTALL's reservation, are found in T3 from the way and line that T2 chose, after the first fit. The line victim is found by the same RRIP search as the super-block victim, over ways with a line of one or more segments, and the pool need of every way is formed before the victim is known. The pool check itself moved to T3 with the rotation of the eviction pool. The worst T2 path fell from 44 to 32 cells. Its report slack did not settle. Two runs of ``make synth`` with the same T2 logic gave +0.5 ps and −74.0 ps, because synthesis stops improving a path once the layout estimate is met, and the estimate was met in every run (by 5 to 14 ps). The three tag pipeline rows of the critical path table come from the later run. In the later run the worst slack in the report was −185.8 ps (``u_decompressor``), with 637,724 cells.
* The pick of the next holder of the eviction pool is registered, and the turn is released a cycle after the holder's resolution, so neither the T4 resolution nor the pick shares a cycle with the other. An earlier form that picked and took the turn in one cycle gave −38.7 ps and, with the release on the resolution, −118.1 ps.
* The commit queue credit only decides whether a partial write may issue. The age matrix now makes the oldest-request pick and the oldest-write pick both with and without the credit, six picks instead of four, and the credit selects between them afterwards. Its buffer tree no longer sits in front of the request bits.
* Eligibility reads a waiting flag that is registered beside each entry's state. The decoded state has many readers, and its fan-out had taken four cells in front of the request bits.
* The ID block registers choose the AR row per entry before the OR. Before, one ORed AR block behind the grant was buffered out to all 64 registers.
* The data array decodes its sub-arrays a cycle ahead. T4 and the compaction port announce the request of the next cycle, and ``coo_data_ctrl`` forms the sub-array sums, the conflict compare, the grant and the stall from those requests. Each bank registers an enable and a port select per sub-array and the address, write flag and write data of each port, so every macro input is a register behind at most one 2:1 select whose select is a register too. This removes the path from ``u_compactor.u_port.row`` to ``wd_in`` of the sub-array macros that failed the first layout round by 549.4 ps. The decode cycle now begins in T3. In one ``make synth`` run it is the worst report path (``u_tag_pipe.t3_op`` to ``sub_en_q`` of ``coo_data_bank``, +111.0 ps over 41 cells) and the latest path of the layout estimate, which puts the period at 1,508 ps. The run gave 484,886 cells and 66,578 registers. The compaction engine and sub-array write data rows of the critical path table come from earlier runs and were not timed again. ``make test-top_perf`` still measures 9 cycles on every raw hit and 11 on every compressed hit.

We ran ``make synth`` twice on these changes. With the credit split alone, the path from ``u_commit.avail`` was gone and the ID blocks stood at −82.9 ps, while the write pick into the issue register's ``issue_wbuf`` had −113.5 ps. With all three changes the issue selection meets the clock in the report, with +144.2 ps at the ID blocks and +93.7 ps on the worst endpoint behind it that we timed, the write pick's fields into the commit queue. That run gave 490,281 cells, 64,812 registers and 445,314 um² of cell area. Its worst report slack was −123.5 ps, on the front end's W beat path in the table, and its layout estimate met the clock by 112 ps.

The issue selection still takes one cycle for the eligibility, the 64-entry age matrix and the ID blocks, and each request and grant bit still reaches 64 or more loads through a buffer tree. Synthesis results also moved by up to about 100 ps between runs whose RTL differed only in other units, so a slack within that range of zero is not settled by one run. The W beat path moved by 104 ps between our two runs without any change to its logic.

No cycle was added to the read path, and ``make test-top_perf`` still measures 9 cycles on every raw hit and 11 on every compressed hit.

* The downstream master loads its W data, WLAST and WVALID registers a beat at a time, and the register block loads PRDATA and PSLVERR in the cycle before the access phase ends. A read then returns the registers of its setup phase, and transfers keep zero wait states. Every output of both units now comes from a flip-flop or a constant (WSTRB, the burst attributes, BREADY and RREADY).

The table gives the worst output slack of each port with ideal clocks, timed by the static timing analyser on the ``make synth`` netlist with ``syn/constraints.sdc``. A flip-flop that drives a port through buffers alone shows about +1,225 ps. The figures before the change come from an earlier ``make synth`` run. The run after it gave +173.1 ps worst report slack, 489,653 cells and 64,950 registers, and the worst new input path, from ``s_apb_paddr`` through the read select into ``prdata_q``, has +612.3 ps.

.. list-table::
   :header-rows: 1

   * - Port
     - Before (ps)
     - After (ps)
     - Startpoint after
   * - ``m_axi_wdata``
     - +1,054
     - +1,227.7
     - ``u_axi_master.m_axi_wdata``
   * - ``m_axi_wlast``
     - +1,111
     - +1,215.2
     - ``u_axi_master.m_axi_wlast``
   * - ``m_axi_wvalid``
     - +1,203 or more
     - +1,208.7
     - ``u_axi_master.m_axi_wvalid``
   * - ``s_apb_prdata``
     - +929
     - +1,218.6
     - ``u_regs.prdata_q``
   * - ``s_apb_pslverr``
     - +663
     - +1,224.7
     - ``u_regs.pslverr_q``
   * - ``s_apb_pready``
     - +1,203 or more
     - +1,228.2
     - ``u_regs.ready_q``

* Every output of the AXI4 slave port now comes from a register. R beats leave through an output register of ``coo_fe_rret`` that is loaded with the next beat, from its slot or from the line that fills the head slot in the same cycle, and the intake registers AWREADY, WREADY and ARREADY with their next values. No cycle was added, and ``make test-top_perf`` still measures 9 cycles on every raw hit, 11 on every compressed hit, one line every two cycles and one request per cycle.

After clock-tree synthesis in the first layout round (``make pnr``) the clock reached the front end's registers about 966 ps after the ports, so a register-to-output path had about 347 ps of its 1,313 ps budget left, and the R data path missed it. The table gives the ideal-clock output slacks of the slave port, read with the synthesis tool's own path report on the ``make synth`` netlist with ``syn/constraints.sdc``. The figures before the change come from an earlier ``make synth`` run. The run after it passed with +109.2 ps worst report slack and 494,487 cells. The B outputs were registers already (+1,202.4 ps and more). The layout has not been run again.

.. list-table::
   :header-rows: 1

   * - Port
     - Before (ps)
     - After (ps)
     - Startpoint after
   * - ``s_axi_rdata``
     - +745
     - +1,212.3
     - ``u_frontend.u_rret.s_axi_rdata``
   * - ``s_axi_rlast``
     - +844
     - +1,219.2
     - ``u_frontend.u_rret.s_axi_rlast``
   * - ``s_axi_rvalid``
     - +879
     - +1,210.0
     - ``u_frontend.u_rret.s_axi_rvalid``
   * - ``s_axi_rid``
     - +935
     - +1,207.0
     - ``u_frontend.u_rret.s_axi_rid``
   * - ``s_axi_rresp``
     - +935
     - +1,218.1
     - ``u_frontend.u_rret.s_axi_rresp``
   * - ``s_axi_awready``
     - +1,048
     - +1,218.5
     - ``u_frontend.u_intake.s_axi_awready``
   * - ``s_axi_wready``
     - +1,149
     - +1,218.2
     - ``u_frontend.u_intake.s_axi_wready``
   * - ``s_axi_arready``
     - +1,196
     - +1,209.4
     - ``u_frontend.u_intake.s_axi_arready``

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

The table compares ``make synth`` on the commit before this change with the change. We ran both on the same day at the default effort.

.. list-table::
   :header-rows: 1

   * - Figure
     - Flip-flop buffers
     - Buffers in RAMs
   * - Registers
     - 95,379
     - 64,152
   * - Cells, macros included
     - 619,526
     - 476,734
   * - Cell area
     - 457,589 um²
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
     - −178.4 ps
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

Layout
------

``make pnr`` lays out the slice with 512 sets. It synthesizes the same RTL with ``COO_SET_W`` defined as 9, which halves the set count and the depth of every data sub-array, and keeps the units, the pipeline, the four banks of 64 sub-arrays and all queue depths. The router then runs the stock OpenROAD flow for ASAP7 on that netlist, from ``syn/config.mk`` and the same constraints as ``make synth``, at the slow (WC) and fast (BC) corners.

The set count is the only size the RTL offers, and 512 is the smallest the register block takes, because it writes the set field of MAINT_CMD in two byte lanes split at bit 8. Below 256 sets the sub-arrays would also fall under the macro threshold and turn into flip-flops. The reduction removes 40 of the 80 register-file macros, but it hardly changes the cell count, because the cells are in the request table, the W buffer, the MSHR and write-back data, the compaction buffer and the sub-array selects, none of which scale with the set count. The layout is therefore far past the 40,000 cells above which a block is laid out at a reduced size, and no smaller size exists without changing the RTL.

Before placement, only data pins are timed, because the reset is still one unbuffered net to every register. A hook after synthesis sets a false path from ``rst_n``, and a hook before the repair that follows global placement takes it back, so the reset is timed from then on with the budget of every other input. A hook at the end of the flow (``syn/final_checks.tcl``) writes the figures below after extraction, counts the signal nets without wires, checks the wiring, runs a DRC check of the final layout and reports the worst path to 300 endpoints per corner. ``syn/layout_report.py`` reads these reports and the router's own DRC report, prints the figures, and fails on a missing report or section, on a line it cannot read, on an unrouted net, on a DRC violation or on negative setup or hold slack at either corner.

The routed netlist is then proved equal to the RTL at the same size by the equivalence checker, from the end of one reset cycle and with the inner stages of the synthesis run as hints. A difference, an undecided proof and a time-out (``PNR_EQ_SECONDS``, one hour by default) all fail. Last, ``make pnr`` runs the netlist suites (``gl_*``, described in ``doc/verification.rst``) on the synthesized netlist. A step that fails does not stop the later ones that do not need its output, and ``make pnr`` fails if any step failed.

Synthesis and the equivalence check take the macros of ``SYNTH_MACRO_LIBS`` in the Makefile, and the router those of ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` in ``syn/config.mk``, so new macros are added in those two places only. Every step runs with ``PNR_CORES`` threads (4 by default). The steps can also be run one by one as ``make pnr-synth``, ``pnr-layout``, ``pnr-report`` and ``pnr-eq``.

Layout results
~~~~~~~~~~~~~~

We ran two layout rounds. Both stopped in detailed routing, so neither wrote the final reports, the extracted timing or a routed netlist, and ``make pnr`` fails. The second round ran on the RTL with every output port driven by a register and the sub-array decode a cycle ahead (see Timing changes), before the request limit of the front end and the retry fix of the eviction pool turn were added. Its figures come from the flow's reports after global routing and its repairs, which are the latest timing figures of the run, and from the router's DRC report.

.. list-table::
   :header-rows: 1

   * - Figure
     - First round
     - Second round
   * - Cells after synthesis at 512 sets, macros included
     - 615,475
     - 489,835
   * - Registers after synthesis
     - not recorded
     - 66,907
   * - Worst setup slack in the synthesis report
     - not recorded
     - +12.9 ps
   * - Macros
     - 256 ``fakeram_256x128``, 40 ``fakeregfile_128x64``
     - 256 ``fakeram_256x128``, 40 ``fakeregfile_128x64``, 84 ``fakeregfile_32x46``
   * - ``CORE_UTILIZATION``, core
     - 40, 1,067 um x 1,067 um
     - 30, 1,218 um x 1,218 um
   * - Hold buffers inserted
     - 37,669
     - 129,409 (110,432 after the clock tree, 18,977 after global routing)
   * - Cell area after global routing
     - 484,235 um²
     - 469,976 um² (32% of the core)
   * - Global routing overflow
     - 9 gcell edges
     - 3,366 tracks
   * - Worst setup slack after global routing (WC)
     - −846.9 ps
     - −317.1 ps, 1,173 endpoints failing, total −68.6 ns
   * - Worst register-to-register setup slack after global routing (WC)
     - not recorded
     - −78.2 ps
   * - Worst hold slack after global routing
     - +16.5 ps (BC)
     - −0.8 ps, one endpoint
   * - Least clock period after global routing
     - 2,722.9 ps (367 MHz)
     - 2,193.1 ps (456 MHz)
   * - Clock tree latency at the worst path
     - 966 ps
     - 1,156 ps, and 787 ps at the nearest macro clock pin
   * - DRC violations after detailed routing
     - 4,481, of which 3,630 on M4
     - 6,033, of which 4,924 on M4 and 586 on M5
   * - Opens after detailed routing
     - 10 on M1
     - 25
   * - Wall time of the flow, synthesis excluded
     - about 100 minutes on 4 threads
     - 33 minutes on 6 threads

In the second round the macro placement, global placement, clock tree and global routing all finished, and global placement took 4 minutes where the first round took 29. Detailed routing stopped after four rounds because the violation count no longer fell. Nearly all violations lie in one region of about 200 um x 200 um near the middle of the core (x from 600 to 900 um, y from 400 to 700 um), and half of them involve a supply strap. By type they are 2,605 metal spacing, 1,107 end-of-line keep-out, 952 shorts, 688 end-of-line spacing, 215 corner spacing, 198 dead ends, 183 cut spacing, 30 minimum area, 30 cut shorts and 25 opens. The router names these places as pins or wires hemmed in by supply wires and as more nets than tracks. The standard cells there are packed at the placement density of 0.60 between the macro columns, with the hold buffers of the second round (more than three times those of the first) on top, so the next round would lower ``PLACE_DENSITY`` or spread the logic of that region before it looks at timing again.

Failing paths
~~~~~~~~~~~~~

Slacks are after global routing, at the slow corner, with the propagated clock tree.

.. list-table::
   :header-rows: 1

   * - Startpoint
     - Endpoint
     - Slack (ps)
     - Round
     - Cause
   * - ``u_frontend.u_rret.head``
     - ``s_axi_rdata``
     - −846.9
     - first
     - R data left through the slot select of ``head``. Fixed in the RTL by the R output register, and the path is gone in the second round.
   * - ``u_compactor.u_port.row``
     - ``fakeram_256x128`` ``wd_in`` in ``u_data_ctrl.g_bank[1]``
     - −549.4
     - first
     - Sub-array sum, conflict compare and grant in the access cycle. Fixed in the RTL by the decode a cycle ahead, and the path is gone in the second round.
   * - ``u_regs.prdata_q[23]``
     - ``s_apb_prdata[23]``
     - −317.1
     - second
     - A register drives the port through buffers only. Its clock arrives 1,156 ps after the port's, and the wire and buffers to the port take 388 ps, against the 1,313 ps that the output budget leaves. Every output port of the slice is a register now, so the remaining miss is the clock tree latency of a 1.2 mm core, which the RTL cannot shorten. The flow's report gives only the worst path of each kind, so the other failing endpoints were not listed one by one.
   * - ``u_tag_pipe.u_pool.turn_q[1]``
     - ``u_data_ctrl.g_bank[0].u_bank.bg_sel_q[15]``
     - −78.2
     - second
     - The eviction pool turn decides the compaction engine's next background access, which the data controller now decodes a cycle ahead into per sub-array select registers placed beside their macros. This is the worst register-to-register path, and also the worst report path of ``make synth`` at full size (+18.5 ps).
   * - ``u_wb_buf.u_line_ram`` macro
     - ``u_axi_master.m_axi_wdata[63]``
     - −0.8 (hold)
     - second
     - The write-back line RAM feeds the new W data register directly. The macro clock pin sees a shorter tree than the register, and the repair left this one endpoint.

What was run
~~~~~~~~~~~~

* First round: ``make pnr-synth`` and ``make pnr-layout`` on the RTL before the line buffers moved into RAMs, at ``CORE_UTILIZATION`` 40, with 4 threads on a machine shared with other jobs. The equivalence checker proved the synthesized netlist equal to the RTL at 512 sets in 820 s (2 threads, 10.5 GB), and the layout's netlist after global routing, written from the flow's database without tap cells, in 454 s (4 threads, 11.3 GB). That netlist holds every logic change of the layout (sizing, buffers, the clock tree, hold buffers and the cones that the repair rebuilt), because detailed routing changes no logic.
* Second round: ``make pnr PNR_CORES=6`` from a clean checkout of the RTL described above, at ``CORE_UTILIZATION`` 30. The flow stopped in detailed routing, ``make pnr-report`` then failed on the missing final reports, and ``make pnr-eq`` failed on the missing routed netlist. ``make test-gl_smoke``, which ``make pnr`` runs last, passed on the synthesized netlist of this round (1 test, with 9 and 11 cycle hits and every control output known after reset).
* The equivalence check of the second round's netlist after global routing, written from the flow's database without tap cells as in the first round, did not decide. Run with ``make pnr-eq`` on that netlist (6 threads, one-hour budget), it first ended with exit 2 and 601 registers without a partner, because the job did not name the reset. With the reset named (``rst_n`` low for one cycle, now in the job of ``make pnr-eq``) it ran out of its one-hour budget with no relation found between the registers, again exit 2. The checker suggests letting registers that the reset leaves unset be chosen after the reset, which we did not try. No netlist of the second round is proved equal to the RTL.
* Not run: a third layout round, the flow's KLayout DRC and LVS, IR drop and power. The request limit of the front end, added after the second round, was synthesized at full size (``make synth``) but not laid out, and the retry fix of the eviction pool turn, one compare in ``coo_fe_retry``, was neither synthesized nor laid out.

Compression controller
----------------------

The controller (``coo_mcc``) is synthesized flat and at full size by ``make synth BLOCK=mcc``, with the same cell libraries, macros, script and constraints as the slice. Its sizes are fixed in its package (32 request entries, 512 metadata entries in 128 sets of 4 ways, 8 MSHRs), and ``make synth`` defines no macro for it. The netlist, the log and the report of ``coo_mcc`` are written into ``build/synth/``, and ``syn/check_timing.py`` checks the report as it does for the slice.

The constraints of ``syn/constraints.sdc`` name only the clock port ``clk`` and otherwise take every input and output, so they fit the controller's ports as they are (the 8-bit slave IDs, the 6-bit master IDs and the APB port) and one file serves both blocks. The clock, the 30% and 5% port budgets and the fan-out limit are the ones in the table under Constraints, and the controller has no timing exception either. Synthesis gave no message on the constraints.

Controller results
~~~~~~~~~~~~~~~~~~

We ran ``make synth BLOCK=mcc SYNTH_THREADS=4`` once, on the controller as it was integrated, and it passed. No path failed, so no RTL was changed for timing.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, macros included
     - 374,658
   * - Registers
     - 69,528
   * - Cell area, macros included
     - 68,974.2 um²
   * - ``fakeram_256x128`` instances
     - 4
   * - ``fakeregfile_128x64`` instances
     - 34
   * - ``fakeregfile_32x46`` instances
     - 12
   * - Worst setup slack in the report
     - +290.3 ps
   * - Total negative slack in the report
     - 0
   * - Period by the layout estimate
     - 1,078 ps, against the clock's 1,876 ps

The ``fakeram_256x128`` instances hold the repack engine's page buffer, the ``fakeregfile_128x64`` instances the metadata entries (8 for each way) and tags (2), and the ``fakeregfile_32x46`` instances the W data lines of the front end's compression requests. Every other array has 4,096 bits or fewer and is built from flip-flops, the largest being the data path's write payload queue (4,096 bits) and its read table (3,584 bits).

The 20 endpoints of the report all lie in the front end's line hazard rows and start at the AW address port.

.. list-table::
   :header-rows: 1

   * - Timing
     - Startpoint
     - Endpoint
     - Slack (ps)
     - Depth
     - Logic
   * - Report
     - ``s_axi_awaddr[13]``
     - ``u_frontend.u_table.line_dep[1004]``
     - +290.3
     - 14
     - The AW line is compared with the line of every request entry, and the match enters the hazard row of the new entry. The path starts after the 563 ps input budget.
   * - Layout estimate
     - ``u_meta.u_wb.pages[31]``
     - ``u_meta.u_wb.aw_addr[33]``
     - +798, the clock less the estimated period
     - 28
     - The fill's page match against the write-back buffer takes a slot back, the send pick skips that slot, and the picked page goes through the entry address adder into the AW address register.

The next paths of the layout estimate are the same write-back address path into ``aw_addr[34]`` to ``aw_addr[37]``, then ``s_apb_paddr[8]`` into ``u_regs.prdata_q[16]`` and the AW address into the line hazard rows of the front end.

The table gives the worst path from a register or macro into each unit. We timed these with the static timing analyser on the netlist of the run above, with ``syn/constraints.sdc``, ideal clocks and no wire load, so the slacks are larger than those of the report, which estimates wires by fan-out. It shows where each unit stands against the others.

.. list-table::
   :header-rows: 1

   * - Unit
     - Startpoint
     - Endpoint
     - Slack (ps)
   * - Front end
     - ``u_frontend.u_table.state[91]``
     - ``u_frontend.u_issue.lookup.op[509]``
     - +730.1
   * - Metadata pipeline
     - ``u_meta.m1[1007]``
     - ``u_meta.u_tags.rrpv[37]``
     - +750.5
   * - Data path
     - ``u_axi_master.r_id_q[0]``
     - ``u_datapath.u_read.line_q[241]``
     - +904.9
   * - AXI master
     - ``u_datapath.u_read.queue_count[2]``
     - ``u_axi_master.m_axi_arlen[1]``
     - +977.8
   * - Repack engine
     - ``u_repack.u_walk.index_q[0]``
     - ``u_repack.u_page_buf`` macro
     - +940.5
   * - Block allocator
     - ``u_alloc.g_list[1].u_list.mem_count_q[4]``
     - ``u_alloc.g_list[1].u_list.beat_data_q[15]``
     - +788.1
   * - Registers
     - ``u_repack.count_q[0]``
     - ``u_regs.mapped_q[95]``
     - +887.3
   * - Compressor
     - ``u_compressor.req_line[1]``
     - ``u_compressor.gen_bdi[4].u_bdi.fit_q``
     - +896.8
   * - Decompressor
     - ``u_decompressor.s1_payload[46]``
     - ``u_decompressor.full_out.line[39]``
     - +889.2

Synthesis warns once on the controller, on the word select of the allocator's refill install (``coo_mcc_al_list``). Its index passes the end of ``beat_data_q`` only for a transfer of more than eight words, which the 4-bit word count can hold, and in the netlist such a read takes any value where simulation gives X. A refill sets the count to at most eight (``refill_words``).

The controller's read latencies were not changed. ``make test-mcc_perf`` measures 7 cycles on a zero line, 12 added cycles on stored lines of 1 to 3 segments and 10 on raw lines of 4, against the specification's limits of 10 and 14.
