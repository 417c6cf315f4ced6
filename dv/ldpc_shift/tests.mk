TESTS += ldpc_shift_all
ldpc_shift_all_FILES := dv/ldpc_shift/tb.f
ldpc_shift_all_TOP := abj_ldpc_shift_tb
ldpc_shift_all_SEEDS := 1
ldpc_shift_all_ARGS :=
ldpc_shift_all_C :=
