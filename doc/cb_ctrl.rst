Code-block control
==================

``abj_cb_ctrl`` carries one LDPC job from the channel LLRs in memory to the
decoded bytes, the code-block results and the job result. It contains the
rate recovery (``abj_rate_rec``), the HARQ combiner (``abj_harq``) and the
glue around them, and drives the decoder core (``abj_ldpc_core``) through
ports of its own. The job controller hands it a started job and gets one
result back per job.

``abj_ldpc`` places ``abj_cb_ctrl`` (``u_ctrl``) and ``abj_ldpc_core``
(``u_core``) side by side and is instantiated in ``abj_top`` as ``u_ldpc``.
The two are laid out as separate units, so the wrapper holds nothing but
their connections. Its ports are those of ``abj_cb_ctrl`` without the core
ports, plus the turbo override of the shared macros, which goes to the core
alone.

In ``abj_top`` the path takes its jobs from ``abj_dispatch``, which sits
between the decoder start and result ports of ``abj_queue`` and the two
engines, in the section marked QUEUE TO ENGINES. It owns the DMA clients
``DmaLlr``, ``DmaOut``, ``DmaResult``, ``DmaHarqRd`` and ``DmaHarqWr``. The
table client ``DmaTable`` is shared with the CODE_LOAD header reads of the
queue through a second ``abj_dma_rd_share``, which sits in ``abj_glue``
(``u_glue``) with the queue first on a tie. The job controller dispatches an
LDPC job only while no CODE_LOAD runs, and completes it with NO_CODE_TABLE,
without a transfer, when its base graph has no registered table.

Structure
---------

We split the job into a loader side and a decoder side, so that the loader
can run one code block ahead of the decoder, also into the next job.

* ``abj_cb_land`` holds the loader side, which is the loader, rate recovery
  and the combiner, and drives the core's landing port.
* ``abj_cb_load`` computes C, L, M and the landed column count ceil(Ncb/Z)
  at job start, reads E of each code block from word 0 of its table entry,
  and runs rate recovery into the landing buffer once the buffer is empty.
  With HARQ on it hands the same block to the combiner and commits only after
  the combiner is done. It commits the buffer and queues one record per code
  block (decode or skip), then an end record.
* ``abj_harq`` combines the landing rows with the soft buffer of HARQ_RD_ADDR
  and writes the result to HARQ_WR_ADDR (see ``harq.rst``). It takes the
  landing row port after rate recovery has finished the block, so the two
  never drive it in the same cycle.
* ``abj_cb_seq`` takes jobs in start order. It waits until the decoder holds
  no code block, starts the edge-list intake, feeds it the edge array of the
  job's set (and the order table, when there is one), then works through the
  records. For each it starts the decode, answers CRC stop requests, runs the
  final output pass and writes the result words. ``abj_cb_table`` issues its
  edge array and order table reads and cuts the beats into words for the
  intake.
* ``abj_cb_outpass`` reads the hard decisions of the systematic columns
  through the core's output port, gathers the C chunks of a column, and
  streams the code block's bits 64 per cycle through a 512-bit ring. The CRC
  of the code block (CRC24B for C > 1, the transport-block CRC for C = 1)
  runs on the same words.
* ``abj_out_pack`` places the output bits into 32-byte beats of the
  transport-block bit stream and writes each run of decoded bytes in a beat
  with one DMA request. The request leaves from registers, because the DMA
  client splits it in the cycle it takes it. The byte range of a beat is
  registered in one cycle and its address added in the next, both while the
  CRC words of the beat run. The transport-block CRC runs on the beats.
* ``abj_dma_rd_share`` lets the loader and the decoder side share the table
  client. It keeps the owner of every issued request and routes the beats
  back in order. In simulation it also checks that each requester receives
  exactly the bytes of its own requests, request by request.

The E reads of the loader and the result writes of the decoder side also
take their addresses from registers. The loader steps its E address by 16
bytes with each code block, and the decoder side registers the result
address one cycle after the block number, which never changes on the way
into the result write.

