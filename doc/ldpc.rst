LDPC decoder core
=================

``abj_ldpc_core`` decodes one code block at a time with layered offset
min-sum, following the interface specification, section "LDPC decoding". It
contains the edge-list intake, the scheduler, the rotator, the check-node
array and the shared memories (``abj_mem``). The code-block control drives
it through three groups of ports: job setup with the edge list, the
landing-buffer handshake, and the code block with its CRC stop and output
pass.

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
     - core columns: 8-bit posteriors, rewritten in place; degree-1 columns:
       channel LLRs sign-extended to 8 bits, never written; columns 0 and 1
       start at 0
   * - cols·C + 2n and cols·C + 2n + 1
     - record of sub-layer n (n = layer·C + chunk in decode order)

At BG1 and Z = 384 this uses 204 column rows and 276 record rows. The sign
memory holds one R sign per core edge and lane at row position·C + chunk,
where position is the edge's place in the decode order.

The landing copy at code-block start writes every column row, with zero rows
for columns 0 and 1 and for columns the loader did not land. It owns the pool
while it runs, and the decoder starts after it.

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
     - pool address, frame, sign-memory row and record address from the entry
   * - I
     - scoreboard check, λ look-up and rotation amount; pool and sign read
   * - B
     - pool data through the rotator into the check-node array, with the
       prefetched record on the first edge of a sub-layer

F to I sit in ``abj_ldpc_fetch``. The check-node array returns the same
edges in the same order for the write phase. The write phase of a sub-layer
overlaps the read phase of the next ones.

The RAM macros return X in a cycle without an access. A stage that waits
therefore keeps its read data in a register: the D stage keeps its edge
entry, and a B stage held by the check-node array keeps its pool row and
sign row (1,152 flops). Every other reader takes RAM data in the cycle after
the read.

Hazards and the write buffer
----------------------------

A scoreboard bit per pool row (``abj_ldpc_scoreboard``) is set when a core
row is issued and when the last edge of a sub-layer is issued (for its two
record rows). The bit clears when the row leaves the write buffer. An issue
of a marked row stalls and counts as a hazard stall. A stalled issue claims
no bank.

The write buffer (``abj_ldpc_wbuf``) holds eight rows. It drains up to two
rows per cycle to banks that no read uses in that cycle. The row that a
stalled issue waits for goes first, and the oldest row otherwise. Rows stay
marked while they wait. The buffer accepts a write-phase edge only with
three free slots after reserving two for every sub-layer whose record is
still to come, because the check-node array offers a record without a
handshake.

Banks
-----

Up to three reads share the four banks in a cycle: the issued edge, one row
of the next sub-layer's record, and an output-pass read. The record prefetch
(``abj_ldpc_recfetch``) starts from the second iteration (the first one
reads zero records), reads only unmarked rows, and avoids the banks of the
issued edge, of a held B stage and of an output-pass read. An issue that
waits for its record, for write credits or for the check-node array counts
as a bank stall.

Iteration control and stop
--------------------------

The core samples the code-block inputs (landed columns, offset, MAXIT and
the stop rules) with ``cb_start_i``. ``abj_ldpc_iter`` counts finished
sub-layers on the write side and sums the syndrome weight and the
hard-decision changes of each iteration. Without a stop rule the iterations
follow each other with no gap. With STOP_SYN or STOP_CRC the fetch halts at
each iteration end and the pipeline drains, so that the decision sees every
write of the iteration:

* syndrome stop: weight 0 and no hard decision changed;
* CRC stop: ``crc_req_o`` rises, the code-block control runs an output pass
  and answers with ``crc_done_i`` and ``crc_pass_i``;
* MAXIT reached.

The syndrome rule is checked before the CRC, so an iteration that stops on
its syndrome asks for no CRC.

Jobs and edge lists
-------------------

The edge list sits in two single-port RAMs of 256 words, one for the job
being decoded and one for the next job. A word holds two entries (row, column,
sq, sr) in its 32-bit halves. The RAM has no write mask, so the intake writes
each entry as a read of the word followed by a write of the merged word, and
it takes one code-table word every other cycle.

The intake fills the RAM that the decoder does not read, together with its
own copy of the job constants (C, L, M, base graph, decoded rows and the row
degrees). The first ``cb_start_i`` after an intake that ended without an
error or an unsupported size makes that job current: the RAMs swap and the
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
   * - ``ldpc_core_bg1``, ``_bg2``, ``_z36``
     - one code block each, syndrome stop
   * - ``ldpc_core_order``
     - order table with a same-row dependency at every layer boundary
   * - ``ldpc_core_deg1``
     - converging block with one wrong-sign degree-1 LLR
   * - ``ldpc_core_util``, ``_util_order``
     - utilization at BG1, Z = 384
   * - ``ldpc_core_layers``
     - LAYERS of 12 (BG1), 4 (BG2) and 46 (BG1 with an order table)
   * - ``ldpc_core_order_errors``
     - the order-table faults above, each also rejected by the model, then
       a good job (an out-of-range index comes once with an edge missing and
       once naming a valid edge in its low nine bits, and a repeated edge once
       with an edge missing and once as an extra entry)
   * - ``ldpc_core_reset``
     - reset while the intake takes a code-table word with the landing
       buffer full, then reset 700 cycles into a decode, then a clean decode;
       each reset is checked to leave the core idle with the landing buffer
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

Limits
------

* Z = 320 and 352 need four chunks and raise ``job_unsupported_o``.
* An output-pass read is answered by a one-cycle ``out_valid_o`` without
  backpressure.
