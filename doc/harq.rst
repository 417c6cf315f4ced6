HARQ combiner
=============

``abj_harq`` combines the soft values of one LDPC code block with the HARQ
read buffer and writes the result to the HARQ write buffer, following the
interface specification, section "HARQ". It sits in the loader behind rate
recovery. Rate recovery writes its landing rows as it does without HARQ. Once
it reports the block done, the combiner reads the rows back one block column
at a time, adds the stored values, writes the rows again and sends the column
to the write buffer. The landing buffer is committed after the combiner's
pass.

We combine after rate recovery rather than inside its row engine because a
landing row is final only when rate recovery is done with the block. The row
engine writes some rows twice (the column shared by two streams, and every row
under repetition), and sat6(old + new) must be applied once to the final sum.

Datapath
--------

A block column is Z consecutive positions of the circular buffer, so it is
C landing rows and 6Z consecutive bits of each soft buffer. The DMA sees
request groups instead of columns:

* A read group is the largest number G of consecutive columns with G·Z at
  most 640. Its read takes at most 481 bytes, 16 bus beats, which fits the
  prefetch reservation below. G is 1 at Z = 352 and 384, 2 from Z = 224 to
  320, and reaches 320 at Z = 2.
* A write group is the same as a read group up to Z = 320, one burst of at
  most 16 bus beats. At Z = 352 and 384 a single column would be a burst of
  9 or 10 beats, and such bursts keep the 8 open write bursts of the DMA
  waiting on the write latency for most of their time. A write group there
  is three columns, two bursts.

Each group is one request. A read group whose positions below Ncb are all
filler is not read, because its stored values are 0. Filler ends on a column
boundary, so at the least K' most of the filler columns are passed over this
way. A read request other than the last of a block holds 264 to 481 bytes.
A write request other than the last of a block holds 336 to 480 bytes up to
Z = 320, 792 bytes at Z = 352 and 864 bytes at Z = 384. The block setup finds
G bit by bit, from 256 down, in 9 cycles.

Every column goes through three stages, each with column registers of its
own, so that the stages work on different columns at once:

* Gather (``abj_harq_gather``) collects the column's read beats. The read of a
  read group starts at the byte holding its first element, and the DMA
  realigns it to that byte. The gather keeps one beat of the group's stream
  and a byte pointer into it. Each column beat is cut from that beat and the
  next one at the port, so the column arrives realigned to its own first byte
  and only a shift of 0, 2, 4 or 6 bits remains. Two neighbouring columns
  share the byte that holds the tail of the earlier one, so the pointer steps
  to the next column's first byte and not past the column's last. The group's
  last column ends the stream, and its beats of the next group are never taken
  early. A column of a group that is not read takes no beats. Filler
  elements and elements at or past Ncb are set to 0. A collected
  column waits in the beat register with a copy of its record until the
  combine stage takes it. The next column's record waits in a register of its
  own and becomes current in the cycle of the last beat, so a column of two
  beats or more costs its beats, and a column of one beat, or of none with
  HARQ = 1, costs two cycles. The next column's beats are taken while the
  waiting column is sure to move in the same cycle, which the free output
  register shows, so the read port never waits on the combine stage's ready
  and does not reach the walker.
* Combine (``abj_harq_comb``) forms the row of stored values for each chunk
  with rate recovery's own lane mapping (``abj_rr_row``), adds it lane by lane
  to the landing row with 6-bit saturation, writes the row back and spreads it
  into a column of combined values. Reads and writes alternate on the single
  row port, two chunks apart, which takes 2C cycles per column. The gather's
  column is released when its last chunk is issued. Each row in flight keeps
  its landing row and chunk, and the record of a column whose last chunk is
  issued waits in a queue of two until that chunk retires. Retired chunks are
  spread into a staged column. The staged column and its record move whole
  into the column register of combined values once the pack has let go of
  the previous column, at the earliest in the cycle that takes its last beat,
  so the pack streams one column while the next one is combined. On the
  port, the rest of a column is issued ahead of a write-back and a
  write-back ahead of the next column's first chunk.
* Pack (``abj_harq_pack``) turns the column into a bit string. A column covers
  whole bytes only, because a strobe cannot split a byte, and the bits of its
  last, partial byte are carried into the next column's string. The string is
  taken one beat per cycle, shifted up by the bytes already in the open beat
  of the write group and merged with them, into a store of 20 beats. The
  store is two banks of 10 beats by the low bit of the slot, because
  synthesis would take a single array of 5,140 bits for a memory. The last
  column of the block writes its final byte with zeros above 6·Ncb.

A write group commits when its last column reaches the pack. Its request goes
out then, with the address of its first column and the sum of its columns'
bytes as length, and its beats leave as the DMA takes them. Beats of a group
that has not committed stay in the store. The combine stage holds the last
column and its record until the last beat is taken, and an abort clears
neither, so a committed group is always sent whole. Every column of a write
group but the last fits in the store, at most 18 beats (two columns at
Z = 384). A group can therefore wait for its last column without stopping
the DMA, and a full store always holds beats of a committed group.

