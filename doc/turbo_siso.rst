Turbo SISO array
================

``abj_turbo_siso`` holds the eight max-log-MAP SISO units of the turbo
decoder and drives the schedule of a half-iteration. SISO j decodes segment
j (steps jM to jM + M − 1 of the running decoder, M = K/8) and all eight are
at the same step t of their segments in every cycle. The unit requests the
steps, receives their inputs a fixed number of cycles later, and emits the
stored extrinsic value and the hard decision of every step in forward order
within each window. The window buffer and the next-iteration memory are
outside the unit, behind the ports that ``abj_turbo_ctrl`` maps onto the Q
FIFO register file and the pool macros.

The arithmetic is that of the specification, section "Turbo decoding", and
the testbench compares the outputs with the reference model bit for bit.

Structure
---------

* ``abj_turbo_siso`` holds the fetch sequencer, the fetch pipeline, the
  window-buffer addressing, the forward-pass reader, the next-iteration
  (NII) reads and writes, the tail recursion and the segment start vectors.
* ``abj_turbo_siso_lane`` is one SISO. It registers the branch inputs, runs
  the backward recursion as the steps arrive and the forward recursion as
  the window buffer is read back, and feeds the extrinsic pipeline.
* ``abj_turbo_acs`` is one recursion step over the eight states, radix 2,
  forward or backward by parameter. It is combinational.
* ``abj_turbo_siso_ext`` computes Λ0, Λ1, the scaled and saturated extrinsic
  value and the hard decision in six register stages.

Window schedule
---------------

Windows are 32 steps long from the segment start, and the last one holds the
rest, (M − 1) mod 32 + 1 steps. The unit fetches window 0, 1, ... in turn,
each from its highest step down, one step per cycle and with no gap, so a
half-iteration takes exactly M fetch cycles. With the default fetch latency
of 3 the timing of a step fetched in cycle c is:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Action
   * - c
     - ``fetch_valid_o``, ``fetch_step_o``
   * - c + 2
     - NII read of the window's end vector (first step of a window only)
   * - c + 3
     - ``in_valid_i`` and the branch inputs registered. End vector loaded
       into the backward metric register (first step of a window only)
   * - c + 4
     - backward step, with the step's inputs and β(k+1) written to the
       window buffer
   * - c + 5
     - NII write of the window's start vector (last step of a window only)

A window's forward pass starts in the cycle after its last buffer write.
The pass reads one step per cycle, registers the read data and runs the
forward step and the first extrinsic stage two cycles after the read. The
outputs leave six cycles later. Because every window but the last has 32
steps, the pass over window w ends just as window w + 1 is complete, so the
forward recursion also runs without a gap. A short last window waits until
the pass over the window before it has finished.

A half-iteration therefore takes, from the first fetch to the last output:

* 2M + 12 cycles when M ≤ 32 (one window),
* M + 44 cycles when M > 32,

against the limit of the specification, K/8 + 80. The testbench prints the
count of every half-iteration it runs (``make test``, tests
``turbo_siso_*``), and the assertion ``budget_a`` checks it in every
simulation. The oldest step still to be written when its output leaves was
fetched FetchLatency + 72 cycles earlier (75 at the default), measured by
the same tests.

Window buffer
-------------

The buffer has 32 words of 1152 bits, one read port and one write port, and
a read of the word being written returns the old data. Each SISO takes a
121-bit slice of a word, 968 bits in all:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Content
   * - β
     - 96
     - β(k+1) of the eight states, 12 bits each, modulo 2^12
   * - Ls + La + Lp
     - 10
     - branch metric of u = 0, p = 0
   * - Ls + La
     - 9
     - branch metric of u = 0, p = 1
   * - Lp
     - 6
     - branch metric of u = 1, p = 0

Even windows are written from word 31 down and read from word 32 − L up,
odd windows are written from word 0 up and read from word L − 1 down, where
L is the window's length. A window's writes then hit, cycle by cycle, the
words that the forward pass of the previous window reads in the same cycle,
so one 32-word buffer is enough. A scoreboard assertion checks that no word
is written before it was read, nor read before it was written.

