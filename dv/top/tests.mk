# Every top-level test runs on one testbench and one model build. The front-end tests load the
# code tables of both base graphs, which the preparation writes.
TOP_C    := dv/model/abj_model_fe.c dv/model/abj_model_ldpc.c dv/model/abj_model_ldpc_dpi.c \
            dv/model/abj_model_enc.c dv/model/abj_model_turbo.c dv/model/abj_model_turbo_dpi.c \
            dv/common/abj_turbo_block.c
TOP_PREP  = mkdir -p $(TEST_DIR)/top && flock $(TEST_DIR)/top.lock $(PYTHON) dv/scripts/ldpc_tables.py --out $(TEST_DIR)/top/tables
TOP_ARGS  = +tables=$(TEST_DIR)/top/tables

TESTS += top_reg_reset
top_reg_reset_FILES := dv/top/top_tb.f
top_reg_reset_TOP := abj_top_tb
top_reg_reset_SEEDS := 1 2
top_reg_reset_ARGS = +test=reg_reset $(TOP_ARGS)
top_reg_reset_C = $(TOP_C)
top_reg_reset_PREP = $(TOP_PREP)

TESTS += top_ring_basic
top_ring_basic_FILES := dv/top/top_tb.f
top_ring_basic_TOP := abj_top_tb
top_ring_basic_SEEDS := 1 2
top_ring_basic_ARGS = +test=ring_basic $(TOP_ARGS)
top_ring_basic_C = $(TOP_C)
top_ring_basic_PREP = $(TOP_PREP)

TESTS += top_ring_wrap_full
top_ring_wrap_full_FILES := dv/top/top_tb.f
top_ring_wrap_full_TOP := abj_top_tb
top_ring_wrap_full_SEEDS := 1 2
top_ring_wrap_full_ARGS = +test=ring_wrap_full $(TOP_ARGS)
top_ring_wrap_full_C = $(TOP_C)
top_ring_wrap_full_PREP = $(TOP_PREP)

TESTS += top_arbitration
top_arbitration_FILES := dv/top/top_tb.f
top_arbitration_TOP := abj_top_tb
top_arbitration_SEEDS := 1 2
top_arbitration_ARGS = +test=arbitration $(TOP_ARGS)
top_arbitration_C = $(TOP_C)
top_arbitration_PREP = $(TOP_PREP)

TESTS += top_irq
top_irq_FILES := dv/top/top_tb.f
top_irq_TOP := abj_top_tb
top_irq_SEEDS := 1 2
top_irq_ARGS = +test=irq $(TOP_ARGS)
top_irq_C = $(TOP_C)
top_irq_PREP = $(TOP_PREP)

TESTS += top_irq_ack_race
top_irq_ack_race_FILES := dv/top/top_tb.f
top_irq_ack_race_TOP := abj_top_tb
top_irq_ack_race_SEEDS := 1 2
top_irq_ack_race_ARGS = +test=irq_ack_race $(TOP_ARGS)
top_irq_ack_race_C = $(TOP_C)
top_irq_ack_race_PREP = $(TOP_PREP)

TESTS += top_order_turbo_ldpc
top_order_turbo_ldpc_FILES := dv/top/top_tb.f
top_order_turbo_ldpc_TOP := abj_top_tb
top_order_turbo_ldpc_SEEDS := 1 2
top_order_turbo_ldpc_ARGS = +test=order_turbo_ldpc $(TOP_ARGS)
top_order_turbo_ldpc_C = $(TOP_C)
top_order_turbo_ldpc_PREP = $(TOP_PREP)

TESTS += top_order_code_load
top_order_code_load_FILES := dv/top/top_tb.f
top_order_code_load_TOP := abj_top_tb
top_order_code_load_SEEDS := 1 2
top_order_code_load_ARGS = +test=order_code_load $(TOP_ARGS)
top_order_code_load_C = $(TOP_C)
top_order_code_load_PREP = $(TOP_PREP)

TESTS += top_order_desc_error
top_order_desc_error_FILES := dv/top/top_tb.f
top_order_desc_error_TOP := abj_top_tb
top_order_desc_error_SEEDS := 1 2
top_order_desc_error_ARGS = +test=order_desc_error $(TOP_ARGS)
top_order_desc_error_C = $(TOP_C)
top_order_desc_error_PREP = $(TOP_PREP)

