LDPC encoder core
=================

The encoder core is two engines that take turns on the encoder store:
``abj_enc_parity`` computes the parity columns of a code block, and
``abj_enc_rm`` then runs bit selection and bit interleaving (38.212 sections
5.4.2.1 and 5.4.2.2) and sends the codeword bits as 256-bit beats. The store
layout, the edge records and the block hand-off ``enc_block_t`` are those of
``rtl/abj_enc_pkg.sv``. The unit top starts the parity pass, then the rate
matcher, hands each of them the store read port for its phase and arbitrates
the store write port.

Parity engine
-------------

Pipeline
~~~~~~~~

The engine issues one edge record per cycle into a two-stage pipeline. The
issue stage reads the column of the record from the store, and in the next
cycle the rotator stage rotates the read data by the record's shift and adds
it (XOR) into the row sum. The rotator computes rot(x, s)[k] = x[(k + s) mod Z]
as two shifters ORed, x >> s and x << (Z − s), nine mux levels each, on the
input masked to its low Z bits. This is the circulant I(s) of 38.212 section
5.3.2 applied to a column, so row i holds when the rotated columns of its
edges add to 0.

The last record of a row needs no read, because its column is the unknown.
Its rotator cycle rotates the sum back by the inverse shift (Z − s, or 0)
into the write register, which presents it on the write port, and the sum is
cleared for the next row. Each row therefore costs one cycle per record. The
write register keeps its value after the write is taken, because the core
solve uses it again.

The edge list is read one store row (22 records) at a time into a record
register. Fetching the next edge row takes the read port for one cycle, and
the first record of the new row is taken from the read data in the cycle
after, so the fetch costs one cycle per 22 records.

Column c reads systematic row ``SysBase + c`` of bank ``sys_bank`` for c < Kb,
and row ``ParityBase + c − Kb`` otherwise.

Core columns
~~~~~~~~~~~~

Rows 0 to 3 are first summed over their systematic columns only. The shifts
of their core columns (Kb to Kb + 3) are kept in a 4 × 4 table as the records
pass. The sums of rows 0 to 2 are written to scratch rows ``ParityBase + 4``
to ``ParityBase + 6``, which the extension rows 4 to 6 overwrite later, and
the sum of row 3 stays in the row sum.

Core column 0 sits in three of the four rows. Two of its shifts are equal and
cancel in the sum of the four rows, and each of the other core columns sits
in two rows with equal shifts, so the four row sums add to rot(p0, x), with x
the third shift. The engine picks x from the table as the shift that differs
from the other two (either when all three are equal). Then each of rows 0 to
3 in turn with one unknown core column gives that column from its scratch row
and the core columns already solved. A row with no unknown column is the check
row and is skipped.

.. list-table:: Passes of the core solve
   :header-rows: 1

   * - Pass
     - Operands
     - Result
   * - P0
     - row 3 sum in the row sum, scratch rows 0, 1, 2
     - column Kb, rotated back by x
   * - row r (0, 1, 2)
     - scratch row r, each solved core column of row r with its shift
     - the unknown core column of row r, rotated back by its shift

The column solved last is taken from the write register (an extra operand
source of the rotator), the others are read from the store. For BG1 the
passes solve columns 23, 24 and 25 from rows 0, 1 and 2, and for BG2 columns
11, 12 and 13 from rows 0, 1 and 2. The generator of the unit tests checks
this structure for both base graphs at all 51 lifting sizes, with the shifts
reduced modulo Z, before it writes any case. Assertions in the engine check it
again at run time.

Extension rows
~~~~~~~~~~~~~~

After the solve the records continue with row 4. Each extension row r reads
its systematic and core columns, and its last record (column Kb + r, degree 1)
gives the result, rotated back by its own shift. The engine stops before a row
whose column is past ``last_col``. The core is always solved, also when
``last_col`` is below Kb + 4.

Write port and hazards
~~~~~~~~~~~~~~~~~~~~~~

A result is issued only when no write is pending, so the rotator stage never
waits. A read of a row whose write is pending, or whose result is in the
rotator stage, waits. In the extension rows this is compared by column number,
because the column is ready before the row address. With the NR tables no
extension row reads the last solved core column before its own result, which
waits for that write, so this case does not occur in the tests. ``done_o``
rises once the last write has been taken. Bits at and above Z of every written
row are 0.

