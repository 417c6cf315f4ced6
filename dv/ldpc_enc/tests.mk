# The case generator imports the reference models, which compile themselves on first use, so
# the preparations take turns. Each seed has its own jobs.
LDPC_ENC_C := dv/model/abj_model_enc.c dv/model/abj_model_ldpc.c

# One test per case set of the generator: name, then seeds.
define ldpc_enc_test
TESTS += ldpc_enc_$(1)
ldpc_enc_$(1)_FILES := dv/ldpc_enc/tb.f
ldpc_enc_$(1)_TOP := abj_ldpc_enc_tb
ldpc_enc_$(1)_SEEDS := $(2)
ldpc_enc_$(1)_ARGS = +test=$(1) +cases=$$(TEST_DIR)/ldpc_enc/$(1)/$$(TB_SEED)
ldpc_enc_$(1)_C := $$(LDPC_ENC_C)
ldpc_enc_$(1)_PREP = mkdir -p $$(TEST_DIR) && flock $$(TEST_DIR)/ldpc_enc.lock $$(PYTHON) dv/ldpc_enc/enc_cases.py --out $$(TEST_DIR)/ldpc_enc $(1) --seeds $$(ldpc_enc_$(1)_SEEDS)
endef

$(eval $(call ldpc_enc_test,basic,1))
$(eval $(call ldpc_enc_test,sizes,1 2))
$(eval $(call ldpc_enc_test,rate_match,1 2))
$(eval $(call ldpc_enc_test,crc,1))
$(eval $(call ldpc_enc_test,multi,1 2))
$(eval $(call ldpc_enc_test,kill,1 2))
$(eval $(call ldpc_enc_test,kill_sweep,1 2 3 4 5 6))
$(eval $(call ldpc_enc_test,axi_error,1))
$(eval $(call ldpc_enc_test,backpressure,1))
$(eval $(call ldpc_enc_test,perf,1))
$(eval $(call ldpc_enc_test,behind,1 2 3))
$(eval $(call ldpc_enc_test,axi_error_data,1 2))