Metrics and their widths
------------------------

State metrics are held modulo 2^12 and compared by the sign of their
modular difference, with no normalization stage. The compare is exact while
every vector spans less than 2^11. The bounds below follow from Ls, Lp in
±31 and La in ±127, so a branch metric spans at most 189 within a step,
and from the trellis, in which every state reaches every other in three
steps:

* any α or β vector spans at most 3 · 189 = 567 after three steps, and the
  start vector of segment 0 (0 and −512) at most 512 + 2 · 189 = 890 in its
  first two steps,
* a stored β start vector spans at most 567 + 2 · 189 = 945, the worst case
  being a last window of one or two steps,
* the extrinsic pipeline uses α(s) − α(0) and β(s) − β(0), exact in 12
  signed bits, so Λ0 and Λ1 fit in 14 bits, e = Λ0 − Λ1 in 15 bits and
  e · S in 19 bits.

The NII memory stores each β start vector relative to state 0 in 11 signed
bits (8 SISOs × 8 states × 11 bits = 704 bits per window and decoder). The
α vectors at the segment ends stay in flops, 12 bits modulo, two decoders ×
7 segments × 8 states. Assertions check the spread of every metric vector
in use, the 11-bit range of every NII write, and that the stored extrinsic
value never wraps.

These bounds leave a wide margin in practice. The table gives the largest
spread (the start vector of segment 0 included) and the largest stored β
relative to state 0 that the tests reach.

.. list-table::
   :header-rows: 1

   * - Source
     - Largest spread
     - Largest stored β
   * - reference model, over the ``turbo_siso_*`` tests
     - 574
     - 313
   * - metric registers and NII writes of the DUT, ``turbo_siso_saturated``
     - 574
     - 313

The top bit of the modular compare (bit 11) and the top bit of the NII field
(bit 10) are therefore never exercised by the tests. ``turbo_siso_saturated`` aims at
these bits. Every input is ±31 and scaling is off, once with the signs of a
codeword, which drives La to ±127, and once with random signs. A candidate
difference then stays below 574 + 189 = 763, short of 2^10, and an NII field
below 2^9. The widths stay as they are,
because the bounds derived above need every bit, and a cut would first need a
proof of a tighter bound.

Start and end vectors
---------------------

* α of segment 0 starts from 0 in state 0 and −512 elsewhere. Segment j > 0
  starts from the vector that segment j − 1 reached at its end in the
  previous run of the same decoder, or from 0 in the first run.
* β of a window that is not the last starts from the NII vector of window
  w + 1 stored by the previous run (address decoder · 24 + w + 1).
* β of the last window of segment j < 7 starts from window 0 of segment j +
  1. That vector is rewritten early in the same half-iteration, so the old
  one is read into a 616-bit seam register in the cycle after the first NII
  read, and used from there. With a single window per segment it is read
  directly.
* β of the last window of segment 7 is the three tail steps run backward
  from zero. They are computed in the cycle after ``start_i``.
* In the first run of a decoder (``first_run_i``) no NII read is made and
  every window end but the tail starts from 0.

Counted from the first fetch of a window, its end vector is read
FetchLatency − 1 cycles later, the seam vector (window 0 only) one cycle
after that, and the start vector of the previous window is written
FetchLatency + 1 cycles later. Every window has at least five steps, so a
read and a write never fall in one cycle.

ACS timing
----------

The recursion loop is the metric register, a 12-bit add of the branch
metric, a 12-bit subtract of the two candidates, a 2:1 select on the sign
and the 2:1 load multiplexer back into the register. The branch metrics
come from registers (``both_q``, ``sa_q``, ``lp_q`` for β and the registered
buffer word for α), so no adder stands in front of the loop. The extrinsic
computation is split into six stages: relative metrics, branch sums with
the first maximum, two more maximum levels, the difference with the
a-posteriori sign, the 15 × 5 multiply, and the floor with the saturation.

