Top-level test plan
===================

One testbench, ``abj_top_tb`` in ``dv/top``, drives ``abj_top`` through its
ports only. It holds two instances on one memory model, an AXI4-Lite bus
model per instance and the DPI binding to the C models, all from
``dv/common``. It reads one internal signal, the job start handshake of
``abj_queue``, because no port shows when a job starts, and the front-end
model checks the start order on it. The gate-level runs take the starts from
the job-slot registers of the netlist instead. The tests come in two kinds:

* Front-end tests (``dv/top/abj_top_tests.svh``) test the rings, registers,
  errors and two instances. The front-end model follows every register
  access, descriptor fetch and completion.
* Job tests run decoded jobs on instance 0 against the LDPC and turbo models:
  LDPC jobs from case files (``abj_top_ldpc_tests.svh``, entries in
  ``dv/top_ldpc`` and ``dv/top_harq``) and turbo jobs, alone and mixed with
  LDPC jobs (``abj_top_turbo_tests.svh``, entries in ``dv/top_turbo``).
  Their names start with ``ldpc_`` or ``turbo_``. ``harq`` runs a HARQ case
  folder, and ``harq_faults`` runs the fault case folder of the HARQ tests.
  An ``ldpc_`` name with no test of its own runs the jobs of its case folder
  in order.
* Encoder tests (``abj_top_enc_tests.svh``, cases written by
  ``dv/top/enc_cases.py``) run LDPC_ENC jobs beside decode jobs on instance 0
  against the encoder model. Their names start with ``enc_``, and
  ``two_instances_enc`` is a front-end test.
* AXI error tests (``abj_top_axierr_tests.svh``) run job tests whose
  bursts the memory model answers with SLVERR or DECERR or holds back. Their
  names start with ``axierr_``.

The tests are registered in ``dv/top*/tests.mk`` under names that start
with ``top_``, and each names its testbench test with ``+test=``
(``top_reg_reset`` runs ``reg_reset``). Some tests share one testbench test
and differ in their arguments. Every top-level HARQ test runs ``harq`` or
``harq_faults`` on a case folder of its own, ``top_enc_basic_0`` to
``top_enc_basic_3`` and ``top_enc_limited_ncb`` run ``enc_directed``, the
``top_ldpc_loader_*`` tests run ``ldpc_loader`` on theirs, ``top_turbo_sizes_0`` to ``top_turbo_sizes_3``
run one group each of ``turbo_sizes``, and ``top_ldpc_stop_next_small`` runs
``ldpc_stop_next`` with its own stop list. The tables below give the
registered names.

Expected values come from the models, never from the design.

Reference models
----------------

The front-end model (``dv/model/abj_model_fe.c``) keeps a shadow of every
register and a list of posted descriptors per ring, taken at the doorbell
write. The LDPC model (``dv/model/abj_model_ldpc.c``) runs a descriptor of any
opcode and makes the writes the engine makes, except the performance words.
The turbo model (``dv/model/abj_model_turbo.c``) does the same for TURBO
descriptors, and the front-end model calls it for their entries. The encoder
model (``dv/model/abj_model_enc.c``) turns an LDPC_ENC descriptor, its
payload and the image of a code table into the codeword bytes and the
status. The front-end model calls it for LDPC_ENC entries, and the encoder
tests call it at posting with the image of the table that the CODE_LOAD
jobs they posted registered.

The models run every opcode and HARQ mode of the specification. A
descriptor that passes its checks is decoded, and UNSUPPORTED is never
predicted.

``make model-check`` compares the models with py3gpp:

* ``ldpc_check_rr.py`` checks rate recovery of single transmissions.
* ``ldpc_check_harq.py`` checks the write buffer after rv 0, 2, 3 and 1, byte
  for byte, against the sum of py3gpp's rate recovery (LLRs small enough that
  no sum saturates), saturation at both ends against a running-sum reference,
  filler written as 0, an E = 0 block that keeps its stored values, and
  HARQ_INCOMPLETE after SLVERR.
* ``ldpc_check_decode.py`` and ``ldpc_check_job.py`` check decoding, the
  descriptor checks and every opcode.
* ``enc_check.py`` checks the encoder model (``dv/model/abj_model_enc.c``),
  which the front-end model calls for LDPC_ENC entries, as listed in
  ``doc/verification.rst`` (Encoder model).

py3gpp has no LTE turbo functions, so the turbo checks of the same target
use references written in the scripts. ``lte_qpp.py`` checks that every π of
the size table is a permutation, ``turbo_check_encoder.py`` checks the
model's QPP tables against it, its encoder at every size against a NumPy
encoder and its CRC attachment against py3gpp, and
``turbo_check_decode.py`` checks the decoder against a brute-force max-log
search at K = 40 and a second implementation of the segments and windows.

``model_ldpc_dpi_bg1`` and ``model_ldpc_dpi_bg2`` (``dv/model``) call the C
LDPC model over DPI from a small testbench on one case each, written by
``dv/scripts/ldpc_vectors.py``, and compare its rate recovery, landing image,
decoding and CRC with the case files. They also check its lane layout at 14
lifting sizes against a rule written in the testbench.

Testbench
---------

The memory model draws latency and backpressure on every channel from the
test seed, returns bursts of different IDs out of order and keeps each ID in
order. Address ranges can answer SLVERR or DECERR or add latency. It checks
that valid and payload hold until ready, that no W beat comes before its AW,
the burst rules (AxSIZE 5, INCR, at most 16 beats, no 4 KB crossing), the
fixed AxCACHE, AxPROT, AxLOCK and AxQOS values, the IDs of each direction
and the outstanding limits.

Completion entries are checked when their B response returns. The entry is
read back from memory, and consumed entries are refilled with a pattern, so a
wrong strobe shows up. The entry of a job that did not complete OK must say
CB_DONE 0, turbo jobs included, however many blocks were decoded. In the
front-end tests the LDPC or turbo model runs on each decoded job when its
entry arrives and compares every byte it would write with memory. In the job
tests the models run at submission, every expected byte starts as its
complement, guard bytes around each area must keep their value, and every data
write must land in an area of a running job with the right ID. Jobs run at
submission read memory through the writes the model predicted for earlier
jobs, so a retransmission sees the buffer of the job before it.

Words 5 to 7 of the entry are checked against limits only. A job with no
decoded code block writes 0 there. For a decoded job, DECODE_CYCLES is at
least the lane updates of its iterations over 128 lanes and at most the
cycles from its descriptor fetch to its entry, and each stall count is at
most DECODE_CYCLES.

For a decoded TURBO job, both kinds of test check:

* HALF_ITERATION_MAX (word 6) is at most K/8 + 80 and at least K/8, the
  steps of one SISO at one step per cycle.
* Word 7, the bank-conflict stalls, is 0.
* DECODE_CYCLES lies between HALF_ITERATION_MAX plus K/8 for each other
  half-iteration and 2 · ITERATIONS · HALF_ITERATION_MAX, and is at most the
  cycles since the descriptor was posted.

Where the specification leaves timing free, the models check the rule:

* Each ring starts its descriptors in ring order, and completions of each
  ring come in ring order, exactly once per descriptor and only after a
  start. Entries of different rings may come in any order, and the model
  counts those written ahead of an older start of another ring.
* A start never comes earlier than five cycles after its own last
  descriptor beat.
* A start never passes a ring of higher priority, or of equal priority
  earlier in round-robin order, whose head was surely ready when the start
  was picked. No port shows the pick, so the model takes the earliest cycle it
  can have had: the latest of the cycle after the previous pick, the start's
  own earliest ready cycle (five cycles after its last descriptor beat) and
  the B response of the entry that freed a slot of its side. A passed head
  counts as surely ready fifteen cycles after its last descriptor beat,
  because read data of running jobs can hold a fetched descriptor back by up
  to ten cycles past the five. A start is left open, counted and not judged,
  when a passed head was fetched before the start but may not have been ready
  at the pick, or when the passed ring may have waited for a reason the model
  cannot rule out: a job of that ring that may have ended behind an older one,
  a slot of the other side, or a busy engine.
* A job that an abort may have caught completes with its normal status or
  ABORTED. Jobs of a ring that was never enabled complete ABORTED.
* After a failed completion write, the three following entries may still
  arrive once each and are discarded.
* LOADER_WAIT reads 0 until a valid LDPC descriptor has been posted since
  reset or the last clear, and is not compared after that.
* STATUS.BG1_LOADED and BG2_LOADED are not compared while a CODE_LOAD of
  that graph with a good header is posted and has no entry yet, because the
  bit may rise before the entry is written.
