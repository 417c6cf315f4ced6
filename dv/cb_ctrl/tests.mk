TESTS += cb_ctrl_one_cb
cb_ctrl_one_cb_FILES := dv/cb_ctrl/tb.f
cb_ctrl_one_cb_TOP := abj_cb_ctrl_tb
cb_ctrl_one_cb_SEEDS := 1
cb_ctrl_one_cb_ARGS := +test=one_cb +name=one_cb
cb_ctrl_one_cb_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_one_cb_noisy
cb_ctrl_one_cb_noisy_FILES := dv/cb_ctrl/tb.f
cb_ctrl_one_cb_noisy_TOP := abj_cb_ctrl_tb
cb_ctrl_one_cb_noisy_SEEDS := 1
cb_ctrl_one_cb_noisy_ARGS := +test=one_cb_noisy +name=one_cb_noisy
cb_ctrl_one_cb_noisy_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_two_cb
cb_ctrl_two_cb_FILES := dv/cb_ctrl/tb.f
cb_ctrl_two_cb_TOP := abj_cb_ctrl_tb
cb_ctrl_two_cb_SEEDS := 1
cb_ctrl_two_cb_ARGS := +test=two_cb +name=two_cb
cb_ctrl_two_cb_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_two_cb_noisy
cb_ctrl_two_cb_noisy_FILES := dv/cb_ctrl/tb.f
cb_ctrl_two_cb_noisy_TOP := abj_cb_ctrl_tb
cb_ctrl_two_cb_noisy_SEEDS := 1
cb_ctrl_two_cb_noisy_ARGS := +test=two_cb_noisy +name=two_cb_noisy
cb_ctrl_two_cb_noisy_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_bg2_one_cb
cb_ctrl_bg2_one_cb_FILES := dv/cb_ctrl/tb.f
cb_ctrl_bg2_one_cb_TOP := abj_cb_ctrl_tb
cb_ctrl_bg2_one_cb_SEEDS := 1
cb_ctrl_bg2_one_cb_ARGS := +test=bg2_one_cb +name=bg2_one_cb
cb_ctrl_bg2_one_cb_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_bg2_two_cb
cb_ctrl_bg2_two_cb_FILES := dv/cb_ctrl/tb.f
cb_ctrl_bg2_two_cb_TOP := abj_cb_ctrl_tb
cb_ctrl_bg2_two_cb_SEEDS := 1
cb_ctrl_bg2_two_cb_ARGS := +test=bg2_two_cb +name=bg2_two_cb
cb_ctrl_bg2_two_cb_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_crc_stop
cb_ctrl_crc_stop_FILES := dv/cb_ctrl/tb.f
cb_ctrl_crc_stop_TOP := abj_cb_ctrl_tb
cb_ctrl_crc_stop_SEEDS := 1
cb_ctrl_crc_stop_ARGS := +test=crc_stop +name=crc_stop
cb_ctrl_crc_stop_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_skip_cb
cb_ctrl_skip_cb_FILES := dv/cb_ctrl/tb.f
cb_ctrl_skip_cb_TOP := abj_cb_ctrl_tb
cb_ctrl_skip_cb_SEEDS := 1
cb_ctrl_skip_cb_ARGS := +test=skip_cb +name=skip_cb
cb_ctrl_skip_cb_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_jobs
cb_ctrl_jobs_FILES := dv/cb_ctrl/tb.f
cb_ctrl_jobs_TOP := abj_cb_ctrl_tb
cb_ctrl_jobs_SEEDS := 1
cb_ctrl_jobs_ARGS := +test=bg2_two_cb +jobs=3 +name=jobs
cb_ctrl_jobs_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_stall
cb_ctrl_stall_FILES := dv/cb_ctrl/tb.f
cb_ctrl_stall_TOP := abj_cb_ctrl_tb
cb_ctrl_stall_SEEDS := 1
cb_ctrl_stall_ARGS := +test=two_cb +stall=30 +latency=100 +jobs=2 +name=stall
cb_ctrl_stall_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_kill
cb_ctrl_kill_FILES := dv/cb_ctrl/tb.f
cb_ctrl_kill_TOP := abj_cb_ctrl_tb
cb_ctrl_kill_SEEDS := 1
cb_ctrl_kill_ARGS := +test=bg2_two_cb +jobs=2 +kill=3000 +name=kill
cb_ctrl_kill_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_llr_error
cb_ctrl_llr_error_FILES := dv/cb_ctrl/tb.f
cb_ctrl_llr_error_TOP := abj_cb_ctrl_tb
cb_ctrl_llr_error_SEEDS := 1
cb_ctrl_llr_error_ARGS := +test=bg2_two_cb +jobs=2 +llr_error +name=llr_error
cb_ctrl_llr_error_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_out_error
cb_ctrl_out_error_FILES := dv/cb_ctrl/tb.f
cb_ctrl_out_error_TOP := abj_cb_ctrl_tb
cb_ctrl_out_error_SEEDS := 1
cb_ctrl_out_error_ARGS := +test=bg2_two_cb +jobs=2 +out_error +name=out_error
cb_ctrl_out_error_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_filler_qm4
cb_ctrl_filler_qm4_FILES := dv/cb_ctrl/tb.f
cb_ctrl_filler_qm4_TOP := abj_cb_ctrl_tb
cb_ctrl_filler_qm4_SEEDS := 1
cb_ctrl_filler_qm4_ARGS := +test=filler_qm4 +name=filler_qm4
cb_ctrl_filler_qm4_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_filler_qm6
cb_ctrl_filler_qm6_FILES := dv/cb_ctrl/tb.f
cb_ctrl_filler_qm6_TOP := abj_cb_ctrl_tb
cb_ctrl_filler_qm6_SEEDS := 1
cb_ctrl_filler_qm6_ARGS := +test=filler_qm6 +name=filler_qm6
cb_ctrl_filler_qm6_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_filler_qm8
cb_ctrl_filler_qm8_FILES := dv/cb_ctrl/tb.f
cb_ctrl_filler_qm8_TOP := abj_cb_ctrl_tb
cb_ctrl_filler_qm8_SEEDS := 1
cb_ctrl_filler_qm8_ARGS := +test=filler_qm8 +name=filler_qm8
cb_ctrl_filler_qm8_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_repeat_qm6
cb_ctrl_repeat_qm6_FILES := dv/cb_ctrl/tb.f
cb_ctrl_repeat_qm6_TOP := abj_cb_ctrl_tb
cb_ctrl_repeat_qm6_SEEDS := 1
cb_ctrl_repeat_qm6_ARGS := +test=repeat_qm6 +name=repeat_qm6
cb_ctrl_repeat_qm6_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_repeat_qm8
cb_ctrl_repeat_qm8_FILES := dv/cb_ctrl/tb.f
cb_ctrl_repeat_qm8_TOP := abj_cb_ctrl_tb
cb_ctrl_repeat_qm8_SEEDS := 1
cb_ctrl_repeat_qm8_ARGS := +test=repeat_qm8 +name=repeat_qm8
cb_ctrl_repeat_qm8_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_repeat_small_z
cb_ctrl_repeat_small_z_FILES := dv/cb_ctrl/tb.f
cb_ctrl_repeat_small_z_TOP := abj_cb_ctrl_tb
cb_ctrl_repeat_small_z_SEEDS := 1
cb_ctrl_repeat_small_z_ARGS := +test=repeat_small_z +name=repeat_small_z
cb_ctrl_repeat_small_z_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_qm1_filler
cb_ctrl_qm1_filler_FILES := dv/cb_ctrl/tb.f
cb_ctrl_qm1_filler_TOP := abj_cb_ctrl_tb
cb_ctrl_qm1_filler_SEEDS := 1
cb_ctrl_qm1_filler_ARGS := +test=qm1_filler +name=qm1_filler
cb_ctrl_qm1_filler_C := dv/model/abj_model_ldpc.c

