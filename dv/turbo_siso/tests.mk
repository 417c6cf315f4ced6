TESTS += turbo_siso_sizes
turbo_siso_sizes_FILES := dv/turbo_siso/tb.f
turbo_siso_sizes_TOP := abj_turbo_siso_tb
turbo_siso_sizes_SEEDS := 1
turbo_siso_sizes_ARGS := +test=sizes
turbo_siso_sizes_C := dv/model/abj_model_turbo.c dv/model/abj_model_turbo_dpi.c dv/model/abj_model_fe.c dv/model/abj_model_ldpc.c dv/model/abj_model_enc.c

TESTS += turbo_siso_short
turbo_siso_short_FILES := dv/turbo_siso/tb.f
turbo_siso_short_TOP := abj_turbo_siso_tb
turbo_siso_short_SEEDS := 1
turbo_siso_short_ARGS := +test=short
turbo_siso_short_C := dv/model/abj_model_turbo.c dv/model/abj_model_turbo_dpi.c dv/model/abj_model_fe.c dv/model/abj_model_ldpc.c dv/model/abj_model_enc.c

TESTS += turbo_siso_random
turbo_siso_random_FILES := dv/turbo_siso/tb.f
turbo_siso_random_TOP := abj_turbo_siso_tb
turbo_siso_random_SEEDS := 1 2 3
turbo_siso_random_ARGS := +test=random
turbo_siso_random_C := dv/model/abj_model_turbo.c dv/model/abj_model_turbo_dpi.c dv/model/abj_model_fe.c dv/model/abj_model_ldpc.c dv/model/abj_model_enc.c

TESTS += turbo_siso_scale
turbo_siso_scale_FILES := dv/turbo_siso/tb.f
turbo_siso_scale_TOP := abj_turbo_siso_tb
turbo_siso_scale_SEEDS := 1
turbo_siso_scale_ARGS := +test=scale
turbo_siso_scale_C := dv/model/abj_model_turbo.c dv/model/abj_model_turbo_dpi.c dv/model/abj_model_fe.c dv/model/abj_model_ldpc.c dv/model/abj_model_enc.c

TESTS += turbo_siso_noise
turbo_siso_noise_FILES := dv/turbo_siso/tb.f
turbo_siso_noise_TOP := abj_turbo_siso_tb
turbo_siso_noise_SEEDS := 1
turbo_siso_noise_ARGS := +test=noise
turbo_siso_noise_C := dv/model/abj_model_turbo.c dv/model/abj_model_turbo_dpi.c dv/model/abj_model_fe.c dv/model/abj_model_ldpc.c dv/model/abj_model_enc.c

TESTS += turbo_siso_reset
turbo_siso_reset_FILES := dv/turbo_siso/tb.f
turbo_siso_reset_TOP := abj_turbo_siso_tb
turbo_siso_reset_SEEDS := 1 2
turbo_siso_reset_ARGS := +test=reset
turbo_siso_reset_C := dv/model/abj_model_turbo.c dv/model/abj_model_turbo_dpi.c dv/model/abj_model_fe.c dv/model/abj_model_ldpc.c dv/model/abj_model_enc.c

TESTS += turbo_siso_latency1
turbo_siso_latency1_FILES := dv/turbo_siso/tb_latency.f
turbo_siso_latency1_TOP := abj_turbo_siso_lat1_tb
turbo_siso_latency1_SEEDS := 1
turbo_siso_latency1_ARGS := +test=short
turbo_siso_latency1_C := dv/model/abj_model_turbo.c dv/model/abj_model_turbo_dpi.c dv/model/abj_model_fe.c dv/model/abj_model_ldpc.c dv/model/abj_model_enc.c

TESTS += turbo_siso_latency6
turbo_siso_latency6_FILES := dv/turbo_siso/tb_latency.f
turbo_siso_latency6_TOP := abj_turbo_siso_lat6_tb
turbo_siso_latency6_SEEDS := 1
turbo_siso_latency6_ARGS := +test=sizes
turbo_siso_latency6_C := dv/model/abj_model_turbo.c dv/model/abj_model_turbo_dpi.c dv/model/abj_model_fe.c dv/model/abj_model_ldpc.c dv/model/abj_model_enc.c

TESTS += turbo_siso_saturated
turbo_siso_saturated_FILES := dv/turbo_siso/tb.f
turbo_siso_saturated_TOP := abj_turbo_siso_tb
turbo_siso_saturated_SEEDS := 1
turbo_siso_saturated_ARGS := +test=saturated
turbo_siso_saturated_C := dv/model/abj_model_turbo.c dv/model/abj_model_turbo_dpi.c dv/model/abj_model_fe.c dv/model/abj_model_ldpc.c dv/model/abj_model_enc.c
