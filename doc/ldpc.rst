LDPC decoder core
=================

``abj_ldpc_core`` decodes one code block at a time with layered offset
min-sum, following the interface specification, section "LDPC decoding". It
contains the edge-list intake, the scheduler, the rotator, the check-node
array and the shared memories (``abj_mem``). The code-block control drives
it through three groups of ports: job setup with the edge list, the
landing-buffer handshake, and the code block with its CRC stop and output
pass. A fourth group hands the pool, the landing buffer and the Q FIFO to the
turbo decoder while the LDPC side is idle.

We use the terms of the specification: Z lifting size, C chunks per
circulant, L = Z/C lanes per chunk, M replicated lanes.

Memory layout
-------------

The pool has four row banks of 128 rows. A pool address is split into the
bank (bits 1 to 0) and the row within the bank (bits 8 to 2), so that
consecutive addresses fall into different banks.

.. list-table::
   :header-rows: 1

   * - Pool addresses
     - Content
   * - col·C + chunk, for every block column
     - Core columns hold 8-bit posteriors, rewritten in place. Degree-1
       columns hold channel LLRs sign-extended to 8 bits and are never
       written. Columns 0 and 1 start at 0.
   * - cols·C + 2n and cols·C + 2n + 1
     - record of sub-layer n (n = layer·C + chunk in decode order)

At BG1 and Z = 384 this uses 204 column rows and 276 record rows. The sign
memory holds one R sign per core edge and lane at row position·C + chunk,
where position is the edge's place in the decode order.

The landing copy at code-block start writes every column row, with zero rows
for columns 0 and 1 and for columns the loader did not land. It owns the pool
while it runs, and the decoder starts after it. The copy empties the landing
buffer, so the loader can land the next block during the decode.

Frame offsets
-------------

Each core row keeps a frame offset λ (7 bits, in a 128-entry table indexed by
the pool address). The intake reduces every shift to s = V mod Z and stores it
as sq = floor(s/C) and sr = s mod C, so that the scheduler needs no divider.
Check chunk c of a layer reads row (c + sr) mod C of the edge's column with
frame f = (sq + carry) mod L, where the carry is set when c + sr reaches C.
The rotation is q = (f − λ) mod L. At issue λ becomes f. The output pass uses
q = (L − λ) mod L. Degree-1 rows keep λ = 0.

The rotator computes out[i] = in[(i + q) mod M] for lanes below M.

Pipeline
--------

