TESTS += harq_sizes
harq_sizes_FILES := dv/harq/tb.f
harq_sizes_TOP := abj_harq_tb
harq_sizes_SEEDS := 1 2
harq_sizes_ARGS := +test=sizes

TESTS += harq_chain
harq_chain_FILES := dv/harq/tb.f
harq_chain_TOP := abj_harq_tb
harq_chain_SEEDS := 1 2
harq_chain_ARGS := +test=chain

TESTS += harq_random
harq_random_FILES := dv/harq/tb.f
harq_random_TOP := abj_harq_tb
harq_random_SEEDS := 1 2 3
harq_random_ARGS := +test=random

TESTS += harq_errors
harq_errors_FILES := dv/harq/tb.f
harq_errors_TOP := abj_harq_tb
harq_errors_SEEDS := 1 2
harq_errors_ARGS := +test=errors

TESTS += harq_kill
harq_kill_FILES := dv/harq/tb.f
harq_kill_TOP := abj_harq_tb
harq_kill_SEEDS := 1 2
harq_kill_ARGS := +test=kill

TESTS += harq_reset
harq_reset_FILES := dv/harq/tb.f
harq_reset_TOP := abj_harq_tb
harq_reset_SEEDS := 1 2
harq_reset_ARGS := +test=reset

TESTS += harq_rate
harq_rate_FILES := dv/harq/tb.f
harq_rate_TOP := abj_harq_tb
harq_rate_SEEDS := 1
harq_rate_ARGS := +test=rate

TESTS += harq_rate_small
harq_rate_small_FILES := dv/harq/tb.f
harq_rate_small_TOP := abj_harq_tb
harq_rate_small_SEEDS := 1
harq_rate_small_ARGS := +test=rate_small

TESTS += harq_rate_bg2
harq_rate_bg2_FILES := dv/harq/tb.f
harq_rate_bg2_TOP := abj_harq_tb
harq_rate_bg2_SEEDS := 1
harq_rate_bg2_ARGS := +test=rate_bg2
