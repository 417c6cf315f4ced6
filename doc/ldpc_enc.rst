LDPC encoder
============

``abj_ldpc_enc`` runs LDPC_ENC jobs. It holds one job that encodes and one
that waits, reads the payload and the edge list through the DMA read client
``DmaEncIn``, builds each code block in a store of 128 rows of 384 bits, and
writes the rate-matched codeword through the write client ``DmaEncOut``. The
arithmetic follows the LDPC encoding section of ``doc/interface.rst``.

The engine contains these units:

* ``abj_enc_setup`` computes the per-job values once (Ncb, k0, E/Qm, the last
  codeword column read for each of E0 and E1, A and ceil(G/8)) with one
  shift-add multiplier and one serial divider (``abj_rr_div``).
* ``abj_enc_table`` reads the edge array of the job's set index from the
  registered table, reduces each shift modulo Z and packs the records into the
  edge rows of the store.
* ``abj_enc_intake`` reads the payload, attaches the transport-block CRC and
  the CRC24B of each code block, adds the filler and writes the systematic
  rows of the next code block while the current one is encoded.
* ``abj_enc_parity`` writes the parity columns of a block and
  ``abj_enc_rm`` turns the block into its share of the codeword bit stream.
  Both are described with their own sources.
* ``abj_enc_out`` buffers the codeword beats and issues the DMA writes.

The unit top keeps the two job records, sequences the code blocks, owns the
store and its port arbitration, and reports the results.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``start_valid_i``, ``start_ready_o``, ``start_i``
     - in, out, in
     - Job start (``job_t``). Ready means fewer than two jobs are held, and
       it does not depend on valid.
   * - ``result_valid_o``, ``result_o``
     - out
     - One-cycle result per job (``job_result_t``), in start order
   * - ``job_kill_i``
     - in
     - Stop the job of each set slot bit
   * - ``table_addr_i``
     - in
     - Registered code table of BG1 and BG2, read when a job is taken
   * - ``in_*``
     - out, in
     - DMA read client (payload and edge lists)
   * - ``out_*``
     - out, in
     - DMA write client (codeword bytes)

Store
-----

The store is one ``abj_ram_1r1w`` of 128 x 384 bits, which maps to six
``fakeregfile_128x64`` macros. A row holds one block column of Z bits, bit k
of the column in bit k of the row.

.. list-table::
   :header-rows: 1

   * - Rows
     - Content
     - Written by
   * - 0 to 21
     - systematic columns, bank 0
     - intake
   * - 22 to 43
     - systematic columns, bank 1
     - intake
   * - 44 to 89
     - parity column j at row 44 + j − Kb
     - parity engine
   * - 90 to 104
     - edge records, 22 to a row
     - table fetch

An edge record has the shift V mod Z in bits [8:0], the column in [15:9] and
a row-end flag in bit 16, which marks the last edge of a base-graph row.
Record i of a row sits at bits 17i to 17i + 16. The records keep the order of
the code table.

The parity engine has the write port whenever it asks. The table fetch comes
next and the intake last. The read port belongs to the parity engine during
its phase and to the rate matcher during its own, because the two never run
at once.

Code-block pipeline
-------------------

A code block goes through the intake, then the parity engine, then the rate
matcher. The intake of block r + 1 runs in the other systematic bank while
block r is encoded. A bank is free again when the rate matcher has read
block r. The parity engine of block r + 1 starts after the rate matcher of
block r is done, so the parity rows are never read and written by two blocks.

The sequencer loads the block hand-off (``enc_block_t``) into a register one
cycle before the block starts and holds it until the rate matcher is done.
A block whose bit selection reads no parity column (E = 0, or a selection that
ends in the systematic part) skips the parity engine. The first rate matching
of a job waits until the writer has issued every write of the job before, so
the beat buffer holds beats of one job past its requests.

The edge list of a job replaces that of the job before once the parity engine
has finished the last block of the job before. The edge list is read once per
job.

Intake
------

Payload reads are issued per code block, when its bank is free, and each one
ends on a 32-byte boundary of the payload or at its end. Every beat but the
last one is then full, and 64-bit words of the transport block come straight
out of the beats. The words feed the transport-block CRC (``abj_crc``, CRC24A
or CRC16) and a 128-bit gearbox, which also takes the CRC remainder after the
last payload word. The gearbox gives words that start at the code-block
boundaries, so the CRC24B (a second ``abj_crc``) needs no realignment. A
transport-block CRC that spans several code blocks, as with K' − 24 below
L_TB, goes through the same path.

The row assembler places up to 64 bits per cycle at the fill point of a
384-bit row register and keeps the rest of a word for the next row. After the
code-block bits and the CRC24B, it writes zeros up to Kb rows, which gives the
filler bits.

The last beat of a block's read can also hold the first bits of the next
block. The intake must not keep such a beat at the head of the shared read
client while it waits for a bank, because the edge-list read of the same job
can be queued behind it, and that bank may only be freed once the job's
parity has run. We therefore park the rest of the beat in a 128-bit register
whenever the intake waits for a bank or for its read request to be taken,
and release the beat. The gearbox has always taken words 0 and 1 of the beat
by then, so the register holds words 2 and 3. The intake of the waiting job
thus runs ahead of its edge list at every block size, also when one beat
feeds several blocks. An assertion (``no_wait_on_beat_a``) checks that no
good beat of the intake waits at the head of the client outside a block run.

Writer
------

The rate matcher's beats go into a buffer of 32 beats (``abj_ram_1r1w``,
six ``fakeregfile_32x46``). A write request of 512 bytes, or the rest of the
job's ceil(G/8) bytes, is raised only when all its beats are in the buffer, so
the DMA write channel never waits for the encoder and a stopped job never
leaves an accepted request without its data. The register file returns X in
a cycle without a read, so the head beat is read again every cycle.

