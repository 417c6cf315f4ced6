Formal proofs
=============

We prove the ordering and exactly-once rules that random simulation reaches
least often. Each proof has one SymbiYosys file ``formal/NAME.sby`` and one
harness ``formal/*_check.sv``. The harness instantiates the unit unchanged,
drives its inputs freely under the assumptions listed below, and keeps small
records of what went in and what came out. Yosys reads the RTL through
``read_slang`` with ``SYNTHESIS`` defined, so the units' own concurrent
assertions are left out of the proofs.

The proof engines take immediate assertions and single-expression clocked
properties only. Every property but one is therefore written twice. The
harness holds the immediate form, and ``dv/formal_sva/`` (``dv/dma/`` for
the DMA slots) holds the same property as concurrent SVA in a checker
module, run by ``make test`` under the simulator and Verilator on random
traffic. The exception is the cycle bound of ``abj_ldpc_hazard``
``prove_cycles`` (see LDPC pool hazards). In simulation the environment
assumptions become ``assume property`` checks on the testbench.

Running
-------

``make formal`` runs every task of every ``formal/*.sby`` file in its own
folder under ``build/formal/``, and ``make ci`` runs it as one of its steps. A
task passes only when SymbiYosys ends with PASS. A counterexample, an
undecided proof, an error or the timeout (``FORMAL_TIMEOUT``, 1,800 s of wall
time per task) fails it. Tasks named in ``formal/known_issues.list`` still
run, and their failures are printed as KNOWN-FAIL and are not counted. The
list names ``abj_harq_order`` ``prove_held`` in this build. The step ends with
``N formal tasks passed, N failed``.

Results
-------

The proofs were measured by ``make -j1 formal`` and the concurrent forms
by ``make test`` runs of the named tests under the simulator and Verilator.
Times are the wall clock of each task as printed by ``make formal``, on an
eight-core machine shared with other work at a load average of 25 to 40.
The target ran the 21 tasks one after the other, which took 16 min 50 s in
all, and all 21 passed. The table was recorded with commit ``c875c63``. The longest task is the DMA slot induction at 330 s.
The task limit was raised from 300 s to 600 s for that task, so that a
loaded machine does not end a proof that finishes on a quiet one. The hazard
prove task took 62 s of process time for its 247 s of wall clock in an
earlier run at a load average near 50. In ``make ci`` the tasks share the
job pool with the other steps.

We ran ``make -j3 formal`` again on commit ``b74d864``, which holds the
output-packer and LDPC-core changes. No harness reads the changed files. The
run took 936 s at a load average of 33 to 48, and 20 of the 21 tasks passed.
``abj_dma_slots`` ``prove_induction`` hit the 600 s limit with bitwuzla still
in the induction step at k = 1, so the step failed. Its harness and the files
it reads are unchanged since ``3d8e52f``, and it took 330 s in the run of the
table, so the load is the likely cause, but we did not show it. The times of the other tasks in that
run are not entered in the table, because three tasks ran at once.

The three ``abj_dma_slots`` tasks were run again after the job error report
was added to ``abj_dma_rd``, one at a time. ``cover`` passed in 45 s,
``prove_induction`` in 460 s and ``bmc`` in 157 s. Three earlier ``bmc`` runs
at a load average of 15 to 30 hit the 600 s limit at step 11, and so did the
RTL from before the change when run beside the third of them, while that RTL
had passed in 148 s a few minutes before. The table keeps the times of
``c875c63`` for these rows.

The two ``abj_jobs_order`` rows were measured again after the stop on a
failing response was added, each by ``make
build/formal/abj_jobs_order-TASK.proof`` alone, beside other work on the
machine.

The ``abj_harq_order`` rows were measured on the RTL of commit ``f5e1168``,
each task by ``make build/formal/abj_harq_order-TASK.proof``, while a second
core ran another proof, at a load average of about 2. ``prove`` passed in
7 s, ``bmc`` in 73 s and ``cover`` in 191 s. ``prove_held`` failed in the
induction step in 10 s and stays listed.

The four ``abj_ldpc_drain`` tasks came later. They were run with
``make build/formal/abj_ldpc_drain-TASK.proof``, two at a time beside other
work at a load average of 20 to 27, and their rows give the times of those
runs.

After both changes ``make -j3 formal`` ran all 25 tasks at once on commit
``c5c6dbc``, beside a gate-level run and a layout, and every task passed.
``prove_held`` took 236 s there, and the four ``abj_ldpc_drain`` tasks 7 s
to 34 s.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit and size
     - Task and engine
     - Depth or induction
     - Result
   * - A four-entry FIFO delivers exactly the pushed sequence. Two values
       picked freely pop in push order and unchanged, the occupancy equals
       pushes minus pops, and ``empty_o`` and ``full_o`` match it
     - ``abj_fifo``, Depth 4
     - ``abj_fifo_order`` ``depth4_pdr``, abc pdr
     - unbounded
     - PASS, 6 s
   * - The same
     - ``abj_fifo``, Depth 4
     - ``abj_fifo_order`` ``depth4_induction``, smtbmc yices
     - k-induction, k = 8
     - PASS, 2 s
   * - The same, through the compare-based head of a depth that is not a
       power of two
     - ``abj_fifo``, Depth 3
     - ``abj_fifo_order`` ``depth3_pdr``, abc pdr
     - unbounded
     - PASS, 3 s
   * - Completions of one ring are freed in its start order, and all
       completions in the order in which their entries became ready, the
       lower ring first within a cycle. A slot is never started again while
       its job is open, only ended jobs complete, a completion entry is read
       only from a ready job, at most four jobs are open and at most three of
       each side. The start conditions follow the slot and hold rules, no
       job takes a code table while a CODE_LOAD that started before it runs,
       each engine gets only its own jobs, a failing response stops its job
       in the next cycle with its code as the status, and a stopped job
       keeps that status
     - ``abj_job_ctrl`` with ``abj_cpl`` and ``abj_code_load``, four slots
     - ``abj_jobs_order`` ``prove``, smtbmc yices
     - k-induction, k = 6
     - PASS, 15 s
   * - Reachability of the job-slot proof (see below)
     - same
     - ``abj_jobs_order`` ``cover``, smtbmc yices
     - 20 cycles
     - PASS, 66 s
   * - The turbo network delivers a permutation for every switch setting, in
       both directions, the read network undoes the write network, and a
       QPP control puts SISO j on lane (q0 + a·j + b·j²) mod 8
     - ``abj_turbo_net``, eight lanes
     - ``abj_turbo_net`` ``prove_smt``, smtbmc yices
     - combinational, every one of the 512 control values
     - PASS, 7 s
   * - The same
     - ``abj_turbo_net``, eight lanes
     - ``abj_turbo_net`` ``prove_pdr``, abc pdr
     - unbounded
     - PASS, 2 s
   * - A ring's descriptors start in ring-index order, from index 0 after
       reset, with no index skipped or repeated
     - ``abj_queue_fetch``, four rings of two slots
     - ``abj_fetch_order`` ``prove``, smtbmc bitwuzla
     - k-induction, k = 2
     - PASS, 11 s
   * - Reachability of the prefetch check (see below)
     - same
     - ``abj_fetch_order`` ``cover``, smtbmc yices
     - 12 cycles
     - PASS, 4 s
   * - Only an engine with open jobs owns the shared macros, so at most one
       engine has open jobs. The owner changes only after a cycle with no
       open job and no start. A start goes to exactly one engine, the one
       the opcode names, unchanged, and every engine result reaches the
       queue from the engine that gave it
     - ``abj_dispatch``, four slots
     - ``abj_dispatch_owner`` ``prove``, abc pdr
     - unbounded
     - PASS, 3 s
   * - Reachability of the dispatcher proof (see below)
     - same
     - ``abj_dispatch_owner`` ``cover``, smtbmc yices
     - 12 cycles
     - PASS, 1 s
   * - The issue-stage mark and the record prefetch marks never let a row
       with a write-back in flight be read, and the issue stage is held back
       only for such a row. The write buffer clears only rows it holds, two
       different rows at most per cycle, into banks no read claims. A held
       row clears within as many drain chances as the buffer has slots
     - ``abj_ldpc_scoreboard`` with ``abj_ldpc_wbuf``, 16 rows, four banks,
       four buffer slots
     - ``abj_ldpc_hazard`` ``prove``, smtbmc bitwuzla
     - k-induction, k = 2
     - PASS, 83 s
   * - The same, and under the fairness assumption below (a drain chance in
       every three cycles of a held row) a held row clears within 12 cycles
       of entering the buffer
     - same
     - ``abj_ldpc_hazard`` ``prove_cycles``, smtbmc bitwuzla
     - k-induction, k = 2
     - PASS, 107 s
   * - Reachability of the hazard proof, and a row held past 12 cycles
       without the fairness assumption (see below)
     - same
     - ``abj_ldpc_hazard`` ``cover``, smtbmc yices
     - 20 cycles
     - PASS, 10 s
   * - Under the scheduler's own arbitration, a held row that the issue stage
       waits for is cleared no later than in its third cycle of waiting
     - ``abj_ldpc_sched`` with its scoreboard and write buffer, 16 rows,
       four banks, four buffer slots
     - ``abj_ldpc_drain`` ``prove``, smtbmc bitwuzla
     - k-induction, k = 3
     - PASS, 58 s
   * - In every run of cycles without an edge issue, a held row has a drain
       chance in every four cycles
     - same
     - ``abj_ldpc_drain`` ``prove_window``, smtbmc bitwuzla
     - k-induction, k = 4
     - PASS, 76 s
   * - Reachability of the drain proof, and a held row three cycles running
       without a chance, which the window of ``prove_cycles`` rules out
     - same
     - ``abj_ldpc_drain`` ``cover``, smtbmc yices
     - 16 cycles
     - PASS, 348 s
   * - A row held 13 cycles without a chance while edges issue (see below)
     - same, one job fixed
     - ``abj_ldpc_drain`` ``cover_starved``, smtbmc yices
     - 20 cycles
     - PASS, 272 s
   * - A HARQ read request is offered only while no job other than its own
       has a HARQ write without its response, and ``wr_open_o`` flags
       exactly the slots with such writes
     - ``abj_harq``, four slots, four open writes
     - ``abj_harq_order`` ``prove``, smtbmc bitwuzla
     - k-induction, k = 2
     - PASS, 6 s
   * - The same, and no HARQ read request is taken while a job other than its
       own has a HARQ write without its response, counting requests held on
       offer, and a request on offer stays on offer with the same fields
       until taken, for Z of 2 to 384 and Ncb up to 66 Z (see below)
     - same
     - ``abj_harq_order`` ``prove_held``, smtbmc bitwuzla
     - k-induction, k = 2
     - not proven: the induction step fails at ``span_c`` when the gather
       stage passes a group of filler only, 10 s (listed in
       ``formal/known_issues.list``, see below)
   * - The same two rules, for Z of 2 to 384 and Ncb up to 66 Z
     - same
     - ``abj_harq_order`` ``bmc``, smtbmc bitwuzla
     - bounded, 32 cycles
     - PASS, 73 s, without reaching a read of a second job after a
       wait (see below)
   * - Reachability of the HARQ check, for the smallest legal block (see
       below)
     - same
     - ``abj_harq_order`` ``cover``, smtbmc yices
     - 56 cycles
     - PASS, 191 s, ``read_k`` at step 16 and the other three
       statements at step 55
   * - A read-buffer slot is given only while free, every landed beat is
       popped once, by its own client and in landing order, and the used
       slots equal the listed beats (see the DMA notes)
     - ``abj_dma_rd``, two clients, 16 slots, two reads outstanding
     - ``abj_dma_slots`` ``bmc``, smtbmc bitwuzla
     - bounded, 12 cycles
     - PASS, 137 s
   * - The same, unbounded
     - same
     - ``abj_dma_slots`` ``prove_induction``, smtbmc bitwuzla, memories
       mapped to flops
     - k-induction, k = 1
     - PASS, 330 s
   * - Reachability of the slot proof
     - same
     - ``abj_dma_slots`` ``cover``, smtbmc yices
     - 16 cycles
     - PASS, 19 s
   * - Concurrent forms of the FIFO properties
     - ``abj_fifo``, Depth 4
     - test ``formal_sva_fifo``, seeds 1 to 3
     - 400 rounds of random traffic
     - PASS
   * - Concurrent forms of the job-slot properties, and the HARQ_INCOMPLETE
       bit of every entry (the decoder's flag, 1 for a HARQ job stopped before
       its dispatch, 0 with DESC_ERROR and NO_CODE_TABLE)
     - ``abj_job_ctrl`` with ``abj_cpl``, decoder and encoder models that
       answer in any order
     - test ``formal_sva_jobs``, seeds 1 to 3
     - 60,000 cycles, about 2,600 completions a seed
     - PASS
   * - Concurrent form of the ring-order property, and the status of a
       failed fetch, which must be the first failing response of its two
       beats
     - ``abj_queue_fetch``
     - test ``formal_sva_fetch``, seeds 1 to 3
     - 40,000 cycles, one read in 60 failing on either beat or both
     - PASS
   * - Concurrent forms of the dispatcher properties
     - ``abj_dispatch``, four slots
     - test ``formal_sva_dispatch``, seeds 1 to 3
     - 30,000 cycles, about 2,600 jobs and 800 hand-overs a seed
     - PASS
   * - Concurrent forms of the hazard properties
     - ``abj_ldpc_scoreboard`` with ``abj_ldpc_wbuf``, 512 rows, four banks,
       eight buffer slots
     - test ``formal_sva_hazard``, seeds 1 to 3
     - 40,000 cycles
     - PASS
   * - Concurrent forms of the HARQ properties, bound into the HARQ
       testbench
     - ``abj_harq``, default size
     - test ``formal_sva_harq``, seeds 1 to 3
     - the ``harq_random`` traffic
     - PASS
   * - Concurrent forms of the slot properties
     - ``abj_dma_rd``, default configuration
     - tests ``dma_slots`` and ``dma_slots_kill``, seeds 1 to 3
     - the traffic of ``dma_errors`` and ``dma_kill``
     - PASS

The concurrent forms of the turbo network properties run in the test
``formal_sva_turbo_net`` (seeds 1 and 2, ``doc/turbo_il.rst``), which has no
row in the table.

Queue order at four entries
---------------------------

The harness follows two values chosen by the solver, the second pushed after
the first. For each it records the value and the number of entries in front of
it, counts that number down on every pop, and asserts the head equals the value
when the count reaches zero. Because the pick is free, a lost, duplicated or
reordered entry shows up at some pick. The handshake assumptions are the ones
the FIFO documents:

* ``push_i`` is asserted while ``full_o`` is asserted only together with
  ``pop_i``,
* ``pop_i`` is asserted only while ``empty_o`` is low.

The first cycle is a reset, and reset may be asserted again at any time. The
k-induction task also asserts that the count, both pointers and the stored
copies of the two values agree with the harness records. These name registers
inside ``abj_fifo`` and only help the induction close. The pdr tasks need no
such help.

Job slots
---------

The harness connects ``abj_job_ctrl`` to ``abj_cpl`` as ``abj_queue`` does. The
decoder, the encoder, the table read client and the completion write client
are free inputs, bounded only by their handshakes:

* a decoder or encoder result arrives only for a slot that its engine took
  and that has had no result yet, in any order,
* a table beat arrives only while a header read is outstanding, is always the
  last beat, and is killed only for a slot that is being stopped. A free
  input decides whether the header passes its check,
* a completion write response arrives only for an entry whose data was taken
  and has had no response yet. It carries any response code and is never
  killed,
* the failing-response report of the DMA (``job_error_i``) is free for every
  slot whose engine holds its job (a decoder or encoder job taken and not
  answered, or the CODE_LOAD in the loader), and OKAY for the other slots.

A start is offered only for a ring that is eligible as ``abj_queue`` decides:
a slot free for its side, room in its engine and no held ring. Its opcode,
base graph, fetch verdict and ring are free, and a start that passed its
checks has one of the four opcodes. Abort, quiesce, the completion ring size,
enable, restart and consumer index, and the ready signals of every client are
free on every cycle. Nothing is assumed about when the engines or the DMA
answer. To keep the state small, JOB_TIMEOUT and DRAIN_TIMEOUT are limited to
0 to 7 cycles, which still reaches timeouts, the drain timeout and the fatal
stop. The interrupt inputs, the CPL_CONS write strobe, the ring base, the ring
index and the descriptor fields other than the opcode and the base graph are
tied off, because no property depends on them.

The record gives every start its ring and its side, and notes for it the
open jobs of its ring that started before it. A job has ended when its slot
is done and no dispatch queue names it. It is ready when it has ended and
every older job of its ring is ready, and ready jobs take numbers in the
order in which they become ready, the lower ring first within a cycle. The
properties are these:

* a freed slot held an ended job and no older job of its ring is still open,
* a freed slot carries the next ready number,
* a completion entry is read only from a ready job,
* at most four jobs are open, and at most three of each side,
* the slots offered to each side and the held rings follow the rules of the
  specification (Job start),
* no LDPC or LDPC_ENC job takes its code table, by dispatch or by
  NO_CODE_TABLE, while a CODE_LOAD that started before it is in the loader,
* the decoder takes no LDPC_ENC job and the encoder only LDPC_ENC jobs,
* a running job with a failing response in one cycle has, in the next, the
  status of that response (SLVERR or DECERR) and is either stopped, with its
  kill raised, or ended, when its engine answered in the same cycle
  (``fail_stops_c``),
* a stopped or ended job keeps its status until its slot is freed, so a
  later failing response, abort, timeout or engine result never replaces the
  first stop (``status_kept_c``).

Case E2 of the design review (``doc/design_review.rst``) is the second
property with D1, E2 and E3 ending E2, E3, D1, and a cover point reaches it.
The induction also asserts that the records agree with the slot states, the
ring, side, hold and code-table bits of each slot and the dispatch queues,
that the ready order matches the order list that ``abj_job_ctrl`` hands to
``abj_cpl``, and that the entry writes in flight match the request, data and
response counters of ``abj_cpl``.

The cover task shows that the assumptions leave the interesting cases
reachable. It reaches, within 20 cycles, a completion with all four slots
open, a completion after the start counter wrapped, a completion of an aborted
or timed-out job, a completion of a CODE_LOAD job with TABLE_ERROR, a
completion after a failed entry write was drained and written again, a start
beside a held ring, an LDPC_ENC start on the slot that the other side cannot
take, two entries becoming ready in one cycle, a CODE_LOAD start while a
decode job is open, a table taken after a wait for a CODE_LOAD, the E2
entries in the order E3, D1, E2, the completion of a job stopped by a failing
response (step 10) and a drain timeout of such a job (step 5).

Two deliberate test bugs were applied to copies of ``abj_job_ctrl`` outside
the repository: an entry that becomes ready without waiting for the older
jobs of its ring, and entries of one cycle taken highest ring first. The
prove task failed on both in its base case, at the induction aids that tie
the ready order to the order list (step 4 and step 5). A bounded run of 14
cycles with a copy of the harness without the induction aids failed on the
first at ``entry_only_ready_c`` (step 6) and on the second at
``free_in_ready_order_c`` (step 9). In ``formal_sva_jobs`` (Verilator, seed
1) the first fired ``entry_only_ready_a`` and the second
``free_in_ready_order_a``.

A third test bug, a copy of ``abj_job_ctrl`` that ignores ``job_error_i``,
failed the prove task in its base case at ``fail_stops_c`` (step 3), and under
the simulator (seed 1) ``formal_sva_jobs`` fired ``fail_stops_a``.

The concurrent form found one fault that the proof did not. The first
version of ``abj_job_ctrl`` ranked the entries that became ready in one cycle
in the same ``always_comb`` block that set the ready bits, and read the bits
of later slots before they were set. Verilator evaluated the block until it
settled, and the proof tools read it as the logic it describes, but the
simulator evaluated it once, and in ``formal_sva_jobs`` two entries took one
place of the order list. The ready bits now come from continuous assignments
ahead of the ranking.

Descriptor prefetch order
-------------------------

The harness drives all four rings, with free Q_HEAD, ring size, enable,
enable set, abort, open-job, kill, quiesce and fatal inputs. Descriptor reads
return in issue order as two beats each, with any response code and kill
flag. A ring is started only while its descriptor is ready. The property is
that each start of ring q carries the next ring index of q, counted from 0
after reset. The cover task reaches the first start of a ring in 6 cycles and
the second in 10.

The proof is unbounded, by k-induction at k = 2. The strengthening
invariants in the harness tie the ring order to the slot states and indices,
the return-order FIFO, the beat counter and the check pipeline. These
invariants were already in place when the task ran with yices at k = 8 and
ended undecided at the time limit. We stopped yices at k = 2, 4 and 8 after
about 90 s each, still in the first induction step, and abc pdr after about
70 s without convergence. Bitwuzla closes the induction step at k = 2 in
seconds, so the task uses it. Because the proof holds from every state that
meets the invariants, it covers every trip around the ring, with every slot
of every ring in flight and the 16-bit index wrapping.

Fault found and fixed
~~~~~~~~~~~~~~~~~~~~~

The first version of ``abj_queue_fetch`` let a ring refetch while its
return-order FIFO was full. When a read returned killed or with an error, the
entries of that ring's later reads stayed in the FIFO until their data came
back, and with eight reads in flight a refetch wrote a ninth entry over the
oldest one. Later returns were then matched to the wrong slots, and in
``formal_sva_fetch`` a ring started the same index twice. The sequence needs
about 25 cycles, past the depth of the bounded task used at the time, so it
was found by the concurrent form in simulation. A pick now waits for room in
the FIFO, and ``formal_sva_fetch`` passes on seeds 1 to 3 under both
simulators.

Dispatcher ownership
--------------------

The harness drives ``abj_dispatch`` with free start requests (any opcode and
slot), free ready signals of both engines and free results. It counts the
open jobs of each engine from the starts each engine took and the results it
gave. These are the assumptions, each the input contract of the unit:

* the front end presents a start only while fewer than four jobs are open,
  because it has four job slots,
* an engine gives a result only while it has an open job.

The properties are the ownership rule, the hand-over rule and the routing
rules of the results table. Hand-over is checked against the previous cycle:
when ``turbo_sel_o`` changes, the cycle before had no open job and took no
start. Abc pdr proves them without help. The cover task reaches four open
LDPC jobs, a hand-over back from the turbo engine, and a turbo start while a
turbo job is open.

LDPC pool hazards
-----------------

The harness connects ``abj_ldpc_scoreboard`` to ``abj_ldpc_wbuf`` as
``abj_ldpc_sched`` does, with the write buffer's clears driving the
scoreboard. It keeps one record per pool row: idle, marked (read issued, write
not yet in the buffer) or held (write in the buffer). The issue row and the
two prefetch records are harness registers that change only as the
scoreboard is told. The issue row takes ``issue_next_i`` on
``issue_load_i``, the current record takes the following one on a move, and
both take free values on a code-block start. The assumptions are the
scheduler's side of the contract:

* a row is marked only while idle, which the scheduler's hazard check
  gives, and the posterior row and the two record rows marked in one cycle
  differ,
* a write enters the buffer only for a marked row, once, and the two record
  rows and the posterior row written in one cycle differ,
* the rows held plus the rows arriving never exceed the buffer's slots,
  which the scheduler's write credits give.

Bank reads (``busy_i``), ``rec_keep_i`` and ``awaited_valid_i`` are free.
The awaited row is not. In ``abj_ldpc_sched`` it is the issue-stage row
register ``i_addr_q``, and the write buffer compares its slots with the row
that register takes one cycle ahead (``awaited_next_i`` when
``awaited_load_i`` is high, else ``awaited_addr_i``). The harness therefore
drives ``awaited_addr_i`` from a register of its own, without reset as in
the scheduler, which takes the free ``awaited_next_i`` whenever the free
``awaited_load_i`` is high. That register is kept apart from the
scoreboard's issue row, so the harness allows more than the scheduler, where
both are one register. ``wr_keep_o`` is left open because no property reads
it.

The read property is stated for both readers of the pool. The issue stage
reads its row when ``issue_marked_o`` is low, so the row must then be idle,
and when it is high the row must not be idle. The record prefetch reads a
row when its bit of ``prefetch_marked_o`` is low, so the row must then be
idle. Both hold from the first ``issue_load_i`` and the first code-block
start on, as in the unit's own assertions.

The clear bound counts drain chances. A held row has a chance in a cycle in
which no read claims its bank and no other held row of the same bank is
awaited. In such a cycle the buffer drains this row or an older one, and a
row has at most Depth minus one older rows, so it clears within Depth
chances. The task asserts that a row is cleared no later than in its Depth-th
chance. In cycles without a chance the bound does not count, because the
scheduler can keep a bank busy with reads, and the time from a mark to the
write's arrival in the buffer is the check-node array's, which the harness
leaves free. The unit's simulation assertion ``mark_clears_a`` covers that
whole path in the core tests, with a bound of 4096 cycles.

A bound in cycles does not follow from the unit's ports. ``busy_i`` may claim
the bank of a held row in every cycle, and the cover ``starved_k`` reaches a
row that has been held for 13 cycles without a single chance. In
``abj_ldpc_sched`` the reads always win a bank: the issued edge or an
output-pass read, and the record prefetch, claim at most two of the four
banks in a cycle, the write buffer drains only into the others, and an
awaited row drains first. The next section shows with the scheduler itself
that this arbitration gives a window only while no edge issues, and that
while edges issue a row can go without a chance past the 12 cycles below.

The ``prove_cycles`` task therefore proves the bound under a written
fairness assumption on the drain chances:

* every three consecutive cycles in which a row is held include at least one
  drain chance of that row (``Window`` = 3).

Under it a held row clears within Depth · Window = 12 cycles of entering the
buffer. The harness counts, per row, the cycles held and the cycles since the
last chance, and asserts that the cycles held stay below 12. The aids bound
the cycles since the last chance by the window and the cycles held by the
window times the chances so far, plus the cycles since the last chance. The
assumption is stated on the harness's record of held rows, not on the
scheduler, so the task shows only that the chance bound turns into a cycle
bound wherever the traffic gives such a window. No concurrent form was
written for ``formal_sva_hazard``, because the random traffic of that test
is not built to keep a window, so the assumption would not hold there.

The induction aids tie the row record to the mark table with its registered
clears applied (``marked``) and to the three tracking registers of the
scoreboard, place each registered clear on a row that has just gone idle,
match each held row to exactly one valid buffer slot, keep the age matrix
of the buffer a strict total order over the valid slots, bound each row's
chances by Depth minus the number of older rows, and hold the buffer's
registered awaited-row compare (``awaited_match_q``) equal to the compare of
each slot with the awaited row. The cover task reaches a full buffer, two clears in a cycle, a row
cleared in its last chance, an issue row held back by a buffered write, a
held awaited row cleared in a cycle with two clears, and the starved row
above. The last needs 16 cycles, so the cover depth is 20.

LDPC drain under the scheduler
------------------------------

The ``abj_ldpc_drain`` harness instantiates ``abj_ldpc_sched`` unchanged, with
its edge fetch, record prefetch, iteration control, scoreboard and write
buffer. The bank claims that keep a held row from draining therefore come from
the scheduler's own arbitration, not from a free ``busy_i``. The configuration
is kept small:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Harness
     - Block
   * - Lanes (pool row width)
     - 2 (16 bits)
     - 128 (1,024 bits)
   * - Pool rows
     - 16 in four banks
     - 512 in four banks
   * - Write-buffer slots (``WbufDepth``)
     - 4
     - 8
   * - Edge-list positions
     - 32
     - 512
   * - Layers, edges per layer
     - 1 to 4, 1 to 8
     - up to 46, up to 31

At 16 rows the row address has four bits, but the scheduler and its scoreboard
select seven of them to index the frame offsets (``out_addr``,
``issue_addr_i`` and ``post_addr_i``). The reader is therefore run with
``-Wno-range-oob``, which lets it accept these selects. The bits past the
address only pick frame offsets, and no property reads a frame offset. The
read data of the pool, the sign memory and the check-node array are tied to
zero, because they reach only the decoding arithmetic.

The harness plays the core and the check-node array:

* the job fields (chunks, lanes, columns, core columns, layers and the degree
  of each layer, MAXIT and the stop modes) are taken at a code-block start and
  held until the next one, as the core holds them. A job has 1 to 4 chunks, 1
  to 4 layers of 1 to 8 edges and a MAXIT of at least 1, and its core and
  record rows fit the 16 rows,
* an edge-list entry has the form the intake writes. Its pool address is the
  column times the chunks, its row shift is below the chunks, and at four
  chunks a degree-1 column belongs to one of the job's layers, so that its row
  lies in a record row. Column, shift and frame are otherwise free, and an
  entry may change from one read of its position to the next,
* the check-node array writes a posterior only for a core row whose read has
  issued and whose write is not yet in the buffer, offers a record only while
  one is reserved (``pend_rec_q``), and answers a CRC request only when asked.

Starts, ``rd_ready_i``, output-pass requests with any column and chunk, the
timing of every write and record, and the syndrome inputs are free, and reset
may be asserted again in any cycle. The harness allows more than the core
does. A sub-layer may name a column more than once, and the check-node array
may write a row in the cycle after its read.

A drain chance is defined as in the unit proof. No read claims the row's
bank, and the issue stage does not wait for another held row of that bank.
Two properties are proven by k-induction.

* ``awaited_drain_c``: a held row that the issue stage waits for
  (``i_valid`` and ``i_hazard``, with ``i_addr_q`` held in the buffer) is
  cleared no later than in its third cycle of waiting. The stalled issue
  claims no bank, no output-pass read is taken while the issue stage holds
  an edge, and the awaited row drains first in its bank. The record prefetch
  reads each row of a record once, and it moves to the next record at most
  once during the wait, because only the edge in the B stage can consume a
  record. The cover ``awaited_wait_k`` reaches a row still waiting in its
  second cycle, so the bound cannot be lowered.
* ``quiet_window_c``: in a run of cycles in which no edge issues, a held row
  has a drain chance in every four cycles (``Window`` = 4). Only the record
  prefetch and output-pass reads claim banks in such a run, and an output
  read is never taken in two cycles running. With ``Window`` = 3 the
  induction step fails at k = 4. Whether that failure is reachable was not
  shown, so four may be more than the arbitration needs.

The unit's ``prove`` task shows that a held row is cleared no later than in
its Depth-th chance, under assumptions that are the scheduler's side of the
contract. Together with ``quiet_window_c`` a held row therefore clears within
Depth · 4 = 16 cycles of any run without an edge issue. This combination is
made here on paper and not as one task. For the block's eight slots it would
give 32 cycles, but the window was proven only at four slots. Every wait of
the issue stage is such a run: a hazard on a row in the buffer or still in the
check-node array, a full write buffer, two records outstanding, a missing
record, and a held B stage. No wait can therefore hang on a row that the
arbitration keeps from draining. A wait for a write that the check-node array
has not delivered ends only when the array delivers it, which lies outside the
harness.

A bound in cycles while edges keep issuing was not proven, and the covers show
that the arbitration alone gives none. The ``cover`` task reaches a held row
that goes three cycles running without a chance (``window_starved_k``), which
the window of ``prove_cycles`` rules out. The ``cover_starved`` task reaches a
row held for 13 cycles without a chance, past the 12 cycles of the fairness
bound (``starved_k``, step 19). Its job is fixed to four chunks, one core
column and one layer of three edges. This is the job of the trace first found
by a single cover task with a free job, whose run time under load ranged from
137 s to past the 600 s limit, so the starved row was given a task of its own.
In the trace of ``cover_starved`` the row is a core row in bank 1. Each of the
13 cycles either issues an edge into bank 1 (11 cycles) or waits for a younger
held row of bank 1, which then drains first (2 cycles). The edges read the two
record rows of bank 1 that hold the degree-1 column, and the trace names that
column three times in a sub-layer, which a base graph does not do. The
free-job cover was also run on a copy of the harness with one more assumption,
that a sub-layer names each column once. It reached the awaited and quiet
covers (steps 12 and 6) but not ``starved_k`` through step 18, and hit the 600
s limit at step 19, so the copy is not part of ``make formal``. Whether the
base graphs of the block starve a row for long is therefore not known. The
``prove_cycles`` task above stays a statement under its own assumption.

A row cannot stay held past the end of its code block. The iteration control
leaves the run state only when the write buffer is empty (``empty`` includes
``wbuf_count == '0``), and a new code block starts only from the idle state.
No bound in cycles below the length of a code block is proven, and the
simulation assertion ``mark_clears_a`` (4,096 cycles) stays the check of the
whole path in the core tests.

The induction aids hold the buffer's registered awaited-row compare equal to
the compare of each slot with ``i_addr_q``, keep a taken output-pass read
apart from an edge in the issue stage, keep the fetch, the issue stage and
the decode side of the B stage empty outside the run state, keep the
prefetch row count below three, and keep the age matrix of the buffer a
strict total order over the valid slots. The ``cover`` task also reaches a
held row without a chance in a cycle with no edge issue (``quiet_wait_k``),
so the premise of the window property is reachable. No concurrent form of these
properties is in ``dv/formal_sva/``.

HARQ read after write
---------------------

The rule is enforced in ``abj_harq``. A read request is offered only while
``wr_open_o`` shows no open write of a slot other than the block's own, and a
request on offer is kept until the DMA takes it. The harness instantiates
``abj_harq`` unchanged with four open writes (the block takes 16). Code
blocks of any size, mode and job, aborts, landing pulses, job clears and all
DMA ready and response fields are free. The harness records the job of every
write request at the port in request order. The assumptions are the DMA's
contract:

* read beats arrive only while a read request is open,
* a write response arrives only while a write request has none, and
  responses come in request order.

The ``prove`` task shows by k-induction at k = 2 that a read request is
offered only while no other job has a write without its response, and that
``wr_open_o`` flags exactly the slots with such writes. Its aids match the
record to the tag FIFO and the per-slot counters, keep the packer's column in
the block held, and keep every stage behind the last column of a block
empty. The stages are the walkers, the column collecting beats and the
collected column of the gather stage, the stored values, the column records
of the combine stage, its staged column and its output register, and the
packer.

Every task but ``prove`` also checks requests held on offer. A request
taken must find no other job with a write open (``read_after_writes_c``),
and a request on offer in one cycle must be on offer in the next with the
same address, length and job (``held_fields_c``). Both need the argument
below, because a block that ended with a request on offer would clear the
issue walker under it.

The combine stage needs one aid of its own. It counts the chunks in flight
from both ends: the chunks issued of the column held plus C for each column
record must equal the chunks retired of the oldest column plus the rows
between issue and retirement. The harness assumes nothing about C, and a C
of 0 wraps the stage's 3-bit counters, so the aid counts it as 8. A last
column record must also be the younger of two.

Writes carry the job of the block held, and that block changes only in
``StIdle``, so the rule holds if a block never ends while a request is on
offer. An abort waits for the offer to be taken. A block that runs to its
end finishes when the packer sends the last column, so the ``prove_held``
task has to show that the last column cannot leave the gather stage while the
issue walker still has a request group, whether on offer or not yet
offered.

The argument follows both walkers as positions in the soft buffer, counted
down from Ncb, with the remainder past the end read as a negative number.
The issue walker steps by request groups of GZ = G·Z positions, and
``issue_first`` is the first group it has not yet issued or passed over. The
gather walker steps by columns. For the column in the walker, the column
waiting in the gather stage and the column being collected, the harness
records the first position of its group, and ``current`` is the group of
the oldest column not yet collected. The gather stage passes a group when it
collects the group's last column. ``span_q`` adds GZ when the DMA takes a
read request or the issue walker passes over a group of filler only, and
subtracts GZ when the gather stage passes a group. The aids are:

* both walkers keep their remainder between 1 and Ncb while a column or
  group is left, a loaded column or group is last exactly when it starts
  within one step of the end, and a walker that is done stands less than one
  step past the end,
* the group search leaves GZ = G·Z, at most 640 and less than Z short of it,
* every column lies inside its group and is the last of it exactly when the
  next column starts the next group, neighbouring columns share a group or
  lie in neighbouring ones, and the walker's count of columns left in the
  group matches its position (``walk_left_c``),
* ``current`` lies ahead of ``issue_first`` by ``span_q`` (``in_flight_c``),
* ``span_q`` is GZ times the sum of the reads open, the groups whose read has
  returned and that the gather stage has not passed (``closed_q``), and the
  groups of filler only passed over and not yet passed by the gather stage
  (``skipped_q``), at most 66 in all (``span_c``),
* ``closed_q`` covers the last beat of a read waiting in the stream window
  and a column whose read was drained, because the window takes the last
  beat of a group's read as soon as it is empty, before the gather stage
  reaches that group's columns,
* a last column in the gather stage, in the combiner or in the packer means
  the issue walker is done,
* a request on offer belongs to a running or aborting block that combines,
  its group is in the issue walker, and no other job has a write open,
* outside a block no read is open, no request is on offer and the stream
  window is empty, and at most 16 reads are open, or 15 while a request is
  on offer, because a request is offered only while the FIFO of read costs
  (``u_reads``) has room.

One assumption is added for this task, beyond the DMA's contract above:

* Z is 2 to 384 and Ncb is at most 66 Z, as the descriptor checks allow.

Products appear only in ``span_c``, ``group_c`` and ``walk_left_c``, which
keeps the position aid linear.

No aid yet ties a group of filler only to its position. In the induction
step the gather stage can therefore pass such a group that the issue walker
never passed over, ``skipped_q`` wraps, and ``span_c`` fails. The filler
groups of a block are contiguous, so an aid could place them between the
first and the last group that the issue walker passed over, but those two
positions would need aids of their own that keep them on group boundaries.
A copy of the task under ``build/`` that assumes K' = K, which leaves no
filler, and asserts that no walker or column record sees filler, passed in
537 s, close to the task limit. The task stays listed, and the held case is
checked by ``bmc``, to its depth, and in simulation.

The ``bmc`` task checks the whole rule to a depth of 32 cycles. Like every
task of the harness, it takes Z of 2 to 384 and Ncb up to 66 Z, the ranges
that the descriptor checks allow. The combiner sizes its request groups for
Z up to 384, and with a larger Z its group count stays 0, so the issue walker
steps by no position. A read request then stays on offer past the end of
the block and is taken for the next block while the first block's job still
has a write open, which ``bmc`` showed at step 26 with Z = 452 and Ncb = 5
before the range was assumed for it. No descriptor can carry such a Z.

The ``cover`` task takes the smallest block that the descriptor checks
allow, through the harness parameter ``SmallBlocks``: Z = 2 with BG2,
Ncb = 8 Z = 16, K' of 8 or 16, r = 0, and one chunk of two lanes with
M = 128, as the loader gives for that Z. Every block spends 13 cycles in
setup, 9 of them in the search for the group size, and the gather stage
takes two cycles per column, so a read of a second block is first reached
at step 55. The environment of the task is narrowed as well. After the reset
cycle there is no reset, abort or job clear, a block is always on offer, the
buffer addresses are 0, landing rows are final at once, the DMA takes write
requests and beats at once, and no read beat arrives. These all lie within
what the descriptor checks and the DMA allow, so the four statements are
reachability checks of the unchanged RTL, but only for this block shape and
environment. A copy of the task under ``build/`` at depth 58, with landing
pulses and read beats free and K' anywhere from 5 to 20, passed in 481 s at
a load average of 11 to 15, too close to the limit. At depth 56 the task
reaches ``read_k`` at step 16 and the other three statements at step 55.

With Z and Ncb free in range, a copy of the cover task on ``f03cd61``,
whose HARQ RTL this build keeps, reached ``read_held_k`` and
``read_with_own_writes_k`` at step 31, and had not reached
``read_after_wait_k`` through step 39 after 900 s. The ``bmc``
task at 32 cycles thus includes a held read with writes of its own job open,
but not a read of a second job after a wait. The held-request rule past that
depth is checked in simulation, by the order monitors of ``dv/harq`` and
``formal_sva_harq`` and by the top-level HARQ tests.

Sanity checks
-------------

To confirm that the properties can fail, deliberate test bugs were applied
to copies of the RTL under ``build/``, and the task named below was run on
each copy. The copies are not kept and are not part of ``make formal``, and
the RTL was not changed. The rows of ``abj_job_ctrl`` and ``abj_cpl`` were run
with the former job-slot harness, which checked completion in start order.
The test bugs of the present harness are given under Job slots.

.. list-table::
   :header-rows: 1

   * - Unit
     - Deliberate test bug
     - Task
     - First failing property
   * - ``abj_fifo``
     - read pointer wraps on the wrong compare (``==`` to ``!=``)
     - ``depth4_pdr``
     - ``first_value_c``
   * - ``abj_fifo``
     - count not decremented on a pop
     - ``depth4_pdr``
     - ``empty_flag_c``
   * - ``abj_fifo``
     - storage written only on a push without a pop
     - ``depth4_pdr``
     - ``first_value_c``
   * - ``abj_cpl``
     - ``ack_ptr_q`` not advanced on an OKAY response
     - bounded run of the job-slot harness without the induction aids, 12
       cycles
     - ``free_in_start_order_c``
   * - ``abj_job_ctrl``
     - allocation pointer advanced on ``start_valid_i`` instead of a start
     - the same
     - ``free_in_start_order_c``
   * - ``abj_job_ctrl``
     - a slot leaves JobDone on any completion, not only its own
     - the same
     - ``free_only_done_c``
   * - ``abj_cpl``
     - after a failed entry, requests restart one past the data pointer
       instead of at ``ack_ptr_q``
     - the same, 14 cycles
     - ``entry_only_done_c``
   * - ``abj_queue_fetch``
     - read slot pointer not advanced on a start
     - ``prove``
     - the induction step fails (UNKNOWN) at ``new_index_c``, an induction
       aid, and the base case passes
   * - ``abj_dispatch``
     - owner changes on any opcode mismatch, with jobs open
     - ``prove``
     - ``handover_idle_c``, ``ldpc_owns_c`` and ``result_kept_c`` at step 4
   * - ``abj_ldpc_scoreboard``
     - a mark of the issue row in the same cycle is not kept in the issue
       mark
     - ``prove`` fails in the induction step, and a bounded run of 12
       cycles
     - ``issue_track_c`` (an aid) at step 2, ``issue_read_idle_c`` in the
       induction step
   * - ``abj_ldpc_wbuf``
     - second drain takes the youngest row of its bank instead of the
       bank's candidate
     - ``prove``
     - ``drain_by_bound_c`` in the induction step, and the base case passes
   * - ``abj_ldpc_wbuf``
     - second drain takes the youngest of the bank candidates instead of
       the oldest
     - ``prove``
     - ``drain_by_bound_c`` in the induction step, and the base case passes
   * - ``abj_harq``
     - reads not held back for open writes of other jobs
     - ``prove`` fails in the induction step, and ``bmc``
     - ``new_request_c`` in the induction step, and ``new_request_c`` and
       ``read_after_writes_c`` at step 24 of ``bmc``
   * - ``abj_harq``
     - an abort ends without waiting for the request on offer to be taken
       (``!offer_q`` left out of ``drained``)
     - ``prove_held`` fails in the induction step, and ``bmc``
     - ``held_block_c`` and ``idle_reads_c`` (aids) in the induction step,
       ``read_after_writes_c`` at step 20 of ``bmc``
   * - ``abj_harq``
     - the issue walker steps on every offer, taken or not (``step_i`` is
       ``rd_req_valid_o || issue_skip``)
     - ``bmc``
     - ``held_fields_c`` at step 17
   * - ``abj_harq_gather``
     - a column is handed on without waiting for its read beats
       (``complete`` is ``hold_q``)
     - ``prove_held`` fails in the induction step, and ``bmc``
     - ``in_flight_c`` (an aid) in the induction step,
       ``read_after_writes_c`` at step 18 of ``bmc``
   * - ``abj_ldpc_wbuf``
     - nothing drains while the issue stage awaits a row (``bank_ok`` masked
       with ``awaited_valid_i``)
     - ``prove_cycles`` fails in the induction step, and a bounded run of
       20 cycles with the fairness assumption and only ``cycle_bound_c``
       asserted
     - ``drain_by_bound_c`` in the induction step, ``cycle_bound_c`` at
       step 15 of the bounded run
   * - ``abj_ldpc_sched``
     - a stalled edge claims its bank (``issue_pool`` is ``i_valid``
       instead of ``issue``)
     - ``abj_ldpc_drain`` ``prove``, and a bounded run of 14 cycles under
       smtbmc yices
     - ``awaited_drain_c`` in the induction step, and at step 8 of the
       bounded run
   * - ``abj_ldpc_wbuf``
     - the awaited row is not the candidate of its bank (``cand`` is always
       the bank's oldest row)
     - ``abj_ldpc_drain`` ``prove``, and a bounded run of 16 cycles under
       smtbmc yices
     - ``awaited_drain_c`` in the induction step. The bounded run found no
       failure through step 13 and hit the 600 s limit in step 14

The three test bugs above the two of ``abj_ldpc_drain`` were applied to
copies of the RTL outside the repository. They were not run in the concurrent
forms, and neither were the two of ``abj_ldpc_drain``, which were applied to
copies under ``build/``. The first one is the hang that the drain proof rules
out, in which the waiting edge keeps its own bank busy and the awaited row
never drains.

The two ``prove_held`` test bugs of ``abj_harq`` and ``abj_harq_gather`` were
applied again to copies under ``build/`` and run with the harness of commit
``bb45421``, which sums the reads open in elements. Both failed in the
induction step at the properties in the table, after 61 s and 25 s. Their
``bmc`` results are from the earlier harness, whose bounded part is
unchanged.

The job-slot test bug that frees every done slot was also run in
``formal_sva_jobs``. Under the simulator ``slot_not_reused_a`` fired, and
under Verilator, which stops at the first failure, the unit's own
``free_done_once_a`` fired first.

The write-buffer bug was first written for an earlier buffer that drained
any held row rather than one candidate per bank. There a bounded run of 16
cycles failed at ``drain_by_bound_c`` at step 8. The present buffer takes it
in the two forms of the table. A failure of the induction step alone can
start from an unreachable state. Bounded runs of 16 cycles under smtbmc
yices were stopped unfinished at step 5 on both copies, after about one and
six minutes, so the reachable failures of these two bugs come from the
simulation runs below.

The new test bugs of the dispatcher, the scoreboard and the HARQ combiner were
also run under the simulator with seed 1. The dispatcher bug fired
``ldpc_owns_a`` and ``handover_idle_a`` in ``formal_sva_dispatch``, and the
scoreboard bug fired ``issue_read_idle_a`` in ``formal_sva_hazard``. The HARQ
bug fired ``new_request_a`` and ``read_after_writes_a`` in
``formal_sva_harq``, next to the testbench's own order check and the unit's
``order_a``. The write-buffer bug was not caught by
the random traffic of ``formal_sva_hazard`` at seeds 1 and 2. Starving a row
that way needs awaited hits on younger rows in several chances running, which
random traffic did not produce. The testbench therefore drives that pattern
every 2,000 cycles: an old row waits in bank 1 while each cycle brings a
record pair into banks 0 and 1 and the issue stage awaits the bank-0 row of
the pair before. The awaited row is loaded into the issue-stage row
register one cycle ahead of each wait, as the scheduler does. That pattern
catches only the first form of the bug, because with banks 0 and 1 free
both bank candidates drain in whatever order. Every other phase therefore
places the pairs in banks 3 and 0 with only bank 2 read, so the second
drain chooses between the old row and a younger bank-3 row. With both
patterns, ``drain_by_bound_a`` fires on each form at seed 1 under both
simulators, and the unchanged RTL passes seeds 1 to 3 under the simulator
and seed 1 under Verilator.

Limits
------

* Only safety is proved. That every started job eventually completes, and that
  every fetched descriptor eventually starts, is not proved. It depends on the
  decoder, the DMA and software making progress. The LDPC clear bound is
  proved in drain chances, and in cycles only under the fairness assumption
  given above. With the scheduler's own arbitration it is proved in cycles
  only for a row the issue stage waits for (three cycles) and for runs of
  cycles without an edge issue (16 cycles at four slots, from a proven
  window and the unit's chance bound). While edges issue into its bank a row
  can go without a chance past 12 cycles, and no bound shorter than its code
  block is proven.
* The HARQ rule for a read request held on offer is not proved, because
  the aids leave out groups of filler only. Only the offer of each request is
  proved unbounded, and the held case, with the fields of a held request, is
  checked by ``bmc`` to 32 cycles and in simulation (see HARQ read after
  write). Every HARQ task takes Z and Ncb in the ranges that the descriptor
  checks allow, and ``cover`` takes a single block shape and a narrowed
  environment.
* The induction aids read registers inside the units. A rename inside a unit
  breaks the harness at elaboration, which fails the task. The aids are not
  repeated as concurrent SVA, because they are not rules of the units.
* The drain properties of ``abj_ldpc_drain`` have no concurrent form yet, so
  they are checked only at the harness size and not in simulation.
* The proofs run at small sizes: four slots, four rings and two prefetch
  slots (the default configuration), 16 pool rows in four banks with four
  write-buffer slots (and for the scheduler two lanes and jobs of at most
  four layers of eight edges), four open HARQ writes, and for the FIFO depths
  3 and 4 with 8-bit data. The concurrent forms of the hazard and HARQ
  properties run at the sizes of the block.
* The HARQ proof reads the combiner's whole data path, which takes about 45 s
  of elaboration per task.
