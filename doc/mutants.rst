Mutants
=======

We measure the strength of the tests by planting one-line faults in copies
of the RTL and checking that the tests catch them. The slice and the
compression controller each have a share of 30 drawn rows. The faults are
listed in ``dv/mutants/mutants.tsv``, one row per mutant:

=========  ==================================================================
Column     Meaning
=========  ==================================================================
id         ``m`` and a number, never reused
unit       folder of the RTL under ``rtl/`` (``mcc/frontend`` for the
           controller's front end)
file       RTL file from the repository root
line       line number in that file
class      ``control`` (conditions and assignments of valid, ready, state
           and enables) or ``data``
old        text of the line before the change
new        text of the line after the change
suite      test suite that must catch the fault
filter     tests of the suite to run (``TEST_FILTER``), empty for all
=========  ==================================================================

Drawing
-------

``dv/scripts/draw_mutants.sh`` draws the lines with ``shuf`` from a fixed
random source, so the same files, seed and table give the same rows. Each
unit gets a share of the draws in proportion to its logic lines, and half of
the draws come from control logic. The fault of each line is picked from
``dv/mutants/operators.txt``, which lists every operator as a regular
expression and its replacement. A draw only appends rows and never takes a
line that already has one. A row leaves the table only when its line no
longer exists or its mutant does not build. Such a row is replaced by a draw
from its own unit, and ``-c control`` or ``-c data`` restricts that draw to
the class of the row it replaces.

Rows that have left the table:

=====  ================================================================
Row    Reason
=====  ================================================================
m031   Its line forced a background row request after the foreground had
       refused it. The compaction engine now steers its row requests
       away from the next foreground access, so that fallback and its
       line are gone. m034 and m035 were drawn from the data unit in
       its place.
m027   Its line set the pool need of a clean fill dropped with
       allocation disabled. Pool claims now count only operations that
       take pool entries, so nothing read that value and the line was
       removed. m036 was drawn from the tag pipeline in its place.
m025   Its line held every operation in T1 behind an allocating
       operation of its set in T2 or T3. Reads now pass placements that
       evict nothing, and the line was rewritten. m080 was drawn from
       the tag pipeline's control lines in its place.
m038   Its line loaded a refilled word into the free-list cache from the
       beat register by a computed offset. The allocator now selects each
       entry's word through its own multiplexer, so the line is gone.
       m078 was drawn from the allocator's control lines in its place.
=====  ================================================================

Eleven of the controller's drawn rows did not build. The simulator refuses
an enum-typed variable or field tied to ``'0`` without a cast, and an enum
name moved onto the value that another name of the same enum holds. The
draw reads no types, so such lines stay candidates. Each of these rows was
replaced by a draw of one row from its own unit and class, and a
replacement that did not build was replaced in turn.

.. list-table:: Controller rows that do not build
   :header-rows: 1

   * - Row
     - Unit and class
     - Fault
     - Drawn in its place
   * - m048
     - front end, control
     - ``'0`` into an enum-typed state
     - m067
   * - m053
     - meta, control
     - ``'0`` into an enum-typed field
     - m068
   * - m054
     - meta, control
     - ``'0`` into an enum-typed state
     - m069
   * - m055
     - meta, control
     - ``'0`` into an enum-typed reason
     - m070
   * - m057
     - meta, data
     - enum name moved onto the value of another
     - m071
   * - m061
     - registers, control
     - ``'0`` into an enum-typed state
     - m072
   * - m070
     - meta, control
     - enum name moved onto the value of another
     - m073
   * - m071
     - meta, data
     - enum name moved onto the value of another
     - m074
   * - m072
     - registers, control
     - ``'0`` into an enum-typed state
     - m075
   * - m074
     - meta, data
     - enum name moved onto the value of another
     - m076
   * - m076
     - meta, data
     - enum name moved onto the value of another
     - m077

.. code-block:: sh

   dv/scripts/draw_mutants.sh -n 8 -s compress=compressor rtl/compress/*.sv
   dv/scripts/draw_mutants.sh -n 30 -s mcc/frontend=mcc_frontend \
       -s mcc/meta=mcc_md_pipe -s mcc/datapath=mcc_datapath \
       -s mcc/axi=mcc_datapath -s mcc/repack=mcc_repack \
       -s mcc/alloc=mcc_alloc -s mcc/regs=mcc_regs \
       rtl/mcc/{frontend,meta,datapath,axi,repack,alloc,regs}/*.sv
   dv/scripts/draw_mutants.sh -n 1 -c control -s mcc/regs=mcc_regs rtl/mcc/regs/*.sv

Running
-------

``make mutants`` copies the repository without ``build/`` and ``.git`` to
``build/mutants/ID/`` for every row, applies the change there and runs the
row's suite. A row ends in one of these states:

===============  ============================================================
State            Meaning
===============  ============================================================
killed           the suite failed, a cycle watchdog included
survived         the suite passed, and the copy is kept for inspection
not-applied      the old text is neither at that line nor once elsewhere in the file
build-error      the mutant did not compile, which is not a kill
timeout          the suite ran past its wall-clock limit, which is not a kill
===============  ============================================================

When edits above a drawn line have moved it, the change is applied where the old text now stands, provided that text occurs exactly once in the file.

The target fails on any state other than killed, except for a survivor
proved equivalent to its source and a survivor listed in
``dv/mutants/waivers.txt``, which holds lines of the form ``id  reason``.
Each block may waive at most two rows. A row belongs to the controller
when its file is under ``rtl/mcc/`` and to the slice otherwise, so the
shared compressor's rows count for the slice. The target fails before any
run on a third waiver of one block and on a waiver that names no row of
the table. A survivor is proved equivalent when
``dv/mutants/equiv/ID.eqy`` sets up an eqy proof of the mutated file
against its source and the proof passes. A survivor or a time-out that
still needs a new test is listed in ``dv/known_issues.txt`` as
``mutants::ID`` with its reason, which reports it as a known issue
instead of failing the target.

``dv/scripts/prove_mutant.sh`` copies the source file and the mutated file
into ``build/mutants/ID.equiv/`` as ``gold.sv`` and ``gate.sv`` and fills
in three names in the template: ``@TOP@`` (the module of the row's file),
``@SOURCES@`` (every other file of the product list of the row's block,
``rtl/coo_mcc.f`` for a file under ``rtl/mcc/`` and ``rtl/coo_llc.f``
otherwise) and ``@RTL@``. A
proof that uses only these follows its line into another module once the
row's file column is updated. A proof that needs a reduced configuration
also has ``dv/mutants/equiv/ID.sed``, which is applied to copies of all
sources and of both sides. It must change at least one source, so a stale
edit fails instead of proving the full size.

=====  ================================================================
Proof  Set-up
=====  ================================================================
m010   the request table alone, with 8 entries instead of 64 and one
       partition per signal, about 100 s
m020   the single-port RAM wrapper with its macro as a black box
m029   the T2 decision alone, with ``free_way`` left unmatched so that
       the proof compares the placement that reads it, about 75 s
=====  ================================================================

The times are eqy's wall times in ``dv/scripts/run_mutants.sh m010 m029``
on the shared build machine.

Controller rows
---------------

The controller's 30 rows are drawn from its seven units under
``rtl/mcc/``. The compressor and decompressor that it shares with the slice
keep their rows in the slice's share, and the top level, the interfaces and
the checkers are not drawn from. Every row runs against its unit's own
suite, so a unit's rows join ``make mutants`` as soon as its suite passes,
without waiting for the top level. Each of these suites took 4 to 32 s on
the shared build machine.

=========  ===========  ====  =======  ================
Unit       Logic lines  Rows  Control  Suite
=========  ===========  ====  =======  ================
frontend   371          5     3        ``mcc_frontend``
meta       585          9     5        ``mcc_md_pipe``
datapath   277          4     2        ``mcc_datapath``
axi        161          2     1        ``mcc_datapath``
repack     195          3     0        ``mcc_repack``
alloc      232          3     2        ``mcc_alloc``
regs       296          4     2        ``mcc_regs``
total      2,117        30    15
=========  ===========  ====  =======  ================

The plan gives the extra control row of a unit with an odd share to the
units in name order until half of the draws are control, so the repack
engine's three rows are all data rows.

All 30 rows are killed, and none is proved equivalent or waived. Three rows
survived their suites as first written and are killed by a test added for
them. Expected values come from the interface specification and the
suites' own stand-ins:

=====  ===============================================  ===================================
Row    Test                                             Checks
=====  ===============================================  ===================================
m047   ``mcc_frontend::test_downstream_write_errors``   a write whose data write or repack
                                                        meets a downstream error gets BRESP
                                                        SLVERR
m063   ``mcc_regs::test_interrupt_clear_per_bit``       a write to IRQ_STATUS clears only
                                                        the bits written as 1 in bytes with
                                                        their strobe
m073   ``mcc_md_pipe::test_lock_names_its_page``        a request replayed on a locked page
                                                        sees the retry lock name its page,
                                                        which is what the front end waits on
=====  ===============================================  ===================================

m040 keeps ARVALID of the downstream port low. The data path suite then waited
for a free tag until the wall-clock limit, so its tests now carry a cycle
watchdog of 100 us (50,000 cycles, about 14 times the longest passing
test), and the row is killed by it.

``make mutants JOBS=2`` ran all 61 rows of both blocks in 21.5 min of wall
time on the shared build machine, with other simulations running beside
it. It ended with 56 rows killed, 3 proved equivalent and the slice's 2
waived rows.

Known-issue row
---------------

m079 is written by hand, not drawn. The fault drops the data of every
write that is stored in place, and the row runs
``top_bounds::test_lock_stream_with_own_set_in_flight`` alone, whose
read-back finds stale data in the lines of the compacting set that were
written while its requests were in flight at the lock. While the test of a
row is listed in ``dv/known_issues.txt``, the row is killed only when the
stale data still fail the suite, which checks that an entry excuses only
the errors it names. No test is listed now, so the row is killed as any
other.

Reported row
------------

m081 is written by hand, not drawn. It comes from a fault reported against
the front end, and it is kept as a deliberate test bug like every other
row. The fault keeps a write in the dependency rows of later requests to
its line until its B response is taken, instead of until the write is
stored. No output shows it while BREADY is high and the write's B is sent
at once. Two tests see it at the ports, and each fails on the mutant by a
check, not by a time-out:

- ``top_order::test_hit_behind_written_line_under_miss``, which the row
  runs. A write that hits has its B held behind an older partial-write
  miss of its ID, whose fill is held, and reads of other IDs to the
  written line must end within 300 cycles. The interface specification
  (Ordering) says that a hit is never held behind an older miss of
  another ID.
- ``top_ports::test_read_of_written_line_with_b_held``. With BREADY low,
  every read of a line written before it must end within 200 cycles of
  its AR handshake.

Front-end rows written by hand
------------------------------

m083 to m088 are written by hand, not drawn. They cover the front-end
logic that takes a write's W buffer line at its first W beat and accepts
AR and AW in the order offered, which has no drawn row. Each row is a slip
that this logic could contain. With them the slice's table holds 39 rows,
31 drawn and 8 written by hand.

.. list-table:: Hand-written front-end rows
   :header-rows: 1

   * - Row
     - Fault
     - Suite and test
     - Result
   * - m083
     - ARREADY no longer waits behind an AW offered before the AR
     - ``top_ports::test_offer_order_with_room_full``
     - killed
   * - m084
     - the offer order forgets that a waiting AR rose first, so an AW
       offered after it is accepted ahead of it
     - ``top_ports::test_offer_order_with_room_full``
     - killed
   * - m085
     - WREADY waits for a free line although the head write already
       holds one, so with the data of 16 writes held the second beat of
       the 16th waits until a store frees a line
     - ``top_ports::test_writes_beyond_data_room``
     - killed
   * - m086
     - every W beat takes a line, so the later beats of a write clear
       the strobes of the earlier ones
     - ``top_basic``
     - killed
   * - m087
     - an AW accepted while the only queued write takes its last beat
       is not loaded as the new head, which takes a stale queue entry
     - ``top_stress``
     - killed
   * - m088
     - the line taken at a first beat is written into every entry of
       the request table, not only the head write's
     - ``top_buffers``
     - killed

m084 and m085 fail their tests' own checks. m086, m087 and m088 fail on
read-back data and on the cycle watchdog. m083 breaks the order that its
test checks. The test reports the AR accepted ahead of the AW and the
read returning the old data, and the front-end checker's offer order
assertions stop the simulator as well.

After the front-end change we ran the 13 rows that were added or moved with ``dv/scripts/run_mutants.sh`` and ``JOBS=4`` (m008, m010, m011, m013, m014, m015, m032 and m083 to m088). Twelve were killed and m010 was proved equivalent again. The whole table runs in ``make mutants``, whose figures the README gives.