Two walkers (``abj_harq_walk``) step through the block, one a group at a time
for the read requests and one a column at a time for the gather stage. Each
keeps the remaining positions, the bit address and the filler bounds relative
to its own start, so a step is a few subtractions and no position is divided.
The column walker also marks the last column of each read group and of each
write group, the columns of read groups of filler only, and the byte of each
column relative to its read group. The
block setup computes Ncb, the filler range and the buffer offset r·S with a
shift-and-add over the bits of r, in 11 or 12 cycles.

.. list-table:: Modes
   :header-rows: 1

   * - HARQ
     - E_r
     - Read buffer
     - Landing rows
     - Write buffer
   * - 2
     - above 0
     - read
     - read, sat6(row + stored), written back
     - combined values
   * - 1
     - above 0
     - not read
     - read only
     - rate recovery's values
   * - 2
     - 0
     - read
     - written with the stored values, +31 at filler
     - stored values (saturated to ±31)
   * - 1
     - 0
     - not read
     - written with 0, +31 at filler
     - zeros

Filler positions are +31 in the rows and 0 in the write buffer in every mode.
A stored value of −32 becomes −31, as sat6 requires.

Ordering and write responses
----------------------------

Read requests wait while any job other than the block's own has a HARQ write
without its response. The loader takes jobs in start order and a slot is
reused only after its completion, so these writes are exactly the earlier
jobs' writes. Reads of the same job do not wait, because the blocks of a job
use disjoint parts of both buffers.

Write responses return in request order. A tag FIFO keeps the slot of every
open request and marks the last request of a block. Per slot we keep the count
of open requests and the count of blocks whose requests all returned OKAY
without a kill. A block that was cut short never sends its last request and
is never counted, so HARQ_INCOMPLETE of a job with HARQ on is
``blocks_ok[slot] != NUM_CB`` once ``wr_open[slot]`` is low.

A read reserves its bus beats when it is requested. Every beat taken from
the DMA returns one, and the last beat of the read returns the rest, which is
the extra bus beat of a read that does not start on a beat. The reservation
thus counts the beats in flight and waiting in the DMA read buffer, as the
DMA's own does. While rate recovery runs, the reads keep within 16 bus beats.
The DMA gives one client at most 112 of its 128 beats, so the LLR reads keep
their full share. After rate recovery the reads keep within 112 beats. A
read group reserves at most 16 bus beats, and up to 16 reads are open.

An abort stops new requests. Read beats of issued requests are taken and
dropped. A committed group is sent whole, including a request that is on
offer, because the DMA consumes the beats of every request it accepted. The
beats of a group that has not committed are dropped once the committed beats
are out. ``cb_ready_o`` returns when nothing is left open apart from write
responses.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``cb_valid_i``, ``cb_ready_o``, ``cb_i``
     - in, out, in
     - Code block (``abj_harq_pkg::harq_cb_t``), taken while the unit is idle.
       Ready does not depend on valid
   * - ``land_done_i``
     - in
     - Rate recovery has written every landing row of the block (its
       ``cb_done_o``). Not needed when ``cb_i.e_zero`` is 1. A pulse that
       arrives while no block waits for one is kept for the next block
   * - ``cb_done_o``
     - out
     - One-cycle pulse once every row is combined and every write request and
       beat is sent
   * - ``abort_i``
     - in
     - Stop the block, drain, then return to idle without ``cb_done_o``
   * - ``job_clear_i``, ``job_clear_id_i``
     - in
     - A job starts in this slot. Clears the slot's block count
   * - ``wr_open_o``
     - out
     - Per slot, HARQ writes await their response
   * - ``blocks_ok_o``
     - out
     - Per slot, 8-bit count of blocks whose writes all returned OKAY
   * - ``rd_err_valid_o``, ``rd_err_resp_o``
     - out
     - SLVERR or DECERR on a read beat of the current block
   * - ``wr_err_valid_o``, ``wr_err_job_o``, ``wr_err_resp_o``
     - out
     - SLVERR or DECERR on a write response, with its slot
   * - ``rd_req_*``, ``rd_*``
     - DMA
     - Read client ``DmaHarqRd``, one request per group. Ready does not
       depend on valid
   * - ``wr_req_*``, ``wr_*``, ``wr_rsp_*``
     - DMA
     - Write client ``DmaHarqWr``, one request per group
   * - ``lb_en_o``, ``lb_we_o``, ``lb_addr_o``, ``lb_wdata_o``, ``lb_rdata_i``
     - out, in
     - Landing row port, the same as rate recovery's

The DMA request and response structs are type parameters. ``PrefetchBeats``
(16) and ``ReadBeats`` (112) set the read reservations, ``OpenReads`` (16) the
reads open at once and ``OpenWrites`` (16) the depth of the tag FIFO.

