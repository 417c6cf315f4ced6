# The case generator imports the reference model, which compiles itself on first use, so the
# preparations of these tests take turns.

TESTS += top_ldpc_single_cb
top_ldpc_single_cb_FILES := dv/top/top_tb.f
top_ldpc_single_cb_TOP := abj_top_tb
top_ldpc_single_cb_SEEDS := 1
top_ldpc_single_cb_ARGS = +test=ldpc_single_cb +cases=$(TEST_DIR)/top_ldpc/single_cb
top_ldpc_single_cb_C = $(TOP_C)
top_ldpc_single_cb_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc single_cb

TESTS += top_ldpc_multi_cb
top_ldpc_multi_cb_FILES := dv/top/top_tb.f
top_ldpc_multi_cb_TOP := abj_top_tb
top_ldpc_multi_cb_SEEDS := 1
top_ldpc_multi_cb_ARGS = +test=ldpc_multi_cb +cases=$(TEST_DIR)/top_ldpc/multi_cb
top_ldpc_multi_cb_C = $(TOP_C)
top_ldpc_multi_cb_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc multi_cb

TESTS += top_ldpc_qm_rv
top_ldpc_qm_rv_FILES := dv/top/top_tb.f
top_ldpc_qm_rv_TOP := abj_top_tb
top_ldpc_qm_rv_SEEDS := 1
top_ldpc_qm_rv_ARGS = +test=ldpc_qm_rv +cases=$(TEST_DIR)/top_ldpc/qm_rv
top_ldpc_qm_rv_C = $(TOP_C)
top_ldpc_qm_rv_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc qm_rv

TESTS += top_ldpc_rv3_filler
top_ldpc_rv3_filler_FILES := dv/top/top_tb.f
top_ldpc_rv3_filler_TOP := abj_top_tb
top_ldpc_rv3_filler_SEEDS := 1
top_ldpc_rv3_filler_ARGS = +test=ldpc_rv3_filler +cases=$(TEST_DIR)/top_ldpc/rv3_filler
top_ldpc_rv3_filler_C = $(TOP_C)
top_ldpc_rv3_filler_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc rv3_filler

TESTS += top_ldpc_long_e
top_ldpc_long_e_FILES := dv/top/top_tb.f
top_ldpc_long_e_TOP := abj_top_tb
top_ldpc_long_e_SEEDS := 1
top_ldpc_long_e_ARGS = +test=ldpc_long_e +cases=$(TEST_DIR)/top_ldpc/long_e
top_ldpc_long_e_C = $(TOP_C)
top_ldpc_long_e_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc long_e

TESTS += top_ldpc_limited_ncb
top_ldpc_limited_ncb_FILES := dv/top/top_tb.f
top_ldpc_limited_ncb_TOP := abj_top_tb
top_ldpc_limited_ncb_SEEDS := 1
top_ldpc_limited_ncb_ARGS = +test=ldpc_limited_ncb +cases=$(TEST_DIR)/top_ldpc/limited_ncb
top_ldpc_limited_ncb_C = $(TOP_C)
top_ldpc_limited_ncb_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc limited_ncb

TESTS += top_ldpc_stop_modes
top_ldpc_stop_modes_FILES := dv/top/top_tb.f
top_ldpc_stop_modes_TOP := abj_top_tb
top_ldpc_stop_modes_SEEDS := 1
top_ldpc_stop_modes_ARGS = +test=ldpc_stop_modes +cases=$(TEST_DIR)/top_ldpc/stop_modes
top_ldpc_stop_modes_C = $(TOP_C)
top_ldpc_stop_modes_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc stop_modes

TESTS += top_ldpc_unscheduled
top_ldpc_unscheduled_FILES := dv/top/top_tb.f
top_ldpc_unscheduled_TOP := abj_top_tb
top_ldpc_unscheduled_SEEDS := 1
top_ldpc_unscheduled_ARGS = +test=ldpc_unscheduled +cases=$(TEST_DIR)/top_ldpc/unscheduled
top_ldpc_unscheduled_C = $(TOP_C)
top_ldpc_unscheduled_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc unscheduled