.. list-table:: Ports of ``abj_enc_parity``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clear_i``
     - in
     - drops the block, the pending write and the pipeline
   * - ``start_i``
     - in
     - starts a block, only while idle
   * - ``block_i``
     - in
     - ``enc_block_t``, held until ``done_o``. Uses ``bg2``, ``z``,
       ``sys_bank`` and ``last_col``
   * - ``done_o``
     - out
     - one-cycle pulse, every parity column up to ``last_col`` written
   * - ``rd_en_o``, ``rd_addr_o``, ``rd_data_i``
     - out, out, in
     - store reads, data in the cycle after the read
   * - ``wr_valid_o``, ``wr_ready_i``, ``wr_addr_o``, ``wr_data_o``
     - out, in, out, out
     - store writes, one row each

Rate matcher
------------

Streams and rounds
~~~~~~~~~~~~~~~~~~

Bit interleaving makes stream i of the Qm streams the E/Qm bits of e starting
at e-index i·E/Qm, and interleaves them bit by bit. The rate matcher reads
each stream from its own position of the circular buffer. It builds the
output in rounds: round r takes word r (bits 64r to 64r + 63) of every stream,
and those Qm words give the 64·Qm output bits of the round. The last round
takes the E/Qm mod 64 bits that remain, when there are any.

The issue stage fills the words of a round stream by stream. Each cycle it
reads one store row and takes one piece of the current word from it. A piece
ends at the end of the word, at the column end, at the filler start or at the
end of the window (Ncb). After a filler start the position jumps to the
filler end (column Kb), and at the end of the window it wraps to position 0
(column 2). Circular-buffer position p is bit (p + 2Z) mod Z of column
(p + 2Z) div Z, and the engine keeps position, column and bit of each stream
as counters, together with a flag that tells whether the filler start lies
ahead.

The read stage extracts the piece from the row with one shared 384-to-64-bit
right shift, masks it to its length and shifts it to its place in the word.
Pieces go through a two-entry skid buffer into the round buffer of their
round. A read is issued only when the skid buffer will have room for it.

Round buffers and drain
~~~~~~~~~~~~~~~~~~~~~~~

There are two round buffers of eight 64-bit words, for even and odd rounds.
A round buffer is full when the last piece of its round lands, and its pieces
of two rounds later wait until it has been drained. The drain sends a full
round as chunks of 64 output bits, chunk k holding output bits 64k to
64k + 63 of the round, bit g from bit g div Qm of word g mod Qm. This is a
fixed wiring for each of the 21 pairs of Qm and k, chosen by a one-hot
select. So the drain of one round overlaps the filling of the next, and with
one piece per cycle the rate matcher approaches 64 bits per cycle.

Stream starts
~~~~~~~~~~~~~

The start of stream i is the (i·E/Qm)-th non-filler position after k0. The
window of Ncb positions holds L = Ncb − F' non-filler positions, with F' the
filler positions inside the window. The rate matcher takes the non-filler
index t0 of k0 (or of the first non-filler position after it) and
d = (E/Qm) mod L, and then t(i+1) = (t(i) + d) mod L for each stream. Index t
is position t before the filler and t + F' after it. The modulo runs on the
serial restoring divider of rate recovery (``abj_rr_div``, one bit per
cycle). It takes one step more than the bit length of E/Qm exceeds that of L,
and is skipped when E/Qm < L or Qm = 1.

Column and bit of a start position come from a division by Z in two pipeline
stages. Z is odd·2^pow with odd at most 15, and a position is below 66Z, so
P div Z = (P >> pow) div odd is a long division of ten bits by a four-bit
divisor, five steps per stage, and the bit is the remainder shifted back by
pow with the low pow bits of P added. The stream starts leave this pipeline
one per cycle, and the issue stage starts as soon as stream 0 is set.

Beats
~~~~~

