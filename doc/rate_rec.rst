Rate recovery
=============

``abj_rate_rec`` turns the channel LLR bytes of one LDPC code block into
landing-buffer rows, following the interface specification, section
"Rate recovery". It reads the block through the LLR client of the DMA,
de-interleaves it into Qm streams, gathers each stream's values column by
column, and writes every landing row whole. ``abj_crc`` is the 64-bit CRC
used by the code-block control and the output pass.

The unit is split by stage. ``abj_rate_rec`` holds the block parameters, the
read requests and the main sequence, and connects the stages below.

.. list-table::
   :header-rows: 1

   * - Module
     - Stage
   * - ``abj_rr_setup``, ``abj_rr_div``
     - Geometry, k0, read plan and stream starts of a block
   * - ``abj_rr_input``
     - Saturation, de-interleave, input FIFO and head registers
   * - ``abj_rr_pass``
     - Pass loop, with the decisions and segment registers of every stream
   * - ``abj_rr_write``
     - Write stage, stream slots (``abj_rr_slot``) and spare columns
   * - ``abj_rr_rows``, ``abj_rr_row``
     - Column queue, row assembly and read-modify-write
   * - ``abj_rr_pkg``
     - Slot sizes and beat run layout shared by the stages

Datapath
--------

Input byte t = i + j·Qm belongs to stream i at index j, and stream i fills
the circular buffer from its own start position onwards. All streams advance
together, one beat at a time, so we keep one column buffer per stream:

* The input stage saturates the bytes to 6 bits, de-interleaves them into
  the runs of the eight streams and counts each stream's values in the beat,
  all under a registered lane layout (Qm, and for Qm = 6 the phase of byte 0,
  which steps 0, 2, 4). A four-entry FIFO holds the result. Its ready is
  registered.
* The pass loop decides, per stream, how many values of the head beat go to
  the open column, whether the column closes and how many values start the
  next one. It starts from registers, which hold the counts of the head beat
  and, per stream, the head count that reaches the segment end (values
  already taken plus positions left). The column end is therefore a single
  compare. A write stage holds the decisions and the head runs for one
  cycle, and the slots act on them there. Closes see a slot or spare free one
  cycle after the row engine lets it go, and the save interlock reads the
  engine directly.
* The decisions do not reach the main sequence. The end of a pass is
  registered, and the loop takes no beat in the cycle after the last one,
  because the next pass of a repeated block can already be in the FIFO. The
  flush is over when no active stream has an open column, which needs no
  close decision of that cycle.
* Eight stream slots (``abj_rr_slot``) hold up to 384 elements each, as
  words of 32, 16, 8 or 4 elements depending on the slot. A run of values
  lands at consecutive elements through a small rotator and touches at most
  two words.
* A stream that reaches the end of its column segment (column end, first
  filler position or Ncb) closes the column. The values after the end start
  the next column in the same cycle. At the close the low words of the
  column move to the slot's save register, and the stream goes on writing
  the new column into the low words of its buffer. The high words stay in
  place until the row engine releases the column, and are cleared then.
  Several streams can close in the same cycle.
* A stream whose previous column is still queued closes into one of two
  spare columns instead (a spill), one stream per cycle. Such a column lies
  below the save size of its slot, because the save interlock below has held
  the stream there since the column began. A spare holds 160 elements and is
  overwritten whole at each spill.
* The row engine (``abj_rr_rows``) queues closed columns of the slots and the
  spares (ten entries) in the cycle of the close and takes them oldest first,
  through an age matrix. It reads a column from the second cycle on, when the
  write stage has finished it. The column is read straight from the slot (save
  below the save size, buffer above) or from the spare. It builds one landing
  row per cycle through ``abj_rr_row``: chunk selection for C above 1, lane
  replication up to M for Z of 64 and below, +31 at filler elements and 0
  above M. Rows follow each other without a gap, also across columns.
* A row that was already written in this block is read, added with 6-bit
  saturation and written back, which takes three cycles of the row port.
  This happens for the column shared by the end of one stream and the start
  of the next, and for repetition.
* After the last beat the open columns are flushed, and a final pass writes
  every row of columns 2 to 1 + ceil(Ncb/Z) that no stream touched: filler
  elements +31, everything else 0.

Two interlocks keep the saves safe. A stream closes a column into its slot
only when the row engine has released its previous one, and otherwise spills
or waits. While that column is still queued the stream writes nothing at or
above its save size. Either case holds the input for that cycle.

