Architecture cases
==================

Before design work, concrete cases were worked through the architecture. The
table keeps each fault that such a case showed, the fix taken into the
design, and the test or run that checks the fix. A test name runs with
``make test TESTS=NAME``.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - 1
     - BG1 at Z = 320 or 352 uses four chunks per column. With every column
       present, 66 × 4 = 264 landing rows are needed against 256.
     - high
     - The landing rows from 256 up go into landing macros that a four-chunk
       row leaves unused, and the landing copy moves every row into the pool,
       with the degree-1 rows in unused macros of the record rows (row 12).
     - ``ldpc_core_four``, ``ldpc_core_four_mix``, ``cb_ctrl_four_bg1``,
       ``cb_ctrl_mix_bg1``, ``top_harq_wide_z`` (every column present,
       combined, between Z = 384 jobs).
   * - 2
     - A read stalled by the scoreboard holds its bank, and the write it waits
       for can drain only to other banks, so the decoder hangs.
     - high
     - A stalled read claims no bank. The write buffer drains oldest first and
       a write whose row a read waits for goes first.
     - ``ldpc_core_order`` (an order table with a same-row dependency at every
       row boundary) and the scoreboard assertion that every marked row clears
       within 4,096 cycles, active in every LDPC core test.
   * - 3
     - Record reads and writes were left out of the cycle budget. With one read
       stream an iteration at BG1 Z = 384 takes at least 1,224 cycles (77.5 %
       utilization).
     - high
     - Records are prefetched through a second read path from another bank,
       and the write buffer drains up to two rows per cycle.
     - ``scripts/ldpc_cycle_model.py`` and ``ldpc_core_util`` (87.8 %) and
       ``ldpc_core_util_order`` (90.0 %), which report edge, hazard-stall and
       bank-stall cycles.
   * - 4
     - Sign-memory reads of later sub-layers collide with the write phase of
       an earlier one on alternating single-port banks.
     - medium
     - The sign memory uses one-read one-write register files.
     - The bank collision assertions of ``abj_mem`` and the scheduler in every
       LDPC core test, including ``ldpc_core_z36`` with degree-3 rows.
   * - 5
     - The syndrome used the channel sign of degree-1 columns, so a converged
       block with one wrong-sign degree-1 LLR never stopped.
     - medium
     - The read-time posterior of a degree-1 edge is LLR + R_old. The
       specification and the reference model use the same rule.
     - ``ldpc_core_deg1``, which compares stop iteration and weight with the
       model.
       A degree-1 LLR saturated at ±31 with the wrong sign still blocks the
       syndrome stop (see the specification, "LDPC decoding").
   * - 6
     - Counted in 2:1 mux bits, the shifter and turbo networks came to 1.502
       times a plain rotator, above the 1.5 limit.
     - high
     - The rotator has no pipeline register of its own. Systematic turbo
       values reach the SISOs through an interleaved copy, so the networks
       carry only extrinsic values.
     - ``make area``, with the shifter and both turbo networks against a
       plain rotator in one synthesis run, ratio 1.435 on commit
       ``15f896f``.
   * - 7
     - At one or two iterations a BG1 Z = 384 block with E = Ncb needs 1,386
       read beats per load, and a 64-beat read buffer covers only 160 ns of
       memory latency.
     - medium
     - The DMA read buffer holds 128 beats. The loader floor is the rule
       that the decoder never waits for the loader at two or more iterations.
     - ``dma_perf`` (one beat per cycle at 40 and 100 cycles of latency) and
       ``top_ldpc_loader`` (back-to-back BG1 Z = 384 code blocks at two
       iterations and 100 cycles of latency, LOADER_WAIT 0).
   * - 8
     - Instance A is reset with a write burst half sent while B shares the
       memory, so B's writes stall behind A's missing beats.
     - high
     - A quiesce bit stops new addresses and reports idle. A reset with open
       transactions is allowed only together with the interconnect port.
     - ``top_quiesce_reset``, ``top_two_instances``.
   * - 9
     - An abort or SLVERR during an in-place HARQ write-back leaves the soft
       buffer torn, and the next transmission reads it.
     - high
     - Separate HARQ read and write buffers per job, alternated by software.
       The completion reports HARQ_INCOMPLETE.
     - ``top_harq_abort`` and ``top_harq_slverr`` (write-back cut short, then
       a retransmission from the intact buffer, bit-exact contents),
       ``harq_kill``, ``harq_errors``.
   * - 10
     - With the completion ring full, finished jobs time out. An abort racing
       a completion gives two entries. A completion-write error has no
       outcome.
     - medium
     - A job commits at the OKAY response to its last write and then ignores
       abort and timeout. Ring-full waiting counts toward no limit. A
       completion-write error holds the producer index and stops the ring.
     - ``top_abort_timeout``, ``top_errors``.
   * - 11
     - Quiesce stopped only descriptor fetch. Idle could read 1 while a
       decoding job was about to issue its output writes, and a reset of the
       instance alone then left the interconnect waiting for write data.
     - high
     - While QUIESCE is set the DMA issues no new AR or AW for any client.
       IDLE means quiesce is set and nothing is outstanding, so no
       transaction can start while it reads 1.
     - ``top_quiesce_reset`` (no address after quiesce, idle only with nothing
       outstanding), DMA unit test ``dma_quiesce``.
   * - 12
     - The four-chunk fallback for Z = 320 and 352 loads a code block only
       after the previous decode, so the decoder idles for over 1,000 cycles
       per block at BG1 with HARQ combining.
     - medium
     - At four chunks only 80 or 88 lanes are in use. Each degree-1 row is
       kept as six-bit values in the unused macros of a record's second row,
       and the eight landing rows above 256 go into the unused landing macros
       of rows 1 to 31, whose slices are rotated by row. These sizes use the
       overlapped load like every other size, and the late load that row 1 first
       took is gone.
     - ``cb_ctrl_loader_four_bg1`` and ``cb_ctrl_loader_four_z320``
       (back-to-back BG1 blocks at Z = 352 and 320, every column landed, two
       iterations, LOADER_WAIT 0 after the first block), ``cb_ctrl_loader_mix``
       (Z = 352 and Z = 384 jobs alternating, LOADER_WAIT 0), ``ldpc_core_four``
       and ``ldpc_core_four_mix`` (bit-exact against the model),
       ``top_harq_wide_z``, and at the top level ``top_ldpc_loader_z352``,
       ``top_ldpc_loader_z320`` (with and without HARQ combining) and
       ``top_ldpc_loader_mixed``, each with LOADER_WAIT 0 after the first
       block.
   * - 13
     - Two E values and one switch index cannot describe a code-block-group
       retransmission, where unscheduled blocks have E = 0 (0, E, 0, E).
     - medium
     - The descriptor points to a code-block table with one E per block.
       E = 0 marks a block that is not scheduled.
     - ``cb_ctrl_skip_cb`` and ``top_harq_cbg`` (code-block-group
       retransmission with E = 0 blocks).

