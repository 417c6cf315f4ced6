TOP_HARQ_CASES = mkdir -p $(TEST_DIR) && flock $(TEST_DIR)/top_harq.lock $(PYTHON) dv/top_harq/harq_cases.py --out $(TEST_DIR)/top_harq

TESTS += top_harq_rv_chain
top_harq_rv_chain_FILES := dv/top/top_tb.f
top_harq_rv_chain_TOP := abj_top_tb
top_harq_rv_chain_SEEDS := 1
top_harq_rv_chain_ARGS = +test=harq +cases=$(TEST_DIR)/top_harq/rv_chain
top_harq_rv_chain_C = $(TOP_C)
top_harq_rv_chain_PREP = $(TOP_HARQ_CASES) rv_chain

TESTS += top_harq_abort
top_harq_abort_FILES := dv/top/top_tb.f
top_harq_abort_TOP := abj_top_tb
top_harq_abort_SEEDS := 1
top_harq_abort_ARGS = +test=harq +cases=$(TEST_DIR)/top_harq/abort
top_harq_abort_C = $(TOP_C)
top_harq_abort_PREP = $(TOP_HARQ_CASES) abort

TESTS += top_harq_slverr
top_harq_slverr_FILES := dv/top/top_tb.f
top_harq_slverr_TOP := abj_top_tb
top_harq_slverr_SEEDS := 1
top_harq_slverr_ARGS = +test=harq +cases=$(TEST_DIR)/top_harq/slverr
top_harq_slverr_C = $(TOP_C)
top_harq_slverr_PREP = $(TOP_HARQ_CASES) slverr

TESTS += top_harq_back_to_back
top_harq_back_to_back_FILES := dv/top/top_tb.f
top_harq_back_to_back_TOP := abj_top_tb
top_harq_back_to_back_SEEDS := 1
top_harq_back_to_back_ARGS = +test=harq +cases=$(TEST_DIR)/top_harq/back_to_back
top_harq_back_to_back_C = $(TOP_C)
top_harq_back_to_back_PREP = $(TOP_HARQ_CASES) back_to_back

TESTS += top_harq_limited_ncb
top_harq_limited_ncb_FILES := dv/top/top_tb.f
top_harq_limited_ncb_TOP := abj_top_tb
top_harq_limited_ncb_SEEDS := 1
top_harq_limited_ncb_ARGS = +test=harq +cases=$(TEST_DIR)/top_harq/limited_ncb
top_harq_limited_ncb_C = $(TOP_C)
top_harq_limited_ncb_PREP = $(TOP_HARQ_CASES) limited_ncb

TESTS += top_harq_cbg
top_harq_cbg_FILES := dv/top/top_tb.f
top_harq_cbg_TOP := abj_top_tb
top_harq_cbg_SEEDS := 1
top_harq_cbg_ARGS = +test=harq +cases=$(TEST_DIR)/top_harq/cbg
top_harq_cbg_C = $(TOP_C)
top_harq_cbg_PREP = $(TOP_HARQ_CASES) cbg

TESTS += top_harq_saturation
top_harq_saturation_FILES := dv/top/top_tb.f
top_harq_saturation_TOP := abj_top_tb
top_harq_saturation_SEEDS := 1
top_harq_saturation_ARGS = +test=harq +cases=$(TEST_DIR)/top_harq/saturation
top_harq_saturation_C = $(TOP_C)
top_harq_saturation_PREP = $(TOP_HARQ_CASES) saturation

TESTS += top_harq_wide_z
top_harq_wide_z_FILES := dv/top/top_tb.f
top_harq_wide_z_TOP := abj_top_tb
top_harq_wide_z_SEEDS := 1
top_harq_wide_z_ARGS = +test=harq +cases=$(TEST_DIR)/top_harq/wide_z
top_harq_wide_z_C = $(TOP_C)
top_harq_wide_z_PREP = $(TOP_HARQ_CASES) wide_z

TESTS += top_harq_faults
top_harq_faults_FILES := dv/top/top_tb.f
top_harq_faults_TOP := abj_top_tb
top_harq_faults_SEEDS := 1
top_harq_faults_ARGS = +test=harq_faults +cases=$(TEST_DIR)/top_harq/faults
top_harq_faults_C = $(TOP_C)
top_harq_faults_PREP = $(TOP_HARQ_CASES) faults