.. list-table::
   :header-rows: 1

   * - Slot
     - Run lanes
     - Save (elements)
   * - 0
     - 32
     - 160
   * - 1
     - 16
     - 144
   * - 2 to 5
     - 8
     - 136
   * - 6 and 7
     - 4
     - 132

Positions are tracked per stream as the start of the current column, the
element within it and the positions left in the segment. Jumps go to the first
position after the filler (block column 22 or 10) or to position 0 (column 2).
No position is divided at run time. Each stream keeps a segment register with
the distances from the segment's start, and from one column further, to the
first filler position and to Ncb. The segment after it takes compares and one
add. The register holds the next segment, or the one before it together with a
step flag, and an advance only sets the flag. The length of the segment after
the registered one is kept beside it, formed from distances two columns ahead,
so the loop reads the next length from registers. A stream can therefore close
columns in consecutive cycles, as it must at a short segment just before the
filler or Ncb, and no advance drives a wide register enable. The segments
after the two jumps are constants of the block, which settle in three cycles
after the setup has set the geometry.

The setup (``abj_rr_setup``) uses a serial restoring divider (``abj_rr_div``)
for E/Qm, k0, E/Qm modulo the non-filler length Ncb − F, and the column and
element of every stream start. The divider brings one dividend bit down per
cycle into a partial remainder that stays below the divisor, so its trial
subtraction is 17 bits wide.

Repetition
----------

When E exceeds Ncb − F some positions take more than one value. The
specification adds them in increasing k with saturation after every
addition, and stream i + 1 can reach a position before stream i in time.

* Up to two laps (E at most 2·(Ncb − F)) a position takes at most two values.
  Both are already saturated to ±31, so sat6(a + b) comes out the same in
  either order, and the block runs in one pass like any other. The second
  value reaches the row through the read-modify-write of the row engine.
  E = Ncb with filler is such a block.
* Past two laps we read the block once per stream (Qm requests of the same
  bytes, issued together) and accept only stream p in pass p, so that the
  values of each position arrive in increasing k. The read traffic of such a
  block grows by Qm. A single stream (Qm = 1) always needs one pass.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``cb_valid_i``, ``cb_ready_o``
     - in, out
     - Code-block parameters, taken while the unit is idle
   * - ``cb_bg2_i``, ``cb_z_i``, ``cb_chunks_i``, ``cb_lanes_i``, ``cb_active_i``
     - in
     - Base graph, Z, C, L and M of the lane layout
   * - ``cb_kprime_i``, ``cb_ncb_i``, ``cb_e_i``, ``cb_qm_i``, ``cb_rv_i``
     - in
     - K', Ncb (0 means N), E (below 2^24), Qm, rv
   * - ``cb_addr_i``, ``cb_job_i``
     - in
     - First LLR byte of the block and the job of its reads
   * - ``cb_done_o``
     - out
     - One-cycle pulse when every landing row of the block is written
   * - ``abort_i``
     - in
     - Stop the block. Requests already accepted are drained and their
       beats dropped, then ``cb_ready_o`` returns. An abort while the unit is
       idle is ignored, also in the cycle a block is taken
   * - ``llr_req_valid_o``, ``llr_req_ready_i``, ``llr_req_o``
     - out, in, out
     - LLR reads, ``dma_req_t``, floor(E/Qm)·Qm bytes each
   * - ``llr_valid_i``, ``llr_ready_o``, ``llr_i``
     - in, out, in
     - Realigned read beats, ``dma_rd_t``. The response and kill flags are
       not used here, because the job reports them
   * - ``lb_en_o``, ``lb_we_o``, ``lb_addr_o``, ``lb_wdata_o``
     - out
     - Landing row access, 9-bit row address, 128 × 6-bit row
   * - ``lb_rdata_i``
     - in
     - Read data, one cycle after a read

The unit owns the landing buffer from ``cb_valid_i`` to ``cb_done_o`` and
never waits on the row port. In reset ``cb_ready_o`` and ``llr_ready_o`` are
low and no request or row access is driven. Both readies rise in the second
cycle after reset ends. Row addresses reach 263 for Z = 320 and 352,
where the memory places rows 256 and up in landing macros that a four-chunk
row leaves unused.

Throughput
----------

The target is one input beat per cycle for every block without repetition
(E at most Ncb − F). The argument for it runs as follows:

* During the pass every landing row is a plain write. The only rows written
  twice are those of the columns shared by the end of stream i and the start
  of stream i + 1, and stream i closes its last column in the flush, after
  the last beat.
