# The case generator imports the reference models, which compile themselves on first use, so
# the preparations take turns. Each seed has its own jobs.
LDPC_ENC_C := dv/model/abj_model_enc.c dv/model/abj_model_ldpc.c

TESTS += ldpc_enc_basic
ldpc_enc_basic_FILES := dv/ldpc_enc/tb.f
ldpc_enc_basic_TOP := abj_ldpc_enc_tb
ldpc_enc_basic_SEEDS := 1
ldpc_enc_basic_ARGS = +test=basic +cases=$(TEST_DIR)/ldpc_enc/basic/$(TB_SEED)
ldpc_enc_basic_C := $(LDPC_ENC_C)
ldpc_enc_basic_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/ldpc_enc.lock $(PYTHON) dv/ldpc_enc/enc_cases.py --out $(TEST_DIR)/ldpc_enc basic --seeds $(ldpc_enc_basic_SEEDS)

TESTS += ldpc_enc_sizes
ldpc_enc_sizes_FILES := dv/ldpc_enc/tb.f
ldpc_enc_sizes_TOP := abj_ldpc_enc_tb
ldpc_enc_sizes_SEEDS := 1 2
ldpc_enc_sizes_ARGS = +test=sizes +cases=$(TEST_DIR)/ldpc_enc/sizes/$(TB_SEED)
ldpc_enc_sizes_C := $(LDPC_ENC_C)
ldpc_enc_sizes_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/ldpc_enc.lock $(PYTHON) dv/ldpc_enc/enc_cases.py --out $(TEST_DIR)/ldpc_enc sizes --seeds $(ldpc_enc_sizes_SEEDS)

TESTS += ldpc_enc_rate_match
ldpc_enc_rate_match_FILES := dv/ldpc_enc/tb.f
ldpc_enc_rate_match_TOP := abj_ldpc_enc_tb
ldpc_enc_rate_match_SEEDS := 1 2
ldpc_enc_rate_match_ARGS = +test=rate_match +cases=$(TEST_DIR)/ldpc_enc/rate_match/$(TB_SEED)
ldpc_enc_rate_match_C := $(LDPC_ENC_C)
ldpc_enc_rate_match_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/ldpc_enc.lock $(PYTHON) dv/ldpc_enc/enc_cases.py --out $(TEST_DIR)/ldpc_enc rate_match --seeds $(ldpc_enc_rate_match_SEEDS)

TESTS += ldpc_enc_crc
ldpc_enc_crc_FILES := dv/ldpc_enc/tb.f
ldpc_enc_crc_TOP := abj_ldpc_enc_tb
ldpc_enc_crc_SEEDS := 1
ldpc_enc_crc_ARGS = +test=crc +cases=$(TEST_DIR)/ldpc_enc/crc/$(TB_SEED)
ldpc_enc_crc_C := $(LDPC_ENC_C)
ldpc_enc_crc_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/ldpc_enc.lock $(PYTHON) dv/ldpc_enc/enc_cases.py --out $(TEST_DIR)/ldpc_enc crc --seeds $(ldpc_enc_crc_SEEDS)

TESTS += ldpc_enc_multi
ldpc_enc_multi_FILES := dv/ldpc_enc/tb.f
ldpc_enc_multi_TOP := abj_ldpc_enc_tb
ldpc_enc_multi_SEEDS := 1 2
ldpc_enc_multi_ARGS = +test=multi +cases=$(TEST_DIR)/ldpc_enc/multi/$(TB_SEED)
ldpc_enc_multi_C := $(LDPC_ENC_C)
ldpc_enc_multi_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/ldpc_enc.lock $(PYTHON) dv/ldpc_enc/enc_cases.py --out $(TEST_DIR)/ldpc_enc multi --seeds $(ldpc_enc_multi_SEEDS)

TESTS += ldpc_enc_kill
ldpc_enc_kill_FILES := dv/ldpc_enc/tb.f
ldpc_enc_kill_TOP := abj_ldpc_enc_tb
ldpc_enc_kill_SEEDS := 1 2
ldpc_enc_kill_ARGS = +test=kill +cases=$(TEST_DIR)/ldpc_enc/kill/$(TB_SEED)
ldpc_enc_kill_C := $(LDPC_ENC_C)
ldpc_enc_kill_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/ldpc_enc.lock $(PYTHON) dv/ldpc_enc/enc_cases.py --out $(TEST_DIR)/ldpc_enc kill --seeds $(ldpc_enc_kill_SEEDS)

TESTS += ldpc_enc_kill_sweep
ldpc_enc_kill_sweep_FILES := dv/ldpc_enc/tb.f
ldpc_enc_kill_sweep_TOP := abj_ldpc_enc_tb
ldpc_enc_kill_sweep_SEEDS := 1 2 3 4 5 6
ldpc_enc_kill_sweep_ARGS = +test=kill_sweep +cases=$(TEST_DIR)/ldpc_enc/kill_sweep/$(TB_SEED)
ldpc_enc_kill_sweep_C := $(LDPC_ENC_C)
ldpc_enc_kill_sweep_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/ldpc_enc.lock $(PYTHON) dv/ldpc_enc/enc_cases.py --out $(TEST_DIR)/ldpc_enc kill_sweep --seeds $(ldpc_enc_kill_sweep_SEEDS)

TESTS += ldpc_enc_axi_error
ldpc_enc_axi_error_FILES := dv/ldpc_enc/tb.f
ldpc_enc_axi_error_TOP := abj_ldpc_enc_tb
ldpc_enc_axi_error_SEEDS := 1
ldpc_enc_axi_error_ARGS = +test=axi_error +cases=$(TEST_DIR)/ldpc_enc/axi_error/$(TB_SEED)
ldpc_enc_axi_error_C := $(LDPC_ENC_C)
ldpc_enc_axi_error_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/ldpc_enc.lock $(PYTHON) dv/ldpc_enc/enc_cases.py --out $(TEST_DIR)/ldpc_enc axi_error --seeds $(ldpc_enc_axi_error_SEEDS)

TESTS += ldpc_enc_backpressure
ldpc_enc_backpressure_FILES := dv/ldpc_enc/tb.f
ldpc_enc_backpressure_TOP := abj_ldpc_enc_tb
ldpc_enc_backpressure_SEEDS := 1
ldpc_enc_backpressure_ARGS = +test=backpressure +cases=$(TEST_DIR)/ldpc_enc/backpressure/$(TB_SEED)
ldpc_enc_backpressure_C := $(LDPC_ENC_C)
ldpc_enc_backpressure_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/ldpc_enc.lock $(PYTHON) dv/ldpc_enc/enc_cases.py --out $(TEST_DIR)/ldpc_enc backpressure --seeds $(ldpc_enc_backpressure_SEEDS)

TESTS += ldpc_enc_perf
ldpc_enc_perf_FILES := dv/ldpc_enc/tb.f
ldpc_enc_perf_TOP := abj_ldpc_enc_tb
ldpc_enc_perf_SEEDS := 1
ldpc_enc_perf_ARGS = +test=perf +cases=$(TEST_DIR)/ldpc_enc/perf/$(TB_SEED)
ldpc_enc_perf_C := $(LDPC_ENC_C)
ldpc_enc_perf_PREP = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/ldpc_enc.lock $(PYTHON) dv/ldpc_enc/enc_cases.py --out $(TEST_DIR)/ldpc_enc perf --seeds $(ldpc_enc_perf_SEEDS)
