# Abidjan-FEC

Abidjan-FEC is an uplink channel-decoder engine for 5G NR LDPC and LTE turbo
codes, written in SystemVerilog. Software talks to an instance through
descriptors in four submission rings and one completion ring in host memory,
and through a small AXI4-Lite register file. The engine reads LLRs and writes
decoded bytes, per-code-block results and completions over a 256-bit AXI4
manager port. Everything runs on one clock, 400 MHz in the ASAP7 reference
flow.

```
            AXI4-Lite                                   AXI4 256-bit manager
               |                                                 ^
        +------v------+   +-----------------------------+   +----+-----+
        |  abj_regs   |-->| abj_queue                   |<->|          |
        +-------------+   |  fetch, checks, arbitration |   |          |
                          |  job slots, code load       |   | abj_dma  |
                          |  completion ring, irq       |   |          |
                          +-------------+---------------+   |          |
                                        | job             +-+          |
                          +-------------v---------------+ | |          |
                          | abj_cb_ctrl                 |<+ +----------+
                          |  abj_rate_rec -> landing    |
                          |  output pass, abj_crc       |
                          +-------------+---------------+
                                        |
                          +-------------v---------------+
                          | abj_ldpc_core               |
                          |  scheduler, scoreboard      |
                          |  abj_ldpc_shift             |
                          |  abj_cn_array (128 lanes)   |
                          |  abj_mem: pool, landing,    |
                          |  sign memory, edge list     |
                          +-----------------------------+
```

The specification of everything seen at the ports and in memory is
`doc/interface.rst`. The C register header is `sw/include/abj_regs.h`.

## What works in this build

The front end and the DMA run at the top level. The LDPC decoder units are
complete and tested at unit and core level, but are not yet connected to
`abj_top`, so an LDPC descriptor that passes its checks completes with
UNSUPPORTED in this build.

| Feature | State | Tested by |
|---|---|---|
| AXI4-Lite registers, reset values, access types | top level | `top_reg_reset` |
| Four submission rings, prefetch, priority then round-robin | top level | `top_ring_*`, `top_arbitration`, `top_random` |
| Descriptor checks (DESC_ERROR without data traffic) | top level | `top_ring_basic` |
| CODE_LOAD header check and registration | top level | `top_ring_basic` |
| Completion ring, coalesced interrupt by count and timer | top level | `top_ring_wrap_full`, `top_irq` |
| Abort, job timeout, fetch and completion-write errors | top level | `top_abort_timeout`, `top_errors` |
| Quiesce with idle, reset in mid-traffic, two instances on one memory | top level | `top_quiesce_reset`, `top_two_instances` |
| AXI4 manager: 16 reads and 8 writes outstanding, any byte alignment, 4 KB split, kill, quiesce | top level and unit | `dma_*` |
| LDPC core: layered offset min-sum, both base graphs, hazard scoreboard, order tables, syndrome and CRC stop | core level | `ldpc_core_*` against the C model |
| LDPC shifter at every M and q | unit | `ldpc_shift_all` |
| Check-node array | unit | `cn_array_random` |
| NR rate recovery into landing rows | unit | `rate_rec_all` against the C model |
| CRC24A, CRC24B, CRC16 at 64 bits per cycle | unit | `crc_all` |
| Code-block control: loader, output pass, byte packing, results | unit (with DMA and core) | `cb_ctrl_*` against the C model |
| FIFO order and completion order | formal and simulation | `make formal`, `formal_sva_*` |

Not in this build: the LDPC path at the top level, Z = 320 and 352 in the
decoder core, HARQ combining (modes 1 and 2 complete with UNSUPPORTED) and
the turbo decoder (TURBO descriptors complete with UNSUPPORTED).

## Measured results

