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

Row organization
----------------

This section plans a replacement of the column storage above. It is not
built, and the sections above still describe the RTL. ``make area-units`` on
commit ``e18de8e``, whose netlist is the one of the release (SHA-256 beginning
``a9eb5f32332e``), gives rate recovery 24,323 um² in 34,177 registers and the
HARQ combiner 10,053 um² in 12,722 registers, together 39.4 % of the standard
cells. 27,024 of the rate-recovery registers are the column slots, their saves
and the spares, because a chunk row can be written only once its whole column
is known.

In the row organization a landing row holds 128 consecutive positions of the
circular buffer instead of one chunk of a block column. A stream then meets
its positions in landing order and writes them a quarter row at a time, so it
holds one row instead of a column. The chunk interleave, the lane replication
and the filler values move into the landing copy of the decoder core, which
gathers each column into a column register and writes its C pool rows. The
HARQ combiner works on the same rows (``harq.rst``, Row organization).

Concrete cases worked through an earlier version of this plan by a reviewer
who had not taken part in it found ten faults. They are listed with their
fixes in ``design_review.rst`` (Loader row organization), and the text below
includes the fixes.

Landing layout
~~~~~~~~~~~~~~

Row r holds positions 128r to 128r + 127, with position 128r + i in lane i
(bits 6i to 6i + 5). A block uses rows 0 to ceil(Ncb/128) − 1. The largest
block, BG1 at Z = 384 with Ncb = N, takes 198 rows, and no BG2 block takes
more than 150, so every block fits the 256 rows. Z = 320 and 352 take at most
165 and 182 rows, so the rows from 256 up and the rotated slice map of four
chunks (``ldpc.rst``, Four chunks) are no longer needed.

A quarter row q holds elements 32q to 32q + 31, which are 192 bits and so
exactly the three macros 3q to 3q + 2. The landing port of the loader carries
one row address, enable and write enable per quarter, so the four quarters of
a cycle can belong to four different rows. Read data still returns one cycle
after the read. The copy and the combiner access whole rows, with the same
address on all four quarters.

Only the values at non-filler positions below Ncb are used. The copy writes
+31 at filler positions and 0 from Ncb up whatever the row holds there, and
the combiner writes 0 there to the soft buffer. Rate recovery therefore never
writes +31, and its final pass writes only what the streams left unwritten
below Ncb.

Streams
~~~~~~~

The input stage keeps its saturation and its counts, but a FIFO entry holds
the 32 saturated values of the beat (192 bits) with the count of each stream
and the Qm = 6 phase, 243 bits instead of 577. The de-interleave into the runs
of the streams moves behind the FIFO, into the write stage. Stream i starts at
the position of e_(i·E/Qm), which the setup finds as today, and takes 32/Qm
values of each beat (5 or 6 at Qm = 6).

Each slot holds a row register of 128 values, kept as four quarter buffers in
words of 32, 16, 8 or 4 values as today. Buffer q belongs to quarter position
q. It holds quarter q of the row the stream is in, or of another row until
that quarter is written. The other row is usually an earlier one, but after
the wrap at Ncb it is a later one (row 197 while the stream is in row 0 at
BG1, Z = 384). Each buffer keeps its row address and its state (free, open,
closed) beside it. A stream's position is kept as row and element, which are
the bits of the position, so the setup needs no divide by Z for the stream
starts.

A segment ends at the first filler position and at Ncb. The stream then jumps
to the first position after the filler (K − 2Z, or 0 when the filler runs up
to Ncb) or to 0. Both targets and the lengths of the segments after them are
constants of the block. In one cycle a stream can:

* write its take values at its element, through the take rotator of its slot,
  which may run from one quarter into the next or from element 127 of one row
  into element 0 of the next,
* write its carry values after a jump at the target element, through a second
  rotator (the target is 0 or (K − 2Z) mod 128, so the two placements differ),
  which may also run from one quarter into the next,
* close every quarter it leaves. Each buffer closes on its own at the port of
  its quarter position, so one cycle can close up to three buffers of a
  stream: the quarter the take runs out of, the quarter left at the jump and
  the quarter the carry runs out of.

The carry crosses a quarter boundary only after the jump over the filler,
whose target (K − 2Z) mod 32 is not 0 when Z is not a multiple of 8 at BG1
or of 4 at BG2. An example is BG1, Z = 36, K' = 746, Ncb = 800, E = 700,
Qm = 1, rv 1, whose beat 15 takes positions 660 to 673 (row 5, quarters 0
and 1), jumps to 720 and carries 720 to 737 (row 5, quarters 2 and 3). It
closes quarters 0, 1 and 2 of row 5 in one cycle. The carry after the jump to
0 never crosses, because it holds fewer than 32 values from element 0.

