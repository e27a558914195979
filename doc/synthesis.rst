Cooma-LLC synthesis
===================

The slice is synthesized flat, at full size (1,024 sets), for ASAP7 at the slow corner. Standard cells are the RVT SS libraries that the platform uses, without the cells that the platform marks as not to be used. The RAM wrappers map every array over 4,096 bits to the platform's macros, and smaller arrays become flip-flops. The clock is the specification's 533 MHz and is never relaxed to make a result pass.

``make synth`` synthesizes both blocks, the slice and then the controller (``BLOCK=llc`` or ``BLOCK=mcc`` takes one), and fails if either fails. For each top it removes the netlist, the log and the report of an earlier run, writes new ones into ``build/synth/`` (``coo_llc``, ``coo_mcc``) and runs ``syn/check_timing.py`` on the report, which prints the worst setup slack, the cell count and the instance count of each macro. The check fails on negative setup slack (a slack printed as −0.0 included), on a missing report section and on a line it cannot read. The tool that runs this step and its script are described in ``tools/README.rst``.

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
     - 563 ps maximum (30%), 94 ps minimum (5%), on ``clk_port``
   * - Output delay, every output
     - 563 ps maximum (30%), 94 ps minimum (5%), on ``clk_port``
   * - Virtual clock ``clk_port``
     - 1,876 ps, source latency 370 ps
   * - Ideal latency of ``clk``
     - 370 ps, replaced by the real tree in layout
   * - Maximum fan-out, whole design
     - 16
   * - Timing exceptions
     - none

The reset ``rst_n`` is synchronous and is timed like any other input. Layout leaves it untimed during placement only (see Flow). Hold is not checked in synthesis, so the minimum delays matter only for layout.

The port budgets are timed against ``clk_port``, a virtual clock that stands for the registers of the neighbouring unit. In the slice those registers sit behind a tree of their own, as late as ours, but a unit laid out alone has only its own tree, which the port budgets would otherwise not see. Its source latency of 370 ps is the middle of the latency range of the tag pipeline's first unit layout (234 ps to 507 ps), and it was fixed before the second layout round. While ``clk`` is ideal it carries the same 370 ps, so synthesis and placement time the ports exactly as without the virtual clock. Once the tree is built, the registers see their real tree and the ports keep the 370 ps. The value is written once, in ``syn/constraints.sdc``.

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

The clock is met in the report, and ``make synth`` passes. After the port clock of the unit layouts was added to the constraints (see Constraints), ``make synth`` gave +97.9 ps worst report slack, 490,054 cells and 66,887 registers on the RTL of the unit layouts. On the final RTL of this round, with the compaction and pool changes, ``make synth SYNTH_THREADS=3`` gave +103.2 ps, 491,179 cells, 67,093 registers and a period of 1,512 ps by the layout estimate. The worst report path runs from the eviction pool's turn register (``u_tag_pipe.u_pool.turn_q``) through the compaction engine into the background write data register of a bank (``u_data_ctrl.g_bank[2].u_bank.bg_wdata_q``), which the data controller now loads a cycle ahead of the sub-array access. The layout estimate puts its latest path from the T3 plan of the tag pipeline (``u_tag_pipe.t3_plan``) through the announced foreground access into a sub-array enable register of a bank (``sub_en_q``). The run before the changes that register the ports and the sub-array decode (the figures of the first layout round) had +92.2 ps in the report, 489,605 cells and 64,918 registers.

With 16 R slots in the front end, the engine turn wait of every source and the early release of a compacting set's held requests, ``make synth SYNTH_THREADS=2`` gave +47.7 ps in the report, 516,631 cells, 71,457 registers and a period of 1,547 ps by the layout estimate. The worst report paths run from the request table's state (``u_frontend.u_table.state``) into the R data register (``u_frontend.u_rret.s_axi_rdata``), whose select now spans 16 slots, and into the background write data of a bank. The layout estimate puts its latest path from the T3 operation of the tag pipeline (``u_tag_pipe.t3_op``) into the data controller's stall register (``u_data_ctrl.stall_q``).

With the compaction lock taken without a pipeline operation and operations passing placements of their set in the tag pipeline, ``make synth SYNTH_THREADS=3`` failed with −133.4 ps in the report, on paths from the write-back buffer's free count (``u_wb_buf.free_count_q``) through the eviction pool check of T3 and the announced foreground access into the background write data of a bank. With the four changes below alone it gave +114.2 ps (517,796 cells), with its worst path from the compaction port's row register (``u_compactor.u_port.row``) into the same write data.

On the RTL that added the partial writes that pass a lock and the compaction engine's early packing, ``make synth SYNTH_THREADS=3`` gave +72.7 ps in the report with no negative slack, 519,065 cells, 71,605 registers and a period of 1,501 ps by the layout estimate. The worst report path runs from the T3 plan of the tag pipeline (``u_tag_pipe.t3_plan``) through the announced access and the compaction engine's steering into the background write data of a bank (``u_data_ctrl.g_bank[0].u_bank.bg_wdata_q``). The layout estimate puts its latest path from the T3 operation (``u_tag_pipe.t3_op``) into a sub-array enable register of a bank (``sub_en_q``). The run before the placement derived the op's dirty victims from those of every way, the same logic written twice, gave +44.1 ps (522,200 cells), with its worst path in the front end from an error flag of the request table into the read address of the W buffer's payload macros.

On the RTL whose front end takes the W buffer line at a write's first W beat, accepts AR and AW in the order offered and sends the woken operations of a compacting set in age order, ``make synth SYNTH_THREADS=2`` gave +78.3 ps in the report with no negative slack, 521,083 cells, 72,337 registers and a period of 1,534 ps by the layout estimate. The worst report path runs from the T3 operation of the tag pipeline (``u_tag_pipe.t3_op``) into the background write data of a bank (``u_data_ctrl.g_bank[0].u_bank.bg_wdata_q``). The layout estimate puts its latest path from the T3 plan (``u_tag_pipe.t3_plan``) into a sub-array enable register of a bank (``sub_en_q``).

On the current RTL, whose data controller selects its read data by groups of 16 sub-arrays and registers the rotated read return line, ``make synth SYNTH_THREADS=4`` gives +71.3 ps in the report with no negative slack, 528,945 cells, 72,849 registers and a period of 1,526 ps by the layout estimate. The worst report path runs inside the front end, from a request table flag (``u_frontend.u_table.is_write``) into the issue register's ``issue_wbuf``. The layout estimate puts its latest path from the T3 plan (``u_tag_pipe.t3_plan``) into a sub-array enable register of a bank (``sub_en_q``). Plain ``make synth``, which takes both blocks and as many threads as the machine has cores, gave +28.9 ps in the report on the same RTL and the register block's read data reset, with 527,154 cells, 72,849 registers and a period of 1,479 ps by the layout estimate, on 8 cores. Its worst report path runs from the request table's state (``u_frontend.u_table.state``) into the R data register (``u_frontend.u_rret.s_axi_rdata``). The controller gave +383.3 ps with 375,909 cells in the same run. Synthesis results move by tens of picoseconds from run to run (see Line storage).