| Target (requirement) | Figure | Measured by |
|---|---|---|
| LDPC utilization at BG1, Z = 384, all rows, no early stop (at least 85 %) | 87.8 % in row order, 90.0 % with a computed order table | `ldpc_core_util`, `ldpc_core_util_order` (core level, three iterations) |
| Shifter and turbo networks against a plain 128-lane rotator (at most 1.5) | 1.375 for the shifter alone; the turbo networks are not built | `make area` |
| SRAM per instance (under 1 Mbit) | 988,544 bits in 128 macros | `make synth` |
| Fixed point against floating point at 10 % BLER (within 0.1 dB) | +0.028 dB BG1 Z = 384 rate 1/3, +0.040 dB BG2 Z = 384 rate 1/5; the turbo block is not covered | `make accuracy` |
| 400 MHz at the ASAP7 slow corner | `abj_top` meets before buffering (+223.6 ps); `abj_ldpc_core`, synthesized alone, misses before buffering (-539 ps) and meets only in the estimate after buffering (+1.2 ps) | `make synth` |
| Layout with no DRC, setup or hold violation at WC and BC, equal to the RTL | `abj_crc` and `abj_ldpc_shift` pass; `abj_top` leaves 353 routing violations and the equivalence step lacks the register-file macros | `make pnr BLOCK=...` |

## Known issues

* The LDPC job path (`abj_cb_ctrl`) is not connected in `abj_top`. Its
  landing buffer has no read port for rate recovery's read-modify-write rows,
  so blocks with repetition, filler or Qm other than 2 would load wrong rows
  through it. The `cb_ctrl_*` tests avoid those cases.
* The decoder core does not take Z = 320 or 352 (four chunks per circulant).
* Rate recovery misses one input beat per cycle on some blocks after two
  design attempts: 11 of 110 blocks with filler run at 0.900 to 0.993 beats
  per cycle (`rate_rec_rate`), and lifting sizes below 64 run slower, down to
  Z/32 (`rate_rec_rate_small`). Both tests stay in the suite as known issues.
* `top_two_instances` passes under the simulator but fails under Verilator:
  the memory model reports an AR change before ready on the second
  instance's port. A scheduling race of the testbench's gated second clock is
  suspected but not confirmed, so an RTL cause is not excluded.
* A degree-1 LLR saturated at ±31 with the wrong sign blocks the syndrome
  stop when OFFSET is 1 or more, so such a block runs to MAXIT.
* The LDPC core misses 400 MHz before buffering (`doc/physical.rst`).
  `abj_top` does not yet route cleanly (353 cut-spacing and end-of-line
  violations on M4 to V6), hold repair reaches its buffer limit, and the
  equivalence step has no model of the register-file macros.
* The ring-order property of the descriptor prefetch is proved only to a
  bound of 11 cycles.
* CI took 16 minutes on eight cores, mostly Verilator builds of the large
  testbenches, against an aim of ten minutes. Coverage and formal are not yet
  in CI.
* Not yet checked at the top level: completion words 5 to 7, the
  16-bit index wrap, DRAIN_TIMEOUT with STATUS.FATAL.

The tests listed in `dv/known_issues.list` run in every CI pass and are
reported apart.

## Running the checks

```
make ci
```

runs lint (Verilator `-Wall` and slang on every file list in `rtl/`), the
reference-model checks, every self-checking test under the simulator and
under Verilator, the elaboration check of the synthesis tool, and the mutant
run. It ends with a line `N passed, N failed`. `.ci/run` installs what the
checks need and calls `make ci`. Targets outside CI: `make synth`,
`make area`, `make pnr BLOCK=NAME`, `make coverage`, `make formal` and
`make accuracy`. Which tool carries out each step, with its version, is in
`tools/README.rst`. The Python checks use py3gpp 0.6.0 and NumPy.

## Documents

| File | Content |
|---|---|
| `doc/interface.rst` | ports, registers, descriptors, completions, decoding arithmetic, ordering and errors |
| `doc/design_review.rst` | faults found in the architecture, with their fixes and covering tests |
| `doc/test_plan.rst` | top-level tests and cover points |
| `doc/verification.rst` | how lint, tests, elaboration and mutants run |
| `doc/ldpc.rst`, `doc/dma.rst`, `doc/rate_rec.rst` | unit notes |
| `doc/physical.rst` | memory macros, synthesis and layout figures |
| `doc/formal.rst` | formal proofs |