The packer keeps the partial beat in output order and the bit count of the
job across blocks. A chunk is inserted at the fill position of the beat (a
64-to-320-bit shift), and the bits past a completed beat go to a 64-bit carry
while the beat waits for ``beat_ready_i``. Output bit n goes to bit
7 − (n mod 8) of byte (n div 8) mod 32 of its beat. ``first`` clears the
count, and after the block with ``last`` the partial beat is sent with zeros
past G. A block with E = 0 reads nothing, and a job with G = 0 sends no beat.

``done_o`` rises when every bit of the block has entered the packer, so a
completed beat may still wait on ``beat_ready_i`` while the next block's
parity pass runs. After a block with ``last``, ``done_o`` waits until every
beat of the job has been taken.

.. list-table:: Ports of ``abj_enc_rm``
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clear_i``
     - in
     - drops the block, the partial beat and the bit count
   * - ``start_i``
     - in
     - starts a block, only while idle
   * - ``block_i``
     - in
     - ``enc_block_t``, held until ``done_o``. Uses every field but
       ``last_col``
   * - ``done_o``
     - out
     - one-cycle pulse, no further store read of the block
   * - ``rd_en_o``, ``rd_addr_o``, ``rd_data_i``
     - out, out, in
     - store reads, data in the cycle after the read
   * - ``beat_valid_o``, ``beat_ready_i``, ``beat_o``
     - out, in, out
     - codeword bits, 256 per beat in memory byte order

Expectations on the unit top
----------------------------

Both engines rely on these properties of the hand-off, and assert them where
they can:

* A write taken by ``wr_ready_i`` in cycle t is in the store for a read issued
  in cycle t + 1. The unit top must therefore drive the store write in the
  cycle it grants it, with no register in between.
* ``fill_end`` is (Kb − 2)·Z, ``fill_start`` ≤ ``fill_end``, ``k0`` < ``ncb``
  and ``ncb`` ≤ N.
* ``e`` = ``e_per_qm``·``qm``, with ``qm`` one of 1, 2, 4, 6 and 8.
* ``last_col`` is at least the last column that the bit selection reads.
* Bits at and above Z of the systematic rows may hold any value.

Throughput
----------

The requirement is a code block every 842 cycles at BG1, Z = 384 and rate 1/3
(E = 25,344) for the whole encoder. The table gives the cycles of the two
engines from start pulse to done pulse with no backpressure, as
``make test TESTS=enc_core_rate`` prints them. The unit top adds its own
cycles between the phases.

.. list-table::
   :header-rows: 1

   * - Qm
     - Parity engine
     - Rate matcher
     - Sum
   * - 1
     - 351
     - 409
     - 760
   * - 2
     - 351
     - 410
     - 761
   * - 4
     - 351
     - 412
     - 763
   * - 6
     - 351
     - 414
     - 765
   * - 8
     - 351
     - 448
     - 799
   * - 8, K' = 8,000, rv 1 and rv 3
     - 351
     - 450
     - 801

The parity pass is 316 record cycles, 15 edge-row fetches and 11 cycles of
core solve, plus the pipeline at start and end. The rate matcher takes 396
pieces for 25,344 bits when the stream starts fall on 64-bit boundaries of
their columns. At Qm = 8 four of the streams start 32 bits off (E/Qm = 3,168
is 96 mod 384), and each of their words that spans two columns takes two
pieces, about 430 pieces in all. Smaller lifting sizes give shorter pieces
and are not held to a figure.

Area and timing
---------------

``make synth SYN_TOPS="abj_enc_parity abj_enc_rm"`` gives these figures for
the two engines alone, with the port delays of ``syn/abj.sdc``.

.. list-table::
   :header-rows: 1

   * - Engine
     - Cell area
     - Flops
     - Setup slack, layout estimate
     - Worst slack before repair
   * - ``abj_enc_parity``
     - 1,659.8 µm²
     - 1,388
     - +105.9 ps
     - +226.7 ps
   * - ``abj_enc_rm``
     - 1,736.2 µm²
     - 2,199
     - +20.3 ps
     - −30.5 ps (5 endpoints)

