Verification flow
=================

Every check runs from the repository root through the top-level Makefile. CI
runs ``make ci``, which holds ``lint``, ``model-check``, ``test``, ``elab``,
``mutants``, ``coverage`` and ``formal`` in one make run with one pool of
``JOBS`` jobs (all cores unless set). Each step runs even when another one
failed, and the run fails if any step failed. Which tool carries out each
step is listed in ``tools/README.rst``.

``make ci`` writes into ``build/ci-times`` the time at which make reaches each
step (a stamp target listed as the step's first prerequisite) and the time at
which the step's recipe ends, also on a failure. ``.ci/run`` prints both
after the run, with the wall time of each step between them. The steps share
one job pool, so their times overlap. A step whose recipe did not run, because
a prerequisite failed, is printed without an end. ``CI_STEPS`` picks some of
the steps for a trial of the flow (``make ci CI_STEPS="lint elab"``).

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
     - Optional command that writes the test's generated inputs under
       ``$(TEST_DIR)`` before its runs (a failure counts as a build error of
       every run). The inputs must not depend on the RTL, because the mutants
       reuse them

``make test`` runs every test and seed under the simulator and under Verilator
(``--timing --assert``), in parallel with ``make -j``. Where a seed only draws
random values, Verilator runs the first seed of the test and the simulator
every seed. Where the arguments read the seed (``TB_SEED``), each seed is a
shard or a case set of its own and runs in both. ``VL_SEEDS=all`` runs every
seed under Verilator as well. Tests that share a file
list, top and C sources share one Verilator model and one simulator cache, and
a file list that only includes another one counts as that one. Verilator
models start from random register values drawn from the run's seed, which
matches the unknown start of the four-state simulator. Each run writes its log
to ``build/test/SIM/NAME/SEED.log`` and is sorted into one of these results:

* PASS when the run exits 0 and the log has a line that starts with ``PASS``
  and no error line (an assertion failure, ``$error``, ``$fatal`` or a line
  with ``FAIL``).
* FAIL when an error line is present. A check, an assertion or the testbench's
  cycle watchdog has fired.
* BUILD, TIMEOUT (1,800 s of wall time, ``TEST_TIMEOUT``), CRASH or NOPASS
  (a clean exit without a PASS line).

Only PASS counts as passed. A missing tool ends as BUILD and is counted as a
failure. The step ends with the line ``N passed, N failed`` over all runs and
fails if any run failed.

A test named in ``dv/known_issues.list`` still runs. Each line of that file is
a test name followed by ``#`` and the reason. Failing runs of a listed test are
printed as KNOWN-FAIL and kept out of the count, and a listed test that passes
is printed as KNOWN-PASS so that its line can be removed.

A throughput count is judged only where the specification gives its figure.
LOADER_WAIT must read 0 for E = Ncb. ``top_ldpc_loader_repetition`` takes E
past two laps of the circular buffer, where the specification gives none, so
it judges the decoded data and the loader's lead over the decoder and prints
LOADER_WAIT with the LLR beats read per input beat. Past two laps the engine
read every input beat Qm times at Qm 2 and 8, and the decoder then waited for
the loader at two iterations (``doc/cb_ctrl.rst``, Loader wait).

``top_soak`` runs a long mixed stream on each seed. LDPC transport blocks,
HARQ processes, turbo blocks, code loads and failing descriptors go over the
four rings, with aborts, job timeouts, memory timing that changes every 25
jobs and acknowledges driven by the coalesced interrupt. Every job that
completes OK is compared with the models byte for byte, a job that an abort
or a timeout window may have caught may end with the stopped entry instead,
and the test fails when 200,000 cycles pass with jobs pending and no
completion. A seed of 60 jobs ran 160,000 to 260,000 cycles, about five
minutes under Verilator on the shared machine
(``make build/test/verilator/top_soak/SEED.result``).

Encoder model
-------------

The C model of LDPC_ENC jobs is ``dv/model/abj_model_enc.c``. It follows the
steps of "LDPC encoding" in the interface specification: the transport-block
CRC, segmentation with the descriptor's C and K' (CRC24B when C > 1), filler
encoded as 0, LDPC encoding, bit selection from k0 over Ncb with the filler
skipped, interleaving by Qm and packing MSB first. The shift values are taken
as V mod Z from the edge array of the code table, never from constants. The
model solves the four core parity columns with the inverse of the core block
over GF(2), found by elimination, and then each extension column from its
row, so it assumes no particular shift value. It calls the CRC, k0 and
lifting-size functions of the LDPC model, so it links with
``abj_model_ldpc.c``.

Unit testbenches call ``abj_model_enc_job_dpi`` and
``abj_model_enc_sizes_dpi`` through ``abj_dpi_pkg``. Verilator copies a
fixed-size output array element by element in the import's wrapper, so the
arrays are kept small, and the model returns -1 without writing when a job
does not fit. Verilator also emits a wrapper for every import of the package
once a testbench uses it, so such a testbench links every C file of
``TOP_C`` in ``dv/top/tests.mk``. The top-level model carries the codeword
wrapper too, about 33,000 lines, which builds at -O0 under
``VL_O0_DPI_LINES``.

.. list-table:: Array sizes of the DPI imports
   :header-rows: 1

   * - Argument
     - Bytes
   * - payload
     - 8,448
   * - code table
     - 10,144 (the BG1 table)
   * - codeword
     - 32,768

The front-end model runs the encoder model when the entry of an LDPC_ENC job
arrives and compares its codeword bytes with memory. It expects CB_DONE =
NUM_CB, DESC_ERROR from the encoder's own field checks and NO_CODE_TABLE
without a registration. DECODE_CYCLES is a performance count, so it is only
bounded by the job's life, and the two stall counts must be 0. Entries of
different rings are not ordered, so a job may complete before the entry of
the CODE_LOAD whose table it took. When the registration seen by the model
does not give the reported outcome, each pending CODE_LOAD of that base graph
with a good header is tried as well. A job that took the table of a
registration that was replaced before its entry arrived is still reported as
a mismatch, as for LDPC jobs.

``dv/scripts/enc_check.py``, in ``make model-check``, compares the model
with py3gpp 0.6.0:

* CRC attachment with ``nrCRCEncode``, for the transport block and every
  code block.
* Segmentation with ``nrCodeBlockSegmentLDPC`` where C and K' are those of
  38.212 section 5.2.2, and with ``nrCRCEncode`` per block otherwise. py3gpp
  marks filler bits as -1.
* LDPC encoding with ``nrLDPCEncode`` at the smallest, a middle and the
  largest lifting size of each set of 38.212 Table 5.3.2-1, both base graphs,
  one and two code blocks, and every codeword against H c = 0 of the table.
  For BG2, ``nrLDPCEncode`` takes its set index from K and not from Z, which
  for K = 10Z <= 640 gives another set, and it then stops with an error. These
  blocks are compared with py3gpp's encoder core given the set of Z, as
  ``ldpc_vectors.py`` does.
* Rate matching with Ncb = N with ``nrRateMatchLDPC``, for every rv and Qm on
  both base graphs, with two or three code blocks and the change from E0 to
  E1.
* A bit selection written in the script from 38.212 section 5.4.2.1, with
  the interleaver of section 5.4.2.2. It is checked against py3gpp where
  Ncb = N, and it is the reference for limited Ncb (K − 2Z up to N − Z), E
  over many laps of the buffer, k0 inside the filler and blocks with E = 0.
* The descriptor checks and their limits, the table header, the DPI limits,
  tables with changed shift values (against py3gpp's encoder core with the
  same matrix), the job over memory with AXI errors, and the LDPC_ENC path of
  the front-end model, which must also report four faults written into the
  engine's side of the exchange.

.. list-table:: ``make model-check MODEL_CHECKS=enc_check`` on commit 6b0d273
   :header-rows: 1

   * - Check
     - Cases passed
     - Failed
   * - CRC attachment
     - 743
     - 0
   * - Segmentation
     - 307
     - 0
   * - LDPC encoding against ``nrLDPCEncode``
     - 474
     - 0
   * - LDPC encoding against py3gpp's core with the set of Z
     - 81
     - 0
   * - H c = 0
     - 555
     - 0
   * - Rate matching against ``nrRateMatchLDPC``
     - 240
     - 0
   * - Rate matching against the script's bit selection
     - 51
     - 0
   * - Script's bit selection against py3gpp
     - 687
     - 0
   * - Model's rate matching per block against the script
     - 555
     - 0
   * - Descriptor checks, sizes, table header and DPI limits
     - 350
     - 0
   * - Changed code tables
     - 13
     - 0
   * - Job over memory and front-end model
     - 21
     - 0
   * - Bytes past ceil(G/8) left unwritten
     - 291
     - 0

The 291 jobs are 93 of the lifting-size sweep, 120 of rv and Qm, 16 of
38.212 segmentation, 48 of limited Ncb and 14 edge cases. BG2 at Z = 2 is
missing from the sweep, because K = 20 leaves no A of 8 bits or more, so no
LDPC_ENC descriptor at that size passes its checks.

We also applied eight deliberate test bugs, one at a time, to copies of
``abj_model_enc.c`` and ran the script of commit 6b0d273 on each copy. Every
one failed it.

.. list-table:: Deliberate test bugs in copies of the encoder model
   :header-rows: 1

   * - Bug
     - Failing checks
   * - Filler positions not skipped
     - 628
   * - Interleaver rows and columns swapped
     - 663
   * - CRC appended LSB first
     - 2,515
   * - k0 computed with N in place of Ncb
     - 86
   * - Extension rows with the shift of the opposite sign
     - 2,006
   * - Pad bits of the last byte set
     - 294
   * - E0 given to code block E_SWITCH as well
     - 163, then the script crashed on a write past the codeword buffer
   * - No check of A >= 8
     - 2

A test written for a fault runs once on a copy of the tree that holds the
new test with the RTL from before the fix, to show that it fails there.
``top_irq_ack_race`` ran on a copy with the RTL of ``99ff680`` (seeds 1 and
2, ``make test TESTS=top_irq_ack_race`` in the copy). Every run failed under
both simulators, with ``irq_o`` low for one cycle in the cases of one
response and for two cycles in the cases of two back-to-back responses, four
mismatches a run. With the fix the same runs pass.

Elaboration
-----------

``make elab`` reads each shipped build into the lint of the synthesis tool,
with the rules and options set in ``tools/tools.mk``. The step fails when the
lint exits with an error status, and also on two of its warnings: a read that
can pass the end of an array and a written x that can reach two-state logic.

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

A draw over a file that existed before can be held to the lines added or
changed since a commit with ``--changed-since COMMIT``, which reads the line
numbers from ``git diff`` against that commit.

``make mutants`` applies every row to its own copy of the repository in
``build/mutants/ID/`` and runs the named test with seed 1 under the simulator.
The copy takes the test's generated inputs from the main test folder, since
they come from scripts that never read the RTL, so it runs the simulator alone.
The unchanged result of each named test is its seed-1 run under the simulator
in ``make test``, and a row whose test does not pass there is reported as
NO-BASELINE. A row whose test is in ``dv/known_issues.list`` or does not run
under the simulator has no steady unchanged result. The step names such rows
as it starts and reports them as BAD-TEST, which fails it. Each mutant run has
900 s of wall time (``MUTANT_TIMEOUT``). ``make mutants MUTANT_IDS="m003 m008"`` runs some rows only, and
``scripts/mutants.py run`` calls the same target. A mutant is killed only
when the test fails through a check, an assertion or the cycle watchdog. A
build error, a wall-clock timeout or a crash is no kill and fails the step, as
does a survivor, unless the row carries a waiver with its reason. At most two
rows may be waived.

The table holds 52 rows, 35 in control logic and 17 in data paths, of which
one (m005) is waived. The first 30 were killed or waived in the CI runs
recorded below, the last of them on ``bef8682``, before the job ordering
change moved the lines of m013, m014, m016 and m018. Those four and m017,
the rows of the changed job-control files, were killed again on ``66721ed``
by ``make -j3 mutants MUTANT_IDS="m013 m014 m016 m017 m018"``.

Rows m035 to m044 were drawn for the LDPC encoder and for the job-control
lines changed since release 1.0 (commit ``09bef62``), with the table
committed first::

    scripts/mutants.py draw --seed 35 --count 8 --test ldpc_enc_basic \
        rtl/abj_ldpc_enc.sv rtl/abj_enc_intake.sv rtl/abj_enc_table.sv rtl/abj_enc_setup.sv \
        rtl/abj_enc_out.sv rtl/abj_enc_parity.sv rtl/abj_enc_rm.sv
    scripts/mutants.py draw --seed 36 --count 2 --changed-since 09bef62 --test top_order_turbo_ldpc \
        rtl/abj_job_ctrl.sv rtl/abj_cpl.sv rtl/abj_queue.sv rtl/abj_queue_arb.sv \
        rtl/abj_queue_fetch.sv rtl/abj_desc_check.sv

The encoder gave eight rows and the changed job-control lines two, and five
of the ten are in control logic. Each row was then given the fastest unit test that
should catch it. All ten were killed in one ``make -j3 mutants
MUTANT_IDS="m035 m036 m037 m038 m039 m040 m041 m042 m043 m044"`` on commit
``66721ed``, under the simulator with seed 1, every unchanged test passing.

.. list-table:: Mutants of the encoder and the changed job-control lines
   :header-rows: 1

   * - Row
     - Line
     - Kind
     - Fault
     - Test
     - Caught by
   * - m035
     - ``abj_enc_out.sv:151``
     - control
     - ``unreq_q`` resets to all ones
     - ``ldpc_enc_basic``
     - assertion ``beats_counted_a``, then the cycle watchdog
   * - m036
     - ``abj_enc_intake.sv:442``
     - control
     - ``block_first_q`` never set for a new block
     - ``ldpc_enc_basic``
     - codeword check, job 1 of two code blocks
   * - m037
     - ``abj_enc_rm.sv:209``
     - control
     - stage A takes a stream start outside its states
     - ``enc_core_bg2``
     - rate-matcher phase watchdog
   * - m038
     - ``abj_ldpc_enc.sv:629``
     - control
     - a block's sequence never marked done
     - ``ldpc_enc_basic``
     - cycle watchdog
   * - m039
     - ``abj_enc_rm.sv:262``
     - data
     - stream start wraps only above the lap
     - ``enc_core_rate``
     - read-row check and output compare
   * - m040
     - ``abj_enc_table.sv:297``
     - data
     - edge slot counts to 23 before it wraps, not to 21
     - ``ldpc_enc_basic``
     - edge-record check
   * - m041
     - ``abj_enc_rm.sv:485``
     - data
     - a chunk option selected by Qm or chunk alone
     - ``enc_core_bg2``
     - output byte compare
   * - m042
     - ``abj_enc_intake.sv:431``
     - data
     - payload word index starts at 3
     - ``ldpc_enc_basic``
     - codeword check
   * - m043
     - ``abj_job_ctrl.sv:413``
     - control
     - decoder result taken by every other slot
     - ``formal_sva_jobs``
     - assertions of ``abj_job_ctrl`` on results for idle slots
   * - m044
     - ``abj_job_ctrl.sv:135``
     - data
     - jobs other than LDPC_ENC never counted
     - ``formal_sva_jobs``
     - slot-offer assertion of ``abj_jobs_sva``

Only the simulator ran these rows, as ``make mutants`` does.

Rows m045 to m050 cover the HARQ change that overlaps the gather, combine
and pack stages and makes the request groups longer. We wrote them by hand
on lines changed since ``314207d``, each a fault that a designer could make
in the new hand-over, group and store logic, and committed the table before
the run. m049 only slows the pass, so it names ``harq_rate_bg2``, whose
budget check is the one that can see it.

Rows m051 to m056 cover the change of ``f03cd61``: the staged column in the
combine stage, the read reservation returned beat by beat, and read groups of
filler only that are passed over without a read. They were written by hand
on lines added in that commit and committed before the run. Four are in
control logic and two in data paths. m053 and m054 only slow the pass, so
they name a test that judges the loader's time: m054 ``harq_rate_bg2`` and
m053 ``cb_ctrl_sweep_filler_bg2_large``, which holds the least loader
margins. The same commit moved m031, m045, m046, m049 and
m050 to the lines below with their text unchanged. m046 now lets a chunk
retire into the staged column while that column still waits for the packer.

Rows m031, m045, m046, m049, m050 and m051 to m056 ran in one ``make -j2
mutants MUTANT_IDS="m031 m045 m046 m049 m050 m051 m052 m053 m054 m055
m056"`` on commit ``b75de20``, whose HARQ RTL is that of ``f03cd61`` and
whose ``harq_rate_bg2`` holds the budget rows with filler, under the
simulator with seed 1, with ``harq_sizes`` and ``harq_rate_bg2`` passing
unchanged. Ten were killed and m053 survived against ``harq_rate_bg2``,
its test at the time. A further ``make -j2 mutants MUTANT_IDS=m053`` on
the RTL and tests of commit ``4f20825``, whose row names ``cb_ctrl_sweep_filler_bg2_large``,
killed it.

.. list-table:: Mutants of the HARQ stages, request groups and read reservation
   :header-rows: 1

   * - Row
     - Line
     - Kind
     - Fault
     - Test
     - Result
   * - m031
     - ``abj_harq_walk.sv:134``
     - control
     - the column walker loads a column only when it holds none and is
       stepped, which never happens
     - ``harq_sizes``
     - killed by the cycle watchdog
   * - m045
     - ``abj_harq.sv:160``
     - control
     - group search takes G·Z below 640 instead of at most 640
     - ``harq_sizes``
     - killed by the request check, 63 columns instead of 64 at Z = 10
   * - m046
     - ``abj_harq_comb.sv:83``
     - control
     - a chunk retires into the staged column while that column waits for
       the packer
     - ``harq_sizes``
     - killed by the request check at Z = 44, then assertions of the packer
       and the cycle watchdog
   * - m047
     - ``abj_harq_pack.sv:153``
     - control
     - a group commits on the read group mark instead of the write group
       mark
     - ``harq_sizes``
     - not run on ``f03cd61``
   * - m048
     - ``abj_harq_pack.sv:149``
     - control
     - the beat store takes a beat when it holds 20 already
     - ``harq_rate``
     - not run on ``f03cd61``
   * - m049
     - ``abj_harq_gather.sv:62``
     - control
     - the gather takes beats only while no column waits in either register
     - ``harq_rate_bg2``
     - killed by the pass budget in 13 rows, 5 to 99 cycles over
   * - m050
     - ``abj_harq_walk.sv:119``
     - data
     - the first write group of a block has two columns more
     - ``harq_sizes``
     - killed by the request check, first write group at Z = 10
   * - m051
     - ``abj_harq.sv:312``
     - control
     - the rest of a read's reservation is returned on a last beat that is
       shown but not yet taken
     - ``harq_sizes``
     - killed by assertion ``budget_bound_a`` (126 beats reserved), then the
       cycle watchdog
   * - m052
     - ``abj_harq.sv:295``
     - control
     - a group of filler only is offered to the DMA as well as passed over
     - ``harq_sizes``
     - killed by the request check at Z = 96, the landing-row compare and
       assertion ``read_req_stable_a``
   * - m053
     - ``abj_harq_comb.sv:81``
     - control
     - the staged column moves on only once the packer register is empty,
       a cycle after the packer takes the last beat
     - ``cb_ctrl_sweep_filler_bg2_large``
     - survived ``harq_rate_bg2``, killed by the loader check of the sweep
       (BG2, Z = 128, K' = 264, Qm = 8, RV 2, blocks 2 and 3 waiting 3
       cycles)
   * - m054
     - ``abj_harq_comb.sv:82``
     - control
     - a chunk retires only when the packer register is free, as before the
       staged column, so packing and combining no longer overlap
     - ``harq_rate_bg2``
     - killed by the pass budget in the seven rows of HARQ 2 at Z = 384
       with filler and Qm = 4 to 8, 5 to 41 cycles over
   * - m055
     - ``abj_harq_walk.sv:188``
     - data
     - the later columns of a read group take the filler flag of their own
       position instead of the group's
     - ``harq_sizes``
     - killed by assertion ``column_start_a`` of the gather, then the cycle
       watchdog
   * - m056
     - ``abj_harq_comb.sv:247``
     - data
     - the staged column takes the record at the combine input instead of
       the retiring one
     - ``harq_sizes``
     - killed by the request check at Z = 2, then assertions of the packer
       and the cycle watchdog

m053 keeps the data and costs a cycle a column wherever the packer sets the
pace, 28 to 35 cycles of pass at Z = 96 to 128 with K' = K and 3 to 17
cycles in the rows with filler. ``harq_rate_bg2`` leaves it 36 cycles of
margin, and ``harq_rate`` and ``top_ldpc_loader_harq_bg2`` pass in its copy.
Only the loader sweep with filler at BG2, Z = 128, where the least margin is
26 cycles, sees it, and by 3 cycles, so it is caught by a thin margin.

m054 is caught only by the rows with filler, and by 5 cycles at Qm = 4. The
rows at K' = K leave it 19 cycles or more.

m049 misses the budget by 33 to 99 cycles in six rows at Z = 384 with
filler and Qm = 6 or 8, and by 5 to 15 cycles in the other seven that catch
it. m052 and m055 need read groups of filler only, and seed 1 of
``harq_sizes`` passes over only 11 of them.

Of the 52 rows, the 39 outside the HARQ unit and m047 and m048 have not run
on ``f03cd61``, and no CI pass has run all 52.

Coverage
--------

Coverage comes from the Verilator runs of ``make test``, so the suite runs
once for both. Every Verilator model is built with ``--coverage-line`` and
``--coverage-user``, and every run writes its counts beside its log
(``build/test/verilator/NAME/SEED.dat``). ``dv/coverage.vlt`` keeps the line
and branch counters out of the testbench files, so lines and branches are
counted in ``rtl/`` only, while covergroups and cover properties count
wherever they are written. ``make coverage`` depends on the Verilator run of
every test and seed. In ``make ci`` it takes the runs of the test step, and on
its own it runs the suite under Verilator only. ``scripts/coverage.py`` then
merges the data files and judges them.

* A line is reached when a point that covers it has a count. A branch is one
  arm of an ``if``, a ``case`` item or a ``?:``, and is reached when it is
  taken. Instances and runs are merged.
* The report gives lines and branches for each RTL file and in total, and
  writes every line and branch never reached to ``build/coverage/missed.txt``.
* The step fails below 90 % of lines or of branches in total, when a file of
  a shipped build is reached by no test, and when a run left no data file. A
  failing run of a test in ``dv/known_issues.list`` is left out instead.
* Every cover point in any data file is counted, each bin of a covergroup and
  each cover property, whatever testbench holds it. The step fails on any bin
  that no run hit and prints its name. Verilator's ``get_coverage()`` returns
  0, so only the data files are read.

Verilator does not count an arm of an ``if`` or ``case`` that returns from a
function. Such an arm shows 0 even where a test takes it, as a small case
with a saturating add showed in a run that was not kept. Where a cover point
shows that the arm is taken, the line is excluded and the rule names that
cover point. The other arms stay in the count.

Exclusions are rules in ``dv/coverage_exclusions.list``, one a line: a file
(or a pattern), a kind and the reason after ``#``. The kinds are
``function NAME`` (the function's lines), ``ifndef MACRO`` (every such
region), ``line TEXT`` (lines that contain the text) and ``file``. Excluded
lines leave both counts. A rule that excludes no measured line fails the
step, so that a stale rule is removed. Every rule must give its reason after
``#``, and ``scripts/coverage.py`` fails the step on a rule without one.

``make coverage`` measured the figures below on commit ``a27be44``, run on
its own with ``-j3`` while other work shared the machine. Four of its 236
Verilator runs left no data, so the step failed and the figures leave them
out. ``top_ldpc_abort_small_z`` (seeds 1 and 2) and ``top_ldpc_stop_next``
reached the 900 s run limit with no failure logged, after 77 of 128 abort
steps and after 78 stop cases, and ``rate_rec_rate_small`` failed as a listed known
issue. A file below 95 % in either count is listed, and every other file is at or
above it. The step judges the total, and each listed file is
above 90 % in at least one count.

.. list-table:: Coverage of ``rtl/`` by ``make coverage``
   :header-rows: 1

   * - Scope
     - Lines
     - Branches
   * - All RTL files
     - 4,818 of 4,858 (99.2 %)
     - 1,988 of 2,018 (98.5 %)
   * - ``abj_cb_ctrl.sv``
     - 25 of 29 (86.2 %)
     - 8 of 8 (100 %)
   * - ``abj_cb_load.sv``
     - 127 of 133 (95.5 %)
     - 44 of 48 (91.7 %)
   * - ``abj_desc_check.sv``
     - 40 of 50 (80.0 %), returning arms
     - 21 of 22 (95.5 %)
   * - ``abj_rr_input.sv``
     - 91 of 91 (100 %)
     - 46 of 52 (88.5 %)
   * - ``abj_rr_pass.sv``
     - 194 of 200 (97.0 %)
     - 49 of 52 (94.2 %)
   * - ``abj_rr_rows.sv``
     - 100 of 104 (96.2 %)
     - 22 of 26 (84.6 %), four returning arms
   * - ``abj_turbo_ctrl.sv``
     - 159 of 159 (100 %)
     - 53 of 56 (94.6 %)

All 191 cover bins were hit. The unit cover points are listed in
``doc/test_plan.rst``. The missed lines and branches of the rate-recovery
stages are listed with their reasons in ``doc/rate_rec.rst`` (Coverage).
``top_desc_fields`` runs every illegal descriptor field value, and
``abj_desc_check.sv`` kept the same line count with it.

The table is older than the CI runs of commits ``2bbfb56`` and ``09bef62``,
in which the coverage step passed. ``README.md`` (Measured results) gives the
totals of the run on ``09bef62``, and the per-file figures were not copied
here.

The encoder and the job order rules were measured apart, before a full run,
from the Verilator runs of their own tests: ``formal_sva_jobs``,
``desc_check_random``, every ``ldpc_enc_*`` and ``enc_core_*`` test,
``top_irq_ack_race``, ``top_order_*`` and ``top_enc_*``, each run with
``make test SIMS=verilator``. The functions of ``scripts/coverage.py`` merged
their data files with the exclusions of ``dv/coverage_exclusions.list``, kept to
the files below, with seeds 1 to 4 of ``ldpc_enc_kill_sweep``. Runs that
failed left no data: seeds 2 and 3 of ``ldpc_enc_kill_sweep`` (an edge row
written after a kill, fixed since), ``top_enc_limited_ncb`` (a rate-matcher
assertion that refused a filler starting at Ncb, fixed since),
``top_enc_code_load`` and seed 2 of ``top_enc_two_instances``.
``abj_queue.sv`` and ``abj_top.sv`` hold no line or branch that Verilator
counts.

.. list-table:: Coverage of the encoder and the order rules by their own tests
   :header-rows: 1

   * - File
     - Lines
     - Branches
   * - ``abj_ldpc_enc.sv``
     - 171 of 171
     - 84 of 84
   * - ``abj_enc_intake.sv``
     - 147 of 147
     - 115 of 116
   * - ``abj_enc_out.sv``, ``abj_enc_parity.sv``, ``abj_enc_rm.sv``,
       ``abj_enc_setup.sv``
     - 735 of 735
     - 292 of 292
   * - ``abj_enc_table.sv``
     - 108 of 109
     - 51 of 52
   * - ``abj_job_ctrl.sv``
     - 201 of 204
     - 70 of 72
   * - ``abj_cpl.sv``
     - 88 of 89
     - 35 of 36
   * - ``abj_queue_fetch.sv``
     - 126 of 145
     - 60 of 66
   * - ``abj_desc_check.sv``
     - 60 of 74
     - 21 of 22
   * - Total
     - 1,636 of 1,674 (97.7 %)
     - 728 of 740 (98.4 %)

The lines and branches left are these:

* ``abj_enc_intake.sv`` line 374 and ``abj_enc_table.sv`` lines 242 and 243
  take a stop in one cycle of a read request, while the intake's block request
  waits for its grant and in the first cycle of the edge-list request. The
  kill sweep does not meet these cycles, so they stay a test gap.
* ``abj_job_ctrl.sv`` lines 505 to 507, 603 and 604 (drain time-out) and
  ``abj_cpl.sv`` lines 262 and 263 (interrupt timer) are not driven by these
  tests. Runs of ``top_drain_timeout`` and ``top_errors`` at seed 1 outside
  the set above reached the ``abj_job_ctrl.sv`` lines and every line of
  ``abj_queue_fetch.sv`` but 167, 381, 382 and 385 to 387. ``top_irq`` was
  not run.
* The other ``abj_queue_fetch.sv`` lines are fetch-error and retry paths of
  the release, and line 167 takes a descriptor address whose offset carries
  into the upper base bits. The release's tests of these were not run.
* ``abj_desc_check.sv`` misses only arms that return from functions, which
  Verilator does not count.

Formal
------

``make formal`` runs every task of ``formal/*.sby``. The properties, engines
and depths are listed in ``doc/formal.rst``. Each property is also written
as a concurrent assertion and run in simulation, by the ``formal_sva_*``
tests and, for the DMA read-buffer slots, by ``dma_slots`` and
``dma_slots_kill``. The cycle bound of the LDPC hazard task
(``prove_cycles``) is the exception, because it rests on a fairness
assumption that random traffic does not keep (``doc/formal.rst``), and so
are the tasks of ``abj_ldpc_drain``, which have no concurrent form yet. Each
task has 1,800 s of wall time (``FORMAL_TIMEOUT`` in the Makefile). Tasks named
in ``formal/known_issues.list`` still run, and their failures are listed
apart.

Release runs
------------

Release 1.0 is the build of commit ``09bef62``, tagged ``v1.0``. Every
release check below ran on that commit, each in a fresh clone of it.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Run by
   * - CI, all seven steps
     - passed in 3,308 s on eight cores, with an empty ``HOME`` and
       ``JOBS=8``, beside a gate-level run: lint and elaboration clean on 13
       file lists, the model checks, 482 test runs passed and 0 failed (the
       two runs of ``rate_rec_rate_small`` failed as a listed known issue),
       line and branch coverage as in ``README.md`` (Measured results),
       ``make formal`` 21 of 21 tasks, and the mutants 29 killed and 1 waived
       of 30
     - ``.ci/run``
   * - Synthesis of the whole top
     - layout estimate +6.4 ps at WC, 127,601 um² of cells and 128 macros,
       988,544 macro bits
     - ``make synth``
   * - Layout of every unit
     - all seven units routed with no router DRC violation, no negative setup
       or hold slack at WC or BC, and each routed netlist equal to its RTL
       (``doc/physical.rst``, Layout results)
     - ``make pnr-all``
   * - Synthesized top in the simulator
     - ``gate_reset``, ``gate_ldpc_single_cb`` and ``gate_turbo_k40_k6144``
       from unknown flops and ``gate_ldpc_single_cb_2state`` and
       ``gate_turbo_k40_k6144_2state`` from a random two-state start passed,
       every completion at the cycle of the RTL run (``doc/physical.rst``,
       Gate level)
     - ``make gate``

Three things went wrong on the way, and none changed the commit:

* The first CI run on ``09bef62`` was stopped after 138 passing runs, when
  three Verilator runs (``top_ring_wrap_full`` seed 2, ``top_arbitration``
  seeds 1 and 2) hit their 900 s wall-clock limit at a load average near 23.
  We take the cause to be the machine's scheduler, which then shared the
  cores equally between groups of processes, so the CI job got a small share
  beside other work. The second run, made after that sharing was turned off,
  is the one in the table.
* ``make pnr-all`` stopped at once in a fresh clone, because it wrote its
  logs into a ``build/`` folder that did not exist yet. It ran after
  ``mkdir build``, and commit ``ea248f9`` makes the target create the folder.
* CI took 55 minutes, past the half-hour aim, on a machine shared with the
  gate-level and layout runs.

The commits after ``09bef62`` change no RTL, constraint or layout setting.
They add the ``top_probe_*`` tests, bound every completion entry of
``top_index_wrap`` by its job, give each ``top_soak`` seed its own job pool,
prove the HARQ held-request rule with any number of reads open and the LDPC
write-buffer drain under the scheduler's own arbitration (``make formal``,
now 25 tasks, all of which passed in one ``make -j3 formal`` on commit
``c5c6dbc``), and change documents.

``.ci/run`` on commit ``bef8682``, after the release, in a fresh clone with
only that job on the machine, took 3,770 s and failed in two steps. Lint,
elaboration, the model checks, ``make formal`` (25 of 25 tasks) and the
mutants (29 killed, 1 waived) passed, and 501 test runs passed. The Verilator
run of ``top_ldpc_stop_next`` hit its 1,800 s wall-clock limit, which failed
the test step, and the coverage step failed for want of that run's data
(99.2 % of lines, 98.6 % of branches and 191 of 191 cover points without it).
In the release CI the same run had taken 1,585 s. Commit ``4923f5f`` gave it
3,600 s. The same Verilator model of ``bef8682``, run alone on the machine
after that CI run, passed ``top_ldpc_stop_next`` in 1,066 s, all 110 stop
cases passing. CI has therefore not passed on any commit after the release.

After the release, commits ``90cac28``, ``a34070d`` and ``fae9f26`` change how
``make pnr`` judges and repairs a layout: it now fails on any pin past its
slew, capacitance or fanout limit at WC or BC, the second detailed route that
no run had needed is removed, and the design is repaired again after the last
hold repair. ``make pnr-all JOBS=4`` on ``fae9f26`` routed all seven units
with no DRC violation, no negative setup or hold slack and no pin past a limit
at WC or BC, each equal to its RTL, in 43 minutes (``doc/physical.rst``,
Layout results). CI was not run on that commit.

Runs of the AXI error stop, encoder intake and HARQ request groups
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL of commit ``f3235c2`` stops a job on its first failing AXI
response, keeps the first failing code where responses merge, follows the
HARQ_INCOMPLETE rule, keeps the data of failing beats away from the
datapaths, parks a straddling payload beat in the encoder intake, and reads
and writes HARQ buffers in request groups. The RTL and ``syn/`` did not
change after it until the faster HARQ combining pass below. These runs were
made on it:

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Run by
   * - Synthesis of the whole top
     - layout estimate +5.2 ps at WC, 139,373 um² with 140 macros,
       1,046,528 macro bits (``doc/physical.rst``, Results)
     - ``make synth``
   * - Layout of the four units whose RTL changed
     - ``abj_dma``, ``abj_queue``, ``abj_ldpc_enc`` and ``abj_cb_ctrl`` met
       every rule at WC and BC and are equal to the RTL
       (``doc/physical.rst``, Layout results)
     - ``make pnr BLOCK=NAME``
   * - Synthesized top in the simulator
     - ``gate_reset``, ``gate_enc_single_cb``, ``gate_ldpc_single_cb``,
       ``gate_turbo_k40_k6144`` from unknown flops and
       ``gate_enc_single_cb_2state`` passed, every completion at the cycle
       of the RTL run
     - ``make build/test/$(SIM_TAG)/NAME/1.result``

``.ci/run`` on ``ab88f89`` (the RTL of ``f3235c2`` with the unit testbenches
connected to the DMA's new port), in a fresh clone with an empty ``HOME`` and
``JOBS=8``, beside the layout runs for its first part, took 6,050 s and
failed in three steps. Lint and elaboration were clean on 16 file lists, the
model checks passed, and the mutants gave 39 killed and 1 waived of 40.

* ``make formal``: 23 of 24 tasks passed outside the known issues. The HARQ
  order ``bmc`` task failed with a lifting size above 384 (see
  ``doc/formal.rst``, HARQ read after write). Commit ``bf913b1`` gives every
  HARQ task the descriptor ranges of Z and Ncb. On it ``bmc`` passed in
  400 s and ``prove`` in 46 s, and ``cover`` failed, which is now listed.
* ``make test``: 729 runs passed and 2 failed outside the known issues. The
  Verilator run of ``top_random`` seed 3 failed its start-order check (now
  listed, see ``README.md``, Known issues), and the Verilator run of
  ``top_ldpc_loader_laps`` seed 4 saw 1 cycle of LOADER_WAIT for a group
  that loads within its decode. Commit ``d85c9b7`` gives the laps bound the
  8-cycle allowance of the other loader checks. That shard passed again
  under the simulator, and was not rerun under Verilator.
* ``make coverage`` failed for want of the data of those two runs. Without
  them it reached 99.4 % of lines (6,254 of 6,291), 98.8 % of branches
  (2,648 of 2,680) and 214 of 214 cover points.

CI has therefore not passed on one commit after the release.

Runs of the faster HARQ combining pass
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The RTL of commit ``a2a3610`` makes the HARQ combining pass faster. Its
stages overlap, the write groups are apart from the read groups and longer,
and the packer holds 20 beats in two banks. Only ``rtl/abj_harq*.sv``
changed against ``f3235c2``, and all of it lies in the unit ``abj_cb_ctrl``.
These runs were made on ``ec8d11b``, whose RTL is that of ``a2a3610``:

.. list-table::
   :header-rows: 1

   * - Check
     - Result
     - Run by
   * - Layout of ``abj_cb_ctrl``
     - met every rule at WC and BC (setup +300.2 ps and +657.9 ps, hold
       +19.4 ps and +4.3 ps, no DRC violation, no pin past a limit) and is
       equal to the RTL (``doc/physical.rst``, Layout results)
     - ``make pnr BLOCK=abj_cb_ctrl JOBS=4``
   * - Synthesis of the whole top
     - layout estimate +12.7 ps at WC, 140,513 um² with 140 macros,
       1,046,528 macro bits (``doc/physical.rst``, Results)
     - ``make synth``
   * - Area by unit
     - the HARQ combiner at 12,007 um², 1,216 um² more than on ``f3235c2``
       (``doc/physical.rst``, Area by unit)
     - ``make area-units``
   * - Synthesized top in the simulator
     - ``gate_reset`` (9 s) and ``gate_ldpc_single_cb`` (180 s, 5
       completions and 2,298 written bytes equal to the C model in 23,030
       cycles) passed from unknown flops, every completion at the cycle of
       the RTL run of ``top_ldpc_single_cb`` at seed 1 on the same commit
       (190, 210, 11,122, 16,009 and 22,828, as on ``f3235c2``)
     - ``make build/test/$(SIM_TAG)/NAME/1.result``

``gate_ldpc_single_cb`` runs its jobs without HARQ (its ``ldpc_harq_off``
cover point counts 3 and ``ldpc_harq_combine`` 0), so it passes through
``abj_cb_ctrl`` but not through the combining pass. To run that pass at gate
level as well, we ran ``top_harq_rv_chain`` once on the same netlist, as a
fourth pair of ``GATE_JOBS`` given on the make command line
(``gate_harq_rv_chain:top_harq_rv_chain``). The Makefile does not list it, so
``make gate`` does not run it. It passed from
unknown flops in 435 s, with 10 completions and 41,416 written bytes equal
to the C model over 49,264 cycles, and six combined jobs
(``ldpc_harq_combine``). Every completion came at the cycle of the RTL run of
``top_harq_rv_chain`` at seed 1 on the same commit (247, 248, 5,674, 11,140,
16,589, 21,559, 28,759, 36,040, 43,327 and 49,053).

``gate_ldpc_single_cb_2state`` was started on this netlist alone and
stopped about nine minutes in, while the simulator was still building it,
because a CI run was about to start on the same machine and a two-state run
beside CI had run out of memory before. It was not rerun, and its last pass
is that of the release netlist. The gate-level runs of the other decoders
were not rerun either, because their units did not change:
``gate_turbo_k40_k6144``, ``gate_enc_single_cb`` and their two-state runs.
Their last results are those of ``f3235c2`` and of the release
(``doc/physical.rst``, Gate level). The other seven units were not laid out
again, and ``make area`` and CI were not run on this commit.

The loader rule with HARQ combining was checked before and after the change,
each test at seed 1 under the simulator unless noted:

.. list-table::
   :header-rows: 1

   * - Test
     - On ``314207d``
     - On ``a2a3610``
   * - ``top_ldpc_loader_harq_bg2``
     - failed 23 of 32 cases, BG2 blocks 2 and 3 waiting 95 to 200 cycles at
       Z = 112 to 128 with HARQ 2, 138 to 450 at Z = 208 to 256 and 109 at
       Z = 384 with HARQ 2 and Qm = 8
     - passed, every case 0, also under Verilator
   * - ``top_ldpc_loader_harq_all_*`` (every lifting size, both graphs,
       HARQ 0, 1 and 2, Qm 2 and 8)
     - the BG2 tests with HARQ 1 and 2 failed, also at Z = 96 and 104 with
       HARQ 2 and Qm = 8; BG1 and HARQ 0 passed
     - all 24 shards passed, seed 1 of the BG1 HARQ 2 shard also under
       Verilator
   * - ``cb_ctrl_sweep_*`` (the same sizes at loader level)
     - the two BG2 sweeps failed at the sizes above
     - all five passed under the simulator and Verilator, least margin
       63 cycles (BG2, Z = 128, Qm = 8, HARQ 2)
   * - ``harq_rate_bg2`` (budget rows of BG2, ``doc/harq.rst``)
     - every row missed, under Verilator
     - every row passed under both, least margin 50 cycles (BG2, Z = 384,
       Qm = 8, HARQ 2)

The formal tasks of ``abj_harq_order`` on the new RTL are in
``doc/formal.rst``.

``.ci/run`` on ``44653fe``, which holds this RTL and the tests above, passed
every step in 8,070 s on eight cores: 857 test runs passed, and the three
failing runs were listed known issues (``rate_rec_rate_small`` in both
simulators and ``top_random`` seed 2 under Verilator, which failed seed 3
before this change), 99.4 % of lines and 98.9 % of branches with 214 of 214
cover points, the formal tasks with the two listed ones of
``abj_harq_order``, and 45 of 46 mutants killed with one waived. The test
step took 8,047 s of it, most of that in the Verilator runs of the top-level
tests at the end, the loader sweeps with HARQ among them. Two later commits
change only documents and the text of the ``top_random`` entry in
``dv/known_issues.list``.

Loader wait with filler
~~~~~~~~~~~~~~~~~~~~~~~

The loader tests above were all taken at K' = K. With filler and HARQ
combining, BG2 blocks at Z = 384 and 256 still waited for the loader. We
added tests that take the wait of each block from one job of three blocks.
LOADER_WAIT is read back to back while the job runs, with every area at a
random byte offset, 100 cycles of latency on reads and write responses and
the memory always ready. The count stands still while a block decodes, and
the test places each decode by the block's result write and DECODE_CYCLES.
Blocks 2 and 3 must wait 0 cycles.

* ``top_ldpc_loader_harq_filler`` runs BG2 with HARQ 2 and E = Ncb = N at
  Z = 384 (K' = 776 and 1,920 at every Qm, K' = 1,192 at Qm 8 with RV 0 and
  2), at Z = 256 (K' = 520, Qm 8), and at K' = K for both sizes and every Qm.
  It runs in both simulators.
* ``top_ldpc_loader_filler_bg1_harq1``, ``_bg1_harq2``, ``_bg2_harq1`` and
  ``_bg2_harq2`` run every lifting size with the most filler that three
  blocks with their CRC allow within two laps, at Qm 2 and 8 with Ncb = N and
  at one drawn Ncb per size, with the four redundancy versions spread over
  the points. They run in 2 to 5 shards, in the simulator only
  (``NAME_SIMS`` in ``dv/top_ldpc/tests.mk``), because their Verilator runs
  would take about 75 minutes of CPU.

The tests were added in ``5618893`` and run on the RTL of ``800fd02`` and
of ``f03cd61``, which changes the HARQ combining pass:

.. list-table::
   :header-rows: 1

   * - Test
     - On ``800fd02``
     - On ``f03cd61``
   * - ``top_ldpc_loader_harq_filler``, simulator, seeds 1 to 3
     - failed 10 to 11 of 23 cases, see the table below
     - passed, every case 0
   * - ``top_ldpc_loader_harq_filler``, Verilator, seed 1
     - failed the same 11 cases in two runs, 3 to 260 and 8 to 242 cycles,
       both with the test before its wait for CPL_CONS after each job
     - passed, every case 0
   * - ``top_ldpc_loader_filler_bg2_harq2``, 4 shards
     - failed at Z = 384 with Qm 2 (173 cycles) and Qm 8 (282), and at
       Z = 256 with Qm 8 (90), each at Ncb = N
     - passed, every point 0
   * - ``top_ldpc_loader_filler_bg2_harq1``, ``_bg1_harq1`` and
       ``_bg1_harq2``, every shard
     - passed, every point 0
     - passed, every point 0

The wait of blocks 2 and 3 on ``800fd02`` in the simulator, over seeds 1 to
3, in cycles (BG2, HARQ 2):

.. list-table::
   :header-rows: 1

   * - Case
     - Qm 1
     - Qm 2
     - Qm 4
     - Qm 6
     - Qm 8
   * - Z = 384, K' = 776, RV 0
     - 205 to 207
     - 176 to 178
     - 207
     - 230 to 234
     - 252 to 261
   * - Z = 384, K' = 1,192, RV 0 and RV 2
     -
     -
     -
     -
     - 235 to 244, 228 to 263
   * - Z = 384, K' = 1,920, RV 0
     - 0
     - 0
     - 0 to 8
     - 3 to 10
     - 91 to 147
   * - Z = 256, K' = 520, RV 0
     -
     -
     -
     -
     - 40 to 67
   * - Z = 384 and 256, K' = K, RV 0
     - 0
     - 0
     - 0
     - 0
     - 0

The first block waited 1,412 to 1,413 cycles at Z = 384, K' = 776 and
Qm 8 on ``800fd02``, and 1,259 to 1,266 on ``f03cd61``. The waits move by up
to 56 cycles between seeds, because each seed places the areas at other
offsets. Where a wait showed the start of a decode, the result write
followed the end of that decode by at most 461 cycles, against decodes of
759 cycles or more.

Each make call of one seed took 63 to 128 s of CPU in the simulator (19 to
38 s of wall time), the input script included. The Verilator run of
``top_ldpc_loader_harq_filler`` took 328 s of CPU for its 337,432 cycles on
``800fd02``.

Loader sweeps measured per block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the RTL of ``f03cd61`` the loader sweeps with HARQ failed in the
simulator, after passing on ``a2a3610``. Each group ran a job of one block
and the same job with three, and the difference of their counts (10 to 14
cycles) was charged to blocks 2 and 3 against an allowance of 8. We ran the
same groups with the method of ``top_ldpc_loader_harq_filler`` at the same
seeds and shards. The areas then lie at the same addresses as in the failing
runs, and the count after the job of one block matched those runs to the
cycle. Blocks 2 and 3 waited 0 cycles in every group, so the whole
difference lay in the first block:

.. list-table::
   :header-rows: 1

   * - Group
     - Seed
     - E
     - Block 1, job of one
     - Block 1, job of three
     - Blocks 2 and 3
   * - BG1, Z = 352, Qm 4, HARQ 1
     - 2
     - 23,232
     - 1,347
     - 1,359
     - 0, 0
   * - BG1, Z = 384, Qm 6, HARQ 1
     - 3
     - 25,344
     - 1,421
     - 1,432
     - 0, 0
   * - BG2, Z = 352, Qm 4, HARQ 1
     - 4
     - 17,600
     - 1,105
     - 1,115
     - 0, 0
   * - BG2, Z = 176, Qm 6, HARQ 1
     - 1
     - 8,796
     - 563
     - 576
     - 0, 0
   * - BG2, Z = 176, Qm 6, HARQ 2
     - 1
     - 8,796
     - 660
     - 674
     - 0, 0
   * - BG1, Z = 352, Qm 4, HARQ 2
     - 2
     - 23,232
     - 1,451
     - 1,461
     - 0, 0

The same groups with only the job of three, at other offsets (seeds 1 and
2), also gave 0 for blocks 2 and 3.

The wait of the first block follows the offset of the HARQ write buffer
within its 4 KB page. We placed jobs of one block at the LLR and write
offsets of either sweep job, and jobs of three at the offsets of the job of
one. The count changed exactly when the write offset changed, and never with
the LLR offset, and a job of three at the offsets of the job of one waited as
long as it (563 cycles for both at BG2, Z = 176, HARQ 1). Over write offsets
from 0 to 3,840 in steps of 256, the first block of a group waited within a
spread of 16 to 41 cycles (1,393 to 1,434 at BG1, Z = 384, HARQ 1). The
offsets of the result records and the output moved it by one cycle at most.
These placements were made in a copy of the testbench that is not committed.

The sweeps now take the wait of each block from the job of three, with
LOADER_WAIT read back to back, and allow no cycle (``+loader_exact``). The
job of one block still runs ahead, and its count is printed. Equal page
offsets for both jobs, as in ``top_ldpc_loader_harq_bg2``, would also have
removed this difference, but the series method measures the rule itself.
It reports a real wait where there is one, as ``top_ldpc_loader_harq_filler``
did on ``800fd02`` (table above).

.. list-table::
   :header-rows: 1

   * - Test, simulator
     - Before the change, on ``f03cd61``
     - After the change, on ``f03cd61``
   * - ``top_ldpc_loader_sweep_harq1``, seeds 1 to 4
     - failed every seed, 10 to 13 cycles
     - passed, every group 0
   * - ``top_ldpc_loader_sweep_harq2``, seeds 1 to 4
     - failed seeds 1 and 2, 14 and 10 cycles
     - passed, every group 0

The sweeps were not run under Verilator after the change.

Runs of the loader sweeps with filler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The seven ``cb_ctrl_sweep_filler_*`` tests of ``dv/cb_ctrl`` run the loader
rule with filler. Their jobs are those of the K' = K sweeps (three blocks, two
iterations, E = Ncb, 100 cycles of read and write latency), but K' is the least
that the descriptor accepts and that keeps E within two laps of Ncb − F. The
BG1 and BG2 sweeps take every lifting size with HARQ 2 at Qm 2 and 8, and RV 0
and 2 in turn. ``cb_ctrl_sweep_filler_ncb`` takes Ncb = 3K/2 with RV 1 and 3,
and ``cb_ctrl_sweep_filler_fault`` takes BG2 blocks at Z = 384 (K' = 776 at
every Qm, 1,192 and 1,920 at Qm 8) and at Z = 256 (K' = 520, Qm 8) with HARQ 0,
1 and 2.

We ran them at seed 1 under Verilator and the simulator, first on ``670405b``,
whose RTL is that of ``800fd02``, then on ``b7968b0``, which adds the combiner
of ``f03cd61``. Both simulators gave the same wait and times for every block.
The margin is the least, over the blocks after the first of each job, of the
cycles from the arrival of a block's record at the decoder side to the first
cycle that side is free to take it.

.. list-table::
   :header-rows: 1

   * - Test
     - On ``670405b``
     - On ``b7968b0``, least margin
   * - ``cb_ctrl_sweep_filler_fault``
     - failed, every HARQ 2 job waited: 182 to 262 cycles at K' = 776,
       245 at 1,192 (RV 0 and 2), 135 at 1,920, 1 at Z = 256. HARQ 0 and 1
       waited 0
     - passed, 70 cycles (Z = 256, Qm 8, HARQ 2)
   * - ``cb_ctrl_sweep_filler_bg2_large`` (Z = 96 to 384)
     - failed at Z = 384 (Qm 2 RV 0, 182 cycles, Qm 8 RV 2, 258) and Z = 256
       (Qm 8 RV 2, 1)
     - passed, 26 cycles (Z = 128, Qm 8, RV 2)
   * - ``cb_ctrl_sweep_filler_bg2_small`` (Z = 4 to 88)
     - passed, 107 cycles
     - passed, 106 cycles (Z = 88, Qm 8)
   * - ``cb_ctrl_sweep_filler_bg1_small`` (Z = 2 to 30)
     - passed, 418 cycles
     - passed, 417 cycles (Z = 30, Qm 8)
   * - ``cb_ctrl_sweep_filler_bg1_middle`` (Z = 32 to 128)
     - passed, 139 cycles
     - passed, 189 cycles (Z = 128, Qm 8)
   * - ``cb_ctrl_sweep_filler_bg1_large`` (Z = 144 to 384)
     - passed, 111 cycles
     - passed, 224 cycles (Z = 256, Qm 8)
   * - ``cb_ctrl_sweep_filler_ncb``
     - passed, 457 cycles
     - passed, 474 cycles (BG2, Z = 16, Qm 8)

Four of the seven pass on the older RTL, because the wait did not reach BG1,
the BG2 sizes below 96 or limited Ncb there. The K' = K sweeps
(``cb_ctrl_sweep_bg*``) also passed on ``b7968b0`` under both simulators, with
least margins of 64 cycles (BG2, Z = 128, Qm 8, HARQ 2), 82 (BG2, Qm 2), 227
(BG1, Qm 8), 245 (BG1, Qm 2) and 347 (``cb_ctrl_sweep_bg2_off``).

On ``670405b`` the seven tests took 341 s of CPU under Verilator with their
vector generation, 32 to 58 s each, run two at a time. Under the simulator,
which runs on several threads, they took 383 s of CPU and 13 to 23 s of wall
time each, run one at a time.

Runs of the combiner with filler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``.ci/run`` on ``c54ea60`` (fresh clone, empty HOME, eight cores, other jobs
on the machine for its first minutes) took 4,861 s for ``make ci``. The test
step took 4,851 s of it and coverage ended 9 s later. The every-size loader
shards with HARQ (``top_ldpc_loader_harq_all_*``) and the new filler sweeps
(``top_ldpc_loader_filler_*``) ran in the simulator only, which took 48
Verilator runs out of the step.

* Lint, elaboration and the model checks passed.
* Formal passed 23 tasks, and the two listed tasks of ``abj_harq_order``
  failed as listed.
* Mutants: 51 killed, 1 waived of 52.
* Tests: 863 runs passed, the two runs of ``rate_rec_rate_small`` failed as
  listed, and one run failed: ``cb_ctrl_sweep_filler_bg2_large`` under
  Verilator. Its last group but one, job ``bg2_z384_k776_rv0_qm2_h2``,
  decoded wrongly (TB_CRC_OK 0, syndrome weight 23,056), and the expected
  values in its log (code block 0, word 1 ``80007122``) are those that
  ``sweep_filler_fault`` writes under the same job name, where the BG2 sweep
  writes ``80009422``. At the time every cb_ctrl run wrote its vectors at run
  time into one shared folder, so a run of ``cb_ctrl_sweep_filler_fault``
  replaced the files of that job while the BG2 sweep ran. The job of the fault
  sweep combines onto the buffer that its HARQ 1 job writes in the same group,
  so its memory image holds no HARQ buffer, and run alone it combines with
  memory that was never written. The same failure, to the cycle and the
  word, came back in the simulator on the RTL and tests of this commit, with
  the fault sweep written into the shared folder in a loop beside the run.
  Each cb_ctrl test now writes its vectors before its runs into a folder of
  its own (``dv/cb_ctrl/tests.mk``).
* Coverage failed, because the failing run gave no data. Without it, lines
  were 99.4 % (6,301 of 6,338), branches 98.9 % (2,679 of 2,710) and 214 of
  214 cover points were hit.

CI did not pass on this commit. The CI run on ``f5e1168``, which added
only documents, the known-issues entry and a test-list merge, failed too.
Its printed output was cut. It counted 862 test runs passed and 0 failed out
of 866, so all four listed runs failed, the simulator's seed-1 run of
``cb_ctrl_sweep_filler_bg2_large`` among them. That run is the unchanged
result of mutant m053, so the mutants step had no baseline for it
(NO-BASELINE). The mutants step now names such a row at its start and fails
it as BAD-TEST.

Runs with the test inputs written before the runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cb_ctrl, model and LDPC core testbenches now read inputs that their
tests write once, before the runs, into a folder of each test, and every
input script writes through a rename. A loop that wrote
``sweep_filler_fault`` into the shared folder beside a run of the BG2 sweep
gave the failure above on the old tree at the first try. With the new
folders, both sweeps passed 16 of 16 runs each in both simulators, with the
preparation of both tests repeated 30 times while they ran.

``.ci/run`` on ``10a60d7`` (fresh clone, empty HOME, eight cores) took
3,993 s for ``make ci``, over the half hour that CI aims at. Verilator ran
the first seed of each test whose seeds only draw random values, 82 runs
fewer than before, which on the data of the run of ``c54ea60`` leaves the
coverage figures unchanged.

* Lint, elaboration and the model checks passed.
* Formal passed 24 tasks, ``abj_harq_order`` ``cover`` among them, and the
  listed ``prove_held`` failed as listed.
* Mutants: 51 killed, 1 waived of 52.
* Tests: 782 runs passed, and the two runs of ``rate_rec_rate_small`` failed
  as listed.
* Coverage: lines 99.4 % (6,301 of 6,338), branches 98.9 % (2,679 of 2,710),
  214 of 214 cover points hit.

The test step ended at 3,983 s and the last mutant result came at 479 s.

CI time
-------

The aim is half an hour for ``make ci`` on eight cores, all seven steps
included. The Verilator builds and the longest runs take most of the time,
so the flow is arranged around them. The last runs measured, on commits
``2bbfb56``, ``09bef62`` and ``bef8682``, are above the aim, as given after
the list below.

* All steps run in one make run with one pool of jobs (``make ci`` calls
  ``make -k -j$(JOBS) ci-steps``). The C++ build of each model is a sub-make
  under the same job server, so a model build takes as many cores as are free
  and never more.
* The runs of the tests in ``LONG_TESTS`` (a minute and a half of CPU or
  more under Verilator, see Long runs) are listed first, longest first, and
  then the models and other runs of the testbenches in ``SLOW_TOPS``, slowest
  first, so that make starts them first. The model checks (one job of about
  45 s), lint, elaboration, the short tests and the mutants fill the cores
  around them.
* A test whose Verilator run took more than about five minutes runs in
  shards, one a seed, so that make spreads it over the cores (see Long
  runs). Every run of ``make test`` has the same wall-clock limit of 1,800 s
  (``TEST_TIMEOUT``).
* Verilation and the C++ build of a model are one job, which starts once the
  runtime and the DPI objects exist. Make starts a target whose prerequisites
  were still running only on its next pass over the goals, and with hundreds
  of runs waiting for a slot that pass came over half an hour late. In the CI
  run of ``c54ea60`` the top-level model finished verilating at 350 s and its
  C++ build started at 2,451 s. Both halves have 3,600 s of wall time
  (``VL_BUILD_TIMEOUT``).
* Tests with the same file list, top and C sources share one model and one
  simulator cache. A file list that only includes another one counts as that
  one, so the top-level HARQ tests use the model of the top-level LDPC tests.
* The Verilator runtime (``verilated*.o``) is built once per test folder in
  ``TEST_DIR/verilator-runtime`` from an empty testbench with the same flags,
  and every model links it. Each DPI C source is compiled once into
  ``TEST_DIR/dpi``.
* Clocked code builds at -O1 and code that runs once (the ``__Slow`` files) at
  -O0. Verilator inlines every task that a test calls into the testbench
  process, and gives a DPI import with a large array argument a wrapper that
  copies it element by element. The top-level testbench process is about
  150,000 lines, and the DPI wrappers of the LDPC model are 26,000 to 52,000
  lines. At -O1 a 26,000-line wrapper took 80 s to compile, and the model of
  the top-level testbench took 1,304 s of CPU. At -O0 the file with that
  process compiles in 36 s. Files with a DPI wrapper over ``VL_O0_DPI_LINES``
  or a process over ``VL_O0_PROCESS_LINES`` lines therefore build at -O0.
  Smaller processes stay at -O1, because ``harq_sizes`` ran 3.6 times slower
  (14.9 s against 4.1 s) with the 31,000-line process of its testbench at
  -O0.
* The simulator compiles a testbench inside its first run and keeps it in the
  test folder's cache, so later runs of that testbench skip the compile. A
  compile takes 1 to 10 s, and runs that start together may each compile once.
* The test inputs (``NAME_PREP``) are made once per test and used by both
  simulators, every seed and the mutants of that test. No testbench writes
  its inputs while it runs, and the scripts write every file through a
  temporary file and a rename, because a prep of one test can rewrite a folder
  that another test is reading. One import of the
  Python models (``build/model-libs.done``) builds their C libraries before
  the model checks and the input scripts use them, so that two jobs never
  write the same library.
* Each mutant copies the repository (about 2.4 MB), links the test inputs of
  the main test folder and runs its test once under the simulator, one job per
  row. Its unchanged result is the seed-1 run of ``make test``.

With all seven steps, ``.ci/run`` measured ``make ci`` at 1,175 s on eight
idle cores on commit ``9c3bc7c``, against the aim of half an hour. The run
of the earlier coverage figures, on ``3edb6eb``, took 3,305 s with ``JOBS=4``
while layout and gate-level runs shared the machine, so its
time is not a CI figure. It had 452 runs passing, the two runs of
``rate_rec_rate_small`` failing as a listed known issue, 19 formal tasks
passing and 29 mutants killed and one waived of 30. An earlier run of
1,405 s lost two code-block control runs under Verilator, because
testbenches running at the same time regenerated and read the same vector
files. The vector files are now written through a rename. The run of the
coverage figures above, ``make -j3 coverage`` on ``a27be44`` at a load
average of 12 to 48, took 6,304 s with every model built in it. On commit
``2bbfb56``, ``make ci`` in ``.ci/run`` on eight cores took 1,981 s, above
the aim, in a clone of that commit in which a first start with ``JOBS=4``
had been stopped at 52 minutes. On the release commit ``09bef62`` it took
3,308 s in a fresh clone, beside a two-state gate-level run at the highest
priority and, for its last 24 minutes, ``make pnr-all``. On ``bef8682`` it
took 3,770 s with only that job on the machine and failed, because the
Verilator run of ``top_ldpc_stop_next`` reached its limit of 1,800 s (see
Release runs). That run and three others have since been split.

With the shards and the encoder, ``.ci/run`` on ``38beb20`` in a fresh clone
with an empty ``HOME`` and ``JOBS=8`` took 3,098 s, still above the aim, on a
machine that also ran layout, mutant and test jobs of other trees for its
first half. The test step took 3,094 s and the coverage step, which waits for
the last Verilator run, ended with it. Model checks took 427 s, and lint,
elaboration, mutants and formal ended by 1,637 s. The run failed in two steps:

* ``make model-check``: ``enc_check`` failed 8 of its 13 front-end cases,
  because the front-end model now takes a completion only for a job that it
  saw start, and the script reported no start. Commit ``7352412`` reports the
  starts, and ``make model-check`` on it passed every check.
* ``make mutants``: all 40 rows ended without a result. ``make ci`` passes
  ``CI_TIMING`` to every make below it, so the make in each mutant copy wrote
  a step stamp into a ``build/ci-times`` folder that the copy lacks and
  stopped at once. Commit ``545d85c`` makes the stamp rule create its folder
  and keeps ``CI_TIMING`` out of the copies. ``make mutants`` on ``545d85c``,
  run with ``CI_TIMING=1`` in a fresh clone, gave 39 killed and 1 waived of
  40.

Every other step passed on ``38beb20``: 644 test runs passed and 0 failed,
with the two runs of ``rate_rec_rate_small`` failing as a listed known issue,
lint and elaboration were clean on 16 file lists, ``make formal`` passed 25
of 25 tasks, and coverage reached 99.3 % of lines (6,082 of 6,123), 98.8 % of
branches (2,552 of 2,582) and 214 of 214 cover points. ``.ci/run`` has not
run on ``545d85c`` or later, so CI has not yet passed on one commit after the
release.

Long runs
~~~~~~~~~

A shard is a seed of the test with a plusarg that picks its share of the
test's cases, so every case still runs, with the same checks, and make runs
the shards side by side. Each shard prints the cases it runs at its start.

* ``top_ldpc_stop_next`` and ``top_ldpc_stop_next_small`` run four seeds.
  Seed k runs the stop lines whose index is k − 1 modulo 4 (``+stop_shard``,
  ``+stop_shards``). Every seed also runs the two unstopped lines, because
  the timeouts and early aborts take their reference from them.
* ``top_ldpc_abort_small_z`` runs four seeds of 16 abort points each, 1,256
  cycles apart within a seed and 314 apart between seeds, in place of two
  seeds of 32.
* ``top_ldpc_loader_repetition`` runs three seeds. Seed k runs the job groups
  whose index is k − 1 modulo 3 (``+loader_shard``, ``+loader_shards``). Each
  group starts with its own warm-up job and HARQ buffers.

We compared the shards with the runs before the split once. The four shards
of ``top_ldpc_stop_next`` passed the same 110 stop lines as one unsplit run
of all of them, and ran the two unstopped lines three times more. The union
of the four shards of ``top_ldpc_stop_next_small`` is the 110 lines of its
stop list (its unsplit run was not made). The four seeds of
``top_ldpc_abort_small_z`` aborted at the same 64 delays as the two seeds
before, with 232 jobs ABORTED against 231. The three shards of
``top_ldpc_loader_repetition`` ran the same 15 groups with the same numbers
of code blocks. Their LOADER_WAIT counts differ from those of the unsplit
run by 1 to 32 cycles per group (17,830 against 17,840 for
``repeat400bg1``, for example). The shards run other seeds and start each
group at another cycle, and we did not trace which of the two moves the
count.

Each run below was timed on its own with ``-o`` on its model and inputs
(``make TEST_DIR=DIR DIR/verilator/NAME/SEED.result``), two or three runs
at a time, with the testbench and test lists of the split on the RTL of
``98d2979``. The
machine was shared with other work at the load average given (start and
end of the run, eight cores), so the wall times are inflated and the CPU
time (user) is given beside them.

.. list-table:: Verilator runs before and after the split, in seconds
   :header-rows: 1

   * - Test
     - Runs
     - Wall time of each run
     - CPU time of each run
     - Load average
   * - ``top_ldpc_stop_next``
     - 1, unsplit
     - 697
     - 557
     - 4 to 13
   * - ``top_ldpc_stop_next``
     - 4 shards
     - 198 to 257
     - 165 to 174
     - 14 to 34
   * - ``top_ldpc_stop_next_small``
     - 4 shards
     - 147 to 209
     - 86 to 95
     - 31 to 56
   * - ``top_ldpc_abort_small_z``
     - 2 seeds of 32 steps
     - 246 and 324
     - 220 and 232
     - 8 to 15
   * - ``top_ldpc_abort_small_z``
     - 4 shards of 16 steps
     - 123 to 197
     - 118 to 120
     - 27 to 36
   * - ``top_ldpc_loader_repetition``
     - 1, unsplit
     - 409
     - 265
     - 16 to 20
   * - ``top_ldpc_loader_repetition``
     - 3 shards
     - 129 to 186
     - 83 to 103
     - 32 to 38

Split this way, ``top_ldpc_stop_next``, ``top_ldpc_abort_small_z`` and
``top_ldpc_loader_repetition`` took 1,432 s of CPU against 1,273 s before.
Most of the rise (118 s) is in ``top_ldpc_stop_next``, whose shards repeat
the unstopped lines and the start of the test, and part of it may come from
the higher load during the later runs. The four shards of
``top_ldpc_stop_next_small`` took 361 s of CPU together.

Two runs near five minutes stay whole, because neither has a case list to
share out:

* ``top_index_wrap`` took 270 s (241 s of CPU at a load of 8 to 15). It
  posts 65,536 + 700 descriptors on one ring in order, to take the 16-bit
  indices across their wrap. Its own limit of 1,800 s is gone.
* ``top_random`` took 301, 385 and 229 s for seeds 1 to 3 (229, 216 and
  183 s of CPU, at loads of 14 to 55). Each seed is one random stream of 240
  descriptors, and a shorter stream per seed would test other streams.

The other Verilator runs measured took less, the longest of them
``top_probe_num_cb_max`` (200 s, 141 s of CPU) and ``top_ldpc_unscheduled_random``
(152 to 206 s, 103 to 142 s of CPU). ``LONG_TESTS`` lists every test with a
run of 90 s of CPU or more in these measurements. We timed every top-level
test at seed 1, and the other seeds of ``top_random``, ``top_soak``,
``top_ldpc_unscheduled_random``, ``top_arbitration`` and
``top_ring_wrap_full``. The other seeds of the short top-level tests were not
timed. Every other top-level run took at most 122 s (``top_ring_basic``, 98 s
of CPU). The unit tests ran as one ``make -j2 test SIMS=verilator`` of all
104 of them, which took 14 minutes with their 23 models, and no unit run took
more than 28 s (``cb_ctrl_mix_bg1``, by the times of its log file). The
loader sweeps of ``dv/cb_ctrl``, added later, each took 182 to 227 s of wall
time under Verilator at seed 1, run one at a time, and ``cb_ctrl_sweep_bg2_off``
took 53 s. In the simulator they took 23 to 84 s each. The
top-level runs timed, 95 of the 112, took 5,193 s of CPU together with the
shards above, about 11 minutes of eight cores.

Under the simulator every shard above passed, in 32 to 92 s of wall time at
a load of 10 to 30, and ran the same stop lines, abort delays and job groups
as the Verilator shards. The other runs under the simulator were not timed.

Flow measurements on earlier trees
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures below were taken on earlier trees while the flow was arranged,
the first of them before the top-level jobs decoded. They give the reasons
for the order and options above, and are not run times of this build.

We measured every item on its own, one to three at a time, as the user and
system CPU time of one make target. The machine was shared with other work
(load average 20 to 40 on eight cores), so wall times were inflated and only
CPU times are used. The tree was the same for both flows. The targets were:

* ``TEST_DIR/verilator-models/KEY/build.done`` for each testbench,
* ``TEST_DIR/SIM/NAME/SEED.result`` for each run (with ``-o`` on its inputs
  and model, so that only the run is timed),
* ``TEST_DIR/prep/NAME.done`` for each test,
* ``build/elab/TOP``,
* the commands of ``make lint`` and ``make model-check`` one by one,
* ``make mutants`` against the former ``scripts/mutants.py run``.

.. list-table:: CPU time by work item, in seconds
   :header-rows: 1

   * - Work
     - Items
     - Former flow
     - Current flow
   * - Verilator builds
     - 23 models (22 now)
     - 4,558
     - 1,378
   * - Simulator runs, compile included
     - 185
     - 1,636
     - 1,636
   * - Verilator runs
     - 185
     - 733
     - 733
   * - Test inputs
     - 132 tests
     - 79
     - 79
   * - Lint
     - 24
     - 50
     - 50
   * - Model checks
     - 9
     - 85
     - 85
   * - Elaboration check
     - 12
     - 6
     - 6
   * - Mutants (former figure with the unchanged runs)
     - 25 rows
     - 503
     - 400
   * - Total
     -
     - 7,650
     - 4,367

The Verilator runs were timed on the current models. Seven of them were also
timed on the former models. Two figures are given where a run was timed
twice.

.. list-table:: CPU time of Verilator runs on former and current models, in seconds
   :header-rows: 1

   * - Run
     - Former models
     - Current models
   * - ``top_index_wrap``
     - 208
     - 212 or 242
   * - ``top_random``
     - 27
     - 30
   * - ``harq_sizes``
     - 4.1
     - 4.8
   * - ``cb_ctrl_jobs``
     - 5.8 or 5.4
     - 5.8 or 5.2
   * - ``cb_ctrl_loader_bg1``
     - 4.9 or 4.5
     - 5.2 or 4.5
   * - ``model_ldpc_dpi_bg1``
     - 1.8
     - 1.2
   * - ``top_ldpc_single_cb``
     - 3.1
     - 3.0 or 4.6

Repeated runs of one model differ by up to 15 % on the long runs and up to
half on runs of a few seconds on this machine, so no slowdown from the -O0
files could be told apart, and the former column repeats the current figure.
The top-level runs may be up to a tenth slower, which would add about 30 s of
CPU. The longest run is ``top_index_wrap`` under Verilator.

We estimate the wall time on eight cores from these figures as follows.

* Former flow. The steps ran one after the other, so the run took the sum
  over the steps of the longer of the step's longest chain and its CPU time
  over eight. The test step was bound by the top-level testbench, whose build
  took 1,304 s of CPU, 179 s of them in verilation and most of the rest in the
  one file with the testbench process, which no other core can share. With
  ``top_index_wrap`` behind it, that chain is about 1,350 s. Lint (16 s), the
  model checks (42 s), elaboration (2 s) and the mutants (63 s) add about
  120 s, so the former flow needed about 25 minutes on the tests of that
  tree.
* Current flow. One pool takes all the work, so the run takes the longer of
  the longest chain and the total CPU time over eight. The longest chain is
  the top-level testbench, with 110 s of verilation, at most 192 s of C++ (its
  whole build on one core) and ``top_index_wrap`` (212 s to 242 s). It takes
  between 360 s and 550 s. The total is 4,367 s of CPU, 546 s over eight cores, so the
  estimate is about 9 minutes.

The estimate assumed that make packs the jobs without gaps and was taken
while the top-level LDPC, HARQ and turbo tests still completed their jobs as
UNSUPPORTED. With every path decoding, ``.ci/run`` measured ``make ci`` at
1,425 s (24 minutes) on eight cores, with 382 runs passing, before coverage
joined the steps. The decoded top-level runs, not the builds, now set the
time. We have not yet measured where in the runs it goes.

Coverage instrumentation makes the models larger and slower. We timed models
and runs with no coverage, with counters everywhere, and with counters in the
RTL only (``dv/coverage.vlt``), which is what CI builds. The targets were the
same as above, and the machine carried a load of 11 to 68 on eight cores, so
repeats differed by up to a third on short runs.

.. list-table:: CPU time of instrumented models and runs, in seconds
   :header-rows: 1

   * - Item
     - No coverage
     - Counters everywhere
     - Counters in the RTL only
   * - Build of ``abj_crc_tb``
     - 7.9
     - 8.4
     -
   * - Build of ``abj_turbo_siso_tb``
     - 39.5
     - 50.7
     -
   * - Build of ``abj_harq_tb``
     -
     - 117.6
     - 84.3
   * - Build of ``abj_top_turbo_tb``
     - 175.8
     - 270.3
     - 223.4
   * - Build of ``abj_top_tb``
     -
     - 518.9
     - 534.8
   * - Run of ``top_index_wrap``
     -
     -
     - 286.6
   * - Run of ``top_random`` (seed 1)
     -
     -
     - 215.7
   * - Run of ``top_turbo_cycles``
     - 5.6
     - 8.0
     - 5.8
   * - Run of ``top_turbo_sizes_0``
     - 13.3
     - 18.9
     - 14.0
   * - Run of ``harq_sizes``
     - 2.6
     - 3.3 and 3.1
     - 4.0

Most of the cost of counters everywhere sat in the testbench processes of
``abj_top_turbo_tb`` and ``abj_harq_tb``, so the counters now stay in the
RTL. With them the build of ``abj_top_turbo_tb``, the turbo testbench of
that tree, took about a quarter more CPU than without coverage and its runs
about 5 % more. ``abj_top_tb`` gained
nothing from keeping the counters out of its testbench. We did not build it
without coverage on this tree, and the run figures earlier in this section
date from before its jobs decoded, so they cannot be compared. The runs of
``top_index_wrap`` and ``top_random`` in the table of instrumented runs now
take far more than the per-run figures earlier in this section, and they set
the longest chain. At the ratios of ``abj_top_turbo_tb``, coverage adds
about 370 s to the 1,378 s of the builds and 40 s to the 733 s of the
Verilator runs, under a minute of wall time on eight cores. Judging the data
(``scripts/coverage.py`` over 192 data files) took 4.4 s.

A whole ``make coverage`` with ``JOBS=3`` under a load of 40 to 60 took
3,136 s of CPU and 58 minutes, with the three top-level models built
beforehand (745 s for ``abj_top_tb`` and ``abj_top_ldpc_tb`` with counters
everywhere, ``abj_top_turbo_tb`` as in the table). Its top-level runs used
models with counters everywhere, so the figure is higher than CI would see.

The front-end, LDPC, HARQ and turbo tests now share one testbench, so one
Verilator model serves every top-level test. Its build took 545 s of CPU
(243 s of verilation and 302 s of C++, target
``TEST_DIR/verilator-models/KEY/build.done``), against 459 s for the former
front-end testbench alone, measured the same way without the shared runtime.

Most of that went into copies of testbench tasks. Verilator copies a task
into every caller, so the three test processes (front end, LDPC and turbo
jobs) were 185,144, 91,946 and 153,826 lines of C++, and the gate
optimization spent 874 s of the 1,068 s of wall time of a verilation run
with ``--stats``. Verilator refuses ``no_inline_task`` on a task that reads
module variables (IMPURE), which nearly every testbench task does. The
tasks that the tests call from many places (``wait_done``, the job
submissions, a code load and the register accesses of the job tests) are
therefore run by one process each, and the callers only queue their
arguments and wait. The descriptor builders read no module state and carry
``no_inline_task``. The diff of ``1a3f61e`` removes no check line other than
the two register-response checks, which the new access process makes as one
check on both reads and writes. The processes are now 74,627, 20,515 and
28,428 lines.

.. list-table:: Build of the top-level model, ``make -j2`` of the target above
   :header-rows: 1

   * - Run
     - Tree
     - CPU, whole target
     - Verilation
     - Load average
   * - 1
     - Before (``8d55d7c``)
     - 682.5 s
     - 292 s, in a separate run with ``--stats``
     - 45 to 60
   * - 1
     - After
     - 570.1 s
     - 98 s
     - 37 to 58
   * - 2
     - Before (``8d55d7c``)
     - 731.6 s
     - 268 s
     - 7 to 25
   * - 2
     - After
     - 525.4 s
     - 88 s
     - 7 to 23

The figures include the shared runtime and the DPI objects, which the target
rebuilds and which took 20.8 s on their own. Verilation figures other than
the first come from Verilator's report in the same build. Verilation fell
by two thirds, while the C++ part did not clearly shrink (about 370 s to
451 s in the first pair, 443 s to 417 s in the second). Verilator 5.052
joins the smaller source files into eight unity files
(``Vabj_top_tb_vm_classes_N.cpp``) before the C++ build, so the per-object
-O0 rule above reaches only a process file that stays on its own, and the
two job processes are now built at -O1. In an intermediate build the
54,000-line turbo process was compiled at -O1 inside one unity file, which
alone took 160 s of CPU, although the rule named it for -O0. The machine was
shared, and the two runs of one tree differ by 7 to 8 %.