# Two jobs of two-iteration blocks with 100 cycles of read latency. After the first block the
# decoder must never wait for the landing of the next one where E = Ncb. At Z = 384 the first block
# waits for its LLRs behind the edge list, which shows that the count runs.
TESTS += cb_ctrl_loader_bg1
cb_ctrl_loader_bg1_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_bg1_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_bg1_SEEDS := 1
cb_ctrl_loader_bg1_ARGS := +test=loader_bg1 +name=loader_bg1 +jobs=2 +latency=100 +loader_wait_max=0 +warmup_min=100
cb_ctrl_loader_bg1_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_loader_bg2
cb_ctrl_loader_bg2_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_bg2_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_bg2_SEEDS := 1
cb_ctrl_loader_bg2_ARGS := +test=loader_bg2 +name=loader_bg2 +jobs=2 +latency=100 +loader_wait_max=0 +warmup_min=100
cb_ctrl_loader_bg2_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_loader_small_z
cb_ctrl_loader_small_z_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_small_z_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_small_z_SEEDS := 1
cb_ctrl_loader_small_z_ARGS := +test=loader_small_z +name=loader_small_z +jobs=2 +latency=100 +loader_wait_max=0
cb_ctrl_loader_small_z_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_loader_z16_qm4
cb_ctrl_loader_z16_qm4_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_z16_qm4_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_z16_qm4_SEEDS := 1
cb_ctrl_loader_z16_qm4_ARGS := +test=loader_z16_qm4 +name=loader_z16_qm4 +jobs=2 +latency=100 +loader_wait_max=0
cb_ctrl_loader_z16_qm4_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_loader_z64_bg2
cb_ctrl_loader_z64_bg2_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_z64_bg2_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_z64_bg2_SEEDS := 1
cb_ctrl_loader_z64_bg2_ARGS := +test=loader_z64_bg2 +name=loader_z64_bg2 +jobs=2 +latency=100 +loader_wait_max=0
cb_ctrl_loader_z64_bg2_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_loader_z104_qm2
cb_ctrl_loader_z104_qm2_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_z104_qm2_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_z104_qm2_SEEDS := 1
cb_ctrl_loader_z104_qm2_ARGS := +test=loader_z104_qm2 +name=loader_z104_qm2 +jobs=2 +latency=100 +loader_wait_max=0
cb_ctrl_loader_z104_qm2_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_loader_z16_bg2
cb_ctrl_loader_z16_bg2_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_z16_bg2_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_z16_bg2_SEEDS := 1
cb_ctrl_loader_z16_bg2_ARGS := +test=loader_z16_bg2 +name=loader_z16_bg2 +jobs=2 +latency=100 +loader_wait_max=0
cb_ctrl_loader_z16_bg2_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_loader_z64_bg1
cb_ctrl_loader_z64_bg1_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_z64_bg1_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_z64_bg1_SEEDS := 1
cb_ctrl_loader_z64_bg1_ARGS := +test=loader_z64_bg1 +name=loader_z64_bg1 +jobs=2 +latency=100 +loader_wait_max=0
cb_ctrl_loader_z64_bg1_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_loader_z128_bg1
cb_ctrl_loader_z128_bg1_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_z128_bg1_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_z128_bg1_SEEDS := 1
cb_ctrl_loader_z128_bg1_ARGS := +test=loader_z128_bg1 +name=loader_z128_bg1 +jobs=2 +latency=100 +loader_wait_max=0
cb_ctrl_loader_z128_bg1_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_loader_z128_bg2
cb_ctrl_loader_z128_bg2_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_z128_bg2_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_z128_bg2_SEEDS := 1
cb_ctrl_loader_z128_bg2_ARGS := +test=loader_z128_bg2 +name=loader_z128_bg2 +jobs=2 +latency=100 +loader_wait_max=0
cb_ctrl_loader_z128_bg2_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_loader_z192_bg1
cb_ctrl_loader_z192_bg1_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_z192_bg1_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_z192_bg1_SEEDS := 1
cb_ctrl_loader_z192_bg1_ARGS := +test=loader_z192_bg1 +name=loader_z192_bg1 +jobs=2 +latency=100 +loader_wait_max=0
cb_ctrl_loader_z192_bg1_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_loader_z240_bg2
cb_ctrl_loader_z240_bg2_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_z240_bg2_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_z240_bg2_SEEDS := 1
cb_ctrl_loader_z240_bg2_ARGS := +test=loader_z240_bg2 +name=loader_z240_bg2 +jobs=2 +latency=100 +loader_wait_max=0
cb_ctrl_loader_z240_bg2_C := dv/model/abj_model_ldpc.c