* A slot has at most one column queued or in service. A column closed in
  cycle t therefore has at most Qm − 1 slot columns ahead of it at C rows
  each, and its last chunk is read by cycle t + Qm·C + 1 (the extra cycle
  queues it in an idle engine).
* Until then the stream writes at most 160, 144, 136, 134 and 132 values for
  Qm = 1, 2, 4, 6 and 8 at C = 4, which sets the save sizes above.
* A full column takes Z·Qm/32 cycles to fill. A close sees the slot free one
  cycle after the release, so the column must take at least Qm·C + 2
  cycles, which holds for every Z of 64 and up (C = 1 up to Z = 128, 2 up to
  256, 3 at 288 and 384, 4 at 320 and 352), except for Qm = 1 at Z = 64 to
  88. There a stream can find its previous column still queued at a full
  column end, and the column, which lies below the save size, spills.
* The column that ends at the first filler position and the column that ends
  at Ncb are short, and a stream can reach such an end while its previous
  column is still queued. It spills the short column into a spare. Each of
  the two ends is crossed by at most one stream per block, so two spares
  cover a block, also when one stream crosses both in a row.
* A stream closes at most one column per cycle, so a beat that holds two
  segment ends of one stream takes two cycles. The FIFO has two entries more
  than its registered ready needs, and they take up these cycles.

Three cases are not covered by the argument:

* A spilled column adds C rows ahead of the columns closed after it, which
  the save sizes do not allow for, so the save interlock can hold the input
  for a few cycles.
* Below Z = 64 a full column can take fewer beats than the Qm·C + 2 cycles
  that the argument needs. Several streams can then end columns in one cycle
  while the previous columns of their slots are still queued. Only one of
  them spills in that cycle, and every other one holds the head beat for one
  more cycle.
* Below Z = 32 a beat holds more than one column per stream, and with one
  landing row per cycle such a block runs at about Z/32 beats per cycle once
  the FIFO is full. The beats then wait in the DMA read buffer, and the block
  time is set by its rows.

The setup takes 62 + 9·Qm cycles from ``cb_valid_i`` (6 fewer at rv = 0).
The requests leave after the k0 divide, about 35 cycles in, so most of the
setup overlaps the read latency. The final pass takes one cycle per column
without unwritten rows and one cycle per unwritten row otherwise.

The tests below run with a source that never idles and a read latency that
hides the setup. Beats per cycle are counted from the first beat to the last.

.. list-table::
   :header-rows: 1

   * - Block
     - Beats
     - Beats per cycle
   * - BG1, Z = 384, Qm = 8, rv 0, E = Ncb
     - 792
     - 1.000
   * - BG1, Z = 384, Qm = 2, rv 2, E = Ncb
     - 792
     - 1.000
   * - BG1, Z = 384, Qm = 6, rv 1, E = 25338
     - 792
     - 1.000
   * - BG2, Z = 208, Qm = 4, rv 0, E = Ncb
     - 325
     - 1.000
   * - BG1, Z = 128, Qm = 8, rv 0, E = Ncb
     - 264
     - 1.000
   * - BG1, Z = 64, Qm = 2, rv 3, E = Ncb
     - 132
     - 1.000
   * - BG1, Z = 384, Qm = 1, rv 2, E = Ncb
     - 792
     - 1.000
   * - BG1, Z = 320, Qm = 4, rv 1, E = 21120
     - 660
     - 1.000
   * - BG1, Z = 352, Qm = 8, rv 0, E = 22528 (all streams end columns together)
     - 704
     - 1.000
   * - BG2, Z = 352, Qm = 6, rv 3, E = 14784 (all streams end columns together)
     - 462
     - 1.000
   * - BG1, Z = 192, Qm = 1, rv 2, K' = 3854, Ncb = 3856, E = 2491 (filler
       start and Ncb within one beat)
     - 78
     - 1.000
   * - BG1, Z = 80, Qm = 2, rv 0, K' = 254, Ncb = 1800, E = 280 (a
       14-value segment before the filler)
     - 9
     - 1.000
   * - 100 random blocks, Z of 64 and up, any Qm, rv, K' and Ncb
     - 9 to 792
     - all at 1.000
   * - 100 random blocks, Z below 64
     - 2 to 92
     - 45 at 1.000, lowest 0.280 (Z = 4)

