# Abidjan-FEC

Abidjan-FEC is an uplink channel-decoder engine for 5G NR LDPC and LTE turbo
codes, with a downlink 5G NR LDPC encoder beside the decoders, written in
SystemVerilog. Software talks to an instance through descriptors in four
submission rings and one completion ring in host memory, and through a small
AXI4-Lite register file. The engine reads LLRs or payload bytes and writes
decoded bytes, rate-matched codeword bits, per-code-block results and
completions over a 256-bit AXI4 manager port. Everything runs on one clock, 400 MHz in the ASAP7 reference
flow.

```
   AXI4-Lite                                          AXI4 256-bit manager
      |                                                         ^
+-----v------+   +------------------------------+        +------+------+
| abj_regs   |-->| abj_queue                    |<------>| abj_dma     |
+------------+   |  fetch, checks, arbitration  |        | 12 clients  |
                 |  job slots, code load        |        +------+------+
                 |  completion ring, irq        |               ^
                 +------+----------------+------+               |
                        | decode jobs    | encode jobs          |
                        |        +-------v--------------+       |
                        |        | abj_ldpc_enc         |       |
                        |        |  intake, CRC, table  |<----->+
                        |        |  parity, rate match  |       |
                        |        |  store (128 x 384)   |       |
                        |        +----------------------+       |
                 +------v-----------------------+               |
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

## Features

Every feature of the specification runs at the top level: LDPC transport
blocks (both base graphs, every class of lifting size) with HARQ combining,
LTE turbo code blocks (all 188 sizes), LDPC_ENC transport blocks encoded and
rate matched beside the decoders, CODE_LOAD, and the rings, interrupts,
errors, abort, timeout and quiesce of the front end. No descriptor that
passes its checks completes with UNSUPPORTED. One top-level testbench
(`dv/top`, with the memory model, bus model, testbench tasks and model
binding of `dv/common`) runs every top-level test against the C reference
models.

| Feature | Tested by |
|---|---|
| AXI4-Lite registers, reset values, access types, LOADER_WAIT | `top_reg_reset`, `top_ldpc_loader` |
| Four submission rings, prefetch, priority then round-robin, 16-bit index wrap | `top_ring_*`, `top_arbitration`, `top_random`, `top_index_wrap` |
| Descriptor checks, order-table checks (split rows included), K' against L_CB with several code blocks, CODE_LOAD header check, NO_CODE_TABLE | `top_ring_basic`, `top_desc_fields`, `top_desc_kprime_lcb` |
| Completion ring, coalesced interrupt (no drop when CPL_CONS and an entry's B response meet), performance words, completion-write errors | `top_ring_wrap_full`, `top_irq`, `top_irq_ack_race`, `top_cpl_counts`, `top_cpl_decerr` |
| Two job engines: slots held per side, completions in ring order and across rings in the order they became ready, CODE_LOAD beside pending jobs, rings that are always ready | `top_order_*`, `top_enc_start_order`, `top_enc_long_decode`, `top_enc_code_load`, `make formal` (`abj_jobs_order`), `formal_sva_jobs` |
| Descriptor checks of LDPC_ENC against the model on random descriptors | `desc_check_random`, `top_enc_desc` |
| LDPC encoding end to end against the C model: CRC24A and CRC16, segmentation with CRC24B, filler, both base graphs, every lifting-size class, every rv and Qm, limited Ncb, E not a multiple of 8, the E change, E = 0 blocks | `top_enc_basic_*`, `top_enc_limited_ncb`, `ldpc_enc_*`, `enc_core_*` |
| Encode, AWGN on fixed seeds, decode: payload and both CRCs | `top_enc_loopback` |
| Encoder aborts, timeouts, SLVERR and DECERR on both clients, reset in mid-encode, backpressure, two instances, short-block jobs behind other encode jobs | `top_enc_behind`, `top_enc_behind_random`, `ldpc_enc_behind`, `top_enc_stop`, `top_enc_faults`, `top_enc_reset_mid`, `top_enc_backpressure`, `top_enc_two_instances`, `ldpc_enc_kill`, `ldpc_enc_axi_error` |
| Abort, job timeout, fetch errors, SLVERR and DECERR on every job client with the job stopped within two cycles of the failing response and the first failing code kept, DRAIN_TIMEOUT after each stop cause, HARQ_INCOMPLETE of stopped jobs, completion fields of a stopped job, the job behind a job stopped near the start of a code block, aborts swept over rings of small-Z LDPC and HARQ jobs | `top_abort_timeout`, `top_errors`, `top_harq_faults`, `top_ldpc_faults`, `top_ldpc_stopped`, `top_ldpc_stop_next*`, `top_ldpc_abort_small_z`, `top_turbo_faults`, `top_drain_timeout`, `top_axierr_*`, `dma_first_error`, `ldpc_enc_axi_error_data`, `cb_ctrl_table_error` |
| Quiesce with idle, reset in mid-traffic, two instances on one memory | `top_quiesce_reset`, `top_two_instances` |
| Long mixed traffic on four rings: LDPC, HARQ chains, turbo, code loads and failing descriptors with aborts, timeouts, changing memory timing and interrupt-driven acknowledges, every OK job bit-exact against the models | `top_soak` |
| AXI4 manager: 16 reads and 8 writes outstanding, any byte alignment, 4 KB split, kill, quiesce | `dma_*` |
| LDPC transport blocks end to end against the C model, every lifting-size class of both base graphs, Qm 1 to 8, rv 0 to 3, filler, limited Ncb, repetition, stop modes, unscheduled (E = 0) blocks of a few bytes beside decoded ones | `top_ldpc_*` |
| Loader one code block ahead of the decoder, judged at Z = 384, 352, 320, 36, 16 and 2 | `top_ldpc_loader*`, `cb_ctrl_loader_*`, `cb_ctrl_sweep_*` |
| HARQ first transmission and combining, interrupted write-back, E = 0 blocks, Z = 320 and 352 | `top_harq_*`, `harq_*` |
| LDPC core: layered offset min-sum, hazard scoreboard, order tables, four-chunk layout | `ldpc_core_*` |
| LDPC shifter at every M and q, check-node array | `ldpc_shift_all`, `cn_array_random` |
| NR rate recovery with an abort at every cycle of its setup, CRC24A, CRC24B and CRC16 | `rate_rec_all`, `rate_rec_rate`, `rate_rec_abort_sweep`, `crc_all` |
| Turbo decoding end to end against the C model, every K, CRC stop, abort, SLVERR, reset, LDPC and TURBO interleaved | `top_turbo_*`, `turbo_core_*` |
| Turbo SISO array, QPP addresses and networks at every K | `turbo_siso_*`, `turbo_il_*` |
| FIFO, completion and fetch order, turbo network permutation, dispatcher ownership, LDPC hazards, HARQ read-after-write, DMA read-buffer slots | `make formal`, `formal_sva_*`, `dma_slots*` |
| Line and branch coverage of the RTL and the cover points of `doc/test_plan.rst` | `make coverage` |

## Measured results

A test name in the last column runs with `make test TESTS=NAME`. A name
with `*` stands for the registered tests it matches, which `TESTS` takes as
a list of names in quotes.

| Target (requirement) | Figure | Measured by |
|---|---|---|
| LDPC utilization at BG1, Z = 384, all rows, no early stop (at least 85 %) | 87.3 % at the top level (on commit 0d86e8c), 87.8 % at core level in row order and 90.0 % with a computed order table | `top_ldpc_utilization`, `ldpc_core_util`, `ldpc_core_util_order` |
| Loader: the decoder never waits for the loader at two or more iterations, every lifting size (E = Ncb, 100 cycles of latency) | LOADER_WAIT gains nothing after the first block of a job, with no allowance, at every lifting size of BG1 and BG2, at Qm 2 and 8: with K' = K and HARQ off, first transmission (HARQ 1) and combining (HARQ 2), and with the most filler that two laps allow and HARQ 1 and 2, the four redundancy versions spread over the sizes and one limited Ncb per size (simulator, seed 1). At loader level the least margin is 26 cycles (BG2, Z = 128, the least K', Qm 8, HARQ 2). No loader test takes an allowance, and `top_ldpc_loader_laps` holds each of blocks 2 and 3 past two laps to the load time Qm·E/32 + 10·L + 600 cycles less the decode of the block ahead. Missed past two laps of the circular buffer (known issues) | `top_ldpc_loader_harq_filler`, `top_ldpc_loader_filler_*`, `top_ldpc_loader_harq_all_*`, `top_ldpc_loader_harq_bg2`, `cb_ctrl_sweep_*`, `harq_rate_bg2`, `top_ldpc_loader_blocks`, `top_ldpc_loader_sweep_harq1`, `top_ldpc_loader_sweep_harq2`, `top_ldpc_loader`, `top_ldpc_loader_figures`, `top_ldpc_loader_z352`, `top_ldpc_loader_z320`, `top_ldpc_loader_mixed`, `top_ldpc_loader_small_z`, `top_ldpc_loader_laps` |
| Turbo half-iteration (at most K/8 + 80 cycles, no bank-conflict stall) | within the limit for every half-iteration of every K run, at K = 6144 at most 814 of 848 cycles at the top level (`top_turbo_k40_k6144`) and 813 in `turbo_core_large`, with BANK_STALLS 0 at the top level | `top_turbo_cycles`, `top_turbo_sizes_*`, `turbo_core_*`, `turbo_siso_*` |
| Shifter and turbo networks against a plain 128-lane rotator (at most 1.5) | 1.435 (on commit 15f896f) | `make area` |
| LDPC encoder rotator, reported beside the shifter target and not part of it | 776 um² (on commit f5f5497), against 935 um² for the plain 128-lane rotator | `make area` |
| LDPC encoder, BG1, Z = 384, rate 1/3, 100 cycles of latency, several blocks per job, decode jobs beside it (842 cycles per code block or less) | 763 cycles per code block at the top level, 762 in the unit testbench | `top_enc_throughput`, `ldpc_enc_perf` |
| SRAM per instance (under 1 Mbit) | 1,046,528 bits in 140 macros: 988,544 shared by both decoders and 57,984 in the encoder's store and beat buffer (on commit f03cd61) | `make synth` |
| Fixed point against floating point at 10 % BLER (within 0.1 dB) | +0.028 dB BG1 Z = 384 rate 1/3, +0.040 dB BG2 Z = 384 rate 1/5, +0.012 dB turbo K = 6144 rate 1/3, from full sweeps of the LDPC and turbo scripts that `make accuracy` ran before commit 5019a28 merged them into one script (the merged script has run only its quick sweeps, in the model checks) | `make accuracy` |
| 400 MHz at the ASAP7 slow corner | not signed off for the assembled top: paths between units after layout, hold across units and the top's own logic are not timed (known issues). The pre-layout estimate of the whole top is +15.3 ps on commit f03cd61 (+6.4 ps on the release), and every unit met setup and hold at WC and BC after routing against port delays of 30% of the period (`doc/physical.rst`, Clock sign-off and Layout results) | `make synth`, `make pnr-all`, `make pnr` |
| Layout with no DRC, setup or hold violation at WC and BC, equal to the RTL | every unit, with no pin past its slew, capacitance or fanout limit at WC or BC: `abj_cb_ctrl` on commit f03cd61, `abj_dma`, `abj_queue` and `abj_ldpc_enc` (12 macros) on commit f3235c2, and `abj_regs`, `abj_dispatch`, `abj_turbo_core` and `abj_ldpc_core` (124 macros) on commit fae9f26, whose sources have changed since only in comments and unused types of the shared package. `abj_ldpc_core` holds at BC by +1.5 ps with a repair margin of 25 ps, after a miss of -5.5 ps with 10 ps (`doc/physical.rst`, Layout results) | `make pnr BLOCK=NAME`, `make pnr-all` |
| Synthesized top in the simulator: one encode, one LDPC and one turbo job against the C model from unknown flops and from a random two-state start, every control output known after reset | on the netlist of commit f5e1168 (the same file as that of f03cd61, whose RTL it shares) the reset check, the encode, LDPC and turbo jobs and a chain of HARQ combining jobs (`top_harq_rv_chain`, given on the command line) pass from unknown flops, every completion at the cycle of the RTL run. No two-state run finished on it: the encode job from a random two-state start was stopped in its simulator build at 7.4 GiB, over the memory it was given on a shared machine, and the LDPC and turbo jobs from a two-state start were not started. These last passed on the netlist of f3235c2 (encode) and the release netlist (LDPC and turbo) | `make gate` |
| Coverage (90 % of lines and of branches, every cover point hit) | 99.4 % of lines (6,301 of 6,338), 98.9 % of branches (2,679 of 2,710), 214 of 214 cover points hit, on commit 10a60d7 in `.ci/run` (99.2 %, 98.6 % and 191 of 191 on the release) | `make coverage` |

A release needs the layout estimate of `make synth` for the whole top at
0 ps or more at WC, and no negative setup or hold slack at WC and BC after
routing in any unit of `make pnr`. These do not time the assembled top after
layout, so the clock is not signed off for it (known issues). The slack
before repair is kept with its worst paths in `doc/physical.rst` (Clock
sign-off) and is not a release check.

## Release

Release 1.0 is commit 09bef62, tagged v1.0, and every release check (CI,
synthesis, layout of every unit and the gate-level runs) passed on it. The
runs, and those made on later commits, are recorded in `doc/verification.rst`
(Release runs). The last `.ci/run`, on commit 10a60d7, took 3,993 s for make ci, over the half hour that CI aims at. Every step passed: lint, elaboration, the model checks, formal (24 tasks and the one listed), mutants (51 killed, 1 waived of 52), 782 test runs outside the listed known issues, and coverage (99.4 % of lines, 98.9 % of branches, 214 of 214 cover points) (`doc/verification.rst`, Runs with the test inputs written before the runs).

## Known issues

Each entry is a limit of this build. None is a data corruption or a hang.

* The 400 MHz clock is not signed off for the assembled top, which is laid
  out unit by unit (`doc/physical.rst`, Clock sign-off). `syn/abj.sdc` gives
  every unit input and output a maximum delay of 30% of the period, so a path
  from a flop in one unit through logic to a flop in another may take about
  1.4 periods while each unit meets setup, and no rule or check makes the two
  budgets add up to one period. Nothing times the assembled units after
  layout. The only setup figure for the whole top is the pre-layout estimate
  of `make synth`, there is no hold figure across units, and nothing measures
  the skew between the units' clock trees. The unit ports carry no load or
  driving cell, so slew and capacitance are checked only up to each unit's
  pins.
* The top's own logic is in no layout unit: the reset synchronizer
  `u_rst_sync`, whose two flops drive the asynchronous clear of every reset
  flop, the table read share `u_table_share` and the completion-B logic into
  `abj_queue`. It is never placed, routed, hold-repaired or proven equal to
  the RTL (`doc/physical.rst`, Clock sign-off).
* The hold margins at BC after routing are thin, 1.5 to 6.7 ps
  (`doc/physical.rst`, Layout results and LDPC core hold margin).
* In `make pnr BLOCK=abj_ldpc_core` global routing leaves 2,704 tracks of
  overflow along the macro bands for the detailed router to clear
  (`doc/physical.rst`, LDPC core floorplan).
* Below Z = 32 rate recovery takes about Z/32 input beats per cycle, and one
  block at Z = 36 ran at 0.982 (`rate_rec_rate_small`, listed in
  `dv/known_issues.list`, `doc/rate_rec.rst`, Throughput).
* A degree-1 LLR saturated at ±31 with the wrong sign blocks the syndrome stop
  when OFFSET is 1 or more, so such a block runs to MAXIT
  (`doc/interface.rst`, LDPC decoding).
* Two properties are proven only in part by `make formal`: the HARQ
  held-request rule and the clearing bound of the LDPC scoreboard in cycles
  while edges keep issuing (`doc/formal.rst`, Limits and HARQ read after
  write). The held-request proof `abj_harq_order` `prove_held` does not
  close, because no aid yet ties a request group of filler only to its
  position, and it is listed in `formal/known_issues.list`. A copy that
  assumes K' = K passed. The cover task reaches a read that waits for
  another job's writes only for the smallest legal block (Z = 2, BG2,
  Ncb = 16) in a narrowed environment, so other shapes of that case are
  checked in simulation.
* The top metric bits of the turbo SISOs are not reached by any test, and
  their widths rest on the asserted spread bound (`doc/turbo_siso.rst`).
* Some flops turn X after being known in the gate-level runs. Each is read
  only under a known qualifier, which `dv/common/abj_xcheck.sv` checks in the
  simulator only (`doc/physical.rst`, Flops that turn X after being known).
* The equivalence checks of six units, the encoder among them, let any value
  stand for an x of the reference, so for those bits they prove less
  (`tools/README.rst`, Equivalence notes).
* The encoder reads the edge list of its job from the code table for every
  job, about 450 cycles at BG1, and its throughput at small Z is neither
  specified nor measured (`doc/ldpc_enc.rst`, Limits).
* SRAM is 2,048 bits under the specification's limit of 1,048,576 bits,
  because the encoder's 32-beat output buffer takes six more macros than
  the plan counted (`doc/physical.rst`, Memories).
* Past two laps of the circular buffer (E above 2·(Ncb − F), which includes
  E = Ncb when the filler F is more than half of Ncb) the decoder waits for
  the loader, against the specification's throughput rule. Loading such a
  block takes up to Qm·E/32 + 10·L + 600 cycles, where L = E/(Ncb − F) is the
  number of laps, because every LLR beat is read Qm times and rate recovery
  closes one short column a cycle at the end of every lap. At BG1, Z = 384,
  K' = 776 and E = Ncb (960 laps) a block takes about 8,800 cycles to load
  against 2,150 to decode (`top_ldpc_loader_laps`, `doc/cb_ctrl.rst`, Loader
  wait).
* Jobs other than LDPC_ENC share three job slots, which stay taken until
  their entries are written, so descriptors that need no engine (field
  errors) can wait for a long decode job of another ring. The specification
  leaves the order across rings free (`doc/interface.rst`, Job start).

The tests listed in `dv/known_issues.list` run in every CI pass and are
reported apart, and so are the formal tasks in `formal/known_issues.list`.

## Running the checks

```
make ci
```

runs lint (Verilator `-Wall` and slang on every file list in `rtl/`), the
reference-model checks, every self-checking test under the simulator and
under Verilator (every seed under the simulator, and under Verilator the first
seed of a test whose seeds only draw random values), the elaboration check of the synthesis tool, the mutant
run, line, branch and cover-point coverage from the Verilator runs of the
tests, and the formal proofs, all in one job pool. The test step prints a
line `N passed, N failed`. `.ci/run` installs what the checks need and calls
`make ci` with all seven steps, and prints the wall time of each step. The
targets outside CI are `make synth`, `make area`, `make area-units`,
`make gate` (the synthesized top in the simulator), `make pnr BLOCK=NAME`,
`make pnr-all`, `make accuracy` and `make turbo-clique` (also run by the
model checks). Which tool carries out each step, with its version, is in
`tools/README.rst`. The Python checks use py3gpp 0.6.0 and NumPy.

## Documents

| File | Content |
|---|---|
| `doc/interface.rst` | ports, registers, descriptors, completions, decoding arithmetic, ordering and errors |
| `doc/design_review.rst` | faults found in the architecture, with their fixes and the tests that check them |
| `doc/test_plan.rst` | top-level tests and cover points |
| `doc/verification.rst` | how lint, tests, elaboration, mutants and coverage run, the release runs and the CI time |
| `doc/ldpc.rst`, `doc/dma.rst`, `doc/rate_rec.rst`, `doc/cb_ctrl.rst`, `doc/harq.rst` | LDPC path unit notes |
| `doc/ldpc_enc.rst`, `doc/ldpc_enc_core.rst` | LDPC encoder notes |
| `doc/turbo.rst`, `doc/turbo_siso.rst`, `doc/turbo_il.rst` | turbo unit notes |
| `doc/physical.rst` | memory macros, synthesis, layout and gate-level figures |
| `doc/formal.rst` | formal proofs |