The announced foreground access crosses the tag pipeline, the compaction engine and the data controller, so only the whole-slice synthesis times it whole. We keep it short in four places:

* The write-back buffer registers its free-entry flag from the entries of the next cycle, so T4's wait for an entry starts at a register.
* In T3 the first victim is found in every way, and the op's way, which comes late from T2, selects one last.
* A missing run or a refusal of the eviction pool clears only the valid of the announced access. The pool check, which reads the write-back buffer's free count, and the outcome of the first fit therefore do not choose between a victim and the own access.
* The first fit has its own free map register, and the row ahead of a passing op is chosen as the op enters T3.

Builds of unchanged logic differ by up to 100 ps.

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

``make pnr`` lays out both blocks unit by unit, and this section covers the slice (the controller's layout is under Controller layout). The whole slice has about 490,000 cells and 420 macros at full size, far past the 40,000 cells above which a block is laid out at a reduced size or unit by unit, and its set count moves few cells (see Whole-slice layout below). Every unit that ``coo_llc`` instantiates is therefore synthesized, placed and routed on its own, and its routed netlist is checked against its RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Layout top
     - Size
     - Macros
   * - ``coo_data_ctrl``
     - ``coo_data_ctrl_flat``
     - 1,024 sets
     - 256 ``fakeram_256x128``
   * - ``coo_tag_pipe``
     - ``coo_tag_pipe_flat``
     - 512 sets
     - 40 ``fakeregfile_128x64``
   * - ``coo_frontend``
     - ``coo_frontend_flat``
     - full
     - 36 ``fakeregfile_32x46``
   * - ``coo_mshr``
     - ``coo_mshr_flat``
     - full
     - 36 ``fakeregfile_32x46``
   * - ``coo_compactor``
     - ``coo_compactor_flat``
     - full
     - none
   * - ``coo_wb_buf``
     - ``coo_wb_buf_flat``
     - full
     - 12 ``fakeregfile_32x46``
   * - ``coo_compress_unit``
     - ``coo_compress_unit_flat``
     - full
     - none
   * - ``coo_decompressor``
     - ``coo_decompressor_flat``
     - full
     - none
   * - ``coo_axi_master``
     - ``coo_axi_master_flat``
     - full
     - none
   * - ``coo_regs``
     - ``coo_regs_flat``
     - full
     - none

The tag pipeline is laid out at 512 sets (``COO_SET_W`` defined as 9), which halves its tag and free-map arrays from 80 macros to 40, because its first run at full size did not route (see Unit results). Every other unit is laid out at full size. The data controller keeps its 256 sub-array macros at any set count, so a smaller size would not help it.

Flat-port wrappers
~~~~~~~~~~~~~~~~~~

The units connect through SystemVerilog interfaces, and synthesis does not take an interface port on its top module. Each unit is therefore laid out behind a wrapper in ``syn/units`` (listed in ``syn/units/units.f``), which holds only the unit's interface instances and the unit itself. Every interface signal that the unit reads or drives becomes a port named after the interface and the signal (``fg_next_req``, ``status_lock_set``). The status interface has several drivers in the slice, so each wrapper drives the status fields of its own unit and takes the others as inputs. The wrappers are not part of the product and are never simulated.

Flow
~~~~

One config, ``syn/config.mk``, takes the unit from the make variable ``PNR_UNIT`` and lays out ``<unit>_flat`` with the stock OpenROAD flow for ASAP7, at the slow (WC) and fast (BC) corners. Every unit takes the same ``syn/constraints.sdc`` as ``make synth``, so every port of every unit has the same 30% and 5% budgets against ``clk_port`` (see Constraints). A path that crosses units is only checked whole by ``make synth`` at full size.

The floorplan depends on the unit:

* ``coo_regs`` and ``coo_axi_master`` have more port bits than their cells have edge, so their core is fixed at 46 um x 46 um, set by the pins (about 0.1 um of edge per pin on M4 and M5).
* The placement scripts of the tag pipeline and the controller keep every macro 0.096 um (two M4 tracks) from its neighbours, above and below in its column and back to back between columns. The gap covers the 72 nm that wide M4 needs between the supply stripe at the edge of ``fakeregfile_128x64`` and the obstruction of the next macro. The router's DRC check does not mark every fault between abutting macros and only warns about them, so no two macros may abut. The data controller's script keeps the same gap between columns that stand back to back, and a wider one within its columns (see below).
* ``coo_data_ctrl`` has a fixed core of 844 um x 748 um and its macros are placed by ``syn/place/coo_data_ctrl.tcl``. The macros stand in 32 columns of eight, eight columns to a bank. Macro pins sit on one long edge, so the columns are paired pins to pins around a channel of 18 um and stand back to back between channels. The 16 macros around one channel form one group of the bank's read select (see the unit's note under Unit results), and consecutive sub-arrays face each other across the channel, because the first gates of the select join neighbouring sub-arrays. A channel carries the bank buses, the 2:1 port selects in front of the macro pins and its group's read select, and a row of 14 um is left between the 2 um row halos so that the channel still gets tap cells. The macros of a column stand 0.96 um apart, and columns that stand back to back 0.096 um apart as in the other column floorplans, because the lowest signal pin of ``fakeram_256x128`` lies 0.048 um above its edge and a macro right below it leaves that pin's wire too little room on M4. A middle channel of 48 um splits every column in two for the bank registers, the select among the groups and the read return.
* ``coo_tag_pipe`` has a fixed core of 356 um x 256 um. Its macros are placed by ``syn/place/coo_tag_pipe.tcl`` in three full-height columns at each side of the core, a pair pins to pins around a channel and a third column back to back with the pair and facing the logic. Ports are placed only on the top and bottom edges between the columns (240 um of each), on M5 and M7, because their 7,198 bits do not fit on M5 alone. The core is wider than the cells need to give the ports that edge. Before global routing, ``syn/place/macro_pin_edges.tcl`` blocks the V3 and V4 cut layers along the pin edge of every macro, from the macro's M4 obstruction to 0.2 um outside it, so that every macro pin is reached by an M4 wire from outside the macro (see the unit's note).
* The other units take ``CORE_UTILIZATION`` 40 (35 for the front end) with the macros placed by the flow's macro placer, and every unit uses ``PLACE_DENSITY`` 0.60 but the tag pipeline (0.45).

