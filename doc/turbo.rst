Turbo engine
============

``abj_turbo_core`` decodes one LTE code block per TURBO job. It contains the
job control (``abj_turbo_ctrl`` with its landing, copy and output units), the
turbo views of the shared macros (``abj_turbo_mem``), the QPP address
generator (``abj_turbo_qpp``), a gather network on the read side and a
scatter network on the write side (``abj_turbo_net``), the eight SISOs
(``abj_turbo_siso``) and a CRC unit (``abj_crc``). It owns no SRAM. Every
memory it uses is a pool, landing or Q FIFO macro of the LDPC engine, reached
through the override ports of ``abj_mem`` and ``abj_cn_array`` while
``abj_dispatch`` gives it the macros.

Memory map
----------

All positions are kept in the shared-row layout. With M = K/8, natural
position p is lane p div M of row p mod M, and one 64-bit word holds the
eight lanes of a row. Channel values take 6 bits per lane (48 bits of the
word), extrinsic values 8 bits per lane and hard decisions 1 bit per lane.

.. list-table:: Pool macros (128 words of 64 bits)
   :header-rows: 1

   * - Macros
     - Content
     - Row r at
   * - 0 to 5
     - Ls, systematic
     - macro r / 128, word r mod 128
   * - 6 to 11
     - Lp1, parity 1
     - as above
   * - 12 to 17
     - Lp2, parity 2
     - as above
   * - 18 to 23
     - interleaved Ls (row t, lane j holds Ls(π(jM + t)))
     - as above
   * - 24 to 29
     - Le1, written by decoder 1
     - as above
   * - 30 to 35
     - Le2, written by decoder 2
     - as above
   * - 36 to 43
     - hard decisions, buffer 0 (even iterations)
     - macro r mod 8, word r / 8
   * - 44 to 51
     - hard decisions, buffer 1 (odd iterations)
     - as above
   * - 52 to 62
     - next-iteration beta vectors of the SISOs (704 bits)
     - word decoder·24 + window
   * - 63
     - unused
     -

A hard-decision buffer spreads eight consecutive rows over eight macros, so
one access returns eight steps of every segment. The CRC and the output can
then walk the block in natural order at one byte per cycle.

.. list-table:: Landing macros (256 words of 64 bits)
   :header-rows: 1

   * - Stream
     - Segment j in macro
     - Words
   * - d(0)
     - j
     - 0 to 95
   * - d(1)
     - j + 4
     - 128 to 223 for j < 4, 0 to 95 for j ≥ 4
   * - d(2)
     - j for j < 4, j + 4 for j ≥ 4
     - 128 to 223

A landing word holds eight consecutive steps of one segment, 6 bits each.
Every stream has its eight segments in eight distinct macros. The 12 tail
bytes are kept in flops.

The SISO window buffer is the Q FIFO register file (32 words, the low 1152
bits of each entry). The register file returns X for a read of the word
written in the same cycle, while the SISO expects the old word, so
``abj_turbo_mem`` delays every write by one cycle and answers a read of the
delayed word from its hold register.

No two accesses of one cycle meet in one macro, which the assertions of
``abj_turbo_mem`` check. The accesses are:

* decoder 1 reads Ls, Lp1 and Le2 and writes Le1
* decoder 2 reads interleaved Ls, Lp2 and Le1 and writes Le2 and one hard
  buffer
* the CRC pass reads the other hard buffer

Job flow
--------

1. Landing. ``abj_turbo_ctrl_land`` takes the job at start and, once the
   landing buffer is empty, reads the 3(K + 4) input bytes with one request
   of client ``DmaTurboIn``. A gearbox cuts each beat at word and segment
   ends and writes up to one landing word (eight steps) per cycle, after
   sat6. This runs while the previous block decodes.
2. Copy. At decode start ``abj_turbo_ctrl_copy`` reads all eight segment
   words of one stream in one cycle into a stage and writes the eight rows
   they hold, one per cycle. The three streams run one cycle apart, so the
   copy of M rows takes M + 6 cycles. The landing buffer is free after it.
3. Interleaved pass. The interleaver is set up for decoder 2 and walks the
   SISO fetch order. Each step reads the Ls row π(t) mod M, gathers it
   through the read network and writes interleaved Ls row t. Decoder 2 then
   needs no network for its channel values.
4. Half-iterations. For each half the interleaver is restarted, which takes
   one cycle once it holds the block's constants, and the SISO array is
   started. The SISO is the schedule master. A fetch request is mapped to
   rows by ``abj_turbo_qpp`` in cycle 1, the memories are read in cycle 2,
   and La goes through the read network into a register in cycle 3. The
   inputs therefore arrive FetchLatency = 3 cycles after the request. Outputs take the
   write-side row from ``abj_turbo_qpp``, go through the scatter network
   and are written two cycles after the SISO presents them. La is forced to
   0 in the first half.
5. Output. The hard decisions of the final iteration are read segment by
   segment, packed into bytes and 32-byte beats for client ``DmaTurboOut``,
   one request of K/8 bytes. The CRC of the selected polynomial runs on the
   same bytes and sets TB_CRC_OK and CB_CRC_ALL.
6. Result. After the write response the job result carries ITERATIONS and
   MAX_ITERATIONS, CB_DONE = 1, the CRC flags, DECODE_CYCLES and
   HALF_ITERATION_MAX.

