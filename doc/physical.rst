Physical design
===============

The engine is built for ASAP7 at one 400 MHz clock (2,500 ps). Synthesis
times it at the slow corner (WC), and layout times it at the slow and fast
corners (WC and BC) with the constraints of ``syn/abj.sdc``. Every input has a
maximum delay of 30% of the period and a minimum of 50 ps, and every output a
maximum of 30% and a minimum of -20 ps. The tool for each step is named in
``tools/README.rst``.

Memories
--------

Every RAM sits behind ``abj_ram_sp`` (single port) or ``abj_ram_1r1w`` (one
read and one write port). A wrapper whose array holds 4,096 bits or less keeps
it in flops. A larger array is tiled onto the platform's macros, with words
split by address and bits split into macro columns. The last column is padded
with zeros and a registered row select picks the read data when several rows
of macros are needed.

* ``abj_ram_sp`` uses ``fakeram7_128x64`` up to 128 words and
  ``fakeram_256x64`` above that.
* ``abj_ram_1r1w`` uses ``fakeregfile_32x46`` up to 32 words and
  ``fakeregfile_128x64`` above that. The write mask is tied high.

.. list-table::
   :header-rows: 1

   * - Memory
     - Array
     - Macro
     - Count
     - Bits
   * - Pool (4 banks)
     - 64 x ``abj_ram_sp`` 128 x 64
     - ``fakeram7_128x64``
     - 64
     - 524,288
   * - Landing buffer
     - 12 x ``abj_ram_sp`` 256 x 64
     - ``fakeram_256x64``
     - 12
     - 196,608
   * - Edge list
     - 2 x ``abj_ram_sp`` 256 x 64
     - ``fakeram_256x64``
     - 2
     - 32,768
   * - Sign memory
     - 20 x ``abj_ram_1r1w`` 128 x 64
     - ``fakeregfile_128x64``
     - 20
     - 163,840
   * - Q FIFO
     - ``abj_ram_1r1w`` 32 x 1,176
     - ``fakeregfile_32x46``
     - 26
     - 38,272
   * - DMA read buffer
     - ``abj_ram_1r1w`` 128 x 256
     - ``fakeregfile_128x64``
     - 4
     - 32,768
   * - Encoder store
     - ``abj_ram_1r1w`` 128 x 384
     - ``fakeregfile_128x64``
     - 6
     - 49,152
   * - Encoder beat buffer
     - ``abj_ram_1r1w`` 32 x 256
     - ``fakeregfile_32x46``
     - 6
     - 8,832
   * - Total
     -
     -
     - 140
     - 1,046,528

The specification limits SRAM to under 1,048,576 bits per instance, so 2,048
bits are left. The Q FIFO takes 26 macros because its entry holds the tag, edge
position, three flags, 128 hard bits and 128 posteriors of 8 bits. The
encoder's beat buffer of 8,192 bits is past the 4,096 bits that a wrapper
keeps in flops, so it takes six register-file macros as well, and its last
column carries 20 bits of padding.

Macro models
------------

The macros have Liberty and LEF views only, so simulation uses our own models
in ``rtl/macros/``. They stay in ``rtl/`` because every shipped file list must
elaborate in lint and simulation with the wrappers that instantiate them.
Synthesis and the equivalence reference drop the lines under ``rtl/macros/``
from each list and take the macros from their Liberty files as black boxes.

The models follow the read behaviour of the platform's behavioural model of
``fakeram_256x64``, because the Liberty files say nothing about it.

* A single-port macro changes its output on every clock. A read returns the
  word, a write returns the old word at the write address, and a cycle without
  ``ce_in`` returns X.
* A register file returns X on a cycle without ``ren_in``. The Liberty file
  orders no read against a write on the other clock pin, so a read of the word
  that is written in the same cycle also returns X, and ``abj_ram_1r1w``
  asserts that this never happens when it maps to macros.

Read data is therefore valid in the cycle after the read only. A unit that
stalls with read data in its pipeline must keep its own copy or read the word
again, as the Q FIFO of ``abj_cn_array`` does. The flop arrays of small
wrappers still hold their read data, but no unit may rely on that either,
because a change of configuration can move an array onto macros.

``abj_ldpc_sched`` keeps its own copy of the words it needs while it stalls.
Its D stage holds the edge-list word and its B stage holds the pool word that
it offers to ``abj_cn_array``, so a stall across a write-back to the same bank
does not lose them. The ``ldpc_core`` tests run with the macro models above.

Two details of the platform's behavioural Verilog are not copied into the
models. Its write ORs the new word into the old one, which no Liberty function
states, and its ``fakeregfile`` model has a single address port, while the
Liberty and LEF views have separate read and write ports with their own
clocks.

Results
-------

The top level holds both decoders and the encoder, so ``make synth``
synthesizes it whole. Cell areas are at the slow corner and include the
macros. The synthesis figures below come from ``make synth`` with ``JOBS=2`` on
commit ``f03cd61``, whose HARQ combiner overlaps packing with combining, keeps
a FIFO of 16 read costs and passes over read groups that hold only filler. The
netlist's SHA-256 begins ``12b43cb16750``. It has 707,912 cells, 135,845 of
them registers. The figures of the builds before it, on ``ec8d11b``,
``f3235c2`` and ``fef0fa6``, follow in Clock sign-off.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Target
     - Make target
   * - ``abj_top`` cell area
     - 141,792 um², of which 42,540 um² are 140 macros
     -
     - ``make synth``
   * - SRAM per instance
     - 1,046,528 bits
     - under 1,048,576 bits, the specification's limit (see Memories)
     - ``make synth``
   * - Setup slack at WC, layout estimate of the whole top
     - +15.3 ps
     - 0 ps or more
     - ``make synth``
   * - Setup slack at WC, before repair (not a sign-off figure)
     - -494.4 ps at 1,115 endpoints
     -
     - ``make synth``
   * - Row shifter and turbo networks against plain rotator
     - 1,285 um² and 56 um² against 935 um², ratio 1.435 (on ``15f896f``,
       and the same areas on ``f5f5497``)
     - 1.5 or less
     - ``make area``
   * - Encoder rotator, beside the ratio and not part of it
     - 776 um² (on ``f5f5497``)
     -
     - ``make area``
   * - Layout of each unit
     - every unit met every rule, the slew, capacitance and fanout limits
       included, see Layout results
     - no violation, equivalent
     - ``make pnr-all``, ``make pnr``

``make area`` synthesizes the encoder rotator from ``syn/abj_enc_rotator.sv``,
which repeats the input mask and the two shifters of the rotator stage of
``abj_enc_parity`` (384 bits, shifts of 9 bits, no register), because the
stage is written inline in that module. A change to the rotator must therefore
be made in both files. The encoder rotator is reported beside the ratio and is
not part of it, so the target still compares the LDPC shifter and the turbo
networks with the plain rotator.

Clock sign-off
~~~~~~~~~~~~~~

A release needs two figures:

* the layout estimate of ``make synth`` for the whole top at WC is 0 ps or
  more, and
* every unit of ``make pnr-all`` has no negative setup or hold slack at WC and
  BC after routing.

These two figures do not sign off the 400 MHz clock of the assembled top,
which is laid out unit by unit (see Layout). The following is not signed off:

* Paths between units. ``syn/abj.sdc`` gives every unit input and every unit
  output a maximum delay of 30% of the period. A path from a flop in one unit
  through logic to a flop in another may therefore take about 70% of the
  period in each unit, about 1.4 periods in all, and both units still meet
  setup. No rule or check makes the output budget of the driving unit and the
  input budget of the receiving unit add up to one period.
* The assembled units after layout. Nothing times them. The only setup figure
  for the whole top is the layout estimate of ``make synth``, which is taken
  before layout, and there is no hold figure for paths between units.
* Loads at the unit ports. The ports carry no ``set_load`` or
  ``set_driving_cell``, so the slew and capacitance checks of a unit end at
  its pins with no external load.
* Skew between units. Each unit builds its own clock tree and counts its port
  delays from its own median register clock pin, as if the flops of its
  neighbours were clocked at that time. The insertion delay was about 125 ps
  in ``abj_queue`` and over 400 ps in ``abj_ldpc_core`` (see Layout
  settings), and nothing balances the trees against each other or measures
  the skew between them.
* The top's own logic, which is in no unit of ``PNR_BLOCKS``: the reset
  synchronizer ``u_rst_sync``, whose two flops drive the asynchronous clear
  of every reset flop, the table read share ``u_table_share``
  (``abj_dma_rd_share`` with its owner FIFO and multiplexers) and the
  completion-B logic into ``abj_queue``. It is never placed, routed,
  hold-repaired or proven equal to the RTL. It runs only in the simulator,
  as part of the synthesized top of ``make gate``.

The slack before repair is kept here as a figure of each build, with its worst
paths, because it shows where logic depth sits. It is not a release check.
It is taken with ideal clocks and wires by fan-out and before any buffering,
so it is set by nets that have no buffers yet (fan-outs of 22 to 52 on the
worst path below), and it moves with every change elsewhere,
because synthesis spends the spare time of each path on area. We add no
register stage only to move it.

In ``make synth`` on ``f03cd61`` the layout estimate is +15.3 ps, on the
path from ``head_q`` of the encoder to ``col_num_q[14]`` of its setup. The
next paths run from ``fill_q[4]`` to ``acc_bits_q[7]`` of the encoder's
intake at +24.6 ps and from ``bytes_left_q[4]`` to ``addr_q[46]`` of its
output at +41.5 ps. The encoder did not change against ``ec8d11b``, only the
HARQ combiner did. The release rule holds, with 15.3 ps in hand.

Before repair, 1,115 endpoints miss, -181,772 ps in total. The encoder holds
994 of them and the worst, -494.4 ps on the same path as the estimate: 819
in the intake (worst -448.8 ps), 136 in the rate matcher (-223.7 ps), 23 in
the setup, 6 in the output (-232.3 ps), 5 in the input share (-303.5 ps) and
5 in the table fetch (-138.7 ps). Outside the encoder the worst are
-212.4 ps in the DMA read path (9 endpoints, from ``fill_q[4]`` of the
encoder's intake), -191.7 ps in ``abj_job_ctrl`` (81), -105.2 ps at
``head_q`` of rate recovery's input (30, from ``state_q[1]`` of rate
recovery) and -21.9 ps at ``issue_marked_q`` of the LDPC scoreboard (1). The
HARQ combiner has no endpoint among them. We did not trace them further.

