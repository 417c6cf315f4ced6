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
| abj_ldpc (LDPC)            |   | abj_turbo_core       |       |
|  abj_cb_ctrl               |   |  abj_turbo_ctrl      |<------+
|   abj_rate_rec, abj_harq   |<--|  abj_turbo_qpp, _net |       |
|   output pass, abj_crc     |   |  abj_turbo_siso (x8) |       |
|  abj_ldpc_core             |   |  abj_turbo_mem       |       |
|   scheduler, scoreboard    |   +----------------------+       |
|   abj_ldpc_shift           |                                  |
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
checks completes with UNSUPPORTED. One top-level testbench (`dv/top`, with
the memory model, bus model, testbench tasks and model binding of `dv/common`) runs
every top-level test against the C reference models.

| Feature | Tested by |
|---|---|
| AXI4-Lite registers, reset values, access types, LOADER_WAIT | `top_reg_reset`, `top_ldpc_loader` |
| Four submission rings, prefetch, priority then round-robin, 16-bit index wrap | `top_ring_*`, `top_arbitration`, `top_random`, `top_index_wrap` |
| Descriptor checks, order-table checks (split rows included), K' against L_CB with several code blocks, CODE_LOAD header check, NO_CODE_TABLE | `top_ring_basic`, `top_desc_fields`, `top_desc_kprime_lcb` |
| Completion ring, coalesced interrupt, performance words, completion-write errors | `top_ring_wrap_full`, `top_irq`, `top_cpl_counts`, `top_cpl_decerr` |
| Abort, job timeout, fetch errors, SLVERR and DECERR on every job client, DRAIN_TIMEOUT, completion fields of a stopped job | `top_abort_timeout`, `top_errors`, `top_harq_faults`, `top_ldpc_faults`, `top_ldpc_stopped`, `top_turbo_faults`, `top_drain_timeout` |
| Quiesce with idle, reset in mid-traffic, two instances on one memory | `top_quiesce_reset`, `top_two_instances` |
| AXI4 manager: 16 reads and 8 writes outstanding, any byte alignment, 4 KB split, kill, quiesce | `dma_*` |
| LDPC transport blocks end to end against the C model, every lifting-size class of both base graphs, Qm 1 to 8, rv 0 to 3, filler, limited Ncb, repetition, stop modes | `top_ldpc_*` |
| Loader one code block ahead of the decoder, judged at Z = 384, 352, 320, 36, 16 and 2 | `top_ldpc_loader*`, `cb_ctrl_loader_*` |
| HARQ first transmission and combining, interrupted write-back, E = 0 blocks, Z = 320 and 352 | `top_harq_*`, `harq_*` |
| LDPC core: layered offset min-sum, hazard scoreboard, order tables, four-chunk layout | `ldpc_core_*` |
| LDPC shifter at every M and q; check-node array | `ldpc_shift_all`, `cn_array_random` |
| NR rate recovery; CRC24A, CRC24B, CRC16 | `rate_rec_all`, `rate_rec_rate`, `crc_all` |
| Turbo decoding end to end against the C model, every K, CRC stop, abort, SLVERR, reset, LDPC and TURBO interleaved | `top_turbo_*`, `turbo_core_*` |
| Turbo SISO array, QPP addresses and networks at every K | `turbo_siso_*`, `turbo_il_*` |
| FIFO, completion and fetch order, turbo network permutation, dispatcher ownership, LDPC hazards, HARQ read-after-write, DMA read-buffer slots | `make formal`, `formal_sva_*`, `dma_slots*` |
| Line and branch coverage of the RTL and the cover points of `doc/test_plan.rst` | `make coverage` |

## Measured results