* A HARQ read of a job never starts while a HARQ write of a job started
  before it has no B response.
* Entries of different rings are not ordered against each other. Only the
  encoder ordering tests judge the time of an entry, where the specification
  makes it certain (an encode entry before the entry of a long decode job of
  another ring).

Every test has a cycle watchdog and a fixed seed per run, and prints
``PASS <test>`` only when every check passed.

Front-end tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``top_reg_reset``
     - Reset value and access type of every register (LOADER_WAIT and its
       clear included), address bits [1:0] ignored, WSTRB, SLVERR on unmapped
       addresses, ring settings frozen while enabled, a read and a write of
       one register in one cycle, ports idle during reset, first access on the
       third rising edge after ``rst_ni`` rises
   * - ``top_ring_basic``
     - Each field check completes DESC_ERROR with no read but the fetch.
       Valid LDPC before any code table completes NO_CODE_TABLE, HARQ modes
       included. CODE_LOAD with a good header and with each broken field.
       Valid LDPC jobs in every HARQ mode and TURBO jobs then decode on all
       four rings
   * - ``top_desc_fields``
     - A table of 133 descriptors, each with one field at an illegal value or
       at the legal value next to a limit, for LDPC, TURBO and CODE_LOAD, and
       the status each must give. Illegal values complete DESC_ERROR with no
       transfer but the fetch and the completion, legal LDPC values
       NO_CODE_TABLE, and legal TURBO and CODE_LOAD values OK. The model's
       field check must agree with every row, and no entry is UNSUPPORTED.
       Order tables with a repeated edge, an edge index past the array, an
       edge of an undecoded row, and rows that are not contiguous (the last
       edge of the first row behind the second row, the first edge at the end
       of the list, and the first over four decoded rows) then complete
       DESC_ERROR with no transfer of any ID but the descriptor, table and
       completion IDs and no read of the code-block table, and two good ones
       decode. Four legal jobs next to the K' limit of several code blocks
       (K' = 28 with two blocks at Z = 8 and 4, K' = 25 with eight at Z = 12,
       K' = 24 with one at Z = 8) decode
   * - ``top_desc_kprime_lcb``
     - The 24 further rows of the same table for K' of L_CB = 24 or less with
       NUM_CB above 1, at Z of 2 to 12 on both graphs: 15 illegal rows
       complete DESC_ERROR with no transfer, and 9 legal ones next to them
       NO_CODE_TABLE. That limit alone refuses 12 of the illegal rows, the
       bytes rule also refuses K' = 5 with two blocks at Z = 2, and only the
       bytes rule refuses K' = 25 with two blocks. With both code tables
       registered, four such descriptors must still complete DESC_ERROR with
       no transfer, after the four legal jobs of ``top_desc_fields`` decode. A
       job that writes no completion ends the test
   * - ``top_ring_wrap_full``
     - Rings of 2 to 8 entries wrapped many times, a completion ring of two
       entries left full, ignored CPL_CONS writes, CPL_SIZE 0
   * - ``top_arbitration``
     - Priority and round-robin order over five priority settings
   * - ``top_irq``
     - Count threshold, timer expiry and restart, masking, ERR interrupt
   * - ``top_order_turbo_ldpc``
     - Ring 0 always holds LDPC jobs and ring 1 six TURBO jobs of K = 1024 to
       1344, at equal priority. Every TURBO job must complete within three of
       the longest gaps between LDPC completions plus 8,000 cycles of its
       gap to the previous TURBO completion, and ring 0 must never run dry
       while TURBO jobs are pending (design review E3)
   * - ``top_order_code_load``
     - A long LDPC job on ring 1, then a TURBO job and a CODE_LOAD of a third
       table copy on ring 0. The CODE_LOAD must read its header before
       either decode job completes, and its entry follows the TURBO entry of
       its ring
   * - ``top_order_desc_error``
     - Ten field errors on ring 1 posted while a long LDPC job of ring 0
       decodes must all complete before it. A field error behind a TURBO job
       on ring 2 completes after it. At least ten entries come ahead of an
       older start of another ring
   * - ``top_order_abort``
     - Six rounds of LDPC, TURBO, CODE_LOAD and failing descriptors on all
       four rings, each round with an abort of one ring, under the order
       checks of the model. Some entry must come ahead of an older start of
       another ring
   * - ``top_irq_ack_race``
     - A CPL_CONS write accepted in the cycle of the B response of one entry,
       and of the second of two back-to-back responses, each acknowledging as
       many entries, with IRQ_THRESHOLD entries left unacknowledged
       (thresholds 1 to 4). ``irq_o`` must stay high for 40 cycles, and the
       test fails when the two handshakes miss each other
   * - ``top_errors``
     - SLVERR and DECERR on a descriptor fetch, on a code table read and on a
       completion write, with RESTART
   * - ``top_abort_timeout``
     - Aborts of idle and running rings, JOB_TIMEOUT, a full completion ring
       under a short JOB_TIMEOUT
   * - ``top_quiesce_reset``
     - QUIESCE in mid-traffic, reset with and without the memory port
   * - ``top_two_instances``
     - Two instances on one memory, each quiesced and reset alone while the
       other runs
   * - ``top_random``
     - 240 random descriptors, decoded LDPC jobs among them, with the order
       check on. The time the drawn mix takes is not bounded, so the test
       fails when 50,000 cycles pass with descriptors pending and no
       completion
   * - ``top_cpl_counts``
     - Words 5 to 7 of jobs that decode nothing, of eight decoded LDPC jobs
       with fixed iteration counts and partial layers, and of five turbo jobs
       from K = 40 to 6144, with and without CRC stop
   * - ``top_index_wrap``
     - 66,236 descriptors through one ring of 4,096 entries, so that Q_HEAD,
       Q_TAIL, CPL_PROD and CPL_CONS wrap past 65,535, with code loads and
       decoded jobs at the wrap. Software keeps eight entries unacknowledged
       across the wrap, and the first eight entries past it must be in memory
       and counted by CPL_PROD while CPL_CONS is 0xFFF8. Then 24 more entries
       must be written without an acknowledge and with ``irq_o`` low, with
       IRQ_THRESHOLD one above the 40 entries pending and IRQ_TIMER 0. Every
       entry's B response must come within a bound of the later of its
       doorbell and the entry before: 116 cycles for a job that makes no
       transfer, 121 for a CODE_LOAD and, for a decoded LDPC job,
       430 + DECODE_CYCLES · (1 + 2 / ITERATIONS). The bounds are derived in
       the test
   * - ``top_cpl_decerr``
     - DECERR on a completion write, then RESTART
   * - ``top_drain_timeout``
     - A drain inside DRAIN_TIMEOUT leaves the engine running. An abort whose
       read is held past the limit sets ERR_STATUS.DRAIN_TIMEOUT and
       STATUS.FATAL, after which no fetch, transaction or completion follows,
       clearing the error bit leaves FATAL, and a reset recovers
   * - ``top_probe_abort_regs``
     - Writes to Q_BASE_LO, Q_BASE_HI and Q_SIZE while Q_STATUS.ABORTING is
       1 are ignored, and the abort still fetches from the old ring.
       PRIORITY takes a write during the abort and ENABLE does not. A
       doorbell and a second ABORT during the abort leave the descriptors
       behind the first Q_HEAD pending until ENABLE is set again, and they
       then run normally. After the abort the ring moves to a new base and
       size. An abort of a running ring under QUIESCE starts no transaction
       until QUIESCE clears
   * - ``top_probe_flow_control``
     - With the completion ring disabled, four jobs (two turbo decodes and
       two field errors) start and commit and four more wait behind them.
       STATUS.BUSY must read 1 while they wait, and STATUS.IDLE under
       QUIESCE. An abort and a JOB_TIMEOUT of 3,000 cycles leave the
       committed jobs with their own status, the four behind them complete
       ABORTED or with theirs, and the entries land in a completion ring
       that was moved while they waited, with the old ring untouched. Twelve
       jobs then wait on a full ring of eight entries past JOB_TIMEOUT and
       complete with their own status, and BUSY clears
   * - ``top_probe_failed_harq``
     - LDPC jobs with HARQ 1 and 2 that complete NO_CODE_TABLE, DESC_ERROR
       for seven field errors (with and without the BG1 table registered)
       and DESC_ERROR for three bad order tables. Each entry is read back
       and must say HARQ_INCOMPLETE 0, which the front-end model does not
       compare for jobs with HARQ on. No job makes a HARQ read or write, and
       the write buffer keeps its pattern
   * - ``top_probe_high_addr``
     - Every submission ring, the completion ring, both code tables and the
       input, output, HARQ, code-block and order areas of three LDPC jobs (a
       first transmission with a reversed order table, its combine, and BG2
       with two code blocks) and of two turbo jobs cross a carry out of
       address bit 31. One ring crosses bit 47 and one ends at the top of
       the 48-bit space. The models check every job, and every ring slot and
       completion entry is used
   * - ``top_probe_num_cb_max``
     - One job of 255 code blocks at Z = 4 and K' = 32, so that each block
       owns one output byte: BG1 at MAXIT 2 with HARQ off and E = 0 on four
       blocks, whose output bytes must keep their value. HARQ combining and
       BG2 are not run at 255 blocks, because four jobs of 255 blocks ran past
       30 minutes under Verilator
   * - ``top_probe_timeout_limits``
     - Under a JOB_TIMEOUT of one cycle, jobs that commit at start complete
       with their own status and jobs with a read complete TIMEOUT.
       JOB_TIMEOUT and DRAIN_TIMEOUT of 0xFFFFFFFF and 0x80000000 stop no
       job. A write to JOB_TIMEOUT after a job starts leaves its timer
       alone, in both directions, and QUIESCE does not hold the timer
   * - ``top_probe_abort_fetch_error``
     - SLVERR or DECERR on the second beat of one descriptor inside the span
       of an abort, on rings that never ran and on running rings. That
       descriptor completes with the error, TAG 0 and OPCODE 0, the others
       complete ABORTED (or normally on a running ring), ABORTING clears,
       Q_TAIL reaches the Q_HEAD of the abort, ERR_STATUS.FETCH is set, and
       the ring runs again once enabled
   * - ``top_probe_irq_limits``
     - IRQ_THRESHOLD written as 0x10000 (read as 0) and as 0xFFFF raise no
       interrupt with a full completion ring, and a threshold equal to the
       ring size raises it with the last entry. IRQ_TIMER of 0xFFFFFFFF and
       0x80000000 stays quiet for 20,000 cycles and IRQ_TIMER 1 fires at
       once. An ignored CPL_CONS write leaves the timer running, and a
       CPL_CONS write of its own value restarts it
   * - ``top_probe_ring_size_clamp``
     - Q_SIZE of 0, 13 and 15 and CPL_SIZE of 14 read back as written. A
       ring of Q_SIZE 0 wraps at two entries. Rings of Q_SIZE 13 and 15 run
       past index 4,095 at 4,096 entries, and the completion ring of
       CPL_SIZE 14 is full at 4,096 entries
   * - ``top_probe_cpl_recover``
     - A completion write answered with SLVERR, after which the ring is
       disabled and restarted in place, moved to a ring of 8 entries, or
       moved to one of 32 entries. RESTART with ENABLE at 0 clears
       CPL_STOPPED and writes no entry until ENABLE is set. The failed entry
       and those behind it land in the ring as it is when ENABLE is set, and
       the old ring takes no write after the move

LDPC tests
----------

Case files are written by ``dv/top_ldpc/ldpc_top_cases.py`` from encoded
transport blocks over AWGN. Where the model finds the transport-block CRC
good, its output must equal the block that was sent, which guards the
set-up of the test.

.. list-table::
   :header-rows: 1

   * - Test
     - Jobs
   * - ``top_ldpc_single_cb``, ``top_ldpc_multi_cb``
     - Z = 384, one to three code blocks, both graphs
   * - ``top_ldpc_qm_rv``, ``top_ldpc_rv3_filler``,
       ``top_ldpc_long_e``, ``top_ldpc_limited_ncb``
     - Every modulation order and rv, the rv 3 window across the filler,
       repetition, limited buffers
   * - ``top_ldpc_stop_modes``
     - One block under each stop rule, offsets, a reversed order table,
       partial layers, blocks that do not decode
   * - ``top_ldpc_unscheduled``
     - E = 0 blocks, which read no LLRs and write result word 0
   * - ``top_ldpc_unscheduled_short``
     - E = 0 blocks of a few bytes next to decoded blocks in one output beat,
       whose bytes must keep their values
   * - ``top_ldpc_unscheduled_random``
     - 30 to 60 random jobs per seed, each seed with its own case folder, of
       two to eight code blocks with E = 0 on the first, the last or a middle
       block, on two blocks in a row, on all but one or on a random subset.
       No block output is a multiple of 32 bytes, and most end inside a byte.
       Both graphs, Z from 2 to 384, every Qm and rv, limited buffers, CRC
       and syndrome stops. Some jobs form HARQ processes of two or three
       transmissions, whose E = 0 blocks are decoded from the soft buffer
   * - ``top_ldpc_queues``, ``top_ldpc_random``
     - Jobs on all rings with random priorities and memory timing
   * - ``top_ldpc_faults``
     - Aborts while a job's input reads are in flight (every code block, the
       second one alone, a HARQ first transmission) and while its last output
       burst or last result entry waits for its B response, and a JOB_TIMEOUT
       while its inputs are held back. SLVERR and DECERR on the inputs of the
       second and third code blocks, on a first transmission's HARQ write, on
       the last output byte and on the HARQ read of the second code block.
       Each job ends with its status, ERR_STATUS.AXI_JOB for the errors and
       no FATAL, and a clean job announced with it on another ring completes
   * - ``top_ldpc_stopped``
     - Jobs of three code blocks stopped after a code block has finished
       (its result entry answered OKAY before the abort write, before the
       descriptor fetch plus JOB_TIMEOUT, or before the error response): an
       abort, the same with HARQ on, a timeout and SLVERR while the third
       block's inputs are held back, and DECERR on the last output byte. Each
       entry must say CB_DONE 0, with 0 in the flags, iterations and weight
       and HARQ_INCOMPLETE for the HARQ job only. A clean job follows each
   * - ``top_ldpc_stop_next``, ``top_ldpc_stop_next_small``
     - A job of three code blocks (BG1 at Z = 384, or at Z = 36 in the second
       test) is stopped near
       the first LLR read of its first or second block, by SLVERR on one of
       the first eight beats of the block, by an abort from 64 cycles before
       to 80 cycles after that read, or by a JOB_TIMEOUT set to end from 64
       cycles before to 80 cycles after it. The job must complete with its
       status and CB_DONE 0. The job behind it waits on ring 1 or on ring 0
       and has another lifting size, Qm and E (and BG2 in two of its three
       shapes). It must match the model in every byte, and a case without its
       completions within 150,000 cycles counts as a hang. Each case line of the log gives the cycle at
       which the stop landed, measured from the first read of the block.
       Each test runs its 110 stop lines in four shards, one a seed. Seed k
       runs the lines whose index is k − 1 modulo 4, and every seed runs the
       two unstopped lines, which give the timeouts and early aborts their
       reference
   * - ``top_ldpc_abort_small_z``
     - Six jobs at Z = 4 to 8 on ring 0 (several code blocks, HARQ first
       transmissions and one combining retransmission, two iterations),
       repeated with ring 0 aborted 0 to 19,782 cycles after its doorbell in
       steps of 314 (step k in seed k mod 4 + 1, 16 steps a seed), and a
       clean job on ring 1 announced with each abort.
       Ring-0 jobs end OK, checked against the model, or ABORTED.
       Q_STATUS.ABORTING must clear within 20,000 cycles, FATAL must stay 0,
       and at least one job must end ABORTED
   * - ``top_ldpc_reset_mid``
     - Reset inside a decode, then NO_CODE_TABLE and a clean rerun
   * - ``top_ldpc_utilization``
     - BG1, Z = 384, all rows. Edge updates fill at least 85 % of decode
       cycles
   * - ``top_ldpc_loader``
     - Back-to-back BG1 Z = 384 jobs of several code blocks at E = Ncb, two
       iterations and 100 cycles of memory latency. LOADER_WAIT is 0 after
       the first block, and above 0 for the first block of an idle engine
   * - ``top_ldpc_loader_figures``
     - The same for blocks with filler, Z below 64, repetition and HARQ
       combining. The HARQ group (BG1 Z = 384, E = Ncb, combining) must read
       0 after the first block. The other counts are printed, not judged
   * - ``top_ldpc_loader_z352``, ``top_ldpc_loader_z320``
     - The floor group and a HARQ combining group at Z = 352 and at Z = 320,
       BG1, E = Ncb, two iterations. LOADER_WAIT is 0 after the first block
   * - ``top_ldpc_loader_mixed``
     - Z = 352 and Z = 384 jobs back to back under the same rule, bit-exact
       with the model
   * - ``top_ldpc_loader_small_z``
     - The floor groups at Z = 2, 16 and 36. LOADER_WAIT after the first block
       must be 0, and the count per block is printed
   * - ``top_ldpc_loader_repetition``
     - Z = 384, two iterations and 100 cycles of memory latency, bit-exact
       with the model. BG1 and BG2 at E of 2.5 and 4 times Ncb with Qm = 2,
       with and without HARQ combining, BG1 at 2 and 2.05 times Ncb, and
       Qm = 8 at 2.5 and 4 times Ncb (BG1) and 2.5 times Ncb (BG2, also with
       combining). Each code block must be read before the block ahead of it
       has its result written, also across jobs. LOADER_WAIT and the LLR
       beats read per input beat are printed. A floor group at Qm = 8 must
       read 0 after the first block. The 15 groups run in three shards, one a
       seed, and seed k runs the groups whose index is k − 1 modulo 3
   * - ``top_ldpc_loader_blocks``
     - Each group runs a job of one code block and the same job with three,
       one at a time, each after a LOADER_WAIT_CLR write, at a fixed 100
       cycles of read and write latency with the memory always ready. K' is K
       rounded down to whole bytes, E is Ncb rounded down to a multiple of Qm,
       MAXIT 2 without early stop, TB_CRC16. A combining group first runs a
       first transmission of three blocks that writes the buffer both
       measured jobs read. LOADER_WAIT is read back to back while the job of
       three runs, and the count stands still while a block decodes, which
       the block's result write and DECODE_CYCLES place. Blocks 2 and 3 must
       wait 0 cycles, with no allowance, and the count of the job of one
       block is printed. Groups:
       BG1 Z = 16 HARQ 1 Qm 4, BG2 Z = 64 HARQ 2 Qm 6, BG1 Z = 104 HARQ 2
       Qm 2, and the same three with HARQ off. Bit-exact with the model,
       HARQ buffers included. The loader tests print ``cover
       loader_harq0_groups`` to ``loader_harq2_groups`` and
       ``loader_series_laps_groups``, the groups judged per kind
   * - ``top_ldpc_loader_sweep_harq1``, ``top_ldpc_loader_sweep_harq2``
     - The same rule for both graphs at Z = 2, 8, 12, 16, 26, 36, 60, 64,
       104, 128, 176, 240, 320, 352 and 384 (every set index below 128 and
       each class above it, BG2 without Z = 2), with Qm going through 2, 4,
       6 and 8, HARQ 1 in one test and HARQ 2 in the other. The groups are
       those of ``top_ldpc_loader_blocks`` and are measured the same way.
       Four
       seeds, and seed k runs the groups whose index is k − 1 modulo 4
   * - ``top_ldpc_loader_harq_bg2``
     - BG2 for Z = 112, 120, 128, 208, 224, 240, 256 and 384, each at Qm 2
       and 8, with HARQ 1 and with HARQ 2. Each group runs a job of one code
       block and the same job with three, and the count after three blocks
       must equal the count after one, with no allowance.
       The test prints a table of both counts per group. Every area of a
       group's jobs starts at one offset within a 4 KB page, drawn per group,
       so that the first blocks of the two measured jobs meet the same beat,
       burst and page boundaries
   * - ``top_ldpc_loader_harq_all_bg1_harq0`` to ``_harq2``,
       ``top_ldpc_loader_harq_all_bg2_harq0`` to ``_harq2``
     - The same measurement and check at every lifting size of TS 38.212,
       Table 5.3.2-1, at Qm 2 and 8, one test per graph and HARQ mode. Shapes
       too short for three blocks with their CRC are left out (BG2 Z = 2
       and 3). The groups run in shards, one a seed (six for BG1 with
       HARQ 2, four for BG1 with HARQ 0 and 1 and for BG2 with HARQ 2, three
       for BG2 with HARQ 0 and 1), and seed k runs the groups whose index is
       k − 1 modulo the count of seeds
   * - ``top_ldpc_loader_laps``
     - BG1, Z = 384, measured as in ``top_ldpc_loader_blocks``. With
       NCB = K − 2Z = 7,680 and E = Ncb, K' goes from 776 to 2,504, so a lap
       of the circular buffer (Ncb − F = K' − 768) holds 8 to 1,736 positions
       and a block takes 960 to 4.4 laps, at Qm 2 and at some K' also Qm 6
       or 8. With K' = K and the full buffer, E is 2.5 and 4 times Ncb at
       Qm 2 and 8. The wait per later block must not exceed the load time
       Qm·E/32 + 10·L + 600 cycles (L laps) less the DECODE_CYCLES of the
       block ahead, whose decode the load overlaps, taken as 0 when negative.
       Blocks 2 and 3 are held to it one by one. The test prints a table of the figures, and
       every job is bit-exact with the model
   * - ``top_ldpc_lifting_classes``
     - Both graphs below Z = 128, at multiples of 128, at 320 and 352, and at
       other sizes from 144 to 288

Turbo tests
-----------

Each block is encoded from random bits, with the selected CRC attached, and
sent over AWGN at a drawn SNR. Where the model finds the CRC good, its
output must equal the block that was sent.

.. list-table::
   :header-rows: 1

   * - Test
     - Jobs
   * - ``top_turbo_sizes_0`` to ``top_turbo_sizes_3``
     - Every one of the 188 sizes once, one or two iterations, every CRC
       select and extrinsic scale, rings in turn
   * - ``top_turbo_k40_k6144``
     - The smallest and largest K with each CRC select, EXT_SCALE 0, 1 and
       15, MAXIT 31
   * - ``top_turbo_stop``
     - CRC stop after one iteration, STOP_CRC without a CRC select, a block
       that runs to MAXIT 31, MAXIT 1
   * - ``top_turbo_mixed``
     - LDPC and TURBO jobs interleaved over the four rings
   * - ``top_turbo_abort``, ``top_turbo_slverr``,
       ``top_turbo_reset_mid``
     - Abort during a decode, SLVERR on an input read and DECERR on an output
       write, reset during a decode, each followed by clean jobs
   * - ``top_turbo_random``
     - Random sizes, parameters, rings, priorities and memory timing
   * - ``top_turbo_cycles``
     - One job at a time for K = 40 to 6144 on a fast memory, with the
       limits on words 5 to 7 above
   * - ``top_turbo_faults``
     - DECERR on an input read and SLVERR on an output write, then clean
       blocks at K = 40, 256, 1024, 2048, 4096 and 6144 that stop on the CRC
       before MAXIT
   * - ``top_turbo_random_llr``
     - Uniform random input bytes over the whole signed range instead of a
       coded block, so that every value saturates

HARQ tests
----------

.. list-table::
   :header-rows: 1

   * - Test
     - Jobs
   * - ``top_harq_rv_chain``
     - First transmission and retransmissions in rv 0, 2, 3, 1, each decoded
       and its write buffer compared, on both graphs
   * - ``top_harq_abort``
     - Abort at the first HARQ write burst (ABORTED, HARQ_INCOMPLETE), then a
       retransmission from the intact read buffer
   * - ``top_harq_slverr``
     - SLVERR inside the write buffer (SLVERR, HARQ_INCOMPLETE), then a
       retransmission from the intact read buffer
   * - ``top_harq_back_to_back``
     - Three jobs announced together, each reading the buffer the one before
       writes
   * - ``top_harq_limited_ncb``
     - The rv chain with a limited buffer
   * - ``top_harq_cbg``
     - A code-block-group retransmission with E = 0 blocks
   * - ``top_harq_saturation``
     - Channel values at the byte limits and repetition, so that the buffer
       saturates at both ends
   * - ``top_harq_wide_z``
     - BG1 at Z = 320 and 352 with no filler and E = N, so that every column
       holds values, each combined over rv 0 and 2, between Z = 384 jobs
   * - ``top_harq_faults``
     - SLVERR and DECERR on LLR, HARQ read, output and result transfers and
       DECERR on a HARQ write, then an abort behind the first output burst of
       a job of three code blocks. Clean jobs follow each fault.
       HARQ_INCOMPLETE is expected for the jobs with HARQ on, and 0 for the
       others

Encoder tests
-------------

``dv/top/enc_cases.py`` writes the payload of every encode job and the
codeword that its own encoder gives: CRCs from py3gpp, parity from py3gpp's
LDPC encoder on the base matrix of the set, with a parity-check test of every
code block, and a bit selection and interleaver written from 38.212
sections 5.4.2.1 and 5.4.2.2, which must equal py3gpp's rate matcher on every
code block before a case is written. The testbench compares the model's
codeword of every OK encode job with it (``model codewords equal to the
reference encoder`` in the log), and compares the engine's codeword, the
32 guard bytes on each side of it and the entry with the model. An expected
byte starts as its complement. Payload and code table reads (ID 10) must lie
in the payload of a running encode job or in a registered table, and codeword
writes (ID 11) in the codeword of a running encode job.

An OK encode entry has CB_DONE = NUM_CB and 0 in the flags, iterations and
weight, which the model's entry gives, DECODE_CYCLES above 0 when G is above
0 and at most the cycles since the job was posted, and 0 in words 6 and 7. A
stopped encode job has CB_DONE 0 and HARQ_INCOMPLETE 0, and its codeword may
hold any part of the output.

.. list-table::
   :header-rows: 1

   * - Test
     - Jobs
   * - ``top_enc_basic_0`` to ``top_enc_basic_3``
     - 38 jobs in four shards of every fourth job, rings in turn and a decode
       job among them: both graphs, every lifting-size class and every set
       index, Z = 2, 3 and 384, every rv and Qm, filler inside the window of
       rv 0, 2 and 3, rv 3 with E below K − 2Z, limited Ncb down to K − 2Z,
       E above Ncb, E not a multiple of 8 (E = 1 included), one to eight code
       blocks with E_SWITCH inside, E = 0 blocks, a job with G = 0, CRC16 and
       CRC24A, and every byte offset of IN_ADDR and OUT_ADDR in a beat
   * - ``top_enc_limited_ncb``
     - 12 jobs with limited Ncb at K − 2Z, K − 2Z + 1, N − 1 and N written
       out, an Ncb where k0 of rv 2 rounds down by one Z, and E above Ncb with
       filler inside, both graphs, one to four code blocks
   * - ``top_enc_desc``
     - 35 rows with one field at an illegal value (Z, QM, NUM_CB, K' below
       2Z + 1 and above K, NCB below K − 2Z and above N, A not whole bytes and
       below 8, K' of 24 or less with several code blocks, E_SWITCH above
       NUM_CB, E0 or E1 not a multiple of QM where used, address bits 63 to
       48) complete DESC_ERROR, and 25 legal rows next to a limit or with
       reserved fields set (HARQ 3, MAXIT 0, LAYERS, the bytes from 0x2C, the
       unused E of E_SWITCH 0 or NUM_CB, G = 0, NUM_CB 255) complete
       NO_CODE_TABLE before any CODE_LOAD, NO_CODE_TABLE for BG2 with only
       BG1 registered, and OK once registered. Each row runs alone, and only
       the descriptor and completion IDs may move for a row that is not OK.
       The model's field check must agree with every row
   * - ``top_enc_loopback``
     - Six jobs are encoded, and the engine's codeword is turned into LLR
       bytes through a noise table of the case (BPSK over AWGN, scaled and
       saturated as in the LDPC cases, positive for bit 0). An LDPC job with
       the same rv, Qm, Ncb and E decodes them. The model must predict both
       CRC flags, the engine must match the model, and the output must be the
       transport block sent. The generator raises the SNR of a case until the
       LDPC model decodes its reference codeword
   * - ``top_enc_long_decode``
     - Design review E1. Ring 0 holds a decode job of 16 code blocks at
       MAXIT 8 without a stop and four encode jobs, ring 1 six encode jobs.
       Every ring-1 entry comes before the decode entry, and the first encode
       job of ring 0 commits before it
   * - ``top_enc_start_order``
     - Design review E2. D1 (decode) and E2 (encode) on ring 0, E3 (encode) on
       ring 1 once E2 has read its payload. E2 commits before D1's entry and
       its entry follows D1's, E3's entry comes before D1's, and every entry
       arrives once
   * - ``top_enc_code_load``
     - Design review E4. A job at Z = 56 waits behind a BG1 job of eight code
       blocks when a CODE_LOAD of another BG1 table (set 3 differs in one
       shift) starts on ring 1, and a BG1 decode job at Z = 36 (set 4) on ring
       2 behind it. The CODE_LOAD and decode entries come before the encode entries,
       the waiting job's codeword is that of either table (both predicted by
       the model and checked against the generator), and a job posted after
       the load uses the new table
   * - ``top_enc_stop``
     - An abort of ring 0 at the first codeword write of an eight-block job
       with an encode job behind it, and a JOB_TIMEOUT of 8,000 cycles on an
       eight-block job whose payload past its fourth block is held back
       30,000 cycles. The decode and encode jobs of other rings, one started
       before the limit was written and one posted after it was cleared,
       match the model
   * - ``top_enc_faults``
     - SLVERR and DECERR on a payload beat, on a beat of the job's edge array
       and on every codeword write of a BG2 job, each with a decode and an
       encode job of other rings. The job ends with the error, AXI_JOB of
       ring 0 is set and FATAL is not
   * - ``top_enc_reset_mid``
     - Design review E7. A HARQ first transmission and two encode jobs
       complete, then a reset lands after the first codeword write of an
       eight-block job while a combining retransmission on ring 1 reads the
       buffer of the first transmission. The outputs of the completed jobs
       and that buffer keep every byte, no address is issued for 2,000 cycles,
       and STATUS, CPL_PROD, every Q_STATUS and Q_TAIL read 0. Both jobs then
       run again
   * - ``top_enc_backpressure``
     - 24 encode and decode jobs on four rings in three phases: every channel
       ready or valid 35 % of cycles with up to 150 cycles of latency, slow
       AW, W and B with fast reads, and slow AR and R with fast writes
   * - ``top_enc_two_instances``
     - Both instances on one memory run encode, decode and short jobs, then
       instance 1 is quiesced and reset while instance 0 encodes. The
       front-end model checks the entries, and the codeword and guard bytes of
       every encode job are compared with the encoder model
   * - ``top_enc_throughput``
     - BG1, Z = 384, E = 25,344, 100 cycles of memory latency and decode jobs
       kept on ring 1. The cycles per code block are taken from DECODE_CYCLES
       of an eight-block and a two-block job, and from the codeword write of
       the last byte of blocks 1 to 6 of the eight-block job. Both must be at
       most the specification's 842
   * - ``top_enc_behind``
     - Pairs of encode jobs, a job A of one block and a job B of 4 to 24
       short blocks whose payload fits one or a few beats: BG2 Z = 8 K' = 80
       C = 4 E = 200 behind BG2 Z = 8 K' = 72 C = 1 E = 100, and B at Z = 6,
       Z = 4 with C = 12, BG1 Z = 8 with C = 24, and Z = 16 and 32 with C = 6
       to 16. Each pair runs alone with B after A's entry, on two rings with
       the doorbells back to back and on one ring with one doorbell, at
       latency 1 to 4 with the memory always ready, and then at three more
       timings. Both jobs must complete OK with the model's codeword within
       60,000 cycles and STATUS.BUSY must then be 0. A pair that hangs is
       reported, and the engine is reset before the next pair
   * - ``top_enc_behind_random``
     - 24 random pairs per seed from ``enc_cases.py`` (both graphs, A of one
       to three blocks at Z up to 64, B of 4 to 24 blocks at Z up to 32),
       with the ring layout and one of four memory timings drawn per pair.
       Every third pair runs with JOB_TIMEOUT at 20,000 cycles and must not
       complete TIMEOUT. Four seeds

