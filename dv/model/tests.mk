TESTS += model_ldpc_dpi_bg2
model_ldpc_dpi_bg2_FILES := dv/model/model_tb.f
model_ldpc_dpi_bg2_TOP := abj_model_ldpc_tb
model_ldpc_dpi_bg2_SEEDS := 1
model_ldpc_dpi_bg2_ARGS := +case=cb_bg2_z120_ncb
model_ldpc_dpi_bg2_C := dv/model/abj_model_ldpc.c

TESTS += model_ldpc_dpi_bg1
model_ldpc_dpi_bg1_FILES := dv/model/model_tb.f
model_ldpc_dpi_bg1_TOP := abj_model_ldpc_tb
model_ldpc_dpi_bg1_SEEDS := 1
model_ldpc_dpi_bg1_ARGS := +case=cb_bg1_z36
model_ldpc_dpi_bg1_C := dv/model/abj_model_ldpc.c
