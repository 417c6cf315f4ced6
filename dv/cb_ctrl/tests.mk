# VECTORS
# Each test writes its job vectors once, before its runs, into a folder of its own, which every run
# of the test reads. Job names are not unique across the cases and sweeps of the vector script
# (bg2_z384_k776_rv0_qm2_h2 of sweep_filler_fault is not that of sweep_filler_bg2_large), so no
# two tests may share a folder.
CB_CTRL_VECTORS = $(TEST_DIR)/cbctl

# Test name, case names or --sweep NAME for the vector script, testbench arguments
define cb_ctrl_test
TESTS += cb_ctrl_$(1)
cb_ctrl_$(1)_FILES := dv/cb_ctrl/tb.f
cb_ctrl_$(1)_TOP := abj_cb_ctrl_tb
cb_ctrl_$(1)_SEEDS := 1
cb_ctrl_$(1)_ARGS = $(3) +vectors=$$(CB_CTRL_VECTORS)/cb_ctrl_$(1)
cb_ctrl_$(1)_C := dv/model/abj_model_ldpc.c
cb_ctrl_$(1)_PREP = $$(PYTHON) dv/cb_ctrl/cb_ctrl_cases.py --out $$(CB_CTRL_VECTORS)/cb_ctrl_$(1) $(2)
endef

# TESTS
$(eval $(call cb_ctrl_test,one_cb,one_cb,+test=one_cb +name=one_cb))
$(eval $(call cb_ctrl_test,one_cb_noisy,one_cb_noisy,+test=one_cb_noisy +name=one_cb_noisy))
$(eval $(call cb_ctrl_test,two_cb,two_cb,+test=two_cb +name=two_cb))
$(eval $(call cb_ctrl_test,two_cb_noisy,two_cb_noisy,+test=two_cb_noisy +name=two_cb_noisy))
$(eval $(call cb_ctrl_test,bg2_one_cb,bg2_one_cb,+test=bg2_one_cb +name=bg2_one_cb))
$(eval $(call cb_ctrl_test,bg2_two_cb,bg2_two_cb,+test=bg2_two_cb +name=bg2_two_cb))
$(eval $(call cb_ctrl_test,crc_stop,crc_stop,+test=crc_stop +name=crc_stop))
$(eval $(call cb_ctrl_test,skip_cb,skip_cb,+test=skip_cb +name=skip_cb))
$(eval $(call cb_ctrl_test,jobs,bg2_two_cb,+test=bg2_two_cb +jobs=3 +name=jobs))
$(eval $(call cb_ctrl_test,stall,two_cb,+test=two_cb +stall=30 +latency=100 +jobs=2 +name=stall))
$(eval $(call cb_ctrl_test,kill,bg2_two_cb,+test=bg2_two_cb +jobs=2 +kill=3000 +name=kill))
$(eval $(call cb_ctrl_test,llr_error,bg2_two_cb,+test=bg2_two_cb +jobs=2 +llr_error +name=llr_error))
$(eval $(call cb_ctrl_test,out_error,bg2_two_cb,+test=bg2_two_cb +jobs=2 +out_error +name=out_error))
$(eval $(call cb_ctrl_test,filler_qm4,filler_qm4,+test=filler_qm4 +name=filler_qm4))
$(eval $(call cb_ctrl_test,filler_qm6,filler_qm6,+test=filler_qm6 +name=filler_qm6))
$(eval $(call cb_ctrl_test,filler_qm8,filler_qm8,+test=filler_qm8 +name=filler_qm8))
$(eval $(call cb_ctrl_test,repeat_qm6,repeat_qm6,+test=repeat_qm6 +name=repeat_qm6))
$(eval $(call cb_ctrl_test,repeat_qm8,repeat_qm8,+test=repeat_qm8 +name=repeat_qm8))
$(eval $(call cb_ctrl_test,repeat_small_z,repeat_small_z,+test=repeat_small_z +name=repeat_small_z))
$(eval $(call cb_ctrl_test,qm1_filler,qm1_filler,+test=qm1_filler +name=qm1_filler))

