TURBO_CORE_C := dv/model/abj_model_fe.c dv/model/abj_model_ldpc.c dv/model/abj_model_enc.c dv/model/abj_model_turbo.c \
                dv/model/abj_model_turbo_dpi.c

TESTS += turbo_core_sizes
turbo_core_sizes_FILES := dv/turbo_core/tb.f
turbo_core_sizes_TOP := abj_turbo_core_tb
turbo_core_sizes_SEEDS := 1
turbo_core_sizes_ARGS := +test=sizes
turbo_core_sizes_C := $(TURBO_CORE_C)

TESTS += turbo_core_large
turbo_core_large_FILES := dv/turbo_core/tb.f
turbo_core_large_TOP := abj_turbo_core_tb
turbo_core_large_SEEDS := 1
turbo_core_large_ARGS := +test=large
turbo_core_large_C := $(TURBO_CORE_C)

TESTS += turbo_core_random
turbo_core_random_FILES := dv/turbo_core/tb.f
turbo_core_random_TOP := abj_turbo_core_tb
turbo_core_random_SEEDS := 1 2
turbo_core_random_ARGS := +test=random
turbo_core_random_C := $(TURBO_CORE_C)

TESTS += turbo_core_crc_stop
turbo_core_crc_stop_FILES := dv/turbo_core/tb.f
turbo_core_crc_stop_TOP := abj_turbo_core_tb
turbo_core_crc_stop_SEEDS := 1
turbo_core_crc_stop_ARGS := +test=crc_stop
turbo_core_crc_stop_C := $(TURBO_CORE_C)

TESTS += turbo_core_maxit
turbo_core_maxit_FILES := dv/turbo_core/tb.f
turbo_core_maxit_TOP := abj_turbo_core_tb
turbo_core_maxit_SEEDS := 1
turbo_core_maxit_ARGS := +test=maxit
turbo_core_maxit_C := $(TURBO_CORE_C)

TESTS += turbo_core_kill
turbo_core_kill_FILES := dv/turbo_core/tb.f
turbo_core_kill_TOP := abj_turbo_core_tb
turbo_core_kill_SEEDS := 1
turbo_core_kill_ARGS := +test=kill
turbo_core_kill_C := $(TURBO_CORE_C)

TESTS += turbo_core_axi_error
turbo_core_axi_error_FILES := dv/turbo_core/tb.f
turbo_core_axi_error_TOP := abj_turbo_core_tb
turbo_core_axi_error_SEEDS := 1
turbo_core_axi_error_ARGS := +test=axi_error
turbo_core_axi_error_C := $(TURBO_CORE_C)

TESTS += dispatch_random
dispatch_random_FILES := dv/turbo_core/dispatch.f
dispatch_random_TOP := abj_dispatch_tb
dispatch_random_SEEDS := 1 2 3