Results, kill and errors
------------------------

A job commits when the last B response of its writes has returned OKAY. A job
with G = 0 commits when its reads are done. The result gives CB_DONE = NUM_CB
and DECODE_CYCLES, counted from the cycle after the job was taken to its
commit, on OK, and zeros elsewhere.

A job stops when its slot bit of ``job_kill_i`` is set or when a read beat or
a write response of the job returns SLVERR or DECERR. The data of a failing
or killed read beat is undefined, so neither the edge-list reader nor the
intake takes any of it into its pipeline, gearbox or park register. Each
flags the error as soon as the beat reaches its input. A raised request
stays up until it is accepted, and then:

* the table fetch and the intake drop the beats of their open reads,
* the sequencer clears the parity engine and the rate matcher and frees the
  banks that hold blocks of the job,
* the writer sends the beats of accepted requests, drops the rest and waits
  for the responses.

The result then carries the first error seen, or ABORTED.

Cycle budget
------------

The specification asks for one code block every 842 cycles or less at BG1,
Z = 384, rate 1/3 (E = 25,344), 100 cycles of memory latency and several
code blocks per job. ``make test`` runs ``ldpc_enc_perf`` for this: two jobs
of eight such blocks, fixed 100-cycle latency and an always-ready memory.
The figures below come from that test (seed 1, the same under both
simulators), which fails above 842 cycles.

.. list-table::
   :header-rows: 1

   * - Step per code block
     - Cycles
   * - Parity engine
     - 350
   * - Rate matcher
     - 409
   * - Sequencer, block load and hand-over
     - 3
   * - Total, start to start of rate matching
     - 762
   * - Intake, in parallel (read request to last row)
     - 502
   * - Edge list, once per job
     - 447

The intake is not on the critical path at this size. It issues the payload
read of a block only when the block's bank is free, so at small Z, where the
parity engine and the rate matcher take few cycles, a block can wait about one
memory latency for its payload. The specification sets no target there, and
we have not measured it against one.

Area
----

In ``make area-units`` of the whole top on ``f3235c2`` the encoder takes
6,608 um², 6.8 % of the standard cells, and its rotator synthesized alone
takes 776 um² (``make area``). The store and the beat buffer are its only
memories, six ``fakeregfile_128x64`` and six ``fakeregfile_32x46``
(57,984 bits). By count of the declared registers, the largest flop groups
are:

* the two job records with their per-job results (about 800 flops),
* the intake row register (384 flops), gearbox (128 flops), park register
  (128 flops) and the two CRC units, which keep the remainders of all three
  polynomials,
* the edge-row register of the table fetch (374 flops).

The intake's placement shifter (64 bits to any of 384 positions) is its
largest block of logic.

Verification
------------

``dv/ldpc_enc`` drives jobs into ``abj_ldpc_enc`` behind ``abj_dma`` and an
AXI memory model with random latency and ready, and with SLVERR or DECERR on
chosen beats, which carry random data. ``dv/ldpc_enc/enc_cases.py`` writes
the jobs, their memory image and a py3gpp codeword for each job. The testbench compares the written
codeword bytes with the C model (``abj_model_enc_job_dpi``) and fails when
the C model and py3gpp disagree. A store monitor compares every systematic
row, and every edge row written before the kill of its job, with the code
blocks and the table. A stopped edge-list reader can still write the row it
was filling, which no block of the stopped job reads.

.. list-table::
   :header-rows: 1

   * - Test
     - Jobs
   * - ``ldpc_enc_basic``
     - four jobs of both base graphs, rate 1/3 at Z = 384 among them
   * - ``ldpc_enc_sizes``
     - Z from 2 to 384 in both base graphs, random K', Ncb, RV, Qm and E
   * - ``ldpc_enc_rate_match``
     - every RV and Qm, limited Ncb with filler in the window, E across the
       wrap and not a multiple of 8, E0 to E1 changes and E = 0 blocks
   * - ``ldpc_enc_crc``
     - CRC16 and CRC24A, single and multiple blocks, and K' − 24 below L_TB
   * - ``ldpc_enc_multi``
     - jobs of two to five blocks back to back
   * - ``ldpc_enc_kill``
     - every second job of ``multi`` killed at a random time
   * - ``ldpc_enc_kill_sweep``
     - 700 jobs of eight small blocks (BG1 at Z = 2, BG2 at Z = 4), three in
       four killed, every fourth cycle up to 400 cycles after the start and
       then at random up to 3,000 cycles, so that a kill meets each state of
       the intake, the edge-list reader and the block sequencer
   * - ``ldpc_enc_axi_error``
     - SLVERR and DECERR on a payload read, a table read and a codeword write,
       each followed by a clean job
   * - ``ldpc_enc_axi_error_data``
     - SLVERR and DECERR on every beat of a whole edge-list read or payload
       read, each followed by a clean job
   * - ``ldpc_enc_behind``
     - short multi-block jobs at Z up to 64, each started while the job ahead
       still encodes, on an always-ready memory with 2 to 8 cycles of latency
   * - ``ldpc_enc_backpressure``
     - the jobs of ``multi`` with memory ready and valid at 20 to 30 percent
   * - ``ldpc_enc_perf``
     - the cycle budget above

Limits
------

* The edge list is read again for every job, also when the next job has the
  same base graph and set. This takes about 450 cycles at BG1 before the
  first block of a job.
* The two CRC units keep three remainders each, although each one uses one
  polynomial per job.
* At small Z the intake asks for a block's payload only once that block's
  systematic bank is free, so each block can wait about one memory latency.
  The specification gives no figure there, and it was not measured.