In ``abj_cb_ctrl`` the loader hands a block to the combiner and to rate
recovery in the same cycle, and ``land_done_i`` is the rate-recovery pulse of
a block with HARQ on. The landing row port is shared by address, as
``cb_ctrl.rst`` describes, so at four chunks the combiner reads and writes the
landing rows of every column like at any other size.

Assertions
----------

Besides the handshake checks, the unit carries checks that keep their own
count at the ports instead of restating the control logic:

* ``order_a`` numbers the write requests and responses and checks that, at a
  read request, every write of another job has its response.
* ``beat_within_read_a`` checks that no read gives more beats than the bus
  beats it reserved.
* ``rows_final_a`` counts ``land_done_i`` pulses against the blocks that read
  landing rows, and fails on a landing read of a block whose pulse is missing.
* ``write_after_read_a`` and ``read_once_a`` (``abj_harq_comb``) follow every
  landing row from its read to its write-back. ``records_bounded_a`` and
  ``record_held_a`` check that a column's record waits in the queue from its
  last issue to its last retirement.
* ``ready_old_a`` and ``beats_before_move_a`` (``abj_harq_gather``) count the
  columns in and out and the beats of each column read. ``buffer_kept_a``
  checks that no beat is written over a collected column that does not move
  in the same cycle.
* ``column_start_a``, ``group_end_a`` and ``group_inside_a``
  (``abj_harq_gather``) count the bytes of a group's stream and check that
  each column starts at its byte within the group and that the group's last
  column, and no other, ends the read.
* ``group_fits_a``, ``store_drains_a`` and ``sendable_held_a``
  (``abj_harq_pack``) bound the write group, check that a full store holds
  beats of a committed group and that only held beats are offered.
* ``address_a`` (``abj_harq_walk``) compares the split column address with the
  full 48-bit sum.

Throughput
----------

The decoder never waits for the loader when, in steady state, rate recovery,
the combining pass and the hand-over to the next block take no longer than
the decoder period. The decoder period runs from one decode start to the
next and holds the two iterations, the output pass and the landing copy of
the next block. The hand-over runs from the loader's record to the start of
the next block's rate recovery. That rate recovery can start only once the
decoder side has copied the recorded block out of the landing buffer, so the
hand-over is the longer of the next block's E read and that landing copy.
With 100 cycles of latency it takes these cycles:

.. list-table:: Hand-over (cycles)
   :header-rows: 1

   * - Chunks C
     - BG1
     - BG2
   * - 1
     - 112
     - 112
   * - 2
     - 143
     - 112
   * - 3
     - 211
     - 163
   * - 4
     - 295
     - 231

Each value is the decoder period less rate recovery, the pass and the margin
in the loader sweeps at K' = K named below, the largest over their lifting
sizes.

The tables below give, per block, the decoder period and rate recovery from
the HARQ loader sweeps of ``dv/cb_ctrl``. Every job there has three blocks,
E = Ncb = N, two iterations without early stop, TB_CRC16 and 100 cycles of
read and write latency. The period is that of the HARQ = 1 job, and rate
recovery that of the HARQ = 2 job, which includes the combiner's reads made
while it runs. The budget is the period less rate recovery and the
hand-over. The pass runs from the final rows to ``cb_done_o`` in
``harq_rate_small`` and ``harq_rate_bg2``
(``make test TESTS=<test> SIMS=verilator SEED=1``), which replace rate
recovery by a wait of its time and fail when a pass exceeds the budget. It
is the longer of two runs of the block, one with both buffers aligned to a
bus beat and one with both off a beat boundary. The margin is measured in
the loader by the sweep: the cycles from the record reaching the decoder
side to that side being free for it, the least over the blocks after the
first.

The blocks with filler take the least K' in whole bytes (2Z + 8) at Z = 256
and 384, and K' = 1,192 and 1,920 at Z = 384. All keep E = N within two laps
of the circular buffer. Filler shortens the decoder period, because the
output pass has fewer bits, and lengthens rate recovery by 17 to 27 cycles
where both are measured. The loader figures come from
``cb_ctrl_sweep_filler_fault``, and those of the rows with RV 2 at K' = 776
and 520 and of Z = 256 at Qm = 2 from ``cb_ctrl_sweep_filler_bg2_large``.

