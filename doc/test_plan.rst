Top-level test plan
===================

The top-level testbench ``abj_top_tb`` drives ``abj_top`` only through its
ports. An AXI4-Lite bus-functional model writes and reads the registers, and
an AXI4 memory model serves the manager port from a sparse byte memory that
the C reference model (``dv/model/abj_model_fe.c``) also reads and writes over
DPI. The memory has two manager ports, so two instances can share it. We wrote
the model and the tests from ``doc/interface.rst`` alone. Expected values come
from the model, never from the design.

Testbench
---------

The memory model draws its latency and backpressure on every channel (AR, R,
AW, W, B) from the test seed. It returns bursts of different IDs out of order
and keeps each ID in order. Address ranges can answer SLVERR or DECERR, per
port and per direction, or add latency. On the manager side it checks that
valid and payload hold until ready, that no W beat comes before its AW, that
every burst uses AxSIZE 5, INCR, at most 16 beats and no 4 KB crossing, the
fixed AxCACHE, AxPROT, AxLOCK and AxQOS values, read IDs 0 to 3 and write IDs
4 to 7, and at most 16 reads and 8 writes outstanding.

The model keeps a shadow of every register and a list of posted descriptors
per ring, taken at the doorbell write. It predicts each completion entry (tag,
status, queue, opcode, index, flags and counts) and checks it when the entry's
B response returns. The entry is read back from memory, and consumed entries
are refilled with a pattern, so a wrong write strobe shows up as a mismatch.
The model also checks the entry address, that no entry is written into a full
ring, that every descriptor fetch reads a posted slot, and the register values
(with the bits that move on their own masked).

Where the specification leaves timing free, the model checks the rule instead
of one order:

* Completions of each ring come in ring order, exactly once per descriptor.
* A start never passes a ring of higher priority, or of equal priority earlier
  in round-robin order, whose oldest descriptor had arrived before every
  earlier job's descriptor. Starts that fetch timing leaves open are counted
  and printed, not judged.
* A job that an abort may have caught can complete with its normal status or
  ABORTED. Jobs of a ring that was never enabled must complete ABORTED.
* After a failed completion write, the three following entries may still
  arrive once each and are discarded.

Every test has a cycle watchdog, ends with the model's pending list empty and
no AXI or AXI-Lite protocol error, and checks that no data write (IDs 4 to 6)
was made, because this build has no data writes. It prints ``PASS <test>``.

Tests
-----

Each test is a ``+test=`` mode of ``abj_top_tb`` and runs under both
simulators from ``dv/top/tests.mk``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``reg_reset``
     - Reset value and access type of every register, address bits [1:0]
       ignored, WSTRB, SLVERR on unmapped addresses, RO and W1C writes, ring
       settings frozen while enabled, a read and a write of one register in
       one cycle, ports idle during reset, and a read and a write accepted on
       the third rising edge after ``rst_ni`` rises
   * - ``ring_basic``
     - Each field check of the specification (LDPC, TURBO, opcode, and the
       upper address bits of every LDPC address, TURBO OUT_ADDR and
       TABLE_ADDR) completes DESC_ERROR with no read other than descriptor
       fetches. CODE_LOAD with
       a good header (OK and STATUS.BGx_LOADED) and with each broken header
       field (TABLE_ERROR, earlier registration kept). Valid LDPC, HARQ 1 and
       2, and TURBO complete UNSUPPORTED on all four rings
   * - ``ring_wrap_full``
     - Submission rings of 2 to 8 entries wrapped many times, software
       posting only behind Q_TAIL, a completion ring of two entries left full
       for 2,000 cycles, ignored CPL_CONS writes, partial acknowledges and
       CPL_SIZE 0 acting as two entries
   * - ``arbitration``
     - Priority and round-robin order over five priority settings, with
       either QUIESCE or a disabled completion ring holding back the start
       while all rings are filled
   * - ``irq``
     - Count threshold, timer expiry and restart, both triggers together,
       IRQ_ENABLE masking, ERR interrupt from a fetch error and its W1C clear
   * - ``errors``
     - SLVERR and DECERR on a descriptor fetch (TAG 0, FETCH_STOPPED, Q_TAIL,
       dropped descriptors fetched again after ENABLE), on a code table read
       (job status and ERR_STATUS.AXI_JOB), and on a completion write
       (CPL_PROD held, CPL_STOPPED, RESTART writes the entry again)
   * - ``abort_timeout``
     - Abort of a ring that never ran while the completion ring is disabled
       (ABORTING held, ENABLE ignored), abort of a CODE_LOAD held by slow
       memory, JOB_TIMEOUT on a slow CODE_LOAD, a full completion ring under
       a 30-cycle JOB_TIMEOUT, and aborts at random points of running rings
   * - ``quiesce_reset``
     - QUIESCE in mid-traffic (no new AR or AW, IDLE only with nothing open,
       traffic resumes), reset in mid-traffic with the memory port, reset
       alone after IDLE, each followed by a first-cycle access and full jobs
   * - ``two_instances``
     - Two instances on one memory, then each one quiesced and reset alone
       while the other keeps running and completing
   * - ``random``
     - 240 random descriptors over rings of random size and priority, random
       acknowledges and memory timing, with the order check on