The output pass runs in an output stage of its own, so the next block is
copied, interleaved and starts decoder 1 while the previous one is written
out. The next block waits only before its first decoder-2 half, which writes
a hard buffer and may need the CRC unit, until the output stage is empty.
Results leave in start order, the output stage first. The job queue of the
control holds two jobs (decoding and landing) besides the one in the output
stage.

Iterations and CRC stop
-----------------------

Decoder 2 of iteration i writes hard buffer i mod 2. With STOP_CRC and
CRC_SEL 1 or 2, and i below MAXIT, a CRC pass over that buffer starts as
decoder 1 of iteration i + 1 starts. The pass reads eight rows per cycle and
ends about M + 15 cycles later, well inside the half-iteration. When decoder 1
ends, a passing CRC stops the block with ITERATIONS = i and the output is
taken from buffer i mod 2. Otherwise decoder 2 of iteration i + 1 runs and
writes the other buffer. The speculative decoder-1 half is the price of
keeping the CRC off the critical path. At MAXIT the output follows decoder 2
directly.

Half-iteration length
---------------------

The core counts each half-iteration from the first SISO fetch to the last
extrinsic write, both cycles included. The job result carries the longest
one in HALF_ITERATION_MAX (word 6) and the sum over the half-iterations run
in DECODE_CYCLES, as the specification's Completion entry defines them. The
specification's limit is K/8 + 80 cycles with no stall. The turbo core tests
check every half against it and print it, and the top-level tests check
HALF_ITERATION_MAX against it and the bank-conflict stalls (word 7) to be 0
(``doc/test_plan.rst``). No stall can occur, because the fetch path has no
back-pressure towards the SISO and the memory map gives every access its own
macro.

The test ``turbo_core_large`` (``make test TESTS=turbo_core_large``)
measured these cycle counts at K = 6144 (M = 768):

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Landing
     - 2530
   * - Copy
     - 774
   * - Interleaver setup, once per block
     - 37
   * - Interleaved pass
     - 772
   * - Each half-iteration (limit 848)
     - 813
   * - Gap between halves
     - 3
   * - Output up to the write response, overlapped with the copy and the
       interleaved pass of the next block
     - about 830

Kill and AXI errors
-------------------

A killed job issues no new request. A landing request already issued is
drained beat by beat. The SISO cannot be stopped, so a half-iteration that
has started runs to its end, and no further half starts. An output request
that was issued is fed with all of its beats, because the DMA consumes the
beats of killed bursts. The result carries ABORTED, which the job controller
replaces by its own stop status. An SLVERR or DECERR on an input beat stops
the job before decoding, and one on the output write sets the status (the
first error seen).

Engine hand-over
----------------

``abj_dispatch`` sits between the decoder start and result ports of
``abj_queue`` and the two engines. It routes a job by its opcode and owns
``turbo_sel``. The macros change owner only while the owning engine has no
open job (started and no result yet). Because only the owner ever holds jobs,
results return in start order without a reorder buffer.

The rule costs a gap when the job type changes. The new owner is set two
cycles after the last result of the old engine, and its first job then has
to land and be copied before it decodes, because the landing buffer could
not be filled while the old engine owned it. The old engine's last job also
runs without overlap. The gap is therefore about the landing time of the
first new job (3(K + 4)/8 cycles for a turbo block at full DMA rate, the
rate recovery of the first code block for LDPC) plus the unhidden tail of
the last old job. Software that alternates job types often should group
them.

Verification
------------

``dv/turbo_core`` connects ``abj_turbo_core`` to ``abj_dma``, an AXI memory
with random latency and ready stalls, ``abj_mem`` and a Q FIFO register
file. Every job is compared with the C reference model: output bytes,
ITERATIONS, the CRC flags and the other result fields. A monitor also
compares every SISO input (Ls, Lp, La) and output (Le, hard decision) with
the model's step values, half-iteration by half-iteration, which places a
mismatch in the control or in the SISO.

.. list-table::
   :header-rows: 1

   * - Test
     - Jobs
   * - ``turbo_core_sizes``
     - K = 40, 48, 104, 256, 512, 528, 1008, 1056 back to back, all
       CRC_SEL values, several EXT_SCALE values, two blocks with most
       channel bytes beyond the sat6 range
   * - ``turbo_core_large``
     - K = 6144, 4032, 2112, 6080 back to back
   * - ``turbo_core_random``
     - six random LTE sizes and random fields, two seeds
   * - ``turbo_core_crc_stop``
     - CRC24A and CRC24B stops, a block that never passes, K = 40
   * - ``turbo_core_maxit``
     - MAXIT 5 and 1 without stop, STOP_CRC with CRC_SEL 0
   * - ``turbo_core_kill``
     - kill during a decode, while waiting to land and during the output
       stage while the next block decodes, each followed by full jobs
   * - ``turbo_core_axi_error``
     - error on the input streams and on the output write, then a full job
   * - ``dispatch_random``
     - ``abj_dispatch`` with two behavioural engines, 400 jobs of random
       type and random timing, three seeds

Known limits
------------

* The copy and the interleaved pass run one after the other at decode start
  and take about 2M cycles in which no half-iteration runs. The interleaved
  pass could read the landing buffer instead of the Ls column and overlap
  the copy.
* With STOP_CRC the decoder-1 half after the passing iteration is run and
  discarded.
* The window-buffer write delay costs two 1152-bit registers (hold and
  bypass), and the copy stages another 1152 bits of flops.