The scheduler issues one edge per cycle through four stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - F
     - edge-list read at the layer's first position plus the edge index
   * - D
     - pool address (the entry's col·C plus the chunk row), frame, sign-memory
       row and record address from the entry
   * - I
     - scoreboard check, λ look-up, rotation amount, pool and sign read
   * - B
     - pool data (sign-extended for a degree-1 row at four chunks) through
       the rotator into the check-node array, with the prefetched record on
       the first edge of a sub-layer

F to I sit in ``abj_ldpc_fetch``. The check-node array returns the same
edges in the same order for the write phase. The write phase of a sub-layer
overlaps the read phase of the next ones.

The RAM macros return X in a cycle without an access, so a stage that waits
keeps its read data in a register. The D stage keeps its edge entry, and a B
stage held by the check-node array keeps its pool row and sign row (1,152
flops). Every other reader takes RAM data in the cycle after
the read.

Hazards and the write buffer
----------------------------

A scoreboard bit per pool row (``abj_ldpc_scoreboard``) is set when a core
row is issued and when the last edge of a sub-layer is issued (for its two
record rows). The bit clears when the row leaves the write buffer. An issue
of a marked row stalls and counts as a hazard stall. A stalled issue claims
no bank.

The scoreboard also keeps in registers the marks of the rows that the I
stage and the record prefetch will read. These are the I-stage row, loaded
from the D stage, and both rows of the next record and of the record after
it. Each register follows the marks and clears of its rows, so the issue and
prefetch decisions never wait for a look-up among the 512 marks. These
decisions drive the bank choice of the write buffer and the pool enables in
the same cycle, and with the look-up in front the path missed the clock.
Assertions compare every registered mark with the mark table in every cycle.

The mark table takes the clears of the write buffer one cycle late, from
registers. The drain choice of the buffer waits for the bank claims of the
issue decision, and the clear decode of all 512 rows behind it was the
longest path of the core. The tracking registers take each clear in its own
cycle, and a look-up of a new row compares it with the registered clears
beside the table, so no stall ends later than with an immediate clear.

The write buffer (``abj_ldpc_wbuf``) holds eight rows. It drains up to two
rows per cycle to banks that no read uses in that cycle. The row that a
stalled issue waits for goes first, and the oldest row otherwise. Rows stay
marked while they wait. Each bank has one candidate row, the awaited row or
its oldest row, chosen from registers alone. The bank claims of the reads
arrive late in the cycle, so they only pick among the four candidates and
never steer the row address or the write data of a macro. The buffer accepts a
write-phase edge only with three free slots after reserving two for every
sub-layer whose record is still to come, because the check-node array offers a
record without a handshake.

Banks
-----

Up to three reads share the four banks in a cycle: the issued edge, one row
of the next sub-layer's record, and an output-pass read. An output-pass
request is registered with its pool address and read one cycle later, so it
reaches the pool from a register rather than from the input port. The core
accepts a request every other cycle and answers each one with
``out_valid_o`` two cycles after it was accepted, before the next request is
taken.

The record prefetch (``abj_ldpc_recfetch``) starts from the second iteration
(the first one reads zero records), reads only unmarked rows, and avoids the
banks of the issued edge, of a held B stage and of an output-pass read. Its
bank counts as claimed for the write buffer whether or not an edge issues to
the same bank, because the issued edge would claim it then, so the drain
choice does not wait for the issue decision. An issue that waits for its
record, for write credits or for the check-node array counts as a bank stall.

Iteration control and stop
--------------------------

The core samples the code-block inputs (landed columns, offset, MAXIT and
the stop rules) with ``cb_start_i``. ``abj_ldpc_iter`` counts finished
sub-layers on the write side and sums the syndrome weight and the
hard-decision changes of each iteration. Without a stop rule the iterations
follow each other with no gap. With STOP_SYN or STOP_CRC the fetch halts at
each iteration end and the pipeline drains, so that the decision sees every
write of the iteration. Decoding stops at the end of an iteration on any of
these:

* Syndrome stop. The weight is 0 and no hard decision changed.
* CRC stop. ``crc_req_o`` rises, and the code-block control runs an output
  pass and answers with ``crc_done_i`` and ``crc_pass_i``.
* MAXIT is reached.

The syndrome rule is checked before the CRC, so an iteration that stops on
its syndrome asks for no CRC.

A block started with ``cb_flush_i`` is not decoded. The core waits for the
landing buffer to be committed, releases it and raises ``cb_done_o`` in that
cycle, and returns to idle without a copy. The iteration count and the
statistics keep the values of the previous block. The code-block control
flushes every block of a stopped job, whose edge list may be incomplete.

Jobs and edge lists
-------------------

The edge list sits in two single-port RAMs of 256 words, one for the job
being decoded and one for the next job. A word holds two entries in its
32-bit halves. An entry holds the row, the column, sq, sr and the column's
pool address col·C, which the intake computes so that the D stage adds only
the chunk row. The RAM has no write mask, so the intake writes each entry as
a read of the word followed by a write of the merged word, and it takes one
code-table word every other cycle.

The intake fills the RAM that the decoder does not read, together with its
own copy of the job constants (C, L, M, base graph, decoded rows and the row
degrees). The first ``cb_start_i`` after an intake that ended without an
error or an unsupported size makes that job current. The RAMs swap and the
constants are copied. The next job can therefore be set up while the last
code block of the current job decodes. The code-block control must start
every code block of the current job before it starts the intake of the next
job, and ``chunks_o`` and ``lanes_o`` give the values of the current job.

Order table checks
------------------

The intake rejects an order table with ``job_error_o`` at ``job_done_o``,
before any landing copy or decode. The code-block control completes such a
job with DESC_ERROR.

.. list-table::
   :header-rows: 1

   * - Fault
     - Detected
   * - index at or above the edge count
     - while the order table is read
   * - repeated edge
     - while the order table is read
   * - edge of a row that is not decoded
     - when the code table arrives (edge placed but not decoded)
   * - missing edge of a decoded row
     - when the code table arrives (edge decoded but not placed)
   * - edges of one row not contiguous
     - in the layer scan after the code table

Four chunks
-----------

Z = 320 and 352 use C = 4 with L = 80 or 88. Every column in the pool would
take 272 column rows and 368 record rows at BG1, more than the 512 rows of
the pool, and 264 landing rows, more than the 256 of the landing buffer. At
four chunks at most 88 of the 128 lanes are used, so both overflows go into
unused lanes, and these sizes load the next block during the decode like
every other size.

.. list-table::
   :header-rows: 1

   * - Rows
     - Address
     - Macros
   * - core column col (col < 26 at BG1, 14 at BG2)
     - col·4 + chunk
     - all
   * - record of sub-layer n
     - core_cols·4 + 2n and core_cols·4 + 2n + 1
     - all of the first row, 0 to 5 of the second
   * - degree-1 row r of column col
     - core_cols·4 + 2m + 1 with m = (col − core_cols)·4 + r
     - 6 to 15, six bits per lane

The second record row holds lanes 64 to 87, which fill its first six macros.
The degree-1 row is stored there as 6-bit values from bit 384 up (528 bits at
L = 88). At BG1 this takes 104 column rows and 368 record rows, and the 168
degree-1 rows share the first 168 records. The sign memory needs
316·4 = 1,264 of its 1,280 rows.

The decoder never writes macros 6 to 15 of a second record row at four
chunks. The write buffer marks those rows when the record arrives, and the
pool mux drops the write enable of the upper macros for them. A degree-1 edge
is issued like a core edge. It reads the record row of its slot, claims that
bank, and waits on the scoreboard if the record row is still marked. The B
stage sign-extends the six-bit values before the rotator. An output-pass read
of a degree-1 column works the same way.

The landing copy at code-block start reads every landed row. Core rows are
written sign-extended to their pool row. Degree-1 rows are written as they
are into their record row, and the copy runs four columns past the last one,
so that the records of the four layers without a degree-1 column also hold
zeros there.

The landing buffer keeps the loader's row numbering (col − 2)·4 + chunk, up
to 263 at BG1, with ``land_four_i`` set. A row at four chunks is nine slices
of 64 bits. Row r keeps its slices rotated by 3·(r mod 4) macros, so the
three free macros of a row change with r mod 4. Row 256 + o places slices
3j to 3j + 2 into the free macros of row 4o + 1 + j, for j = 0 to 2. Every
row is therefore one access, and only the macros of the row are written.
Read data comes back in slice order with slices 9 to 11 at zero.

Measured utilization
--------------------

The requirement is edge updates in at least 85 % of decode cycles at BG1,
Z = 384, all 46 layers and no early stop. The core tests measure it over
three iterations.

.. list-table::
   :header-rows: 1

   * - Order
     - Decode cycles
     - Edge cycles
     - Hazard stalls
     - Bank stalls
     - Utilization
     - Measured by
   * - row order
     - 3,239
     - 2,844
     - 263
     - 120
     - 87.8 %
     - ``make test TESTS=ldpc_core_util``
   * - order table ("late")
     - 3,160
     - 2,844
     - 186
     - 118
     - 90.0 %
     - ``make test TESTS=ldpc_core_util_order``

At the top level, ``make test TESTS=top_ldpc_utilization`` runs two such
blocks, of four and six iterations, and fails when either is below 85 %. The
lower of the two gave 87.3 %, a figure recorded with commit ``0d86e8c``.

Landing read port and shared memories
-------------------------------------

The loader reads landing rows back for read-modify-write through its own
port, one cycle after ``land_re_i``. It never reads and writes in the same
cycle.

While ``turbo_sel_i`` is 1 the turbo decoder drives the macros directly, and
the LDPC side must be idle. The macro count and sizes are those of the LDPC
decoder.

.. list-table::
   :header-rows: 1

   * - Port
     - Macros
     - Mapping
   * - ``turbo_pool_req_i``, ``turbo_pool_rdata_o``
     - 64 pool macros of 128 × 64
     - macro m is bank m/16 and 64-bit slice m mod 16, addressed by bits 6 to 0
   * - ``turbo_land_req_i``, ``turbo_land_rdata_o``
     - 12 landing macros of 256 × 64
     - macro g holds bits 64g to 64g + 63 of a landing row, whose lane i
       sits in bits 6i to 6i + 5
   * - ``turbo_qf_req_i``, ``turbo_qf_rdata_o``
     - Q FIFO register file, 32 words
     - the low 1,152 bits of each entry, and a write clears the bits above

Read data returns one cycle after the read. A read of a register-file word
written in the same cycle returns X, as for the LDPC side. Assertions check
that the LDPC side makes no access to a shared macro while
``turbo_sel_i`` is 1, and that every single-port macro of the pool and the
landing buffer sees at most one access per cycle from all its clients. The
edge-list RAMs have no such check. Each takes its port from a multiplexer in
``abj_mem`` (``gen_edge``), selected by ``edge_next_i``, so in any cycle it
serves either the intake or the scheduler.

Core tests
----------

Each test is registered in ``dv/ldpc_core/tests.mk`` and compares every code
block with the reference model: iterations, syndrome weight and all hard
decisions read through the output pass. The testbench changes the
code-block inputs right after each start, so every test also checks that
they are sampled.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``ldpc_core_bg1``, ``ldpc_core_bg2``, ``ldpc_core_z36``
     - one code block each, syndrome stop
   * - ``ldpc_core_order``
     - order table with a same-row dependency at every layer boundary
   * - ``ldpc_core_deg1``
     - converging block with one wrong-sign degree-1 LLR
   * - ``ldpc_core_util``, ``ldpc_core_util_order``
     - utilization at BG1, Z = 384
   * - ``ldpc_core_layers``
     - LAYERS of 12 (BG1), 4 (BG2) and 46 (BG1 with an order table)
   * - ``ldpc_core_order_errors``
     - the order-table faults above, each also rejected by the model, then
       a good job (an out-of-range index comes once with an edge missing and
       once naming a valid edge in its low nine bits, and a repeated edge once
       with an edge missing and once as an extra entry)
   * - ``ldpc_core_reset``
     - Reset while the intake takes a code-table word with the landing
       buffer full, then reset 700 cycles into a decode, then a clean decode.
       Each reset is checked to leave the core idle with the landing buffer
       empty, and the next job starts in the first cycle after it
   * - ``ldpc_core_two_cb``
     - two code blocks of one job, then jobs of other Z and base graph
   * - ``ldpc_core_crc_stop``
     - CRC stop answered by a testbench responder (CRC24B over K' bits after
       an output pass), stop iteration and request count checked against the
       model
   * - ``ldpc_core_two_jobs``
     - job setup and landing of the next block during the current decode,
       across four job changes of Z and base graph
   * - ``ldpc_core_override``
     - before each job the turbo side fills every shared macro and mixes
       random reads and writes, each read checked. The requests stay active
       with random writes while the LDPC side owns the macros. The landing
       rows are written by read-modify-write and read back (seeds 1 and 2)
   * - ``ldpc_core_four``
     - Z = 320 and 352 at BG1 and BG2, with the override run and the
       read-modify-write landing of all 264 rows, LAYERS of 12, and two
       blocks that land only part of their columns after a full block, so the
       copy must clear the stale rows
   * - ``ldpc_core_four_mix``
     - four-chunk jobs between Z = 384 jobs, with a CRC stop, two code blocks
       of one job, an order table, and a Z = 384 block that lands 30 columns

Limits
------

* ``out_valid_o`` is a one-cycle answer without backpressure, and the
  output pass is held to the request rate given under Banks.
* At four chunks a degree-1 edge claims a pool bank and can wait for the
  record write of its slot. When the degree-1 rows moved from the landing
  buffer into the record rows (the notes of commit ``a7e8c3d``), the blocks
  of ``make test TESTS=ldpc_core_four`` took 0.1 to 0.5 % more decode cycles
  than before and reached 79.4 to 89.7 % utilization.