Planned LDPC tests
------------------

These top-level cases wait for the LDPC path in ``abj_top``. Each comes from a
fault found in the architecture (``doc/design_review.rst``).

.. list-table::
   :header-rows: 1

   * - Case
     - Check
   * - BG1 at Z = 320 and 352 with every column present, combined over two rv,
       between Z = 384 jobs
     - Output, results and HARQ buffer equal the model
   * - Back-to-back BG1 Z = 352 blocks with E = Ncb and HARQ combining at two
       iterations, 100 cycles of memory latency
     - The decoder never waits for the loader
   * - Four code blocks with E = 0, E, 0, E in one transport block
     - Unscheduled blocks read no LLRs; results and TB CRC equal the model
   * - Abort and SLVERR during HARQ write-back, then a retransmission
     - Combining reads the intact buffer; HARQ_INCOMPLETE is set
   * - Back-to-back maximum code blocks at MAXIT 2, 100 cycles of latency
     - Decoder idle cycles between blocks are 0

Cover points
------------

The testbench prints ``cover`` lines at the end of every test. We read them
over the whole suite. Points that depend on a path this build lacks are listed
as such.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Hit by
   * - Status OK, DESC_ERROR, UNSUPPORTED, TABLE_ERROR
     - ``ring_basic``, ``random``
   * - Status ABORTED and TIMEOUT
     - ``abort_timeout``
   * - Status SLVERR and DECERR, fetch and job
     - ``errors``, ``irq``
   * - Status NO_CODE_TABLE
     - Not reachable, because LDPC jobs that pass their checks complete
       UNSUPPORTED in this build
   * - Responses served ahead of an older ID (``reordered_responses``)
     - ``quiesce_reset``, ``two_instances``, ``random`` (a few per run,
       because only descriptor fetches and code table reads share the
       read channel in this build)
   * - Four or more reads and two or more writes outstanding
     - ``ring_basic``, ``quiesce_reset``, ``random``
   * - Address or data valid held against ready (``stalled_cycles``)
     - Every test except ``reg_reset`` and ``arbitration``
   * - Ring index past the ring size, on every ring
     - ``ring_wrap_full``
   * - Completion ring full with jobs waiting
     - ``ring_wrap_full``, ``abort_timeout``
   * - Completion entry written again after RESTART
     - ``errors``
   * - Reset with transactions open, and access in the first cycle after
     - ``quiesce_reset``, ``two_instances``, ``reg_reset``

Limits
------

* The 16-bit index wrap of Q_HEAD, Q_TAIL and CPL_PROD is not reached, since
  it needs 65,536 descriptors per ring.
* DRAIN_TIMEOUT and STATUS.FATAL are not exercised, because a stopped job in
  this build has no transfer that the memory model could hold back long
  enough to matter other than a CODE_LOAD header read.
* A hardware set and a software clear of one ERR_STATUS bit in the same cycle
  is not aimed at.
* The order check treats a descriptor as ready two cycles after its last
  beat, as specified, and needs no knowledge of job slots. In ``arbitration``
  the first starts of each phase are left open by fetch timing (the printed
  count), and every later start is decided.
* Words 5 to 7 of the completion entry are not compared.