The edge array of set i_LS is read at ``table_addr + 32 + 4·E·i_LS``. The set
index is the odd part a of Z = a·2^j shifted right by one (a = 1 gives 0).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``start_valid_i``, ``start_ready_o``, ``start_i``
     - in, out, in
     - Job hand-off (``job_t``). Ready does not depend on valid
   * - ``result_valid_o``, ``result_o``
     - out
     - One-cycle result (``job_result_t``) per job, in start order
   * - ``job_kill_i``
     - in
     - Per slot, held from the stop until the result
   * - ``table_addr_i``
     - in
     - Registered code table address of BG1 and BG2
   * - ``table_*``
     - DMA
     - Read client ``DmaTable``: E values, edge array, order table
   * - ``llr_*``
     - DMA
     - Read client ``DmaLlr``, driven by rate recovery
   * - ``out_*``
     - DMA
     - Write client ``DmaOut``, one request per output beat
   * - ``result_*``
     - DMA
     - Write client ``DmaResult``, 12 bytes at ``CB_ADDR + 16·r + 4``
   * - ``loader_wait_o``, ``loader_wait_clear_i``
     - out, in
     - LOADER_WAIT count (see below) and its clear from the register file
   * - ``harq_rd_*``, ``harq_wr_*``
     - DMA
     - Read client ``DmaHarqRd`` and write client ``DmaHarqWr`` of the
       combiner
   * - ``core_job_*``, ``core_bg2_o``, ``core_z_o``, ``core_layers_o``,
       ``core_order_o``, ``core_tbl_*``, ``core_chunks_i``
     - core
     - Job start and edge-list intake of ``abj_ldpc_core``
   * - ``core_land_*``
     - core
     - Landing buffer of the core. ``core_land_addr_o`` drives both its
       write and its read address
   * - ``core_cb_*``, ``core_crc_*``
     - core
     - Code-block start, results and CRC stop of the core, and the flush
       flag of a block that is released without a decode
   * - ``core_out_*``
     - core
     - Output port of the core, driven by the output pass
   * - ``turbo_sel_i``, ``turbo_pool_*``, ``turbo_land_*``, ``turbo_qf_*``
     - in, out
     - Ports of ``abj_ldpc`` only. Override of the shared pool, landing and
       Q FIFO macros, passed to ``abj_ldpc_core``. ``turbo_sel_i`` may be 1
       only while the path holds no job. In ``abj_top`` the dispatcher drives
       it and the turbo core the requests

Rate recovery and the combiner reach the landing buffer through the core's
write port and its read port (``core_land_re_o``, ``core_land_rdata_i``,
data one cycle after the read). The read serves the
read-modify-write of rows that take values from two streams or from
repetition, and the combining pass.

Both clients address landing row (col − 2)·C + chunk, which the unit passes
to the core unchanged, with ``core_land_four_o`` set for a block of four
chunks. At four chunks the rows reach 263 at BG1, and the core places them
in the unused lanes of the landing buffer (``ldpc.rst``, "Four chunks").

Loader wait
-----------

The loader works on the next code block while the decoder runs the current
one, and the landing buffer holds one block. ``abj_cb_seq`` flags each cycle
in which it waits for a code-block record with the decoder core and the
output pass idle. ``abj_cb_ctrl`` counts those cycles into LOADER_WAIT.
The count saturates at 2^32 − 1 and is cleared by reset and by
LOADER_WAIT_CLR.

The count includes the wait for the first code block after the decoder side
was idle, which has no decode to hide behind (LLR read latency, rate-recovery
setup and the whole block). At Z = 384 its E read also queues behind the edge
list on the shared table client. The ``cb_ctrl_loader_*`` tests below clear
the count when the first decode starts. After the first block the count
stayed at 0 with E = Ncb and two iterations in every run of the table below. The Z = 384
figure was taken with 100 cycles of read latency.

.. list-table::
   :header-rows: 1

   * - Jobs
     - First wait (cycles)
     - Count after the first block
     - Measured by
   * - Z = 384
     - 636 to 736
     - 0
     - ``make test`` of the Z = 384 ``cb_ctrl_loader_*`` tests
   * - Z = 352, every column landed
     - 603
     - 0
     - ``make test TESTS=cb_ctrl_loader_four_bg1``
   * - Z = 320, every column landed
     - 537
     - 0
     - ``make test TESTS=cb_ctrl_loader_four_z320``
   * - Z = 352 jobs between Z = 384 jobs
     - not listed
     - 0
     - ``make test TESTS=cb_ctrl_loader_mix``

Past two laps of the circular buffer (E above 2·(Ncb − F), which includes
E = Ncb when the filler F is more than half of Ncb) the loader is slower for
two reasons. Every LLR beat of the block is read Qm times, which takes about
Qm·E/32 cycles. Every lap also ends a short block column at the filler, and
rate recovery closes at most one column a cycle and writes it row by row
(``rate_rec.rst``, Throughput and Repetition), which takes about 9 cycles a
lap. Loading a block past two laps takes up to

    Qm·E/32 + 10·L + 600 cycles, with L = E/(Ncb − F) laps,

