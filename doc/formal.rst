Formal proofs
=============

We prove the ordering and exactly-once rules that random simulation reaches
least often. Each proof has one SymbiYosys file ``formal/NAME.sby`` and one
harness ``formal/NAME_check.sv``. The harness instantiates the unit unchanged,
drives its inputs freely under the assumptions listed below, and keeps small
records of what went in and what came out. Yosys reads the RTL through
``read_slang`` with ``SYNTHESIS`` defined, so the units' own concurrent
assertions are left out of the proofs.

The proof engines take immediate assertions and single-expression clocked
properties only. Every property is therefore written twice. The harness holds
the immediate form, and ``dv/formal_sva/`` holds the same property as
concurrent SVA in a checker module, run by ``make test`` under the simulator
and Verilator on random traffic. In simulation the environment assumptions
become ``assume property`` checks on the testbench.

Running
-------

``make formal`` runs every task of every ``formal/*.sby`` file in its own
folder under ``build/formal/``. A task passes only when SymbiYosys ends with
PASS. A counterexample, an undecided proof, an error or the 600 s timeout
fails it. Tasks named in ``formal/known_issues.list`` still run, and their
failures are printed as KNOWN-FAIL and are not counted. The step ends with
``N formal tasks passed, N failed``. It is not yet part of ``make ci``.

Results
-------

All results below were measured by ``make formal`` (proofs) and
``make test`` (the concurrent forms). Times are wall clock on a two-core
machine.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Task and engine
     - Depth or induction
     - Result
   * - A four-entry FIFO delivers exactly the pushed sequence. Two values
       picked freely pop in push order and unchanged, the occupancy equals
       pushes minus pops, and ``empty_o`` and ``full_o`` match it
     - ``abj_fifo``, Depth 4
     - ``abj_fifo_order`` ``depth4_pdr``, abc pdr
     - unbounded
     - PASS, 5 s
   * - The same
     - ``abj_fifo``, Depth 4
     - ``abj_fifo_order`` ``depth4_induction``, smtbmc yices
     - k-induction, k = 8
     - PASS, 1 s
   * - The same, through the compare-based head of a depth that is not a
       power of two
     - ``abj_fifo``, Depth 3
     - ``abj_fifo_order`` ``depth3_pdr``, abc pdr
     - unbounded
     - PASS, 3 s
   * - Completions are freed in job start order. A slot is never started
       again while its job is open, only open and done jobs complete, a
       completion entry is read only from a done job, and at most four jobs
       are open
     - ``abj_job_ctrl`` with ``abj_cpl`` and ``abj_code_load``, four slots
     - ``abj_jobs_order`` ``prove``, smtbmc yices
     - k-induction, k = 6
     - PASS, 3 s
   * - The turbo network delivers a permutation for every switch setting, in
       both directions, the read network undoes the write network, and a
       QPP control puts SISO j on lane (q0 + a·j + b·j²) mod 8
     - ``abj_turbo_net``, eight lanes
     - ``abj_turbo_net`` ``prove_smt``, smtbmc yices
     - combinational, every one of the 512 control values
     - PASS, 5 s
   * - The same
     - ``abj_turbo_net``, eight lanes
     - ``abj_turbo_net`` ``prove_pdr``, abc pdr
     - unbounded
     - PASS, 2 s
   * - Reachability of the job-slot proof (see below)
     - same
     - ``abj_jobs_order`` ``cover``, smtbmc yices
     - 16 cycles
     - PASS, 6 s
   * - A ring's descriptors start in ring-index order, from index 0 after
       reset, with no index skipped or repeated
     - ``abj_queue_fetch``, four rings of two slots
     - ``abj_fetch_order`` ``bmc``, smtbmc yices
     - bounded, 11 cycles
     - PASS, 36 s
   * - Reachability of the prefetch check (see below)
     - same
     - ``abj_fetch_order`` ``cover``, smtbmc yices
     - 12 cycles
     - PASS, 3 s
   * - The same ring-order property, unbounded
     - same
     - ``abj_fetch_order`` ``prove``, smtbmc yices
     - k-induction, k = 8
     - UNKNOWN, known issue
   * - Concurrent forms of the FIFO properties
     - ``abj_fifo``, Depth 4
     - test ``formal_sva_fifo``, seeds 1 to 3
     - 400 rounds of random traffic
     - PASS
   * - Concurrent forms of the job-slot properties
     - ``abj_job_ctrl`` with ``abj_cpl``
     - test ``formal_sva_jobs``, seeds 1 to 3
     - 60,000 cycles
     - PASS
   * - Concurrent form of the ring-order property
     - ``abj_queue_fetch``
     - test ``formal_sva_fetch``, seeds 1 to 3
     - 40,000 cycles
     - PASS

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
decoder, the table read client and the completion write client are free
inputs, bounded only by their handshakes:

* a decoder result arrives only for a slot whose job was dispatched and has
  had no result yet,
* a table beat arrives only while a header read is outstanding, is always the
  last beat, and is killed only for a slot that is being stopped,
* a completion write response arrives only for an entry whose data was taken
  and has had no response yet. It carries any response code and is never
  killed.

Start requests with any opcode and fetch verdict, abort, quiesce, the
completion ring size, enable, restart and consumer index, and the ready
signals of every client are free on every cycle. Nothing is assumed about when
the decoder or the DMA answer. To keep the state small, JOB_TIMEOUT and
DRAIN_TIMEOUT are limited to 0 to 7 cycles, which still reaches timeouts, the
drain timeout and the fatal stop. The interrupt inputs, the CPL_CONS write strobe, the
ring base, the ring index and the descriptor fields other than the opcode are
tied off, because no property depends on them.

The record gives every start a number and marks its slot open until the slot
is freed. The properties compare the freed slot's number with the count of
completions so far. The induction also asserts that the open slots sit in a
row behind ``ack_ptr_q``, that the entry writes in flight match the request,
data and response counters of ``abj_cpl``, and that every issued entry belongs
to a done job.

The cover task shows that the assumptions leave the interesting cases
reachable. It reaches, within 16 cycles, a completion with all four slots
open, a completion after the start counter wrapped, a completion of an aborted
or timed-out job, a completion of a CODE_LOAD job, and a completion after a
failed entry write was drained and written again.

Descriptor prefetch order
-------------------------

The harness drives all four rings, with free Q_HEAD, ring size, enable,
enable set, abort, open-job, kill, quiesce and fatal inputs. Descriptor reads return in issue order as two beats
each, with any response code and kill flag. A ring is started only while its
descriptor is ready. The property is that each start of ring q carries the
next ring index of q, counted from 0 after reset. The cover task reaches the
first start of a ring in 6 cycles and the second in 10, so the bounded task
sees one or two starts per ring.

Fault found and fixed
~~~~~~~~~~~~~~~~~~~~~

The first version of ``abj_queue_fetch`` let a ring refetch while its
return-order FIFO was full. When a read returned killed or with an error, the
entries of that ring's later reads stayed in the FIFO until their data came
back, and with eight reads in flight a refetch wrote a ninth entry over the
oldest one. Later returns were then matched to the wrong slots, and in
``formal_sva_fetch`` a ring started the same index twice. The sequence needs
about 25 cycles, past the bounded task's depth, so it was found by the
concurrent form in simulation. A pick now waits for room in the FIFO, and
``formal_sva_fetch`` passes on seeds 1 to 3 under both simulators.

The unbounded task still ends undecided: neither k-induction nor PDR converges
within the time limit. It stays in ``formal/known_issues.list``.

Sanity checks
-------------

To confirm that the properties can fail, we applied deliberate test bugs by
hand to copies of the RTL under ``build/formal/`` and ran the task named
below. They are not part of ``make formal``, and the RTL was not changed.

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
     - ``bmc``
     - ``write_slot_c`` (an induction aid). The ring-order property alone
       does not fail within 11 cycles, because the skipped index is only
       started later.

The job-slot test bug that frees every done slot was also run in
``formal_sva_jobs``. Under the simulator ``slot_not_reused_a`` fired, and
under Verilator, which stops at the first failure, the unit's own
``free_done_once_a`` fired first.

Limits
------

* Only safety is proved. That every started job eventually completes, and that
  every fetched descriptor eventually starts, is not proved. It depends on the
  decoder, the DMA and software making progress.
* The prefetch proof is bounded at 11 cycles and sees at most two starts per
  ring. The unbounded proof waits on the fix above.
* The induction aids read registers inside the units. A rename inside a unit
  breaks the harness at elaboration, which fails the task. The aids are not
  repeated as concurrent SVA, because they are not rules of the units.
* The proofs run at the default configuration (four slots, four rings, two
  prefetch slots) and, for the FIFO, at depths 3 and 4 with 8-bit data.
