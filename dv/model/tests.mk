# Each test writes its case files once, before its runs, into its own folder under TEST_DIR.
model_ldpc_vectors = $(TEST_DIR)/model/$(1)
model_ldpc_prep    = $(PYTHON) dv/scripts/ldpc_vectors.py --out $(call model_ldpc_vectors,$(1)) $(2)

TESTS += model_ldpc_dpi_bg2
model_ldpc_dpi_bg2_FILES := dv/model/model_tb.f
model_ldpc_dpi_bg2_TOP := abj_model_ldpc_tb
model_ldpc_dpi_bg2_SEEDS := 1
model_ldpc_dpi_bg2_ARGS = +case=cb_bg2_z120_ncb +vectors=$(call model_ldpc_vectors,model_ldpc_dpi_bg2)
model_ldpc_dpi_bg2_PREP = $(call model_ldpc_prep,model_ldpc_dpi_bg2,cb_bg2_z120_ncb)
model_ldpc_dpi_bg2_C := dv/model/abj_model_ldpc.c

TESTS += model_ldpc_dpi_bg1
model_ldpc_dpi_bg1_FILES := dv/model/model_tb.f
model_ldpc_dpi_bg1_TOP := abj_model_ldpc_tb
model_ldpc_dpi_bg1_SEEDS := 1
model_ldpc_dpi_bg1_ARGS = +case=cb_bg1_z36 +vectors=$(call model_ldpc_vectors,model_ldpc_dpi_bg1)
model_ldpc_dpi_bg1_PREP = $(call model_ldpc_prep,model_ldpc_dpi_bg1,cb_bg1_z36)
model_ldpc_dpi_bg1_C := dv/model/abj_model_ldpc.c