# The same at BG2, Z = 96 to 128 and 192 to 384, Qm = 2 and 8
LOADER_BG2_ROWS := $(foreach z,96 104 112 120 128 192 208 224 240 256 288 320 352 384,$(foreach q,2 8,loader_bg2_z$(z)_qm$(q)))
TESTS += $(LOADER_BG2_ROWS:%=cb_ctrl_%)
$(foreach row,$(LOADER_BG2_ROWS),$(eval cb_ctrl_$(row)_FILES := dv/cb_ctrl/tb.f))
$(foreach row,$(LOADER_BG2_ROWS),$(eval cb_ctrl_$(row)_TOP := abj_cb_ctrl_tb))
$(foreach row,$(LOADER_BG2_ROWS),$(eval cb_ctrl_$(row)_SEEDS := 1))
$(foreach row,$(LOADER_BG2_ROWS),$(eval cb_ctrl_$(row)_ARGS := +test=$(row) +name=$(row) +jobs=2 +latency=100 +loader_wait_max=0))
$(foreach row,$(LOADER_BG2_ROWS),$(eval cb_ctrl_$(row)_C := dv/model/abj_model_ldpc.c))

TESTS += cb_ctrl_loader_repeat
cb_ctrl_loader_repeat_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_repeat_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_repeat_SEEDS := 1
cb_ctrl_loader_repeat_ARGS := +test=loader_repeat +name=loader_repeat +jobs=2 +latency=100 +loader_wait_max=0 +warmup_min=100
cb_ctrl_loader_repeat_C := dv/model/abj_model_ldpc.c

