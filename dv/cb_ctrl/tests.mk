TESTS += cb_ctrl_one_cb
cb_ctrl_one_cb_FILES := dv/cb_ctrl/tb.f
cb_ctrl_one_cb_TOP := abj_cb_ctrl_tb
cb_ctrl_one_cb_SEEDS := 1
cb_ctrl_one_cb_ARGS := +test=one_cb +name=one_cb
cb_ctrl_one_cb_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_one_cb_noisy
cb_ctrl_one_cb_noisy_FILES := dv/cb_ctrl/tb.f
cb_ctrl_one_cb_noisy_TOP := abj_cb_ctrl_tb
cb_ctrl_one_cb_noisy_SEEDS := 1
cb_ctrl_one_cb_noisy_ARGS := +test=one_cb_noisy +name=one_cb_noisy
cb_ctrl_one_cb_noisy_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_two_cb
cb_ctrl_two_cb_FILES := dv/cb_ctrl/tb.f
cb_ctrl_two_cb_TOP := abj_cb_ctrl_tb
cb_ctrl_two_cb_SEEDS := 1
cb_ctrl_two_cb_ARGS := +test=two_cb +name=two_cb
cb_ctrl_two_cb_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_two_cb_noisy
cb_ctrl_two_cb_noisy_FILES := dv/cb_ctrl/tb.f
cb_ctrl_two_cb_noisy_TOP := abj_cb_ctrl_tb
cb_ctrl_two_cb_noisy_SEEDS := 1
cb_ctrl_two_cb_noisy_ARGS := +test=two_cb_noisy +name=two_cb_noisy
cb_ctrl_two_cb_noisy_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_bg2_one_cb
cb_ctrl_bg2_one_cb_FILES := dv/cb_ctrl/tb.f
cb_ctrl_bg2_one_cb_TOP := abj_cb_ctrl_tb
cb_ctrl_bg2_one_cb_SEEDS := 1
cb_ctrl_bg2_one_cb_ARGS := +test=bg2_one_cb +name=bg2_one_cb
cb_ctrl_bg2_one_cb_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_bg2_two_cb
cb_ctrl_bg2_two_cb_FILES := dv/cb_ctrl/tb.f
cb_ctrl_bg2_two_cb_TOP := abj_cb_ctrl_tb
cb_ctrl_bg2_two_cb_SEEDS := 1
cb_ctrl_bg2_two_cb_ARGS := +test=bg2_two_cb +name=bg2_two_cb
cb_ctrl_bg2_two_cb_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_crc_stop
cb_ctrl_crc_stop_FILES := dv/cb_ctrl/tb.f
cb_ctrl_crc_stop_TOP := abj_cb_ctrl_tb
cb_ctrl_crc_stop_SEEDS := 1
cb_ctrl_crc_stop_ARGS := +test=crc_stop +name=crc_stop
cb_ctrl_crc_stop_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_skip_cb
cb_ctrl_skip_cb_FILES := dv/cb_ctrl/tb.f
cb_ctrl_skip_cb_TOP := abj_cb_ctrl_tb
cb_ctrl_skip_cb_SEEDS := 1
cb_ctrl_skip_cb_ARGS := +test=skip_cb +name=skip_cb
cb_ctrl_skip_cb_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_jobs
cb_ctrl_jobs_FILES := dv/cb_ctrl/tb.f
cb_ctrl_jobs_TOP := abj_cb_ctrl_tb
cb_ctrl_jobs_SEEDS := 1
cb_ctrl_jobs_ARGS := +test=bg2_two_cb +jobs=3 +name=jobs
cb_ctrl_jobs_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_stall
cb_ctrl_stall_FILES := dv/cb_ctrl/tb.f
cb_ctrl_stall_TOP := abj_cb_ctrl_tb
cb_ctrl_stall_SEEDS := 1
cb_ctrl_stall_ARGS := +test=two_cb +stall=30 +latency=100 +jobs=2 +name=stall
cb_ctrl_stall_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_kill
cb_ctrl_kill_FILES := dv/cb_ctrl/tb.f
cb_ctrl_kill_TOP := abj_cb_ctrl_tb
cb_ctrl_kill_SEEDS := 1
cb_ctrl_kill_ARGS := +test=bg2_two_cb +jobs=2 +kill=3000 +name=kill
cb_ctrl_kill_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_llr_error
cb_ctrl_llr_error_FILES := dv/cb_ctrl/tb.f
cb_ctrl_llr_error_TOP := abj_cb_ctrl_tb
cb_ctrl_llr_error_SEEDS := 1
cb_ctrl_llr_error_ARGS := +test=bg2_two_cb +jobs=2 +llr_error +name=llr_error
cb_ctrl_llr_error_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_out_error
cb_ctrl_out_error_FILES := dv/cb_ctrl/tb.f
cb_ctrl_out_error_TOP := abj_cb_ctrl_tb
cb_ctrl_out_error_SEEDS := 1
cb_ctrl_out_error_ARGS := +test=bg2_two_cb +jobs=2 +out_error +name=out_error
cb_ctrl_out_error_C := dv/model/abj_model_ldpc.c