and the decoder waits for the loader whenever that is longer than the decode.
``top_ldpc_loader_laps`` holds each later block of the runs below to this
bound, less the decode of the block ahead (BG1, Z = 384, NCB = 7,680 or Ncb = N = 25,344 at K' = 8,448, three
code blocks, MAXIT 2, no early stop, 100 cycles of read and write latency),
and every result is bit-exact. The decode took 2,147 cycles per block.

.. list-table::
   :header-rows: 1

   * - K'
     - Ncb − F
     - Laps L
     - Qm
     - LOADER_WAIT per later block
   * - 776
     - 8
     - 960
     - 2, 6, 8
     - 6,660 to 6,697
   * - 784
     - 16
     - 480
     - 2, 8
     - 2,340 to 2,394
   * - 792
     - 24
     - 320
     - 2
     - 901
   * - 800
     - 32
     - 240
     - 2, 8
     - 181 to 270
   * - 816 to 2,504
     - 48 to 1,736
     - 160 to 4.4
     - 2 (8 at 64)
     - 0 (39 at Qm = 8, 120 laps)
   * - 8,448 (E = 2.5·Ncb)
     - 25,344
     - 2.5
     - 2, 8
     - 1,665 and 13,617
   * - 8,448 (E = 4·Ncb)
     - 25,344
     - 4
     - 2, 8
     - 4,037 and 23,110

Within two laps each beat is read once and the decoder did not wait in any
run of the loader tests, at Qm = 8 as well.

Output bytes
------------

Output bit b goes to byte ``OUT_ADDR + b/8`` at bit 7 − (b mod 8). Because the
packer works on the transport-block bit stream, a byte shared by two code
blocks is written once, with the bits of both. A write covers the bytes from
the first to the last decoded byte of its beat. The bytes of a code block with
E = 0 are not written, and a byte shared with such a block carries 0 in its
bits.

The DMA request has no byte strobes, so a beat must never hold two runs of
decoded bytes. The packer counts the bytes up to the last decoded bit of the
job. When a skip ends in a byte past the first one outside that count, at
least one whole byte holds no decoded bit, and the packer sends the beat
assembled so far as it takes the skip. The next decoded block then starts a
second beat with the same beat index. This costs one extra write per such
skip and nothing for a job without E = 0 blocks. The gap test is a compare on
the sum that the skip already forms, and it does not reach the shift that
places the words.

The transport-block CRC takes 256 bits from every beat, so it is wrong after
such a beat. The job result ignores it, because a job with a skipped block
reports TB_CRC_OK as 0 in any case.

``top_ldpc_unscheduled_short`` runs E = 0 blocks of a few bytes before,
between and after decoded blocks, three of them in a row at 4 bits per
block, with and without the transport-block CRC.

HARQ results
------------

The job result waits until the combiner has a response for every HARQ write
of the job, and carries HARQ_INCOMPLETE as ``doc/interface.rst`` (HARQ)
gives it. An AXI error of a HARQ read is kept as the error of the loader's
job, and one of a HARQ write as the error of the job that issued it.

With HARQ on, a code block with E = 0 is not skipped. Rate recovery does not
run for it, and the combiner fills its rows from the read buffer alone.

Four chunks
-----------

At Z = 320 and 352 the loader lands a block like any other size, and the
core moves its rows into the pool during the landing copy (``ldpc.rst``). The
loader therefore runs one code block ahead of the decoder at these sizes as
at the others. The loader rule is judged at Z = 384, 352, 320, 36, 16 and 2,
by the ``cb_ctrl_loader_*`` tests below and the ``top_ldpc_loader*`` tests
(``doc/test_plan.rst``). The HARQ combiner follows the same row numbering,
and its read-back returns the landed six-bit values.

Kill and AXI errors
-------------------

The first SLVERR or DECERR of a job is kept per slot. A killed or failed job
issues no new request and drains what it issued. The decoder core cannot be
stopped, so a decode that has started runs to its end. A landing buffer that
was committed for a stopped job, or for a job whose intake failed, is
flushed instead of decoded. ``abj_cb_seq`` raises ``core_cb_flush_o`` with
the start, and the core releases the landing buffer and reports the block
done without running the scheduler. The result of a killed job carries
ABORTED, which the job controller replaces by its own stop status.

