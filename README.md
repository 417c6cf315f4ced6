# Abidjan-FEC

Abidjan-FEC is an uplink channel-decoder engine for 5G NR LDPC and LTE turbo
codes, written in SystemVerilog. Software talks to an instance through
descriptors in four submission rings and one completion ring in host memory,
and through a small AXI4-Lite register file. The engine reads LLRs and writes
decoded bytes, per-code-block results and completions over a 256-bit AXI4
manager port. Everything runs on one clock, 400 MHz in the ASAP7 reference
flow.

```
   AXI4-Lite                                          AXI4 256-bit manager
      |                                                         ^
+-----v------+   +------------------------------+        +------+------+
| abj_regs   |-->| abj_queue                    |<------>| abj_dma     |
+------------+   |  fetch, checks, arbitration  |        | ten clients |
                 |  job slots, code load        |        +------+------+
                 |  completion ring, irq        |               ^
                 +--------------+---------------+               |
                                | jobs                          |
                 +--------------v---------------+               |
                 | abj_dispatch                 |               |
                 +-------+---------------+------+               |
                         |               |                      |
+------------------------v---+   +-------v--------------+       |
| abj_cb_ctrl (LDPC)         |   | abj_turbo_core       |       |
|  abj_rate_rec, abj_harq    |   |  abj_turbo_ctrl      |<------+
|  output pass, abj_crc      |<--|  abj_turbo_qpp, _net |       |
|  abj_ldpc_core             |   |  abj_turbo_siso (x8) |       |
|   scheduler, scoreboard    |   |  abj_turbo_mem       |       |
|   abj_ldpc_shift           |   +----------------------+       |
|   abj_cn_array (128 lanes) |   override ports into the        |
|   abj_mem: pool, landing,  |   shared macros                  |
|   sign memory, edge list   |--------------------------------->+
+----------------------------+
```

The specification of everything seen at the ports and in memory is
`doc/interface.rst`. The C register header is `sw/include/abj_regs.h`.

## What works in this build

Every feature of the specification runs at the top level: LDPC transport
blocks (both base graphs, every lifting size) with HARQ combining, LTE turbo
code blocks (all 188 sizes), CODE_LOAD, and the rings, interrupts, errors,
abort, timeout and quiesce of the front end. No descriptor that passes its
checks completes with UNSUPPORTED.

| Feature | Tested by |
|---|---|
| AXI4-Lite registers, reset values, access types, LOADER_WAIT | `top_reg_reset`, `top_ldpc_loader` |
| Four submission rings, prefetch, priority then round-robin, 16-bit index wrap | `top_ring_*`, `top_arbitration`, `top_random`, `top_index_wrap` |
| Descriptor checks, CODE_LOAD header check, NO_CODE_TABLE | `top_ring_basic` |
| Completion ring, coalesced interrupt, performance words | `top_ring_wrap_full`, `top_irq`, `top_cpl_counts` |
| Abort, job timeout, fetch and completion-write errors, DRAIN_TIMEOUT | `top_abort_timeout`, `top_errors`, `top_drain_timeout` |
| Quiesce with idle, reset in mid-traffic, two instances on one memory | `top_quiesce_reset`, `top_two_instances` |
| AXI4 manager: 16 reads and 8 writes outstanding, any byte alignment, 4 KB split, kill, quiesce | `dma_*` |
| LDPC transport blocks end to end against the C model, Qm 1 to 8, rv 0 to 3, filler, limited Ncb, repetition, stop modes | `top_ldpc_*` |
| HARQ first transmission and combining, interrupted write-back, E = 0 blocks, Z = 320 and 352 | `top_harq_*`, `harq_*` |
| LDPC core: layered offset min-sum, hazard scoreboard, order tables, four-chunk layout | `ldpc_core_*` |
| LDPC shifter at every M and q; check-node array | `ldpc_shift_all`, `cn_array_random` |
| NR rate recovery; CRC24A, CRC24B, CRC16 | `rate_rec_all`, `crc_all` |
| Turbo decoding end to end against the C model, every K, CRC stop, abort, SLVERR, reset, LDPC and TURBO interleaved | `top_turbo_*`, `turbo_core_*` |
| Turbo SISO array, QPP addresses and networks at every K | `turbo_siso_*`, `turbo_il_*` |
| FIFO, completion and fetch order; turbo network permutation | `make formal`, `formal_sva_*` |

## Measured results

| Target (requirement) | Figure | Measured by |
|---|---|---|
| LDPC utilization at BG1, Z = 384, all rows, no early stop (at least 85 %) | 87.3 % at the top level; 87.8 % at core level in row order, 90.0 % with a computed order table | `top_ldpc_utilization`; `ldpc_core_util`, `ldpc_core_util_order` |
| Turbo half-iteration (at most K/8 + 80 cycles, no bank-conflict stall) | within the limit for every half-iteration of every K run, 814 of 848 cycles at K = 6144; no bank stall, by construction and asserted | `top_turbo_cycles`, `top_turbo_sizes_*`, `turbo_core_*`, `turbo_siso_*` |
| Shifter and turbo networks against a plain 128-lane rotator (at most 1.5) | 1.435 | `make area` |
| SRAM per instance (under 1 Mbit) | 988,544 bits in 128 macros, shared by both decoders | `make synth` |
| Fixed point against floating point at 10 % BLER (within 0.1 dB) | +0.028 dB BG1 Z = 384 rate 1/3, +0.040 dB BG2 Z = 384 rate 1/5, +0.012 dB turbo K = 6144 rate 1/3 | `make accuracy` |
| 400 MHz at the ASAP7 slow corner | met in the layout estimate (+28.6 ps); 802 endpoints still have negative slack before repair, worst -271.6 ps | `make synth` |
| Layout with no DRC, setup or hold violation at WC and BC, equal to the RTL | top laid out unit by unit; `abj_regs` and `abj_queue` pass; `abj_dispatch`, `abj_turbo_core`, `abj_dma` and `abj_ldpc_core` miss, see Known issues | `make pnr BLOCK=NAME`, `make pnr-all` |

