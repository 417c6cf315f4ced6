TESTS += rate_rec_all
rate_rec_all_FILES := dv/rate_rec/tb.f
rate_rec_all_TOP := abj_rate_rec_tb
rate_rec_all_SEEDS := 1 2
rate_rec_all_ARGS :=
rate_rec_all_C := dv/model/abj_model_ldpc.c dv/rate_rec/rate_rec_dpi.c

TESTS += rate_rec_rate
rate_rec_rate_FILES := dv/rate_rec/tb.f
rate_rec_rate_TOP := abj_rate_rec_tb
rate_rec_rate_SEEDS := 1
rate_rec_rate_ARGS := +rate
rate_rec_rate_C := dv/model/abj_model_ldpc.c dv/rate_rec/rate_rec_dpi.c

TESTS += rate_rec_rate_small
rate_rec_rate_small_FILES := dv/rate_rec/tb.f
rate_rec_rate_small_TOP := abj_rate_rec_tb
rate_rec_rate_small_SEEDS := 1
rate_rec_rate_small_ARGS := +rate +small
rate_rec_rate_small_C := dv/model/abj_model_ldpc.c dv/rate_rec/rate_rec_dpi.c

TESTS += rate_rec_abort_sweep
rate_rec_abort_sweep_FILES := dv/rate_rec/tb.f
rate_rec_abort_sweep_TOP := abj_rate_rec_tb
rate_rec_abort_sweep_SEEDS := 1
rate_rec_abort_sweep_ARGS := +abort_sweep
rate_rec_abort_sweep_C := dv/model/abj_model_ldpc.c dv/rate_rec/rate_rec_dpi.c