A buffer cannot be closed and entered in the same cycle. When the carry
needs a buffer that the stream closes in that cycle (a target in another row
at the same quarter position as the quarter being left), the carry is written
in the next cycle and the head beat is held for that cycle.

A jump whose target lies in the quarter being left does not close it when the
block has no repetition, because the two parts of the quarter then hold
different positions. With repetition every jump closes, because a lap can
bring the stream back to positions the buffer already holds.

A stream enters a quarter only when its buffer is free, that is, when the
buffer's previous quarter has been written. The buffer is cleared on entry
apart from the values written in that cycle, so every element that the stream
does not write reads 0. After the last beat the flush closes every open
quarter.

Quarter ports
~~~~~~~~~~~~~

Each quarter position has a port of its own that makes one landing access per
cycle. The write of a closed quarter depends on whether that quarter was
written before in the block, which a flag per quarter records (198 × 4 flags,
set when the port serves a write and cleared when a block starts):

* A first write writes the quarter as the buffer holds it, zeros included.
  At the earliest it takes the port in the cycle after the close decision,
  with the data taken from the buffer's registers, so the buffer can be
  entered again in the cycle in which the port serves it.
* A later write reads the quarter, adds the buffer element by element with
  6-bit saturation and writes the sum back. The read is captured in a register
  of the port (192 bits) and the write follows two cycles after the read, from
  the buffer.

.. list-table:: Users of a quarter port, in priority order
   :header-rows: 1

   * - User
     - Access
   * - Read-modify-write whose read was two cycles before
     - write of the sum
   * - Closed quarter of a stream near a segment end (see below), oldest
       first
     - first write, or the read of a read-modify-write
   * - Quarter closed in the previous cycle, the close of a jump first
     - first write, or the read of a read-modify-write
   * - Closed quarters that found the port taken, oldest first
     - first write, or the read of a read-modify-write
   * - Final pass
     - write of zeros

Whether a close is a first write or a read-modify-write is decided when the
port serves it, from the flag as it stands after every access the port has
served before, and not when the stream closes. Two closes of one quarter can
therefore follow each other at any distance, and the second always adds to
the first. Two cases need this:

* E = 2·(Ncb − F) with Qm = 2, rv 0 and F = 0 runs streams 0 and 1 over the
  same positions in step, so both close the same quarter in the same cycle.
  The port serves one of them as a first write and the other, a cycle later,
  as a read-modify-write.
* BG1, Z = 36, K' = 782, Ncb = 725, E = 720, Qm = 1, rv 0. Beat 22 holds 704
  to 709, 720 to 724 and 0 to 4. The jump over the filler closes quarter 2 of
  row 5, and the jump at Ncb closes it again one cycle later. The second close
  finds the flag set and adds 720 to 724 to what the first wrote, so 704 to
  709 keep their values.

Closes of one quarter position are served in the order they were made, with
one exception. A stream is near a segment end when its positions left in the
segment are at most three beats of its values (96/Qm). Its waiting closes go
ahead of all others at their ports, unless an older close of the same row
waits there. The flag is a register, set from the segment register one beat
ahead, so it adds no logic to the port's decision. Without it, the target
buffer of a jump can wait behind the closes of every other stream. In BG1,
Z = 384, K' = 7972, Ncb = N, E = 8192, Qm = 8, rv 0 every stream starts at
element 0 of a row, so all eight close quarter 0 in the same cycle. Stream 7
reaches the filler start (7204) in the next beat and jumps to 7680, quarter 0
of row 60, and would wait up to 7 cycles for buffer 0 in stream order. With
the flag its close is served first and the jump takes no extra cycle. Without
repetition at most two streams are near a segment end in one block, one at
the filler and one at Ncb, so a jump waits at most one cycle.

A read for a read-modify-write waits while a write of the same quarter is
still to come, so it always reads the latest value. A port has one
read-modify-write in flight at a time. A stream has at most one closed
quarter waiting per port, because its buffer is not entered again before it
is written. A buffer that closes as a read-modify-write is free once the sum
is written, because the sum is formed from it.