The first 13 rows come from ``rate_rec_rate`` and the last from
``rate_rec_rate_small``, both run by ``make test``, under the simulator with
seed 1. Verilator draws other random blocks from the same seed. There
every block of ``rate_rec_rate`` takes one beat per cycle, and 47 of the 100
blocks of ``rate_rec_rate_small`` fall below it (lowest 0.296), so that test
stays a known issue. The two blocks with short segments took 0.940 and 0.900
beats per cycle before the spares and the back-to-back segment register.
Repetition passes have not been measured for their input rate.

Under the simulator one slow block lies above Z = 32. It is case 74 of
``rate_rec_rate_small`` with seed 1 (BG1, Z = 36, K' = 188, Ncb = N, rv 0,
Qm = 4, E = 1728), which takes 54 beats in 55 cycles (0.982). We traced its
pass loop and row engine cycle by cycle. The save interlock never held a
stream in this block, and the lost cycle comes from the second case above:

* Once stream 0 has jumped over the filler, all four streams close their
  columns in the same cycle. A column of 36 values takes 4.5 beats of 8
  values, so the closes come 4 and 5 beats apart in turn.
* The row engine takes the four one-row columns of a close one per cycle,
  and the pass loop sees slot k free again 3 + k cycles after the close, so
  slot 3 is free only after 6 cycles.
* At a close 4 beats after the previous one, slots 2 and 3 are still
  queued. Stream 2 spills into a spare, and stream 3 writes 7 of its 8 values
  and spills in the next cycle, so the head beat is held for one cycle.

This happens three times, 257, 267 and 277 cycles after the block is taken.
The input FIFO holds one beat in steady state. It takes up the first two
held cycles and is full after the third, so ``llr_ready_o`` is low for one
cycle, which is the input cycle the block loses. Letting two streams spill
in one cycle should remove this stall, which we have not tried.

At the top level the decoder did not wait for the loader at Z = 2, 16 and 36
(``top_ldpc_loader_small_z``). Z = 4, the slowest block of the unit test, is
not run at the top level.

The LOADER_WAIT count of the code-block control (``doc/cb_ctrl.rst``) stays
at 0 after the first block, for two jobs of three or four back-to-back
blocks, two iterations and 100 cycles of read latency, in each of these blocks:

.. list-table::
   :header-rows: 1

   * - Block
     - LOADER_WAIT
     - Test
   * - BG1, Z = 384, Qm = 2, no filler, E = Ncb
     - 0
     - ``cb_ctrl_loader_bg1``
   * - BG2, Z = 384, Qm = 8, rv 2, no filler, E = Ncb
     - 0
     - ``cb_ctrl_loader_bg2``
   * - BG1, Z = 16, Qm = 2, E = Ncb
     - 0
     - ``cb_ctrl_loader_small_z``
   * - BG1, Z = 384, K' = 8000, E = Ncb − F (filler, no repetition)
     - 0
     - ``cb_ctrl_loader_filler``
   * - BG1, Z = 384, K' = 8000, Qm = 8, E = Ncb (repetition of F values)
     - 0
     - ``cb_ctrl_loader_repeat``

These run under ``make test``. While repetition up to two laps still took Qm
passes, the last case waited 26,879 cycles in all, because each block was
read eight times. A block that repeats past two laps still takes Qm passes,
and there the decoder can wait. We have not measured that case.

Area and timing
---------------

The unit is timed inside the full top by ``make synth`` at the ASAP7 slow
corner with the project constraints (``syn/abj.sdc``, 2.5 ns). The make
target lists only endpoints with negative slack before repair, so the unit's
smallest positive slack is not reported.

Two register stages keep the unit's deep paths apart. The setup registers
the k0 numerator before its divide starts, and the main sequence reads the
end of a pass and of the flush from registers (see Datapath). Neither adds a
cycle per beat.

The ``make synth`` run of ``doc/physical.rst`` (Clock sign-off) gives the
endpoints of this build with negative slack before repair, with the commit
of the run. Earlier runs of the same target gave other pictures:

* On ``a3df16b`` (``JOBS=4``), 48 of the top's 55 such endpoints were in this
  unit. Forty-six were bits of ``main_q`` in slot 1 of the write stage,
  reached from ``write_count_q`` (worst −87.2 ps), and two were bits of
  ``head_q`` in the input stage, reached from ``need_q`` of the pass logic
  (−40.8 ps). The layout estimate of the top was +30.2 ps.
* On ``b51cebc`` (``JOBS=4``), before the abort change, 30 endpoints were in
  this unit, 29 of them at ``head_q`` (worst −98.6 ps).