Soak test
---------

``top_soak`` draws its stream from a pool of LDPC jobs that
``dv/top/soak_cases.py`` writes from the run seed: 48 jobs without HARQ and 12
HARQ processes of two or three transmissions, at lifting sizes from the whole
table (Z of 208 and above for a fifth of the jobs), both graphs, one to four
code blocks, filler, limited buffers, every modulation order and rv, E = 0
blocks, partial layers and shuffled order tables. The pool also holds 24
encode jobs that ``dv/top/enc_cases.py`` draws from a stream of its own, so
the LDPC pool of a seed is unchanged, and about one job in seven of the
stream is one of them. B is kept at 40 bits or
more, so the pool holds no BG2 job at Z = 2 or 3. The seed also sets the ring
of each job, the mix and the events:

* LDPC jobs from the pool, HARQ transmissions, turbo blocks of any K,
  failing descriptors and CODE_LOAD of identical table copies or of headers
  that fail the check, on all four rings. A HARQ process stays on one ring,
  and each run of it writes buffers of its own.
* New memory latency, backpressure and reordering every 25 jobs, and new
  ring priorities now and then.
* Three or more aborts of a ring with jobs pending. Each pending job of the
  ring ends OK against the model or ABORTED, and the HARQ processes of the
  ring start again.
