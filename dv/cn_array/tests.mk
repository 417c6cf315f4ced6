TESTS += cn_array_random
cn_array_random_FILES := dv/cn_array/tb.f
cn_array_random_TOP := abj_cn_array_tb
cn_array_random_SEEDS := 1 2
cn_array_random_ARGS :=
cn_array_random_C :=