TESTS += top_order_abort
top_order_abort_FILES := dv/top/top_tb.f
top_order_abort_TOP := abj_top_tb
top_order_abort_SEEDS := 1 2
top_order_abort_ARGS = +test=order_abort $(TOP_ARGS)
top_order_abort_C = $(TOP_C)
top_order_abort_PREP = $(TOP_PREP)

TESTS += top_errors
top_errors_FILES := dv/top/top_tb.f
top_errors_TOP := abj_top_tb
top_errors_SEEDS := 1 2
top_errors_ARGS = +test=errors $(TOP_ARGS)
top_errors_C = $(TOP_C)
top_errors_PREP = $(TOP_PREP)

TESTS += top_abort_timeout
top_abort_timeout_FILES := dv/top/top_tb.f
top_abort_timeout_TOP := abj_top_tb
top_abort_timeout_SEEDS := 1 2
top_abort_timeout_ARGS = +test=abort_timeout $(TOP_ARGS)
top_abort_timeout_C = $(TOP_C)
top_abort_timeout_PREP = $(TOP_PREP)

TESTS += top_quiesce_reset
top_quiesce_reset_FILES := dv/top/top_tb.f
top_quiesce_reset_TOP := abj_top_tb
top_quiesce_reset_SEEDS := 1 2
top_quiesce_reset_ARGS = +test=quiesce_reset $(TOP_ARGS)
top_quiesce_reset_C = $(TOP_C)
top_quiesce_reset_PREP = $(TOP_PREP)

TESTS += top_two_instances
top_two_instances_FILES := dv/top/top_tb.f
top_two_instances_TOP := abj_top_tb
top_two_instances_SEEDS := 1 2
top_two_instances_ARGS = +test=two_instances $(TOP_ARGS)
top_two_instances_C = $(TOP_C)
top_two_instances_PREP = $(TOP_PREP)

TESTS += top_random
top_random_FILES := dv/top/top_tb.f
top_random_TOP := abj_top_tb
top_random_SEEDS := 1 2 3
top_random_ARGS = +test=random $(TOP_ARGS)
top_random_C = $(TOP_C)
top_random_PREP = $(TOP_PREP)

TESTS += top_cpl_counts
top_cpl_counts_FILES := dv/top/top_tb.f
top_cpl_counts_TOP := abj_top_tb
top_cpl_counts_SEEDS := 1
top_cpl_counts_ARGS = +test=cpl_counts $(TOP_ARGS)
top_cpl_counts_C = $(TOP_C)
top_cpl_counts_PREP = $(TOP_PREP)

TESTS += top_index_wrap
top_index_wrap_FILES := dv/top/top_tb.f
top_index_wrap_TOP := abj_top_tb
top_index_wrap_SEEDS := 1
top_index_wrap_ARGS = +test=index_wrap $(TOP_ARGS)
top_index_wrap_C = $(TOP_C)
top_index_wrap_PREP = $(TOP_PREP)

TESTS += top_drain_timeout
top_drain_timeout_FILES := dv/top/top_tb.f
top_drain_timeout_TOP := abj_top_tb
top_drain_timeout_SEEDS := 1 2
top_drain_timeout_ARGS = +test=drain_timeout $(TOP_ARGS)
top_drain_timeout_C = $(TOP_C)
top_drain_timeout_PREP = $(TOP_PREP)

TESTS += top_cpl_decerr
top_cpl_decerr_FILES := dv/top/top_tb.f
top_cpl_decerr_TOP := abj_top_tb
top_cpl_decerr_SEEDS := 1
top_cpl_decerr_ARGS = +test=cpl_decerr $(TOP_ARGS)
top_cpl_decerr_C = $(TOP_C)
top_cpl_decerr_PREP = $(TOP_PREP)

TESTS += top_desc_fields
top_desc_fields_FILES := dv/top/top_tb.f
top_desc_fields_TOP := abj_top_tb
top_desc_fields_SEEDS := 1 2
top_desc_fields_ARGS = +test=desc_fields $(TOP_ARGS)
top_desc_fields_C = $(TOP_C)
top_desc_fields_PREP = $(TOP_PREP)