# E = Ncb - F is outside the specified case, so the wait is only reported.
TESTS += cb_ctrl_loader_filler
cb_ctrl_loader_filler_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_filler_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_filler_SEEDS := 1
cb_ctrl_loader_filler_ARGS := +test=loader_filler +name=loader_filler +jobs=2 +latency=100
cb_ctrl_loader_filler_C := dv/model/abj_model_ldpc.c

# Back-to-back four-chunk blocks at BG1 with every column landed, and Z = 352 jobs between
# Z = 384 jobs, each with the loader ahead of the decoder.
TESTS += cb_ctrl_loader_four_bg1
cb_ctrl_loader_four_bg1_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_four_bg1_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_four_bg1_SEEDS := 1
cb_ctrl_loader_four_bg1_ARGS := +test=loader_four_bg1 +name=loader_four_bg1 +jobs=2 +latency=100 +loader_wait_max=0 +warmup_min=100
cb_ctrl_loader_four_bg1_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_loader_four_z320
cb_ctrl_loader_four_z320_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_four_z320_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_four_z320_SEEDS := 1
cb_ctrl_loader_four_z320_ARGS := +test=loader_four_z320 +name=loader_four_z320 +jobs=2 +latency=100 +loader_wait_max=0 +warmup_min=100
cb_ctrl_loader_four_z320_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_loader_mix
cb_ctrl_loader_mix_FILES := dv/cb_ctrl/tb.f
cb_ctrl_loader_mix_TOP := abj_cb_ctrl_tb
cb_ctrl_loader_mix_SEEDS := 1
cb_ctrl_loader_mix_ARGS := +test=loader_bg1 +mix=loader_mix_four +name=loader_mix +jobs=4 +latency=100 +loader_wait_max=0 +warmup_min=100
cb_ctrl_loader_mix_C := dv/model/abj_model_ldpc.c

