# The size lists come from the LTE table in dv/scripts/lte_qpp.py, one list per test.
TURBO_IL_SIZES = mkdir -p $(TEST_DIR)/turbo_il && $(PYTHON) dv/turbo_il/turbo_il_sizes.py --out $(TEST_DIR)/turbo_il/$(1).txt

TESTS += turbo_il_small
turbo_il_small_FILES := dv/turbo_il/tb.f
turbo_il_small_TOP := abj_turbo_il_tb
turbo_il_small_SEEDS := 1
turbo_il_small_ARGS = +sizes=$(TEST_DIR)/turbo_il/turbo_il_small.txt
turbo_il_small_C :=
turbo_il_small_PREP = $(call TURBO_IL_SIZES,turbo_il_small) --kmax 1024

TESTS += turbo_il_mid
turbo_il_mid_FILES := dv/turbo_il/tb.f
turbo_il_mid_TOP := abj_turbo_il_tb
turbo_il_mid_SEEDS := 1
turbo_il_mid_ARGS = +sizes=$(TEST_DIR)/turbo_il/turbo_il_mid.txt
turbo_il_mid_C :=
turbo_il_mid_PREP = $(call TURBO_IL_SIZES,turbo_il_mid) --kmin 1025 --kmax 4096

TESTS += turbo_il_large
turbo_il_large_FILES := dv/turbo_il/tb.f
turbo_il_large_TOP := abj_turbo_il_tb
turbo_il_large_SEEDS := 1
turbo_il_large_ARGS = +sizes=$(TEST_DIR)/turbo_il/turbo_il_large.txt
turbo_il_large_C :=
turbo_il_large_PREP = $(call TURBO_IL_SIZES,turbo_il_large) --kmin 4097

# Simulation twin of formal/abj_turbo_net.sby
TESTS += formal_sva_turbo_net
formal_sva_turbo_net_FILES := dv/formal_sva/abj_turbo_net_sva.f
formal_sva_turbo_net_TOP := abj_turbo_net_sva_tb
formal_sva_turbo_net_SEEDS := 1 2
formal_sva_turbo_net_ARGS :=
formal_sva_turbo_net_C :=
