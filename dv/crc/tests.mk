TESTS += crc_all
crc_all_FILES := dv/crc/tb.f
crc_all_TOP := abj_crc_tb
crc_all_SEEDS := 1 2
crc_all_ARGS :=
crc_all_C :=
