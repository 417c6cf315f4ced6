Abidjan-FEC interface specification
===================================

An Abidjan-FEC instance decodes uplink 5G NR LDPC transport blocks and LTE
turbo code blocks, and encodes downlink 5G NR LDPC transport blocks. Software places 64-byte descriptors in one of four
submission rings in host memory and rings a doorbell register. The engine
fetches each descriptor over its AXI4 manager port, reads the channel LLRs,
decodes, writes the decoded bytes and per-code-block results back to memory,
and finally writes a 32-byte completion entry to the completion ring. Software
sees nothing else of the engine than the registers below and what it writes to
memory.

This document is the reference for the testbench and the C reference model.
Where it and the RTL disagree, the RTL is wrong.

Ports
-----

Everything runs on one clock. AXI request and response structs are type
parameters of ``abj_top``, and the defaults come from ``abj_pkg``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - Clock for the datapath, the AXI ports and the registers
   * - ``rst_ni``
     - in
     - logic
     - Asynchronous active-low reset, released through an internal
       two-flop synchronizer
   * - ``s_axil_req_i``
     - in
     - ``axil_req_t``
     - AXI4-Lite subordinate requests, 12-bit address, 32-bit data
   * - ``s_axil_rsp_o``
     - out
     - ``axil_rsp_t``
     - AXI4-Lite subordinate responses
   * - ``m_axi_req_o``
     - out
     - ``axi_req_t``
     - AXI4 manager requests, 48-bit address, 256-bit data, 4-bit ID
   * - ``m_axi_rsp_i``
     - in
     - ``axi_rsp_t``
     - AXI4 manager responses
   * - ``irq_o``
     - out
     - logic
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``

Parameters of ``abj_top``:

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Description
   * - ``Cfg``
     - ``abj_pkg::AbjDefaultCfg``
     - Configuration struct ``abj_cfg_t`` (lanes, SISOs, queues, outstanding
       transactions, widths, memory depths)
   * - ``axi_req_t``, ``axi_rsp_t``
     - ``abj_pkg::axi_req_t``, ``abj_pkg::axi_rsp_t``
     - AXI4 manager structs
   * - ``axil_req_t``, ``axil_rsp_t``
     - ``abj_pkg::axil_req_t``, ``abj_pkg::axil_rsp_t``
     - AXI4-Lite subordinate structs

Reset
~~~~~

``rst_ni`` is asserted asynchronously, and the internal reset follows its
falling edge at once. It resets every control register, ring pointer, job and
outstanding transaction count. Memory contents (SRAMs, descriptor buffers,
datapath registers) are not reset and nothing depends on them. The internal
reset is released two rising edges of ``clk_i`` after ``rst_ni`` rises.

While the internal reset is asserted:

* ``s_axil_rsp_o`` drives every ready and valid low, so no register access is
  accepted.
* ``m_axi_req_o`` drives every valid low and every ready low.
* ``irq_o`` is low.

The first register access is accepted in the first cycle after the internal
reset is released. Every register then reads its reset value.

The engine has one clock domain, so there is no partial reset. A reset with
AXI manager transactions open is allowed only together with the interconnect
port that ``m_axi`` drives, because AXI requires one reset per interface. To
reset an instance alone, software first sets ``CTRL.QUIESCE`` and waits for
``STATUS.IDLE``.

AXI4-Lite subordinate
~~~~~~~~~~~~~~~~~~~~~

* One read and one write are processed at a time. A write is accepted when
  both AW and W are valid. AWREADY and WREADY are asserted together in that
  cycle. The B response follows no earlier than the next cycle.
* WSTRB is honoured per byte. Byte lanes with strobe 0 keep their value.
* Bits [1:0] of the address are ignored.
* An address that maps to no register returns SLVERR. Such a read returns 0
  and such a write changes nothing.
* A write to a read-only register returns OKAY and changes nothing.
* A read returns the value that the register holds in the cycle after its AR
  handshake.
* When a read and a write reach the same register in the same cycle, the read
  returns the value before the write.

AXI4 manager
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Value
   * - Data width
     - 256 bits, every burst uses AxSIZE = 5 (32 bytes)
   * - Burst type
     - INCR, at most 16 beats, never crossing a 4 KB boundary
   * - Outstanding
     - at most 16 read bursts (AR accepted, last R not yet received) and
       8 write bursts (AW accepted, B not yet received)
   * - AxLOCK, AxCACHE, AxPROT, AxQOS
     - 0, 4'b0011, 3'b000, 0
   * - IDs
     - one per client (table below). A client's transactions complete in
       issue order.
   * - Write data
     - W beats follow AW order, and no W beat of a burst is sent before the
       cycle in which its AW is accepted.
   * - Strobes
     - WSTRB is 1 exactly for the bytes inside the request. Partial first and
       last beats are normal.
   * - Read addresses
     - any byte address and any length, with a burst that covers the aligned
       beats holding the requested bytes
   * - Ready
     - RREADY and BREADY may be deasserted. The manager accepts every R beat
       of a burst for which it has reserved buffer space.

.. list-table:: AXI IDs
   :header-rows: 1

   * - ID
     - Client
   * - 0
     - Descriptor fetch
   * - 1
     - Code table, edge list, order table and code-block table reads
   * - 2
     - Channel LLR reads
   * - 3
     - HARQ soft buffer reads
   * - 4
     - HARQ soft buffer writes
   * - 5
     - Decoded output writes
   * - 6
     - Code-block result writes
   * - 7
     - Completion entry writes
   * - 8
     - Turbo input reads
   * - 9
     - Turbo decoded output writes
   * - 10
     - Encoder payload and code table reads
   * - 11
     - Encoder codeword writes

A response of SLVERR or DECERR on any beat is charged to the job that issued
the transaction (see `Errors`_). EXOKAY is treated as OKAY.

Registers
---------

