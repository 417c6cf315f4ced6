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

``abj_ldpc_sched`` breaks this rule at present. Its D stage keeps using the
edge-list word while it stalls, and its B stage keeps offering the pool word to
``abj_cn_array`` while it stalls, also across write-backs to the same bank. With
the macro models every ``ldpc_core`` test fails, in the simulator on X and in
Verilator on wrong iteration counts or on the stall assertion of
``abj_cn_array``. With models whose output holds through idle cycles
and writes, the four of them that we ran (``bg1``, ``z36``, ``deg1``, ``order``)
pass again, and holding through idle cycles alone still fails ``bg1``.

Two details of the platform's behavioural Verilog are not copied into the
models. Its write ORs the new word into the old one, which no Liberty function
states, and its ``fakeregfile`` model has a single address port, while the
Liberty and LEF views have separate read and write ports with their own
clocks.

Results
-------

The LDPC core is synthesized on its own until the top level instantiates it,
and its SRAM is added to that of the top. Cell areas are at the slow corner
and include the macros.

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
     - Target
     - Make target
   * - ``abj_top`` cell area
     - 6,314 um², of which 1,101 um² in 4 macros
     -
     - ``make synth``
   * - ``abj_ldpc_core`` cell area
     - 61,700 um², of which 39,293 um² in 124 macros
     -
     - ``make synth``
   * - SRAM per instance
     - 988,544 bits
     - under 1,048,576 bits
     - ``make synth``
   * - Setup slack at WC, layout estimate
     - 18.7 ps (``abj_top``), 2.9 ps (``abj_ldpc_core``)
     - 0 ps or more
     - ``make synth``
   * - Setup slack at WC, before repair
     - -124.9 ps (``abj_top``), -663.6 ps (``abj_ldpc_core``)
     -
     - ``make synth``
   * - Row shifter against plain rotator
     - 1,285 um² against 935 um², ratio 1.375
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

The shifter ratio covers the LDPC row shifter alone, because the turbo
networks are not built yet.

Synthesis trades spare time for area, so the estimated slack is close to zero
by design. The slack before repair has no buffers on wide nets. We still list
where it is negative, because these paths are the first to fail after layout.

.. list-table::
   :header-rows: 1

   * - Unit
     - Start
     - End
     - Endpoints
     - Worst slack
   * - ``abj_ldpc_core`` output pass
     - input ``out_chunk_i``
     - address, enables and write data of the 64 pool macros
     - 4,672
     - -663.6 ps
   * - ``abj_ldpc_scoreboard``
     - input ``out_chunk_i``
     - ``marked_q``
     - 512
     - -338.3 ps
   * - ``abj_ldpc_sched``
     - input ``out_chunk_i``
     - ``b_q_q``
     - 2
     - -68.1 ps
   * - ``abj_dma_rd``
     - ``free_q``
     - ``free_q``, ``resp_q``, ``head_q``, ``next_q``, ``tail_q`` and the
       write address of the read buffer
     - 94
     - -124.9 ps
   * - ``abj_dma_rd``, ``abj_dma_split``
     - ``reserved_q``
     - ``beat_addr_q`` of the read splitters
     - 5
     - -119.6 ps
   * - ``abj_dma_wr``, ``abj_dma_split``
     - ``beat_addr_q``
     - ``beat_addr_q`` of the write splitters
     - 2
     - -84.7 ps
   * - ``abj_queue_fetch``
     - ``pick_ring_q``
     - ``req_q``
     - 1
     - -16.8 ps

The pool paths start at a port that carries 30% of the period as input delay
and run through the row address arithmetic into 16 macros of each bank. The
full lists are in ``build/synth/<top>.failing`` after ``make synth``.

Only ``abj_ldpc_shift`` has been placed and routed so far besides ``abj_crc``.
The top level and the LDPC core have not been laid out.