TESTS += top_desc_kprime_lcb
top_desc_kprime_lcb_FILES := dv/top/top_tb.f
top_desc_kprime_lcb_TOP := abj_top_tb
top_desc_kprime_lcb_SEEDS := 1 2
top_desc_kprime_lcb_ARGS = +test=desc_kprime_lcb $(TOP_ARGS)
top_desc_kprime_lcb_C = $(TOP_C)
top_desc_kprime_lcb_PREP = $(TOP_PREP)

TESTS += top_probe_abort_regs
top_probe_abort_regs_FILES := dv/top/top_tb.f
top_probe_abort_regs_TOP := abj_top_tb
top_probe_abort_regs_SEEDS := 1
top_probe_abort_regs_ARGS = +test=probe_abort_regs $(TOP_ARGS)
top_probe_abort_regs_C = $(TOP_C)
top_probe_abort_regs_PREP = $(TOP_PREP)

TESTS += top_probe_flow_control
top_probe_flow_control_FILES := dv/top/top_tb.f
top_probe_flow_control_TOP := abj_top_tb
top_probe_flow_control_SEEDS := 1
top_probe_flow_control_ARGS = +test=probe_flow_control $(TOP_ARGS)
top_probe_flow_control_C = $(TOP_C)
top_probe_flow_control_PREP = $(TOP_PREP)

TESTS += top_probe_failed_harq
top_probe_failed_harq_FILES := dv/top/top_tb.f
top_probe_failed_harq_TOP := abj_top_tb
top_probe_failed_harq_SEEDS := 1
top_probe_failed_harq_ARGS = +test=probe_failed_harq $(TOP_ARGS)
top_probe_failed_harq_C = $(TOP_C)
top_probe_failed_harq_PREP = $(TOP_PREP)

TESTS += top_probe_high_addr
top_probe_high_addr_FILES := dv/top/top_tb.f
top_probe_high_addr_TOP := abj_top_tb
top_probe_high_addr_SEEDS := 1
top_probe_high_addr_ARGS = +test=probe_high_addr $(TOP_ARGS)
top_probe_high_addr_C = $(TOP_C)
top_probe_high_addr_PREP = $(TOP_PREP)

TESTS += top_probe_num_cb_max
top_probe_num_cb_max_FILES := dv/top/top_tb.f
top_probe_num_cb_max_TOP := abj_top_tb
top_probe_num_cb_max_SEEDS := 1
top_probe_num_cb_max_ARGS = +test=probe_num_cb_max $(TOP_ARGS)
top_probe_num_cb_max_C = $(TOP_C)
top_probe_num_cb_max_PREP = $(TOP_PREP)

TESTS += top_probe_timeout_limits
top_probe_timeout_limits_FILES := dv/top/top_tb.f
top_probe_timeout_limits_TOP := abj_top_tb
top_probe_timeout_limits_SEEDS := 1
top_probe_timeout_limits_ARGS = +test=probe_timeout_limits $(TOP_ARGS)
top_probe_timeout_limits_C = $(TOP_C)
top_probe_timeout_limits_PREP = $(TOP_PREP)

TESTS += top_probe_abort_fetch_error
top_probe_abort_fetch_error_FILES := dv/top/top_tb.f
top_probe_abort_fetch_error_TOP := abj_top_tb
top_probe_abort_fetch_error_SEEDS := 1
top_probe_abort_fetch_error_ARGS = +test=probe_abort_fetch_error $(TOP_ARGS)
top_probe_abort_fetch_error_C = $(TOP_C)
top_probe_abort_fetch_error_PREP = $(TOP_PREP)

TESTS += top_probe_irq_limits
top_probe_irq_limits_FILES := dv/top/top_tb.f
top_probe_irq_limits_TOP := abj_top_tb
top_probe_irq_limits_SEEDS := 1
top_probe_irq_limits_ARGS = +test=probe_irq_limits $(TOP_ARGS)
top_probe_irq_limits_C = $(TOP_C)
top_probe_irq_limits_PREP = $(TOP_PREP)