All registers are 32 bits wide. Reserved bits read 0 and ignore writes.
Access types: RW read-write, RO read-only, WO write-only, W1C write 1 to
clear, W1S write 1 to trigger (reads 0).

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x414A_4201
     - Block identifier and version 1
   * - 0x004
     - CAPS
     - RO
     - 0x0080_0804
     - [7:0] queues, [15:8] turbo SISOs, [31:16] LDPC lanes
   * - 0x008
     - CTRL
     - RW
     - 0
     - [0] QUIESCE
   * - 0x00C
     - STATUS
     - RO
     - 0x0000_0000
     - [0] IDLE, [1] FATAL, [2] CPL_STOPPED, [3] BG1_LOADED, [4] BG2_LOADED,
       [5] BUSY
   * - 0x010
     - ERR_STATUS
     - W1C
     - 0
     - [0] CPL_WRITE, [1] DRAIN_TIMEOUT, [7:4] FETCH per queue, [11:8] AXI_JOB
       per queue
   * - 0x014
     - IRQ_STATUS
     - RO
     - 0
     - [0] CPL, [1] ERR
   * - 0x018
     - IRQ_ENABLE
     - RW
     - 0
     - [0] CPL, [1] ERR
   * - 0x01C
     - JOB_TIMEOUT
     - RW
     - 0
     - Job time limit in cycles, 0 disables it
   * - 0x020
     - DRAIN_TIMEOUT
     - RW
     - 0
     - Drain time limit in cycles, 0 disables it
   * - 0x024
     - IRQ_THRESHOLD
     - RW
     - 1
     - [15:0] unacknowledged completions that raise IRQ_STATUS.CPL, 0
       disables the count trigger
   * - 0x028
     - IRQ_TIMER
     - RW
     - 0
     - Cycles an unacknowledged completion may wait before IRQ_STATUS.CPL
       rises, 0 disables the timer trigger
   * - 0x040
     - CPL_BASE_LO
     - RW
     - 0
     - [31:5] completion ring base address bits [31:5], bits [4:0] read 0
   * - 0x044
     - CPL_BASE_HI
     - RW
     - 0
     - [15:0] base address bits [47:32]
   * - 0x048
     - CPL_SIZE
     - RW
     - 1
     - [3:0] log2 of the entry count, 1 to 12 (values above 12 act as 12,
       0 acts as 1)
   * - 0x04C
     - CPL_PROD
     - RO
     - 0
     - [15:0] producer index, free-running
   * - 0x050
     - CPL_CONS
     - RW
     - 0
     - [15:0] consumer index, free-running, written by software
   * - 0x054
     - CPL_CTRL
     - RW, W1S
     - 0
     - [0] ENABLE (RW), [1] RESTART (W1S)
   * - 0x060
     - LOADER_WAIT
     - RO
     - 0
     - Performance count of the cycles in which the LDPC decoder had
       finished its previous code block (and, for a new job, its edge-list
       load) while a started code block was still landing. It saturates at
       2^32 − 1 and is cleared by reset and by a write of any value to
       LOADER_WAIT_CLR.
   * - 0x064
     - LOADER_WAIT_CLR
     - WO
     - 0
     - A write clears LOADER_WAIT

.. list-table:: Registers of submission ring q (q = 0 to 3), at 0x100 + 0x20·q
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - +0x00
     - Q_BASE_LO
     - RW
     - 0
     - [31:6] ring base address bits [31:6], bits [5:0] read 0
   * - +0x04
     - Q_BASE_HI
     - RW
     - 0
     - [15:0] base address bits [47:32]
   * - +0x08
     - Q_SIZE
     - RW
     - 1
     - [3:0] log2 of the entry count, 1 to 12 (as CPL_SIZE)
   * - +0x0C
     - Q_HEAD
     - RW
     - 0
     - [15:0] producer index, free-running, written by software (doorbell)
   * - +0x10
     - Q_TAIL
     - RO
     - 0
     - [15:0] index of the next descriptor the engine fetches
   * - +0x14
     - Q_CTRL
     - RW, W1S
     - 0
     - [0] ENABLE (RW), [5:4] PRIORITY (RW, 3 is highest), [8] ABORT (W1S)
   * - +0x18
     - Q_STATUS
     - RO
     - 0
     - [0] ENABLED, [1] ABORTING, [2] FETCH_STOPPED

Q_BASE_LO, Q_BASE_HI and Q_SIZE writes are ignored while Q_STATUS.ENABLED or
Q_STATUS.ABORTING is 1. CPL_BASE_LO, CPL_BASE_HI and CPL_SIZE writes are
ignored while CPL_CTRL.ENABLE is 1. Q_SIZE and CPL_SIZE read back the value
written, and the clamping to 1 to 12 applies only to their use.

The register header ``sw/include/abj_regs.h`` carries the same offsets and
fields for the driver.

Rings
-----

Submission rings
~~~~~~~~~~~~~~~~

Ring q holds 2^Q_SIZE descriptors of 64 bytes at Q_BASE. Indices are 16-bit
free-running counts, and index i lives at ``Q_BASE + 64·(i mod 2^Q_SIZE)``.
Software writes descriptors, then writes the new producer index to Q_HEAD.
The ring holds ``(Q_HEAD − Q_TAIL) mod 2^16`` pending descriptors, which
software keeps at or below the ring size.

While Q_CTRL.ENABLE is 1 and the engine is not quiesced or stopped, the
engine fetches descriptors at Q_TAIL in ring order, at most two ahead of the
job start. Q_TAIL advances when a descriptor's data has arrived, so a slot may
be rewritten once Q_TAIL has passed it. Clearing Q_CTRL.ENABLE stops fetching,
but descriptors already fetched still start and complete normally.

A fetched descriptor is ready five cycles after the cycle in which ``m_axi``
takes its last beat. Read data of running jobs that waits in the engine can
be delivered ahead of its beats, one beat a cycle, and then makes it ready up
to ten cycles later. A slot held until its entry is written is free from the
cycle in which ``m_axi`` takes that entry's B response. A descriptor starts
as soon as its ring is eligible (see `Job start`_), which needs a free job
slot of its side. When several rings are eligible in the same cycle, the
highest Q_CTRL.PRIORITY wins. Among rings of equal priority the choice is
round-robin, starting after the ring that started the previous job of that
priority (after reset, ring 0 comes first). Tests that check the arbitration
order keep the job slots occupied while the rings prefetch.

A job starts when arbitration picks it (see `Job start`_ for the rings that
take part). Jobs of all rings start one at a time, and the completions of
one ring are in ring order.

Completion ring
~~~~~~~~~~~~~~~

The completion ring holds 2^CPL_SIZE entries of 32 bytes at CPL_BASE. Entry
index i lives at ``CPL_BASE + 32·(i mod 2^CPL_SIZE)``. The engine writes an
entry only while CPL_CTRL.ENABLE is 1 and ``(CPL_PROD − CPL_CONS) mod 2^16``
is below the ring size. CPL_PROD advances by one when the entry write has
received an OKAY B response. Software reads entries up to CPL_PROD and then
writes CPL_CONS. A CPL_CONS write that would make
``(CPL_PROD − CPL_CONS) mod 2^16`` exceed the ring size is ignored.

A job that waits for ring space or for CPL_CTRL.ENABLE is flow-controlled.
This wait counts toward no time limit.

Interrupt
~~~~~~~~~

``IRQ_STATUS.CPL`` is a level. It is 1 while the number of unacknowledged
completions ``(CPL_PROD − CPL_CONS) mod 2^16`` is at least IRQ_THRESHOLD
(when IRQ_THRESHOLD is not 0), or while the coalescing timer has expired. The
timer counts cycles while the unacknowledged count is not 0, and restarts from
0 on every CPL_CONS write that is not ignored. It expires when it reaches
IRQ_TIMER (when IRQ_TIMER is not 0), and stays expired until that restart.

``IRQ_STATUS.ERR`` is 1 while ERR_STATUS is not 0. ``irq_o`` is
``|(IRQ_STATUS & IRQ_ENABLE)``, registered.

The index registers move a few cycles after their bus handshakes. CPL_PROD
advances three cycles after the cycle in which ``m_axi`` accepts the OKAY B
response of the entry write, and never sooner than two cycles after its
previous advance. CPL_CONS takes a written value two cycles after the
AXI4-Lite write is accepted.

