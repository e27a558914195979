Cooma-LLC synthesis
===================

The slice is synthesized flat, at full size (1,024 sets), for ASAP7 at the slow corner. Standard cells are the RVT SS libraries that the platform uses, without the cells that the platform marks as not to be used. The RAM wrappers map every array over 4,096 bits to the platform's macros, and smaller arrays become flip-flops. The clock is the specification's 533 MHz and is never relaxed to make a result pass.

``make synth`` writes the netlist, the log and the report of ``coo_llc`` into ``build/synth/``. It then runs ``syn/check_timing.py`` on the report, which prints the worst setup slack, the cell count and the instance count of each macro. The check fails on negative setup slack, on a missing report section and on a line it cannot read. The tool that runs this step and its script are described in ``tools/README.rst``.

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
   * - Timing exceptions
     - none

The reset ``rst_n`` is synchronous and is timed like any other input. Hold is not checked in synthesis, so the minimum delays matter only for layout.

Results
-------

We measured the figures below with ``make synth`` on the RTL that carries the register block of this release.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, macros included
     - 400,263
   * - Registers
     - 79,361
   * - Cell area
     - 431,197 um²
   * - ``fakeram_256x128`` instances
     - 256
   * - ``fakeregfile_128x64`` instances
     - 80
   * - Worst setup slack in the report
     - −1,651 ps
   * - Worst setup slack against the layout estimate
     - −27 ps

``make synth`` fails on these results. The two slacks differ because the report times ideal clocks and gives wide nets no buffers, while the layout estimate adds buffers, wires and the clock tree. The report figure is the one the check reads. The estimate path (T2 to T3 placement) is the one that layout is most likely to miss.

Critical paths
--------------

The 20 worst paths of the report all end at the ``wd_in`` pins of the sub-array macros of one bank, so we also timed the worst endpoint of each unit in the same build. Depth counts the cells after the launching register.

.. list-table::
   :header-rows: 1

   * - Group
     - Startpoint
     - Endpoint
     - Slack (ps)
     - Depth
     - Cause in the RTL
   * - Sub-array write data
     - ``u_tag_pipe.t4_ret``
     - ``u_data_ctrl.g_bank[*].u_bank.g_sub[*]`` macro ``wd_in``
     - −1,651
     - 12
     - ``coo_data_bank`` chooses ``bg_wdata`` or ``fg_wdata`` for each of its 64 sub-arrays, and ``fg_wdata`` comes from T4 retire in the same cycle, so every bit drives 64 macro pins with no register between.
   * - Front end issue selection
     - ``u_frontend.u_table.state``
     - ``u_frontend.u_table.line_dep``
     - −502
     - 34
     - ``coo_fe_table`` decodes every entry state into ``pending_next`` and masks the 64-entry line match with it to build ``ar_line_row`` in one cycle.
   * - Tag pipeline T2 to T3
     - ``u_tag_pipe.t2_ahead``
     - ``u_tag_pipe.t3_plan``
     - −196
     - 48
     - ``t2_state`` forwards ``t3_state`` when ``t2_ahead`` is set, and ``coo_tp_decide`` then builds the whole ``t2_plan``, first-fit included, from it.
   * - R return
     - ``u_mshr.state_q``
     - ``u_frontend.u_rret.data``
     - −199
     - 34
     - The slot write enables of ``coo_fe_rret`` (``alloc``, ``alloc_fill``, ``byp_hit``, ``full_hit``) are decoded from MSHR fill state in the cycle that selects the 512-bit line.
   * - MSHR address pick
     - ``u_tag_pipe.t4_ret``
     - ``u_mshr.ar_addr_q``
     - −124
     - 28
     - ``coo_mshr`` picks ``ar_pick`` over the MSHRs that T4 has just updated and reads ``addr_q[ar_pick]`` in the same cycle.
   * - Write-back buffer
     - ``u_wb_buf.free_count_q``
     - ``u_frontend.u_rret.data``
     - −87
     - 38
     - The free count of ``coo_wb_buf`` reaches the same R return slot enables.
   * - Compaction engine
     - ``u_compactor.state``
     - ``u_frontend.u_rret.data``
     - −86
     - 34
     - The engine state reaches the same R return slot enables.
   * - Decompressor
     - ``u_data_ctrl.ret_info_q``
     - ``u_decompressor.gen_bdi[4].u_bdi.sum_q``
     - +81
     - 26
     - The base-plus-delta sums of ``coo_decomp_bdi`` follow the size decode of the read return.

Compression is disabled by a constant in this release, so synthesis removes the encoders of ``coo_compressor`` from the slice and keeps only the raw path (``s1_line`` and ``out_res``). We therefore synthesized ``coo_compress_unit`` and ``coo_decompressor`` alone, each in a wrapper with flat ports, under the same constraints and libraries.

.. list-table::
   :header-rows: 1

   * - Unit alone
     - Cells
     - Worst path
     - Slack in the report (ps)
     - Slack against the layout estimate (ps)
     - Depth
   * - ``coo_compress_unit``
     - 13,699
     - ``write_valid`` to ``u_compressor.gen_bdi[4].u_bdi.fit_q``
     - −70
     - +40
     - 32
   * - ``coo_decompressor``
     - 11,221
     - ``ret[310]`` to ``gen_bdi[3].u_bdi.sum_q``
     - −9
     - +17
     - 27

Both unit paths start at a port and so carry the 30% input budget, which is larger than what the slice gives them. In the compressor the arbiter grant (``write_grant``) selects ``in_req`` ahead of the encoder fit test of ``coo_comp_bdi``.