.. list-table:: Loader budget of BG2 with filler (cycles, HARQ = 2 unless given)
   :header-rows: 1

   * - Z, K', RV, Qm
     - Decoder period
     - Rate recovery
     - Hand-over
     - Budget
     - Pass
     - Margin
   * - 384, 776, 0, 1
     - 1,709
     - 849
     - 163
     - 697
     - 586
     - 112
   * - 384, 776, 0, 2
     - 1,709
     - 844
     - 163
     - 702
     - 586
     - 117
   * - 384, 776, 0, 4
     - 1,709
     - 854
     - 163
     - 692
     - 586
     - 107
   * - 384, 776, 0, 6
     - 1,709
     - 872
     - 163
     - 674
     - 586
     - 89
   * - 384, 776, 0, 8
     - 1,709
     - 890
     - 163
     - 656
     - 586
     - 71
   * - 384, 776, 2, 8
     - 1,709
     - 888
     - 163
     - 658
     - 586
     - 73
   * - 384, 776, 0, 8, HARQ = 1
     - 1,709
     - 890
     - 163
     - 656
     - 556
     - 97
   * - 384, 1,192, 0, 8
     - 1,717
     - 897
     - 163
     - 657
     - 586
     - 72
   * - 384, 1,192, 2, 8
     - 1,717
     - 895
     - 163
     - 659
     - 586
     - 74
   * - 384, 1,920, 0, 8
     - 1,730
     - 887
     - 163
     - 680
     - 596
     - 87
   * - 256, 520, 0, 2
     - 1,271
     - 627
     - 112
     - 532
     - 444
     - 105
   * - 256, 520, 0, 8
     - 1,271
     - 662
     - 112
     - 497
     - 444
     - 70
   * - 256, 520, 2, 8
     - 1,271
     - 662
     - 112
     - 497
     - 444
     - 70
   * - 256, 520, 0, 8, HARQ = 1
     - 1,271
     - 662
     - 112
     - 497
     - 407
     - 116

The blocks at K' = K come from ``cb_ctrl_sweep_bg1_qm2``,
``cb_ctrl_sweep_bg1_qm8``, ``cb_ctrl_sweep_bg2_qm2`` and
``cb_ctrl_sweep_bg2_qm8``.

.. list-table:: Loader budget at K' = K (cycles, HARQ = 2 unless given)
   :header-rows: 1

   * - Block
     - Decoder period
     - Rate recovery
     - Hand-over
     - Budget
     - Pass
     - Margin
   * - BG1, Z = 16, Qm = 2, HARQ = 1
     - 1,166
     - 276
     - 112
     - 778
     - 145
     - 633
   * - BG2, Z = 16, Qm = 2
     - 871
     - 244
     - 112
     - 515
     - 140
     - 376
   * - BG1, Z = 64, Qm = 2
     - 1,166
     - 343
     - 112
     - 711
     - 262
     - 451
   * - BG2, Z = 64, Qm = 8
     - 871
     - 313
     - 112
     - 446
     - 228
     - 219
   * - BG1, Z = 104, Qm = 2
     - 1,167
     - 426
     - 112
     - 629
     - 322
     - 307
   * - BG1, Z = 128, Qm = 8
     - 1,167
     - 493
     - 112
     - 562
     - 339
     - 227
   * - BG1, Z = 192, Qm = 2
     - 1,896
     - 609
     - 143
     - 1,144
     - 483
     - 666
   * - BG1, Z = 352, Qm = 2
     - 3,465
     - 961
     - 295
     - 2,209
     - 820
     - 1,393
   * - BG1, Z = 384, Qm = 2
     - 2,738
     - 1,025
     - 211
     - 1,502
     - 825
     - 669

The BG2 rows below cover every lifting size from Z = 96 to 384 except 144 to
176, at Qm 2 and 8, with HARQ = 1 and 2. The margin is that of the HARQ = 2
job.

