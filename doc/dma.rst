DMA
===

``abj_dma`` is the AXI4 manager of the engine. Ten clients share it, each
with its own AXI ID (see the AXI ID table of the interface specification).
Clients 0 to 3 and 8 have a read port, and clients 4 to 7 and 9 a write
port. A client hands over a byte address and a length, and the DMA cuts the
request into INCR bursts of at most 16 beats of 32 bytes that never cross a
4 KB page. Read data comes back realigned to byte 0 of the request, and
write data is shifted to the bus address with byte strobes.

Each path keeps its own round-robin arbiter, so requests of different
clients interleave burst by burst. Requests of one client finish in order.

Read path
---------

A splitter per client holds one request and offers its next burst. The
length and the last flag of the offered burst are registers. The length
after a whole burst is taken is built from the registers ahead of the take,
and the first burst of a request takes its length from the low 10 bits of
the request length, because a request of 1 KB or more spans over 16 beats.
The AR arbiter grants a burst when all of these hold:

* Fewer than 16 read bursts are outstanding.
* The read buffer has room for the burst, counting every beat already
  reserved.
* The client's reservation stays within 112 beats.
* The client's burst record queue has a free entry.
* The second entry of the AR queue is free.

Granted bursts wait in a two-entry AR queue in grant order, and a grant never
depends on ARREADY in the same cycle. Room is reserved at AR time, so RREADY
stays high and the R channel never waits on the DMA. When the room left is
short of a whole burst but at least 8 beats, the burst is cut to fit, and the
rest of the request continues from the next beat. We added the cut because a
16-beat reservation step left the buffer a quarter idle at 100 cycles of
memory latency. After a cut the client offers nothing for one cycle while
its next length is rebuilt from the advanced registers, so the room checks
never wait on the late take.

The arbiters give a one-hot grant beside the index, and every per-client
value (burst, take length, reservation, list head and tail, record, beat
index, residual) is picked by an AND-OR of that grant. No signal indexes a
per-client array, so an index past the tenth client cannot occur. R and B
beats are turned into a one-hot client when they are captured.

The room counters (buffer and per client) have every outcome built from
registers, and the AR grant and the pop, which both come late in the cycle,
only select among them.

The 112-beat limit keeps the last 16 beats of the buffer for other clients.
The loader reads LLRs and HARQ values together, and one stream may stall
until the other delivers, so one client must never take the whole buffer.

R beats land in the read buffer (``abj_ram_1r1w``, 128 words of 256 bits).
A free slot is taken from a 128-bit map, and each client keeps its landed
beats as a linked list in arrival order, which is its AR order because the
client owns its ID. The response of each beat is kept beside the slot.

Delivery picks one client per cycle by round robin. The client needs a
landed beat (or a killed burst, or a final partial beat to flush) and room
in its three-entry output queue, counting the beat still in flight. Each
client's burst records wait in a queue whose head sits in a register, so
the select starts from flops. A record pushed while queue and register are
both empty goes straight into the register. The buffer is read in the
select cycle. The beat's response is read in the next cycle from the slot
number kept in a register, which is safe because the slot is freed only at
the end of the select cycle. In that next cycle the beat is rotated by the
request's byte offset and merged with the previous beat of the same client,
held in a per-client residual register. Three entries cover the two cycles
from select to push, so one client alone can take a beat every cycle.

Each client beat carries ``bytes`` (32 except on the last beat), ``last``
on the final beat of the request, ``resp`` and ``killed``. ``resp`` is the
first SLVERR or DECERR among the bus beats that supplied its bytes, in bus
order, and OKAY when none failed (EXOKAY counts as OKAY). A later failing
beat never replaces an earlier one, whatever its code. AXI leaves the data of
a failing beat undefined, so a client beat with a failing ``resp`` carries
zero data, also in the bytes that came from a good bus beat.

Write path
----------