We flush rather than decode because the edge list of a job stopped during
its intake is incomplete. The table reader feeds zeros for the words it no
longer reads, and the intake accepts them as edges in row 0 and column 0.
Every edge after the first then waits on pool row 0, whose write needs the
rest of the sub-layer, and the engine hangs. Small-Z blocks land before the
intake ends, so a stop there still finds a committed block. The
``top_ldpc_abort_small_z`` test (``doc/test_plan.rst``) sweeps the abort
over this window.

Verification
------------

The testbench in ``dv/cb_ctrl`` connects ``abj_ldpc``, so the unit with its
core, to ``abj_dma`` and an AXI memory of its own. ``cb_ctrl_cases.py`` writes
the job vectors through ``dv/scripts/ldpc_vectors.py``, whose expected writes
and completion come from the C reference model. Every test compares the job
result with the model's completion entry and every written byte with the
model's writes, and fails on any other write outside the performance words of
the code-block table. Every committed landing image is compared with the
model's rate recovery over DPI. For a combining block the testbench adds the
stored values it finds in memory, with 6-bit saturation, before the compare.

Each test writes its vectors once, in its preparation (``NAME_PREP`` in
``dv/cb_ctrl/tests.mk``), into a folder of its own under the test folder, and
the testbench reads them from the folder that ``+vectors`` names. Both
simulators and the mutant copies read the same files. A shared folder is not
safe, because job names repeat across sweeps with other contents.

The sweep tests (``+sweep``) run the groups of jobs that
``cb_ctrl_cases.py --sweep`` lists, one group per lifting size and Qm, with a
reset before each group. The jobs of a group share one transport block and
run one after another, so LOADER_WAIT is cleared at the decode start of each
job's first block and read at its result. Memory answers reads and write
responses after exactly 100 cycles and never stalls. Each job logs its wait
and its loader times on a ``sweep`` line, and a job whose wait is above 0
fails the test.