.. list-table:: Loader budget of BG2 at K' = K (cycles)
   :header-rows: 1

   * - Z, Qm
     - Decoder period
     - Rate recovery
     - Hand-over
     - Budget
     - Pass, HARQ = 1
     - Pass, HARQ = 2
     - Margin
   * - 96, 2
     - 872
     - 345
     - 112
     - 415
     - 176
     - 270
     - 146
   * - 96, 8
     - 872
     - 363
     - 112
     - 397
     - 176
     - 270
     - 128
   * - 104, 2
     - 873
     - 358
     - 112
     - 403
     - 177
     - 271
     - 133
   * - 104, 8
     - 873
     - 376
     - 112
     - 385
     - 177
     - 271
     - 115
   * - 112, 2
     - 873
     - 370
     - 112
     - 391
     - 178
     - 283
     - 109
   * - 112, 8
     - 873
     - 388
     - 112
     - 373
     - 178
     - 283
     - 91
   * - 120, 2
     - 873
     - 383
     - 112
     - 378
     - 185
     - 284
     - 93
   * - 120, 8
     - 873
     - 401
     - 112
     - 360
     - 185
     - 284
     - 75
   * - 128, 2
     - 872
     - 395
     - 112
     - 365
     - 188
     - 287
     - 82
   * - 128, 8
     - 872
     - 413
     - 112
     - 347
     - 188
     - 287
     - 64
   * - 192, 2
     - 1,274
     - 497
     - 112
     - 665
     - 290
     - 389
     - 269
   * - 192, 8
     - 1,274
     - 533
     - 112
     - 629
     - 290
     - 389
     - 233
   * - 208, 2
     - 1,288
     - 522
     - 112
     - 654
     - 294
     - 404
     - 252
   * - 208, 8
     - 1,288
     - 558
     - 112
     - 618
     - 294
     - 404
     - 216
   * - 224, 2
     - 1,311
     - 558
     - 112
     - 641
     - 397
     - 487
     - 152
   * - 224, 8
     - 1,311
     - 594
     - 112
     - 605
     - 397
     - 487
     - 116
   * - 240, 2
     - 1,306
     - 584
     - 112
     - 610
     - 404
     - 494
     - 117
   * - 240, 8
     - 1,306
     - 620
     - 112
     - 574
     - 404
     - 494
     - 90
   * - 256, 2
     - 1,316
     - 609
     - 112
     - 595
     - 407
     - 492
     - 118
   * - 256, 8
     - 1,316
     - 645
     - 112
     - 559
     - 407
     - 492
     - 107
   * - 288, 2
     - 1,831
     - 663
     - 163
     - 1,005
     - 420
     - 513
     - 486
   * - 288, 8
     - 1,831
     - 717
     - 163
     - 951
     - 420
     - 513
     - 432
   * - 320, 2
     - 2,284
     - 716
     - 231
     - 1,337
     - 437
     - 543
     - 809
   * - 320, 8
     - 2,284
     - 788
     - 231
     - 1,265
     - 437
     - 543
     - 737
   * - 352, 2
     - 2,289
     - 769
     - 231
     - 1,289
     - 553
     - 644
     - 648
   * - 352, 8
     - 2,289
     - 841
     - 231
     - 1,217
     - 553
     - 644
     - 576
   * - 384, 2
     - 1,828
     - 817
     - 163
     - 848
     - 556
     - 652
     - 189
   * - 384, 8
     - 1,828
     - 871
     - 163
     - 794
     - 556
     - 652
     - 174

Below Z = 32 rate recovery runs at about Z/32 beats per cycle (known issue
``rate_rec_rate_small`` in ``rate_rec.rst``), which is inside the rate
recovery figures above.

The least margins are at BG2 from Z = 112 to 128 with the least K', 26 to
54 cycles in ``cb_ctrl_sweep_filler_bg2_large``, the least at Z = 128 with
Qm = 8 and RV 2. There the pass waits for its first reads (see Known
limits). At K' = K the least is 64 cycles (Z = 128, Qm = 8). Every other job
of the sweeps with the least K' (``cb_ctrl_sweep_filler_bg1_small``,
``_bg1_middle``, ``_bg1_large``, ``_bg2_small``, ``_bg2_large``, ``_ncb`` and
``_fault``) has at least 69 cycles.

The pass first combines the prefetched columns and the columns of groups of
filler only, which need no read, and then waits for the reads issued when
the rows became final, about 110 cycles at 100 cycles of latency. From then
on the three stages overlap, and a column costs the largest of these:

* Its read beats, one bus beat per 32 bytes and one more per read group that
  does not start on a beat. The reservation is returned as the beats leave
  the DMA, so 112 beats keep about one beat a cycle in flight. This sets the
  pass at most sizes, 10 cycles a column at Z = 384 with the read buffer off
  a beat boundary.
* Its string beats in the pack, 9 at Z = 384. The combine stage fills the
  staged column meanwhile in 2C cycles.
* Its share of the write bursts. Each of the 8 open write bursts of the DMA
  is held for its beats and the 100 cycles of write latency, 115 to 121
  cycles. At Z = 352 and 384 a write group of three columns is two bursts,
  which allows about one column every 10 cycles. With the least K' the
  filler columns need no reads, and the writes set the pace there.

The beats of the last write group leave after its last column reaches the
pack, up to 16 beats (28 at Z = 384) at the end of the pass.

At Z = 384 a read group is one column, a read of 9 or 10 beats, and a write
group three columns, 27 or 28 beats in two bursts. ``harq_rate`` runs one BG1
block of Z = 384 and Ncb = N against a memory with 100 cycles of read and
write latency and no stalls. Rate recovery is replaced by a 900-cycle wait
before ``land_done_i``. Measured by ``make test TESTS=harq_rate`` with seed 1
under Verilator:

.. list-table::
   :header-rows: 1

   * - Mode
     - Cycles from final rows to ``cb_done_o``
     - Cycles per column
   * - HARQ = 2, E = Ncb
     - 819
     - 12.4
   * - HARQ = 1, E = Ncb
     - 729
     - 11.0
   * - HARQ = 2, E = 0 (from ``cb_valid_i``)
     - 862
     - 13.1

``harq_rate`` fails above 1,100 cycles, a bound taken before the decoder
period above was measured. At the top level, the HARQ
groups of ``top_ldpc_loader_figures`` (Z = 384), ``top_ldpc_loader_z352`` and
``top_ldpc_loader_z320`` run a first transmission and two combining jobs under
these conditions, and fail unless LOADER_WAIT stays 0 after the first code
block.