Encoder
-------

A further review worked cases through the plan for the LDPC encoder, which
adds a second job engine beside the decoder. Its rows cover job start and
completion order, the encoder's budgets, its reference for limited Ncb and a
reset in mid-encode.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - E1
     - Ring 0 holds a long LDPC job followed by encode jobs, and ring 1 holds
       encode jobs. Each committed encode job of ring 0 waits for the decode
       job's entry and keeps its slot, so after a few no slot is free and
       ring 1 waits for the decode job too.
     - serious
     - A ring with an ended job that waits for an older job of the same ring
       is not eligible. Each side always has one slot that the other cannot
       take, because LDPC_ENC jobs and the other jobs hold at most three of
       the four slots each.
     - ``abj_jobs_order`` (``held_rule_c``, ``slot_rule_c``,
       ``side_slots_c``, covers ``held_start_k`` and ``encode_side_k``) and
       ``formal_sva_jobs``. At the top level ``top_order_desc_error`` holds
       a ring behind a TURBO job while other rings complete.
       ``top_enc_long_decode`` runs decode and encode jobs on one ring beside
       encode-only traffic on another.
   * - E2
     - D1 (ring 0, decode), E2 (ring 0, encode) and E3 (ring 1, encode) start
       in that order and commit E2, E3, D1. Start order within a ring, commit
       order across rings and completion at once cannot all hold.
     - serious
     - An entry is ready when its job has ended and every older job of its
       ring is ready. Ready entries are written in the order in which they
       became ready, the lower ring first within one cycle.
     - ``abj_jobs_order`` (``free_in_ring_order_c``,
       ``free_in_ready_order_c``, cover ``e2_order_k`` with the entries E3,
       D1, E2) and its concurrent form ``formal_sva_jobs``. At the top level
       the same rule with decode jobs in ``top_order_desc_error`` and
       ``top_order_abort``, and the three jobs themselves in
       ``top_enc_start_order``.
   * - E3
     - LDPC on ring 0 and TURBO on ring 1 at equal priority, with ring 0
       always ready. If room in the engine meant a decoder drained of LDPC,
       the TURBO job would never start. The same holds for a job that waits
       for a drain after a CODE_LOAD.
     - serious
     - Room in the decoder is room in its queue of started jobs, whatever
       their type, and the decoder takes jobs in start order. A CODE_LOAD
       waits only for an idle table loader, and only jobs that start after it
       wait for it.
     - ``top_order_turbo_ldpc`` (every TURBO job within three LDPC gaps plus
       8,000 cycles), ``top_order_code_load``.
   * - E4
     - An encode job waits while a long encode job runs, and a CODE_LOAD
       starts. Either the CODE_LOAD waits for the waiting job's table fetch
       while the decoder idles, or the waiting job reads the new table.
     - minor
     - A CODE_LOAD does not wait for earlier jobs. A job that started before
       it and has not read the registration may use either table, and
       software keeps the old table until those jobs complete.
     - ``top_order_code_load`` (a CODE_LOAD passes pending decode jobs),
       ``abj_jobs_order`` (``table_after_load_c``, cover ``load_passes_k``).
       ``top_enc_code_load`` starts a CODE_LOAD while an encode job waits and
       checks the waiting job's output against both tables.
   * - E5
     - The budget row for the decoder memories disagreed with the memory table
       of the first plan, and 845 cycles for 8,424 payload bits is below
       4 Gbit/s at 400 MHz.
     - minor
     - The budget takes the built figure of the decoder memories, and the
       target is 842 cycles per code block.
     - ``make synth`` counts 1,046,528 macro bits with the encoder, which has
       a 32-beat output buffer that the plan left out. ``top_enc_throughput``
       measures 763 cycles per code block.
   * - E6
     - py3gpp's LDPC rate matching fixes Ncb = N, so the limited-buffer cases
       would have no independent expected bits.
     - minor
     - A bit selection written in the test code from 38.212 section 5.4.2.1,
       checked against py3gpp where Ncb = N.
     - ``enc_check`` in the model checks, and ``top_enc_limited_ncb``,
       ``enc_core_ncb`` and ``ldpc_enc_rate_match`` against the model and
       that bit selection.
   * - E7
     - A reset clears every control state, so a decode job of another ring
       loses its completion and can leave its HARQ write buffer partly
       written. Every other job's results cannot stay intact after a reset.
     - minor
     - After a reset the outputs of completed jobs are unchanged, no HARQ read
       buffer is written and the rings are idle. Abort and AXI errors keep the
       stronger check.
     - ``top_enc_reset_mid`` (reset in mid-encode while a combining
       retransmission on another ring reads its HARQ buffer), and
       ``top_enc_stop`` and ``top_enc_faults`` for the stronger check.