TESTS += top_probe_ring_size_clamp
top_probe_ring_size_clamp_FILES := dv/top/top_tb.f
top_probe_ring_size_clamp_TOP := abj_top_tb
top_probe_ring_size_clamp_SEEDS := 1
top_probe_ring_size_clamp_ARGS = +test=probe_ring_size_clamp $(TOP_ARGS)
top_probe_ring_size_clamp_C = $(TOP_C)
top_probe_ring_size_clamp_PREP = $(TOP_PREP)

TESTS += top_probe_cpl_recover
top_probe_cpl_recover_FILES := dv/top/top_tb.f
top_probe_cpl_recover_TOP := abj_top_tb
top_probe_cpl_recover_SEEDS := 1
top_probe_cpl_recover_ARGS = +test=probe_cpl_recover $(TOP_ARGS)
top_probe_cpl_recover_C = $(TOP_C)
top_probe_cpl_recover_PREP = $(TOP_PREP)

TESTS += top_ldpc_faults
top_ldpc_faults_FILES := dv/top/top_tb.f
top_ldpc_faults_TOP := abj_top_tb
top_ldpc_faults_SEEDS := 1
top_ldpc_faults_ARGS = +test=ldpc_faults +cases=$(TEST_DIR)/top_faults/faults
top_ldpc_faults_C = $(TOP_C)
top_ldpc_faults_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_faults.lock $(PYTHON) dv/top/fault_cases.py --out $(TEST_DIR)/top_faults faults

TESTS += top_ldpc_stopped
top_ldpc_stopped_FILES := dv/top/top_tb.f
top_ldpc_stopped_TOP := abj_top_tb
top_ldpc_stopped_SEEDS := 1 2
top_ldpc_stopped_ARGS = +test=ldpc_stopped +cases=$(TEST_DIR)/top_faults/stopped
top_ldpc_stopped_C = $(TOP_C)
top_ldpc_stopped_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_faults.lock $(PYTHON) dv/top/fault_cases.py --out $(TEST_DIR)/top_faults stopped

TESTS += top_ldpc_abort_small_z
top_ldpc_abort_small_z_FILES := dv/top/top_tb.f
top_ldpc_abort_small_z_TOP := abj_top_tb
top_ldpc_abort_small_z_SEEDS := 1 2 3 4
# The sweep runs its 64 abort points 314 cycles apart, and seed k takes every fourth from 314 (k - 1).
top_ldpc_abort_small_z_ARGS = +test=ldpc_abort_small_z +cases=$(TEST_DIR)/top_faults/abort_small_z \
  +abort_first=$(or $(word $(TB_SEED),0 314 628 942),0) +abort_stride=1256 +abort_steps=16 +watchdog=6000000
top_ldpc_abort_small_z_C = $(TOP_C)
top_ldpc_abort_small_z_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_faults.lock $(PYTHON) dv/top/fault_cases.py --out $(TEST_DIR)/top_faults abort_small_z

# Each seed draws its own pool. The preparation runs once per test and cannot use TB_SEED, so it
# writes the pools of all seeds of the run.
TESTS += top_soak
top_soak_FILES := dv/top/top_tb.f
top_soak_TOP := abj_top_tb
top_soak_SEEDS := 1 2
top_soak_ARGS = +test=soak +cases=$(TEST_DIR)/top_soak/seed$(TB_SEED)/pool +jobs=60 +watchdog=20000000
top_soak_C = $(TOP_C)
top_soak_PREP = mkdir -p $(TEST_DIR) && for seed in $(call test_seeds,top_soak); do \
  flock $(TEST_DIR)/top_soak.lock $(PYTHON) dv/top/soak_cases.py --out $(TEST_DIR)/top_soak/seed$$seed \
  --seed $$seed || exit 1; done

# Each seed runs one shard of the 110 stop lines, every fourth line and the two unstopped ones,
# so that the seeds together run every line. A run of all 110 took up to 1,585 s under Verilator.
TESTS += top_ldpc_stop_next
top_ldpc_stop_next_FILES := dv/top/top_tb.f
top_ldpc_stop_next_TOP := abj_top_tb
top_ldpc_stop_next_SEEDS := 1 2 3 4
top_ldpc_stop_next_ARGS = +test=ldpc_stop_next +cases=$(TEST_DIR)/top_faults/stop_next +stops=stops_a384.txt \
  +stop_shards=$(words $(top_ldpc_stop_next_SEEDS)) +stop_shard=$(TB_SEED) +watchdog=8000000
