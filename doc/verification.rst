Verification flow
=================

Every check runs from the repository root through the top-level Makefile. CI
runs ``make ci``, which is ``lint``, ``test``, ``elab`` and ``mutants`` in that
order. Each step runs even when an earlier one failed, and the run fails if any
step failed. Which tool carries out each step is listed in ``tools/README.rst``.

Lint
----

Every file list ``rtl/NAME.f`` is a shipped build whose top module is ``NAME``.
``make lint`` runs Verilator with ``-Wall`` and slang with ``-Werror`` on each
of them. A waiver is a ``lint_off`` comment in the RTL with its reason on the
same or the previous line. The Makefile adds no global warning switch. The
step fails when ``rtl/`` holds no file list.

Tests
-----

Each unit registers its tests in ``dv/UNIT/tests.mk``, which the Makefile
includes. A test adds its name to ``TESTS`` and sets the variables below.

.. list-table::
   :header-rows: 1

   * - Variable
     - Meaning
   * - ``NAME_FILES``
     - File list with the RTL and the testbench, paths from the repository root
   * - ``NAME_TOP``
     - Testbench top module
   * - ``NAME_SEEDS``
     - Seeds, one run each (1 if empty)
   * - ``NAME_ARGS``
     - Plusargs
   * - ``NAME_C``
     - C sources of the reference model, linked over DPI
   * - ``NAME_PREP``
     - Optional command that writes the test's generated inputs under ``build/``
       before its runs (a failure counts as a build error of every run)

``make test`` runs every test and seed under the simulator and under Verilator
(``--binary --timing --assert``), in parallel with ``make -j``. Tests that
share a file list, top and C sources share one Verilator model. Verilator
models start from random register values drawn from the run's seed, which
matches the unknown start of the four-state simulator. Each run writes its log
to ``build/test/SIM/NAME/SEED.log`` and is sorted into one of these results:

* PASS when the run exits 0 and the log has a line that starts with ``PASS``
  and no error line (an assertion failure, ``$error``, ``$fatal`` or a line
  with ``FAIL``).
* FAIL when an error line is present. A check, an assertion or the testbench's
  cycle watchdog has fired.
* BUILD, TIMEOUT (600 s of wall time), CRASH or NOPASS (a clean exit without a
  PASS line).

Only PASS counts as passed. A missing tool ends as BUILD and is counted as a
failure. The step ends with the line ``N passed, N failed`` over all runs and
fails if any run failed.

A test named in ``dv/known_issues.list`` still runs. Each line of that file is
a test name followed by ``#`` and the reason. Failing runs of a listed test are
printed as KNOWN-FAIL and kept out of the count, and a listed test that passes
is printed as KNOWN-PASS so that its line can be removed.

Elaboration
-----------

``make elab`` reads each shipped build into synthesis with the chip rule set.
It fails on any latch, combinational loop, undriven net or net with more than
one driver.

Mutants
-------

Mutants are deliberate one-line faults, kept in ``mutants/table.tsv`` with the
file, line, old text, new text and the test that must catch each one. We draw
a unit's share once its own tests pass, and the table is committed before any
run::

    scripts/mutants.py draw --seed 1 --count 6 --test dma_basic rtl/abj_dma*.sv

The draw samples lines with a seeded generator, half of them from control
logic (resets, conditions, handshakes, counters and state), and picks each
line's fault from a fixed list: ``==`` and ``!=`` swapped, ``&&`` and ``||``
swapped, ``&`` and ``|`` swapped, ``+`` and ``-`` swapped, a constant 0 and 1
swapped, a compare moved by one, a condition inverted, or a reset assignment
deleted. Lines under ```ifndef SYNTHESIS``, declarations and loop headers are
not drawn. Later draws only add rows. A row leaves the table only if its
mutant does not build or its line is gone.

``make mutants`` first runs each named test on an unchanged copy of the
repository, then applies every row to its own copy in ``build/mutants/ID/``
and runs that test with seed 1 under the simulator. A mutant is killed only
when the test fails through a check, an assertion or the cycle watchdog. A
build error, a wall-clock timeout or a crash is no kill and fails the step, as
does a survivor, unless the row carries a waiver with its reason. At most two
rows may be waived.

Coverage
--------

``make coverage`` runs every test under Verilator with line coverage and fails
if the RTL is below 90% of its lines or branches, or if a file of a shipped
build is reached by no test. It is not yet part of CI.

Formal
------

``make formal`` runs every task of ``formal/*.sby``. The properties, engines
and depths are listed in ``doc/formal.rst``. Each property is also written as a
concurrent assertion and run in simulation by the ``formal_sva_*`` tests. The
formal target is not yet part of ``make ci``.