Rate recovery takes V = floor(E/Qm)·Qm values, which reach positions p_0 to
p_(V−1). After the last pass and the flush, once every port has served its
waiting closes and written its last sum, the final pass writes zeros into the
quarters below Ncb that hold a non-filler position and were not written. It
looks only at the rows of the positions that no value reached, from p_V, past
Ncb if needed, up to p_0, and takes one cycle per such row on all four ports
at one row address. The ports are idle then, so it never waits. The pass is
skipped only when V is at least Ncb − F, and it runs on the number of values
taken, never on E:

* With V = 0 (E = 0 is never given to rate recovery, but E below Qm is, for
  example E = 5 at Qm = 6) no value is taken, p_V is p_0 and the final pass
  writes zeros into every non-filler quarter below Ncb, one cycle per row.
  The landing rows then hold the soft values of a block that received nothing,
  whatever the block before left there.
* With BG1, Z = 384, K' = K, Ncb = 25220, E = 25220, Qm = 8 and rv 0, V is
  25216. Positions 25216 to 25219 (row 197, elements 0 to 3) receive no value,
  and no stream enters that quarter, because position 25215 is the last
  element of row 196. E = Ncb − F here, but the final pass still runs for
  row 197 and writes zeros into its quarter 0, which the copy reads for
  column 67.

Repetition
~~~~~~~~~~

Up to two laps (E at most 2·(Ncb − F)) the block still runs in one pass. A
position takes at most two values, and whichever arrives second finds the
quarter flagged and adds itself by read-modify-write, so the order does not
matter. E = Ncb with filler is such a block only while F is at most Ncb/2.
With a long filler and Ncb near K − 2Z it is not. BG1, Z = 384, K' = 3000
(F = 5448), Ncb = 7680 and E = 7680 has a lap of 2,232 positions, so E is 3.44
laps, and the block takes Qm passes (eight reads of 240 beats at Qm = 8). This
holds for the RTL of today as well, and the known issue of Qm reads past two
laps covers it.

Past two laps the organization keeps one read of the block per stream (Qm
passes). Pass p writes stream p alone, so its values of one position arrive in
increasing k, and each later write of a quarter adds to the sums of the
streams before it. Accumulating all streams in one pass would need the values
of each position in stream order, which a landing image per stream could give,
but Qm images of up to 198 rows do not fit the 256 rows. The known issue of
Qm reads past two laps therefore stays.

Throughput
~~~~~~~~~~

The target stays one input beat per cycle for every block without
repetition. A beat carries 32 positions and a quarter holds 32, so the ports
see about one close per beat together, whatever Z is. The argument for a block
without repetition:

* Every quarter closed during a pass is a first write. Two streams share a
  quarter only where one ends and the next begins, and the end closes in the
  flush. A stream comes back into a quarter it has left only after a wrap to
  position 0, which without repetition brings it to positions before its own
  start, so it ends in that quarter and closes it in the flush as well. A jump
  within a quarter does not close it.
* A stream enters buffer q again at the same quarter position of a later
  row, at least 96 positions on, which is 3·Qm beats. A first write takes the
  port in the cycle after the close, or waits behind at most Qm − 1 closes of
  the other streams at the same quarter position, so the buffer is free
  within Qm cycles.
* After a jump the carry enters the target quarter in the same cycle as the
  take closes the old one, unless the target buffer is closed in that cycle
  or still waits at its port. Both cases are counted below.

A block without repetition can still lose cycles at its two jumps, and each
loss is bounded:

* A beat that holds two segment ends of one stream (the filler start and Ncb
  within 32/Qm positions) takes two cycles, as today. This happens at most
  once per block.
* A carry whose buffer the stream closes in the same cycle is written one
  cycle later. This happens at most once per jump.
* A jump whose target buffer still waits at its port is served first at that
  port by the near-end rule, and waits at most one cycle, behind the close of
  the one other stream near a segment end.

The second and third case overlap when they meet at one jump, because the
held cycle is the one in which the port serves the close. We count at most
three lost cycles per block. The FIFO gets five entries, three more than its
registered ready needs, to take them up, so the input stays at one beat per
cycle while the DMA keeps up. ``rate_rec_rate`` is to be extended with the
three blocks of the examples above (BG1, Z = 384, K' = 7972, E = 8192,
Qm = 8; BG1, Z = 36, K' = 746, Ncb = 800, E = 700, Qm = 1, rv 1; BG1,
Z = 384, Ncb = 25220, E = 25220, Qm = 8) when the RTL is written.