These figures were made with ``JOBS=2``, and those of ``ec8d11b`` below with
``JOBS=4``, so the change of the slack before repair between the two builds
is not only that of the RTL (see Paths closed in the RTL).

The build before this change gave the figures below.

In ``make synth`` on ``ec8d11b`` with ``JOBS=4`` the layout estimate is
+12.7 ps, on the path from ``scale_q[1]`` of the turbo SISO array to
``prod_q[18]`` of the extrinsic scaling of SISO lane 3
(``gen_siso[3].u_lane.u_ext``). The same start point reaches lanes 4 and 0
at +13.0 ps and +21.9 ps, and the path from ``head_q`` of the encoder to
``col_num_q[9]`` of its setup follows at +19.4 ps.

Before repair, 977 endpoints miss, -153,934 ps in total. The encoder holds
906 of them and the worst, -513.9 ps from ``fill_q[2]`` to ``acc_q[63]`` of
its intake: 724 in the intake, 162 in the rate matcher (worst -259.4 ps), 6
in the table fetch, 5 in the setup, 5 in the input share (``u_in_share``,
-334.5 ps) and 4 in the output. Outside the encoder the worst are -326.9 ps
in the DMA read path (6 endpoints), -183.6 ps in ``abj_job_ctrl`` (57) and
-54.4 ps at ``head_q`` of rate recovery's input (8, from ``state_q[1]`` of
rate recovery). The HARQ combiner has no endpoint among them. We did not
trace them further. This is the movement described above, because none of
these units changed.

The build before the faster combining pass gave the figures below.

In ``make synth`` on ``f3235c2`` the layout estimate is +5.2 ps, on the
path from ``fresh_q`` of the encoder's parity engine to its rotator shift
``d_left_q[8]``, the same path as on ``86437ec`` (+32.0 ps then), although
the parity engine did not change. The next paths run from ``r2_first_q`` of
the check-node array to ``used_q[5]`` of the LDPC scheduler at +29.1 ps and
from ``head_q`` of the encoder to the table read address ``req_addr_q[47]``
at +37.1 ps. The release rule holds, with 5.2 ps in hand.

Before repair, 415 endpoints miss, -58,784 ps in total. The encoder holds 341
of them and the worst, -570.1 ps into the table read address
``req_addr_q[47]``: 187 in the intake (worst -314.5 ps), 127 in the rate
matcher, 20 in the table fetch, 4 in the setup and 3 in the output. Outside
the encoder the worst are -161.1 ps in ``abj_job_ctrl`` (55 endpoints),
-98.8 ps in the DMA read path (9) and -83.9 ps in the LDPC core (10). We did
not trace them further. The layout of ``abj_ldpc_enc`` on its own met setup
by 238.1 ps at WC after repair.

The build before the encoder gave the figures below.

In the run of ``make synth`` on ``fef0fa6`` the layout estimate is
+6.4 ps, on the path from ``cb_q[142]`` of the HARQ combiner to
``old_row_q[66]`` of its combining stage (``u_comb``). The other register
paths that the estimate lists start at the same flop and end at
``old_row_q`` too, at +8.5 ps, +21.2 ps and +21.6 ps. The release rule
holds, with 6.4 ps in hand. The 32 endpoints with negative slack before repair
are these:

.. list-table::
   :header-rows: 1

   * - Endpoints
     - Start point
     - Worst slack before repair
   * - 30 bits of ``head_q`` of ``abj_rr_input`` (rate recovery's input)
     - ``head_q[1]`` of ``abj_rr_input``
     - -106.2 ps at bit 45, -97.4 ps at bits 43 and 44, -97.3 ps at 18
       bits, -84.0 ps at 6 bits and -50.6 to -49.7 ps at bits 1, 19 and 20
   * - ``issue_marked_q`` of the LDPC scoreboard
     - ``d_fresh_q`` of the scheduler's fetch (``u_sched.u_fetch``)
     - -102.0 ps
   * - ``left_q[4][9]`` of ``abj_rr_pass``
     - ``head_q[1]`` of ``abj_rr_input``
     - -25.9 ps

The total negative slack is -2,835.1 ps. The worst path runs from
``head_q[1]`` through a carry chain of five full adders and a few levels of
OR gates, then through six nets with fan-outs of 22 to 52 and no buffers,
with slews near 300 ps, into ``head_q[45]``. The scoreboard path leaves
``d_fresh_q`` on a net with a fan-out of 29 and runs through two short carry
chains and a tree of AND and OR gates. The gates of the flat netlist have no
names, so neither path was matched to lines of the RTL.

On ``3786cf2`` all six endpoints with negative slack before repair were in
the packer, at -86.1 ps from its byte position ``pos_q`` and -338.7 ps in
total, and the layout estimate of +4.1 ps was on the path from ``z_q`` of
the output pass to its ``count_q``. Between the two netlists the RTL changed
only in the completion ring of ``abj_queue``, yet none of the packer's
endpoints misses on ``fef0fa6``, and the worst slack before repair moved from
the packer to rate recovery's input, neither of which changed. This is the
movement described above. The run on ``a3df16b`` with ``JOBS=4`` had its
misses at ``main_q`` of rate recovery instead (-87.2 ps at 55 endpoints).

Paths closed in the RTL
~~~~~~~~~~~~~~~~~~~~~~~

Earlier builds missed the clock before repair by up to 466.9 ps. These changes
closed the paths in the RTL, with the clock and the constraints unchanged:

* ``abj_crc`` computes each remainder bit as the parity of a fixed set of
  remainder and data bits, built at elaboration, so synthesis sees balanced
  XOR trees instead of a chain 64 levels deep.
* The LDPC core registers the output-pass request before the pool address
  arithmetic. An output-pass read is answered two cycles after it is
  accepted, and one is accepted every other cycle.
* The scoreboard keeps the mark of the issuing row, the prefetch marks and the
  write-buffer fill count in registers beside the mark table, and assertions
  compare them with it every cycle. The mark table takes the clears of the
  write buffer one cycle late, from registers (``doc/ldpc.rst``).
* The edge list carries each column's pool address col·C, so the D stage of
  the fetch adds the chunk row instead of multiplying.
* The write buffer of the LDPC scheduler picks one drain candidate per bank
  from registers, compares its rows with the issue-stage row a cycle ahead,
  and takes the prefetch's bank claim without waiting for the issue decision.
* Rate recovery de-interleaves before its input FIFO, keeps registered head
  counts and segment reach, writes its slot buffers one stage later, steps to
  the next segment behind a flag, and registers its k0 numerator and the end
  of each pass (``doc/rate_rec.rst``). Its divider keeps a remainder of the
  divisor's width and brings the dividend bits down one per cycle.
* The packer's write request, the loader's E read address and the result
  write address of the sequencer are registered (``doc/cb_ctrl.rst``).
* The DMA selects clients one-hot, registers its burst lengths, keeps head
  registers on the record and W order queues and holds two AW entries
  (``doc/dma.rst``). The read buffer slot of an R beat is the lowest free
  slot of a 128-bit map, found by a tree of pairwise picks. The room check of
  the AR arbiter compares two down-counters straight from their registers,
  and granted bursts wait in a two-entry AR queue, so ARREADY, which carries
  30% of the period as input delay, no longer reaches the arbiter.
* A burst never crosses a 4 KB page, so ``abj_dma_split`` adds the taken beats
  to the offset within the page alone, and the page number or its increment
  is picked by the carry of that add. The descriptor and completion addresses
  in ``abj_queue_fetch`` and ``abj_cpl`` use the same split around the ring
  offset.
* ``abj_regs`` checks a CPL_CONS write against the strobe-merged register
  value directly, not through the register read multiplexer.

Synthesis spends spare time on area, so the slack of a path before repair
also moves when unrelated logic changes. One DMA path moved by 366 ps after a
change in ``abj_queue_fetch`` alone, and the few lines that ``b51cebc`` added
to the descriptor check moved the worst endpoint from the packer's byte shift
(-289.4 ps on the previous RTL) to rate recovery. The change of ``fef0fa6`` to
the completion ring moved it from the packer (-86.1 ps on ``3786cf2``) to
rate recovery's input (-106.2 ps). Two runs
of the same sources with ``JOBS=2`` and ``JOBS=4`` also gave different slack
before repair. What makes them differ was not checked, so the figures above
name the thread count. The layout estimate of the top level stayed positive
in every run.

Area by unit
------------

The table splits the cell area of one ``make synth`` run of ``abj_top`` by
instance, with the macros counted apart. The netlist is flat, so only
registers and macros keep their instance names. Every other gate is counted
with the deepest instance that holds all the registers and macros it feeds,
and a gate that feeds only top-level outputs goes by the registers that feed
it. Logic that feeds several units is therefore counted in the glue row of
their common parent. The shifter and the two turbo networks hold no
registers, so they have no row of their own and their gates are counted with
the units they feed. ``make area`` measures them alone (see Results). In a
trial synthesis outside the make targets that kept the module hierarchy, this
rule put the gates in the same row as the synthesis tool's own grouping for
99.9% of the standard-cell area. That trial is not the measured run, because
keeping the hierarchy changes the netlist (``tools/README.rst``).

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances
     - Standard cells
     - Share
   * - Rate recovery
     - ``u_ldpc.u_ctrl.u_land.u_rate_rec``
     - 24,380 um²
     - 24.6%
   * - HARQ combiner
     - ``u_ldpc.u_ctrl.u_land.u_harq``
     - 13,179 um²
     - 13.3%
   * - Loader
     - ``u_ldpc.u_ctrl.u_land`` with ``u_load``, without the two above
     - 273 um²
     - 0.3%
   * - Output pass and packer
     - ``u_ldpc.u_ctrl.u_outpass``, ``u_ldpc.u_ctrl.u_pack``, without their
       CRC
     - 2,534 um²
     - 2.6%
   * - CRC of the output pass and packer
     - ``u_outpass.u_crc``, ``u_pack.u_crc``
     - 880 um²
     - 0.9%
   * - Code-block sequencer
     - ``u_ldpc.u_ctrl.u_seq``
     - 575 um²
     - 0.6%
   * - Code-block control glue
     - ``u_ldpc.u_ctrl`` (job and record FIFOs, table read share)
     - 337 um²
     - 0.3%
   * - LDPC intake
     - ``u_ldpc.u_core.u_intake``
     - 2,234 um²
     - 2.3%
   * - LDPC scheduler
     - ``u_ldpc.u_core.u_sched`` without the scoreboard
     - 6,679 um²
     - 6.7%
   * - LDPC scoreboard
     - ``u_ldpc.u_core.u_sched.u_board``
     - 1,053 um²
     - 1.1%
   * - Check-node array
     - ``u_ldpc.u_core.u_cn``
     - 9,527 um²
     - 9.6%
   * - Shifter
     - ``u_ldpc.u_core.u_shift``
     - no row, see above
     -
   * - LDPC memories glue
     - ``u_ldpc.u_core.u_mem``
     - 3,556 um²
     - 3.6%
   * - LDPC core glue
     - ``u_ldpc.u_core``
     - 1,470 um²
     - 1.5%
   * - LDPC glue
     - ``u_ldpc`` (logic feeding both the code-block control and the core)
     - 720 um²
     - 0.7%
   * - SISO array
     - ``u_turbo.u_siso``
     - 6,375 um²
     - 6.4%
   * - Turbo control
     - ``u_turbo.u_ctrl``
     - 1,919 um²
     - 1.9%
   * - Turbo interleaver
     - ``u_turbo.u_qpp``
     - 271 um²
     - 0.3%
   * - Turbo networks
     - ``u_turbo.u_rd_net``, ``u_turbo.u_wr_net``
     - no row, see above
     -
   * - Turbo memories
     - ``u_turbo.u_mem``
     - 813 um²
     - 0.8%
   * - Turbo core glue
     - ``u_turbo``
     - 474 um²
     - 0.5%
   * - DMA
     - ``u_dma``
     - 10,049 um²
     - 10.1%
   * - Queue (fetch, checks, arbitration, job control, completion)
     - ``u_queue``
     - 4,457 um²
     - 4.5%
   * - Registers
     - ``u_regs``
     - 417 um²
     - 0.4%
   * - Dispatch
     - ``u_dispatch``
     - 2 um²
     - 0.0%
   * - LDPC encoder
     - ``u_enc``
     - 6,634 um²
     - 6.7%
   * - Top glue
     - ``u_rst_sync``, ``u_table_share`` and logic feeding several units
     - 443 um²
     - 0.4%
   * - Standard cells
     -
     - 99,253 um²
     - 100%
   * - Macros
     - 64 ``fakeram7_128x64``, 14 ``fakeram_256x64``, 30
       ``fakeregfile_128x64``, 32 ``fakeregfile_32x46``
     - 42,540 um² in 140 macros
     -
   * - Total
     -
     - 141,792 um²
     -

The figures come from ``make synth`` with ``JOBS=2`` on commit ``f03cd61``,
split by ``make area-units`` on the same commit, which fails unless the rows
and macros add up to the cell area and macro count of the synthesis summary.
They add up to 141,792.344 um² against 141,792.342 um² reported.

Rate recovery is the largest unit, with 24.6%, and together with the HARQ
combiner it holds 37.9%. The DMA, the check-node array, the LDPC scheduler,
the encoder and the SISO array come next, at 6.4 to 10.1% each. The encoder's
12 macros (six ``fakeregfile_128x64`` and six ``fakeregfile_32x46``) are
counted with the other macros, which are 30.0% of the total cell area.

Against the split of ``ec8d11b`` the standard cells grew by 1,280 um² and the
registers of the top by 2,392. The HARQ combiner grew by 1,172 um², to
13,179 um² with 19,157 registers, for the staged column of combined values
(2,304 bits), the FIFO of 16 read costs and the logic that passes over read
groups of filler alone. Only the combiner's RTL changed. Rate recovery grew by
105 um², the LDPC scheduler by 41 um² and the queue by 30 um², the LDPC core
glue shrank by 37 um², and no other row moved by more than 26 um². That is
the spread of synthesis between runs described in Paths closed in the RTL,
and the two runs also differ in thread count.

The split of ``ec8d11b`` (``make synth`` with ``JOBS=4``) gave the HARQ
combiner 12,007 um² of 97,973 um² of standard cells and 140,513 um² in all.
Against the split of ``f3235c2`` its combiner had grown by 1,216 um² for the
faster pass (overlapped stages, write groups apart from the read groups, a
beat store of 20 beats in two banks and a register for the next column's
record).

Layout
------

``make synth`` on ``86437ec`` gives ``abj_top`` 681,479 cells, 140 of them
macros. That is far past the 40,000 cells up to which we lay out the top whole, so the engine is
laid out unit by unit, each unit from the same ``syn/config.mk`` and
``syn/abj.sdc``. ``make pnr BLOCK=NAME`` synthesizes one unit, places and
routes it at WC and BC, proves the routed netlist equal to the unit's RTL and
prints the unit's figures with ``scripts/pnr_report.py``. The report fails on a
router DRC violation, a net without wires, negative setup or hold slack at
either corner, a pin past its slew, capacitance or fanout limit at either
corner, an equivalence result other than a proof, or a missing figure.
``make pnr-all`` lays out every unit in turn and prints all their figures.
``PNR_KEEP_NETLIST=1`` lays out the last netlist again after a change of the
layout settings, and ``PNR_RESUME=1`` with it keeps the stages already made
and goes on from the first one missing.

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
     - File list
   * - ``abj_regs``
     - AXI4-Lite register file
     - ``syn/abj_regs.f``
   * - ``abj_queue``
     - fetch, checks, arbitration, job slots, code load, completion ring
     - ``syn/abj_queue.f``
   * - ``abj_dispatch``
     - job dispatch to the decoders
     - ``syn/abj_dispatch.f``
   * - ``abj_dma``
     - AXI4 manager, read buffer (4 macros)
     - ``rtl/abj_dma.f``
   * - ``abj_turbo_core``
     - turbo decoder, without macros of its own
     - ``rtl/abj_turbo_core.f``
   * - ``abj_ldpc_core``
     - LDPC core with the shared memories (124 macros)
     - ``rtl/abj_ldpc_core.f``
   * - ``abj_cb_ctrl``
     - LDPC loader, rate recovery, HARQ, output pass, packer and CRC, with the
       LDPC core's ports
     - ``rtl/abj_cb_ctrl.f``
   * - ``abj_ldpc_enc``
     - LDPC encoder with its store and beat buffer (12 macros)
     - ``rtl/abj_ldpc_enc.f``

``abj_ldpc`` holds ``abj_cb_ctrl`` and ``abj_ldpc_core`` side by side with
no logic of its own, and every other instance of ``abj_top`` is a unit,
except two small ones:

* the reset synchronizer ``u_rst_sync`` (``abj_rst_sync``), and
* the table read share ``u_table_share`` (``abj_dma_rd_share``), which gives
  the DMA table client to the queue and to the LDPC path in turn.

The top also forms the completion-B handshake for ``abj_queue`` from the B
channel of ``m_axi`` and ``b_ready`` of ``abj_dma``, and ties off the DMA
client channels that no unit uses. This logic of the top is not laid out
(see Clock sign-off).

Layout settings
~~~~~~~~~~~~~~~

The settings are OpenROAD-flow-scripts variables in ``syn/config.mk`` and four
Tcl hooks beside it.

* Every unit is placed at 40% core utilization and a placement density of
  0.60, except ``abj_turbo_core`` at 30% and ``abj_ldpc_core`` at 28% with an
  aspect ratio of 0.70 (see the LDPC core floorplan below).
* A unit cut from the top carries the shared memory buses as ports
  (``abj_turbo_core`` has 14,211 port bits, ``abj_ldpc_core`` 14,745 and
  ``abj_dispatch`` 2,151 in a core of about 18 um a side). Pins therefore take
  every track on M4 and M6 along the horizontal edges and on M5 and M7 along
  the vertical edges.
* ``syn/macros.tcl`` places the macros in columns along the bottom edge of the
  core from the left, and then along the top edge, all in orientation R0.
  Every macro has all its signal pins on its left edge, and each column gets a
  channel on that side (10 um, 14 um in ``abj_ldpc_core``). A column holds as
  many macros of one kind as fit in the band height of the unit. Units other
  than the LDPC core have no band height, so each of their macros stands alone
  at the bottom edge, and the macros that do not fit there stand along the
  top edge (in ``abj_ldpc_enc`` the six beat-buffer macros and two store
  macros at the bottom and four store macros at the top). Each pin edge sits
  4.6 um past a pair of M5 power straps (every 5.4 um), so the next pair runs
  over the macro. The via stacks that tie each strap to the rails have M4
  landings, and the pin wires must turn onto M5 before they reach them. ``MACRO_PLACE_HALO`` is 2 um each way, and macros of
  one column are 4 um apart. The fake macros have no layout, so
  ``GDS_ALLOW_EMPTY`` names them. Their single Liberty file is read at both
  corners.
* ``syn/feedthrough.tcl`` puts one buffer on each net that runs from an input
  port to an output port, after port buffering, so that hold repair has a cell
  to grow on such a wire.
* The clock tree of a unit with macros is built under a skew limit of 60 ps.
  Without it, the tree of ``abj_ldpc_core`` clocked the macros up to 370 ps
  ahead of the flops on purpose. ``tools/README.rst`` gives the option.
* ``syn/post_cts.tcl`` sets the port delays against the finished clock tree
  and runs the timing repair of that step in place of the flow's, see below.
* ``HOLD_SLACK_MARGIN`` is 5 ps for ``abj_cb_ctrl`` and ``abj_ldpc_enc`` and
  25 ps for ``abj_ldpc_core``, so that the hold repair after global routing
  leaves room for the extraction after detailed routing. The encoder got its
  margin before its first layout, not after a miss. The other units repair to
  0 ps.
* ``syn/post_global_route.tcl`` repairs slew, capacitance and fanout again
  after that hold repair, because the flow's own design repair runs only
  before it. ``abj_ldpc_core`` keeps 30% of each slew limit in hand there
  (``ABJ_SLEW_MARGIN``), and the other units repair to the limits. Where the
  repair takes hold slack below the unit's hold margin, hold is repaired once
  more and the design after it (see Slew, capacitance and fanout limits).
* ``syn/final_figures.tcl`` writes the worst setup and hold slack of each
  corner, the cell and macro counts, the nets without wires and the design
  area into ``6_figures.rpt`` after the final extraction, and the limit
  tables of each corner into ``6_limits.rpt``.

Every unit sees the top's clock, with 50 ps of uncertainty, and the top's
port delays given at the start of these notes. The port delays are set
against a virtual copy of the clock (``clk_io``), because the unit's ports
face flops of the neighbouring units, which hang on the same clock tree as
the unit's own flops. Against the ideal edge, a path from an input to a flop
needs the whole insertion delay of the tree in hold delay. Before the clock
tree exists, ``clk_io`` is 80 ps late. After it, ``syn/post_cts.tcl`` picks
the register clock pin with the median clock arrival and sets every port delay
against the clock at that pin (``set_input_delay -reference_pin``), and only
then repairs setup and hold. The reference pin follows the tree at each corner
and through every later step, the final extraction included.

A fixed latency did not fit every unit, because the insertion delay was about
125 ps in ``abj_queue`` and over 400 ps in ``abj_ldpc_core`` (``make pnr`` of
each). A latency taken
from the tree fitted one corner only. In ``abj_ldpc_core`` the median
arrival that set it was 247.9 ps, the BC figure, while the tree took 425 to
443 ps at WC. Hold repair then started from -157.9 ps, at write data of the Q
FIFO macros fed from the inputs. With the reference pin, the same tree on the
same placement started hold repair from -49.2 ps, within the clock
uncertainty, at 15,240 endpoints. Both figures are from the hold repair of
two runs of ``make pnr BLOCK=abj_ldpc_core`` on one placement.

Most hold repair comes from the 50 ps of clock uncertainty, which the top's
constraints apply to hold as well as setup. Every short path between flops
needs that much delay, and ``abj_queue`` had 8,139 such endpoints after the
clock tree in ``make pnr BLOCK=abj_queue`` on ``fef0fa6``. The flow's hold repair stops at a buffer count of 20% of the
instances, which left endpoints failing, so the repair in
``syn/post_cts.tcl`` allows 60%.

No timing exception is set. Every unit takes ``rst_ni`` from the top's reset
synchronizer, and its removal and recovery checks are made at every flop of
the unit, against the port delays of ``rst_ni`` like those of any other input.
After the clock tree, the release of the reset therefore arrives between 50 ps
and 30% of the period after the clock at the unit's median register clock pin,
and every flop of the unit must meet removal and recovery against that
window. Every unit meets both, by 11.1 ps or more for removal (see Layout
results). These checks rest on the top's part of the path. The synchronizer
must release the reset inside that window at every unit, and nothing checks
that it does, because the synchronizer and its wires to the units are not
laid out (see Clock sign-off). An earlier constraint set left the removal
check out (``set_false_path -hold -from rst_ni``), and no unit made it.

Layout results
~~~~~~~~~~~~~~

Each row is the last layout of its unit. ``abj_cb_ctrl`` was laid out again
with ``make pnr BLOCK=abj_cb_ctrl JOBS=4`` on commit ``f03cd61``, whose
change lies in the HARQ combiner alone (``rtl/abj_harq*.sv``), in 17 minutes
with its synthesis and equivalence check, on a machine shared with simulation
and proof jobs and with ``make synth`` of the top. It met every rule in its
first run, with the settings unchanged.
``abj_dma``, ``abj_queue`` and ``abj_ldpc_enc`` were laid out with
``make pnr BLOCK=NAME JOBS=4`` on commit ``f3235c2``, one after the other,
and their RTL has not changed since. No unit other than ``abj_cb_ctrl`` was
laid out again for ``f03cd61``, because no other unit's RTL changed. The
other four rows come from ``make pnr-all JOBS=4`` on commit ``fae9f26``. Since then the
sources of those four units changed only in the shared package, by comments
and by types that they do not use, and ``make pnr-all`` on ``2d49c74`` gave
the same rows for them.

``PNR_CORES`` was 4. Cells are standard cells after layout, without fill and
tap cells, and the area is that of all cells but fill, macros included. Slack
is the worst over all endpoints after the final extraction. The reset columns
give the worst removal slack (at BC) and recovery slack (at WC) of the paths
from ``rst_ni``, from the final timing report of each run. The slew columns
give the slew at the pin with the least slew slack of each corner, against
the 320 ps limit, and the capacitance columns the least capacitance slack. No
unit has a fanout limit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells, macros
     - Area, utilization
     - Setup WC, BC
     - Hold WC, BC
     - Reset removal, recovery
     - Worst slew WC, BC
     - Capacitance slack WC, BC
     - DRC
     - Equivalence
   * - ``abj_regs``
     - ``fae9f26``
     - 4,414, 0
     - 553 um², 52%
     - 608.9 ps, 824.4 ps
     - 16.8 ps, 2.7 ps
     - 35.3 ps, 1,434.3 ps
     - 156.8 ps, 88.9 ps
     - 20.9 fF, 20.8 fF
     - 0
     - equivalent
   * - ``abj_queue``
     - ``f3235c2``
     - 52,619, 0
     - 6,716 um², 51%
     - 503.5 ps, 877.6 ps
     - 20.8 ps, 6.7 ps
     - 16.4 ps, 1,370.4 ps
     - 185.1 ps, 102.4 ps
     - 18.4 fF, 17.7 fF
     - 0
     - equivalent
   * - ``abj_dispatch``
     - ``fae9f26``
     - 1,864, 0
     - 165 um², 66%
     - 633.8 ps, 802.9 ps
     - 26.1 ps, 4.3 ps
     - 14.1 ps, 1,648.6 ps
     - 142.0 ps, 82.7 ps
     - 37.4 fF, 35.8 fF
     - 0
     - equivalent
   * - ``abj_dma``
     - ``f3235c2``
     - 105,257, 4
     - 14,304 um², 49%
     - 624.1 ps, 796.9 ps
     - 16.1 ps, 4.1 ps
     - 13.9 ps, 1,191.6 ps
     - 241.8 ps, 110.2 ps
     - 13.1 fF, 11.0 fF
     - 0
     - equivalent
   * - ``abj_turbo_core``
     - ``fae9f26``
     - 106,313, 0
     - 13,283 um², 37%
     - 412.7 ps, 688.5 ps
     - 22.0 ps, 3.2 ps
     - 11.1 ps, 1,141.1 ps
     - 246.4 ps, 111.4 ps
     - 12.9 fF, 11.6 fF
     - 0
     - equivalent
   * - ``abj_ldpc_core``
     - ``fae9f26``
     - 294,131, 124
     - 76,937 um², 33%
     - 185.9 ps, 827.8 ps
     - 49.3 ps, 1.5 ps
     - 44.3 ps, 931.2 ps
     - 279.0 ps, 240.6 ps
     - 9.9 fF, 9.8 fF
     - 0
     - equivalent
   * - ``abj_cb_ctrl``
     - ``f03cd61``
     - 409,287, 0
     - 51,142 um², 48%
     - 357.5 ps, 665.0 ps
     - 28.0 ps, 2.4 ps
     - 33.3 ps, 942.0 ps
     - 277.0 ps, 188.9 ps
     - 8.7 fF, 8.0 fF
     - 0
     - equivalent
   * - ``abj_ldpc_enc``
     - ``f3235c2``
     - 60,707, 12
     - 10,044 um², 46%
     - 238.1 ps, 651.9 ps
     - 19.7 ps, 5.7 ps
     - 20.6 ps, 1,363.4 ps
     - 256.5 ps, 124.0 ps
     - 13.7 fF, 13.5 fF
     - 0
     - equivalent

Every unit met every rule in its run: every net is routed, the router leaves
no DRC violation, no setup or hold slack is negative at WC or BC, no pin is
past its slew, capacitance or fanout limit at WC or BC, and the routed
netlist is proven equal to the RTL with the macros as black boxes. The hold
margin at BC is thin in every unit, 1.5 to 6.7 ps. The equivalence checks of
``abj_ldpc_enc``, ``abj_queue`` and ``abj_dma`` let any value stand for an x
of the reference, because the reference holds a constant x in each
(``ref.findings``, ``tools/README.rst``, Equivalence notes).

* ``abj_cb_ctrl`` and ``abj_ldpc_core`` keep a hold margin in their last
  repair (5 ps and 25 ps). In ``make pnr`` runs on an earlier commit of the
  settings, without it, ``abj_cb_ctrl`` missed hold at BC by 0.9 ps at two
  output ports and ``abj_ldpc_core`` by 2.5 ps at a pool macro input fed from
  a port, both after an otherwise clean layout. A margin of 10 ps was not
  enough for the core either (see LDPC core hold margin).
* In ``make pnr BLOCK=abj_dma`` the unit met every rule only on its fifth
  macro placement. The flow's macro placer turned two of the four
  ``fakeregfile_128x64`` by R180, and the router left 514 violations at their
  pin edges. Mirrored macros placed back to back left 945. Macros in R0 with a
  pin edge 1 um past a pair of M5 power straps left 302 shorts of M4 pin wires
  to the straps, and at 3.2 um past the straps the router still had 26 to 30
  violations when it was stopped. The 4.6 um offset of ``syn/macros.tcl`` came
  from these runs.
* Before the port delays were set against the median register clock pin,
  ``make pnr BLOCK=abj_turbo_core`` missed hold at BC by 10.9 ps at 318 output ports, because
  the port clock was set from placement parasitics and arrived 18.6 ps late
  against the extracted tree.

The change of ``f03cd61`` made ``abj_cb_ctrl`` 8,706 cells and 1,242 um²
larger than on ``ec8d11b``. Its synthesis in ``make pnr`` gave 314,493
cells, 58,350 of them registers, and a layout estimate of +17.7 ps (+56.8 ps
on ``ec8d11b``), on the path from ``read_ptr_q`` of the packer's beat store
(``u_pack.u_beats``) to the output ``out_o[16]``, outside the combiner. The
worst setup path at WC runs from ``edge_offset_q[2]`` to ``edge_addr_q[47]``
of the code-block sequencer, as on ``ec8d11b`` (+357.5 ps, against
+300.2 ps). The worst removal path runs from ``rst_ni`` to
``total_it_q[12]`` of the sequencer. The worst hold path at BC (+2.4 ps)
joins ``main_q[26][21]`` and ``save_q[26][21]`` of slot 7 of rate recovery's
write stage (``u_land.u_rate_rec.u_write``), two flops with three gates and
a hold buffer between them. The capturing flop hangs on another branch at
the second level of the clock tree and is clocked 24.0 ps after the
launching one. None of these paths is in the combiner, and
the units holding them did not change. The detailed router ended with no
violation. The equivalence check took 5.6 minutes, with the job in
``golden_x: dont_care`` because the reference holds a constant x. Its largest
process reached 9,740 MiB of resident size by samples every 30 s, and memory
available on the machine fell to about 11 GB during it.

On ``ec8d11b`` the layout gave 400,581 cells and 49,900 um², setup of
+300.2 ps and +657.9 ps and hold of +19.4 ps and +4.3 ps at WC and BC, with
the worst hold path in the CRC tail of the output pass (``u_outpass.u_crc``)
and the worst removal path into ``cb_done_q[12]`` of the sequencer, in
23 minutes with a check of 7.5 minutes.

Slew, capacitance and fanout limits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ASAP7 standard-cell libraries limit the slew at every pin to 320 ps and
the load of every output pin to a capacitance of its own, and the macro
libraries limit the slew at macro inputs to 227 ps. Neither the libraries nor
``syn/abj.sdc`` set a fanout limit. The delay at a pin past one of these
limits is taken from outside the library's tables, so ``make pnr`` fails on
such a pin at either corner, as it does on negative slack.

After the final extraction ``syn/final_figures.tcl`` writes ``6_limits.rpt``.
For each corner it holds the worst pin of every limit and every pin past a
limit, as the timer reports them for that corner, and one line per kind of
limit that gives the limit at its worst pin, or ``none`` where no pin
carries that kind. ``scripts/pnr_report.py`` reads every line of the file and
fails the unit on any of these:

* a pin past a limit at WC or BC, or a worst pin with negative slack,
* a missing corner, a missing worst pin of a limit that is set, a table of a
  limit named ``none``, a line that it cannot read, or a file without its
  closing line, and
* a missing file.

Its report line gives, for each corner and limit, the pins past the limit and
the worst slack. The fanout check reads ``no limit`` in every unit, and it can
fail only once a limit is set. We edited the report of a finished
``abj_regs`` run by hand eight times, one fault at a time, and restored it
after each (the closing line cut off, the BC tables removed, a pin past the
slew limit added, a worst pin with negative slack and no pin listed past the
limit, a worst pin removed, a fanout limit without its tables, a line of
another form, the file deleted). ``scripts/pnr_report.py`` failed on each.

The flow repairs slew, capacitance and fanout after global routing, and then
repairs setup and hold. Nothing repaired the design after that hold repair,
and in ``abj_ldpc_core`` the inputs of some of its hold buffers ended past the
slew limit: 20 pins after extraction in the release run, the worst at 557 ps.
``syn/post_global_route.tcl`` therefore runs the design repair again after the
hold repair, on the same estimate. For the core it keeps 30% of each limit in
hand, because the slew at such pins moved by -77 to +85 ps from the estimate
to the extraction in the runs of ``b74d864`` and ``16e09aa``, and 30% of
320 ps is 96 ps. Where the repair takes hold slack below the unit's hold
margin, hold is repaired again and the design once more after it. The new
cells are then legalized and their nets routed again.

.. list-table::
   :header-rows: 1

   * - Step of ``make pnr BLOCK=abj_ldpc_core`` on ``fae9f26``
     - Figures
   * - End of global routing, estimate
     - 25 hold-buffer inputs past the slew limit, the worst at 496.9 ps
       (``hold112082/A``), hold at BC +23.4 ps
   * - Design repair with 30% in hand
     - 238 slew violations against the limits less 30%, 212 cells resized
       and 42 buffers inserted
   * - Hold repair to 25 ps
     - 20 endpoints below 25 ps at its start, the worst at +15.4 ps, 821
       hold buffers inserted and 513 cells resized
   * - Second design repair
     - 29 slew violations, 28 cells resized and 6 buffers inserted. No pin
       past a limit on the estimate, hold at BC +24.1 ps
   * - Final report, extracted
     - no pin past a limit at WC or BC. Worst slew 279.0 ps at WC
       (``hold112336/A``, 41.0 ps in hand) and 240.6 ps at BC, worst
       capacitance slack 9.9 fF and 9.8 fF. Setup 185.9 ps and 827.8 ps,
       hold 49.3 ps and 1.5 ps at WC and BC, 0 DRC, equivalent

The hook took 8 s of the run, and the run as a whole 10.5 minutes, its
synthesis and equivalence check included, with ``JOBS=4``. The core grew by
869 cells, the buffers that the hook inserted, to 294,131, and by 83 um² to
76,937 um², against its release run. Its worst BC hold path is the one of
that run, from ``u_cn.gen_lane[46].u_lane.post_q[2]`` to ``q_o[2]``, at
+1.5 ps against +1.1 ps.

LDPC core floorplan
~~~~~~~~~~~~~~~~~~~

``abj_ldpc_core`` holds 124 macros and carries 14,745 port bits, most of them
the turbo decoder's override buses into the pool, landing and Q FIFO macros.
Its macros stand in two bands, one along the bottom edge of the core and one
along the top, each up to 110 um high, and the logic fills the open region
between them. Every macro is in R0 with its pin edge on the left, and each
column has a 14 um channel on that side. The core is placed at 28%
utilization with an aspect ratio of 0.70, which gives the bands the width
they need.

* The bottom band holds the pool. Each column holds the four banks of one lane
  group (``gen_pool[0..3].gen_macro[m]``), and the lane groups follow each
  other from the left. The bank select of a lane group then gathers its read
  data inside one column, and the write data of a lane group reaches its four
  banks inside one column.
* The rest of the bottom band and the top band hold the landing buffer, the
  edge list, the sign memory (two macros a column, lane half 0 left of lane
  half 1) and the Q FIFO (five macros a column, in bit order).

The macros block M1 to M4, so a wire crosses a macro on M5 and M7 vertically
but only on M6 horizontally. With the bands, every pin wire leaves its macro
through a channel that opens onto the logic region, and reaches it vertically.

Global routing still ends with some overflow along the band edges (2,704
tracks in the last two runs), so for this unit it hands its guides on with
the overflow left (``GLOBAL_ROUTE_ARGS`` in ``syn/config.mk``), and the
detailed router clears it. From commit ``ae6205a`` a hook removed the wires of
the nets in any violation that the detailed router left and routed them
again. It was added after one run ended with a short between two port wires,
no run since gave it a violation to work on, and commit ``a34070d`` removed
it. The last hold repair of the unit, after global routing, keeps 25 ps of
margin (see LDPC core hold margin).

These floorplans were run with ``make pnr BLOCK=abj_ldpc_core``:

.. list-table::
   :header-rows: 1

   * - Floorplan
     - Result
   * - Macros in rows across the core from the lower left, 10 um channels,
       two runs on an earlier RTL
     - 397,462 tracks of overflow after 30 rounds of global routing, nearly
       all horizontal on M6 and M4 inside the rows, where the logic between
       the rows had to cross them
   * - Bands, the banks of one lane group in four different columns, 10 um
       channels, 35% and 32% utilization
     - 260,000 to 270,000 tracks of overflow after 6 to 10 rounds, nearly all
       horizontal inside the pool band, around the columns where the bank
       select of every lane group gathered its read data from four columns
       (stopped there)
   * - Bands, one lane group a column, 10 um channels, 32% utilization
     - 10,958 tracks of overflow after 25 rounds (stopped there)
   * - Bands, one lane group a column, 14 um channels, 28% utilization
     - 6,450 tracks of overflow after 30 rounds. With the overflow handed on,
       detailed routing ended once with one short between two port wires at
       the bottom edge, and once, from the same global routing, with no
       violation, all nets routed, equivalent, and hold at BC missed by
       2.5 ps. With the hold margin it meets every rule (see Layout results)

LDPC core hold margin
~~~~~~~~~~~~~~~~~~~~~

The last hold repair of the core runs after global routing, on parasitics
estimated from the routing guides, and the extraction after detailed routing
gives lower hold slack at BC. Without a margin the core missed hold at
BC by 2.5 ps at a pool macro input fed from a port, so the margin was set to
10 ps. The next two runs of ``make pnr BLOCK=abj_ldpc_core``, both from
scratch with ``PNR_CORES=4``, are these:

.. list-table::
   :header-rows: 1

   * - Commit
     - Margin
     - Hold repair after global routing
     - Hold at BC after extraction
     - Result
   * - ``b74d864``
     - 10 ps
     - from -44.7 ps to +10.0 ps, 10,859 hold buffers
     - -5.5 ps, from ``u_cn.gen_lane[105].u_lane.post_q[0]`` to ``q_o[0]``
     - missed hold at BC. 272,318 cells, 74,929 um², setup 193.5 ps and
       835.9 ps, hold 35.2 ps at WC, 0 DRC, equivalent. Layout took
       40 minutes.
   * - ``16e09aa``
     - 25 ps
     - from -44.7 ps to +25.0 ps, 31,803 hold buffers
     - +1.1 ps, from ``u_cn.gen_lane[46].u_lane.post_q[2]`` to ``q_o[2]``
     - met every rule (see Layout results). Layout took 33 minutes.

The second repair inserted 20,944 more hold buffers, which is the growth in
cells, and the area grew by 1,925 um² while the WC setup slack fell by
4.0 ps.

We read the stored reports of both runs to find where the slack goes. Every
figure below comes from ``make pnr BLOCK=abj_ldpc_core``, on ``b74d864``
with 10 ps and on ``16e09aa`` with 25 ps. The flow log of the repair was not
stored with the reports, so the repair figures above were not read again.

.. list-table::
   :header-rows: 1

   * - Step
     - Corner and parasitics
     - ``b74d864`` (10 ps)
     - ``16e09aa`` (25 ps)
   * - End of the hold repair (flow log)
     - estimated from the global routes, corner not stored
     - +10.0 ps
     - +25.0 ps
   * - End of global routing (``5_global_route.rpt``)
     - BC, estimated from the global routes
     - +9.8 ps, ``u_sched.u_recfetch.rec_o[1588]`` to
       ``u_cn.gen_lane[99].u_lane.old_rec_q[4]``
     - +23.4 ps, ``u_sched.u_wbuf.data_q[334]`` to itself
   * - Final report (``6_finish.rpt``, ``6_figures.rpt``)
     - BC, extracted after detailed routing
     - -5.5 ps, ``u_cn.gen_lane[105].u_lane.post_q[0]`` to ``q_o[0]``,
       5 endpoints below zero
     - +1.1 ps, ``u_cn.gen_lane[46].u_lane.post_q[2]`` to ``q_o[2]``

What the reports show:

* The worst endpoints before and after detailed routing are different. At
  the end of global routing the worst path of each run stays on one clock
  leaf (leaf 491, and leaf 653 where the flop feeds itself) and passes
  through one hold buffer. After extraction the worst path of each run joins
  two flops of one check-node lane with two gates between them, and neither
  passes through a hold buffer.
* The end of global routing gives +9.8 ps and +23.4 ps as the worst BC hold
  slack over all endpoints. The two paths that end worst therefore stood at
  those figures or higher on the estimate, and lost at least 15.4 ps and
  22.2 ps to extraction. The repair added no delay to either path. The
  margin minus the final slack (15.5 ps and 23.9 ps) is only a lower bound
  on their loss, not slack that extraction took back from repaired paths.
* The reports give no sign that the margin makes the loss larger. With
  25 ps the repair buffered every endpoint that stood below 25 ps on the
  estimate, and the lane 105 path that ended worst with 10 ps is no longer
  the worst, probably because it received a buffer this time. The worst
  endpoint after extraction is then one that stood higher on the estimate
  and lost more. As far as the reports show, the margin decides only which
  endpoint ends worst.
* The data path holds little of the loss. Each worst path has three cells
  and 0.25 ps and 0.56 ps of wire delay, out of 71.3 ps and 74.2 ps, and its
  nets carry 0.5 to 2.4 fF. The flop's clock-to-output delay at BC moves by
  about 4 ps per fF (36.9 ps at 0.53 fF and 42.9 ps at 1.96 fF at the end of
  global routing). A loss of 15 ps in the data path would need more load to
  vanish than the three nets carry together, so we put a few ps at most
  there. This is an estimate, not a measurement of these paths.
* The clock moves far more. From the estimate to extraction the BC clock
  arrival at ``u_sched.b_hold_q[532]`` falls from 393.9 ps to 290.3 ps
  (293.5 ps on ``16e09aa``), and the two halves of the tree below
  ``clkbuf_1_0_0_clk_i`` fall by different amounts (table below). In both
  runs the worst path launches under ``clkbuf_2_0_0_clk_i`` (9 buffer
  levels, leaves 208 and 216) and captures under ``clkbuf_2_1_0_clk_i`` (10
  levels, leaves 1180 and 1172). The launching half has long wires at its
  top, 25.8 ps and 25.9 ps on the estimate against 13.4 ps and 14.1 ps
  extracted. The capturing half has short ones, 12.8 ps and 0.7 ps against
  7.5 ps and 0.7 ps. After extraction the launching half has therefore
  gained time on the capturing half, which takes hold slack from every path
  that runs from the first to the second. Over the top two levels the gain
  is 25.7 to 26.5 ps, of the size of the losses above.
* After extraction the capturing flop is clocked 15.3 ps and 11.8 ps after
  the launching one, and the reconvergence credit above the split gives back
  2.0 ps. Part of that skew is the timer's spread between early and late
  clock, because the platform's Liberty files give pin capacitances as
  ranges. It is present at both steps.

.. list-table::
   :header-rows: 1

   * - Two levels below ``clkbuf_1_0_0_clk_i``, BC
     - Estimate, both runs
     - Extracted, ``b74d864``
     - Extracted, ``16e09aa``
   * - Launching half, through ``clkbuf_2_0_0_clk_i`` and
       ``clkbuf_3_1_0_clk_i`` (early clock)
     - 102.8 ps
     - 68.0 ps
     - 70.0 ps
   * - Capturing half, through ``clkbuf_2_1_0_clk_i`` and
       ``clkbuf_3_2_0_clk_i`` (late clock)
     - 47.9 ps
     - 39.6 ps
     - 40.8 ps

The third-level buffer of the worst paths is ``clkbuf_3_0_0_clk_i``, which
hangs on the same net as ``clkbuf_3_1_0_clk_i`` with about the same
extracted wire (14.1 ps), but it is not in the global-route reports. The five and six
lower levels of the two branches are in none of them, so the shift at the
two flops themselves cannot be summed from the stored files. Whether the
estimate errs in the length of the global routes or in the resistance and
capacitance per unit length cannot be read from them either.

The hold buffers are not what moves:

* None was removed. The finished cell counts differ by 20,944, exactly the
  difference in hold buffers, and no step after global routing removes
  cells.
* None was resized by a later step. Power recovery after the repair is
  off (``RECOVER_POWER`` is not set and the flow's default is 0), the
  detailed router does not resize cells, and the second detailed route of
  the settings of that time had no violation to work on in either run. The
  only hold buffer whose cell both reports print (``hold79817`` on
  ``rst_ni``) stays a ``BUFx2``.
* Their nets are routed differently from the estimate. The input slew of the
  hold buffers listed over the slew limit at both steps moves by -77 to
  +85 ps. No hold buffer sits on either worst path, so their wire delay does
  not set the worst figure, and the extra buffers of the second run do not
  explain its loss.
* The extra buffers changed the routed clock only a little. At the clock pins
  that both final reports show, the two runs differ by -1.6 to +4.7 ps,
  while on the estimate they agree to 0.1 ps.

Both runs also end with 23 and 20 hold-buffer inputs over the 320 ps slew
limit after extraction (29 and 25 at the end of global routing).
``scripts/pnr_report.py`` did not check slew at the time, so ``make pnr``
passed with them. The design repair after the hold repair now clears them
(see Slew, capacitance and fanout limits).

The cause is therefore not settled, although the stored reports point to the
clock tree. Two reports would decide it, and both can be made from the result
files of one run without a new layout:

* the worst BC hold paths of the two final reports, with the full clock, on
  the database at the end of global routing with its estimate and on the
  final database with its extracted parasitics, which splits the loss of the
  same path into launch clock, capture clock and data, and
* a list of the worst few hundred BC hold endpoints at both steps, which
  shows whether every large loss lies between the two halves of the tree.

Neither was made. The setting we would try next, also not run, is a hold
repair on the extracted parasitics in a hook after detailed routing, with a
small margin, followed by legalization and a detailed route of the changed
nets. Only that repair sees the routed clock,
so it would buffer the paths between the two halves that the estimate shows
as safe. Until then the 25 ps margin covers the core by 1.5 ps (1.1 ps
before the design repair after the hold repair was added), and any change
that moves the clock tree can break it.

The floorplan, placement and clock tree reports of the two runs are the same
file for file, and so is the congestion report of global routing. Global
routing stopped in the 18th of its 30 congestion rounds with 2,704 tracks of
overflow on 2,645 gcell edges, all with free tracks left, and the detailed
router ended with no violation in both runs. The removal and recovery slack
of the paths from ``rst_ni`` was 43.9 ps and 932.2 ps in the first run and
46.5 ps and 928.8 ps in the second.

Gate level
----------

``make gate`` runs the netlist of ``make synth`` in the simulator, outside CI,
with the macro models of ``rtl/macros/`` and the ASAP7 cell models without
their timing.

* ``gate_ldpc_single_cb`` and ``gate_turbo_k40_k6144`` take the inputs,
  testbench, arguments and C model of ``top_ldpc_single_cb`` and
  ``top_turbo_k40_k6144`` from their ``tests.mk`` variables. Only the line
  ``-f rtl/abj_top.f`` of the test's file list is replaced, by the package
  files, the netlist and ``dv/gate/abj_top.sv``, which gives the netlist the
  parameter list of the RTL top. Every flop starts at X. The watchdog is set
  to 100,000 cycles, about four times the 23,043 and 28,602 cycles of the RTL
  runs on ``09bef62``.
* ``gate_enc_single_cb`` does the same with ``top_enc_single_cb``, which runs
  the first job of the basic encoder cases alone (one BG1 code block at
  Z = 384 and rate 1/3, E = 25,344) after the two CODE_LOAD jobs, and compares
  the written codeword with the C model and the case generator's own encoder.
* ``gate_ldpc_single_cb_2state``, ``gate_turbo_k40_k6144_2state`` and
  ``gate_enc_single_cb_2state`` run the same jobs with the netlist in the
  simulator's two-state mode, where every flop and every macro word starts at
  a random 0 or 1 drawn from the run seed.
* ``gate_reset`` holds reset for 16 cycles with both buses idle, and fails on
  any X on the AXI4 valid and ready outputs, ``irq_o`` and the AXI4-Lite ready
  and response valid outputs in each of the 400 cycles after reset.

The top-level testbench takes each job start from the start handshake inside
the queue (``start_valid`` and ``start_ready`` of ``abj_queue``) for the
front-end model, which fails a completion without a start. The flat netlist
keeps no such signals, so the gate-level file lists define
``ABJ_GATE_NETLIST``, and ``dv/gate/abj_top.sv`` reports a start when a job
slot of ``abj_job_ctrl`` leaves its free state, with the ring and ring index
that the slot loaded. It reads these registers by their instance names in the
netlist, so a run fails to build if synthesis renames them. The report comes
half a cycle after the clock edge that took the job, and the testbench stamps
it with the cycle of that edge, as it does the handshake.

Results of the staged HARQ combiner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The runs below took the netlist of ``make synth`` with ``JOBS=2`` on
``f5e1168``, whose RTL is that of ``f03cd61``, and ran on the same commit.
The netlist is the same file as on ``f03cd61`` (SHA-256
``12b43cb16750...``), with the same figures (+15.3 ps by the layout estimate,
141,792 um² and 1,046,528 macro bits). ``gate_ldpc_single_cb`` runs its jobs
without HARQ (``ldpc_harq_off`` counts 3 and ``ldpc_harq_combine`` 0), so it
passes through ``abj_cb_ctrl`` but not through the combining pass. To run
that pass as well, ``top_harq_rv_chain`` was added as a fourth pair of
``GATE_JOBS`` on the make command line
(``gate_harq_rv_chain:top_harq_rv_chain``). The command below runs the
reset check, the LDPC job and the HARQ chain from unknown flops.
``GATE_TESTS`` names them, because without it ``make gate`` would also start
every two-state run, the one of the added pair included.

.. code-block:: sh

   make gate GATE_JOBS='gate_ldpc_single_cb:top_ldpc_single_cb \
     gate_turbo_k40_k6144:top_turbo_k40_k6144 gate_enc_single_cb:top_enc_single_cb \
     gate_harq_rv_chain:top_harq_rv_chain' \
     GATE_TESTS='gate_reset gate_ldpc_single_cb gate_harq_rv_chain'

The Makefile does not list the HARQ pair, so a plain ``make gate`` does not
run it. Each run below was made alone as its result target
(``make build/test/$(SIM_TAG)/NAME/1.result``), the HARQ run with the
``GATE_JOBS`` and ``GATE_TESTS`` above. The RTL runs of
``top_enc_single_cb``, ``top_ldpc_single_cb``, ``top_turbo_k40_k6144`` and
``top_harq_rv_chain`` at seed 1 on the same commit gave every completion at
the same cycle as the gate-level run of the same job and ended at the same
cycle:

* encoder test: 197, 235 and 1,643, as on ``f3235c2``,
* LDPC test: 190, 210, 11,122, 16,009 and 22,828, as on ``ec8d11b``,
* turbo test: 392, 573, 722, 2,514, 15,466, 23,580 and 28,367, as on
  ``f3235c2``,
* HARQ test: 247, 248, 5,677, 11,137, 16,572, 21,543, 28,746, 36,016, 43,306
  and 49,033, as on ``f03cd61``.

Run time is wall time, simulator build included, with one or two runs at a
time beside other simulation and proof jobs. Peak memory is the largest
resident size of the simulator process, as ``/usr/bin/time -v`` reports it.

.. list-table::
   :header-rows: 1

   * - Test
     - Start
     - Result
     - Cycles
     - Run time
     - Peak memory
   * - ``gate_reset``
     - X
     - passes, every control output known in each cycle
     - 16 in reset, 400 after
     - 3 s
     - 1.1 GiB
   * - ``gate_enc_single_cb``
     - X
     - passes, 3 completions and 3,168 written bytes equal to the C model,
       the codeword equal to the reference encoder, DECODE_CYCLES 1,325
     - 1,859
     - 31 s
     - 2.4 GiB
   * - ``gate_ldpc_single_cb``
     - X
     - passes, 5 completions and 2,298 written bytes equal to the C model
     - 23,030
     - 104 s
     - 2.0 GiB
   * - ``gate_turbo_k40_k6144``
     - X
     - passes, 7 completions and 2,324 written bytes equal to the C model
     - 28,573
     - 121 s
     - 2.0 GiB
   * - ``gate_harq_rv_chain``
     - X
     - passes, 10 completions and 41,416 written bytes equal to the C model,
       six combined jobs (``ldpc_harq_combine``)
     - 49,246
     - 235 s
     - 2.4 GiB
   * - ``gate_enc_single_cb_2state``
     - random, seed 1
     - not finished, stopped during its build for memory
     - none
     - 9.4 min
     - 7.4 GiB

We gave ``gate_enc_single_cb_2state``, the shortest two-state run, a limit
of 7.3 GiB of resident memory, because the machine was shared with other
jobs. Its simulator process held 4.7 GiB for the first nine minutes of the
build, then reached 7.4 GiB within one second, and the run was stopped there
before its first cycle. Earlier two-state runs peaked at 11.9 to 15.0 GB (see
Results of the release). ``gate_ldpc_single_cb_2state`` and
``gate_turbo_k40_k6144_2state`` build the same netlist in the same mode, so
they were not started. The last two-state results are those of ``f3235c2``
(encoder) and of the release (LDPC and turbo), below. ``make gate`` as a
whole was therefore not run.

The same netlist ran ``gate_reset``, ``gate_ldpc_single_cb`` and
``gate_harq_rv_chain`` on ``f03cd61`` as well, with the same cycles, in 6 s,
122 s and 215 s.

The netlist of ``ec8d11b`` ran the same three tests (``doc/verification.rst``,
Runs of the faster HARQ combining pass). The tables below are of earlier
netlists.

Results with the encoder
~~~~~~~~~~~~~~~~~~~~~~~~

The runs below took the netlist of ``make synth`` on ``f3235c2`` (SHA-256
``00b04213e049...``) and ran on the same commit as
``make build/test/$(SIM_TAG)/NAME/1.result``. The RTL runs of
``top_enc_single_cb``, ``top_ldpc_single_cb`` and ``top_turbo_k40_k6144`` at
seed 1 on the same commit gave every completion at the same cycle as the
gate-level run of the same job (197, 235 and 1,643 for the encoder test, 190,
210, 11,122, 16,009 and 22,828 for the LDPC test, and 392, 573, 722, 2,514,
15,466, 23,580 and 28,367 for the turbo test). Run time is wall time,
simulator build included, one run at a time beside layout jobs.

.. list-table::
   :header-rows: 1

   * - Test
     - Start
     - Result
     - Cycles
     - Run time
   * - ``gate_reset``
     - X
     - passes, every control output known in each cycle
     - 16 in reset, 400 after
     - 11 s
   * - ``gate_enc_single_cb``
     - X
     - passes, 3 completions and 3,168 written bytes equal to the C model,
       the codeword equal to the reference encoder, DECODE_CYCLES 1,325
     - 1,859
     - 33 s
   * - ``gate_ldpc_single_cb``
     - X
     - passes, 5 completions and 2,298 written bytes equal to the C model
     - 23,030
     - 2.7 min
   * - ``gate_turbo_k40_k6144``
     - X
     - passes, 7 completions and 2,324 written bytes equal to the C model
     - 28,573
     - 3.3 min
   * - ``gate_enc_single_cb_2state``
     - random, seed 1
     - passes, 3 completions and 3,168 written bytes equal to the C model,
       the codeword equal to the reference encoder
     - 1,859
     - 21 min

A first run of ``gate_enc_single_cb_2state`` was killed by the machine's
out-of-memory handler at 12.7 GB when a CI run started beside it. The run in
the table was made later beside the end of that CI run.

``gate_ldpc_single_cb_2state`` and ``gate_turbo_k40_k6144_2state`` were not run on this netlist, because they
took 81 and 107 minutes on the release. Their last results are those of the
release below. ``make gate`` as a whole was therefore not run, only its runs
one by one.

Results of the release
~~~~~~~~~~~~~~~~~~~~~~

Every run took the netlist of ``make synth`` of commit ``09bef62``
(SHA-256 ``a9eb5f32332e...``, the same file as on ``fef0fa6``) and ran as
``make build/test/$(SIM_TAG)/NAME/1.result``, the five runs of ``make gate``.
Two fresh clones of ``09bef62`` each ran ``make synth`` and gave the same
netlist. One ran the two two-state runs one after the other, the other the
three runs from unknown flops. The RTL runs of ``top_ldpc_single_cb`` and
``top_turbo_k40_k6144`` at seed 1 in the CI run of the same commit gave every
completion at the same cycle as each gate-level run (166, 195, 11,109, 15,996
and 22,834 for the LDPC test, and 420, 613, 772, 2,538, 15,474, 23,593 and
28,399 for the turbo test) and ended at the same cycle. These cycles are also
those of the runs on ``3786cf2`` and ``fef0fa6``.

A two-state run needs more memory than the others. By samples every minute,
the turbo run peaked at 11.9 GB of resident memory in its first 15 minutes
and then held 7.7 GB, and the LDPC run peaked at 12.9 GB and then held
7.7 GB as well. On ``b51cebc`` they had peaked at 15.0 GB (turbo) and
12.4 GB (LDPC).

Run time is wall time, simulator build included, on a machine of eight cores
shared with layout and CI jobs, so the runs took longer than on an idle
machine. The two-state runs were given the highest priority on the machine.

.. list-table::
   :header-rows: 1

   * - Test
     - Start
     - Result
     - Cycles
     - Run time
   * - ``gate_reset``
     - X
     - passes, every control output known in each cycle
     - 16 in reset, 400 after
     - 9 s
   * - ``gate_ldpc_single_cb``
     - X
     - passes, 5 completions and 2,298 written bytes equal to the C model
     - 23,043
     - 120 s
   * - ``gate_turbo_k40_k6144``
     - X
     - passes, 7 completions and 2,324 written bytes equal to the C model
     - 28,602
     - 163 s
   * - ``gate_ldpc_single_cb_2state``
     - random, seed 1
     - passes, 5 completions and 2,298 written bytes equal to the C model
     - 23,043
     - 81 min
   * - ``gate_turbo_k40_k6144_2state``
     - random, seed 1
     - passes, 7 completions and 2,324 written bytes equal to the C model
     - 28,602
     - 107 min

From unknown flops
~~~~~~~~~~~~~~~~~~

On the earlier RTL both job tests hung from unknown flops, for two reasons
that the RTL simulation does not show, because an ``if`` on an X condition
takes its else branch there.

* The macro owner select of ``abj_dispatch`` (``turbo_sel_o``) turned X at
  cycle 9, right after reset, and never recovered. While the dispatch queue
  of ``abj_job_ctrl`` was empty, the descriptor it presented was ``desc_q``
  of a slot, which has no reset, and ``abj_dispatch`` handed the macros over
  to the engine that this descriptor's opcode named whenever no job was
  open. Once the select was X, the owner match that decides the next
  hand-over was X too. At cycle 238, when the first LDPC job was presented,
  ``dec_start_ready_o`` was X, and the dispatch pointers, the slot states,
  ``open_q`` of ``abj_dispatch`` and the loader addresses followed. In silicon
  the select would take a power-up value and the first job would cost one
  hand-over cycle. ``abj_job_ctrl`` now resets ``opcode_q`` and presents it as
  the opcode byte, and ``abj_dispatch`` asserts that the presented opcode is
  known after reset.
* In the first iteration of a code block the old check-node record is zero,
  and the sign read from the sign memory only scales that zero. The sign
  memory is unwritten before the first code block, so its read is X, and the
  negation logic of the netlist turned the zero into X where the RTL's select
  keeps it zero. All 128 lanes of ``abj_cn_array`` went X at cycle 2,131. This
  X has no effect in silicon. ``abj_ldpc_sched`` now forces the signs of the
  first iteration to zero, as it already did the record.

Earlier still, ``no_table_job_q`` of ``abj_job_ctrl`` loaded an unwritten
entry of the dispatch queue on every cycle. The entries are now reset, and
the register loads only with a no-table completion.

``make gate GATE_XPROBE=1`` adds a probe, written by ``dv/gate/xprobe.py``
from the netlist, that prints the first cycle at which each flop turns X after
being known, for the first 400 such flops. ``GATE_XPROBE_SKIP`` takes a
regular expression of flop names to leave out. The probe only prints, so a run
passes or fails as it would without it. To find why a flop turned X, we
printed the nets of its input cone at the cycle before and followed the X
inputs back to the flops and macro outputs that carry them.

Flops that turn X after being known
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The probe still names flops that turn X after being known in the passing
runs: the lane modes, segment reach and input head of rate recovery
while idle (loaded from registers without reset), the read data head of the
DMA, the turbo input registers while the LDPC engine owns the macros, and
lane signs from cycle 3,446. The stored logs of the last gate-level runs were
made without the probe, so we took the groups from the list above and matched
them to flop names of the netlist. The read data head of the DMA can be
either of two heads of the read path, so both were traced. We then traced
each group in the RTL to every register, valid, handshake, address and
output it can load.

Every group is read only under a qualifier that is known from reset on and
is deasserted whenever the value can be X. None of them can reach a
decision, and no RTL fault was found. The RTL simulation shows the same X
values, because all of these registers are loaded without reset or from a
read of an unwritten word. The gate-level runs were not repeated for this.

.. list-table::
   :header-rows: 1

   * - Group
     - Flops
     - X while
     - Read only under
   * - Rate recovery lane modes
     - ``mode_q`` of ``abj_rr_input``
     - from reset to the first code block, because they follow ``qm_q`` of
       ``abj_rate_rec``, which loads only with a code block
     - a taken beat (``take`` with ``drain_i`` low). A beat comes only for an
       outstanding read (``no_beat_when_idle_a``), and ``mode_q`` is known by
       the cycle in which the block's first read request is offered.
   * - Rate recovery input head
     - ``head_q`` of ``abj_rr_input``
     - while the input FIFO is empty, when it follows the beat on the input
     - ``head_valid_o`` (FIFO count not zero), which rises at the same clock
       edge at which ``head_q`` takes the beat. ``abj_rr_pass`` reads the head
       only under ``pass_fire``, which contains it.
   * - Rate recovery segment reach
     - ``need_q`` of ``abj_rr_pass``
     - while idle before the first setup, because it reloads from the setup
       outputs, which have no reset
     - ``pass_fire`` with the stream active. ``need_q`` reloads in the
       ``StPassInit`` cycle, one cycle before the pass can fire.
   * - DMA read buffer list head
     - ``head_q`` of ``abj_dma_rd``
     - after a client's last landed beat is popped, when it follows the link
       of that beat, which is never written
     - a pop of that client (``pop_valid`` and ``pop_hit``), which needs a
       landed beat (``count_q`` not zero) in the same cycle. The head of a
       non-empty list is the slot of a push into an empty list or a link
       written behind a live tail.
   * - DMA record head
     - ``head_q`` of ``abj_dma_rd_out``
     - while no burst record waits, when it follows the record input
     - a selected beat of that client without flush, which needs a valid head
       (``record_empty`` low). A flush takes no field of the record, and the
       realign stage reads ``s1_offset`` only without flush.
   * - Turbo inputs
     - ``f3_in_q`` and ``f3_ls_q`` of ``abj_turbo_core``
     - whenever the pool read data is not a turbo read, which includes all of
       the time that the LDPC engine owns the macros
     - ``siso_in_valid`` (``f3_valid_q`` and not ``f3_pass_q``), under which
       alone the SISO lanes load their inputs, and the pass write of column 3
       (``f3_valid_q`` and ``f3_pass_q``). ``f3_valid_q`` is the reset fetch
       valid three cycles late, and the turbo engine fetches only in its own
       job. The read rows go to the macros only with their enables.
   * - Lane signs
     - ``sign_q`` of ``abj_cn_lane``
     - at degree-1 edges from the second iteration on, because those edges
       never write the sign memory (``sign_we_o`` is low for them)
     - the Q stage of a core edge (``q_load_i`` with ``q_deg1_i`` low). The
       edge kind is loaded with the same accept as the sign, and a degree-1
       edge takes its sign from the record and the posterior instead.

That the lane signs turn X at cycle 3,446 because of degree-1 sign reads is
our reading of the RTL. It fits a read in the second iteration of the first
code block, but it was not confirmed against the netlist.

Unknown-value checks
~~~~~~~~~~~~~~~~~~~~

``dv/common/abj_xcheck.sv`` holds one assertion per consumer, bound into the
RTL modules above and into the sign memory write of ``abj_ldpc_sched``. It is
listed in ``dv/top/top_tb.f``, so every top-level test runs it. Wherever the
qualifier is asserted, the value must be known (``!$isunknown``). The lane
modes are checked themselves, because in the RTL an ``if`` on an X mode takes
its else branch and leaves the beat's counts known. ``make gate`` leaves the
file out, because the netlist has none of these modules.

At the end of a run each check prints an ``xcheck:`` line with the number of
qualifier cycles on which the value was taken and the number of cycles with
the qualifier deasserted and the value X, both summed over lanes, streams and
clients. A check can fail only in the simulator, because Verilator runs two
states, where ``$isunknown`` is never true. These runs of
``make build/test/$(SIM_TAG)/NAME/1.result`` passed with the checks in:

.. list-table::
   :header-rows: 1

   * - Check
     - ``top_ldpc_single_cb``
     - ``top_turbo_k40_k6144``
     - ``top_random``
     - ``top_harq_rv_chain``
   * - Rate recovery lane modes
     - 1,892 taken, 889 X
     - 0 taken, 28,592 X
     - 2,004 taken, 1,500 X
     - 504 taken, 957 X
   * - Rate recovery input head
     - 1,986 taken, 936 X
     - 0 taken, 28,593 X
     - 3,948 taken, 1,566 X
     - 763 taken, 1,023 X
   * - Rate recovery segment reach
     - 4,784 taken, 118,012 X
     - 0 taken, 228,736 X
     - 6,136 taken, 1,374,900 X
     - 1,416 taken, 248,354 X
   * - DMA read buffer list head
     - 2,019 taken, 48,293 X
     - 1,766 taken, 86,035 X
     - 15,299 taken, 80,787 X
     - 2,232 taken, 73,942 X
   * - DMA record head
     - 2,019 taken, 47,205 X
     - 1,766 taken, 85,997 X
     - 15,299 taken, 46,543 X
     - 2,232 taken, 57,985 X
   * - Turbo SISO inputs
     - 0 taken, 23,034 X
     - 18,817 taken, 9,506 X
     - 30,086 taken, 255,792 X
     - 0 taken, 50,273 X
   * - Lane signs at a core edge
     - 1,673,088 taken, 756,992 X
     - 0 taken, 3,659,904 X
     - 10,081,024 taken, 7,490,560 X
     - 2,308,352 taken, 1,679,744 X
   * - Sign memory writes
     - 13,071 taken, 2,115 X
     - 0 taken, 28,593 X
     - 78,758 taken, 1,987 X
     - 18,034 taken, 1,666 X

On commit ``77772f8``, 60 top-level tests also passed at seed 1 under the
simulator with the checks in, and the qualifier of every check was asserted
in them. The top-level tests added after that commit run the checks in every
``make test``, but their qualifier counts were not read.

The four tests above pass under Verilator with the checks built in
(``make build/test/verilator/NAME/1.result``), which shows only that they
compile and hold there.

To show that the checks can fail, we applied each of the deliberate test bugs
below to a scratch copy of the repository, never committed, and ran one test.

.. list-table::
   :header-rows: 1

   * - Deliberate test bug
     - Test
     - Result
   * - ``abj_rr_input`` takes Qm from a copy of ``qm_q`` loaded in
       ``StPassInit``
     - ``top_ldpc_single_cb``
     - fails on ``lane_modes_known_a``, the only assertion to fail. The
       first job then decodes wrong, and the comparison with the C model
       fails too.
   * - ``need_q`` of ``abj_rr_pass`` reloads while idle only, not at the
       start of a pass
     - ``top_ldpc_single_cb``
     - fails on ``stream_known_a`` and the existing pass checks, then the
       watchdog
   * - ``head_q`` of ``abj_dma_rd`` ignores a push into a one-beat list that
       is popped in the same cycle
     - ``top_ldpc_single_cb``
     - fails on ``pop_slot_known_a`` and ``pop_landed_a`` with the read
       buffer's address checks, then the watchdog
   * - the select of ``abj_dma_rd_out`` takes a client without a valid head
     - ``top_ldpc_single_cb``
     - fails on ``select_known_a``, ``record_known_a`` and
       ``realign_known_a`` with the arbiter and pop checks, then the watchdog
   * - ``abj_turbo_core`` no longer zeroes the a-priori input of the first
       half-iteration
     - ``top_turbo_k40_k6144``
     - fails on ``siso_in_known_a`` with the SISO's extrinsic and beta checks
   * - ``abj_ldpc_sched`` no longer zeroes the signs of the first iteration
     - ``top_ldpc_single_cb``
     - fails on ``sign_known_a`` alone. All three jobs decode equal to the C
       model, so without the check the RTL run passes. This is the fault that
       the gate-level run found earlier.

Run time
~~~~~~~~

The simulator builds the four-state testbench with the netlist in about a
minute and then runs about 100 cycles per second while the LDPC core decodes,
and about 70 per second over the turbo test (measured with the probe on, on
the earlier RTL with the changes above applied). A run whose control has
gone X runs faster, because few nets toggle. The two-state build takes
about 13 minutes and 8 to 9 GB of memory, and ``gate_ldpc_single_cb_2state``
ran 22,900 cycles in 2,973 s after it, about 7.7 cycles per second, so a
two-state job test takes about an hour.
``GATE_TIMEOUT`` stays at 14,400 s per run.