# Two jobs of two-iteration blocks with 100 cycles of read latency. After the first block the
# decoder must never wait for the landing of the next one where E = Ncb. At Z = 384 the first block
# waits for its LLRs behind the edge list, which shows that the count runs.
$(eval $(call cb_ctrl_test,loader_bg1,loader_bg1,+test=loader_bg1 +name=loader_bg1 +jobs=2 +latency=100 +loader_wait_max=0 +warmup_min=100))
$(eval $(call cb_ctrl_test,loader_bg2,loader_bg2,+test=loader_bg2 +name=loader_bg2 +jobs=2 +latency=100 +loader_wait_max=0 +warmup_min=100))
$(eval $(call cb_ctrl_test,loader_small_z,loader_small_z,+test=loader_small_z +name=loader_small_z +jobs=2 +latency=100 +loader_wait_max=0))
$(eval $(call cb_ctrl_test,loader_z16_qm4,loader_z16_qm4,+test=loader_z16_qm4 +name=loader_z16_qm4 +jobs=2 +latency=100 +loader_wait_max=0))
$(eval $(call cb_ctrl_test,loader_z64_bg2,loader_z64_bg2,+test=loader_z64_bg2 +name=loader_z64_bg2 +jobs=2 +latency=100 +loader_wait_max=0))
$(eval $(call cb_ctrl_test,loader_z104_qm2,loader_z104_qm2,+test=loader_z104_qm2 +name=loader_z104_qm2 +jobs=2 +latency=100 +loader_wait_max=0))
$(eval $(call cb_ctrl_test,loader_z16_bg2,loader_z16_bg2,+test=loader_z16_bg2 +name=loader_z16_bg2 +jobs=2 +latency=100 +loader_wait_max=0))
$(eval $(call cb_ctrl_test,loader_z64_bg1,loader_z64_bg1,+test=loader_z64_bg1 +name=loader_z64_bg1 +jobs=2 +latency=100 +loader_wait_max=0))
$(eval $(call cb_ctrl_test,loader_z128_bg1,loader_z128_bg1,+test=loader_z128_bg1 +name=loader_z128_bg1 +jobs=2 +latency=100 +loader_wait_max=0))
$(eval $(call cb_ctrl_test,loader_z128_bg2,loader_z128_bg2,+test=loader_z128_bg2 +name=loader_z128_bg2 +jobs=2 +latency=100 +loader_wait_max=0))
$(eval $(call cb_ctrl_test,loader_z192_bg1,loader_z192_bg1,+test=loader_z192_bg1 +name=loader_z192_bg1 +jobs=2 +latency=100 +loader_wait_max=0))
$(eval $(call cb_ctrl_test,loader_z240_bg2,loader_z240_bg2,+test=loader_z240_bg2 +name=loader_z240_bg2 +jobs=2 +latency=100 +loader_wait_max=0))

# The same at BG2, Z = 96 to 128 and 192 to 384, Qm = 2 and 8
LOADER_BG2_ROWS := $(foreach z,96 104 112 120 128 192 208 224 240 256 288 320 352 384,$(foreach q,2 8,loader_bg2_z$(z)_qm$(q)))
$(foreach row,$(LOADER_BG2_ROWS),$(eval $(call cb_ctrl_test,$(row),$(row),+test=$(row) +name=$(row) +jobs=2 +latency=100 +loader_wait_max=0)))
$(eval $(call cb_ctrl_test,loader_repeat,loader_repeat,+test=loader_repeat +name=loader_repeat +jobs=2 +latency=100 +loader_wait_max=0 +warmup_min=100))

# E = Ncb - F is outside the specified case, so the wait is only reported.
$(eval $(call cb_ctrl_test,loader_filler,loader_filler,+test=loader_filler +name=loader_filler +jobs=2 +latency=100))