TESTS += top_ldpc_unscheduled_short
top_ldpc_unscheduled_short_FILES := dv/top/top_tb.f
top_ldpc_unscheduled_short_TOP := abj_top_tb
top_ldpc_unscheduled_short_SEEDS := 1
top_ldpc_unscheduled_short_ARGS = +test=ldpc_unscheduled_short +cases=$(TEST_DIR)/top_ldpc/unscheduled_short
top_ldpc_unscheduled_short_C = $(TOP_C)
top_ldpc_unscheduled_short_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc unscheduled_short

# Each seed has its own case folder, which the preparation writes for every seed of the run.
TESTS += top_ldpc_unscheduled_random
top_ldpc_unscheduled_random_FILES := dv/top/top_tb.f
top_ldpc_unscheduled_random_TOP := abj_top_tb
top_ldpc_unscheduled_random_SEEDS := 1 2 3
top_ldpc_unscheduled_random_ARGS = +test=ldpc_unscheduled_random +cases=$(TEST_DIR)/top_ldpc/unscheduled_random/seed$(TB_SEED)
top_ldpc_unscheduled_random_C = $(TOP_C)
top_ldpc_unscheduled_random_PREP = mkdir -p $(TEST_DIR) && for seed in $(call test_seeds,top_ldpc_unscheduled_random); do \
  flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc --seed $$seed \
  unscheduled_random || exit 1; done

TESTS += top_ldpc_queues
top_ldpc_queues_FILES := dv/top/top_tb.f
top_ldpc_queues_TOP := abj_top_tb
top_ldpc_queues_SEEDS := 1 2
top_ldpc_queues_ARGS = +test=ldpc_queues +cases=$(TEST_DIR)/top_ldpc/queues
top_ldpc_queues_C = $(TOP_C)
top_ldpc_queues_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc queues

TESTS += top_ldpc_random
top_ldpc_random_FILES := dv/top/top_tb.f
top_ldpc_random_TOP := abj_top_tb
top_ldpc_random_SEEDS := 1 2 3
top_ldpc_random_ARGS = +test=ldpc_random +cases=$(TEST_DIR)/top_ldpc/random
top_ldpc_random_C = $(TOP_C)
top_ldpc_random_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc random

TESTS += top_ldpc_reset_mid
top_ldpc_reset_mid_FILES := dv/top/top_tb.f
top_ldpc_reset_mid_TOP := abj_top_tb
top_ldpc_reset_mid_SEEDS := 1
top_ldpc_reset_mid_ARGS = +test=ldpc_reset_mid +cases=$(TEST_DIR)/top_ldpc/reset_mid
top_ldpc_reset_mid_C = $(TOP_C)
top_ldpc_reset_mid_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc reset_mid

TESTS += top_ldpc_utilization
top_ldpc_utilization_FILES := dv/top/top_tb.f
top_ldpc_utilization_TOP := abj_top_tb
top_ldpc_utilization_SEEDS := 1
top_ldpc_utilization_ARGS = +test=ldpc_utilization +cases=$(TEST_DIR)/top_ldpc/utilization
top_ldpc_utilization_C = $(TOP_C)
top_ldpc_utilization_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc utilization

TESTS += top_ldpc_loader
top_ldpc_loader_FILES := dv/top/top_tb.f
top_ldpc_loader_TOP := abj_top_tb
top_ldpc_loader_SEEDS := 1
top_ldpc_loader_ARGS = +test=ldpc_loader +cases=$(TEST_DIR)/top_ldpc/loader +watchdog=2000000
top_ldpc_loader_C = $(TOP_C)
top_ldpc_loader_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc loader