Synthesized alone at 2.5 ns with the project's constraints (the Makefile's
rule ``make SYN_DIR=DIR DIR/abj_turbo_siso.stat`` with a copy of
``rtl/abj_turbo_siso.f`` in DIR), on the commit that added the unit
(``d529b8f``), the unit gave these figures:

.. list-table::
   :header-rows: 1

   * - Measure
     - Value
   * - Cells
     - 44,721
   * - Registers
     - 8,743
   * - Cell area
     - 6,546 um²
   * - Slack of the layout estimate
     - 131 ps

The worst path was the extrinsic multiply, from the shared scale register to
the product register, and the recursion loops had more slack. The SISO
array's share of the standard cells in the synthesis of this build is in
``doc/physical.rst`` (Area by unit, by ``make area-units``).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``start_i``
     - in
     - one cycle, starts a half-iteration while the unit is idle
   * - ``m_i``
     - in
     - M = K/8, 5 to 768
   * - ``ext_scale_i``
     - in
     - S in sixteenths, 0 means 16
   * - ``decoder_i``
     - in
     - 0 for decoder 1, 1 for decoder 2
   * - ``first_run_i``
     - in
     - no NII or segment vector stored yet for this decoder
   * - ``tail_i[i]``
     - in
     - tail step K + i of the decoder as {systematic, parity}, 6 bits each
   * - ``fetch_valid_o``, ``fetch_step_o``, ``fetch_first_o``
     - out
     - step request, one per cycle. ``fetch_first_o`` marks the highest step
       of a window
   * - ``in_valid_i``, ``in_i[j]``
     - in
     - FetchLatency cycles after the request, {ls, lp, la} of SISO j
   * - ``out_valid_o``, ``out_step_o``, ``out_le_o[j]``, ``out_hard_o[j]``
     - out
     - stored extrinsic value and hard decision of step t of SISO j
   * - ``done_o``
     - out
     - with the last output of the half-iteration. A new ``start_i`` may
       follow in the next cycle
   * - ``wb_*``
     - out, in
     - window buffer, 32 words, one-cycle read latency
   * - ``nii_*``
     - out, in
     - NII memory, address decoder · 24 + window, one-cycle read latency

Verification
------------

``dv/turbo_siso/abj_turbo_siso_tb.sv`` drives the unit with behavioural
memories for the channel values, both extrinsic arrays, the window buffer
and the NII memory. The extrinsic values the unit writes become the a-priori
values of the next half-iteration. Every output (step order, Le and hard
decision of every SISO) is compared with the reference model's half-iteration
over DPI, and so are the inputs the testbench feeds and the tail pairs.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``turbo_siso_sizes``
     - K = 40, 48, 248, 264, 272, 504, 528, 784, 1008, 6144 (M mod 32 of
       5, 6, 31, 1, 2, 31, 2, 2, 30, 0), six half-iterations each
   * - ``turbo_siso_short``
     - every M from 5 to 64, four half-iterations each
   * - ``turbo_siso_random``
     - random sizes, scales, noise, half-iteration counts and gaps
   * - ``turbo_siso_scale``
     - strong inputs at every EXT_SCALE, so the stored values saturate
   * - ``turbo_siso_noise``
     - uniform random input bytes, for the widest metric spreads
   * - ``turbo_siso_saturated``
     - every input at ±31 with scaling off, K = 40, 264, 2048, 4160 and 6144,
       eight half-iterations each. It prints the widest metric vector and the
       largest stored β field seen in the DUT
   * - ``turbo_siso_reset``
     - reset in the middle of a half-iteration, then new blocks with the
       memories and the unreset registers left at random values
   * - ``turbo_siso_latency1``
     - fetch latency 1 (the first NII read leaves with the first fetch),
       every M from 5 to 64
   * - ``turbo_siso_latency6``
     - fetch latency 6, the sizes of ``turbo_siso_sizes``
