Mutants
=======

We measure the strength of the tests by planting one-line faults in copies
of the RTL and checking that the tests catch them. The faults are listed in
``dv/mutants/mutants.tsv``, one row per mutant:

=========  ==================================================================
Column     Meaning
=========  ==================================================================
id         ``m`` and a number, never reused
unit       folder of the RTL under ``rtl/``
file       RTL file from the repository root
line       line number in that file
class      ``control`` (conditions and assignments of valid, ready, state
           and enables) or ``data``
old        text of the line before the change
new        text of the line after the change
suite      test suite that must catch the fault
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
longer exists or its mutant does not build.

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
=====  ================================================================

.. code-block:: sh

   dv/scripts/draw_mutants.sh -n 8 -s compress=compressor rtl/compress/*.sv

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
``dv/mutants/waivers.txt``, which holds at most two lines of the form
``id  reason``. A survivor is proved equivalent when
``dv/mutants/equiv/ID.eqy`` sets up an eqy proof of the mutated file
against its source and the proof passes. A survivor or a time-out that
still needs a new test is listed in ``dv/known_issues.txt`` as
``mutants::ID`` with its reason, which reports it as a known issue
instead of failing the target.

``dv/scripts/prove_mutant.sh`` copies the source file and the mutated file
into ``build/mutants/ID.equiv/`` as ``gold.sv`` and ``gate.sv`` and fills
in three names in the template: ``@TOP@`` (the module of the row's file),
``@SOURCES@`` (every other file of ``rtl/coo_llc.f``) and ``@RTL@``. A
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
