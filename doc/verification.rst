Verification
============

Running the tests
-----------------

Every cocotb suite is a folder under ``dv/`` that holds a ``suite.mk``, and
the suite takes the name of its folder. The Python environment is made once
with ``make venv``. After that, the commands below are run from the
repository root.

==================================  ==================================================
Command                             Effect
==================================  ==================================================
``make test``                       every suite in parallel, then a summary
``make test-NAME``                  one suite in ``build/test/NAME/``
``make test-NAME SEED=7``           one suite with another seed
``make test-NAME TEST_FILTER=RE``   only the tests whose names match ``RE``
``make test-NAME SIM=verilator``    the same testbench under Verilator with coverage
``make lint``                       Verilator and slang on the shipped build
``make elab``                       synthesis front end on the whole design
``make mutants``                    every row of the mutant table
``make ci``                         lint, test, elab and mutants in that order
==================================  ==================================================

A ``suite.mk`` sets these variables, with paths from the repository root:

=======================  ========================================================
Variable                 Meaning
=======================  ========================================================
``SUITE_TOPLEVEL``       HDL toplevel
``SUITE_FILELISTS``      ``.f`` lists, one path a line
``SUITE_SOURCES``        further HDL files
``SUITE_TEST_MODULES``   Python test modules, separated by commas
``SUITE_PYTHONPATH``     folders added to the Python path
``SUITE_SEED``           fixed random seed (default 1)
``SUITE_TIMEOUT``        wall-clock limit in seconds (default 900)
``SUITE_RANDOM_INIT``    ``1`` starts all state from random two-state values
=======================  ========================================================

Concurrent assertions are on in every run. A failed assertion fails the
suite even when cocotb records every test as passed, and it is reported as
the test ``simulator-exit``.

A suite passes only when its results file exists, at least one test ran and
no test failed. The closing line of every run has the form ``N passed, N
failed``. Tests listed in ``dv/known_issues.txt`` as ``suite::test  reason``
may fail without failing the suite, and they are printed as known issues.
The logs of a run (``build.log``, ``sim.log`` and ``results.xml``) stay in
its folder, and the Verilator build also leaves ``coverage.dat`` there.
