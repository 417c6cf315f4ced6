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
blocks (both base graphs, every class of lifting size) with HARQ combining,
LTE turbo code blocks (all 188 sizes), CODE_LOAD, and the rings, interrupts,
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
| Completion ring, coalesced interrupt, performance words, completion-write errors | `top_ring_wrap_full`, `top_irq`, `top_cpl_counts`, `top_cpl_decerr` |
| Abort, job timeout, fetch errors, SLVERR and DECERR on every job client, DRAIN_TIMEOUT, completion fields of a stopped job, the job behind a job stopped near the start of a code block, aborts swept over rings of small-Z LDPC and HARQ jobs | `top_abort_timeout`, `top_errors`, `top_harq_faults`, `top_ldpc_faults`, `top_ldpc_stopped`, `top_ldpc_stop_next*`, `top_ldpc_abort_small_z`, `top_turbo_faults`, `top_drain_timeout` |
| Quiesce with idle, reset in mid-traffic, two instances on one memory | `top_quiesce_reset`, `top_two_instances` |
| Long mixed traffic on four rings: LDPC, HARQ chains, turbo, code loads and failing descriptors with aborts, timeouts, changing memory timing and interrupt-driven acknowledges, every OK job bit-exact against the models | `top_soak` |
| AXI4 manager: 16 reads and 8 writes outstanding, any byte alignment, 4 KB split, kill, quiesce | `dma_*` |
| LDPC transport blocks end to end against the C model, every lifting-size class of both base graphs, Qm 1 to 8, rv 0 to 3, filler, limited Ncb, repetition, stop modes, unscheduled (E = 0) blocks of a few bytes beside decoded ones | `top_ldpc_*` |
| Loader one code block ahead of the decoder, judged at Z = 384, 352, 320, 36, 16 and 2 | `top_ldpc_loader*`, `cb_ctrl_loader_*` |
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
| Loader: the decoder never waits for the loader at two or more iterations (BG1, E = Ncb, 100 cycles of latency) | LOADER_WAIT 0 after the first block at Z = 384, 352 and 320 with and without HARQ combining, for Z = 352 and 384 jobs mixed, and at Z = 2, 16 and 36 | `top_ldpc_loader`, `top_ldpc_loader_figures`, `top_ldpc_loader_z352`, `top_ldpc_loader_z320`, `top_ldpc_loader_mixed`, `top_ldpc_loader_small_z` |
| Turbo half-iteration (at most K/8 + 80 cycles, no bank-conflict stall) | within the limit for every half-iteration of every K run, at K = 6144 at most 814 of 848 cycles at the top level (`top_turbo_k40_k6144`) and 813 in `turbo_core_large`, with BANK_STALLS 0 at the top level | `top_turbo_cycles`, `top_turbo_sizes_*`, `turbo_core_*`, `turbo_siso_*` |
| Shifter and turbo networks against a plain 128-lane rotator (at most 1.5) | 1.435 (on commit 15f896f) | `make area` |
| SRAM per instance (under 1 Mbit) | 988,544 bits in 128 macros, shared by both decoders (on commit 09bef62) | `make synth` |
| Fixed point against floating point at 10 % BLER (within 0.1 dB) | +0.028 dB BG1 Z = 384 rate 1/3, +0.040 dB BG2 Z = 384 rate 1/5, +0.012 dB turbo K = 6144 rate 1/3, from full sweeps of the LDPC and turbo scripts that `make accuracy` ran before commit 5019a28 merged them into one script (the merged script has run only its quick sweeps, in the model checks) | `make accuracy` |
| 400 MHz at the ASAP7 slow corner, signed off by the layout estimate of the whole top and by every routed unit | layout estimate +6.4 ps on commit 09bef62, and every unit met setup and hold at WC and BC after routing on commit fae9f26 | `make synth`, `make pnr-all` |
| Layout with no DRC, setup or hold violation at WC and BC, equal to the RTL | all seven units in one run on commit fae9f26, with no pin past its slew, capacitance or fanout limit at WC or BC, `abj_ldpc_core` with its 124 macros included (hold at BC +1.5 ps with a repair margin of 25 ps, after a miss of -5.5 ps with 10 ps in `make pnr BLOCK=abj_ldpc_core` on commit b74d864) | `make pnr-all` |
| Synthesized top in the simulator: one LDPC and one turbo job against the C model from unknown flops and from a random two-state start, every control output known after reset | both jobs and the reset check pass from unknown flops, and both jobs from a random two-state start, on the netlist of commit 09bef62, every completion at the cycle of the RTL run | `make gate` |
| Coverage (90 % of lines and of branches, every cover point hit) | 99.2 % of lines (4,818 of 4,858), 98.6 % of branches (1,989 of 2,018), 191 of 191 cover points hit, on commit 09bef62 in `.ci/run` | `make coverage` |