Loader row organization
=======================

The planned row organization of the loader (``rate_rec.rst`` and
``harq.rst``, Row organization) was given to a reviewer who had not worked on
it, with the task of breaking it with concrete blocks. The cases were worked
by hand and with small models of the bit selection, the landing copy and the
HARQ read channel, not in RTL. The table keeps each fault, the fix now in the
plan and the test that must cover it. The review's open questions are
answered in the same sections of the notes: when a close is classified as a
first write, when the final pass may start, how a HARQ read error and the
HARQ read order are handled, whether the decoder can wait with combining, and
how a position without a value combines with HARQ = 2.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - 1
     - A block with E below Qm (E = 5 at Qm = 6) takes no value. The plan
       skipped the final pass on E and filed the block under E_r above 0, so
       the copy and the combiner read the previous block's landing rows.
     - high
     - The final pass runs on the number of values taken, V = floor(E/Qm)·Qm.
       With V = 0 it writes zeros into every non-filler quarter below Ncb.
       E = 0 with HARQ off is not decoded, and with HARQ on rate recovery does
       not run and the combiner reads no landing row, as before.
     - ``rate_rec_all`` with a directed block of E = 5 and Qm = 6 behind a
       full block, and ``harq_sizes`` with such a block at HARQ = 1 and 2
       (both to be added with the RTL).
   * - 2
     - BG1, Z = 384, Ncb = 25220, E = 25220, Qm = 8. V = 25216, so positions
       25216 to 25219 (quarter 0 of row 197) receive no value, no stream
       enters that quarter, and the plan skipped the final pass because
       E = Ncb − F. The copy read stale values for column 67.
     - high
     - The final pass is skipped only when V is at least Ncb − F, and runs
       from p_V, the position after the last value taken.
     - ``rate_rec_all`` with this block behind a full block (to be added with
       the RTL).
   * - 3
     - BG1, Z = 384, K' = 7972, E = 8192, Qm = 8, no repetition. All eight
       streams close quarter 0 in one cycle, and stream 7 jumps over the
       filler into quarter 0 of row 60 in the next beat. In stream order its
       buffer waits up to 7 cycles, and the two spare FIFO entries hide two.
     - medium
     - A stream within three beats of a segment end is flagged, and its
       closes go first at their ports. A jump then waits at most one cycle.
       The lost cycles of a block without repetition are counted (at most
       three), and the FIFO gets five entries, three of them spare.
     - ``rate_rec_rate`` with this block (to be added with the RTL).
   * - 4
     - BG1, Z = 384, Ncb = 25220, HARQ 1 or 2. The last HARQ row has one
       beat (T = 18,915). The combiner waited for a third beat that never
       came, and a whole-row write would cover bytes T to S − 1 and the first
       64 bytes of the next block's buffer.
     - high
     - Each row counts ceil((T − 96r)/32) beats, and the combine is made on
       the row's last beat. The last write request ends at byte T − 1, with
       its final strobes cut there, and sends exactly its beats.
     - ``harq_sizes`` (random Ncb gives short last rows, and the bytes
       around every write buffer are compared), ``harq_chain`` (in-place
       jobs of several blocks), and a directed block of this size in
       ``harq_sizes`` (to be added with the RTL).
   * - 5
     - BG1, Z = 384, HARQ 2, 100 cycles of latency. Read requests of 16 rows
       leave only when 48 beats of the 112-beat reservation are free, so 64
       to 112 beats are in flight, about 0.88 beats per cycle, and the
       combining pass takes about 860 cycles instead of 594.
     - medium
     - After rate recovery a read request covers at most 4 rows (13 beats),
       so 99 to 112 beats stay in flight. The estimate is restated as at
       least about 730 cycles, because the 16-beat prefetch cannot cover the
       latency after rate recovery.
     - ``harq_rate`` (cycles from the final rows to ``cb_done_o``).
   * - 6
     - BG1, Z = 384, K' = 3000, Ncb = 7680, E = 7680. The plan said that
       E = Ncb with filler stays within two laps, but the lap is 2,232
       positions and E is 3.44 laps, so the block takes Qm reads.
     - low
     - The two-lap condition is E at most 2·(Ncb − F). E = Ncb with F above
       Ncb/2 is past two laps, in the plan and in the RTL of today, and is
       listed with the known issue of Qm reads past two laps.
     - ``rate_rec_all`` with this block for its values (to be added with the
       RTL). Its rate is not measured.
   * - 7
     - BG1, Z = 36, K' = 746, Ncb = 800, E = 700, Qm = 1, rv 1. Beat 15 takes
       660 to 673 across quarters 0 and 1 of row 5, jumps to 720 and carries
       720 to 737 across quarters 2 and 3. The stream must close three
       quarters in one cycle, and the plan provided two closes and a carry
       inside one quarter.
     - low
     - Every buffer closes at its own port, so a stream can close up to three
       quarters in one cycle, and the carry rotator may cross one quarter
       boundary like the take rotator. A carry into a buffer that closes in
       the same cycle is written one cycle later.
     - ``rate_rec_all`` and ``rate_rec_rate`` with this block (to be added
       with the RTL).
   * - 8
     - The input FIFO was given as four entries of 577 bits (2,308), more
       than the 2,192 registers counted for the whole input stage.
     - low
     - Both figures hold. Synthesis removes 41 constant bits of each entry,
       because a stream count never exceeds its slot's run lanes, which
       leaves 536 flops per entry and 48 more for head, pointers and lane
       layout. The notes now say so.
     - The flop names of ``u_rate_rec.u_input`` in the netlist of
       ``make synth`` that ``make area-units`` splits.
   * - 9
     - The plan said that rate recovery and the combiner never run at the
       same time, but the combiner prefetches rows during rate recovery.
     - low
     - The statement is corrected. A shared register set would have to keep
       the prefetch path apart, and it is not planned.
     - None (wording of the notes).
   * - 10
     - A double negative ("never writes no +31"), and a buffer said to hold
       an earlier row, where after the wrap at Ncb it holds a later one.
     - low
     - Both sentences are corrected.
     - None (wording of the notes).