TESTS += top_ldpc_loader_figures
top_ldpc_loader_figures_FILES := dv/top/top_tb.f
top_ldpc_loader_figures_TOP := abj_top_tb
top_ldpc_loader_figures_SEEDS := 1
top_ldpc_loader_figures_ARGS = +test=ldpc_loader +cases=$(TEST_DIR)/top_ldpc/loader_figures +watchdog=2000000
top_ldpc_loader_figures_C = $(TOP_C)
top_ldpc_loader_figures_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc loader_figures

TESTS += top_ldpc_loader_z352
top_ldpc_loader_z352_FILES := dv/top/top_tb.f
top_ldpc_loader_z352_TOP := abj_top_tb
top_ldpc_loader_z352_SEEDS := 1
top_ldpc_loader_z352_ARGS = +test=ldpc_loader +cases=$(TEST_DIR)/top_ldpc/loader_z352 +watchdog=2000000
top_ldpc_loader_z352_C = $(TOP_C)
top_ldpc_loader_z352_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc loader_z352

TESTS += top_ldpc_loader_z320
top_ldpc_loader_z320_FILES := dv/top/top_tb.f
top_ldpc_loader_z320_TOP := abj_top_tb
top_ldpc_loader_z320_SEEDS := 1
top_ldpc_loader_z320_ARGS = +test=ldpc_loader +cases=$(TEST_DIR)/top_ldpc/loader_z320 +watchdog=2000000
top_ldpc_loader_z320_C = $(TOP_C)
top_ldpc_loader_z320_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc loader_z320

TESTS += top_ldpc_loader_mixed
top_ldpc_loader_mixed_FILES := dv/top/top_tb.f
top_ldpc_loader_mixed_TOP := abj_top_tb
top_ldpc_loader_mixed_SEEDS := 1
top_ldpc_loader_mixed_ARGS = +test=ldpc_loader +cases=$(TEST_DIR)/top_ldpc/loader_mixed +watchdog=2000000
top_ldpc_loader_mixed_C = $(TOP_C)
top_ldpc_loader_mixed_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc loader_mixed

TESTS += top_ldpc_loader_small_z
top_ldpc_loader_small_z_FILES := dv/top/top_tb.f
top_ldpc_loader_small_z_TOP := abj_top_tb
top_ldpc_loader_small_z_SEEDS := 1
top_ldpc_loader_small_z_ARGS = +test=ldpc_loader +cases=$(TEST_DIR)/top_ldpc/loader_small_z +watchdog=2000000
top_ldpc_loader_small_z_C = $(TOP_C)
top_ldpc_loader_small_z_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc loader_small_z

TESTS += top_ldpc_loader_repetition
top_ldpc_loader_repetition_FILES := dv/top/top_tb.f
top_ldpc_loader_repetition_TOP := abj_top_tb
# Each seed runs every third group of jobs, from group seed - 1 on
top_ldpc_loader_repetition_SEEDS := 1 2 3
top_ldpc_loader_repetition_ARGS = +test=ldpc_loader +cases=$(TEST_DIR)/top_ldpc/loader_repetition \
  +loader_shards=$(words $(top_ldpc_loader_repetition_SEEDS)) +loader_shard=$(TB_SEED) +watchdog=2000000
top_ldpc_loader_repetition_C = $(TOP_C)
top_ldpc_loader_repetition_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc loader_repetition

TESTS += top_ldpc_lifting_classes
top_ldpc_lifting_classes_FILES := dv/top/top_tb.f
top_ldpc_lifting_classes_TOP := abj_top_tb
top_ldpc_lifting_classes_SEEDS := 1
top_ldpc_lifting_classes_ARGS = +test=ldpc_lifting_classes +cases=$(TEST_DIR)/top_ldpc/lifting_classes
top_ldpc_lifting_classes_C = $(TOP_C)
top_ldpc_lifting_classes_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc lifting_classes

