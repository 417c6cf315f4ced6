TESTS += top_turbo_sizes_0
top_turbo_sizes_0_FILES := dv/top/top_tb.f
top_turbo_sizes_0_TOP := abj_top_tb
top_turbo_sizes_0_SEEDS := 1
top_turbo_sizes_0_ARGS = +test=turbo_sizes +group=0 +groups=4
top_turbo_sizes_0_C = $(TOP_C)

TESTS += top_turbo_sizes_1
top_turbo_sizes_1_FILES := dv/top/top_tb.f
top_turbo_sizes_1_TOP := abj_top_tb
top_turbo_sizes_1_SEEDS := 1
top_turbo_sizes_1_ARGS = +test=turbo_sizes +group=1 +groups=4
top_turbo_sizes_1_C = $(TOP_C)

TESTS += top_turbo_sizes_2
top_turbo_sizes_2_FILES := dv/top/top_tb.f
top_turbo_sizes_2_TOP := abj_top_tb
top_turbo_sizes_2_SEEDS := 1
top_turbo_sizes_2_ARGS = +test=turbo_sizes +group=2 +groups=4
top_turbo_sizes_2_C = $(TOP_C)

TESTS += top_turbo_sizes_3
top_turbo_sizes_3_FILES := dv/top/top_tb.f
top_turbo_sizes_3_TOP := abj_top_tb
top_turbo_sizes_3_SEEDS := 1
top_turbo_sizes_3_ARGS = +test=turbo_sizes +group=3 +groups=4
top_turbo_sizes_3_C = $(TOP_C)

TESTS += top_turbo_k40_k6144
top_turbo_k40_k6144_FILES := dv/top/top_tb.f
top_turbo_k40_k6144_TOP := abj_top_tb
top_turbo_k40_k6144_SEEDS := 1
top_turbo_k40_k6144_ARGS = +test=turbo_k40_k6144
top_turbo_k40_k6144_C = $(TOP_C)

TESTS += top_turbo_stop
top_turbo_stop_FILES := dv/top/top_tb.f
top_turbo_stop_TOP := abj_top_tb
top_turbo_stop_SEEDS := 1
top_turbo_stop_ARGS = +test=turbo_stop
top_turbo_stop_C = $(TOP_C)

TESTS += top_turbo_mixed
top_turbo_mixed_FILES := dv/top/top_tb.f
top_turbo_mixed_TOP := abj_top_tb
top_turbo_mixed_SEEDS := 1
top_turbo_mixed_ARGS = +test=turbo_mixed +cases=$(TEST_DIR)/top_turbo/mixed
top_turbo_mixed_C = $(TOP_C)
top_turbo_mixed_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_ldpc.lock $(PYTHON) dv/top_turbo/turbo_top_cases.py --out $(TEST_DIR)/top_turbo

TESTS += top_turbo_abort
top_turbo_abort_FILES := dv/top/top_tb.f
top_turbo_abort_TOP := abj_top_tb
top_turbo_abort_SEEDS := 1
top_turbo_abort_ARGS = +test=turbo_abort
top_turbo_abort_C = $(TOP_C)

TESTS += top_turbo_slverr
top_turbo_slverr_FILES := dv/top/top_tb.f
top_turbo_slverr_TOP := abj_top_tb
top_turbo_slverr_SEEDS := 1
top_turbo_slverr_ARGS = +test=turbo_slverr
top_turbo_slverr_C = $(TOP_C)

TESTS += top_turbo_reset_mid
top_turbo_reset_mid_FILES := dv/top/top_tb.f
top_turbo_reset_mid_TOP := abj_top_tb
top_turbo_reset_mid_SEEDS := 1
top_turbo_reset_mid_ARGS = +test=turbo_reset_mid
top_turbo_reset_mid_C = $(TOP_C)

TESTS += top_turbo_random
top_turbo_random_FILES := dv/top/top_tb.f
top_turbo_random_TOP := abj_top_tb
top_turbo_random_SEEDS := 1 2 3
top_turbo_random_ARGS = +test=turbo_random
top_turbo_random_C = $(TOP_C)

TESTS += top_turbo_cycles
top_turbo_cycles_FILES := dv/top/top_tb.f
top_turbo_cycles_TOP := abj_top_tb
top_turbo_cycles_SEEDS := 1
top_turbo_cycles_ARGS = +test=turbo_cycles
top_turbo_cycles_C = $(TOP_C)

TESTS += top_turbo_random_llr
top_turbo_random_llr_FILES := dv/top/top_tb.f
top_turbo_random_llr_TOP := abj_top_tb
top_turbo_random_llr_SEEDS := 1 2
top_turbo_random_llr_ARGS = +test=turbo_random_llr
top_turbo_random_llr_C = $(TOP_C)

TESTS += top_turbo_faults
top_turbo_faults_FILES := dv/top/top_tb.f
top_turbo_faults_TOP := abj_top_tb
top_turbo_faults_SEEDS := 1
top_turbo_faults_ARGS = +test=turbo_faults
top_turbo_faults_C = $(TOP_C)