The clock is signed off by two figures: the layout estimate of `make synth`
for the whole top at WC is 0 ps or more, and every unit laid out by
`make pnr` has no negative setup or hold slack at WC and BC after routing.
The slack before repair that `make synth` reports (-106.2 ps at 32
endpoints on commit 09bef62, the worst of them in rate recovery's input) is kept in
`doc/physical.rst` with its worst paths, because it shows where logic depth
sits. It is not a release check, because it is taken before any buffering and
moves with every change elsewhere. On commit 3786cf2 it was -86.1 ps at 6
endpoints in the output packer, and fef0fa6 changed only the completion ring.

## Release status

Release 1.0 is the build of commit 09bef62, tagged v1.0. Every release
check below ran on that commit, each in a fresh clone of it.

| Check | Result | Run by |
|---|---|---|
| CI, all seven steps | passed in 3,308 s on eight cores, with an empty `HOME` and `JOBS=8`, beside a gate-level run: lint and elaboration clean on 13 file lists, the model checks, 482 test runs passed and 0 failed (the two runs of `rate_rec_rate_small` failed as a listed known issue), line and branch coverage as in the table above, `make formal` 21 of 21 tasks, and the mutants 29 killed and 1 waived of 30 | `.ci/run` |
| Synthesis of the whole top | layout estimate +6.4 ps at WC, 127,601 um² of cells and 128 macros, 988,544 macro bits | `make synth` |
| Layout of every unit | all seven units routed with no router DRC violation, no negative setup or hold slack at WC or BC, and each routed netlist equal to its RTL (`doc/physical.rst`, Layout results) | `make pnr-all` |
| Synthesized top in the simulator | `gate_reset`, `gate_ldpc_single_cb` and `gate_turbo_k40_k6144` from unknown flops and `gate_ldpc_single_cb_2state` and `gate_turbo_k40_k6144_2state` from a random two-state start passed, every completion at the cycle of the RTL run (`doc/physical.rst`, Gate level) | `make gate` |

Three things went wrong on the way, and none changed the commit:

* The first CI run on 09bef62 was stopped after 138 passing runs, when
  three Verilator runs (`top_ring_wrap_full` seed 2, `top_arbitration` seeds
  1 and 2) hit their 900 s wall-clock limit at a load average near 23. We
  take the cause to be the machine's scheduler, which then shared the cores
  equally between groups of processes, so the CI job got a small share
  beside other work. The second run, made after that sharing was turned off,
  is the one in the table.
* `make pnr-all` stopped at once in a fresh clone, because it wrote its logs
  into a `build/` folder that did not exist yet. It ran after `mkdir build`,
  and commit ea248f9 makes the target create the folder.
* CI took 55 minutes, past the half-hour aim, on a machine shared with the
  gate-level and layout runs.

The commits after 09bef62 change no RTL or constraint, and a34070d and
fae9f26 change the layout settings (below). The others add the
`top_probe_*` tests, bound every completion entry of `top_index_wrap` by
its job, give each `top_soak` seed its own job pool, prove the HARQ
held-request rule with any number of reads open and the LDPC write-buffer
drain under the scheduler's own arbitration (`make formal`, now 25 tasks,
all of which passed in one `make -j3 formal` on commit c5c6dbc), and change
documents.

`.ci/run` on commit bef8682, after the release, in a fresh clone with only
that job on the machine, took 3,770 s and failed in two steps. Lint,
elaboration, the model checks, `make formal` (25 of 25 tasks) and the
mutants (29 killed, 1 waived) passed, and 501 test runs passed. The
Verilator run of `top_ldpc_stop_next` hit its 1,800 s wall-clock limit,
which failed the test step, and the coverage step failed for want of that
run's data (99.2 % of lines, 98.6 % of branches and 191 of 191 cover points
without it). In the release CI the same run had taken 1,585 s. Commit
4923f5f gives it 3,600 s. The same Verilator model of bef8682, run alone on
the machine after that CI run, passed `top_ldpc_stop_next` in 1,066 s, all
110 stop cases passing, so CI has not passed on one commit after the
release.