In the parity engine the rotator is the largest part. A separate synthesis
of the masked two-shifter rotator alone, with a register on its output, gave
929 µm², of which 112 µm² is that register. The flops are the row sum, the
write register and the record register of one edge row (384, 384 and 374).
Keeping the scratch sums of rows 0 to 2 in the store instead of in registers
saves 1,152 flops, and the solve reads them back within its 11 cycles.

In the rate matcher the area goes into storage rather than shifters. We
built one shared extraction shift and not one per stream, because a shifter
per stream would also need a row register per stream (eight 384-bit rows,
3,072 flops) to read from. The two round buffers (1,024 flops) are what lets
the drain of one round overlap the filling of the next at every Qm. The other
flops are the partial beat and carry (320), the stream positions (8 × 32) and
the skid buffer. Separate
synthesis runs of the extraction (row shift, mask and word shift) and of the
drain interleave, each with a 64-bit output register, gave 163 µm² and
109 µm². These probe modules are not kept in the repository.

The worst path of the rate matcher is the issue stage: the distance to the
next break, the choice of the piece length and the next position of the
stream. The worst path of the parity engine runs from ``block_i.z`` through
the input mask and the rotator into the row sum.

Verification
------------

The unit testbench ``dv/ldpc_enc_core`` puts both engines on one store
(``abj_ram_1r1w``, 128 × 384, on the register-file macro models). For each
block it writes the edge list, the systematic columns (with random bits above
Z) and random parity rows, runs the parity pass, reads back every parity
column up to ``last_col`` (at least the four core columns) and compares whole
rows, then runs the rate matcher and compares the beat stream of each job
byte for byte, with the bits past G. The store write grant and
``beat_ready_i`` are random, and while the grant is low the testbench writes
junk rows into the other systematic bank, as the landing of a next block
would. The testbench also checks that each engine uses the read port only in
its phase and only on the rows of its block, that the parity engine writes
only parity rows, and that each done is a one-cycle pulse.

``dv/ldpc_enc_core/enc_core_cases.py`` writes the cases in the preparation of
each test. It encodes with py3gpp's LDPC encoder on the base matrix of the set
that holds Z (``nrLDPCEncode`` itself picks a wrong set for BG2 at Z ≤ 64, so
it is compared only for the other sizes), checks every codeword against the
parity-check matrix with the rotation above, and rate-matches with its own
bit selection, which it compares with ``nrRateMatchLDPC`` whenever Ncb = N.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``enc_core_bg1``, ``enc_core_bg2``
     - every lifting-size set, Z from 2 to 256, every rv and Qm, filler
   * - ``enc_core_bg1_big``, ``enc_core_bg2_big``
     - Z = 208 to 384, including 320 and 352
   * - ``enc_core_ncb``
     - limited Ncb with filler in the window, E above 2·Ncb, rv 3 with E below
       the systematic part, E not a multiple of 8, and two windows that end
       inside the filler (outside 38.212), one with k0 in the filler
   * - ``enc_core_concat``
     - jobs of two to four blocks with two values of E, E = 0 blocks, a job
       with G = 0
   * - ``enc_core_kill``
     - ``clear_i`` in the parity pass and in the rate matcher, each followed
       by a clean job
   * - ``enc_core_rate``
     - the throughput table above, with a check against 842 cycles
   * - ``enc_core_random1``
     - 24 random jobs of one to three blocks at Z ≤ 128
   * - ``enc_core_stall_bg1``, ``enc_core_stall_random1``
     - the bg1 and random1 cases with the grant and ``beat_ready_i`` also held
       low for runs of up to 60 cycles

Known limits
------------

* The throughput margin is 41 cycles at Qm = 8, for everything the unit top
  adds between the phases.
* Clearing the bit count on ``first`` cannot be seen in these tests, because
  every job before it ends with its ``last`` block or a kill, which both
  leave the count at 0.
* The engines have no cover points. Their line and branch coverage over the
  Verilator runs of the tests above is 100 % (229 and 312 lines, 70 and 118
  branches), counted by ``scripts/coverage.py`` with
  ``dv/coverage_exclusions.list`` on those runs alone, not by a full
  ``make coverage``.
* The extension-row hazard check of the parity engine never fires with the
  NR tables (see Write port and hazards), so the tests cannot tell it from a
  missing check.