* Two timeout windows. A turbo job whose inputs are held back past
  JOB_TIMEOUT must end TIMEOUT, and the jobs pending in the window end OK
  against the model or TIMEOUT. No HARQ job is pending in a window.
* Acknowledges follow ``irq_o`` with IRQ_THRESHOLD and IRQ_TIMER drawn from
  the seed, sometimes for part of the entries. Bursts of failing descriptors
  while acknowledges are held fill the completion ring. ``irq_o`` must follow
  the count rule in the cycles that the interrupt section of the interface
  gives for the B responses and CPL_CONS writes, and the timer rule within 8
  cycles. No entry may be written into a full ring.

A stopped LDPC job with HARQ on that reports HARQ_INCOMPLETE as 0 after any
input read, HARQ read or data write must have its whole write buffer hold the
model's values. At the end every ring is enabled with
Q_TAIL at its head, ERR_STATUS is 0 and STATUS shows both tables and no
FATAL, CPL_STOPPED or BUSY. The test fails when 200,000 cycles pass with jobs
pending and no completion, or when no encode job completed OK.

AXI error tests
---------------

These tests (``abj_top_axierr_tests.svh``) run jobs of their own shapes on
instance 0 with random LLRs, payloads, HARQ buffers and turbo inputs, checked
against the models as the job tests are. They need only the code tables. The
memory is always ready, with 4 to 12 cycles of latency. Fault rules of the
memory model answer SLVERR or DECERR on a chosen burst of one AXI ID inside a
job's area, on one beat, the last beat or every beat, or hold bursts until
the test releases them. A monitor logs the AR and AW handshakes, the error
responses taken at ``m_axi``, the ABORT writes and the register reads, on one
cycle count. Each seed draws its own shapes, bursts and codes.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``top_axierr_stop``
     - A TURBO job of K = 3,776 to 6,144 at MAXIT 1 (failing input burst), an
       LDPC job of BG1, Z = 64 to 128, three code blocks at MAXIT 1 (failing
       LLR burst), an LDPC_ENC job of BG1, Z = 128, four code blocks (failing
       payload burst, or failing burst of its edge array), and LDPC jobs with
       HARQ 2 (failing HARQ read, or HARQ write answered with an error). No AR
       or AW of the job may be accepted more than ``+stop_bound`` cycles (2)
       after the cycle in which the failing response is taken. The job completes with that code,
       ERR_STATUS.AXI_JOB is set, and a job of another graph or size behind it
       on the ring matches the model. Each shape then runs with an ABORT
       written once the same beat has been taken, and the log gives the last
       AR or AW of the job after the error and after the ABORT write
   * - ``top_axierr_drain``
     - An LDPC job of BG1, Z = 32, two code blocks, whose first LLR burst
       answers SLVERR on its last beat while every later LLR burst of the
       job is held, with DRAIN_TIMEOUT of 150 to 550. STATUS.FATAL and
       ERR_STATUS.DRAIN_TIMEOUT must be set DRAIN_TIMEOUT + 4 cycles after
       the cycle in which the failing response is taken, and the same job
       with an ABORT written at that beat must set them DRAIN_TIMEOUT + 6
       cycles after the accepted write, as the interface gives. STATUS is
       read back to back from 40 cycles before the due cycle, and the last
       read without FATAL and the first with it must straddle that cycle
       (a read returns the value of the cycle after its AR handshake). After
       each case a reset recovers the engine and a clean job runs
   * - ``top_axierr_first``
     - An LDPC job of BG1, Z = 64, two code blocks, MAXIT 1, with IN_ADDR 1 to
       31 bytes below a 4 KB boundary: the one-beat first LLR burst answers
       SLVERR on every beat and the next LLR burst DECERR, and the job must
       complete SLVERR. An LDPC_ENC job of BG1, Z = 64 to 128, two code
       blocks, E0 = 12,000, E_SWITCH 2 and an OUT_ADDR off the 32-byte grid:
       the first codeword burst's B answers SLVERR and the second DECERR,
       and the job must complete SLVERR. A descriptor whose two beats answer
       SLVERR then DECERR (and DECERR then SLVERR in the second round) must
       complete with the code of its first beat, TAG 0 and OPCODE 0, and the
       job behind it runs once the ring is enabled again
   * - ``top_axierr_data``
     - Every beat of one burst answers SLVERR or DECERR with random data: the
       edge array or the payload of an LDPC_ENC job (either graph, Z = 16 to
       64, one or two code blocks, Qm 2, E = 1,000), the edge array or the
       LLRs of an LDPC job, and the input of a TURBO job. Each job completes
       with that code, with every assertion of the design on, and a job of
       the same shape behind it, which reads the same edge array, matches the
       model. The set index changes from one job of an engine to the next,
       so that each table read reaches memory
   * - ``top_axierr_harq_incomplete``
     - With HARQ 1 and 2: NO_CODE_TABLE and DESC_ERROR jobs report
       HARQ_INCOMPLETE 0, and OK jobs follow the model. Jobs stopped before
       their buffer was written with OKAY report 1: an abort that catches the
       job behind a long TURBO job, an abort written right after the
       doorbell, a JOB_TIMEOUT of 1,500 cycles with the inputs held 3,000
       cycles, SLVERR or DECERR on the order table, on the edge array (after
       the code-block table has been read), on the LLRs, on the first HARQ
       write and, with HARQ 2, on the HARQ read