A splitter per client feeds the AW arbiter, which grants a burst when fewer
than 8 write bursts are outstanding, the second entry of the two-entry AW
queue is free, and the W order queue and the client's response record queue
have room. As on the read side, a grant never depends on AWREADY in the same
cycle. The W order queue holds the bursts in AW order, each with its one-hot
client. The head burst is moved into a register in front of the queue,
together with the valid bytes of the request's final bus beat and whether
that beat needs a bus beat of its own, so the W step and the byte shift
start from flops. The register adds no cycle in normal operation, because a
burst can send its first W beat only in the second cycle after its AW is
loaded. The W channel works through the bursts:

* Each client has a two-entry queue for its data beats.
* A burst sends its first W beat only after the DMA has seen its AW
  accepted, in an earlier cycle.
* Each bus beat takes client bytes rotated by the request offset. The low
  bytes come from the previous client beat, held per client.
* WSTRB is set for the request's bytes and cleared elsewhere in the first
  and last bus beats.
* When the request ends in the bus beat after its last client beat, that
  bus beat is built from the residual alone.

B responses are matched to the client's burst records in order. After the
record of the request's last burst, the client gets one response, which
holds the first failing B response of the request's bursts, or OKAY.

Job errors
----------

A SLVERR or DECERR on a read or write of a job stops that job, so the DMA
tells job control at once which job slot a failing response belongs to. It
does not wait for the client to see the beat, which can be many cycles later
behind a busy buffer or a stalled consumer.

Each client that follows ``job_kill_i`` keeps the job slots of its bursts in
a small queue, pushed when an AR or AW is loaded and popped with the last R
beat or the B response of the oldest burst. Because a client owns its AXI ID
and its bursts return in order, the head of the queue is the job of the
response on the bus. The read side holds up to ``MaxReads`` entries per
client and the write side ``MaxWrites``. Descriptor fetch and completion
writes keep no queue and report nothing.

``job_error_o[j]`` is a register. It holds the response code (SLVERR or
DECERR) of a failing R beat or B response of job j in the cycle after the
beat or response was taken at ``m_axi``, and OKAY otherwise. Every failing
beat is shown, not only the first, and job control keeps the first. When a
failing R beat and a failing B response of the same job are taken in the same
cycle, the R beat is shown, so the read wins.

Kill, quiesce and reset
-----------------------

``job_kill_i[j]`` marks every burst of a job-j request that has not won
arbitration yet. Descriptor fetch (client 0) and completion writes (client
7) belong to no job and ignore it. The mark stays for the rest of that
request, so the killed bursts of a request are always its tail:

* A killed read burst takes no AR and no buffer room. Its beats are
  delivered with ``killed`` set, in their place in the stream. Their data is
  not defined, and a client beat that merges a real and a killed bus beat is
  killed.
* A killed write burst takes no AW. Its client beats are still consumed and
  dropped in W order, and the request's response has ``killed`` set. Its
  ``resp`` covers the bursts that were sent.
* Bursts that won arbitration before the kill finish normally.

While ``quiesce_i`` is 1, no new AR or AW is loaded. Addresses that were
loaded before ``quiesce_i`` rose and have not yet been shown on the bus are
held off until ``quiesce_i`` falls, so no address appears for the first time
while ``quiesce_i`` is 1. Up to two read addresses and two write addresses
can be held off. ``idle_o`` is 1 when every AR on the bus has its last R
and every AW its B. Held-off addresses do not count. Write data cannot be
pending without an outstanding AW.