# Four chunks per circulant, and four-chunk jobs between Z = 384 jobs.
TESTS += cb_ctrl_four_bg1
cb_ctrl_four_bg1_FILES := dv/cb_ctrl/tb.f
cb_ctrl_four_bg1_TOP := abj_cb_ctrl_tb
cb_ctrl_four_bg1_SEEDS := 1
cb_ctrl_four_bg1_ARGS := +test=four_bg1 +name=four_bg1 +jobs=2
cb_ctrl_four_bg1_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_four_bg2
cb_ctrl_four_bg2_FILES := dv/cb_ctrl/tb.f
cb_ctrl_four_bg2_TOP := abj_cb_ctrl_tb
cb_ctrl_four_bg2_SEEDS := 1
cb_ctrl_four_bg2_ARGS := +test=four_bg2 +name=four_bg2 +jobs=2 +latency=100
cb_ctrl_four_bg2_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_four_partial
cb_ctrl_four_partial_FILES := dv/cb_ctrl/tb.f
cb_ctrl_four_partial_TOP := abj_cb_ctrl_tb
cb_ctrl_four_partial_SEEDS := 1
cb_ctrl_four_partial_ARGS := +test=four_partial +name=four_partial
cb_ctrl_four_partial_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_mix_bg1
cb_ctrl_mix_bg1_FILES := dv/cb_ctrl/tb.f
cb_ctrl_mix_bg1_TOP := abj_cb_ctrl_tb
cb_ctrl_mix_bg1_SEEDS := 1
cb_ctrl_mix_bg1_ARGS := +test=mix_bg1 +mix=mix_bg1_four +name=mix_bg1 +jobs=4
cb_ctrl_mix_bg1_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_mix_bg2
cb_ctrl_mix_bg2_FILES := dv/cb_ctrl/tb.f
cb_ctrl_mix_bg2_TOP := abj_cb_ctrl_tb
cb_ctrl_mix_bg2_SEEDS := 1
cb_ctrl_mix_bg2_ARGS := +test=mix_bg2 +mix=mix_bg2_four +name=mix_bg2 +jobs=4 +stall=20 +latency=60
cb_ctrl_mix_bg2_C := dv/model/abj_model_ldpc.c

# E = 0 blocks shorter than a byte, in runs, first and last, across and on the beat boundaries.
# The cross case runs two jobs, so that the second starts behind a job that ends in an E = 0 block.
TESTS += cb_ctrl_skip_bits
cb_ctrl_skip_bits_FILES := dv/cb_ctrl/tb.f
cb_ctrl_skip_bits_TOP := abj_cb_ctrl_tb
cb_ctrl_skip_bits_SEEDS := 1
cb_ctrl_skip_bits_ARGS := +test=skip_bits +name=skip_bits
cb_ctrl_skip_bits_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_skip_cross
cb_ctrl_skip_cross_FILES := dv/cb_ctrl/tb.f
cb_ctrl_skip_cross_TOP := abj_cb_ctrl_tb
cb_ctrl_skip_cross_SEEDS := 1
cb_ctrl_skip_cross_ARGS := +test=skip_cross +name=skip_cross +jobs=2
cb_ctrl_skip_cross_C := dv/model/abj_model_ldpc.c

TESTS += cb_ctrl_skip_beat
cb_ctrl_skip_beat_FILES := dv/cb_ctrl/tb.f
cb_ctrl_skip_beat_TOP := abj_cb_ctrl_tb
cb_ctrl_skip_beat_SEEDS := 1
cb_ctrl_skip_beat_ARGS := +test=skip_beat +name=skip_beat +stall=20 +latency=60
cb_ctrl_skip_beat_C := dv/model/abj_model_ldpc.c

# SLVERR with random data on every beat of the code-table reads of the first job.
TESTS += cb_ctrl_table_error
cb_ctrl_table_error_FILES := dv/cb_ctrl/tb.f
cb_ctrl_table_error_TOP := abj_cb_ctrl_tb
cb_ctrl_table_error_SEEDS := 1
cb_ctrl_table_error_ARGS := +test=bg2_two_cb +jobs=2 +table_error +name=table_error
cb_ctrl_table_error_C := dv/model/abj_model_ldpc.c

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
TESTS += $(LOADER_SWEEPS:%=cb_ctrl_%)
$(foreach sweep,$(LOADER_SWEEPS),$(eval cb_ctrl_$(sweep)_FILES := dv/cb_ctrl/tb.f))
$(foreach sweep,$(LOADER_SWEEPS),$(eval cb_ctrl_$(sweep)_TOP := abj_cb_ctrl_tb))
$(foreach sweep,$(LOADER_SWEEPS),$(eval cb_ctrl_$(sweep)_SEEDS := 1))
$(foreach sweep,$(LOADER_SWEEPS),$(eval cb_ctrl_$(sweep)_ARGS := +sweep=$(sweep) +latency=100 +write_latency=100 +loader_wait_max=0 +warmup_min=1))
$(foreach sweep,$(LOADER_SWEEPS),$(eval cb_ctrl_$(sweep)_C := dv/model/abj_model_ldpc.c))