top_ldpc_stop_next_C = $(TOP_C)
top_ldpc_stop_next_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_faults.lock $(PYTHON) dv/top/fault_cases.py --out $(TEST_DIR)/top_faults stop_next

TESTS += top_ldpc_stop_next_small
top_ldpc_stop_next_small_FILES := dv/top/top_tb.f
top_ldpc_stop_next_small_TOP := abj_top_tb
top_ldpc_stop_next_small_SEEDS := 1 2 3 4
top_ldpc_stop_next_small_ARGS = +test=ldpc_stop_next +cases=$(TEST_DIR)/top_faults/stop_next +stops=stops_a36.txt \
  +stop_shards=$(words $(top_ldpc_stop_next_small_SEEDS)) +stop_shard=$(TB_SEED) +watchdog=8000000
top_ldpc_stop_next_small_C = $(TOP_C)
top_ldpc_stop_next_small_PREP = $(top_ldpc_stop_next_PREP)

# ENCODER
# The case generator encodes every job with a reference encoder of its own, and the tests compare
# the model's codeword with it. It imports the LDPC model, so the preparations take turns.
ENC_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_enc.lock $(PYTHON) dv/top/enc_cases.py --out $(TEST_DIR)/top_enc
ENC_SHARDS := 0 1 2 3

# The basic cases run in four shards of every fourth job, each a few minutes under Verilator.
define enc_basic_shard
TESTS += top_enc_basic_$(1)
top_enc_basic_$(1)_FILES := dv/top/top_tb.f
top_enc_basic_$(1)_TOP := abj_top_tb
top_enc_basic_$(1)_SEEDS := 1
top_enc_basic_$(1)_ARGS = +test=enc_directed +cases=$$(TEST_DIR)/top_enc/basic +shard=$(1) +shards=$(words $(ENC_SHARDS)) +watchdog=2000000
top_enc_basic_$(1)_C = $$(TOP_C)
top_enc_basic_$(1)_PREP = $$(ENC_PREP) basic
endef
$(foreach shard,$(ENC_SHARDS),$(eval $(call enc_basic_shard,$(shard))))

# The first basic job alone (one BG1 block at Z = 384 and rate 1/3), since shard 0 of 64 holds
# no other. make gate runs it on the netlist, so its arguments set no watchdog of their own.
TESTS += top_enc_single_cb
top_enc_single_cb_FILES := dv/top/top_tb.f
top_enc_single_cb_TOP := abj_top_tb
top_enc_single_cb_SEEDS := 1
top_enc_single_cb_ARGS = +test=enc_directed +cases=$(TEST_DIR)/top_enc/basic +shard=0 +shards=64
top_enc_single_cb_C = $(TOP_C)
top_enc_single_cb_PREP = $(ENC_PREP) basic

TESTS += top_enc_limited_ncb
top_enc_limited_ncb_FILES := dv/top/top_tb.f
top_enc_limited_ncb_TOP := abj_top_tb
top_enc_limited_ncb_SEEDS := 1
top_enc_limited_ncb_ARGS = +test=enc_directed +cases=$(TEST_DIR)/top_enc/limited_ncb +watchdog=2000000
top_enc_limited_ncb_C = $(TOP_C)
top_enc_limited_ncb_PREP = $(ENC_PREP) limited_ncb

TESTS += top_enc_desc
top_enc_desc_FILES := dv/top/top_tb.f
top_enc_desc_TOP := abj_top_tb
top_enc_desc_SEEDS := 1
top_enc_desc_ARGS = +test=enc_desc +cases=$(TEST_DIR)/top_enc/basic +watchdog=4000000
top_enc_desc_C = $(TOP_C)
top_enc_desc_PREP = $(ENC_PREP) basic

