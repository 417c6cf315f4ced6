TESTS += top_reg_reset
top_reg_reset_FILES := dv/top/top_tb.f
top_reg_reset_TOP := abj_top_tb
top_reg_reset_SEEDS := 1 2
top_reg_reset_ARGS := +test=reg_reset
top_reg_reset_C := dv/model/abj_model_fe.c

TESTS += top_ring_basic
top_ring_basic_FILES := dv/top/top_tb.f
top_ring_basic_TOP := abj_top_tb
top_ring_basic_SEEDS := 1 2
top_ring_basic_ARGS := +test=ring_basic
top_ring_basic_C := dv/model/abj_model_fe.c

TESTS += top_ring_wrap_full
top_ring_wrap_full_FILES := dv/top/top_tb.f
top_ring_wrap_full_TOP := abj_top_tb
top_ring_wrap_full_SEEDS := 1 2
top_ring_wrap_full_ARGS := +test=ring_wrap_full
top_ring_wrap_full_C := dv/model/abj_model_fe.c

TESTS += top_arbitration
top_arbitration_FILES := dv/top/top_tb.f
top_arbitration_TOP := abj_top_tb
top_arbitration_SEEDS := 1 2
top_arbitration_ARGS := +test=arbitration
top_arbitration_C := dv/model/abj_model_fe.c

TESTS += top_irq
top_irq_FILES := dv/top/top_tb.f
top_irq_TOP := abj_top_tb
top_irq_SEEDS := 1 2
top_irq_ARGS := +test=irq
top_irq_C := dv/model/abj_model_fe.c

TESTS += top_errors
top_errors_FILES := dv/top/top_tb.f
top_errors_TOP := abj_top_tb
top_errors_SEEDS := 1 2
top_errors_ARGS := +test=errors
top_errors_C := dv/model/abj_model_fe.c

TESTS += top_abort_timeout
top_abort_timeout_FILES := dv/top/top_tb.f
top_abort_timeout_TOP := abj_top_tb
top_abort_timeout_SEEDS := 1 2
top_abort_timeout_ARGS := +test=abort_timeout
top_abort_timeout_C := dv/model/abj_model_fe.c

TESTS += top_quiesce_reset
top_quiesce_reset_FILES := dv/top/top_tb.f
top_quiesce_reset_TOP := abj_top_tb
top_quiesce_reset_SEEDS := 1 2
top_quiesce_reset_ARGS := +test=quiesce_reset
top_quiesce_reset_C := dv/model/abj_model_fe.c

TESTS += top_two_instances
top_two_instances_FILES := dv/top/top_tb.f
top_two_instances_TOP := abj_top_tb
top_two_instances_SEEDS := 1 2
top_two_instances_ARGS := +test=two_instances
top_two_instances_C := dv/model/abj_model_fe.c

TESTS += top_random
top_random_FILES := dv/top/top_tb.f
top_random_TOP := abj_top_tb
top_random_SEEDS := 1 2 3
top_random_ARGS := +test=random
top_random_C := dv/model/abj_model_fe.c
