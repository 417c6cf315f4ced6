TESTS += dma_basic
dma_basic_FILES := dv/dma/dma_tb.f
dma_basic_TOP := abj_dma_tb
dma_basic_SEEDS := 1 2 3
dma_basic_ARGS := +test=basic

TESTS += dma_multi
dma_multi_FILES := dv/dma/dma_tb.f
dma_multi_TOP := abj_dma_tb
dma_multi_SEEDS := 1 2 3
dma_multi_ARGS := +test=multi

TESTS += dma_errors
dma_errors_FILES := dv/dma/dma_tb.f
dma_errors_TOP := abj_dma_tb
dma_errors_SEEDS := 1 2 3
dma_errors_ARGS := +test=errors

TESTS += dma_first_error
dma_first_error_FILES := dv/dma/dma_tb.f
dma_first_error_TOP := abj_dma_tb
dma_first_error_SEEDS := 1 2 3
dma_first_error_ARGS := +test=first

TESTS += dma_quiesce
dma_quiesce_FILES := dv/dma/dma_tb.f
dma_quiesce_TOP := abj_dma_tb
dma_quiesce_SEEDS := 1 2 3
dma_quiesce_ARGS := +test=quiesce

TESTS += dma_kill
dma_kill_FILES := dv/dma/dma_tb.f
dma_kill_TOP := abj_dma_tb
dma_kill_SEEDS := 1 2 3
dma_kill_ARGS := +test=kill

TESTS += dma_reset
dma_reset_FILES := dv/dma/dma_tb.f
dma_reset_TOP := abj_dma_tb
dma_reset_SEEDS := 1 2 3
dma_reset_ARGS := +test=reset

TESTS += dma_perf
dma_perf_FILES := dv/dma/dma_tb.f
dma_perf_TOP := abj_dma_tb
dma_perf_SEEDS := 1
dma_perf_ARGS := +test=perf

TESTS += dma_slots
dma_slots_FILES := dv/dma/dma_slots_tb.f
dma_slots_TOP := abj_dma_slots_tb
dma_slots_SEEDS := 1 2 3
dma_slots_ARGS := +test=errors

TESTS += dma_slots_kill
dma_slots_kill_FILES := dv/dma/dma_slots_tb.f
dma_slots_kill_TOP := abj_dma_slots_tb
dma_slots_kill_SEEDS := 1 2 3
dma_slots_kill_ARGS := +test=kill