Cover points
------------

The top-level testbench prints ``cover`` lines at the end of every test, and
no make target sums them over the suite. The testbenches of the SISO array,
the turbo core, the LDPC core, the HARQ combiner, rate recovery, the LDPC
encoder and the job slots hold covergroups or cover properties, as does the
port collector of the top-level testbench, and ``make coverage`` fails on any of their bins that no Verilator
run hits (``doc/verification.rst``).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit by
   * - Status OK, DESC_ERROR, TABLE_ERROR
     - ``top_ring_basic``, ``top_random``
   * - Status UNSUPPORTED
     - none, because the code is reserved
   * - Status NO_CODE_TABLE
     - ``top_ring_basic``, ``top_cpl_counts``, ``top_ldpc_reset_mid``
   * - Status ABORTED and TIMEOUT
     - ``top_abort_timeout``, ``top_drain_timeout``, ``top_harq_abort``
   * - An error response followed by a worse one in the same job, on a
       read and on a write (``cover first_error_slverr_then_decerr_read`` and
       ``_write``)
     - ``top_axierr_first``
   * - A HARQ job whose table read fails after its code-block table was
       read (``cover harq_table_error_after_cb_table``)
     - ``top_axierr_harq_incomplete``
   * - Status SLVERR and DECERR, fetch and job
     - ``top_errors``, ``top_irq``, ``top_harq_slverr``
   * - Responses served ahead of an older ID
     - every test with LLR traffic, and ``top_random``
   * - Address or data valid held against ready
     - every test except ``top_reg_reset``, ``top_arbitration`` and the loader
       test
   * - Ring index past the ring size, and past 65,535
     - ``top_ring_wrap_full``, ``top_index_wrap``
   * - Completion ring full with jobs waiting
     - ``top_ring_wrap_full``, ``top_abort_timeout``
   * - Entries written past 65,535 while CPL_CONS is below it
     - ``top_index_wrap``
   * - Reset with transactions open, and access in the first cycle after
     - ``top_quiesce_reset``, ``top_two_instances``, ``top_reg_reset``,
       ``top_drain_timeout``
   * - Entry written ahead of an older start of another ring
     - ``top_order_desc_error`` (at least ten), ``top_order_abort``, and in
       ``formal_sva_jobs``
   * - Start while a ring is held by an ended job that waits for an older
       job of its ring
     - ``formal_sva_jobs`` (``c_held_start``), ``abj_jobs_order`` cover
       (``held_start_k``)
   * - LDPC_ENC start on the slot that the other side cannot take
     - ``formal_sva_jobs`` (``c_encode_side``), ``abj_jobs_order`` cover
       (``encode_side_k``)
   * - Entries of two rings ready in one cycle
     - ``formal_sva_jobs`` (``c_two_ready``), ``abj_jobs_order`` cover
       (``two_ready_k``)
   * - Code table taken after a wait for a CODE_LOAD that started earlier
     - ``formal_sva_jobs`` (``c_table_wait``), ``abj_jobs_order`` cover
       (``table_wait_k``)
   * - CODE_LOAD started while a decode job is open
     - ``formal_sva_jobs`` (``c_load_beside_decode``), ``top_order_code_load``,
       ``abj_jobs_order`` cover (``load_passes_k``)
   * - CODE_LOAD started while an LDPC_ENC job holds a slot and has not
       reached the encoder
     - ``formal_sva_jobs`` (``c_load_beside_encode``)
   * - Encoder: a block whose E selected positions step over the filler
     - every ``ldpc_enc_*`` test but ``ldpc_enc_perf`` (``c_filler_in_window``)
   * - Encoder: E above 2 Ncb
     - ``ldpc_enc_sizes``, ``ldpc_enc_rate_match``, ``ldpc_enc_multi``,
       ``ldpc_enc_axi_error`` (``c_e_above_2ncb``)
   * - Encoder: a Qm = 6 block that starts inside a byte of the codeword
     - ``ldpc_enc_sizes``, ``ldpc_enc_rate_match``, ``ldpc_enc_crc``,
       ``ldpc_enc_multi``, ``ldpc_enc_backpressure``, ``ldpc_enc_axi_error``
       (``c_qm6_bit_phase``)
   * - Encoder: kill while the intake, the edge-list reader or the writer
       holds the job
     - ``ldpc_enc_kill_sweep``, ``ldpc_enc_kill`` (``c_kill_intake``,
       ``c_kill_table``, ``c_kill_out``)
   * - Encoder: kill in each sequencer state (waiting for banks, load,
       parity, waiting for the rate matcher, rate matching)
     - ``ldpc_enc_kill_sweep`` (``c_kill_wait``, ``c_kill_load``,
       ``c_kill_parity``, ``c_kill_rm_wait``, ``c_kill_rm``), and
       ``ldpc_enc_kill`` for the waiting, parity and rate-matching states
   * - SISO: K = 40, K from each step size of the size table (8, 16, 32
       and 64), K = 6144
     - ``turbo_siso_sizes``, ``turbo_siso_short``, ``turbo_siso_scale``,
       ``turbo_siso_random`` and ``turbo_siso_saturated``, the 64 step in
       ``turbo_siso_random`` and ``turbo_siso_saturated`` only
   * - SISO: α and β metrics wrap modulo 2^12
     - every ``turbo_siso_*`` test
   * - LDPC core: shift 0 and shift Z − 1 at the intake
     - every decoding ``ldpc_core_*`` test
   * - LDPC core: Z below 128, above 128 and no multiple of 128, a multiple
       of 128, and 320 or 352, each with both base graphs
     - ``ldpc_core_bg1``, ``ldpc_core_bg2``, ``ldpc_core_z36``,
       ``ldpc_core_four``, ``ldpc_core_four_mix``, ``ldpc_core_layers``,
       ``ldpc_core_two_cb`` (BG1, Z = 288) and ``ldpc_core_two_jobs`` (BG2,
       Z = 208)
   * - LDPC core: stop by syndrome, by CRC and at MAXIT
     - ``ldpc_core_bg1`` (syndrome), ``ldpc_core_crc_stop`` and
       ``ldpc_core_four_mix`` (CRC), ``ldpc_core_util`` and
       ``ldpc_core_layers`` (MAXIT)
   * - LDPC core: layer-hazard stall and bank stall in a block
     - every decoding ``ldpc_core_*`` test
   * - HARQ combiner: first transmission and combining, each with E above 0
       and E = 0
     - ``harq_sizes``, ``harq_chain`` and ``harq_random``
   * - HARQ combiner: sum saturated at +31 and at −31
     - every ``harq_*`` test
   * - Turbo landing: input byte above +31 and below −31
     - ``turbo_core_sizes``
   * - Rate recovery: the arms that return from functions of the pass loop
       and the row engine, and an abort while the read request waits for
       ready
     - ``rate_rec_all``

