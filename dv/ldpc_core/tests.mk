# The case folder sits beside each run's log, so parallel runs never share one.
TESTS += ldpc_core_bg1
ldpc_core_bg1_FILES := dv/ldpc_core/tb.f
ldpc_core_bg1_TOP := abj_ldpc_core_tb
ldpc_core_bg1_SEEDS := 1
ldpc_core_bg1_ARGS = +test=bg1 +cases=$(@D)
ldpc_core_bg1_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_bg2
ldpc_core_bg2_FILES := dv/ldpc_core/tb.f
ldpc_core_bg2_TOP := abj_ldpc_core_tb
ldpc_core_bg2_SEEDS := 1
ldpc_core_bg2_ARGS = +test=bg2 +cases=$(@D)
ldpc_core_bg2_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_z36
ldpc_core_z36_FILES := dv/ldpc_core/tb.f
ldpc_core_z36_TOP := abj_ldpc_core_tb
ldpc_core_z36_SEEDS := 1
ldpc_core_z36_ARGS = +test=z36 +cases=$(@D)
ldpc_core_z36_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_order
ldpc_core_order_FILES := dv/ldpc_core/tb.f
ldpc_core_order_TOP := abj_ldpc_core_tb
ldpc_core_order_SEEDS := 1
ldpc_core_order_ARGS = +test=order +cases=$(@D)
ldpc_core_order_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_deg1
ldpc_core_deg1_FILES := dv/ldpc_core/tb.f
ldpc_core_deg1_TOP := abj_ldpc_core_tb
ldpc_core_deg1_SEEDS := 1
ldpc_core_deg1_ARGS = +test=deg1 +cases=$(@D)
ldpc_core_deg1_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_util
ldpc_core_util_FILES := dv/ldpc_core/tb.f
ldpc_core_util_TOP := abj_ldpc_core_tb
ldpc_core_util_SEEDS := 1
ldpc_core_util_ARGS = +test=util +cases=$(@D)
ldpc_core_util_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_util_order
ldpc_core_util_order_FILES := dv/ldpc_core/tb.f
ldpc_core_util_order_TOP := abj_ldpc_core_tb
ldpc_core_util_order_SEEDS := 1
ldpc_core_util_order_ARGS = +test=util_order +cases=$(@D)
ldpc_core_util_order_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_layers
ldpc_core_layers_FILES := dv/ldpc_core/tb.f
ldpc_core_layers_TOP := abj_ldpc_core_tb
ldpc_core_layers_SEEDS := 1
ldpc_core_layers_ARGS = +test=layers +cases=$(@D)
ldpc_core_layers_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_order_errors
ldpc_core_order_errors_FILES := dv/ldpc_core/tb.f
ldpc_core_order_errors_TOP := abj_ldpc_core_tb
ldpc_core_order_errors_SEEDS := 1
ldpc_core_order_errors_ARGS = +test=order_errors +cases=$(@D)
ldpc_core_order_errors_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_reset
ldpc_core_reset_FILES := dv/ldpc_core/tb.f
ldpc_core_reset_TOP := abj_ldpc_core_tb
ldpc_core_reset_SEEDS := 1
ldpc_core_reset_ARGS = +test=reset +cases=$(@D)
ldpc_core_reset_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_two_cb
ldpc_core_two_cb_FILES := dv/ldpc_core/tb.f
ldpc_core_two_cb_TOP := abj_ldpc_core_tb
ldpc_core_two_cb_SEEDS := 1
ldpc_core_two_cb_ARGS = +test=two_cb +cases=$(@D)
ldpc_core_two_cb_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_crc_stop
ldpc_core_crc_stop_FILES := dv/ldpc_core/tb.f
ldpc_core_crc_stop_TOP := abj_ldpc_core_tb
ldpc_core_crc_stop_SEEDS := 1
ldpc_core_crc_stop_ARGS = +test=crc_stop +cases=$(@D)
ldpc_core_crc_stop_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_two_jobs
ldpc_core_two_jobs_FILES := dv/ldpc_core/tb.f
ldpc_core_two_jobs_TOP := abj_ldpc_core_tb
ldpc_core_two_jobs_SEEDS := 1
ldpc_core_two_jobs_ARGS = +test=two_jobs +cases=$(@D)
ldpc_core_two_jobs_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_override
ldpc_core_override_FILES := dv/ldpc_core/tb.f
ldpc_core_override_TOP := abj_ldpc_core_tb
ldpc_core_override_SEEDS := 1 2
ldpc_core_override_ARGS = +test=override +cases=$(@D)
ldpc_core_override_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_four
ldpc_core_four_FILES := dv/ldpc_core/tb.f
ldpc_core_four_TOP := abj_ldpc_core_tb
ldpc_core_four_SEEDS := 1
ldpc_core_four_ARGS = +test=four +cases=$(@D)
ldpc_core_four_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c

TESTS += ldpc_core_four_mix
ldpc_core_four_mix_FILES := dv/ldpc_core/tb.f
ldpc_core_four_mix_TOP := abj_ldpc_core_tb
ldpc_core_four_mix_SEEDS := 1
ldpc_core_four_mix_ARGS = +test=four_mix +cases=$(@D)
ldpc_core_four_mix_C := dv/model/abj_model_ldpc.c dv/ldpc_core/ldpc_core_dpi.c