The unacknowledged count behind IRQ_STATUS.CPL does not wait for CPL_PROD.
It takes each entry two cycles after its OKAY B response, the same delay as a
CPL_CONS write, so a B response and a CPL_CONS write accepted in the same
cycle change the count together and it does not dip between them. Responses
that CPL_PROD leaves out after a failed entry are left out here too.
IRQ_STATUS.CPL follows the count one cycle later and ``irq_o`` two cycles
later, so ``irq_o`` follows a B response or a CPL_CONS write four cycles after
its handshake. For one or two cycles after a B response, IRQ_STATUS.CPL can
already count an entry that CPL_PROD does not yet show.

Descriptors
-----------

Descriptors and completion entries are little-endian. Word n is bytes
4n to 4n+3. Addresses are 64-bit fields whose bits 63 to 48 must be 0. Byte 0
of every descriptor is the opcode.

.. list-table:: Word 0 of LDPC and CODE_LOAD descriptors
   :header-rows: 1

   * - Bits
     - Field
     - LDPC
     - CODE_LOAD
   * - [7:0]
     - OPCODE
     - 1
     - 3
   * - [8]
     - BG
     - 0 BG1, 1 BG2
     - 0 BG1, 1 BG2
   * - [10:9]
     - RV
     - redundancy version 0 to 3
     - reserved
   * - [14:11]
     - QM
     - modulation order 1, 2, 4, 6 or 8
     - reserved
   * - [16:15]
     - HARQ
     - 0 off, 1 first transmission, 2 combine
     - reserved
   * - [18:17]
     - OFFSET
     - min-sum offset 0 to 3
     - reserved
   * - [19]
     - STOP_SYN
     - syndrome early stop
     - reserved
   * - [20]
     - STOP_CRC
     - CRC early stop
     - reserved
   * - [25:21]
     - MAXIT
     - iterations, 1 to 31
     - reserved
   * - [26]
     - TB_CRC16
     - transport-block CRC is CRC16, else CRC24A
     - reserved

.. list-table:: Word 0 of TURBO descriptors
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [7:0]
     - OPCODE
     - 2
   * - [19:16]
     - EXT_SCALE
     - extrinsic scale in sixteenths, 0 means 16
   * - [20]
     - STOP_CRC
     - CRC early stop
   * - [25:21]
     - MAXIT
     - full iterations, 1 to 31
   * - [27:26]
     - CRC_SEL
     - 0 none, 1 CRC24A, 2 CRC24B

Bits not listed are reserved and ignored.

LDPC_ENC descriptors (OPCODE 4) use word 0 as LDPC descriptors do, but only
BG, RV, QM and TB_CRC16 apply. HARQ, OFFSET, STOP_SYN, STOP_CRC and MAXIT are
reserved and ignored.

Word 1 of every descriptor is the TAG, copied into the completion entry.

LDPC descriptor
~~~~~~~~~~~~~~~

One LDPC descriptor decodes one transport block of NUM_CB code blocks, all of
lifting size Z and length K' before filler.

.. list-table::
   :header-rows: 1

   * - Byte
     - Bits
     - Field
     - Description
   * - 0x00
     - 31:0
     - CTRL
     - Word 0 above
   * - 0x04
     - 31:0
     - TAG
     -
   * - 0x08
     - 8:0
     - Z
     - lifting size, one of the 51 sizes of 38.212 Table 5.3.2-1
   * - 0x08
     - 29:16
     - KPRIME
     - code-block bits before filler, including the code-block CRC
   * - 0x0C
     - 15:0
     - NCB
     - circular buffer length, 0 means the full N (66Z for BG1, 50Z for BG2)
   * - 0x0C
     - 23:16
     - NUM_CB
     - code blocks C, 1 to 255
   * - 0x0C
     - 31:24
     - LAYERS
     - rows decoded, 0 means all (46 for BG1, 42 for BG2)
   * - 0x10
     - 63:0
     - IN_ADDR
     - channel LLRs, one signed byte each, any byte address
   * - 0x18
     - 63:0
     - OUT_ADDR
     - decoded bytes, any byte address
   * - 0x20
     - 63:0
     - HARQ_RD_ADDR
     - soft buffer read by HARQ combine
   * - 0x28
     - 63:0
     - HARQ_WR_ADDR
     - soft buffer written by HARQ first transmission and combine
   * - 0x30
     - 63:0
     - CB_ADDR
     - code-block table, NUM_CB entries of 16 bytes, any byte address
   * - 0x38
     - 63:0
     - ORDER_ADDR
     - order table, 0 means row order

Derived values:

