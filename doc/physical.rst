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
   * - Total
     -
     -
     - 128
     - 988,544

The specification limits SRAM to under 1,048,576 bits per instance. The Q FIFO
takes 26 macros because its entry holds the tag, edge position, three flags,
128 hard bits and 128 posteriors of 8 bits.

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

The top level holds both decoders, so ``make synth`` synthesizes it whole.
Cell areas are at the slow corner and include the macros. The figures of the
LDPC core alone were taken before it was connected, with the same rules and
``SYN_TOPS=abj_ldpc_core``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Target
     - Make target
   * - ``abj_top`` cell area
     - 125,795 um², including 128 macros
     -
     - ``make synth``
   * - ``abj_ldpc_core`` cell area
     - 63,358 um², including 124 macros
     -
     - ``make synth``
   * - SRAM per instance
     - 988,544 bits
     - under 1,048,576 bits
     - ``make synth``
   * - Setup slack at WC, layout estimate
     - 28.6 ps (``abj_top``), 3.1 ps (``abj_ldpc_core`` alone)
     - 0 ps or more
     - ``make synth``
   * - Setup slack at WC, before repair
     - -271.6 ps at 802 endpoints (``abj_top``), 20.4 ps (``abj_ldpc_core``
       alone)
     -
     - ``make synth``
   * - Row shifter and turbo networks against plain rotator
     - 1,285 um² and 56 um² against 935 um², ratio 1.435
     - 1.5 or less
     - ``make area``
   * - ``abj_ldpc_shift`` layout
     - 1,506 um² at 47% utilization, no router DRC violation, no setup or
       hold violation at WC and BC, worst setup slack 142 ps
     - no violation
     - ``make pnr BLOCK=abj_ldpc_shift``
   * - ``abj_ldpc_shift`` routed netlist against RTL
     - equivalent
     - equivalent
     - ``make pnr BLOCK=abj_ldpc_shift``
   * - ``abj_top`` layout
     - 353 router DRC violations left, see below
     - no violation
     - ``make pnr BLOCK=abj_top``

Synthesis trades spare time for area, so the estimated slack is close to zero
by design. The slack before repair has no buffers on wide nets, and we list
where it is negative, because these paths are the first to fail after layout.

The LDPC core had 5,187 endpoints with negative slack before repair, down to
-353.6 ps, from the output-pass request into the pool macros and the
scoreboard. They were closed in the RTL, with the clock and the constraints
unchanged:

* The core registers the output-pass request before it reaches the pool
  address arithmetic. An output-pass read is answered two cycles after it is
  accepted, and one is accepted every other cycle.
* The scoreboard mark of the issuing row, the prefetch marks and the
  write-buffer fill count are kept in registers beside the mark table, and
  assertions compare them with it every cycle.
* The room check of the write buffer reads one counter register instead of
  adding up the valid bits.

After these changes the core has no endpoint with negative slack before
repair. Its worst path, at 20.4 ps, runs from the record count of
``abj_cn_array`` into the pool write data. The margin is thin, and it comes
from two runs of the same netlist.

With both decoders in it, the top level had 2,179 endpoints with negative
slack before repair, down to -466.9 ps. The worst of them ran through the
64-bit CRC steps of the output pass, the packer and the turbo output, where
the unrolled bit loop left an XOR chain 64 levels deep. ``abj_crc`` now
computes each remainder bit as the parity of a fixed set of remainder and data
bits, built at elaboration, so synthesis sees balanced XOR trees. That left
802 endpoints, down to -271.6 ps:

.. list-table::
   :header-rows: 1

   * - Instance
     - Endpoints
     - Worst slack
   * - ``u_ldpc.u_rate_rec`` (pass loop, input FIFO to slot buffers, divider)
     - 742
     - -271.6 ps
   * - ``u_dma.u_rd`` (read output)
     - 24
     - -151.3 ps
   * - ``u_dma.u_wr`` (write data order queue)
     - 32
     - -141.4 ps
   * - ``u_ldpc.u_core``
     - 4
     - -80.1 ps

The full top has not been laid out with the decoders in it. The layout notes
below are from the front end and DMA alone.

The top level does not close in layout yet. Detailed routing leaves 353
violations (cut spacing and end-of-line keep-out on M4, M5 and V6), most of
them in one area near the right edge of the core, so the flow stops before its
final report and the equivalence check does not run. Hold repair already
reaches its buffer limit at clock tree synthesis. Two netlists from earlier
steps of the changes below routed without DRC violations. One of them had no
setup or hold violation and the other missed hold at 64 endpoints, so the
result moves with small netlist changes.
An earlier run that reached the equivalence step stopped there, because the
reference netlist is read without the register-file macros of the DMA read
buffer. ``abj_ldpc_shift`` and ``abj_crc`` have no macros. The LDPC core has
not been laid out.

Top-level paths
---------------

Four groups of top-level paths missed the clock before repair, by up to
124.9 ps. They were fixed in the RTL, with the clock and the constraints
unchanged:

* The read buffer slot of an R beat is the lowest free slot of a 128-bit map.
  ``abj_dma_rd`` finds it with a tree of pairwise picks instead of a linear
  search, which was the longest chain in front of the slot decode.
* The room check of the AR arbiter compares two down-counters (beats not
  reserved, and the client's remaining share) straight from their registers.
* Granted read bursts wait in a two-entry AR queue. A grant only needs the
  second entry free, so ARREADY, which carries 30% of the period as input
  delay, no longer reaches the arbiter and the reservation counters.
* A burst never crosses a 4 KB page, so ``abj_dma_split`` adds the taken beats
  to the offset within the page alone. The page number or its increment is
  picked by the carry of that add. The count of beats left is split in the
  same way at the width of a burst length.
* The descriptor and completion addresses in ``abj_queue_fetch`` and
  ``abj_cpl`` use the same split around the ring offset.
* ``abj_regs`` checks a CPL_CONS write against the strobe-merged register
  value directly, not through the register read multiplexer.

The last two were not among the failing paths at first. Once the DMA paths
were fixed, synthesis spent their spare time on area, and in that run they
ended between -41.9 ps and 3.4 ps.

After these changes ``make synth`` reports no top-level endpoint with negative
slack before repair. Two endpoints still keep less than 10% of the period, at
223.6 ps and 247.4 ps. Both are ``slot_state_q`` of ``abj_queue_fetch``, fed by
the response fields of a returning descriptor beat, which leave the output
queue of the DMA read path through its read pointer. The pointer fans out to
every bit of the queue, and that fan-out takes most of the path. The next group
is the room counters of ``abj_dma_rd`` at 252.7 ps.

Synthesis spends spare time on area, so the slack of a path before repair
also moves when unrelated logic changes. One DMA path moved by 366 ps after a
change in ``abj_queue_fetch`` alone. The layout estimate of the top level
stayed positive in every run.