While ``rst_ni`` is low, AR, AW and W valid are low, RREADY and BREADY are
low, and no client port is ready or valid. The ready signals rise on the
first clock edge after reset, so the first transfer is accepted in the
second cycle after release.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - Clock and asynchronous active-low reset
   * - ``quiesce_i``
     - in
     - logic
     - No new address while 1
   * - ``idle_o``
     - out
     - logic
     - No AXI transaction outstanding
   * - ``job_kill_i``
     - in
     - logic [3:0]
     - Kill the unissued bursts of a job slot
   * - ``job_error_o``
     - out
     - logic [3:0][1:0]
     - Failing response of each job slot taken in the previous cycle, OKAY
       otherwise (registered)
   * - ``rd_req_valid_i``, ``rd_req_ready_o``, ``rd_req_i``
     - in, out, in
     - ``dma_req_t`` [10]
     - Read requests per client
   * - ``rd_valid_o``, ``rd_ready_i``, ``rd_o``
     - out, in, out
     - ``dma_rd_t`` [10]
     - Realigned read data per client
   * - ``wr_req_valid_i``, ``wr_req_ready_o``, ``wr_req_i``
     - in, out, in
     - ``dma_req_t`` [10]
     - Write requests per client
   * - ``wr_valid_i``, ``wr_ready_o``, ``wr_i``
     - in, out, in
     - ``dma_wr_t`` [10]
     - Write data per client, ceil(len/32) beats packed from byte 0
   * - ``wr_rsp_valid_o``, ``wr_rsp_ready_i``, ``wr_rsp_o``
     - out, in, out
     - ``dma_wr_rsp_t`` [10]
     - One response per write request
   * - ``m_axi_req_o``, ``m_axi_rsp_i``
     - out, in
     - ``axi_req_t``, ``axi_rsp_t``
     - AXI4 manager port

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``Cfg``
     - ``AbjDefaultCfg``
     - ``MaxReads``, ``MaxWrites`` and ``ReadBufBeats`` are used
   * - ``axi_req_t``, ``axi_rsp_t``
     - ``abj_pkg`` structs
     - Manager port types
   * - ``RdClients``, ``WrClients``
     - ``10'h10F``, ``10'h2F0``
     - Clients with a read or write port. The other ports are ignored and
       build no logic.
   * - ``KillClients``
     - ``10'h37E``
     - Clients whose requests follow ``job_kill_i``

A client without a port must keep its request and data valid low. The
assertions flag any such traffic.

Verification
------------

The unit testbench in ``dv/dma`` drives every client with random gaps and
backpressure against its own AXI4 memory responder. The responder has random
latency, random ready and valid on every channel, interleaves R beats of
different IDs, and answers SLVERR or DECERR on a fixed sparse set of beat
addresses. Expected data and responses are computed from the responder's
memory and its error map. Every request carries its job in address bits 37:36,
so a bus monitor knows the job of each burst and checks ``job_error_o`` in
every cycle of every test: each failing R beat or B response of a job client
must show for its job in the next cycle, and nothing else may show. Each test runs under the simulator and under
Verilator with assertions on.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``dma_basic``
     - Every start offset 0 to 31 against every length modulo 32 (1 to 128
       bytes), plus requests of 4 to 8 KB across a 4 KB page, on reads and
       writes. Written memory is compared byte by byte, including 48 bytes on
       each side of the request.
   * - ``dma_multi``
     - Every client at once, lengths up to 20,000 bytes, random bus and
       client timing drawn per seed
   * - ``dma_errors``
     - As ``dma_multi`` with error beats and four jobs. Every client beat and write
       response must carry the first failing response of its bus beats, and
       every failing client beat zero data. The
       responder answers each write burst with its first failing beat.
   * - ``dma_first_error``
     - Pairs of failing beats, SLVERR then DECERR and the reverse, placed
       in one realigned client beat of a read and in the two bursts of a
       20-beat write
   * - ``dma_quiesce``
     - Three long quiesce periods (idle must rise, the memory must see nothing
       open, no new address), then 400 short quiesce pulses under traffic
   * - ``dma_kill``
     - A 64 KB read and a 32 KB write cut by a kill, requests accepted while
       their job is killed (every beat killed), and other jobs and clients 0
       and 7 unaffected
   * - ``dma_reset``
     - Three resets under traffic, together with the responder, each followed
       by a read and a write straight after release
   * - ``dma_perf``
     - One 64 KB read and one 64 KB write with the memory always ready, at 40
       and 100 cycles of latency
   * - ``dma_slots``, ``dma_slots_kill``
     - The traffic of ``dma_errors`` and ``dma_kill`` with the read-buffer
       slot checker ``abj_dma_slots_sva`` attached to the read path. The run
       fails if no beat leaves the buffer.

Read-buffer slots
~~~~~~~~~~~~~~~~~

The slot rules are checked formally on ``abj_dma_rd`` by
``formal/abj_dma_slots.sby``, and again, as concurrent assertions, by
``abj_dma_slots_sva`` in the two tests above. Each landed beat is stamped
with its client and its number in that client's stream. The properties are:

* a beat lands in a free slot and on exactly one client,
* a popped slot is in use, belongs to the popping client and holds the
  client's oldest beat not yet popped,
* the slots in use equal the beats listed, and each client's list holds
  exactly its landed beats that were not popped.

Together these properties mean that no slot is given twice and that every
landed beat leaves the buffer once, in order, with none lost.

The proof runs at two clients (client 1 follows ``job_kill_i``), a 16-slot
buffer and two outstanding reads. A buffer that small gives each client a
share of 8 slots, so every longer burst is cut, and cuts, full shares and
slot reuse all come early. Requests are aligned, 1 to 64 beats long, and
start anywhere in the first 256 beats, so they cross 4 KB pages. Every other
input is free on every cycle: the request valids, the client readies,
ARREADY, quiesce, kill and the R response code. The harness answers each
ID's bursts in AR order, with R beats of the two IDs interleaved freely. To
close the induction, the harness also asserts that the stamps, the list
heads, tails and links, the reservation count, the outstanding count and the
splitters' offered lengths agree with its own records. A used slot that holds
its client's oldest stamp must be the list head, and one that holds the
newest stamp the list tail. Each client's ``quota_q`` plus the beats it holds,
is owed by the memory or has on an AR entry must equal its share. These name
registers inside ``abj_dma_rd`` and are not part of the unit's contract.

``make formal`` runs three tasks on this harness (targets
``build/formal/abj_dma_slots-TASK.proof``). Their results and run times are
in ``doc/formal.rst``.

* ``cover`` (16 cycles) reaches a cut burst after 3 cycles, both clients
  popping after 10, a freed slot given again after 12 and a full 8-slot
  share after 15.
* ``bmc`` checks every input sequence of 12 cycles from reset under
  bitwuzla. That depth reaches cut bursts, pops of both clients and a freed
  slot given again, but not a full share or a full buffer.
* ``prove_induction`` is the unbounded proof by k-induction at k = 1 and
  covers those too. It maps the memories to flops and runs under bitwuzla.
  Its step took 177 to 460 s in recent runs, and on a loaded machine it once
  reached the former limit of 600 s. Each task now has 1,800 s
  (``FORMAL_TIMEOUT``, ``doc/formal.rst``).

The concurrent forms pass on seeds 1 to 3 of ``dma_slots`` and
``dma_slots_kill`` in ``make test``.

Before the head, tail and share invariants were added, the step did not end
under yices (13 minutes) or bitwuzla (8 minutes), and abc pdr had not
converged after 15 minutes. A diagnostic run, with every other assertion
assumed in both cycles of the step, showed that the per-slot facts (stamp
window, links and distinct stamps) were the part that did not close. With
the new invariants, yices still had not ended the step after 20 minutes,
while bitwuzla closes it.

Results
-------

Measured by ``make test`` (``dma_perf``, seed 1, both simulators):

.. list-table::
   :header-rows: 1

   * - Memory latency
     - Read beats per cycle
     - Write beats per cycle
   * - 40 cycles
     - 1.000
     - 1.000
   * - 100 cycles
     - 1.000
     - 1.000

The test fails below 0.99 beats per cycle. One client keeps the full rate up
to about 100 cycles of latency. Above that, its 112-beat share of the read
buffer and the 8 outstanding writes of 16 beats set the limit.

The DMA is timed with the top level by ``make synth`` at the slow corner and
the 2,500 ps clock. In the run of ``doc/physical.rst`` on commit ``fef0fa6``,
no DMA endpoint has negative slack before repair, and the remaining
top-level figures are there as well.

Limits
------

* The read buffer is one 1R1W RAM of 128 x 256 bits behind
  ``abj_ram_1r1w``. The platform's single-port macros need a wrapper that
  meets one write and one read per cycle.
* The 112-beat share protects one stalled client. Two clients that both wait
  on a third can still hold the whole buffer between them.
* The W channel has one shared shifter, so a client whose data is late holds
  up the W beats of later bursts.