Encoder cover points
~~~~~~~~~~~~~~~~~~~~

The encoder tests print ``cover enc_NAME COUNT`` lines over their encode
jobs, OK ones for the shape bins and stopped ones for the status bins. The
window bins are computed from k0, Ncb, K' and E of the first block of each
E value. The last column lists the tests that hit each bin in one run of
every encoder test and seed under the simulator on commit ``544e259``, where
the Verilator runs of the same tests printed every bin with a count above
zero as well. These lines are not read by ``make coverage``, so the
encoder's shapes and kills are also cover properties of the encoder unit
testbench (``c_*`` in the table above).

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Hit by
   * - Base graph x lifting size
     - ``enc_bg1_*`` and ``enc_bg2_*`` for Z below 128, multiple of 128, 320
       or 352, and the other sizes
     - ``top_enc_basic_*`` (every bin over the four shards),
       ``top_enc_limited_ncb``
   * - rv and Qm
     - ``enc_rv0`` to ``enc_rv3``, ``enc_qm1`` to ``enc_qm8``
     - ``top_enc_basic_*``, ``top_enc_limited_ncb``
   * - Buffer
     - ``enc_ncb_full``, ``enc_ncb_limited``
     - ``top_enc_basic_*``, ``top_enc_limited_ncb``
   * - Window
     - ``enc_filler_in_window`` (a filler position inside the E selected
       bits), ``enc_rv3_short_e`` (rv 3 with E below K − 2Z),
       ``enc_repetition`` (E above Ncb − F), ``enc_e_not_byte``
     - ``top_enc_basic_*``, ``top_enc_limited_ncb``, ``enc_rv3_short_e`` in
       ``top_enc_basic_0`` and ``top_enc_basic_3`` only
   * - Code blocks
     - ``enc_one_cb``, ``enc_multi_cb_switch`` (E_SWITCH between 0 and C),
       ``enc_e_zero_block``, ``enc_g_zero``
     - ``top_enc_basic_*``, ``top_enc_limited_ncb``, ``enc_g_zero`` in
       ``top_enc_basic_0`` only
   * - CRC
     - ``enc_crc16``, ``enc_crc24a``
     - ``top_enc_basic_*``, ``top_enc_limited_ncb``, ``top_enc_loopback``
   * - Stopped encode job
     - ``enc_aborted``, ``enc_timeout``, ``enc_slverr``, ``enc_decerr``
     - ``top_enc_stop``, ``top_enc_faults``
   * - Address alignment
     - ``enc_in_addr_alignments`` and ``enc_out_addr_alignments``, the count
       of distinct offsets in a beat
     - all 32 offsets of IN_ADDR and of OUT_ADDR over the four
       ``top_enc_basic_*`` shards together
   * - Encode pairs
     - ``enc_pair_two_rings``, ``enc_pair_one_ring``, ``enc_pair_after_entry``,
       ``enc_pair_timing0`` to ``enc_pair_timing3`` (the four memory
       timings), ``enc_pair_job_timeout``
     - ``top_enc_behind`` (every bin but ``enc_pair_job_timeout``),
       ``top_enc_behind_random`` (every bin but ``enc_pair_after_entry``)