TESTS += top_enc_loopback
top_enc_loopback_FILES := dv/top/top_tb.f
top_enc_loopback_TOP := abj_top_tb
top_enc_loopback_SEEDS := 1
top_enc_loopback_ARGS = +test=enc_loopback +cases=$(TEST_DIR)/top_enc/loopback +watchdog=2000000
top_enc_loopback_C = $(TOP_C)
top_enc_loopback_PREP = $(ENC_PREP) loopback

# Ordering, stops, faults, reset, backpressure and throughput share the folder of named jobs.
define enc_mixed_test
TESTS += top_$(1)
top_$(1)_FILES := dv/top/top_tb.f
top_$(1)_TOP := abj_top_tb
top_$(1)_SEEDS := $(2)
top_$(1)_ARGS = +test=$(1) +cases=$$(TEST_DIR)/top_enc/mixed +watchdog=2000000
top_$(1)_C = $$(TOP_C)
top_$(1)_PREP = $$(ENC_PREP) mixed
endef
$(eval $(call enc_mixed_test,enc_long_decode,1))
$(eval $(call enc_mixed_test,enc_start_order,1))
$(eval $(call enc_mixed_test,enc_code_load,1))
$(eval $(call enc_mixed_test,enc_stop,1))
$(eval $(call enc_mixed_test,enc_faults,1))
$(eval $(call enc_mixed_test,enc_reset_mid,1))
$(eval $(call enc_mixed_test,enc_backpressure,1 2))
$(eval $(call enc_mixed_test,enc_throughput,1))

TESTS += top_enc_two_instances
top_enc_two_instances_FILES := dv/top/top_tb.f
top_enc_two_instances_TOP := abj_top_tb
top_enc_two_instances_SEEDS := 1 2
top_enc_two_instances_ARGS = +test=two_instances_enc $(TOP_ARGS)
top_enc_two_instances_C = $(TOP_C)
top_enc_two_instances_PREP = $(TOP_PREP)

# AXI ERRORS
# Jobs of their own shapes with random inputs, so they need only the code tables.
define axierr_test
TESTS += top_axierr_$(1)
top_axierr_$(1)_FILES := dv/top/top_tb.f
top_axierr_$(1)_TOP := abj_top_tb
top_axierr_$(1)_SEEDS := $(2)
top_axierr_$(1)_ARGS = +test=axierr_$(1) $$(TOP_ARGS) +watchdog=3000000
top_axierr_$(1)_C = $$(TOP_C)
top_axierr_$(1)_PREP = $$(TOP_PREP)
endef
$(eval $(call axierr_test,stop,1 2))
$(eval $(call axierr_test,drain,1 2))
$(eval $(call axierr_test,first,1 2))
$(eval $(call axierr_test,data,1 2))
$(eval $(call axierr_test,harq_incomplete,1 2))

# Encode jobs behind encode jobs, each pair alone and bounded in cycles. The random pairs of each
# seed have a folder of their own, which the preparation writes for every seed of the run.
# Seed 1 runs the pairs at short latency in three ring layouts, seed 2 at the other three timings.
TESTS += top_enc_behind
top_enc_behind_FILES := dv/top/top_tb.f
top_enc_behind_TOP := abj_top_tb
top_enc_behind_SEEDS := 1 2
top_enc_behind_ARGS = +test=enc_behind +cases=$(TEST_DIR)/top_enc/behind +behind_part=$(TB_SEED) +watchdog=2000000
top_enc_behind_C = $(TOP_C)
top_enc_behind_PREP = $(ENC_PREP) behind

TESTS += top_enc_behind_random
top_enc_behind_random_FILES := dv/top/top_tb.f
top_enc_behind_random_TOP := abj_top_tb
top_enc_behind_random_SEEDS := 1 2 3 4
top_enc_behind_random_ARGS = +test=enc_behind_random +cases=$(TEST_DIR)/top_enc/behind_random/seed$(TB_SEED) \
  +watchdog=2000000
top_enc_behind_random_C = $(TOP_C)
top_enc_behind_random_PREP = mkdir -p $(TEST_DIR) && for seed in $(call test_seeds,top_enc_behind_random); do \
  flock $(TEST_DIR)/top_enc.lock $(PYTHON) dv/top/enc_cases.py --out $(TEST_DIR)/top_enc --seed $$seed \
  behind_random || exit 1; done