Verification
------------

The testbench in ``dv/harq`` connects the unit to ``abj_dma`` and the DMA's
AXI memory model (``dv/dma/abj_dma_mem.sv``) with random latency up to 40
cycles and random ready and valid on every channel. A landing buffer model
returns read data one cycle after a read. The reference is written in the
testbench from the specification: landing layout, packing, sat6, filler and
the four modes. It keeps an expected image of every byte of the soft buffers
and 48 bytes around each write buffer, and takes the stored values of a
combining block from that image, so that a retransmission is checked against
what the earlier job must have written. Every landing row of a block is
compared, including the rows past the landed columns, which must be untouched.
The monitor fails on a read request of one job while a write of another job
has no response, on any landing access before ``land_done_i``, and on a row
write in first transmission. The block counts are compared with a count of
blocks whose OKAY responses cover all their bytes.

The monitor also checks the shape of every request against the group rules
of Datapath. From the index of a request in its block it works out the
columns of the group and fails on any other first or last byte. A write
covers the whole bytes of its columns, a read runs from the byte of its
first element to the byte of its last, and the last group of a block ends at
the block's last byte. Read groups of filler only are passed over, and a
block must have read every other group by ``cb_done_o``. A request that is
too long or a group that is too short thus fails at once. The tests count
requests of several columns, requests that end inside an element, requests
whose inner bytes hold the first filler position, requests of several
columns up to a limited Ncb, read groups of filler only, errors on requests
of several columns and kills that meet a group with beats in the store
before its request, and fail when one of these was not seen.

.. list-table::
   :header-rows: 1

   * - Test
     - What it runs
   * - ``harq_sizes``
     - Every lifting size in both base graphs and both modes, 1 or 2 blocks,
       random K', Ncb and E = 0, byte addresses of any alignment
   * - ``harq_chain``
     - Chains of four jobs, each combining the buffer the previous one wrote,
       started without waiting for write responses, some in place
   * - ``harq_random``
     - 40 random jobs of up to 4 blocks, one in five in place, one in three
       starting at a random r up to 251
   * - ``harq_errors``
     - SLVERR in the last bytes of a block's write buffer, then SLVERR on a read,
       each job stopped on its error, then a clean job. Both errors fall on
       requests of several columns (Z = 16 and 12)
   * - ``harq_kill``
     - Kill and abort during write-back, in mid-block and right after a block's
       last request, then the retransmission that reads the cut buffer while the
       killed writes drain. Four of the eight kills are at Z up to 128, and
       the test fails unless one kill meets a group in the store (2 under
       Verilator and in the simulator with seed 1). Cut bytes must hold
       their old or new value
   * - ``harq_reset``
     - Reset of the unit, the DMA and the memory in mid-traffic, then a clean
       job that reads the interrupted buffer
   * - ``harq_rate``
     - The Z = 384 measurement above
   * - ``harq_rate_small``
     - The budget rows above at K' = K apart from those of ``harq_rate_bg2``
   * - ``harq_rate_bg2``
     - The budget rows of BG2 with filler, and those at K' = K with HARQ = 2
       at Z = 96 (Qm = 8 only), 104 to 128, 208 to 256 and 384, and with
       HARQ = 1 at Z = 208 to 256

On the combiner of commit ``f03cd61`` every test passes with seed 1 under
Verilator (``make test TESTS=<test> SIMS=verilator SEED=1``) and in the
simulator (``SIMS=$(SIM_TAG)``, set in ``tools/``), and ``harq_sizes``, ``harq_chain``,
``harq_errors``, ``harq_kill`` and ``harq_reset`` pass under Verilator with
seed 2 and ``harq_random`` with seeds 2 and 3. The exact request check was
tried in copies of the testbench set to groups of 576 or 704 positions, or to
write groups of one column at Z = 352 and 384, and ``harq_sizes`` failed in
the simulator on the first write request of the first block at a size that
differs.

The deliberate test bugs below were applied to copies of the RTL under the
build folder and are not part of the mutant flow. Each copy was run under
Verilator with seed 1 against the tests named.

.. list-table::
   :header-rows: 1

   * - Planted bug
     - Caught by
   * - Adder wraps instead of saturating
     - ``harq_sizes`` (adder assertion)
   * - Tail bits not carried to the next column
     - ``harq_sizes`` (byte compare)
   * - Reads ignore other jobs' open writes
     - ``harq_chain``, ``harq_kill`` (order monitor)
   * - Block counted although a write failed
     - ``harq_errors``, ``harq_kill`` (block count)
   * - r·S drops the terms of 65,536 bytes and up
     - ``harq_random`` (blocks up to r = 254)

Known limits
------------

* The unit holds four column registers (read beats, stored values, staged
  and combined values) of about 2,300 to 2,600 bits each and a beat store of
  5,140 bits. Synthesized alone with the libraries and constraints of
  ``make synth`` (``make build/synth/abj_harq.stat`` once
  ``build/synth/abj_harq.f`` holds ``rtl/abj_harq.f``), it takes 13,766 um²
  of standard cells with 19,172 registers, of which the staged column holds
  2,304 bits.