## Known issues

* The full top meets 400 MHz only in the layout estimate of `make synth`
  (+28.6 ps). Before repair, 802 endpoints still miss, worst -271.6 ps: 742
  in the rate-recovery pass loop and divider, the rest in the DMA read output
  and write data and 4 in the LDPC core (`doc/physical.rst`). Two rounds of
  pipelining closed the core alone, the output pass, the packer and the CRC
  steps, but not these.
* The top (605,067 cells and 128 macros after synthesis) is laid out unit by
  unit from one config and SDC (`doc/physical.rst`). `abj_regs` and
  `abj_queue` route with no DRC violation, no setup or hold violation at WC
  and BC, and equal to their RTL. `abj_dispatch` and `abj_turbo_core` miss hold
  at BC by 9.3 ps. `abj_dma` still had 26 to 30 router DRC violations at the
  pin edges of its read-buffer macros when routing was stopped. `abj_ldpc_core` stopped in clock tree
  synthesis with a 429 ps skew between its flops and its macros, and
  `abj_rate_rec` and `abj_harq` have not been laid out. The units leave out
  the loader, output pass and packer of `abj_cb_ctrl` around its core, and the
  removal check of the synchronized reset, which belongs to the top, has not
  been made.
* The synthesized top does not finish an LDPC job in the simulator when every
  flop starts at X (`gate_ldpc_single_cb`, `make gate`). The read pointer and
  count of the dispatch FIFO in `abj_job_ctrl`, `open_q` of `abj_dispatch`
  and the loader addresses turn X when the first job is dispatched, and the
  AXI4 read channel carries X from then on. Before that, `no_table_job_q` of
  `abj_job_ctrl` turns X, because it loads the FIFO entry at the read pointer
  on every cycle, also while the FIFO is empty. From a random two-state start
  the same netlist completed the job with status OK, so the hang comes from X.
  The netlist leaves reset with every control output known (`gate_reset`).
* At Z = 320 and 352 a code block lands only after the previous decode and
  output pass, so the decoder waits for the loader there (design review
  row 12 is not built). Every other lifting size keeps the load overlap.
* Below Z = 32 rate recovery takes less than one input beat per cycle,
  about Z/32 once its input FIFO is full, because such a block has more
  landing rows than beats (`rate_rec_rate_small`). In the top-level runs the
  decoder never waited because of it.
* A degree-1 LLR saturated at +-31 with the wrong sign blocks the syndrome
  stop when OFFSET is 1 or more, so such a block runs to MAXIT.
* HARQ write-back runs at about 0.6 beats per cycle at 100 cycles of latency,
  because each column is one short burst and eight write bursts may be open.
  The combiner holds about 12,700 flops of column registers.
* The ring-order property of the descriptor prefetch is proved only to a
  bound of 11 cycles.
* `make ci` took 1,425 s (24 minutes) on eight cores (`.ci/run`), against an
  aim of ten minutes. Every unit now runs at the top level, but coverage
  and formal are not yet in CI. Coverage was not measured this session.
  `make formal` passes outside CI (9 tasks passed, the listed unbounded
  fetch-order proof timed out at 600 s).
* The top metric bits of the turbo SISOs (bit 11 of the modulo compare,
  bit 10 of the stored beta) are never reached by any test. Their widths rest
  on the spread bound in `doc/turbo_siso.rst`.

The tests listed in `dv/known_issues.list` run in every CI pass and are
reported apart.

## Running the checks

```
make ci
```

runs lint (Verilator `-Wall` and slang on every file list in `rtl/`), the
reference-model checks, every self-checking test under the simulator and
under Verilator, the elaboration check of the synthesis tool, and the mutant
run, all in one job pool. The test step prints a line `N passed, N failed`.
`.ci/run` installs what the checks need and calls `make ci`. Targets outside CI: `make synth`,
`make area`, `make gate` (the synthesized top in the simulator), `make pnr BLOCK=NAME`,
`make pnr-all`, `make coverage`, `make formal` and `make accuracy` and `make turbo-clique`
(also run by the model checks).
Which tool carries out each step, with its version, is in
`tools/README.rst`. The Python checks use py3gpp 0.6.0 and NumPy.

## Documents

| File | Content |
|---|---|
| `doc/interface.rst` | ports, registers, descriptors, completions, decoding arithmetic, ordering and errors |
| `doc/design_review.rst` | faults found in the architecture, with their fixes and covering tests |
| `doc/test_plan.rst` | top-level tests and cover points |
| `doc/verification.rst` | how lint, tests, elaboration and mutants run |
| `doc/ldpc.rst`, `doc/dma.rst`, `doc/rate_rec.rst`, `doc/cb_ctrl.rst`, `doc/harq.rst` | LDPC path unit notes |
| `doc/turbo.rst`, `doc/turbo_siso.rst`, `doc/turbo_il.rst` | turbo unit notes |
| `doc/physical.rst` | memory macros, synthesis and layout figures |
| `doc/formal.rst` | formal proofs |