.. list-table::
   :header-rows: 1

   * - Test
     - Job
   * - ``cb_ctrl_one_cb``, ``cb_ctrl_one_cb_noisy``
     - BG1, Z = 384, one code block, noiseless and at 0 dB
   * - ``cb_ctrl_two_cb``, ``cb_ctrl_two_cb_noisy``
     - BG1, Z = 384, two code blocks
   * - ``cb_ctrl_bg2_one_cb``, ``cb_ctrl_bg2_two_cb``
     - BG2, Z = 384, CRC16 on the transport block in the second
   * - ``cb_ctrl_crc_stop``
     - CRC early stop only
   * - ``cb_ctrl_skip_cb``
     - Three code blocks, the middle one with E = 0
   * - ``cb_ctrl_jobs``
     - Three jobs offered back to back
   * - ``cb_ctrl_stall``
     - Two jobs, 100-cycle read latency, 30 % ready and valid stalls
   * - ``cb_ctrl_kill``
     - Kill during the first job, then a full job
   * - ``cb_ctrl_llr_error``, ``cb_ctrl_out_error``
     - SLVERR on the last LLRs or on an output write, then a full job
   * - ``cb_ctrl_filler_qm4``
     - BG1, Z = 384, two code blocks with filler, Qm = 4, E not a multiple of Z
   * - ``cb_ctrl_filler_qm6``
     - BG2, Z = 240, filler, Qm = 6, rv 3, limited Ncb
   * - ``cb_ctrl_filler_qm8``
     - BG1, Z = 208 (two chunks), filler, Qm = 8, rv 2
   * - ``cb_ctrl_qm1_filler``
     - BG1, Z = 96, filler, Qm = 1, rv 3
   * - ``cb_ctrl_repeat_qm6``, ``cb_ctrl_repeat_qm8``
     - Repetition (E above Ncb − F) at Qm = 6 with limited Ncb, and at Qm = 8
   * - ``cb_ctrl_repeat_small_z``
     - BG2, Z = 36, repetition past two laps at Qm = 2 (one read per stream)
   * - ``cb_ctrl_loader_bg1``, ``cb_ctrl_loader_bg2``
     - Two jobs of three blocks, two iterations, E = Ncb, 100-cycle read
       latency. LOADER_WAIT must count at least 100 cycles for the first
       block and stay 0 after it (BG2 at Qm = 8, rv 2)
   * - ``cb_ctrl_loader_small_z``, ``cb_ctrl_loader_repeat``
     - As above at Z = 16, and with filler at Qm = 8 (E = Ncb repeats F values)
   * - ``cb_ctrl_loader_z16_qm4``, ``cb_ctrl_loader_z16_bg2``,
       ``cb_ctrl_loader_z64_bg1``, ``cb_ctrl_loader_z64_bg2``,
       ``cb_ctrl_loader_z104_qm2``, ``cb_ctrl_loader_z128_bg1``,
       ``cb_ctrl_loader_z128_bg2``, ``cb_ctrl_loader_z192_bg1``,
       ``cb_ctrl_loader_z240_bg2``
     - As ``cb_ctrl_loader_bg1`` with K' = K, E = N and TB_CRC16 at Z = 16 to
       240 in both base graphs. Their logs give the rate recovery, hand-over
       and decoder period per block that ``harq.rst`` (Throughput) uses
   * - ``cb_ctrl_loader_bg2_z<Z>_qm<Qm>``
     - As above at BG2 for Z = 96, 104, 112, 120, 128, 192, 208, 224, 240,
       256, 288, 320, 352 and 384, each at Qm = 2 and 8
   * - ``cb_ctrl_loader_filler``
     - As above with filler and E = Ncb − F. The count is reported only
   * - ``cb_ctrl_loader_four_bg1``, ``cb_ctrl_loader_four_z320``
     - As ``cb_ctrl_loader_bg1`` at BG1, Z = 352 and Z = 320, every column
       landed (264 rows), Qm = 2
   * - ``cb_ctrl_loader_mix``
     - Four jobs alternating between ``cb_ctrl_loader_bg1`` and its Z = 352
       partner (``+mix``), LOADER_WAIT 0 after the first block
   * - ``cb_ctrl_four_bg1``, ``cb_ctrl_four_bg2``
     - Two jobs of two blocks at BG1, Z = 352 and at BG2, Z = 320 with filler,
       Qm = 4 and rv 2 (the second with 100-cycle read latency)
   * - ``cb_ctrl_four_partial``
     - BG1, Z = 320, Qm = 6, rv 3, three blocks: one landing only part of its
       columns, one with E = 0, one longer
   * - ``cb_ctrl_mix_bg1``, ``cb_ctrl_mix_bg2``
     - Four jobs alternating between Z = 384 and Z = 352 at BG1 and at BG2,
       the four-chunk jobs with their buffers 256 MB apart (``+mix``). BG2
       runs with filler, Qm = 8, 20 % stalls and 60-cycle latency
   * - ``cb_ctrl_sweep_bg1_qm2``, ``cb_ctrl_sweep_bg1_qm8``,
       ``cb_ctrl_sweep_bg2_qm2``, ``cb_ctrl_sweep_bg2_qm8``
     - At every lifting size whose three blocks hold the TB CRC (51 sizes at
       BG1, 49 at BG2), a first transmission and then a combining job on the
       buffer it wrote, one Qm per test. LOADER_WAIT must stay 0 after the
       first block of each job
   * - ``cb_ctrl_sweep_bg2_off``
     - The same with HARQ off at BG2, Z = 112 to 128 and 208 to 384, Qm = 2
       and 8
   * - ``cb_ctrl_skip_bits``
     - BG2, Z = 3, twelve blocks of 4 output bits, E = 0 first, last, alone
       and in runs of two and three, so that E = 0 blocks share bytes with
       decoded blocks and with each other
   * - ``cb_ctrl_skip_cross``
     - Two jobs at BG2, Z = 4, 28 blocks of 10 output bits, CRC stop only.
       E = 0 blocks lie first, last, two in a row around a whole byte and
       across the first beat boundary with no whole byte of their own
   * - ``cb_ctrl_skip_beat``
     - BG2, Z = 6, 20 blocks of 32 output bits, E = 0 blocks ending and
       starting on beat boundaries, 20 % stalls and 60-cycle latency

Known limits
------------

* Only the sweep tests run jobs with HARQ on, and only with E = Ncb and
  RV 0. The combiner's data path is tested in ``dv/harq`` and, inside this
  unit, at the top level in ``dv/top_harq``.
* An LDPC job with an order table waits for the decoder side to check the
  table before its first LLR read, so its first block is not loaded during
  the previous job's last decode.
* Each output beat is its own write request, which costs a second bus beat
  when OUT_ADDR is not 32-byte aligned.