Hooks around the flow's steps are written in OpenROAD's commands and kept in ``syn``. The reset is one unbuffered net to every register until placement buffers it, so a hook after synthesis sets a false path from ``rst_n`` to keep it out of timing-driven placement, and a hook before the clock tree takes it back. The clock tree step writes the constraints that every later step reads, so from the clock tree on the reset is timed at both corners like any other input, through hold repair, routing and the final reports. No step between the floorplan and the clock tree writes constraints of its own, so a hook there would lose the change. After the clock tree, ``syn/hold_repair.tcl`` repairs hold once more with a cap of 60% on the added buffers. A unit whose tree is shorter than the 370 ps of ``clk_port`` needs long delays behind its register-driven outputs, and the flow's own repair stops at 20% and leaves them open. Every hold repair works to a margin of 20 ps (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``), the flow's own after the clock tree and after global routing as well as the hook's, because routing took up to 11.5 ps from outputs that the repairs had left at 0 ps. The margin is in every run with the reset timed. The MSHR file and the compaction engine are repaired to 40 ps instead, as the controller's units are, because routing took about 22 ps and 24 ps from their outputs. The front end is repaired to 50 ps and the tag pipeline to 60 ps, because their register-driven outputs lost 30 ps to 45 ps between global routing and the extracted layout at BC (see Unit results). The controller's metadata pipeline is repaired to 60 ps as well (see Controller layout). The data controller keeps the 20 ps margin and is also repaired to a setup margin of 100 ps (``SETUP_SLACK_MARGIN``), which its hold repairs keep as well, the hook's included. Its tree reaches the registers about 280 ps after ``clk_port`` at WC, so hold pads every input, and the pads behind its write data rotation lie on the path of the rotation's select, which lost 78 ps between global routing and the extracted layout. At the end of the flow, ``syn/final_checks.tcl`` writes the cell, floorplan, routing and timing figures after extraction, counts the nets without wires (every net but the supplies, clock nets included), checks the wiring, runs a DRC check of the final layout and reports the worst path to 300 endpoints of each path group and corner. It also reports the worst setup and hold path from ``rst_n`` at each corner, runs ``check_setup`` on the constraints and writes the constraints in force with ``write_sdc``.

Checks
~~~~~~

``syn/layout_report.py`` reads these reports and the router's own DRC report, prints the figures of the unit, and fails on any of the following:

* a missing report or section, or a line it cannot read
* an unrouted net or a wiring fault
* a DRC violation after routing or on the final layout
* negative setup or hold slack at either corner, on any path or on the paths from ``rst_n``, where a slack printed as −0.0 counts as negative
* a corner with no timed path from ``rst_n``
* any line in the ``check_setup`` report, such as a port without a minimum or maximum delay, an endpoint that is not timed or a register without a clock
* a constraint in force at the end that differs from those the flow read at its start (``1_synth.sdc``)
* a clock on a port that is still timed as ideal
* a layout timed without extracted parasitics, which the flow falls back to when it has no extraction rules and which leaves no ``6_final.spef``

The clock tree propagates ``clk``, which drops its ideal latency, and the reset is timed again from the clock tree on. These are the only changes to the constraints that the check expects, so a changed clock, port delay or latency and an added exception all fail.

The routed netlist of the unit is then proved equal to the unit's RTL (the wrapper and the unit at the same size) by the equivalence checker, from the end of one reset cycle, with the inner stages of the unit's synthesis as hints. A difference, an undecided proof, a time-out (``PNR_EQ_SECONDS``, 30 minutes by default) and a report that does not give a full proof of every compared output all fail.

We ran ``make pnr-unit-coo_regs``, ``make pnr-unit-coo_axi_master`` and ``make pnr-unit-coo_tag_pipe`` with these checks, and all three passed. Every other unit's figures below come from runs before ``check_setup``, the comparison of the constraints and the count of clock nets were added, and those units have not been laid out again since.

Without ``BLOCK``, ``make pnr`` takes both blocks. It first checks that every unit that a top instantiates is named in its block's list (``llc_PNR_UNITS``, ``mcc_PNR_UNITS``), and then runs ``make pnr-unit-<unit>`` for the units of both blocks in one pool, the longest first. A unit that both blocks hold (the decompressor) is laid out once, from the slice's sources. Each flow takes ``PNR_UNIT_CORES`` threads (2 by default), and as many run together as fit into ``PNR_CORES``, which defaults to the machine's cores. A unit's run writes its result to ``build/pnr/<unit>/result``, and a step that fails does not stop the later steps that do not need its output. ``make pnr`` then synthesizes each whole block (``make pnr-synth``), the slice at 512 sets and the controller at full size, and runs the block's netlist suites (``gl_smoke`` and ``gl_mcc_smoke``, described in ``doc/verification.rst`` and Cooma-MCC verification) on that netlist. They always run under the simulator from unknown values with every test, whatever ``SIM`` and ``TEST_FILTER`` say, and a skipped test fails. ``make pnr`` prints the result of every unit and fails if any unit or suite failed. ``BLOCK=llc`` or ``BLOCK=mcc`` takes one block. The steps of one unit also run alone as ``make pnr-synth-<unit>``, ``pnr-layout-<unit>``, ``pnr-report-<unit>`` and ``pnr-eq-<unit>``.