| Target (requirement) | Figure | Measured by |
|---|---|---|
| LDPC utilization at BG1, Z = 384, all rows, no early stop (at least 85 %) | 87.3 % at the top level; 87.8 % at core level in row order, 90.0 % with a computed order table | `top_ldpc_utilization`; `ldpc_core_util`, `ldpc_core_util_order` |
| Loader: the decoder never waits for the loader at two or more iterations (BG1, E = Ncb, 100 cycles of latency) | LOADER_WAIT 0 after the first block at Z = 384, 352 and 320, with and without HARQ combining, and for Z = 352 and 384 jobs mixed; also 0 at Z = 2, 16 and 36 | `top_ldpc_loader`, `top_ldpc_loader_z352`, `top_ldpc_loader_z320`, `top_ldpc_loader_mixed`, `top_ldpc_loader_small_z` |
| Turbo half-iteration (at most K/8 + 80 cycles, no bank-conflict stall) | within the limit for every half-iteration of every K run, 814 of 848 cycles at K = 6144; no bank stall, by construction and asserted | `top_turbo_cycles`, `top_turbo_sizes_*`, `turbo_core_*`, `turbo_siso_*` |
| Shifter and turbo networks against a plain 128-lane rotator (at most 1.5) | 1.435 | `make area` |
| SRAM per instance (under 1 Mbit) | 988,544 bits in 128 macros, shared by both decoders | `make synth` |
| Fixed point against floating point at 10 % BLER (within 0.1 dB) | +0.028 dB BG1 Z = 384 rate 1/3, +0.040 dB BG2 Z = 384 rate 1/5, +0.012 dB turbo K = 6144 rate 1/3, from the full sweep before its LDPC and turbo scripts became one; the quick sweeps of the merged script pass in the model checks | `make accuracy` |
| 400 MHz at the ASAP7 slow corner | met in the layout estimate (+32.8 ps) and after repair in every routed unit (at least +412 ps at WC); 81 endpoints have negative slack before repair, worst -289.4 ps, see Known issues | `make synth`, `make pnr BLOCK=NAME` |
| Layout with no DRC, setup or hold violation at WC and BC, equal to the RTL | laid out unit by unit; `abj_regs`, `abj_queue`, `abj_dispatch`, `abj_turbo_core`, `abj_dma` and `abj_cb_ctrl` pass; `abj_ldpc_core` misses (global routing congestion), see Known issues | `make pnr BLOCK=NAME`, `make pnr-all` |
| Synthesized top in the simulator from unknown flops: one LDPC and one turbo job against the C model, every control output known after reset (release check) | passes, every completion at the cycle of the RTL run | `make gate` (`gate_ldpc_single_cb`, `gate_turbo_k40_k6144`, `gate_reset`) |
| Coverage (90 % of lines and of branches, every cover point hit) | 99.1 % of lines (4,807 of 4,852), 98.4 % of branches (1,983 of 2,016), 175 of 175 cover points hit | `make coverage` |

## Release status

This build is not a release. For release 1.0, CI, `make pnr`, `make synth`,
`make formal`, `make coverage` and the gate-level targets must pass. CI
(with formal and coverage) and the gate-level runs from unknown flops pass.
`make pnr` misses on one unit, `abj_ldpc_core`, whose global routing ends
with congestion, and `make synth` reports negative slack before repair, both
under Known issues.

## Known issues

* 400 MHz is met by the layout estimate of `make synth` (+32.8 ps), and
  every unit that has been routed meets setup at WC after repair by at least
  412 ps. Before repair, 81 endpoints of the final RTL have negative slack,
  worst -289.4 ps: 80 bits of the output packer's assembly register behind
  its byte position, whose 256-bit shift has no buffers before repair, and
  the issue-stage mark of the LDPC scoreboard (-97.0 ps). Synthesis trades
  spare time between units, so these endpoints move with any change of the
  RTL. The run before the last scheduler change had 59, worst -79.4 ps, in
  rate recovery, the turbo landing write data and the same mark
  (`doc/physical.rst`).
* `abj_ldpc_core` has no layout. Its second attempt ended in global routing
  with 397,462 tracks over capacity, nearly all horizontal and inside the
  field of its 124 macro rows, where only M6 crosses the macros. A third
  attempt would place the macros in columns along the core edges
  (`doc/physical.rst`). The other six units route with no DRC violation,
  meet setup and hold at WC and BC and are proven equal to their RTL, on the
  RTL of this build, with hold margins at BC of 2.8 to 5.2 ps. The units
  leave out the reset synchronizer and the top's table read share, the removal check of the
  synchronized reset has not been made, and the skew between units is
  covered only by the 50 ps of clock uncertainty, because the top is not
  laid out whole.