The layout of release 1.0 left 20 hold-buffer inputs of `abj_ldpc_core`
past the 320 ps slew limit, the worst at 557 ps, which `make pnr` did not
check. Since commit 90cac28 `make pnr` fails on any pin past its slew,
capacitance or fanout limit at WC or BC. Commit fae9f26 repairs the design
again after the last hold repair, and commit a34070d removes a second
detailed route that no run had needed. `make pnr-all JOBS=4` on fae9f26
routed all seven units with no DRC violation, no negative setup or hold
slack and no pin past a limit at WC or BC, each equal to its RTL, in
43 minutes (`doc/physical.rst`, Layout results). CI was not run on that
commit.

## Known issues

Each entry is a limit of this build with its reason. None is a data
corruption or a hang.

* The engine is laid out unit by unit, because the top is far past the size
  that the flow lays out whole. The path from the top's reset synchronizer
  and table read share into the units, and the skew between the clock trees
  of the units, are therefore covered only by the port delays of
  `syn/abj.sdc` and the 50 ps of clock uncertainty. Inside every unit the
  removal and recovery checks of the reset are made at every flop. Hold
  margins at BC after routing by `make pnr` are thin, 1.5 to 6.1 ps
  (`make pnr-all` on commit fae9f26, `doc/physical.rst`). In `abj_ldpc_core`
  the worst BC hold path after routing (+1.1 ps with the 25 ps margin in
  `make pnr BLOCK=abj_ldpc_core` on commit 16e09aa, and -5.5 ps with 10 ps on
  commit b74d864) has no hold buffer in either run, and it stood at or above
  the worst slack at the end of global routing (+23.4 ps and +9.8 ps on the
  estimate). On commit fae9f26 the same path as on 16e09aa ends worst, at
  +1.5 ps, again without a hold buffer. Its two flops
  hang under the two halves of the clock tree, and in the stored reports of
  those runs the top two levels of the launching half lose about 26 ps more
  delay than those of the capturing half when the estimate gives way to
  extraction. The reports give no sign that the margin makes the loss
  larger, only that it decides which endpoint ends worst. Whether the clock
  carries the whole loss, and why its estimate differs from the extraction,
  is not known, because no stored report times the same path at both steps.
  A hold repair on the extracted parasitics after detailed routing is the
  next setting to try (not run).
* In `make pnr BLOCK=abj_ldpc_core` global routing is left with 2,704
  tracks of overflow along the edges of the macro bands when it stops, in
  the 18th of its 30 rounds, and hands it to the detailed router, which
  clears it (`doc/physical.rst`, LDPC core floorplan). The core is placed at
  28 % utilization, which its macro bands set.
* Below Z = 32 rate recovery takes less than one input beat per cycle,
  about Z/32 once its input FIFO is full, because such a block has more
  landing rows than beats. One block at Z = 36 also fell just below (0.982).
  There two streams ended columns in one cycle while their slots were still
  queued, only one of them can spill per cycle, and after three such cycles
  the input FIFO was full for one cycle (`rate_rec_rate_small`, listed in
  `dv/known_issues.list`, and `doc/rate_rec.rst`, Throughput). At the top level
  the decoder did not wait for the loader at Z = 2, 16 and 36
  (`top_ldpc_loader_small_z`). Z = 4, the slowest block of the unit test, is
  not run at the top level.
* A degree-1 LLR saturated at +-31 with the wrong sign blocks the syndrome
  stop when OFFSET is 1 or more, so such a block runs to MAXIT. This follows
  from the decoding arithmetic of `doc/interface.rst` (Decoding), which the C
  model shares.
* HARQ write-back runs at about 0.6 beats per cycle at 100 cycles of latency,
  because each column is one short burst and eight write bursts may be open
  (`harq_rate`). The loader rule still holds with combining at Z = 384, 352
  and 320 (`top_ldpc_loader_figures`, `top_ldpc_loader_z352`,
  `top_ldpc_loader_z320`).
* Two properties are proven only in part by `make formal`
  (`doc/formal.rst`). That a HARQ read request held on offer is not taken
  while another job has HARQ writes open is proven unbounded with any number
  of HARQ reads open, but only for Z of 2 to 384 and Ncb up to 66 Z, the
  values the descriptor checks pass (`abj_harq_order` `prove_held`). For other
  values it is checked to 32 cycles (`bmc`). The clearing bound of the LDPC
  scoreboard is proven in drain chances, and in cycles only under an
  assumption that a held row has a drain chance in every three cycles. With
  the scheduler's own arbitration (`abj_ldpc_drain`), a held row that the
  issue stage waits for clears within three cycles, and in a run of cycles
  without an edge issue a held row has a chance in every four, which with the
  unit's chance bound gives 16 cycles at the proof's four buffer slots. So no
  stall of the issue stage can hang on the write buffer. While edges keep
  issuing into its bank, a row can go 13 cycles without a chance (cover
  `starved_k`), and no bound shorter than its code block is proven. In
  simulation the bound in cycles is checked by an assertion (4,096 cycles).