# LOADER WAIT PER BLOCK
# Each group runs a job of one code block and the same job with three, one at a time. The tests on
# ldpc_loader_series read LOADER_WAIT back to back during the job of three and take the wait of
# each block from it. Those on ldpc_loader_blocks take the count after three blocks less the count
# after one, with every area of a group at one offset within a 4 KB page. Neither allows a cycle.
LOADER_BLOCKS_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_ldpc/ldpc_top_cases.py --out $(TEST_DIR)/top_ldpc

TESTS += top_ldpc_loader_blocks
top_ldpc_loader_blocks_FILES := dv/top/top_tb.f
top_ldpc_loader_blocks_TOP := abj_top_tb
top_ldpc_loader_blocks_SEEDS := 1
top_ldpc_loader_blocks_ARGS = +test=ldpc_loader_series +cases=$(TEST_DIR)/top_ldpc/loader_blocks +watchdog=3000000
top_ldpc_loader_blocks_C = $(TOP_C)
top_ldpc_loader_blocks_PREP = $(LOADER_BLOCKS_PREP) loader_blocks

# Four shards of every fourth group
define loader_sweep_test
TESTS += top_ldpc_loader_sweep_$(1)
top_ldpc_loader_sweep_$(1)_FILES := dv/top/top_tb.f
top_ldpc_loader_sweep_$(1)_TOP := abj_top_tb
top_ldpc_loader_sweep_$(1)_SEEDS := 1 2 3 4
top_ldpc_loader_sweep_$(1)_ARGS = +test=ldpc_loader_series +cases=$$(TEST_DIR)/top_ldpc/loader_sweep_$(1) \
  +loader_shards=4 +loader_shard=$$(TB_SEED) +watchdog=6000000
top_ldpc_loader_sweep_$(1)_C = $$(TOP_C)
top_ldpc_loader_sweep_$(1)_PREP = $$(LOADER_BLOCKS_PREP) loader_sweep_$(1)
endef
$(eval $(call loader_sweep_test,harq1))
$(eval $(call loader_sweep_test,harq2))

# Blocks of 8 to 1,736 positions a lap at BG1, Z = 384 and NCB = 7680, and blocks of 2.5 and 4
# laps without filler. Every block is past two laps, so blocks 2 and 3 are held to the load bound
# instead of 0. Seed k runs every fourth group from group k - 1, because one run of all of them
# took longer than the test time-out under Verilator.
TESTS += top_ldpc_loader_laps
top_ldpc_loader_laps_FILES := dv/top/top_tb.f
top_ldpc_loader_laps_TOP := abj_top_tb
top_ldpc_loader_laps_SEEDS := 1 2 3 4
top_ldpc_loader_laps_ARGS = +test=ldpc_loader_series +cases=$(TEST_DIR)/top_ldpc/loader_laps +loader_shards=4 \
  +loader_shard=$(TB_SEED) +watchdog=3000000
top_ldpc_loader_laps_C = $(TOP_C)
top_ldpc_loader_laps_PREP = $(LOADER_BLOCKS_PREP) loader_laps

# BG2 with HARQ 1 and 2 at Z = 112 to 384, Qm 2 and 8. The two counts of each group must be equal.
TESTS += top_ldpc_loader_harq_bg2
top_ldpc_loader_harq_bg2_FILES := dv/top/top_tb.f
top_ldpc_loader_harq_bg2_TOP := abj_top_tb
top_ldpc_loader_harq_bg2_SEEDS := 1
top_ldpc_loader_harq_bg2_ARGS = +test=ldpc_loader_blocks +cases=$(TEST_DIR)/top_ldpc/loader_harq_bg2 +watchdog=6000000
top_ldpc_loader_harq_bg2_C = $(TOP_C)
top_ldpc_loader_harq_bg2_PREP = $(LOADER_BLOCKS_PREP) loader_harq_bg2