* The walker adds the byte index to the low 16 bits of the base only and
  takes the high half or its successor, registered while the base is steady.
* Read groups are not cut at the filler. A group that holds columns of
  filler only and others is read whole, and at BG2 below Z = 144 (groups of
  five columns or more) that covers every filler column. There the pass
  waits about 100 cycles for its first reads once the rows are final, and
  from Z = 112 to 128 the margin at the least K' is only 26 to 54 cycles
  (see Throughput).
* While rate recovery runs, the combiner's first reads share the read
  channel with the LLR reads, and rate recovery of a block with HARQ = 2
  takes up to 18 cycles longer than with HARQ = 1 (BG2, Z = 352 and 384).
  The budgets include it.
* A write group commits only with its last column, so the beats of the
  block's last group wait in the store and leave at the end of the pass.
* The unit does not check that the read and write buffers of a job stay apart.
  In-place combining works, because a write never covers bytes of a column
  that is still to be read.
* ``land_next_q`` keeps one early ``land_done_i`` pulse. A second one before
  the next block is taken is a protocol error (``land_pulse_kept_a``).

Row organization
----------------

This section plans the combiner for the landing rows of ``rate_rec.rst`` (Row
organization), where a landing row holds 128 consecutive positions of the
circular buffer. It is not built, and the sections above still describe the
RTL.

Position p occupies bits 6p to 6p + 5 of the soft buffer, so landing row r is
exactly bytes 96r to 96r + 95 of the block's buffer, three bus beats. The last
row, r = ceil(Ncb/128) − 1, ends at byte T − 1 with T = ceil(6·Ncb/8), and
takes ceil((T − 96r)/32) beats, 1 to 3. No bit shift is left and no tail bits
are carried from one request to the next, because every row starts on a
byte.

Datapath
~~~~~~~~

The combiner works one row at a time with three row registers:

* The stored row holds the first two read beats of a row (512 bits). The third
  beat is used straight from the read port in the cycle it is added, so the
  register takes the next row's first beat in the following cycle.
* The landing row holds row r as read from the landing buffer (768 bits). The
  read is made ahead of the row's beats, so that the row is held when its
  third beat arrives.
* The write-out row holds a combined row read back from the landing buffer
  (768 bits). It is sent as three write beats, with 0 at filler positions and
  at positions from Ncb up.

When the last beat of the row is at the read port and the landing row is
held, the combiner writes sat6(landing + stored) into landing row r. A full
row thus takes three read beats, one landing read and one landing write for
combining, one landing read for the write-out and three write beats, so it
needs three cycles when the DMA keeps up. All its landing accesses use the
same row address on the four quarters of the loader's port.

The last row of a block can be short. BG1 at Z = 384 with Ncb = 25220 has
T = 18,915, so row 197 holds bytes 18,912 to 18,914 only, one beat. The
combiner counts the beats of every row and combines on the row's last beat,
with the stored values of the beats that do not exist taken as 0. Its
write-out sends exactly the beats of the last write request, which ends at
byte T − 1 with the strobes of the final beat cut there, and writes 0 at
every position from Ncb up. Neither the bytes from T to S − 1 nor the next
block's buffer at (r + 1)·S are written. Landing values past Ncb or in a
quarter that no block has written can be unknown in simulation. They are
replaced by 0 through a multiplexer on the way out and never reach the bus.

.. list-table:: Modes
   :header-rows: 1

   * - HARQ
     - E_r
     - Read buffer
     - Landing rows
     - Write buffer
   * - 2
     - above 0
     - read
     - read, sat6(row + stored) written back
     - combined values
   * - 1
     - above 0
     - not read
     - read by the write-out only
     - rate recovery's values
   * - 2
     - 0
     - read
     - not read, sat6(stored) written
     - stored values, saturated to ±31
   * - 1
     - 0
     - not read
     - written with 0
     - zeros, sent without a landing read

With E_r above 0 the combiner reads only rows that rate recovery has made
final, including the zeros of its final pass. This holds also when E_r is
below Qm, so that rate recovery takes no value: its final pass then writes
zeros into every row of the block (``rate_rec.rst``, Quarter ports). With
E_r = 0 rate recovery does not run and the landing rows are stale, so the
combiner reads none of them. Filler values in the landing rows are left as
they come, because the landing copy writes +31 there.

A position that received no value enters the combine as 0, so with HARQ = 2
it leaves as sat6(stored). This is the reading of the specification's HARQ
rule (the combine comes before step 5) that the reference model follows and
the RTL of today implements, and the row organization keeps it.

Requests
~~~~~~~~