* The two-state gate-level runs (`gate_ldpc_single_cb_2state`,
  `gate_turbo_k40_k6144_2state`, about an hour each) passed on the netlist of
  an earlier RTL and were not run on the final one, whose runs from unknown
  flops pass.
* Below Z = 32 rate recovery takes less than one input beat per cycle,
  about Z/32 once its input FIFO is full, because such a block has more
  landing rows than beats (`rate_rec_rate_small`). At the top level the
  decoder did not wait for it at Z = 2, 16 and 36 (`top_ldpc_loader_small_z`).
* A degree-1 LLR saturated at +-31 with the wrong sign blocks the syndrome
  stop when OFFSET is 1 or more, so such a block runs to MAXIT.
* HARQ write-back runs at about 0.6 beats per cycle at 100 cycles of latency,
  because each column is one short burst and eight write bursts may be open.
  The combiner holds about 12,700 flops of column registers.
* The unbounded read-buffer slot proof of the DMA took 251 s on a loaded
  machine, so the limit per formal task is 600 s (`doc/dma.rst`). Two parts
  of the other proofs are weaker than stated in simulation: a HARQ read request held on offer is checked to 32 cycles only,
  and the clearing bound of the LDPC scoreboard is counted in drain chances,
  not cycles (`doc/formal.rst`).
* The top metric bits of the turbo SISOs (bit 11 of the modulo compare,
  bit 10 of the stored beta) are never reached by any test, including
  `turbo_siso_saturated` with every input at +-31 and scaling off (largest
  spread 574, largest stored beta 313). Their widths rest on the spread bound
  in `doc/turbo_siso.rst`, which is asserted.
* The Verilator model of the single top-level testbench takes 525 to 570 s
  of CPU to build, against 683 to 732 s before its test processes were cut.
  Verilation fell by two thirds, but the C++ part did not clearly shrink,
  because Verilator's unity files bring the job processes under -O1 whatever
  the per-object -O0 rule says (`doc/verification.rst`).
* The specification does not give the status of an order table whose rows
  are not contiguous, nor of K' of 24 or less with more than one code block
  (only at Z of 11 or less), and does not say whether CB_DONE is 0 for a
  stopped job. The C model gives DESC_ERROR for the first two and the tests
  expect CB_DONE 0; no test settles the first two against the RTL.

The tests listed in `dv/known_issues.list` run in every CI pass and are
reported apart, and so are the formal tasks in `formal/known_issues.list`.

## Running the checks

```
make ci
```

runs lint (Verilator `-Wall` and slang on every file list in `rtl/`), the
reference-model checks, every self-checking test under the simulator and
under Verilator, the elaboration check of the synthesis tool, the mutant
run, line, branch and cover-point coverage from the Verilator runs of the
tests, and the formal proofs, all in one job pool. The test step prints a
line `N passed, N failed`. `.ci/run` installs what the checks need and calls
`make ci`, which took 1,175 s on eight cores with all six steps. Targets outside CI: `make synth`, `make area`, `make gate` (the
synthesized top in the simulator), `make pnr BLOCK=NAME`, `make pnr-all`,
`make accuracy` and `make turbo-clique` (also run by the model checks).
Which tool carries out each step, with its version, is in
`tools/README.rst`. The Python checks use py3gpp 0.6.0 and NumPy.

## Documents

| File | Content |
|---|---|
| `doc/interface.rst` | ports, registers, descriptors, completions, decoding arithmetic, ordering and errors |
| `doc/design_review.rst` | faults found in the architecture, with their fixes and covering tests |
| `doc/test_plan.rst` | top-level tests and cover points |
| `doc/verification.rst` | how lint, tests, elaboration, mutants and coverage run, and the CI time |
| `doc/ldpc.rst`, `doc/dma.rst`, `doc/rate_rec.rst`, `doc/cb_ctrl.rst`, `doc/harq.rst` | LDPC path unit notes |
| `doc/turbo.rst`, `doc/turbo_siso.rst`, `doc/turbo_il.rst` | turbo unit notes |
| `doc/physical.rst` | memory macros, synthesis, layout and gate-level figures |
| `doc/formal.rst` | formal proofs |