Synthesis and the equivalence check take the macros of ``SYNTH_MACRO_LIBS`` in the Makefile, and the router those of ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` in ``syn/config.mk``, so new macros are added in those two places only. A unit is added to the layout with a wrapper in ``syn/units``, its line in ``syn/units/units.f`` and its name in ``llc_PNR_UNITS`` of the Makefile.

Unit results
~~~~~~~~~~~~

Every figure below comes from one run of plain ``make synth`` and then plain ``make pnr`` on a clean checkout of the current RTL, on a machine of 8 cores, so ``make pnr`` ran four layouts at once on two threads each. Every unit of both blocks went through synthesis, layout, the report check of Checks (with ``check_setup`` and the comparison of the constraints) and the equivalence check with the reset timed from the clock tree on, and every one passed. Cells count the standard cells of the final layout with the buffers that layout added, and without fill and tap cells. Area counts standard cells and macros, and utilization divides it by the core. Slacks are those of the final layout after extraction, and DRC counts the router's own report and a DRC check of the final layout. The figures of every unit but the data controller and the register block are the same as in the earlier runs of ``make pnr-unit-<unit>`` on the same RTL and settings. The data controller had +59.3 ps of setup at WC and +20.9 ps of hold at BC in a run with 4 threads, before its back-to-back columns were set apart, and the register block changed with the reset of its read data register. The third table gives the worst path from ``rst_n`` at each corner.

.. list-table::
   :header-rows: 1

   * - Unit
     - Standard cells
     - Macros
     - Area (um²)
     - Core (um)
     - Utilization
   * - ``coo_data_ctrl``
     - 198,651
     - 256
     - 381,452
     - 844 x 748
     - 60%
   * - ``coo_tag_pipe``
     - 76,597
     - 40
     - 19,590
     - 356 x 256
     - 22%
   * - ``coo_frontend``
     - 266,602
     - 36
     - 37,502
     - 316 x 316
     - 38%
   * - ``coo_mshr``
     - 48,863
     - 36
     - 9,522
     - 145 x 145
     - 45%
   * - ``coo_compactor``
     - 123,957
     - 0
     - 15,798
     - 188 x 188
     - 45%
   * - ``coo_wb_buf``
     - 8,640
     - 12
     - 2,223
     - 72 x 72
     - 43%
   * - ``coo_compress_unit``
     - 18,563
     - 0
     - 2,308
     - 71 x 71
     - 46%
   * - ``coo_decompressor``
     - 21,473
     - 0
     - 2,561
     - 76 x 76
     - 44%
   * - ``coo_axi_master``
     - 7,398
     - 0
     - 778
     - 46 x 46
     - 37%
   * - ``coo_regs``
     - 2,392
     - 0
     - 229
     - 46 x 46
     - 11%

.. list-table::
   :header-rows: 1

   * - Unit
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC violations
     - Equivalence
   * - ``coo_data_ctrl``
     - +24.5
     - +69.5
     - +595.7
     - +17.9
     - 0
     - equal
   * - ``coo_tag_pipe``
     - +141.2
     - +103.3
     - +432.7
     - +10.6
     - 0
     - equal
   * - ``coo_frontend``
     - +179.4
     - +90.1
     - +596.4
     - +6.0
     - 0
     - equal
   * - ``coo_mshr``
     - +213.8
     - +87.9
     - +494.4
     - +17.2
     - 0
     - equal
   * - ``coo_compactor``
     - +12.5
     - +79.6
     - +368.9
     - +6.8
     - 0
     - equal
   * - ``coo_wb_buf``
     - +299.6
     - +79.0
     - +530.3
     - +18.7
     - 0
     - equal
   * - ``coo_compress_unit``
     - +570.6
     - +63.2
     - +662.7
     - +13.1
     - 0
     - equal
   * - ``coo_decompressor``
     - +614.9
     - +54.9
     - +683.6
     - +10.0
     - 0
     - equal
   * - ``coo_axi_master``
     - +595.2
     - +74.6
     - +674.4
     - +12.6
     - 0
     - equal
   * - ``coo_regs``
     - +1,002.8
     - +78.3
     - +981.6
     - +19.8
     - 0
     - equal

Reset paths, measured in the same runs:

.. list-table::
   :header-rows: 1

   * - Unit
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - ``coo_data_ctrl``
     - +154.6
     - +412.3
     - +631.3
     - +366.7
   * - ``coo_tag_pipe``
     - +324.6
     - +197.8
     - +677.2
     - +302.3
   * - ``coo_frontend``
     - +269.8
     - +192.5
     - +628.1
     - +292.7
   * - ``coo_mshr``
     - +621.0
     - +271.3
     - +798.4
     - +358.7
   * - ``coo_compactor``
     - +196.8
     - +242.4
     - +480.1
     - +327.1
   * - ``coo_wb_buf``
     - +586.7
     - +224.1
     - +783.7
     - +337.7
   * - ``coo_compress_unit``
     - +1,187.5
     - +134.2
     - +1,073.7
     - +293.3
   * - ``coo_decompressor``
     - +1,220.3
     - +125.9
     - +1,089.2
     - +288.1
   * - ``coo_axi_master``
     - +1,154.4
     - +172.6
     - +1,058.4
     - +309.1
   * - ``coo_regs``
     - +1,020.2
     - +139.4
     - +986.1
     - +299.4

Notes on the units:

* ``coo_regs``, ``coo_decompressor``, ``coo_compress_unit``, ``coo_axi_master`` and ``coo_wb_buf`` meet every check with the reset timed and the 20 ps hold margin. The tightest hold slacks (+10.0 ps to +20.9 ps at BC) are on register-driven outputs, which the hold repair after the clock tree pads to the 370 ps of ``clk_port``, and routing takes part of the 20 ps margin from them. The AXI master had missed hold at BC by 40.4 ps on ``m_axi_wdata`` in a run before the hold repair hook, and meets it now with +12.6 ps on ``m_axi_araddr[31]``.
* ``coo_mshr`` meets every check on the current RTL with a hold margin of 40 ps, with +17.2 ps hold at BC on the register-driven output ``status_mshr_busy[15]`` and +213.8 ps setup at WC on its T1 lookup (``pipe_lookup_addr[10]`` to ``pipe_lookup_full``). The routed netlist was made before the status interface gained the compaction's ``lock_reads`` bit, which the MSHR file does not read, and was proved equal to the current RTL. With the 20 ps margin of the other slice units, routing took about 22 ps from such an output (``fill_err_addr[3]``), and a run on the RTL before the 16 R slots missed hold at BC by 1.8 ps while every other check, the reset paths included, was met.

  The three runs before had not routed, and the cause lay in ``fakeregfile_128x64``. Its signal pins sit on M4 at one long edge, and its M4 supply stripes end 0.052 um outside its M4 obstruction, next to the pins. The shorts and spacing faults lay where the router had entered a pin by a via and extended the pin wire by the 0.083 um that the minimum area of M4 needs, towards the inside of the macro and across the stripe ends. The third run, with the same floorplan, stopped after four iterations with 6,206 violations, 5,906 of them within 0.5 um of a macro pin edge and 4,303 on M4 (2,177 metal spacing, 1,424 end-of-line keep-out and 826 shorts among them). The blockages keep V3 and V4 out of a band from the obstruction to 0.2 um outside each pin edge, so every pin is reached by an M4 wire that comes in from outside and has the minimum area by itself. A test block of four such macros in two facing columns showed the same faults (818 violations at the pin edges, 164 of them shorts to the stripes). M4 blockages over the strip between the pins and the obstruction made it worse (3,355 violations), because the wire was still extended inwards, and the via blockages routed it clean. The first run with the blockages ended global routing with the figures of the third run (35 tracks of overflow, +102.1 ps setup at WC and +25.6 ps hold at BC). The router leaves out 252 places where a supply via of the grid between M4 and M5 lies in a band, because a blockage is no metal, and the DRC check of the final layout finds no violation.

  A first run with the blockages and the 20 ps margin also routed clean, and its routed netlist was proved equal, but it missed hold at BC by 8.2 ps on 63 register-driven outputs (``engine_handoff_op[10]`` the worst, the others bits of ``engine_handoff_op``, ``fg_next_req``, ``mshr_alloc_data``, ``fg_req``, ``engine_handoff_tags``, ``res_res`` and ``res_set_tags``). Those outputs had kept the 20 ps margin after global routing, so the extracted layout took 28 ps or more from them. The 50 ps margin added about 5,200 cells (61,341 against 56,111) and cost 0.3 ps of setup at WC. In the final run the worst setup slack at WC was +4.0 ps after the clock tree and +103.9 ps after global routing, and hold at BC was +50.0 ps after global routing.

  The script takes its bands from the placed macros and their masters, wherever a supply shape of a macro reaches past its obstruction on the pin layer, so it applies unchanged to the controller's metadata pipeline, which has the same macro and the same faults and routes clean with it (see Controller layout). Of the earlier runs, the first, at full size with 80 macros placed by the flow's macro placer, had stopped in detailed routing with 11,904 violations at the same edges, and the second failed in global routing, because 4,099 nets, most of them port nets, had to cross the columns on M6.
* ``coo_compactor`` meets every check on the current RTL with a hold margin of 40 ps (``make pnr-unit-coo_compactor PNR_UNIT_CORES=3``, about 30 minutes with synthesis and the equivalence check on a loaded machine), with +12.5 ps setup at WC and +6.8 ps hold at BC on the register-driven output ``engine_op_op[296]``. The latest path is still the steering of the background port around the next foreground access, from the access that the tag pipeline announces to the write data (``engine_next_sub_base[0]`` to ``bg_next_wdata[395]``). The port takes the announced access itself and forms its two sub-array sums, for the start row and the row after it, and compares them with the picked row's sub-array, which comes from registers. The set buffer reads the write data of both candidate rows of every bank, so the compare only chooses between two ready words at the end. The requests of the port are the same in every cycle as before. The final layout has 123,957 cells. The run before the engine's packing kept pace with its read pass met every check with +5.9 ps setup at WC and +5.6 ps hold at BC (122,736 cells), and a first run of the two-candidate steering, before the engine locked the set without a LOCK operation, with +18.5 ps and +2.8 ps (120,343 cells, against 117,666 before that change).

  On the current RTL the unit's synthesis (``make pnr-synth-coo_compactor``) puts the layout estimate at 1,722 ps with −2.5 ps in the report (102,993 cells), and the layout meets setup with the 12.5 ps above. On the RTL before the early packing it gave 1,682 ps and +96.6 ps (103,333 cells). Before the change it missed the clock by 67 ps by the estimate and by 27.2 ps in the report (101,970 cells), and its layout missed setup at WC by 88.9 ps on the same path, the reset's setup by 16.4 ps through the same steering and, with the 20 ps margin, hold at BC by 3.2 ps on three outputs of the engine's operation that lost about 24 ps after global routing. Two runs on older RTL had missed on that path as well, by 81.0 ps and, with a late select of the background request, by 43.2 ps. That late select was left out of the product, because ``make synth SYNTH_THREADS=2`` of the whole slice failed by 12.8 ps with it (see Timing at the unit boundaries). The 12.5 ps left on the current RTL are small against the spread of synthesis from build to build, so a change on this path needs the unit laid out again.

* ``coo_frontend`` meets every check on the current RTL with a hold margin of 50 ps (``make pnr-unit-coo_frontend PNR_UNIT_CORES=4``, 11 minutes with synthesis and the equivalence check), with +6.0 ps hold at BC on the register-driven output ``s_axi_rid[6]`` and +179.4 ps setup at WC from the input ``ans_tag_id[4]`` into the used flags of the R slots (``u_rret.used``), with 266,602 cells. This RTL takes the W buffer line at a write's first W beat, accepts AR and AW in the order offered and sends the held commits of a compacting set first, in age order. A run on the same RTL with a retry at the release for operations refused for their own busy engine, which was then dropped, had +12.0 ps hold at BC and +202.5 ps setup at WC (260,239 cells). The run before it had +23.8 ps hold at BC on ``write_req_req[501]`` and +185.8 ps setup at WC from the input ``s_axi_araddr[37]`` into the line block of the dependency registers (259,378 cells). The run before partial writes passed a lock had +11.6 ps hold at BC and +157.1 ps setup at WC, and a run on the RTL before the read hold of ``lock_reads`` +12.3 ps and +211.2 ps. With the 20 ps margin of the other slice units the same netlist missed hold at BC by 4.8 ps on 26 register-driven outputs (``commit_op_op[314]`` the worst, the others bits of ``commit_op_op``, ``s_axi_rdata`` and ``write_req_req``). Those outputs had +27.3 ps after global routing and carry no hold buffer (a register, an inverter and the output buffer), so the extracted layout took about 32 ps from them at BC. Two runs on older RTL with 8 R slots had missed the same way, by 11.5 ps without a margin and by 10.9 ps with 20 ps. The hold buffers of the higher margin add about 12,800 cells (256,617 against 243,858) and cost 8.5 ps of setup at WC.

* ``coo_data_ctrl`` meets every check at full size (1,024 sets, all 256 macros) as one layout, with the floorplan under Flow, the 20 ps hold margin and the 100 ps setup margin. In the run of plain ``make pnr`` setup at WC is +24.5 ps from the rotation select of the next request (``fg_next_req[523]``) into a bank's write data register (``fg_wdata_q``), and hold at BC is +17.9 ps from the pass-through register into the return register (``pass_data_q`` to ``ret_data_q``). The layout has 198,651 standard cells, most of the added ones hold buffers, because the tree reaches the registers about 650 ps after the clock source at WC and about 410 ps at BC, while the ports run on the 370 ps of ``clk_port`` at both corners. The unit took about 50 minutes with synthesis and the equivalence check, on two threads beside three other layouts. An earlier run with 4 threads (``make pnr-unit-coo_data_ctrl PNR_UNIT_CORES=4``, 19 minutes with synthesis and the equivalence check, with a peak of 7.3 GB in detailed routing), before the back-to-back columns were set apart, had +59.3 ps of setup at WC and +20.9 ps of hold at BC with 192,936 cells. Synthesis gives 104,415 cells with 4,319 registers. In that run global routing ended with 315 tracks over the adjusted capacity, each on an edge with free tracks, and detailed routing went from 39,163 violations to none in nine iterations.

  Each bank selects its read data within every group of 16 sub-arrays, the two columns around one channel, and then among the four groups. The group selects are kept as nets (``fg_group_rdata``, ``bg_group_rdata``), because synthesis otherwise builds one AND-OR tree over all 64 sub-arrays, whose first gates join neighbouring columns and whose partial sums cross the channels. We routed the placed unit globally without timing, outside the make flow. With that tree the route began with 3.6 million tracks of overflow and kept 81,000 after 19 rounds, in one channel of each bank. With the grouped select, the facing sub-arrays and the middle channel of 48 um it kept 435 after 10 rounds, each on an edge with free tracks. The read return line is rotated in the cycle of the macro read and registered (``ret_line_q``), from the values that the banks' output registers and the return registers take at that edge, so the ``rd_ret_ret`` outputs leave from registers (+378.1 ps at WC). Rotated behind the banks' registers, they missed setup by 135.5 ps after the clock tree. Neither change moves a cycle at the unit's ports.

  The run before the setup margin met every other check, but missed setup at WC by 7.5 ps on the same path from ``fg_next_req[523]``, behind 30 hold buffers. The run before the macros of a column stood apart left 192 metal spacing violations on M4, one at the lowest pin of every macro with a macro right below it.

The same pattern sets the tightest hold slack of every unit. ``clk_port`` has one latency at both corners, while a tree at BC reaches its registers in about half the time it takes at WC (177 ps against 370 ps in ``coo_axi_master``). A register-driven output therefore needs about 40 ps of added delay at BC to meet the 5% minimum budget (276 ps after the edge), which is pessimistic, because the neighbouring unit's tree would be faster at BC too. A latency per corner would remove that pessimism, and the one SDC gives none.

Timing at the unit boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A path from an input to an output of one unit keeps 40% of the period (750 ps) for its logic, because each side has given 30% to its neighbour. Three units have such paths. The MSHR file's T1 lookup (``pipe_lookup_addr`` to ``pipe_lookup_full``) meets with +213.8 ps, the write-back buffer's address check (``resv_check_addr`` to ``resv_check_hit``) with +299.6 ps, and the compaction engine's steering (``engine_next_sub_base`` to ``bg_next_wdata``) with +12.5 ps. No register was added at a unit boundary. The engine's write data select and the data controller's read select and read return were rebuilt for their layouts without a change of cycle (see the units' notes above), and no other RTL was changed for the unit layouts. A path that crosses units is checked whole by synthesis only. With the final constraints, ``make synth`` at full size passed with +97.9 ps worst report slack (490,054 cells, 66,887 registers, the layout estimate at 1,555 ps), and ``make pnr-synth`` synthesized the whole slice at 512 sets with +16.1 ps (489,593 cells). Its latest path by the layout estimate runs from the T3 plan of the tag pipeline into a sub-array enable register of the data controller, across two units.

With the compaction engine's late select of the second run, ``make synth SYNTH_THREADS=2`` failed with −12.8 ps worst report slack (489,154 cells, 67,093 registers, the layout estimate at 1,593 ps). The failing paths lie inside the front end, from the request table's state (``u_frontend.u_table.state``) into the R data register (``u_frontend.u_rret.s_axi_rdata``), which the change did not touch. The same command on the RTL without the change passed with +103.2 ps (491,179 cells, the layout estimate at 1,512 ps). Two nets of 16 and 17 loads on the failing path are driven by the smallest inverter with slews above 200 ps, which costs about 210 ps. We read the miss as the variation of the front end's report slack noted under Line storage, but ``make synth`` must pass, so the change was left out of the product.

With the write data chosen at the end instead (see the compaction engine's note), ``make synth SYNTH_THREADS=2`` passed with +9.5 ps worst report slack (516,243 cells, 71,457 registers, the layout estimate at 1,520 ps). Its 20 worst report paths run inside the front end, from the intake queue's head (``u_frontend.u_intake.queue_head``) into the request table's ``data_ready`` bits, and none ends in the compaction engine or in a bank's background write data.

Whole-slice layout
~~~~~~~~~~~~~~~~~~

Before the unit layouts, ``make pnr`` laid out the whole slice at 512 sets, the smallest set count the RTL takes, because the register block writes the set field of MAINT_CMD in two byte lanes split at bit 8. The reduction halves the tag and free-map arrays and the depth of the sub-arrays, but the cells sit in the request table, the W buffer, the MSHR and write-back data, the compaction buffer and the sub-array selects, none of which scale with the set count. The netlist kept about 490,000 cells and 380 macros, so the layout was far past the 40,000-cell limit. It left the flow after two rounds that did not close:

.. list-table::
   :header-rows: 1

   * - Figure
     - First round
     - Second round
   * - Cells after synthesis, macros included
     - 615,475
     - 489,835
   * - Core
     - 1,067 um x 1,067 um (``CORE_UTILIZATION`` 40)
     - 1,218 um x 1,218 um (``CORE_UTILIZATION`` 30)
   * - Worst setup slack after global routing (WC)
     - −846.9 ps
     - −317.1 ps, on a register-driven output port
   * - Worst hold slack after global routing
     - +16.5 ps (BC)
     - −0.8 ps
   * - Clock tree latency at the worst path
     - 966 ps
     - 1,156 ps
   * - DRC violations after detailed routing
     - 4,481
     - 6,033, nearly all in one region of 200 um x 200 um between macro columns
   * - Opens after detailed routing
     - 10
     - 25

Neither round wrote a routed netlist. The first round's synthesized netlist and its netlist after global routing were proved equal to the RTL at 512 sets, and the second round's netlist after global routing ended undecided after a one-hour budget. The failing paths of both rounds were fixed in the RTL (the R output register of the front end and the sub-array decode a cycle ahead), and what remained was the clock tree latency of a 1.2 mm core against the port budgets and a routing region that did not close, which the unit layouts avoid.

Compression controller
----------------------

The controller (``coo_mcc``) is synthesized flat and at full size by ``make synth BLOCK=mcc``, with the same cell libraries, macros, script and constraints as the slice. Its sizes are fixed in its package (32 request entries, 512 metadata entries in 128 sets of 4 ways, 8 MSHRs), and ``make synth`` defines no macro for it. The netlist, the log and the report of ``coo_mcc`` are written into ``build/synth/``, and ``syn/check_timing.py`` checks the report as it does for the slice.

The constraints of ``syn/constraints.sdc`` name only the clock port ``clk`` and otherwise take every input and output, so they fit the controller's ports as they are (the 8-bit slave IDs, the 6-bit master IDs and the APB port) and one file serves both blocks. The clock, the 30% and 5% port budgets and the fan-out limit are the ones in the table under Constraints, and the controller has no timing exception either. Synthesis gave no message on the constraints.

Controller results
~~~~~~~~~~~~~~~~~~

We ran ``make synth BLOCK=mcc SYNTH_THREADS=4`` on the controller as it was integrated, and it passed. No path failed, so no RTL was changed for timing. The table and the paths below are from that run. A second run, ``make synth BLOCK=mcc SYNTH_THREADS=3`` on the final RTL of this round (after the fixes of the pool class choice and the refill hold, and with the port clock of the unit layouts in the constraints), passed with +400.9 ps in the report, 374,792 cells, 69,533 registers and a period of 1,104 ps by the layout estimate, whose latest path runs inside the metadata pipeline from ``m3`` into ``m4_plan``. A third run, ``make synth BLOCK=mcc SYNTH_THREADS=2`` on the release RTL with VERSION 1.0 and the free-list count write fix, passed with +419.1 ps in the report, 375,694 cells, 69,533 registers, the same 4 + 34 + 12 macros and a period of 1,106 ps by the layout estimate, whose latest path runs from the count of the class 0 free list to the R data register of the front end.

A third run, ``make synth BLOCK=mcc SYNTH_THREADS=2`` after the free-list rule changes (a registered cap test for engine pushes, and set-up writes refused during a transfer), passed with +351.6 ps in the report, 373,988 cells, 69,546 registers and a period of 1,123 ps by the layout estimate. The worst endpoint of the report is a spill beat register of the allocator (``beat_data_q``), reached from the list's memory count through the spill size. The new path from a list's ``xfer_q`` to ``s_apb_pslverr`` has 384 ps of slack against the output budget.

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

Controller layout
~~~~~~~~~~~~~~~~~

``make pnr`` lays the controller out unit by unit together with the slice, and ``make pnr BLOCK=mcc`` takes the controller alone. The controller has about 375,000 cells at full size, far past the 40,000 cells above which a block is laid out unit by unit, so every unit that ``coo_mcc`` instantiates is synthesized, placed and routed on its own and its routed netlist is checked against its RTL. The controller has no size define, so every unit is laid out at full size.

.. list-table::
   :header-rows: 1

   * - Unit
     - Layout top
     - Cells after synthesis
     - Macros
   * - ``coo_mcc_meta``
     - ``coo_mcc_meta_flat``
     - 69,991
     - 34 ``fakeregfile_128x64``
   * - ``coo_mcc_frontend``
     - ``coo_mcc_frontend_flat``
     - 158,608
     - 12 ``fakeregfile_32x46``
   * - ``coo_mcc_repack``
     - ``coo_mcc_repack_flat``
     - 7,925
     - 4 ``fakeram_256x128``
   * - ``coo_mcc_datapath``
     - ``coo_mcc_datapath_flat``
     - 72,678
     - none
   * - ``coo_mcc_alloc``
     - ``coo_mcc_alloc_flat``
     - 35,106
     - none
   * - ``coo_compressor``
     - ``coo_compressor_flat``
     - 13,823
     - none
   * - ``coo_decompressor``
     - ``coo_decompressor_flat``
     - 17,698
     - none
   * - ``coo_mcc_axi_master``
     - ``coo_mcc_axi_master_flat``
     - 3,371
     - none
   * - ``coo_mcc_regs``
     - ``coo_mcc_regs_flat``
     - 5,787
     - none

The cells after synthesis (macros included) are those of ``make pnr-synth-<unit> BLOCK=mcc``, and the macro counts were read from the same netlists. They match the controller's synthesis: 34 ``fakeregfile_128x64`` in the metadata pipeline (8 for each way and 2 for the tags), 12 ``fakeregfile_32x46`` in the front end and 4 ``fakeram_256x128`` in the repack engine.

The wrappers follow the slice's (see Flat-port wrappers) and are listed in ``syn/units/coo_mcc_units.f``, apart from the slice's list, because each list is read with its own block's sources. The control interface (``coo_mcc_ctl_if``) has a driver in five units, so each wrapper brings out only the signals of its own unit's modport. Two units are shared with the slice:

* The controller instantiates ``coo_compressor`` directly, while the slice lays out ``coo_compress_unit``, which puts its three-way request arbiter in front of the compressor. The two layout tops differ in their logic and ports, so the compressor is laid out again behind ``coo_compressor_flat``.
* The decompressor is the same module in both blocks, it has no parameters, and the controller connects the same interfaces. It keeps the slice's wrapper ``coo_decompressor_flat``, and ``make pnr BLOCK=mcc`` synthesizes it from the controller's sources. Its figures below were measured on the controller as for every other unit, and they are the same as the slice's.

Floorplan
^^^^^^^^^

The three units with macros place them with ``syn/place/columns.tcl``. It puts the macros in a band along the bottom of the core, 10 um from its lower left corner, in columns of ``PNR_MACRO_ROWS`` in the order of their instance names, so that the macros of one array stay together. The columns are paired pins to pins around a channel of 18 um for their buses and stand back to back between channels, as in the slice's tag pipeline. Macros are kept 0.096 um apart in a column and between back-to-back columns, so that none abut (see Flow). The script refuses a macro count other than ``PNR_MACRO_COUNT`` and a band of mixed masters. No port is placed on the bottom edge under the band or on the side edges beside it (``PLACE_PINS_ARGS``), so no port net has to cross a column, which is what made the tag pipeline's second run fail in global routing.

The metadata pipeline's macros are the tag pipeline's ``fakeregfile_128x64``. Before global routing, ``syn/place/macro_pin_edges.tcl`` blocks the V3 and V4 cut layers along the pin edge of each of its 34 macros, as in the slice (see Flow), and its hold is repaired to a margin of 60 ps instead of the controller's 40 ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Core
     - Macro band
     - Ports kept off
   * - ``coo_mcc_meta``
     - 246 um x 246 um
     - 12 columns of 3, 209 um x 101 um
     - bottom edge, left and right edges up to 120 um
   * - ``coo_mcc_frontend``
     - 286 um x 286 um
     - 6 columns of 2, 91 um x 34 um
     - bottom edge up to 115 um, left edge up to 55 um
   * - ``coo_mcc_repack``
     - 156 um x 156 um
     - 4 columns of 1, 103 um x 84 um
     - bottom edge, left edge up to 105 um
   * - ``coo_mcc_axi_master``
     - 72 um x 72 um, set by its 2,682 port bits
     - none
     - none
   * - Other units
     - ``CORE_UTILIZATION`` 40
     - none
     - none

``make pnr`` runs ``make pnr-unit-<unit>`` for the controller's units in the same pool as the slice's, then ``make pnr-synth BLOCK=mcc`` and the controller's netlist suites (``gl_mcc_*``), and fails if any of them failed. ``make pnr BLOCK=mcc`` does the same for the controller alone, and ``make pnr BLOCK=llc`` runs every suite named ``gl_*`` except ``gl_mcc_*``. ``make pnr-synth BLOCK=mcc`` synthesizes the whole controller at full size for its netlist suite ``gl_mcc_smoke`` (Cooma-MCC verification, Netlist simulation). ``make pnr-unit-<unit>`` finds the block of its unit, so it needs ``BLOCK`` only for the decompressor, which takes the slice's sources without it. A controller unit is added with a wrapper, its line in ``syn/units/coo_mcc_units.f`` and its name in ``mcc_PNR_UNITS`` of the Makefile.

Results
^^^^^^^

Every figure below comes from the same run of plain ``make pnr`` as the slice's Unit results and is counted the same way. Every unit was laid out with the reset timed from the clock tree on, and its slacks include the paths from ``rst_n``. The figures are the same as those of the earlier runs of ``make pnr-unit-<unit>`` on the same RTL and settings.

.. list-table::
   :header-rows: 1

   * - Unit
     - Standard cells
     - Macros
     - Area (um²)
     - Core (um)
     - Utilization
   * - ``coo_mcc_meta``
     - 102,727
     - 34
     - 22,411.4
     - 245.9 x 245.7
     - 37.1%
   * - ``coo_mcc_frontend``
     - 173,661
     - 12
     - 24,450.3
     - 285.9 x 285.7
     - 29.9%
   * - ``coo_mcc_repack``
     - 12,787
     - 4
     - 7,016.6
     - 155.9 x 155.8
     - 28.9%
   * - ``coo_mcc_datapath``
     - 82,617
     - 0
     - 11,463.3
     - 163.9 x 163.9
     - 42.7%
   * - ``coo_mcc_alloc``
     - 39,120
     - 0
     - 4,848.6
     - 108.3 x 108.0
     - 41.5%
   * - ``coo_compressor``
     - 17,859
     - 0
     - 2,239.2
     - 69.7 x 69.4
     - 46.3%
   * - ``coo_decompressor``
     - 21,473
     - 0
     - 2,561.3
     - 76.2 x 76.1
     - 44.1%
   * - ``coo_mcc_axi_master``
     - 9,715
     - 0
     - 937.7
     - 71.9 x 71.8
     - 18.2%
   * - ``coo_mcc_regs``
     - 10,003
     - 0
     - 1,065.1
     - 43.3 x 43.2
     - 57.0%

.. list-table::
   :header-rows: 1

   * - Unit
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC violations
     - Equivalence
   * - ``coo_mcc_meta``
     - +385.5
     - +115.7
     - +585.3
     - +12.8
     - 0
     - equal
   * - ``coo_mcc_frontend``
     - +183.6
     - +85.1
     - +587.2
     - +5.9
     - 0
     - equal
   * - ``coo_mcc_repack``
     - +749.9
     - +87.5
     - +855.7
     - +13.6
     - 0
     - equal
   * - ``coo_mcc_datapath``
     - +207.2
     - +86.6
     - +485.2
     - +16.6
     - 0
     - equal
   * - ``coo_mcc_alloc``
     - +307.6
     - +86.8
     - +534.8
     - +27.2
     - 0
     - equal
   * - ``coo_compressor``
     - +714.7
     - +86.8
     - +1,088.0
     - +29.5
     - 0
     - equal
   * - ``coo_decompressor``
     - +614.9
     - +54.9
     - +683.6
     - +10.0
     - 0
     - equal
   * - ``coo_mcc_axi_master``
     - +511.3
     - +89.7
     - +638.1
     - +25.3
     - 0
     - equal
   * - ``coo_mcc_regs``
     - +545.5
     - +92.2
     - +648.3
     - +33.4
     - 0
     - equal

Reset paths, measured in the same runs:

.. list-table::
   :header-rows: 1

   * - Unit
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
   * - ``coo_mcc_meta``
     - +418.2
     - +250.7
     - +693.8
     - +342.8
   * - ``coo_mcc_frontend``
     - +437.9
     - +231.2
     - +705.5
     - +325.4
   * - ``coo_mcc_repack``
     - +872.2
     - +256.7
     - +909.9
     - +362.3
   * - ``coo_mcc_datapath``
     - +660.3
     - +222.1
     - +813.2
     - +331.1
   * - ``coo_mcc_alloc``
     - +564.1
     - +190.9
     - +770.5
     - +318.2
   * - ``coo_compressor``
     - +1,228.3
     - +132.4
     - +1,093.1
     - +290.1
   * - ``coo_decompressor``
     - +1,220.3
     - +125.9
     - +1,089.2
     - +288.1
   * - ``coo_mcc_axi_master``
     - +873.1
     - +188.2
     - +912.3
     - +322.0
   * - ``coo_mcc_regs``
     - +645.6
     - +212.8
     - +811.0
     - +333.0

Notes on the units:

* ``coo_mcc_meta`` meets every check with its macros 0.096 um apart, the via blockages and the 60 ps hold margin, and its routed netlist is proved equal. Hold at BC is +12.8 ps on the register-driven output ``trigger_trigger[419]``, and setup at WC is +385.5 ps from the input ``dn_r_id[2]`` into the fill error register (``u_fill.err_addr``), with 102,727 cells. Its reset paths are the controller's tightest, with +418.2 ps setup at WC into ``m2``. Global routing left 1,109 tracks of overflow on 1,034 gcell edges, none short of tracks, and detailed routing went from 7,653 violations to none in eight iterations (7,653, 1,961, 1,123, 979, 696, 9, 8 and 0). As in the tag pipeline, the router leaves out 126 places where a supply via lies in a band, and the DRC check of the final layout finds no violation. The power grid places no via between M4 and M5 at 132 places in the column at x = 186 um, where an M5 strap covers only the ends of the macros' M4 supply stripes, and the other straps over those macros connect the stripes. ``make pnr-unit-coo_mcc_meta PNR_UNIT_CORES=2`` took 9 minutes with synthesis and the equivalence check, with a peak of 2.1 GB in detailed routing.

  The previous run, with abutting macros, met every check with +7.3 ps hold at BC on ``trigger_trigger[844]`` and +414.4 ps setup at WC (103,193 cells, 521 tracks of overflow after global routing), and the router warned that 37 pairs of macros abut. A run before it with the blockages and the controller's 40 ps margin also routed clean and was proved equal, but missed hold at BC by 1.4 ps on ``dp_cmd_cmd[589]``, which has no hold buffer (a register, an inverter and the output buffer) and lost more than 41 ps between global routing and the extracted layout. The 60 ps margin added 16,194 cells (103,193 against 86,999), and the 40 ps run had +392.5 ps setup at WC. The two runs before the blockages had stopped in detailed routing with violations on M4 along the pin edges of the columns (348 after seven iterations, and 7,929 after two in a run that started the pin strips on the 144 nm grid), for the cause given in the tag pipeline's note (see Unit results).
* ``coo_mcc_frontend`` meets every check on the final RTL with the reset timed and its macros 0.096 um apart (+5.9 ps hold at BC on the register-driven output ``lookup_op[514]``, +183.6 ps setup at WC from the decompressor's line ``full_line_line`` into the R data register), with 173,661 cells, and its routed netlist is proved equal. Global routing left 18 tracks of overflow on 18 gcell edges, and detailed routing went from 20,273 violations to none in six iterations. ``make pnr-unit-coo_mcc_frontend PNR_UNIT_CORES=2`` took 15 minutes with synthesis and the equivalence check, with a peak of 3.2 GB in detailed routing. The previous run, with abutting macros, met every check with +4.1 ps hold at BC on the same output, +164.5 ps setup at WC and +338.5 ps reset setup at WC (177,336 cells), and the router warned that 10 pairs of macros abut. Before its output registers were reset it had two runs. The first routed clean and was proved equal (174,212 cells, +119.8 ps setup at WC) but missed hold at BC by 24.7 ps on the register-driven output ``lookup_op[530]``. Hold had been met after global routing and was lost with the parasitics of detailed routing. Before the second run, every controller unit but the shared decompressor was given a hold margin of 40 ps (``HOLD_SLACK_MARGIN`` in ``syn/config.mk``, which ``syn/hold_repair.tcl`` also takes), and the second run met every check, with 176,166 cells, +190.4 ps setup at WC and +0.8 ps hold at BC on ``s_axi_wready``. The runs on the final RTL, the last of them with the reset timed, were made because its RTL changed, with the config of the second.
* ``coo_mcc_repack`` meets every check with its macros 0.096 um apart, with +13.6 ps hold at BC on the register-driven output ``event_out_err[7]`` and 12,787 cells. ``make pnr-unit-coo_mcc_repack PNR_UNIT_CORES=2`` took 2 minutes. The previous run, with abutting macros, had +19.3 ps hold at BC on ``rp_dp_cmd[555]``, and the router warned that one pair of macros abut. Its first run, made before the hold margin, missed hold at BC by 3.0 ps on ``event_out_count[7]``.
* ``coo_mcc_datapath``, ``coo_mcc_alloc``, ``coo_compressor``, ``coo_mcc_axi_master`` and ``coo_mcc_regs`` meet every check. Their tightest hold slacks (+16.6 ps to +33.4 ps at BC) are on register-driven outputs, as in the slice. The register block's utilization rose to 57.0% with the hold buffers, against 40% when its core was set.
* Four units have paths from an input to an output, which keep 750 ps for their logic (see Timing at the unit boundaries). The data path's drain check (``rp_dp_drain_page`` to ``rp_dp_drain_busy``) meets with +207.2 ps at WC, the allocator's push ready (``fl_regs_cfg`` to ``pool_push_ready``) with +307.6 ps, the register block's count write (``s_apb_pstrb`` to ``fl_regs_count_wr_value``) with +545.5 ps and the AXI master's W ready (``m_axi_wready`` to ``data_dn_w_ready``) with +511.3 ps.
* ``coo_decompressor`` meets every check with the slice's hold margin of 20 ps, with the same figures as in the slice's layout (+10.0 ps hold at BC on ``full_out_line[104]``).

No RTL was changed for the controller's layout.
