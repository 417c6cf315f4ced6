# Each test writes its case once, before its runs, into its own folder under TEST_DIR. Both
# simulators, every seed and the mutant copies read that folder and write nothing there.
ldpc_core_cases = $(TEST_DIR)/ldpc_core/ldpc_core_$(1)
ldpc_core_prep  = $(PYTHON) dv/ldpc_core/ldpc_core_case.py $(1) --out $(call ldpc_core_cases,$(1))

TESTS += ldpc_core_bg1
ldpc_core_bg1_FILES := dv/ldpc_core/tb.f
ldpc_core_bg1_TOP := abj_ldpc_core_tb
ldpc_core_bg1_SEEDS := 1
ldpc_core_bg1_ARGS = +test=bg1 +cases=$(call ldpc_core_cases,bg1)
ldpc_core_bg1_PREP = $(call ldpc_core_prep,bg1)
ldpc_core_bg1_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_bg2
ldpc_core_bg2_FILES := dv/ldpc_core/tb.f
ldpc_core_bg2_TOP := abj_ldpc_core_tb
ldpc_core_bg2_SEEDS := 1
ldpc_core_bg2_ARGS = +test=bg2 +cases=$(call ldpc_core_cases,bg2)
ldpc_core_bg2_PREP = $(call ldpc_core_prep,bg2)
ldpc_core_bg2_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_z36
ldpc_core_z36_FILES := dv/ldpc_core/tb.f
ldpc_core_z36_TOP := abj_ldpc_core_tb
ldpc_core_z36_SEEDS := 1
ldpc_core_z36_ARGS = +test=z36 +cases=$(call ldpc_core_cases,z36)
ldpc_core_z36_PREP = $(call ldpc_core_prep,z36)
ldpc_core_z36_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_order
ldpc_core_order_FILES := dv/ldpc_core/tb.f
ldpc_core_order_TOP := abj_ldpc_core_tb
ldpc_core_order_SEEDS := 1
ldpc_core_order_ARGS = +test=order +cases=$(call ldpc_core_cases,order)
ldpc_core_order_PREP = $(call ldpc_core_prep,order)
ldpc_core_order_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_deg1
ldpc_core_deg1_FILES := dv/ldpc_core/tb.f
ldpc_core_deg1_TOP := abj_ldpc_core_tb
ldpc_core_deg1_SEEDS := 1
ldpc_core_deg1_ARGS = +test=deg1 +cases=$(call ldpc_core_cases,deg1)
ldpc_core_deg1_PREP = $(call ldpc_core_prep,deg1)
ldpc_core_deg1_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_util
ldpc_core_util_FILES := dv/ldpc_core/tb.f
ldpc_core_util_TOP := abj_ldpc_core_tb
ldpc_core_util_SEEDS := 1
ldpc_core_util_ARGS = +test=util +cases=$(call ldpc_core_cases,util)
ldpc_core_util_PREP = $(call ldpc_core_prep,util)
ldpc_core_util_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_util_order
ldpc_core_util_order_FILES := dv/ldpc_core/tb.f
ldpc_core_util_order_TOP := abj_ldpc_core_tb
ldpc_core_util_order_SEEDS := 1
ldpc_core_util_order_ARGS = +test=util_order +cases=$(call ldpc_core_cases,util_order)
ldpc_core_util_order_PREP = $(call ldpc_core_prep,util_order)
ldpc_core_util_order_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_layers
ldpc_core_layers_FILES := dv/ldpc_core/tb.f
ldpc_core_layers_TOP := abj_ldpc_core_tb
ldpc_core_layers_SEEDS := 1
ldpc_core_layers_ARGS = +test=layers +cases=$(call ldpc_core_cases,layers)
ldpc_core_layers_PREP = $(call ldpc_core_prep,layers)
ldpc_core_layers_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_order_errors
ldpc_core_order_errors_FILES := dv/ldpc_core/tb.f
ldpc_core_order_errors_TOP := abj_ldpc_core_tb
ldpc_core_order_errors_SEEDS := 1
ldpc_core_order_errors_ARGS = +test=order_errors +cases=$(call ldpc_core_cases,order_errors)
ldpc_core_order_errors_PREP = $(call ldpc_core_prep,order_errors)
ldpc_core_order_errors_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_reset
ldpc_core_reset_FILES := dv/ldpc_core/tb.f
ldpc_core_reset_TOP := abj_ldpc_core_tb
ldpc_core_reset_SEEDS := 1
ldpc_core_reset_ARGS = +test=reset +cases=$(call ldpc_core_cases,reset)
ldpc_core_reset_PREP = $(call ldpc_core_prep,reset)
ldpc_core_reset_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_two_cb
ldpc_core_two_cb_FILES := dv/ldpc_core/tb.f
ldpc_core_two_cb_TOP := abj_ldpc_core_tb
ldpc_core_two_cb_SEEDS := 1
ldpc_core_two_cb_ARGS = +test=two_cb +cases=$(call ldpc_core_cases,two_cb)
ldpc_core_two_cb_PREP = $(call ldpc_core_prep,two_cb)
ldpc_core_two_cb_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_crc_stop
ldpc_core_crc_stop_FILES := dv/ldpc_core/tb.f
ldpc_core_crc_stop_TOP := abj_ldpc_core_tb
ldpc_core_crc_stop_SEEDS := 1
ldpc_core_crc_stop_ARGS = +test=crc_stop +cases=$(call ldpc_core_cases,crc_stop)
ldpc_core_crc_stop_PREP = $(call ldpc_core_prep,crc_stop)
ldpc_core_crc_stop_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_two_jobs
ldpc_core_two_jobs_FILES := dv/ldpc_core/tb.f
ldpc_core_two_jobs_TOP := abj_ldpc_core_tb
ldpc_core_two_jobs_SEEDS := 1
ldpc_core_two_jobs_ARGS = +test=two_jobs +cases=$(call ldpc_core_cases,two_jobs)
ldpc_core_two_jobs_PREP = $(call ldpc_core_prep,two_jobs)
ldpc_core_two_jobs_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_override
ldpc_core_override_FILES := dv/ldpc_core/tb.f
ldpc_core_override_TOP := abj_ldpc_core_tb
ldpc_core_override_SEEDS := 1 2
ldpc_core_override_ARGS = +test=override +cases=$(call ldpc_core_cases,override)
ldpc_core_override_PREP = $(call ldpc_core_prep,override)
ldpc_core_override_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_four
ldpc_core_four_FILES := dv/ldpc_core/tb.f
ldpc_core_four_TOP := abj_ldpc_core_tb
ldpc_core_four_SEEDS := 1
ldpc_core_four_ARGS = +test=four +cases=$(call ldpc_core_cases,four)
ldpc_core_four_PREP = $(call ldpc_core_prep,four)
ldpc_core_four_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_four_mix
ldpc_core_four_mix_FILES := dv/ldpc_core/tb.f
ldpc_core_four_mix_TOP := abj_ldpc_core_tb
ldpc_core_four_mix_SEEDS := 1
ldpc_core_four_mix_ARGS = +test=four_mix +cases=$(call ldpc_core_cases,four_mix)
ldpc_core_four_mix_PREP = $(call ldpc_core_prep,four_mix)
ldpc_core_four_mix_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c