Port cover points
~~~~~~~~~~~~~~~~~

``abj_top_cover`` (``dv/common``) is instantiated once in ``abj_top_tb``, on
the first instance, and sees only the ports of ``abj_top``. It keeps a
shadow of the ring and interrupt registers from the AXI4-Lite writes,
assembles each descriptor from its fetch, reads E from the code-block table
reads and the shift values from the code table reads, takes word 1 of each
code-block result from its write data, and decodes each completion entry
once its B response is OKAY. A completion is matched to its descriptor by
ring, index and TAG. Data transfers are charged to the running job whose
area for that ID starts closest below the address.

Every bin is a covergroup bin or a cover property, and the collector also
prints each one as a ``cover top.NAME COUNT`` line at the end of the run, so
that both simulators report the same bins. The table lists the tests that
hit each bin in one ``make test`` run of every top-level test and seed under
the simulator, in which every bin was hit. That run is recorded only by the
commit that added this table (``08d8510``). The Verilator runs of the same tests and seeds
also hit all of them, as judged by ``scripts/coverage.py``. Ring 2 at
priority 3 is drawn only by the random tests, and their Verilator runs at
seed 1 alone miss it.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Sampled at
     - Hit by
   * - Base graph x lifting size
     - BG1 and BG2 crossed with Z below 128, multiple of 128, 320 or 352, and
       the other sizes
     - OK completion of an LDPC job
     - ``top_ldpc_lifting_classes`` (every bin), ``top_ldpc_loader_z352``,
       ``top_harq_faults``
   * - Qm, rv, HARQ mode, Ncb
     - Qm 1, 2, 4, 6 and 8, rv 0 to 3, HARQ off, first transmission and
       combine, full and limited Ncb
     - OK completion of an LDPC job
     - ``top_ldpc_qm_rv``, ``top_ldpc_lifting_classes``,
       ``top_ldpc_limited_ncb``, ``top_harq_rv_chain``
   * - Stop reason
     - Syndrome, CRC, MAXIT
     - Each decoded code block (result word 1 against STOP_SYN, STOP_CRC and
       MAXIT)
     - ``top_ldpc_stop_modes``, ``top_ldpc_random``, ``top_turbo_mixed``
   * - Rate-matching window
     - Filler inside the window of E positions with E below K − 2Z,
       repetition (E above Ncb − F), and E = 0 with HARQ on
     - Each code block of an OK LDPC job
     - ``top_ldpc_rv3_filler``, ``top_ldpc_qm_rv``, ``top_ldpc_long_e``,
       ``top_harq_cbg``
   * - Shift
     - V mod Z equal to 0 and to Z − 1, per base graph
     - Each code table word read while a job of that graph and set index runs
     - ``top_ldpc_lifting_classes``, ``top_ldpc_loader_figures``
   * - Stalls
     - HAZARD_STALLS above 0, BANK_STALLS above 0
     - OK completion of an LDPC job
     - every LDPC test
   * - Turbo K x stop reason
     - K = 40, the steps of 8, 16, 32 and 64, K = 6144, crossed with CRC stop
       before MAXIT and MAXIT
     - OK completion of a TURBO job
     - ``top_turbo_faults`` (every CRC-stop bin), ``top_turbo_k40_k6144``,
       ``top_turbo_stop``, ``top_turbo_random``
   * - Abort phase
     - Fetch, load, decode, output, HARQ write-back
     - Abort write. Fetch when a descriptor read of the ring is open or a job
       has no transfer of its own yet, then by the job's transfers:
       input read open, inputs read and no write, output or result write,
       HARQ write. Counted when the job completes ABORTED
     - ``top_abort_timeout``, ``top_turbo_abort``, ``top_harq_faults``,
       ``top_harq_abort``, ``top_ldpc_faults``
   * - DMA error
     - SLVERR and DECERR on each of the twelve AXI IDs
     - Each R beat and B response with that code
     - ``top_errors``, ``top_cpl_decerr``, ``top_harq_faults``,
       ``top_harq_slverr``, ``top_turbo_slverr``, ``top_turbo_faults``,
       ``top_ldpc_faults``, and ``top_enc_faults`` for IDs 10 and 11
   * - Queue x priority
     - Each ring at each Q_CTRL.PRIORITY
     - Descriptor fetch
     - ``top_arbitration``, ``top_random``, ``top_ldpc_random``
   * - Job type change
     - LDPC then TURBO, TURBO then LDPC
     - Consecutive OK completions of decoding jobs
     - ``top_turbo_mixed``, ``top_ring_basic``, ``top_random``
   * - Rings (cover properties)
     - Q_HEAD written to a full ring, completion ring full, completion INDEX
       past the ring size, INDEX past 65,535, CPL_PROD past 65,535
     - Register writes and completions
     - ``top_ring_wrap_full``, ``top_abort_timeout``, ``top_index_wrap``
   * - Interrupt (cover properties)
     - ``irq_o`` rising with the count at IRQ_THRESHOLD, and by the timer
     - Rising edge of ``irq_o``
     - ``top_irq``