Read requests cover whole rows, 96 bytes each, and the last one ends at byte
T − 1. While rate recovery runs, a request covers at most 5 rows (480 bytes,
at most 16 bus beats), within the 16-beat prefetch reservation. Afterwards it
covers at most 4 rows (384 bytes, at most 13 bus beats) within the 112-beat
reservation. A request leaves as soon as 13 beats of the reservation are
free, so 99 to 112 beats stay in flight, which carries one beat per cycle at
100 cycles of latency. Requests of 16 rows would leave only when 48 beats are
free, so the beats in flight would swing between 64 and 112, about 0.88 beats
per cycle on average.

Read requests keep the ordering rule of today. A request of a block waits
while any other job has a HARQ write without its response, and this holds
for the prefetch during rate recovery as well, so the request logic and its
formal proof (``abj_harq_order``) stay as they are. ``cb_ready_o`` may return
while write responses are open, and the next block's reads then wait only if
it belongs to another job.

An SLVERR or DECERR on a read beat is handled as today. The beat is combined
as it came, the error is reported on ``rd_err_valid_o`` with the current
block, and the code-block control stops the job, so the block's values are
never used.

A write request covers only rows that are already combined in the landing
buffer (all rows with HARQ = 1), up to 16 rows, and leaves once 16 rows are
ready or the block's last row is. The DMA cuts it into bursts of 16 beats, so
the 8 open write bursts carry 128 beats, enough for 100 cycles of latency. A
block of BG1 at Z = 384 needs 13 write requests, within the 16 that the tag
FIFO keeps open.

Every beat of a write request is read from the landing buffer, never from a
register that combining fills. A request that the DMA has accepted can
therefore be finished with its true values whatever happens to the reads, and
the stored values never have to outlive an abort.

Throughput
~~~~~~~~~~

For BG1 at Z = 384 and Ncb = N, 198 rows at three cycles each take 594
cycles. The prefetch holds at most 16 beats, about 5 rows, so after rate
recovery the combiner waits about 85 of the 100 cycles of latency for the
next beat. The write-out of the last request adds up to 48 cycles. We
therefore expect at least about 730 cycles from the final rows to
``cb_done_o``, against 819 cycles in ``harq_rate`` today. This is an
estimate, and ``harq_rate`` decides it. The write-back in bursts of 16 beats
must keep up as well, which ``harq_rate`` and the ``top_ldpc_loader*`` runs
with combining must show.

The decoder core took 3,239 cycles for three iterations in
``ldpc_core_util``, so about 2,160 for two. Against it the loader spends
about 900 cycles in rate recovery and about 730 in the combiner, about 1,630
in all, where it spends about 1,720 today. The landing copy runs in the
decoder's time, ahead of its first iteration. It takes no more cycles than
today at Z = 384, so the margin there grows. Where the copy grows (57 cycles
more per block at BG1, Z = 120, and 48 at Z = 240) the decoder's block gets
longer, which can lower the decoder's rate at those sizes but cannot make it
wait for the loader.

Abort
~~~~~

An abort in the block setup (sizes, stride, offset, base) returns to idle at
once, because no request has been made. In the run it stops new read and
write requests and stops combining, and the beats of issued reads are taken
and dropped. A write request that is on offer or accepted is finished, as
today. Its rows are combined and in the landing buffer, so the write-out reads
them and sends their true values, and the DMA drops the beats of bursts that
the kill marked. The bytes of an interrupted write-back therefore hold their
old or their new values, and a block that was cut short is not counted in
``blocks_ok_o``. ``cb_ready_o`` returns when only write responses are open.
The landing buffer stays with the loader until then, because the loader
starts the next block only when the combiner is idle and the buffer is empty.

Bits and area
~~~~~~~~~~~~~

The first column counts the registers of ``make area-units`` on commit
``e18de8e`` by the instance names of the stages.

.. list-table::
   :header-rows: 1

   * - Combiner stage
     - Registers now
     - Bits planned
   * - Read beats of a column (gather)
     - 2,310
     - 0
   * - Stored values of a column
     - 2,304
     - 0
   * - Combined values of a column
     - 2,304
     - 0
   * - Landing rows in flight while combining
     - 2,304
     - 0
   * - Write string of a column (pack)
     - 2,310
     - 0
   * - Stored row (two beats)
     - 0
     - 512
   * - Landing row
     - 0
     - 768
   * - Write-out row
     - 0
     - 768
   * - Walkers, gather and pack control, beats of the current row
     - 648
     - 312
   * - Block sizes, bases, job bookkeeping and write tags
     - 542
     - 400
   * - Total
     - 12,722
     - 2,760

At the combiner's 0.790 um² per register, logic included, the planned bits
give about 2,180 um² against 10,053 um². Since that commit the combine
stage has gained a staged column of 2,304 bits, which the row organization
does not need either. The row builder of the combiner
(``abj_rr_row``) goes, because the landing copy builds the chunk rows. The
estimate of the whole organization is in ``rate_rec.rst`` (Row organization,
Bits and area).