* The top metric bits of the turbo SISOs (bit 11 of the modulo compare,
  bit 10 of the stored beta) are not reached by the `turbo_siso_*` tests,
  including `turbo_siso_saturated` with every input at +-31 and scaling off
  (largest spread 574, largest stored beta 313). Their widths rest on the spread bound
  in `doc/turbo_siso.rst`, which is asserted.
* Some flops turn X after being known in the gate-level runs from unknown
  flops: the lane modes, segment reach and input head of rate recovery before
  the first code block, the list and record heads of the DMA read path, the
  turbo fetch registers while the LDPC engine owns the macros, and the
  check-node signs of degree-1 edges. Each is read only under a qualifier
  that is known from reset on and deasserted while the value can be X, so
  none reaches a decision (`doc/physical.rst`). The assertions of
  `dv/common/abj_xcheck.sv` check this in every top-level test under the
  simulator. They cannot fail under Verilator, which runs two states, and
  they do not run on the netlist.
* The equivalence checks of `abj_dma`, `abj_queue`, `abj_turbo_core`,
  `abj_cb_ctrl` and `abj_ldpc_core` let any value stand for an x of the
  reference (a read past the end of an array, an undriven bit), so for those
  bits they prove less than those of `abj_regs` and `abj_dispatch`
  (`tools/README.rst`).
* Past two laps of the circular buffer (E above 2·Ncb) the engine reads
  every LLR beat of a code block Qm times, as seen at Qm = 2 and 8, so
  loading a block takes about Qm·E/32 cycles and 390 to 560 more. This is
  longer than the decoder spends on a block at two iterations, so the
  decoder waits for the loader. At E = 2·Ncb (BG1, Qm = 2) each beat is read
  once and the decoder does not wait. At Z = 384 and 100 cycles of latency,
  a BG1 block with Qm = 2 finished every 3,366 cycles at 2·Ncb, 4,432 at
  2.5·Ncb and 6,806 at 4·Ncb. LOADER_WAIT per block after the first was
  about 480 at 2.05·Ncb (BG1), 1,200 at 2.5·Ncb and 3,000 (BG2) to 3,570
  (BG1) at 4·Ncb with Qm = 2, 770 to 990 more with HARQ combining, and
  10,230 to 22,530 with Qm = 8 (`top_ldpc_loader_repetition`). The
  specification gives a loader figure for E = Ncb only, and there the
  decoder did not wait, at Qm = 8 as well.
* `irq_o` can fall for one cycle while IRQ_THRESHOLD entries stay
  unacknowledged, when a CPL_CONS write and the B response of an entry are
  accepted in the same cycle, because CPL_CONS moves one cycle before
  CPL_PROD (`doc/interface.rst`, Interrupt). A level-sensitive controller
  sees no change, and an edge-detecting one sees a second edge.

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
`make ci` with all seven steps. The targets outside CI are `make synth`,
`make area`, `make area-units`, `make gate` (the synthesized top in the
simulator), `make pnr BLOCK=NAME`, `make pnr-all`, `make accuracy` and
`make turbo-clique` (also run by the model checks).
Which tool carries out each step, with its version, is in
`tools/README.rst`. The Python checks use py3gpp 0.6.0 and NumPy.

## Documents

| File | Content |
|---|---|
| `doc/interface.rst` | ports, registers, descriptors, completions, decoding arithmetic, ordering and errors |
| `doc/design_review.rst` | faults found in the architecture, with their fixes and the tests that check them |
| `doc/test_plan.rst` | top-level tests and cover points |
| `doc/verification.rst` | how lint, tests, elaboration, mutants and coverage run, and the CI time |
| `doc/ldpc.rst`, `doc/dma.rst`, `doc/rate_rec.rst`, `doc/cb_ctrl.rst`, `doc/harq.rst` | LDPC path unit notes |
| `doc/turbo.rst`, `doc/turbo_siso.rst`, `doc/turbo_il.rst` | turbo unit notes |
| `doc/physical.rst` | memory macros, synthesis, layout and gate-level figures |
| `doc/formal.rst` | formal proofs |