* With the RTL of ``5b86682``, which added the two stages, no endpoint of
  ``u_ldpc.u_ctrl.u_land.u_rate_rec`` had negative slack before repair, and
  the top had 79 such endpoints in other units (worst −76.4 ps, in the LDPC
  scheduler) and +52.6 ps by the layout estimate. The run just before that
  commit had no endpoint with negative slack in the whole top (worst
  +41.0 ps).
* Versions of the unit older than ``df9cdc3`` failed in the pass loop, the
  input FIFO and the divider (742 endpoints, worst −271.6 ps).

The failing endpoints move between runs whenever any unit changes, so each
result holds for the design it was measured on, not as a margin.

The column buffers, saves and spares hold 27,024 bits (8 × 384 + 1,112 + 2
× 160 elements of 6 bits). The input FIFO holds four entries of 577 bits,
and the write stage one more run of 528 bits. The full top had 127,582 um²
of cells on ``a3df16b``, 127,250 um² with the RTL of ``5b86682`` and
127,293 um² just before it. ``doc/physical.rst`` gives the area of this
build.

CRC
---

``abj_crc`` computes CRC24A, CRC24B or CRC16 of 38.212 section 5.1 over a
message fed 64 bits per cycle, first bit in bit 63. The remainder register
starts at 0 and there is no final inversion, so a message with its CRC
attached leaves 0.

.. list-table::
   :header-rows: 1

   * - Port
     - Description
   * - ``valid_i``, ``first_i``, ``last_i``
     - One word per valid cycle. ``first_i`` clears the remainder
   * - ``sel_i``
     - 0 CRC24A, 1 CRC24B, 2 CRC16, sampled with ``first_i``
   * - ``data_i``, ``bits_i``
     - Message word and, with ``last_i``, its bit count (1 to 64)
   * - ``valid_o``, ``crc_o``, ``zero_o``
     - Remainder of a message 7 cycles after its last word, p_0 in the top
       bit (bit 15 for CRC16)

A last word leaves through six halving steps (32, 16, 8, 4, 2 and 1 bits),
one register each, so the next message can start in the cycle after
``last_i``.

Verification
------------

``rate_rec_all`` feeds random blocks and compares every landing row up to
column 1 + ceil(Ncb/Z) with the reference model's rate recovery and landing
image, over DPI. Rows past that column must stay untouched. The blocks include
both base graphs, lifting sizes drawn from all 51, Qm 1 to 8, rv 0 to 3,
limited Ncb, short E with filler in the window and repetition with saturating
sums. An abort and a reset in mid-block are included, each followed by a block
offered in the first cycle after it, and so is an abort while the read
request waits for ready, after which that request must still be taken once.
A block with Ncb = K − 2Z and K' below 3Z has a lap of 42 positions, and its
k0 lies in a filler that runs up to Ncb. The directed cases come first, then
100 random ones per seed. ``rate_rec_rate`` and ``rate_rec_rate_small``
compare every block in the same way and also measure the input rate.

``rate_rec_abort_sweep`` aborts a block (BG1, Z = 384, Qm = 8, rv 3) 1 to
160 cycles after it is taken, which spans its whole setup, and offers a
checked block in the first cycle after each abort. Its last block is taken
with ``abort_i`` high in the same cycle and must land whole, because an idle
unit ignores an abort.

An abort clears the divider of the setup, and the setup takes an abort only
while the unit is busy, as the main sequence does. Before these two changes
``rate_rec_abort_sweep`` failed under both simulators:

* An abort sent the setup back to idle but left its divider running. In 26
  of the 160 aborts the next block started its first divide while the
  aborted one still ran. When the aborted divide ended in the first cycle of
  the next setup, that block took the aborted block's E/Qm as its own, read
  too few bytes and landed wrong rows (the aborts 23 and 31 cycles in).
* An abort in the cycle a block was taken sent the setup back to idle, while
  the main sequence ignored it and waited for the setup. The block never
  ended and the cycle watchdog stopped the run.

At the top level the code-block control raises the abort only while a block
is committed and offers the next block after the E table of the next code
block has been read. Whether that could fall inside the divide window was not
analysed.

The model's arrays stay in a small C file beside the testbench
(``dv/rate_rec/rate_rec_dpi.c``), and the testbench passes one value per
call. Fixed-size arrays in the DPI imports had made Verilator copy them
element by element in generated code. Together with a single call site for
the block task, this brought the Verilator build of the testbench from
137 s to under a minute on eight cores.