# Sharded sweeps in the simulator alone: test and case name, testbench task, seeds
define loader_shard_test
TESTS += top_ldpc_loader_$(1)
top_ldpc_loader_$(1)_SIMS := $$(SIM_TAG)
top_ldpc_loader_$(1)_FILES := dv/top/top_tb.f
top_ldpc_loader_$(1)_TOP := abj_top_tb
top_ldpc_loader_$(1)_SEEDS := $(3)
top_ldpc_loader_$(1)_ARGS = +test=$(2) +cases=$$(TEST_DIR)/top_ldpc/loader_$(1) \
  +loader_shards=$(words $(3)) +loader_shard=$$(TB_SEED) +watchdog=6000000
top_ldpc_loader_$(1)_C = $$(TOP_C)
top_ldpc_loader_$(1)_PREP = $$(LOADER_BLOCKS_PREP) loader_$(1)
endef

# Every lifting size of both graphs at Qm 2 and 8, measured and judged as top_ldpc_loader_harq_bg2,
# one test per graph and HARQ mode. Seed k runs the groups whose index is k - 1 modulo the count of
# seeds, because a whole test at BG1 with HARQ 2 takes 1.6 million cycles, about 40 minutes under
# Verilator at the speed of top_ldpc_loader_harq_bg2. They run in the simulator alone, as the filler
# sweeps below, to keep CI short. top_ldpc_loader_harq_bg2 runs the same check in both.
$(eval $(call loader_shard_test,harq_all_bg1_harq0,ldpc_loader_blocks,1 2 3 4))
$(eval $(call loader_shard_test,harq_all_bg1_harq1,ldpc_loader_blocks,1 2 3 4))
$(eval $(call loader_shard_test,harq_all_bg1_harq2,ldpc_loader_blocks,1 2 3 4 5 6))
$(eval $(call loader_shard_test,harq_all_bg2_harq0,ldpc_loader_blocks,1 2 3))
$(eval $(call loader_shard_test,harq_all_bg2_harq1,ldpc_loader_blocks,1 2 3))
$(eval $(call loader_shard_test,harq_all_bg2_harq2,ldpc_loader_blocks,1 2 3 4))

# HARQ COMBINING WITH FILLER
# BG2 blocks with filler at Z = 384 and 256, and the same shapes at K' = K. LOADER_WAIT is read while
# the job of three blocks runs, so the wait of each block is taken from one job.
TESTS += top_ldpc_loader_harq_filler
top_ldpc_loader_harq_filler_FILES := dv/top/top_tb.f
top_ldpc_loader_harq_filler_TOP := abj_top_tb
top_ldpc_loader_harq_filler_SEEDS := 1
top_ldpc_loader_harq_filler_ARGS = +test=ldpc_loader_series +cases=$(TEST_DIR)/top_ldpc/loader_harq_filler \
  +watchdog=3000000
top_ldpc_loader_harq_filler_C = $(TOP_C)
top_ldpc_loader_harq_filler_PREP = $(LOADER_BLOCKS_PREP) loader_harq_filler

# Every lifting size of both graphs with the most filler within two laps, HARQ 1 and 2, Qm 2 and 8,
# all four redundancy versions and some limited Ncb. Seed k runs the groups whose index is k - 1
# modulo the count of seeds, so that no seed runs much past 360,000 cycles, about six minutes under
# Verilator. These run in the simulator alone, because their Verilator runs would add about 75
# minutes of CPU to CI.
$(eval $(call loader_shard_test,filler_bg1_harq1,ldpc_loader_series,1 2 3))
$(eval $(call loader_shard_test,filler_bg1_harq2,ldpc_loader_series,1 2 3 4 5))
$(eval $(call loader_shard_test,filler_bg2_harq1,ldpc_loader_series,1 2))
$(eval $(call loader_shard_test,filler_bg2_harq2,ldpc_loader_series,1 2 3 4))