* K = 22Z (BG1) or 10Z (BG2)
* F = K − K' filler bits
* N = 66Z or 50Z
* Ncb = NCB or N
* L_CB = 24 if C > 1, else 0
* L_TB = 16 if TB_CRC16, else 24
* B = C·(K' − L_CB) output bits, which include the transport-block CRC

The code-block table gives, in word 0 of entry r, E_r, the number of LLRs of
code block r (38.212 section 5.4.2.1). E_r = 0 marks a code block that receives no
LLRs in this transmission. With HARQ off such a block is not decoded (see
`Code-block results`_). With HARQ on it is decoded like any other block, from
the HARQ buffer alone when HARQ = 2 and from soft values of 0 (filler +31)
when HARQ = 1. The LLRs of code block r start at
``IN_ADDR + E_0 + ... + E_(r−1)``. The engine writes words 1 to 3 of every
entry (see `Code-block results`_) and never writes word 0.

The LLR byte is a two's-complement value. A positive value means bit 0 is
more likely.

LDPC_ENC descriptor
~~~~~~~~~~~~~~~~~~~

One LDPC_ENC descriptor encodes one downlink transport block of NUM_CB code
blocks into its rate-matched codeword bits (see `LDPC encoding`_). Z, KPRIME,
NCB and NUM_CB have the layout and meaning of the LDPC descriptor, and the
derived values K, F, N, Ncb, L_CB, L_TB and B are those of the LDPC
descriptor.

.. list-table::
   :header-rows: 1

   * - Byte
     - Bits
     - Field
     - Description
   * - 0x00
     - 31:0
     - CTRL
     - Word 0 above, OPCODE 4
   * - 0x04
     - 31:0
     - TAG
     -
   * - 0x08
     - 8:0
     - Z
     - lifting size
   * - 0x08
     - 29:16
     - KPRIME
     - code-block bits before filler, including the code-block CRC
   * - 0x0C
     - 15:0
     - NCB
     - circular buffer length, 0 means the full N
   * - 0x0C
     - 23:16
     - NUM_CB
     - code blocks C, 1 to 255
   * - 0x10
     - 63:0
     - IN_ADDR
     - transport-block payload, A/8 bytes, any byte address
   * - 0x18
     - 63:0
     - OUT_ADDR
     - codeword bits, ceil(G/8) bytes, any byte address
   * - 0x20
     - 23:0
     - E0
     - codeword bits of each code block r < E_SWITCH
   * - 0x24
     - 23:0
     - E1
     - codeword bits of each code block r ≥ E_SWITCH
   * - 0x28
     - 7:0
     - E_SWITCH
     - first code block that takes E1, at most NUM_CB

Bytes 0x0F and 0x2C to 0x3F and the bits not listed are reserved and ignored.
The payload has A = B − L_TB bits. The codeword has G = E_SWITCH·E0 +
(C − E_SWITCH)·E1 bits. 38.212 section 5.4.2.1 gives the first C − (G/(N_L·Qm)
mod C) code blocks the smaller E, so software sets E_SWITCH to that count.

TURBO descriptor
~~~~~~~~~~~~~~~~

One TURBO descriptor decodes one LTE code block of K bits that is already
de-rate-matched.

.. list-table::
   :header-rows: 1

   * - Byte
     - Bits
     - Field
     - Description
   * - 0x00
     - 31:0
     - CTRL
     - Word 0 above
   * - 0x04
     - 31:0
     - TAG
     -
   * - 0x08
     - 12:0
     - K
     - block size, one of the 188 sizes of 36.212 Table 5.1.3-3
   * - 0x0C
     - 9:0
     - F1
     - QPP coefficient f1
   * - 0x0C
     - 25:16
     - F2
     - QPP coefficient f2
   * - 0x10
     - 63:0
     - IN_ADDR
     - three streams d(0), d(1), d(2) of K + 4 signed bytes each, back to back
   * - 0x18
     - 63:0
     - OUT_ADDR
     - K/8 decoded bytes

CODE_LOAD descriptor
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Byte
     - Bits
     - Field
     - Description
   * - 0x00
     - 31:0
     - CTRL
     - Word 0 above
   * - 0x04
     - 31:0
     - TAG
     -
   * - 0x10
     - 63:0
     - TABLE_ADDR
     - code table, 4-byte aligned

CODE_LOAD reads the 32-byte table header and checks the magic word, word 1
bits [7:0], word 2 bits [15:0], word 3 bits [7:0] and [23:16], and that words
4 to 7 are 0. When the header matches, the engine records TABLE_ADDR for the
base graph, sets STATUS.BG1_LOADED or BG2_LOADED and completes with OK.
Otherwise the previous registration of that base graph stays, and the job
completes with TABLE_ERROR. The table stays in host memory, and each LDPC job
reads the part it needs, so software must not change a registered table while
LDPC jobs run.

.. list-table:: Code table header
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - magic 0x4350_444C (bytes "LDPC")
   * - 1
     - [7:0] base graph, 1 or 2
   * - 2
     - [15:0] edge count, 316 for BG1 and 197 for BG2
   * - 3
     - [7:0] rows (46 or 42), [23:16] columns (68 or 52)
   * - 4 to 7
     - 0

Eight edge arrays follow the header, one per set index i_LS = 0 to 7 of
38.212 Table 5.3.2-1, at byte ``32 + 4·E·i_LS`` for E edges. Entry e of an
array is one 32-bit word: [8:0] the shift value V of 38.212 Tables 5.3.2-2
and 5.3.2-3, [22:16] the column, [29:24] the row. Entries are sorted by row,
then by column. The shift applied at lifting size Z is V mod Z. V may be any
value below 512. For LDPC_ENC jobs the shifts of the core columns Kb to
Kb + 3 (22 to 25 for BG1, 10 to 13 for BG2) in rows 0 to 3 must keep the
structure of the standard tables (``doc/ldpc_enc_core.rst``, Core columns).

Order table
~~~~~~~~~~~

An LDPC job may name an order table. It is a list of 16-bit edge indices into
the job's edge array, one per edge of the decoded rows, at most 316 entries,
little-endian. The edges of each row must be contiguous. The list sets the
order in which rows are decoded and the order of edges within a row. An
edge index at or above the edge count, a row index outside the decoded rows,
a repeated edge, a missing edge or a row whose edges are not contiguous
(edges of row a, then of row b, then again of row a) makes the job complete
with DESC_ERROR before any LLR is read. Such a job reads only the code table
and the order table, and writes only its completion entry. The order of rows
changes decoded results, but the order of edges within a row does not.

Without an order table, rows are decoded in increasing index, and edges in
increasing column.

Completion entry
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - 31:0
     - TAG
     - from the descriptor, or 0 when the descriptor could not be fetched
   * - 1
     - 7:0
     - STATUS
     - status code below
   * - 1
     - 9:8
     - QUEUE
     - submission ring
   * - 1
     - 23:16
     - OPCODE
     - from the descriptor, or 0 when it could not be fetched
   * - 1
     - 24
     - TB_CRC_OK
     - the transport-block CRC (LDPC, see `Output`_) or the selected CRC
       (TURBO) passed
   * - 1
     - 25
     - CB_CRC_ALL
     - every code block was decoded and passed its CRC (LDPC)
   * - 1
     - 26
     - HARQ_INCOMPLETE
     - the HARQ write buffer is incomplete, see `HARQ`_
   * - 2
     - 15:0
     - INDEX
     - ring index of the descriptor
   * - 2
     - 31:16
     - CB_DONE
     - code blocks decoded, 0 when STATUS is not OK
   * - 3
     - 15:0
     - ITERATIONS
     - iterations summed over the code blocks
   * - 3
     - 23:16
     - MAX_ITERATIONS
     - largest iteration count of a code block
   * - 4
     - 31:0
     - SYNDROME_WEIGHT
     - final syndrome weights summed over the code blocks
   * - 5
     - 31:0
     - DECODE_CYCLES
     - performance count
   * - 6
     - 31:0
     - HAZARD_STALLS
     - performance count, HALF_ITERATION_MAX for TURBO
   * - 7
     - 31:0
     - BANK_STALLS
     - performance count, bank-conflict stalls for TURBO

Words 5 to 7 are performance counts. They are not part of the reference
model and tests compare them only against limits. For TURBO jobs the
cycle count of a half-iteration runs from its first fetch to its last
extrinsic write. DECODE_CYCLES is the sum of these counts over the
half-iterations run. With STOP_CRC these can include one decoder-1
half-iteration after the passing iteration, which runs while that iteration's
CRC is checked and whose results are not used. HALF_ITERATION_MAX is the
largest of the counts, and word 7 counts cycles in which an access waited for
a memory bank.

.. list-table:: Status codes
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - the job ran to its end, and decoding success is in the CRC flags
   * - 1
     - DESC_ERROR
     - a field check failed, and the job made no data transfer
   * - 2
     - UNSUPPORTED
     - reserved, never written by this build
   * - 3
     - ABORTED
     - the ring was aborted before the job committed
   * - 4
     - TIMEOUT
     - JOB_TIMEOUT expired before the job committed
   * - 5
     - SLVERR
     - a transaction of the job, or its descriptor fetch, returned SLVERR
   * - 6
     - DECERR
     - as SLVERR, with DECERR
   * - 7
     - NO_CODE_TABLE
     - LDPC or LDPC_ENC job for a base graph with no registered code table
   * - 8
     - TABLE_ERROR
     - CODE_LOAD header check failed

An OK LDPC_ENC completion has CB_DONE = NUM_CB, DECODE_CYCLES the cycles
from the encoder taking the job to its commit, and 0 in TB_CRC_OK,
CB_CRC_ALL, HARQ_INCOMPLETE, ITERATIONS, MAX_ITERATIONS, SYNDROME_WEIGHT,
HAZARD_STALLS and BANK_STALLS. DECODE_CYCLES is a performance count, so the
model leaves it out.

Only OK completions carry meaningful CRC flags, code-block counts,
iterations and weights. The other statuses write 0 there. A job stopped by
an abort, a timeout or an AXI error therefore reports CB_DONE 0, however
many code blocks it had decoded before the stop. A job that completes with
DESC_ERROR or NO_CODE_TABLE leaves its HARQ write buffer untouched.

Code-block results
~~~~~~~~~~~~~~~~~~

.. list-table:: Code-block table entry (16 bytes)
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Description
   * - 0
     - 31:0
     - E
     - written by software
   * - 1
     - 4:0
     - ITERATIONS
     - iterations run
   * - 1
     - 5
     - CRC_OK
     - CRC24B passed (C > 1), or the transport-block CRC passed (C = 1)
   * - 1
     - 6
     - SYNDROME_OK
     - final syndrome weight is 0
   * - 1
     - 22:8
     - SYNDROME_WEIGHT
     - unsatisfied checks in the last iteration
   * - 1
     - 31
     - DONE
     - 1 for every decoded code block
   * - 2
     - 31:0
     - DECODE_CYCLES
     - performance count from the first read to the last write of the decode
   * - 3
     - 15:0
     - HAZARD_STALLS
     - performance count, saturating
   * - 3
     - 31:16
     - BANK_STALLS
     - performance count, saturating

A code block with E_r = 0 and HARQ off is not decoded. Its result word 1 is
0, its output bytes are not written (see Output for a byte shared with a
decoded block), and it counts as a CRC failure.

Descriptor checks
~~~~~~~~~~~~~~~~~

A descriptor that fails any check below completes with DESC_ERROR, and the
engine makes no other transfer for it.

* OPCODE is 1, 2, 3 or 4.
* Every address field has bits 63 to 48 at 0.
* In an LDPC descriptor, Z is a valid lifting size, QM is 1, 2, 4, 6 or 8,
  MAXIT is not 0, NUM_CB is not 0 and HARQ is not 3.
* In an LDPC descriptor, K' is at least 2Z + 1 and at most K, NCB is 0 or
  between K − 2Z and N, LAYERS is 0 or between 4 and the row count, and
  C · (K' − L_CB) is a whole number of bytes.
* In an LDPC descriptor with NUM_CB above 1, K' is above L_CB = 24. This
  only refuses small lifting sizes, where 2Z + 1 is at most 24.
* In an LDPC_ENC descriptor, Z, QM, NUM_CB, K' and NCB pass the LDPC
  checks above (LAYERS, HARQ and MAXIT are not checked), and
  A = C · (K' − L_CB) − L_TB is a whole number of bytes and at least 8.
* In an LDPC_ENC descriptor, E_SWITCH is at most NUM_CB, and each of E0 (when
  E_SWITCH is above 0) and E1 (when E_SWITCH is below NUM_CB) is a multiple of
  QM. E_r = 0 is allowed.
* In a TURBO descriptor, K is a valid LTE size, MAXIT is not 0 and CRC_SEL
  is not 3.

F1 and F2 are not checked. They must be the pair that 36.212 Table 5.1.3-3
gives for K. With another pair the decoded bits are undefined, but the job
still completes.

A check that needs the code table (order table contents, see `Order
table`_) is made after the job starts and before any LLR is read.

Decoding
--------

The reference model reproduces the following arithmetic exactly. Saturation
is symmetric, and sat_n(x) clamps x to ±(2^(n−1) − 1).

Rate recovery
~~~~~~~~~~~~~

Rate recovery follows 38.212 sections 5.4.2.1 and 5.4.2.2 in reverse, for
each code block r with E = E_r.

1. Each input byte x becomes sat6(x).
2. Bit de-interleaving. The value at input position i + j·Qm (i < Qm,
   j < E/Qm) is e_(i·E/Qm + j). When E is not a multiple of Qm, E/Qm is
   rounded down and the last E mod Qm LLRs of the block are ignored. The
   next block's LLRs still start at ``IN_ADDR + E_0 + ... + E_r``.
3. Bit selection. With k0 from 38.212 Table 5.4.2.1-2, e_k belongs to
   circular-buffer position p_k, where p_0 is the first non-filler position at
   or after k0 and each p_(k+1) is the next non-filler position after p_k,
   wrapping at Ncb. Filler positions are K' − 2Z to K − 2Z − 1.
4. Accumulation. The soft value at position p is sat6 of the running sum of
   every e_k mapped to p, added in increasing k.
5. Filler positions hold +31. Positions that received no value hold 0.
6. The codeword LLR of bit n is the soft value of position n − 2Z for
   2Z ≤ n < 2Z + Ncb, and 0 for the punctured bits n < 2Z and for
   n ≥ 2Z + Ncb.

HARQ
~~~~

With HARQ = 1 the soft values after step 5 are written to the write buffer.
With HARQ = 2 the buffer at HARQ_RD_ADDR is read first and each soft value
becomes sat6(old + new) before step 5. Filler positions stay +31. The buffer
of code block r starts at byte ``r · S`` with S = ceil(6·Ncb/8) rounded up to
a multiple of 32. Position p occupies bits 6p to 6p + 5 of that buffer as a
little-endian bit string, two's complement. Filler positions are written
as 0. The write covers bytes 0 to ceil(6·Ncb/8) − 1 of the code block's
buffer. Bits above 6·Ncb in its last byte are written as 0, and the bytes up
to S are not written.

A job's HARQ reads start only after every earlier HARQ write of the instance
has its B response. An LDPC job whose HARQ field is not 0 reports
HARQ_INCOMPLETE as 1 unless its whole write buffer was written and every HARQ
write of the job returned OKAY, or it completed with DESC_ERROR or
NO_CODE_TABLE. Every other job reports 0.

LDPC decoding
~~~~~~~~~~~~~

Layered offset min-sum over the decoded rows, in the row order of the order
table. Values: LLR λ_n (6 bits), posterior P_n (8 bits) of each column n of
degree 2 or more, message R_(m,n) (sign and 5-bit magnitude) on each edge.
The degree-1 columns (one per extension row) keep λ_n. Edges of undecoded rows
are ignored, and so are the columns that only those rows use.

At the start, P_n = λ_n and every R = 0.

For each row m in order, for each of its Z check equations:

1. For each edge n, Q_n = sat8(P_n − R_(m,n)) for a column of degree 2 or
   more, and Q_n = λ_n for a degree-1 column.
2. Magnitude a_n = min(\|Q_n\|, 31), sign s_n = 1 when Q_n < 0.
   min1 and min2 are the smallest and second smallest a_n, idx the edge of
   min1, S the XOR of every s_n.
3. The read-time hard decision of an edge is h_n = 1 when P_n < 0 for a column
   of degree 2 or more, and when λ_n + R_(m,n) < 0 for a degree-1 column,
   using R before this update. The equation is satisfied when the XOR of
   h_n over its edges is 0.
4. R_(m,n) = (−1)^(S ⊕ s_n) · max((n = idx ? min2 : min1) − OFFSET, 0).
5. P_n = sat8(Q_n + R_(m,n)) for each column of degree 2 or more. A hard
   decision has changed when the sign bit of the new P_n differs from that of
   the old one.

An iteration passes over every decoded row once. After an iteration:

* The syndrome weight is the number of unsatisfied equations seen in step 3
  during that iteration.
* With STOP_SYN, decoding stops when the weight is 0 and no hard decision
  changed during the iteration.
* With STOP_CRC, the code block's hard decisions (bit n is 1 when P_n < 0) are
  checked with CRC24B when C > 1, or with the transport-block CRC when C = 1,
  and decoding stops when it passes.
* Decoding stops after MAXIT iterations.

In the code block's result, ITERATIONS is the number of iterations run, the
weight is that of the last iteration, and CRC_OK is the CRC of the final hard
decisions.

Note that a degree-1 LLR saturated at ±31 with the wrong sign can never be
corrected when OFFSET is 1 or more, because a message magnitude is at most
31 − OFFSET. Its equation then stays unsatisfied, the syndrome stop does not
fire and decoding runs to MAXIT, although the information bits may be right.
The CRC stop is not affected.

Output
~~~~~~

Bits 0 to K' − L_CB − 1 of each code block, in code-block order, form the B
output bits. Output bit b goes to byte ``OUT_ADDR + b/8`` at bit position
7 − (b mod 8). The transport-block CRC is checked over all B bits.

A code block that is not decoded (E_r = 0 and HARQ off) keeps its place in
the B bits. A byte that holds bits of that block only is not written. A byte
that it shares with a decoded block is written, with 0 in the bits of the
block that was not decoded. TB_CRC_OK is 0 when a code block was not
decoded.

LDPC encoding
~~~~~~~~~~~~~

An LDPC_ENC job follows 38.212 sections 5.1 to 5.5 for one DL-SCH transport
block, with C and K' from the descriptor. Scrambling and modulation are not
part of it.

1. Payload bit a_n (n < A) is bit 7 − (n mod 8) of byte ``IN_ADDR + n/8``,
   the bit order of the decoded output.
2. The transport-block CRC (CRC24A, or CRC16 with TB_CRC16) is computed over
   a_0 to a_(A−1) and appended, giving B bits.
3. Code block r takes the next K' − L_CB of these bits, then its CRC24B when
   C > 1, then F filler bits, which are encoded as 0.
4. LDPC encoding (38.212 section 5.3.2) with the shift values V mod Z of the
   table registered for BG by CODE_LOAD gives d_0 to d_(N−1), the codeword
   without its first 2Z systematic bits. Positions K' − 2Z to K − 2Z − 1 are
   filler positions.
5. Bit selection (38.212 section 5.4.2.1) with E = E_r: e_k is d at the k-th
   non-filler position of the sequence k0, k0 + 1, ... taken modulo Ncb, with
   k0 from 38.212 Table 5.4.2.1-2. E_r may exceed Ncb, and the selection then
   wraps as often as needed.
6. Bit interleaving (38.212 section 5.4.2.2): f_(i + j·Qm) = e_(i·E/Qm + j)
   for i < Qm and j < E/Qm.
7. The f bits of the code blocks, in code-block order, form g_0 to g_(G−1).
   Bit g_n goes to bit 7 − (n mod 8) of byte ``OUT_ADDR + n/8``. The bits of the
   last byte past G are written as 0, and no byte past it is written. A code
   block with E_r = 0 adds no bit, and a job with G = 0 writes no byte.

Turbo decoding
~~~~~~~~~~~~~~

A TURBO job decodes one LTE code block of K bits, coded as in 36.212 section
5.1.3.2 (two 8-state RSC encoders, g0 = 1 + D^2 + D^3, g1 = 1 + D + D^3,
and the QPP interleaver π(i) = (f1·i + f2·i²) mod K). A positive value means
bit 0. The decoder runs max-log-MAP on integers.

Inputs. The three streams d(0), d(1) and d(2) at IN_ADDR, each K + 4 signed
bytes, are saturated to L = sat6(x). For k < K the systematic value is
Ls(k) = L(d(0)_k), the first parity Lp1(k) = L(d(1)_k) and the second parity
Lp2(k) = L(d(2)_k). The tail values are read as 36.212 section 5.1.3.2.2
places them:

.. list-table:: Tail steps
   :header-rows: 1

   * - Encoder
     - Step K
     - Step K + 1
     - Step K + 2
   * - 1 (systematic, parity)
     - d(0)_K, d(1)_K
     - d(2)_K, d(0)_(K+1)
     - d(1)_(K+1), d(2)_(K+1)
   * - 2 (systematic, parity)
     - d(0)_(K+2), d(1)_(K+2)
     - d(2)_(K+2), d(0)_(K+3)
     - d(1)_(K+3), d(2)_(K+3)

Trellis. The state is (s1, s2, s3), the register contents from the newest.
For input bit u the feedback bit is a = u ⊕ s2 ⊕ s3, the parity bit is
p = a ⊕ s1 ⊕ s3 and the next state is (a, s1, s2). In a tail step u equals
s2 ⊕ s3, so each state has one branch. The branch metric of a branch with
input u and parity p is

   γ = (u = 0 ? Ls + La : 0) + (p = 0 ? Lp : 0)

with La = 0 in the tail steps.

Half-iterations. Iteration i (1 to MAXIT) is half-iteration 2i − 1, decoder 1
on the natural order, followed by half-iteration 2i, decoder 2 on the
interleaved order. Decoder 1 uses Ls(k), Lp1(k) and La(k) = Le2(k), the
value decoder 2 last stored for natural position k. Decoder 2 at its step k
uses Ls(π(k)), Lp2(k) and La = Le1(π(k)). Every La is 0 in half-iteration 1,
and Le2 is 0 until decoder 2 has run.

Segments and windows. With M = K/8, step k belongs to segment j = k div M.
A segment is cut into windows of 32 steps from its start, and its last window
holds the remaining steps (M mod 32, or 32). Metrics are unbounded integers.

* α runs forward through the whole segment, with α_(k+1)(s') = max over the
  branches s → s' of α_k(s) + γ. At step 0, α(0) = 0 and every other state
  has −512. At the start of segment j > 0, α is the vector that segment j − 1
  reached at that step in the previous run of the same decoder, or all 0 in
  its first run.
* β runs backward inside each window only, with β_k(s) = max over the
  branches s → s' of γ + β_(k+1)(s'). At the end of the last window of
  segment 7 (step K), β is the result of the three tail steps from
  β_(K+3) = 0 in every state.
  At every other window end, β is the vector that the window starting at that
  step reached at its first step in the previous run of the same decoder, or
  all 0 in its first run.
* A common offset added to a start vector changes no result, so an
  implementation may store these vectors relative to one state and may hold
  metrics modulo 2^12. Their spread stays below 2^11.

Outputs of step k. With Λ0 and Λ1 the largest α_k(s) + (p = 0 ? Lp : 0) +
β_(k+1)(s') over the branches with u = 0 and with u = 1, the values are:

* the raw extrinsic value e = Λ0 − Λ1
* the stored extrinsic value Le = sat8(floor(e · S / 16)), where S is
  EXT_SCALE, and 16 when EXT_SCALE is 0
* the a-posteriori value Λ = Ls + La + e, using the same Ls and La as the
  branch metrics. Its hard decision is 1 when Λ < 0.

Hard decisions and stopping. The hard decisions of iteration i are those of
half-iteration 2i (decoder 2), placed at natural position π(k). After each
iteration, with STOP_CRC set and CRC_SEL 1 (CRC24A) or 2 (CRC24B), the K hard
decisions are checked, and decoding stops when the remainder is 0. Decoding
stops after MAXIT iterations in any case. STOP_CRC with CRC_SEL 0 has no
effect.

Results. The output is the hard decisions of the last iteration run, bit b at
byte OUT_ADDR + b/8, bit position 7 − (b mod 8), K/8 bytes. The OK completion
entry has ITERATIONS and MAX_ITERATIONS set to the iterations run, CB_DONE 1,
TB_CRC_OK and CB_CRC_ALL both set when CRC_SEL is not 0 and the output passes
the selected CRC, and SYNDROME_WEIGHT 0. A TURBO job makes no HARQ,
code-block table or result transfer, so HARQ_INCOMPLETE is 0.

Jobs, ordering and errors
-------------------------

Job life
~~~~~~~~

1. Fetch. The descriptor is read from its ring.
2. Start. Arbitration picks it, and the job timer starts.
3. Run. The job makes its reads and writes.
4. Commit. The last B response of the job's output, HARQ and result writes
   has returned OKAY. A job with no data writes (CODE_LOAD, DESC_ERROR,
   NO_CODE_TABLE) commits when its last read returns, or at
   start when it has none. After the commit the job timer stops and neither
   abort nor timeout applies.
5. Completion. The entry is written once it is ready (see `Ordering
   rules`_) and ring space is available.

Exactly one completion entry is written for every descriptor that the engine
fetched or was asked to abort.

Job start
~~~~~~~~~

The engine has two job engines. The decoder runs LDPC and TURBO jobs in start
order, and its queue holds up to four started jobs. The encoder runs LDPC_ENC
jobs in start order, one encoding and one waiting. CODE_LOAD jobs run in the
table loader, one at a time. A descriptor that fails its checks, or that its
ring's abort completes, needs no engine.

There are four job slots. A job holds a slot from its start until its entry
is written. LDPC_ENC jobs never hold more than three slots, and the other jobs
never hold more than three, so each side always has one slot that the other
cannot take. A descriptor with OPCODE 4 counts as an LDPC_ENC job also when it
fails its checks, and a descriptor whose fetch failed counts with the other
jobs.

A ring is eligible to start its head descriptor when all of these hold:

* the descriptor has been fetched and is ready,
* a slot is free for it under the rule above,
* the engine of its opcode has room: the table loader is idle for a
  CODE_LOAD, and fewer than two LDPC_ENC jobs are open (started and not
  ended) for an LDPC_ENC job. The decoder's queue always has room, because it
  holds four jobs and the decode side never holds more than three slots,
  whatever the types of the jobs in it,
* the ring has no job that has ended and waits for an older job of the same
  ring to become ready (see `Ordering rules`_).

A descriptor that needs no engine only needs the slot and the last rule.
Among the eligible rings the highest Q_CTRL.PRIORITY wins, with round-robin
within a priority. A ring whose head cannot start therefore never blocks
another ring. At most one job starts per cycle.

A CODE_LOAD goes to the table loader at its start and does not wait for
earlier jobs. An LDPC or LDPC_ENC job that starts while a CODE_LOAD is in the
loader takes no code table until that CODE_LOAD has committed (or ended by an
abort, a timeout or an error). A job that finds no registration for its base
graph when it would take its table completes with NO_CODE_TABLE.

Ordering rules
~~~~~~~~~~~~~~

* A completion entry becomes ready when its job has ended (committed, or
  completed by NO_CODE_TABLE, DESC_ERROR, a fetch error or an abort before it
  ran, or stopped and drained) and every older job of its ring is ready. Ready
  entries are written in the order in which they became ready, and entries
  that become ready in the same cycle go lowest ring first. An older entry of
  the ring is thus either written or ahead in that order, and it may still be
  on its way to memory.
* Entries of one ring are therefore written in that ring's start order. The
  order between rings follows the times at which jobs end and is free, so
  software must not rely on it. An encode job completes while a long decode
  job of another ring runs.
* A completion entry is written only after every write of that job has its B
  response.
* A job's HARQ reads wait for every earlier HARQ write of the instance.
* The order in which one job's reads and writes reach memory is otherwise
  free. Software must not let a job's input, output, HARQ, code-block and ring
  areas overlap. The result of such overlap is undefined, but the job still
  completes.
* Writes of two instances that share a memory are not ordered with each other.

Same-cycle events
~~~~~~~~~~~~~~~~~

* An ABORT write accepted in the cycle in which ``m_axi`` takes a job's last B
  response, or earlier, stops the job. When a commit and a timeout fall in the
  same cycle, the commit wins.
* When hardware sets an ERR_STATUS bit and software clears the same bit in
  the same cycle, the bit stays set.
* When Q_HEAD is written while the engine reads it, the engine sees either
  value.
* A CPL_CONS write and a CPL_PROD increment in the same cycle both apply.

Shared buffers and resources
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These are the places where two requests can meet on one address or resource.
Each gives the outcome, or says that the order is free.

* Decode jobs of two rings that name the same HARQ buffer run in job start order,
  which arbitration sets and software does not control across rings. The
  later job's HARQ reads wait for the earlier job's HARQ writes to return, so
  it combines against the complete write-back, or against the part that was
  written when the earlier job ended with HARQ_INCOMPLETE. The loader takes
  one code block at a time, so every HARQ read of a job has returned before a
  later job issues a HARQ write. Which of the two jobs goes first is free, and
  software that needs an order between two transmissions of one HARQ process
  posts them to one ring.
* A CODE_LOAD starts without waiting for earlier jobs. LDPC and LDPC_ENC jobs
  that start after it wait until it commits and then use its table, or the
  previous registration after TABLE_ERROR. A job that started before it reads
  the registration for its base graph when its engine takes it, which can be
  after the CODE_LOAD has committed, so such a job uses either table. Software
  that registers a new table while jobs of that base graph are in flight keeps
  the old table in memory unchanged until they complete.
* Encode and decode jobs run side by side and share the AXI4 manager. Their
  reads and writes are not ordered with each other, so software must not let
  an encode job's payload or codeword area overlap an area that a decode job
  writes, or the reverse, while both are in flight.
* When the completion ring is restarted with entry writes in flight,
  CPL_CTRL.RESTART clears CPL_STOPPED at once, but the engine writes no entry
  until the responses of the writes in flight have returned. It then writes
  the failed entry and every later one again, with the same content, so
  entries already in memory are rewritten unchanged. Clearing CPL_CTRL.ENABLE
  stops new entry writes only, and entry writes already issued finish and
  advance CPL_PROD.
* When an abort or timeout races a completion, a job that has committed is
  not affected and completes with its own status, and a job that has not
  committed completes with ABORTED or TIMEOUT. Either way the job has exactly
  one entry.
* Two instances on one memory keep their own rings, completion rings and job
  buffers, which software must keep apart. They may share a code table, which
  is only read. Reads and writes of the two instances are not ordered with
  each other, so one instance reads a buffer that the other writes only after
  software has seen the writer's completion. Quiesce of one instance, and its
  reset once STATUS.IDLE is 1, leave the other's transactions unchanged.

Abort
~~~~~

Writing 1 to Q_CTRL.ABORT clears Q_CTRL.ENABLE and sets Q_STATUS.ABORTING.
Then:

1. The ring fetches no further descriptors for decoding.
2. Each started job of the ring that has not committed issues no new
   transaction, waits for its issued ones, and completes with ABORTED.
3. Fetched descriptors of the ring that have not started complete with
   ABORTED, in ring order.
4. Every descriptor from Q_TAIL up to the value of Q_HEAD at the abort write is
   fetched and completes with ABORTED, in ring order, without decoding.
5. Q_STATUS.ABORTING clears when the last of these entries has been written.

The entries of steps 3 and 4 follow the ring's own started jobs, because the
entries of one ring are written in its start order. Their order against the
entries of other rings is free.

A stopped job issues no AR or AW later than 4 cycles after the cycle in which
the ABORT write is accepted, 1 cycle after the cycle in which its job timer
expires (see `Timeout`_), or 2 cycles after the cycle in which ``m_axi`` takes
its failing response (see `Errors`_), while ARREADY and AWREADY are high. Up
to two AR and two AW that were queued before then still go out when the
memory accepts them.

The ring stays disabled until software sets Q_CTRL.ENABLE again. Writes to
Q_CTRL.ENABLE while ABORTING is 1 are ignored, and so is a second ABORT
(the abort keeps the Q_HEAD value of the first). Q_CTRL.PRIORITY can still be
written.

Timeout
~~~~~~~

JOB_TIMEOUT counts cycles from job start to commit. Waiting for
completion-ring space comes after the commit and is not counted. When it
expires, the job is stopped as in an abort and completes with TIMEOUT. Other
jobs are not affected. JOB_TIMEOUT and DRAIN_TIMEOUT are sampled when the job
starts or stops, so a later write does not change a running timer.

DRAIN_TIMEOUT limits the cycles between stopping a job (abort, timeout or AXI
error) and the return of its last issued transaction. When it expires, the
engine sets ERR_STATUS.DRAIN_TIMEOUT and STATUS.FATAL and stops. Both are set
DRAIN_TIMEOUT + 6 cycles after the cycle in which the ABORT write was
accepted, DRAIN_TIMEOUT + 3 cycles after the cycle in which the job timer
expired, or DRAIN_TIMEOUT + 4 cycles after the cycle in which ``m_axi`` took
the failing response. The engine then fetches no descriptors, starts no job
and writes no further completion. A completion whose write was already
presented to the DMA in that cycle may still be written. Jobs already started
run on to their end, and their entries are not written. Only a reset
recovers.

Errors
~~~~~~

* A SLVERR or DECERR on a job's read or write stops the job as in an abort.
  It completes with the code of its first failing response in the order in
  which ``m_axi`` takes them, and with that of the R beat when a failing R
  beat and a failing B response of the job are taken in the same cycle.
  ERR_STATUS.AXI_JOB of its ring is set three cycles after the cycle in which
  ``m_axi`` takes that response. A failing response of a job that an abort or
  a timeout has already stopped changes neither its status nor
  ERR_STATUS.AXI_JOB. HARQ_INCOMPLETE follows `HARQ`_. The engine takes the
  data of a failing R beat as zeros.
* An error on a descriptor fetch completes that descriptor with the code of
  its first failing beat, TAG 0 and OPCODE 0, sets ERR_STATUS.FETCH for the
  ring and stops the ring's fetching (Q_STATUS.FETCH_STOPPED). Q_TAIL is set
  to the index after the failed descriptor. Descriptors after it that were
  already fetched are dropped without a completion and are fetched again
  later. Setting Q_CTRL.ENABLE (an accepted Q_CTRL write with ENABLE at 1 and
  ABORT at 0) clears FETCH_STOPPED. During an abort, a fetch error completes
  that descriptor the same way and the abort goes on with the next one.
* An error on a completion write leaves CPL_PROD at that entry, sets
  ERR_STATUS.CPL_WRITE and STATUS.CPL_STOPPED, and stops completion writes.
  Writing CPL_CTRL.RESTART clears CPL_STOPPED, and the engine writes the same
  entry again. RESTART while CPL_STOPPED is 0 does nothing. Up to four entry
  writes can be in flight, so entries after the failed one may already be in
  memory when the error arrives. CPL_PROD never passes the failed entry, and
  after RESTART the engine writes it and every later entry again.

Quiesce
~~~~~~~

While CTRL.QUIESCE is 1, the engine issues no new AXI address on AR or AW, for
any client, fetches no descriptor and starts no job. Bursts whose address was
accepted finish, including their W data. Jobs keep their internal state and
continue when QUIESCE clears. STATUS.IDLE is 1 while QUIESCE is 1 and no AXI
transaction is outstanding. No transaction can start while IDLE is 1, so
software may then reset the instance alone.

STATUS.BUSY is 1 while any job has started and not written its completion.

Throughput
----------

These are targets of the block. The top-level and core-level tests that
measure them are listed in the README (Measured results), and the reference
model does not model them.

* LDPC decode cycles run from the first posterior read of the first iteration
  to the last write of the last one. At BG1, Z = 384, all 46 rows and no early
  stop, edge updates fill at least 85 % of decode cycles. Hazard and bank
  stall cycles are reported per code block.
* The loader prepares the next code block during the current decode for every
  lifting size, across job boundaries. With two or more iterations, E = Ncb
  and 100 cycles of memory latency, the decoder never waits for the loader.
  This build misses the rule past two laps of the circular buffer (E above
  2·(Ncb − F), which includes E = Ncb when F is more than Ncb/2). There,
  loading a block takes up to Qm·E/32 + 10·E/(Ncb − F) + 600 cycles, and the
  decoder waits whenever that is longer than the decode.
* A turbo half-iteration takes at most K/8 + 80 cycles for every K, with no
  bank-conflict stall. The next TURBO job lands during the current decode.
* At BG1, Z = 384, code rate 1/3 (E = 25,344), 100 cycles of memory latency
  and several code blocks per job, the encoder finishes a code block every
  842 cycles or less in steady state, also while decode jobs run.
* LDPC and TURBO jobs share the decoder memories. When the job type changes,
  the first job of the new type starts to land only after the last job of
  the other type has finished, so that change is not overlapped.

Features of this build
----------------------

Every feature of this specification is in this build, so no descriptor that
passes its checks completes with UNSUPPORTED. The status code stays reserved
for later builds.
