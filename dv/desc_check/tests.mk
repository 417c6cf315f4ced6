TESTS += desc_check_random
desc_check_random_FILES := dv/desc_check/tb.f
desc_check_random_TOP := abj_desc_check_tb
desc_check_random_SEEDS := 1 2
desc_check_random_ARGS :=
desc_check_random_C := dv/model/abj_model_enc.c dv/model/abj_model_fe.c dv/model/abj_model_ldpc.c dv/model/abj_model_turbo.c