Limits
------

* The turbo jobs of the front-end tests decode the unwritten memory pattern,
  so their CRC almost never passes. Blocks that decode correctly are the task
  of the turbo job tests.
* TURBO descriptors carry the F1 and F2 of the size table for their K. The
  specification does not say what another pair does, so none is sent.
* The floor of K/8 cycles per half-iteration is ours, not the
  specification's. It assumes a SISO takes at most one trellis step per cycle.
* Words 5 to 7 of an LDPC or turbo job stopped by abort, timeout or an AXI
  error are not checked, because the specification gives them no value.
* HARQ_INCOMPLETE of a job stopped by an error outside its HARQ writes
  depends on timing and is compared only where the test makes it certain.
* The bits of a HARQ buffer past position Ncb − 1, in its last byte and up to
  the next block's buffer, are not compared, because the specification gives
  them no value.
* LOADER_WAIT after the first block is judged only for the groups named
  ``floor*`` and ``harq*`` and for the loader tests of blocks 2 and 3
  (``top_ldpc_loader_blocks``, the sweeps and ``top_ldpc_loader_laps``),
  because the specification gives a figure for E = Ncb only. The count of the first block after an idle engine must be
  above 0 in the floor and ``repeat*`` groups at Z of 128 or more, as a check
  that the counter counts. A small block can land before the decoder has
  loaded the job's edge list, and then the decoder never waits for it.
* The loader's lead in the ``repeat*`` groups is judged from the bus, as the
  first read of a block's first whole beat against the write of DONE in the
  result of the block ahead. This bounds the end of that block's decode from
  above only. The first block of a combining job is not judged, because its
  HARQ reads wait for the write-back of the job ahead.
* A hardware set and a software clear of one ERR_STATUS bit in the same cycle
  is not aimed at.
* The pick cycle is bounded from below only, so a head that became surely
  ready after the earliest possible pick and before the start is not judged.
  A passed head counts as surely ready only fifteen cycles after its last
  descriptor beat, so an inversion within fifteen cycles of a head's last
  beat goes unseen.
* The open count rises by one for every passed ring that is not judged, so a
  start that passes two such rings counts twice. ``top_arbitration`` fails a
  round in which four times the open count exceeds the starts checked. Its
  busiest round leaves 12 of 48 open, at that limit, in the simulator with
  seed 1 and under Verilator with seeds 1 and 2 (``make test
  TESTS=top_arbitration``). The Verilator runs used the RTL of commit
  800fd02, whose front end is the current one.
* The front-end model registers a code table when the CODE_LOAD's entry
  arrives. An LDPC job that takes a table after a CODE_LOAD of a graph with
  no registration yet, and completes before that CODE_LOAD's entry, would be
  predicted NO_CODE_TABLE, so the tests register both graphs before they
  start such CODE_LOADs.
* The port collector counts a shift value for every running job of the same
  graph and set index, so a table read of one job can count for another.
* The collector's Q_TAIL is the count of descriptors fetched since reset. It
  counts a failed fetch as none and a descriptor fetched again after a fetch
  error twice, so the full-ring bin may be off after a fetch error.
* An interrupt is charged to the count when the unacknowledged completions
  reach IRQ_THRESHOLD as ``irq_o`` rises, and to the timer otherwise. The
  collector counts CPL_PROD from the B responses, which can lead the
  register by a cycle.
* A read with ID 10 that lies in a registered code table is taken as a table
  read of any running encode job, so a job that reads the table of the other
  graph is not caught by the read check. Its codeword would then differ.
* The table-read faults of ``top_enc_faults`` need the encoder to read the
  edge array of each job. The specification does not say whether an encoder
  may keep the array of an earlier job, and such a design would fail the
  test rather than pass it.
* The encoder window bins are counted for the first code block of each E
  value, not for every code block.
* A kill in the one-cycle load state and in the wait for the rate matcher is
  rare in ``ldpc_enc_kill_sweep``, so it runs six seeds. In one Verilator run
  of seeds 1 to 8, ``c_kill_load`` was hit in seeds 4 (once) and 5 (twice),
  and ``c_kill_rm_wait`` in seeds 1, 4, 7 and 8. Seeds 2 and 3 left no data
  in that run, because they failed on an edge row that the edge-list reader
  wrote after a kill. That fault is fixed, and all six seeds pass under both
  simulators.
* The SNR of a loopback case is raised until the LDPC model decodes the
  reference codeword, so the test says nothing about decoding margins.
* The 2 cycles of ``top_axierr_stop`` (``+stop_bound``) are the interface's
  bound for the last AR or AW after a failing response, which holds only
  while the address channels are ready. The tests keep them always ready.
* ``top_soak`` takes HARQ_INCOMPLETE of a stopped HARQ job from its entry,
  and when it is 0 after a transfer of the job it checks the whole write
  buffer against the model. A job stopped before any transfer that reports 0
  therefore passes there. ``top_axierr_harq_incomplete`` checks that case.
* The table faults of ``top_axierr_data`` and ``top_axierr_harq_incomplete``
  need the engine to read the edge array of each job, as in
  ``top_enc_faults``. A fault rule that is never taken fails the test.