# Back-to-back four-chunk blocks at BG1 with every column landed, and Z = 352 jobs between
# Z = 384 jobs, each with the loader ahead of the decoder.
$(eval $(call cb_ctrl_test,loader_four_bg1,loader_four_bg1,+test=loader_four_bg1 +name=loader_four_bg1 +jobs=2 +latency=100 +loader_wait_max=0 +warmup_min=100))
$(eval $(call cb_ctrl_test,loader_four_z320,loader_four_z320,+test=loader_four_z320 +name=loader_four_z320 +jobs=2 +latency=100 +loader_wait_max=0 +warmup_min=100))
$(eval $(call cb_ctrl_test,loader_mix,loader_bg1 loader_mix_four,+test=loader_bg1 +mix=loader_mix_four +name=loader_mix +jobs=4 +latency=100 +loader_wait_max=0 +warmup_min=100))

# Four chunks per circulant, and four-chunk jobs between Z = 384 jobs.
$(eval $(call cb_ctrl_test,four_bg1,four_bg1,+test=four_bg1 +name=four_bg1 +jobs=2))
$(eval $(call cb_ctrl_test,four_bg2,four_bg2,+test=four_bg2 +name=four_bg2 +jobs=2 +latency=100))
$(eval $(call cb_ctrl_test,four_partial,four_partial,+test=four_partial +name=four_partial))
$(eval $(call cb_ctrl_test,mix_bg1,mix_bg1 mix_bg1_four,+test=mix_bg1 +mix=mix_bg1_four +name=mix_bg1 +jobs=4))
$(eval $(call cb_ctrl_test,mix_bg2,mix_bg2 mix_bg2_four,+test=mix_bg2 +mix=mix_bg2_four +name=mix_bg2 +jobs=4 +stall=20 +latency=60))

# E = 0 blocks shorter than a byte, in runs, first and last, across and on the beat boundaries.
# The cross case runs two jobs, so that the second starts behind a job that ends in an E = 0 block.
$(eval $(call cb_ctrl_test,skip_bits,skip_bits,+test=skip_bits +name=skip_bits))
$(eval $(call cb_ctrl_test,skip_cross,skip_cross,+test=skip_cross +name=skip_cross +jobs=2))
$(eval $(call cb_ctrl_test,skip_beat,skip_beat,+test=skip_beat +name=skip_beat +stall=20 +latency=60))

# SLVERR with random data on every beat of the code-table reads of the first job.
$(eval $(call cb_ctrl_test,table_error,bg2_two_cb,+test=bg2_two_cb +jobs=2 +table_error +name=table_error))

# Loader sweeps over every lifting size with three-block jobs, two iterations, E = Ncb and
# 100 cycles of latency on reads and write responses. At each size a first transmission runs,
# then a combining job on the buffer it wrote, and each must keep LOADER_WAIT at 0 after its
# first block. The first block of every job waits for its landing, which shows that the count
# runs. sweep_bg2_off runs the middle and large BG2 sizes with HARQ off at Qm = 2 and 8, for the
# loader times of the HARQ budget.
LOADER_SWEEPS := sweep_bg1_qm2 sweep_bg1_qm8 sweep_bg2_qm2 sweep_bg2_qm8 sweep_bg2_off

# The same with the most filler that keeps E = Ncb within two laps, at every lifting size, HARQ 2
# and Qm 2 and 8, RV 0 and 2 taken in turn. sweep_filler_ncb takes limited Ncb with RV 1 and 3,
# and sweep_filler_fault BG2 blocks at Z = 256 and 384 with several K' and every Qm, with HARQ 0,
# 1 and 2.
LOADER_SWEEPS += sweep_filler_bg1_small sweep_filler_bg1_middle sweep_filler_bg1_large \
                 sweep_filler_bg2_small sweep_filler_bg2_large sweep_filler_ncb sweep_filler_fault
$(foreach sweep,$(LOADER_SWEEPS),$(eval $(call cb_ctrl_test,$(sweep),--sweep $(sweep),+sweep=$(sweep) \
  +latency=100 +write_latency=100 +loader_wait_max=0 +warmup_min=1)))
