# Every test writes its case set under TEST_DIR in its preparation, and both simulators read it.
# The stall tests run a set again with grants and beat acceptance held off for long runs.
ENC_CORE_CASES = mkdir -p $(TEST_DIR)/enc_core && flock $(TEST_DIR)/enc_core.lock \
  $(PYTHON) dv/ldpc_enc_core/enc_core_cases.py --out $(TEST_DIR)/enc_core

define enc_core_test
TESTS += enc_core_$(1)
enc_core_$(1)_FILES := dv/ldpc_enc_core/tb.f
enc_core_$(1)_TOP := abj_enc_core_tb
enc_core_$(1)_SEEDS := 1
enc_core_$(1)_ARGS = +test=$(1) +cases=$$(TEST_DIR)/enc_core/$(2) $(3)
enc_core_$(1)_C :=
enc_core_$(1)_PREP = $$(ENC_CORE_CASES) $(2)
endef

$(foreach set,bg1 bg1_big bg2 bg2_big ncb concat kill rate random1,$(eval $(call enc_core_test,$(set),$(set))))
$(eval $(call enc_core_test,stall_bg1,bg1,+stall))
$(eval $(call enc_core_test,stall_random1,random1,+stall))