With repetition, read-modify-writes take their port for two accesses each,
and a burst of them can hold a stream. No rate is planned for repeated
blocks, as today. A beat that holds more than two segment ends of one stream
is possible only with a lap shorter than 32/Qm positions (BG2, Z = 2,
K' = 5, Ncb = 16 has a lap of one position, so E = 3 at Qm = 1 gives three
values of position 0 in one beat). Such a block always repeats. The stream
handles one segment end per cycle, so the beat takes one cycle per end.

Below Z = 32 the block no longer has more landing writes than beats, so we
expect ``rate_rec_rate_small`` to reach one beat per cycle. That test decides
it under both simulators, and until it passes the known issue stays.

The setup loses its divides of the stream starts by Z, which took 9 cycles
per stream, and takes about 2 cycles per stream instead.

Abort
~~~~~

An abort is taken in every state but idle, as today. The setup clears its
divider. In the pass, the flush and the final pass the unit stops its read
requests, drops the beats of issued ones, drops every waiting close and the
read-modify-write in flight, and makes no landing access after the abort
cycle, so no write of the aborted block can land in the next one.
``cb_ready_o`` returns once the issued reads have drained, as today. Buffers,
flags and waiting closes are cleared when the next block starts, and its
first writes and final pass cover every quarter that block uses, so the rows
the aborted block left behind are never read.

Landing copy
~~~~~~~~~~~~

The copy in ``abj_mem`` builds each pool row from a column register instead
of a landing row. Column col (col ≥ 2) starts at position b = (col − 2)·Z, in
row b/128 at element b mod 128. Two column registers of 384 values alternate.
One is read out into the C pool rows of a column while the landing rows of the
next column are read into the other through a rotator by b mod 128, so that
element x of the column lands at register element x. A register is
overwritten from the end of the cycle in which it builds the last pool row of
its previous column, so the first landing read for it is made one cycle
before, and the pool rows of a column start in the cycle after its last
landing row arrives. A landing row that two columns share is read once for
each of them.

Landing quarters that no block has written since reset (filler only, or past
Ncb) hold unknown values in simulation. The copy replaces them through a
multiplexer and never adds them, so they do not reach the pool.

Pool row chunk k is built from the register as the row engine builds it today
(``abj_rr_row``). Lane l takes element l·C + k, and for C = 1 and Z below 128
lane i takes element i mod Z up to M. Lanes from M up are 0. From element t on
the column is replaced, by +31 when t is the first filler element of the
column and by 0 when t = Ncb − b. A column holds at most one of the two ends,
because the filler ends at the column boundary K − 2Z and Ncb is at least
K − 2Z. Columns 0 and 1, columns that start at or past Ncb and columns inside
the filler are written without a landing read. The code-block start of the
core therefore carries Ncb and K' − 2Z in place of the landed column count.

Degree-1 columns at four chunks are written into the record rows as today.
They do not stay in the landing buffer, which the copy releases at its end at
every size, so no row is rewritten in place.

.. list-table:: Copy cycles per code block at Ncb = N
   :header-rows: 1

   * - Block
     - Landing rows
     - Now
     - Row organization
     - With the shared row kept
   * - BG1, Z = 384 (C = 3)
     - 198
     - 206
     - 206
     - 206
   * - BG1, Z = 352 and 320 (C = 4)
     - 182 and 165
     - 290
     - 290
     - 290
   * - BG1, Z = 288 (C = 3)
     - 149
     - 206
     - 206
     - 206
   * - BG1, Z = 240 (C = 2)
     - 124
     - 138
     - 186
     - 138
   * - BG1, Z = 256, 192, 160 and 144 (C = 2)
     - 75 to 132
     - 138
     - 138
     - 138
   * - BG1, Z = 120 (C = 1)
     - 62
     - 70
     - 127
     - 70
   * - BG1, Z = 36 (C = 1)
     - 19
     - 70
     - 86
     - 70
   * - BG1, Z = 2, 4, 8, 16, 32, 64 and 128 (C = 1)
     - 2 to 66
     - 70
     - 70
     - 70
   * - BG2, Z = 384 (C = 3)
     - 150
     - 158
     - 158
     - 158
   * - BG2, Z = 240 and 120 (C = 2 and 1)
     - 94 and 47
     - 106 and 54
     - 142 and 97
     - 106 and 54