``crc_all`` sends 400 messages of 1 to 8,600 bits over all three polynomials,
with gaps and back to back, and checks each remainder against a bitwise
reference in the testbench. Every fourth message carries its own CRC and must
leave 0.

Coverage
~~~~~~~~

We took line and branch coverage of the rate-recovery files
(``rtl/abj_rate_rec.f`` without the packages) from the Verilator runs of
``rate_rec_all`` (seeds 1 and 2), ``rate_rec_rate`` and
``rate_rec_rate_small`` (seed 1). Each run is the Verilator target of
``make test`` (``build/test/verilator/NAME/SEED.result``), and
``scripts/coverage.py`` merged them with the rules of
``dv/coverage_exclusions.list``.
``rate_rec_rate_small`` stops at its failing rate check and then writes no
data, so we ran its model once more with the error limit raised. It reaches no
line or branch that the other three miss.

With the three unreachable arms excluded, 724 of 734 lines (98.6 %) and 269
of 282 branches (95.4 %) are reached. The same runs reached 721 of 731 lines
and 271 of 284 branches before the abort fix, which changed the divider's
count only, with the same misses. ``rate_rec_abort_sweep`` reaches nothing
more. Every line and branch left over is an
arm that returns from a function. Line coverage leaves such an arm at 0 even
where it is taken (``doc/verification.rst``, Coverage), so the testbench
holds a cover point for each, and ``rate_rec_all`` hits every one with
seed 1. These arms stay in the missed list of ``make coverage``.

.. list-table::
   :header-rows: 1

   * - Line or branch (before the new tests)
     - Reachable
     - Test that hits it, or reason
   * - ``abj_rate_rec.sv`` 349, branch: abort while the read request waits
       for ready
     - yes
     - ``rate_rec_all``, directed abort on offer (``c_abort_on_offer``)
   * - ``abj_rate_rec.sv`` 398, line: default arm of the main sequence
     - no, excluded
     - The state register holds only the eight named states, which reset and
       every assignment set.
   * - ``abj_rr_setup.sv`` 133, branch: k0 in a filler that runs up to Ncb
     - yes
     - ``rate_rec_all``, directed block with Ncb = K − 2Z and K' below 3Z
   * - ``abj_rr_setup.sv`` 234, line: default arm of the setup sequence
     - no, excluded
     - The state register holds only the six named states, which reset and
       every assignment set.
   * - ``abj_rr_input.sv`` 67, line: default arm of ``lane_of``
     - no, excluded
     - ``lane_of`` is called only with the Qm of a lane layout from
       ``mode_qm``, which is 1, 2, 4, 6 or 8.
   * - ``abj_rr_input.sv`` 73 to 76, 81 and 82, branches: arms of
       ``mode_qm`` and ``mode_phase``
     - yes, returning arms
     - Each arm is taken for its own constant mode index of the loops at every
       evaluation, so no test is needed.
   * - ``abj_rr_pass.sv`` 148 to 151, lines: arms of ``need_step``
     - yes, returning arms
     - ``rate_rec_all`` (``c_need_kept``, ``c_need_done``, ``c_need_next``,
       ``c_need_next_done``)
   * - ``abj_rr_pass.sv`` 295 and 296, lines: the segment after the one from
       position 0 when that one ends at the filler and the filler runs up to
       Ncb
     - yes
     - ``rate_rec_all``, directed block with Ncb = K − 2Z and K' below 3Z
   * - ``abj_rr_pass.sv`` 302, branch, and 305 and 306, branch and line: arms
       of ``length_after_next``
     - yes, returning arms
     - ``rate_rec_all`` (``c_after_next_short``, ``c_after_next_full``)
   * - ``abj_rr_pass.sv`` 312 and 313, branch and line: arm of
       ``length_after``
     - yes, returning arm
     - ``rate_rec_all`` (``c_after_full``)
   * - ``abj_rr_rows.sv`` 57 and 58, branches: saturation of ``sat_add``
     - yes, returning arms
     - ``rate_rec_all`` (``c_sum_high``, ``c_sum_low``)
   * - ``abj_rr_rows.sv`` 64 and 65, branches: arms of ``filler_start``
     - yes, returning arms
     - ``rate_rec_all`` (``c_load_in_filler``, ``c_load_filler_inside``)
   * - ``abj_rr_rows.sv`` 73 to 76, lines: arms of ``row_base``
     - yes, returning arms
     - ``rate_rec_all`` (``c_load_chunks1`` to ``c_load_chunks4``)