The figures are counts of the schedule above by
``scripts/landing_copy_cycles.py``, which lists every lifting size, and not
simulations. The copy adds no cycle at Z = 384, 352, 320 and 288, at every Z
that divides 128 or is a multiple of it, and at Z = 144, 160 and 192, where a
column needs no more landing reads than it has pool rows, shared rows
included. Other sizes read their shared rows twice and take up to 57 more
cycles per block (BG1, Z = 120). Keeping the shared row and rotating it again
for the next column removes these cycles (the last column of the table), for
768 more bits and a second rotator.

Bits and area
~~~~~~~~~~~~~

The first column counts the registers of the netlist above, grouped by the
instance names of the stages. The second gives the bits we plan.

.. list-table::
   :header-rows: 1

   * - Rate recovery stage
     - Registers now
     - Bits planned
   * - Column slots (eight of 384 values)
     - 18,432
     - 0
   * - Saves
     - 6,672
     - 0
   * - Spare columns
     - 1,920
     - 0
   * - Row registers (eight of 128 values)
     - 0
     - 6,144
   * - Input FIFO, head registers and lane layout
     - 2,192
     - 1,283
   * - Write stage (head runs or head beat, decisions)
     - 695
     - 390
   * - Pass loop
     - 1,798
     - 600
   * - Row engine (row register, written rows, queue)
     - 1,648
     - 0
   * - Buffer rows and states (32 buffers)
     - 0
     - 320
   * - Quarter ports (read capture, waiting closes, flags)
     - 0
     - 1,922
   * - Setup, divider and stream starts
     - 645
     - 560
   * - Block parameters, requests and main sequence
     - 175
     - 160
   * - Total
     - 34,177
     - 11,379

The input stage's 2,192 registers are four FIFO entries of 536 flops and 48
registers of head, pointers and lane layout. An entry is 577 bits in the RTL,
and synthesis removes 41 of them in each entry as constant, because a stream
count never exceeds the run lanes of its slot. The planned entry is 243 bits
(the 32 values of the beat, eight counts of 6 bits, the Qm = 6 phase and the
last flag), and the FIFO has five entries (Throughput above). The buffer rows
and states are a row address of 8 bits and a state of 2 bits for each of the
four buffers of the eight slots.

The area of a unit divided by its registers gives 0.712 um² per register for
rate recovery and 0.790 for the combiner, logic included (a register cell
alone is 0.294 um²). We take the planned bits at the same ratio. The copy
holds its two column registers (4,608 bits) and about 90 bits of control in
the decoder core, where ``abj_mem`` holds 57 registers today, and we take it
at the rate-recovery ratio because it has the same mix of registers, a rotator
and the row builder.

.. list-table:: Area estimate
   :header-rows: 1

   * - Unit
     - Now (``make area-units``)
     - Planned bits
     - Estimate
   * - Rate recovery
     - 24,323 um²
     - 11,379
     - 8,100 um²
   * - HARQ combiner (``harq.rst``)
     - 10,053 um²
     - 2,760
     - 2,180 um²
   * - Landing copy, added to LDPC memories glue
     - 0 um²
     - 4,700
     - 3,350 um²
   * - Total
     - 34,376 um²
     -
     - 13,630 um²

The estimate takes 20,750 um² off the 87,207 um² of standard cells (24 %).
It does not credit the slice rotation of four chunks, which ``abj_mem`` drops.
The ratio carries the logic of the units as built, so the estimate holds only
as far as the new units keep that mix of registers and logic, and
``make area-units`` on the new RTL decides.
The kept shared row would add about 700 um². No macro is added, so SRAM stays
at 988,544 bits.

Open points
~~~~~~~~~~~

* The copy needs two column registers, not one, to keep one pool row per
  cycle at Z = 384, because every pool row of a column needs all of its
  landing rows and the next column must be read in meanwhile.
* The landing port of ``abj_ldpc_core`` gets a row address per quarter, and
  its code-block start takes Ncb and K' − 2Z. Both change the core's ports.
* Whether to keep the shared row in the copy (no added copy cycles at any Z)
  or to read it twice (less area) is open.
* The combiner combines only after rate recovery has finished a block, but
  its read requests and its stored-row register start during rate recovery
  (the prefetch of ``harq.rst``). One set of registers could serve the row
  registers of both and save about 2,000 bits more, if the prefetch path kept
  its own. We have not planned it, because it ties the two units together.
* The idle landing rows from 198 up could hold gathered values, but every
  landing access of the loader is already planned on the quarter ports, so we
  have not used them.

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
