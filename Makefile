include tools/tools.mk
include $(wildcard dv/*/tests.mk)

JOBS    ?= $(shell nproc)
PYTHON  ?= python3
SHIPPED ?= $(wildcard rtl/*.f)
TOPS    := $(basename $(notdir $(SHIPPED)))
list_of  = $(filter %/$(1).f,$(SHIPPED))

.PHONY: all ci lint test elab mutants coverage formal synth area area-units turbo-clique gate pnr pnr-top equivalence clean FORCE
all: ci

# CONTINUOUS INTEGRATION
# All steps share one make run and one job pool, so that the slowest Verilator builds and tests
# start first and the short checks fill the cores around them. -k keeps every step going after a
# failure, so that one CI log shows them all.
.PHONY: ci-steps
CI_STEPS ?= model-check test lint elab mutants coverage formal
CI_TIMES := build/ci-times

ci:
	@rm -rf $(CI_TIMES); mkdir -p $(CI_TIMES); date +%s > $(CI_TIMES)/ci.start
	@$(MAKE) --no-print-directory -k -j$(JOBS) -Otarget ci-steps CI_TIMING=1

ci-steps: $(CI_STEPS)
	@echo "ci: every step passed"

# STEP TIMES
# In make ci each step gets a start stamp as its first prerequisite, which make reaches just before
# the step's own jobs, and writes its end stamp when its recipe exits, pass or fail. A step whose
# recipe never ran (a prerequisite failed) has no end stamp.
ci_start = $(if $(CI_TIMING),$(CI_TIMES)/$(1).start)
ci_end   = $(if $(CI_TIMING),trap 'date +%s > $(CI_TIMES)/$@.end' EXIT;)

$(CI_TIMES)/%.start: FORCE
	@mkdir -p $(@D); date +%s > $@

# The Python models build their C libraries on first import. One import ahead of the parallel
# users keeps two of them from writing the same library at once.
model-check: $(call ci_start,model-check) build/model-libs.done

build/model-libs.done: FORCE
	@mkdir -p $(@D); \
	$(PYTHON) -c 'import sys; sys.path.insert(0, "dv/scripts"); import ldpc_model, turbo_model' \
	  || echo "the Python models did not load, their users report it"; \
	touch $@

# LINT
lint: $(call ci_start,lint) $(TOPS:%=build/lint/%.verilator) $(TOPS:%=build/lint/%.slang)
	@$(ci_end) $(if $(SHIPPED),echo "lint clean: $(TOPS)",echo "no shipped file list in rtl/" >&2; exit 1)

build/lint/%.verilator: FORCE
	@mkdir -p $(@D)
	verilator --lint-only -Wall --top-module $* -f $(call list_of,$*)

build/lint/%.slang: FORCE
	@mkdir -p $(@D)
	slang -q -Werror --top $* -f $(call list_of,$*)

# ELABORATION CHECK
elab: $(call ci_start,elab) $(TOPS:%=build/elab/%)
	@$(ci_end) $(if $(SHIPPED),echo "elaboration clean: $(TOPS)",echo "no shipped file list in rtl/" >&2; exit 1)

build/elab/%: ELAB_TOP = $*
build/elab/%: ELAB_FILES = $(call list_of,$*)
build/elab/%: FORCE
	$(ELAB_LINT)


# REFERENCE MODEL CHECKS
# The models against py3gpp and independent implementations, the start-order check of the
# front-end model on fixed event sequences, short accuracy sweeps and the turbo clique test.
MODEL_CHECKS := ldpc_check_rr ldpc_check_decode ldpc_check_job ldpc_check_harq lte_qpp turbo_check_encoder \
                turbo_check_decode enc_check order_check

model-check:
	@$(ci_end) mkdir -p build; status=0; \
	for check in $(MODEL_CHECKS); do \
	  $(PYTHON) dv/scripts/$$check.py || { echo "FAIL $$check"; status=1; }; \
	done; \
	$(PYTHON) dv/scripts/accuracy.py --quick ldpc || { echo "FAIL accuracy_quick ldpc"; status=1; }; \
	$(PYTHON) dv/scripts/accuracy.py --quick turbo || { echo "FAIL accuracy_quick turbo"; status=1; }; \
	$(PYTHON) scripts/turbo_clique.py > build/turbo_clique.log || { echo "FAIL turbo_clique"; status=1; }; \
	exit $$status

# Full sweep at 1,000 blocks per point, outside CI.
accuracy:
	$(PYTHON) dv/scripts/accuracy.py ldpc turbo

# TESTS
TEST_DIR     ?= build/test
SIMS         ?= $(SIM_TAG) verilator
SEED         ?=
TEST_TIMEOUT ?= 1800
KNOWN_ISSUES := dv/known_issues.list
C_INCLUDES   := sw/include dv/model

# Tests with the same file list, top and C sources share one model. A file list that only names
# another one stands for that one. Keys and the first test of each key are set once here.
empty :=
space := $(empty) $(empty)
list_alias = $(if $(and $(1),$(filter -f,$(firstword $(file <$(1)))),$(filter 2,$(words $(file <$(1))))),$(lastword $(file <$(1))),$(1))
$(foreach t,$(TESTS),$(eval KEY_$(t) := $(subst $(space),+,$(subst /,.,$(basename $(call list_alias,$($(t)_FILES)) $(sort $($(t)_C)))) $($(t)_TOP))))
$(foreach t,$(TESTS),$(if $(FIRST_TEST_$(KEY_$(t))),,$(eval FIRST_TEST_$(KEY_$(t)) := $(t))))
model_key  = $(KEY_$(1))
model_test = $(FIRST_TEST_$(1))

# Testbenches with the longest Verilator builds and runs, slowest first, from the figures in
# doc/verification.rst. Their models and runs start first, and the other tests fill in behind.
SLOW_TOPS    := abj_top_tb abj_cb_ctrl_tb abj_ldpc_core_tb \
                abj_harq_tb abj_turbo_core_tb abj_dma_tb abj_model_ldpc_tb abj_cn_array_tb
# Tests whose Verilator runs take a minute and a half of CPU or more, longest first, so that none of
# them starts late and holds up the end of the run.
LONG_TESTS   := top_ldpc_loader_harq_filler top_index_wrap top_random cb_ctrl_sweep_bg1_qm8 cb_ctrl_sweep_bg1_qm2 cb_ctrl_sweep_bg2_qm8 \
                cb_ctrl_sweep_bg2_qm2 top_ldpc_stop_next top_ldpc_unscheduled_random top_probe_num_cb_max \
                top_ldpc_abort_small_z top_arbitration top_soak top_ldpc_loader_repetition top_ring_basic \
                top_ldpc_stop_next_small top_ring_wrap_full
SLOW_TESTS   := $(filter $(TESTS),$(LONG_TESTS)) \
                $(filter-out $(LONG_TESTS),$(foreach top,$(SLOW_TOPS),$(foreach t,$(TESTS),$(if $(filter $(top),$($(t)_TOP)),$(t)))))
ORDERED      := $(SLOW_TESTS) $(filter-out $(SLOW_TESTS),$(TESTS))
MODEL_KEYS   := $(foreach t,$(ORDERED),$(if $(filter $(t),$(call model_test,$(call model_key,$(t)))),$(call model_key,$(t))))

# A test may name its own simulators in NAME_SIMS, and runs in those of them that SIMS holds. A test
# without the list runs in every simulator of SIMS.
test_seeds = $(or $(SEED),$($(1)_SEEDS),1)
own_sims   = $(if $(filter undefined,$(origin $(1)_SIMS)),$(2),$(filter $($(1)_SIMS),$(2)))

# The simulator runs every seed. Verilator runs only the first seed of a test whose seed just draws
# random values, and every seed of a test whose arguments read TB_SEED, because there each seed is
# a shard or a case set of its own. VL_SEEDS=all runs every seed in Verilator too.
VL_SEEDS  ?= first
seed_args  = $(findstring TB_SEED,$(value $(1)_ARGS))
run_seed   = $(or $(filter-out verilator,$(2)),$(filter all,$(VL_SEEDS)),$(SEED),$(call seed_args,$(1)),$(filter $(3),$(firstword $(call test_seeds,$(1)))))
runs_in    = $(foreach t,$(ORDERED),$(foreach s,$(call test_seeds,$(t)),$(foreach m,$(call own_sims,$(t),$(1)),$(if $(call run_seed,$(t),$(m),$(s)),$(TEST_DIR)/$(m)/$(t)/$(s).result))))
RUNS := $(call runs_in,$(SIMS))
VL_MODEL_KEYS = $(filter $(foreach t,$(ORDERED),$(if $(call own_sims,$(t),verilator),$(call model_key,$(t)))),$(MODEL_KEYS))

TB_NAME   = $(*D)
TB_SEED   = $(*F)
TB_FILES  = $($(TB_NAME)_FILES)
TB_TOP    = $($(TB_NAME)_TOP)
TB_ARGS   = $($(TB_NAME)_ARGS)
TB_C      = $($(TB_NAME)_C)
TB_LOG    = $(@:.result=.log)
TB_STATUS = $(@:.result=.status)
TB_TIMEOUT = $(TEST_TIMEOUT)
TB_CACHE  = $(TEST_DIR)/$(SIM_TAG)-cache/$(call model_key,$(TB_NAME))

FAIL_LINES := $(SIM_ERROR)|%Error|%Fatal|Error:|FAIL|Assertion failed

# Sorts one run into PASS, FAIL (a check, assertion or watchdog fired), BUILD, TIMEOUT, CRASH
# or NOPASS (clean exit without a PASS line). Only FAIL counts as a mutant kill.
judge = if [ "$$rc" = build ]; then r=BUILD; \
  elif [ "$$rc" = 124 ] || [ "$$rc" = 137 ]; then r=TIMEOUT; \
  elif grep -Eq '$(FAIL_LINES)' $(TB_LOG); then r=FAIL; \
  elif [ "$$rc" != 0 ]; then r=CRASH; \
  elif grep -q '^PASS' $(TB_LOG); then r=PASS; \
  else r=NOPASS; fi; \
  echo $$r > $@; \
  echo "$$r $(@:.result=)"

.SECONDEXPANSION:

# A test may name a command in NAME_PREP that writes its inputs under TEST_DIR before the runs. The
# mutant copies link these inputs, so they must not depend on the RTL.
$(TEST_DIR)/prep/%.done: build/model-libs.done FORCE
	@mkdir -p $(@D); \
	if ( $(or $($*_PREP),true) ) > $(@:.done=.log) 2>&1; then echo ok > $@; \
	else echo fail > $@; echo "PREP $* failed, see $(@:.done=.log)"; fi

$(TEST_DIR)/$(SIM_TAG)/%.result: $(TEST_DIR)/prep/$$(*D).done FORCE
	@mkdir -p $(@D) $(TB_CACHE); rm -f $(TB_STATUS); \
	if grep -qx ok $<; then timeout -k 10 $(TB_TIMEOUT) $(SIM_RUN) > $(TB_LOG) 2>&1; rc=$$?; \
	else echo "test inputs were not made, see $(<:.done=.log)" > $(TB_LOG); rc=prep; fi; \
	if [ $$rc = prep ]; then rc=build; \
	elif [ $$rc != 124 ] && [ $$rc != 137 ]; then \
	  if [ ! -f $(TB_STATUS) ] || grep -Eq '$(SIM_REFUSED)' $(TB_STATUS); then rc=build; \
	  elif ! grep -Eq '$(SIM_RAN)' $(TB_STATUS); then rc=crash; fi; \
	fi; \
	$(judge)

# VERILATOR MODELS
# The testbench warnings stay fatal, as in lint. Registers start from random values to match
# the four-state start of the simulator; each run draws them from its own seed.
# Every model counts line, branch and cover-point hits, and every run writes them beside its log
# for make coverage, so that the suite runs once for both. dv/coverage.vlt keeps the line and
# branch counters out of the testbenches, which cuts the build of the instrumented models. The
# counters inside the shifter's loops make Verilator see a combinational cycle there (UNOPTFLAT),
# which costs speed only, so that one warning is not fatal.
VL_BUILD_FLAGS := --cc --exe --main --timing --assert -j 0 --x-assign unique --x-initial unique \
                  --coverage-line --coverage-user -Wno-UNOPTFLAT $(CURDIR)/dv/coverage.vlt
VL_RUN_FLAGS    = +verilator+seed+$(TB_SEED) +verilator+rand+reset+2 +verilator+coverage+file+$(TB_COVERAGE)
TB_COVERAGE     = $(@:.result=.dat)
VL_BUILD_TIMEOUT ?= 3600
VL_MODELS      := $(TEST_DIR)/verilator-models
VL_RUNTIME     := $(TEST_DIR)/verilator-runtime
DPI_OBJECTS    := $(TEST_DIR)/dpi
DPI_CFLAGS     := -O1 $(addprefix -I,$(C_INCLUDES)) -I$(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include
dpi_objects     = $(addprefix $(DPI_OBJECTS)/,$(addsuffix .o,$(basename $(filter %.c,$($(call model_test,$(1))_C)))))

# Code that runs every clock builds at -O1, code that runs once (the __Slow files) at -O0. Files
# with a DPI import wrapper over VL_O0_DPI_LINES lines (it copies a large array element by element)
# or a testbench process over VL_O0_PROCESS_LINES lines (the top-level tests with every task
# inlined) build at -O0 as well, because the compiler spends minutes on each such function at -O1.
# Smaller processes stay at -O1, because some testbenches compute their expected values in them.
# These files skip the precompiled header, which holds -O1 code.
VL_O0_DPI_LINES     := 5000
VL_O0_PROCESS_LINES := 50000
vl_options = { echo 'OPT_FAST = -O1'; echo 'OPT_SLOW = -O0'; echo 'OPT_GLOBAL = -O1'; \
             awk '/^void .*__Vdpiimwrap_.*\{$$/ { start = FNR; limit = $(VL_O0_DPI_LINES) } \
               /^VlCoroutine .*\{$$/ { start = FNR; limit = $(VL_O0_PROCESS_LINES) } \
               /^}/ { if (start && FNR - start > limit) { print FILENAME; start = 0; nextfile } start = 0 }' \
               $(1)/*.cpp | while read -r file; do \
               object=$$(basename $$file .cpp).o; \
               echo "$$object: OPT_FAST = -O0"; echo "$$object: VK_PCH_I_FAST = -include $(2)__pch.h"; \
             done; }

$(TEST_DIR)/verilator/%.result: $(VL_MODELS)/$$(call model_key,$$(*D))/build.done \
                                $(TEST_DIR)/prep/$$(*D).done FORCE
	@mkdir -p $(@D); rm -f $(TB_COVERAGE); \
	if ! grep -qx ok $(word 2,$^); then echo "test inputs were not made" > $(TB_LOG); rc=build; \
	elif grep -qx ok $<; then \
	  timeout -k 10 $(TB_TIMEOUT) $(<D)/obj/Vsim $(VL_RUN_FLAGS) $(TB_ARGS) > $(TB_LOG) 2>&1; rc=$$?; \
	else echo "model did not build, see $(<D)/build.log" > $(TB_LOG); rc=build; fi; \
	$(judge)

# Verilation and the C++ build of a model are one job, because make starts a target whose
# prerequisites were still running only on its next pass over the goals, and with hundreds of runs
# waiting for a slot that pass can come over half an hour later. The C++ build runs under this
# make's job server and links the shared runtime objects. The result is written by a last line, so
# that make -n, which runs the line with the sub-make, leaves no model marked as built.
$(VL_MODELS)/%/build.done: $(VL_RUNTIME)/build.done $$(call dpi_objects,$$*) FORCE
	@mkdir -p $(@D)/obj; rm -f $@ $(@D)/verilated.done; \
	timeout -k 10 $(VL_BUILD_TIMEOUT) verilator $(VL_BUILD_FLAGS) --Mdir $(@D)/obj -o Vsim \
	  --top-module $($(call model_test,$*)_TOP) -f $($(call model_test,$*)_FILES) \
	  $(abspath $(filter-out %.c,$($(call model_test,$*)_C)) $(call dpi_objects,$*)) \
	  > $(@D)/verilate.log 2>&1 && echo ok > $(@D)/verilated.done || echo fail > $(@D)/verilated.done
	@prefix=V$($(call model_test,$*)_TOP); \
	( grep -qx ok $(@D)/verilated.done || { cat $(@D)/verilate.log; exit 1; }; \
	  for object in $(call dpi_objects,$*); do \
	    test -f $$object || { cat $${object%.o}.log; echo "$$object did not compile"; exit 1; }; done; \
	  keep=""; \
	  if grep -qx ok $(VL_RUNTIME)/build.done; then \
	    for object in $(VL_RUNTIME)/obj/verilated*.o; do \
	      ln -sf $(CURDIR)/$$object $(@D)/obj/; keep="$$keep -o $$(basename $$object)"; done; \
	  fi; \
	  $(call vl_options,$(@D)/obj,$${prefix}) > $(@D)/obj/options.mk; \
	  timeout -k 10 $(VL_BUILD_TIMEOUT) $(MAKE) --no-print-directory -C $(@D)/obj -f $${prefix}.mk -f options.mk $$keep Vsim \
	) > $(@D)/build.log 2>&1; echo $$? > $(@D)/build.rc
	@if [ "$$(cat $(@D)/build.rc)" = 0 ]; then echo ok > $@; \
	else echo fail > $@; echo "BUILD $(@D) ($(call model_test,$*))"; fi

# The runtime objects do not depend on the design, so one empty testbench with a delay and a DPI
# import builds them once for every model. A model builds its own if this fails.
$(VL_RUNTIME)/build.done: FORCE
	@mkdir -p $(@D)/obj; \
	printf 'module abj_runtime;\n  import "DPI-C" function void abj_runtime_call();\n  initial #1 abj_runtime_call();\nendmodule\n' \
	  > $(@D)/abj_runtime.sv; \
	( verilator $(VL_BUILD_FLAGS) --Mdir $(@D)/obj -o Vsim --top-module abj_runtime $(@D)/abj_runtime.sv && \
	  $(call vl_options,$(@D)/obj,Vabj_runtime) > $(@D)/obj/options.mk && \
	  echo 'runtime: $$(VK_GLOBAL_OBJS)' >> $(@D)/obj/options.mk && \
	  $(MAKE) --no-print-directory -C $(@D)/obj -f Vabj_runtime.mk -f options.mk runtime \
	) > $(@D)/build.log 2>&1; echo $$? > $(@D)/build.rc
	@if [ "$$(cat $(@D)/build.rc)" = 0 ]; then echo ok > $@; \
	else echo fail > $@; echo "BUILD $(@D), each model builds its own runtime"; fi

$(DPI_OBJECTS)/%.o: FORCE
	@mkdir -p $(@D); \
	$(CC) $(DPI_CFLAGS) -c $*.c -o $@ > $(@:.o=.log) 2>&1 || { rm -f $@; echo "BUILD $*.c, see $(@:.o=.log)"; }

# SUMMARY
# A test in the known-issues list still runs. Its failures are listed and kept out of the count.
# The model builds come first in the list, so that make starts them before the runs.
test: $(call ci_start,test) $(if $(filter verilator,$(SIMS)),$(VL_MODEL_KEYS:%=$(VL_MODELS)/%/build.done)) $(RUNS)
	@$(ci_end) $(if $(TESTS),,echo "no test is registered in dv/*/tests.mk" >&2; exit 1;) \
	known=""; \
	if [ -f $(KNOWN_ISSUES) ]; then \
	  bad=$$(grep -Env '^[[:space:]]*(#.*)?$$|^[A-Za-z0-9_]+[[:space:]]+#[[:space:]]*[^[:space:]]' $(KNOWN_ISSUES)); \
	  if [ -n "$$bad" ]; then echo "$(KNOWN_ISSUES): each line must be a test name and a reason after '#':" >&2; \
	    echo "$$bad" >&2; exit 1; fi; \
	  known=$$(sed -n 's/^\([A-Za-z0-9_]*\)[[:space:]]*#.*/\1/p' $(KNOWN_ISSUES)); \
	fi; \
	pass=0; fail=0; kfail=0; \
	for r in $(sort $(RUNS)); do \
	  res=$$(cat $$r 2>/dev/null || echo MISSING); name=$$(basename $$(dirname $$r)); \
	  case " $$(echo $$known) " in *" $$name "*) listed=1;; *) listed=0;; esac; \
	  if [ "$$res" = PASS ]; then pass=$$((pass + 1)); \
	    if [ $$listed = 1 ]; then echo "KNOWN-PASS $${r%.result} passes but is listed in $(KNOWN_ISSUES)"; fi; \
	  elif [ $$listed = 1 ]; then kfail=$$((kfail + 1)); echo "KNOWN-FAIL $$res $${r%.result}.log"; \
	  else fail=$$((fail + 1)); echo "$$res $${r%.result}.log"; fi; \
	done; \
	if [ $$kfail -gt 0 ]; then echo "$$kfail runs of known issues failed and are not counted below"; fi; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# MUTANTS
# Each row runs in its own copy of the repository (build/mutants/ID), which takes the generated
# inputs of its test from TEST_DIR, so that the copy only runs the simulator. The unchanged result
# of each named test is its seed-1 run in TEST_DIR. MUTANT_IDS picks rows, all when empty.
# A row whose test is in the known-issues list, or does not run in the simulator, has no steady
# baseline. The check names such rows as the step starts, and the report fails them.
MUTANT_DIR     := build/mutants
MUTANT_TIMEOUT ?= 900
MUTANT_TESTS    = $(foreach t,$(TESTS),$(if $(call own_sims,$(t),$(SIM_TAG)),$(t)))
MUTANT_IDS     ?=
MUTANT_ROWS    := $(shell awk -F'\t' '$$1 ~ /^m[0-9]+$$/ { print $$1 ":" $$7 }' mutants/table.tsv 2>/dev/null)
MUTANT_PICKED  := $(if $(MUTANT_IDS),$(filter $(addsuffix :%,$(MUTANT_IDS)),$(MUTANT_ROWS)),$(MUTANT_ROWS))
$(foreach row,$(MUTANT_ROWS),$(eval MUTANT_TEST_$(firstword $(subst :, ,$(row))) := $(lastword $(subst :, ,$(row)))))

$(MUTANT_DIR)/%.result: $(TEST_DIR)/prep/$$(MUTANT_TEST_$$*).done FORCE
	@$(PYTHON) scripts/mutants.py run-one --sim $(SIM_TAG) --test-dir $(TEST_DIR) --timeout $(MUTANT_TIMEOUT) $*

$(MUTANT_DIR)/table.check: FORCE
	@mkdir -p $(@D); $(PYTHON) scripts/mutants.py check --known $(KNOWN_ISSUES) --tests '$(MUTANT_TESTS)' $(MUTANT_IDS) | tee $@

mutants: $(call ci_start,mutants) $(MUTANT_DIR)/table.check \
         $(foreach row,$(MUTANT_PICKED),$(MUTANT_DIR)/$(firstword $(subst :, ,$(row))).result \
           $(TEST_DIR)/$(SIM_TAG)/$(lastword $(subst :, ,$(row)))/1.result)
	@$(ci_end) $(PYTHON) scripts/mutants.py report --sim $(SIM_TAG) --test-dir $(TEST_DIR) \
	  --known $(KNOWN_ISSUES) --tests '$(MUTANT_TESTS)' $(MUTANT_IDS)

# COVERAGE
# The Verilator runs of make test are the data. A run of any SIMS setting is taken, so that
# make coverage alone runs the suite under Verilator only. Tests whose NAME_SIMS leaves Verilator
# out give no data.
COV_DIR        := build/coverage
COV_MIN        := 90
COV_EXCLUSIONS := dv/coverage_exclusions.list
VL_RUNS        := $(call runs_in,verilator)

coverage: $(call ci_start,coverage) $(VL_MODEL_KEYS:%=$(VL_MODELS)/%/build.done) $(VL_RUNS)
	@$(ci_end) mkdir -p $(COV_DIR); \
	$(PYTHON) scripts/coverage.py --min $(COV_MIN) --exclusions $(COV_EXCLUSIONS) --known $(KNOWN_ISSUES) \
	  --sources $(SHIPPED) --out $(COV_DIR) $(VL_RUNS)

# FORMAL
# Every task of every formal/*.sby runs in its own folder. Only a proof or cover that ends
# PASS counts. A counterexample, an undecided proof, an error or a timeout fails the task.
# Tasks named in formal/known_issues.list still run, and their failures are listed apart.
FORMAL_DIR     := build/formal
FORMAL_TIMEOUT ?= 1800
FORMAL_KNOWN   := formal/known_issues.list
formal_tasks    = $(shell sed -n '/^\[tasks\]/,/^\[/{/^[A-Za-z0-9_]\+$$/p}' $(1))
FORMAL_RUNS    := $(foreach f,$(wildcard formal/*.sby),$(addprefix $(FORMAL_DIR)/$(basename $(notdir $(f)))-,$(call formal_tasks,$(f))))
FORMAL_UNNAMED := $(foreach f,$(wildcard formal/*.sby),$(if $(call formal_tasks,$(f)),,$(f)))

$(FORMAL_DIR)/%.proof: FORCE
	@mkdir -p $(@D); rm -f $@; \
	name=$(firstword $(subst -, ,$*)); task=$(lastword $(subst -, ,$*)); start=$$(date +%s); \
	timeout -k 10 $(FORMAL_TIMEOUT) sby -f -d $(FORMAL_DIR)/$* formal/$$name.sby $$task > $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	r=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=[0-9]*).*/\1/p' $(FORMAL_DIR)/$*.log | tail -n 1); \
	if [ $$rc = 124 ] || [ $$rc = 137 ]; then r=TIMEOUT; elif [ -z "$$r" ]; then r=ERROR; \
	elif [ $$r = PASS ] && [ $$rc != 0 ]; then r=ERROR; fi; \
	echo $$r > $@; echo "$$r $$name $$task ($$(( $$(date +%s) - start )) s, $(FORMAL_DIR)/$*.log)"

formal: $(call ci_start,formal) $(FORMAL_RUNS:=.proof)
	@$(ci_end) $(if $(FORMAL_RUNS),,echo "no task in formal/*.sby" >&2; exit 1;) \
	$(if $(strip $(FORMAL_UNNAMED)),echo "no [tasks] section in $(FORMAL_UNNAMED)" >&2; exit 1;) \
	known=""; \
	if [ -f $(FORMAL_KNOWN) ]; then \
	  bad=$$(grep -Env '^[[:space:]]*(#.*)?$$|^[A-Za-z0-9_]+[[:space:]]+#[[:space:]]*[^[:space:]]' $(FORMAL_KNOWN)); \
	  if [ -n "$$bad" ]; then echo "$(FORMAL_KNOWN): each line must be NAME_TASK and a reason after '#':" >&2; \
	    echo "$$bad" >&2; exit 1; fi; \
	  known=$$(sed -n 's/^\([A-Za-z0-9_]*\)[[:space:]]*#.*/\1/p' $(FORMAL_KNOWN)); \
	fi; \
	pass=0; fail=0; kfail=0; \
	for r in $(filter %.proof,$^); do \
	  res=$$(cat $$r 2>/dev/null || echo MISSING); id=$$(basename $$r .proof | tr - _); \
	  case " $$(echo $$known) " in *" $$id "*) listed=1;; *) listed=0;; esac; \
	  if [ "$$res" = PASS ]; then pass=$$((pass + 1)); \
	    if [ $$listed = 1 ]; then echo "KNOWN-PASS $$id passes but is listed in $(FORMAL_KNOWN)"; fi; \
	  elif [ $$listed = 1 ]; then kfail=$$((kfail + 1)); echo "KNOWN-FAIL $$res $$id"; \
	  else fail=$$((fail + 1)); echo "$$res $$id"; fi; \
	done; \
	if [ $$kfail -gt 0 ]; then echo "$$kfail known formal issues failed and are not counted below"; fi; \
	echo "$$pass formal tasks passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# SYNTHESIS
# The LDPC core is synthesized on its own until the top level instantiates it.
SYN_DIR      := build/synth
SYN_SDC      := syn/abj.sdc
SYN_TOPS     := abj_top $(if $(shell grep -qx 'rtl/abj_ldpc_core.sv' rtl/abj_top.f 2>/dev/null && echo in),,abj_ldpc_core)
SRAM_LIMIT   := 1048576
FLOW_HOME    ?= /opt/orfs/flow
ASAP7_DIR    := $(FLOW_HOME)/platforms/asap7
SYN_CELLS    := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACROS   := $(shell sed -n 's/^ABJ_MACROS *= *//p' syn/config.mk)
SYN_LIBS      = $(addprefix $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_,$(SYN_CELLS)) \
                $(SYN_MACROS:%=$(ASAP7_DIR)/lib/NLDM/%.lib)
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYN_TIE      := TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H
SYN_TOP       = $(*F)
SYN_FILES     = $(SYN_DIR)/$(SYN_TOP).f
SYN_STAT      = $(SYN_DIR)/$(SYN_TOP).stat
SYN_NETLIST   = $(SYN_DIR)/$(SYN_TOP).v
SYN_LOG       = $(SYN_DIR)/$(SYN_TOP).log

# Synthesis takes the macros from their Liberty files, so their simulation models stay out of its lists.
# A unit without a shipped list in rtl/ is laid out from its list in syn/.
syn_source = $(firstword $(wildcard rtl/$(1).f syn/$(1).f))
syn_list = test -n "$(call syn_source,$(1))" || { echo "synthesis: neither rtl/$(1).f nor syn/$(1).f exists" >&2; exit 1; }; \
           mkdir -p $(SYN_DIR); sed '/^rtl\/macros\//d' $(call syn_source,$(1)) > $(SYN_DIR)/$(1).f

$(SYN_DIR)/%.stat: FORCE
	@mkdir -p $(@D)
	@test -f $(SYN_FILES) || { echo "synthesis: no file list for $*" >&2; exit 1; }
	@rm -rf $(SYN_DIR)/$*.summary $(SYN_DIR)/$*.failing $(SYN_DIR)/$*.stages
	$(SYNTH)

# Each summary holds area, macros, macro_bits, estimate_slack (with the buffers that layout adds)
# and worst_slack (before any repair). Each .failing file has one line per endpoint with negative
# slack before repair: slack, start point, end point. Only the estimate decides the result.
synth: FORCE
	@$(foreach top,$(SYN_TOPS),$(call syn_list,$(top));)
	$(MAKE) --no-print-directory $(SYN_TOPS:%=$(SYN_DIR)/%.stat)
	@status=0; \
	for top in $(SYN_TOPS); do \
	  s=$(SYN_DIR)/$$top.summary; f=$(SYN_DIR)/$$top.failing; \
	  for key in area macros macro_bits estimate_slack worst_slack; do \
	    grep -q "^$$key " $$s 2>/dev/null || { echo "synth: $$key missing from $$s"; status=1; }; \
	  done; \
	  test -f $$f || { echo "synth: $$f is missing"; status=1; }; \
	  awk -v top=$$top '{ v[$$1] = $$2 } END { \
	    printf "%s: cell area %s um^2, %d macros, %d macro bits, setup slack %s ps by the layout estimate, %s ps before repair\n", \
	      top, v["area"], v["macros"], v["macro_bits"], v["estimate_slack"], v["worst_slack"]; \
	    exit (v["estimate_slack"] < 0) }' $$s || status=1; \
	  if [ -s $$f ]; then \
	    echo "$$top: $$(wc -l < $$f) endpoints with negative slack before repair, by instance (endpoints, worst ps):"; \
	    awk '{ n = split($$3, part, "."); key = (n > 2) ? part[1] "." part[2] : part[1]; \
	      count[key]++; if (!(key in worst) || $$1 < worst[key]) worst[key] = $$1 } \
	      END { for (k in count) printf "  %-40s %6d %9.1f\n", k, count[k], worst[k] }' $$f | sort -k3 -g; \
	  fi; \
	done; \
	cat $(SYN_TOPS:%=$(SYN_DIR)/%.summary) | awk -v limit=$(SRAM_LIMIT) '$$1 == "macro_bits" { bits += $$2 } \
	  END { printf "SRAM %d bits per instance, specification limit under %d\n", bits, limit; exit (bits >= limit) }' || status=1; \
	exit $$status

# The reference rotator is built with the same libraries, constraints and options as the shifter
# and the two turbo networks. The encoder's rotator is a third network, printed beside the ratio
# and kept out of it.
AREA_LIMIT := 1.5

area: FORCE
	@test -f rtl/abj_ldpc_shift.f || { echo "area: rtl/abj_ldpc_shift.f is missing" >&2; exit 1; }
	@test -f syn/abj_ref_barrel.sv || { echo "area: syn/abj_ref_barrel.sv is missing" >&2; exit 1; }
	@test -f syn/abj_turbo_nets.sv || { echo "area: syn/abj_turbo_nets.sv is missing" >&2; exit 1; }
	@test -f syn/abj_enc_rotator.sv || { echo "area: syn/abj_enc_rotator.sv is missing" >&2; exit 1; }
	@$(call syn_list,abj_ldpc_shift)
	@printf 'rtl/abj_pkg.sv\nsyn/abj_ref_barrel.sv\n' > $(SYN_DIR)/abj_ref_barrel.f
	@printf 'rtl/abj_pkg.sv\nrtl/abj_turbo_il_pkg.sv\nrtl/abj_turbo_net.sv\nsyn/abj_turbo_nets.sv\n' > $(SYN_DIR)/abj_turbo_nets.f
	@printf 'rtl/abj_enc_pkg.sv\nsyn/abj_enc_rotator.sv\n' > $(SYN_DIR)/abj_enc_rotator.f
	$(MAKE) --no-print-directory $(SYN_DIR)/abj_ldpc_shift.stat $(SYN_DIR)/abj_ref_barrel.stat $(SYN_DIR)/abj_turbo_nets.stat \
	  $(SYN_DIR)/abj_enc_rotator.stat
	@shifter=$$($(call SYNTH_AREA,abj_ldpc_shift,$(SYN_DIR)/abj_ldpc_shift.stat)) && \
	nets=$$($(call SYNTH_AREA,abj_turbo_nets,$(SYN_DIR)/abj_turbo_nets.stat)) && \
	barrel=$$($(call SYNTH_AREA,abj_ref_barrel,$(SYN_DIR)/abj_ref_barrel.stat)) && \
	encoder=$$($(call SYNTH_AREA,abj_enc_rotator,$(SYN_DIR)/abj_enc_rotator.stat)) && \
	echo "abj_ldpc_shift $$shifter um^2, abj_turbo_nets $$nets um^2, abj_ref_barrel $$barrel um^2" && \
	awk -v s=$$shifter -v n=$$nets -v b=$$barrel -v e=$$encoder -v limit=$(AREA_LIMIT) 'BEGIN { \
	  if (s <= 0 || n <= 0 || b <= 0 || e <= 0) { print "area: an area is zero"; exit 1 } \
	  printf "ratio %.3f (shifter and turbo networks against the plain rotator), specification limit %.1f\n", (s + n) / b, limit; \
	  printf "abj_enc_rotator %s um^2 (the encoder rotator, not part of the ratio)\n", e; \
	  exit ((s + n) / b > limit) }'

# AREA BY UNIT
# Reads the netlist of make synth and fails unless its rows add up to the area in the summary.
area-units: $(SYN_DIR)/abj_top.v
	$(PYTHON) scripts/area_units.py --netlist $(SYN_DIR)/abj_top.v --summary $(SYN_DIR)/abj_top.summary \
	  --top abj_top $(SYN_LIBS)

# TURBO BANK MAPPING
# Clique test of the eight parallel accesses over every LTE block size.
turbo-clique: FORCE
	$(PYTHON) scripts/turbo_clique.py

# GATE LEVEL
# The netlist of make synth in the simulator with the macro models of rtl/macros and the ASAP7 cell
# models, outside CI. A gate test takes the inputs, testbench and model of a top-level test by its
# variables, with the netlist in place of the RTL top.
# Every flop starts at X, except in the _2state tests, which start the netlist from random 0 and
# 1 values drawn from the run seed. The watchdog is about four times the cycles of the RTL runs.
GATE_DIR      := build/gate
GATE_CELLS    := $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
GATE_TIMEOUT  := 14400
GATE_WATCHDOG := 100000
GATE_JOBS     := gate_ldpc_single_cb:top_ldpc_single_cb gate_turbo_k40_k6144:top_turbo_k40_k6144 \
                 gate_enc_single_cb:top_enc_single_cb
GATE_FROM     := $(GATE_JOBS) $(subst :,_2state:,$(GATE_JOBS))
GATE_TESTS    := gate_reset $(foreach pair,$(GATE_FROM),$(firstword $(subst :, ,$(pair))))
GATE_RUNS     := $(GATE_TESTS:%=$(TEST_DIR)/$(SIM_TAG)/%/1.result)

define gate_test
$(1)_FILES := $(GATE_DIR)/$(1).f
$(1)_TOP   := $$($(2)_TOP)
$(1)_ARGS   = $$($(2)_ARGS) +watchdog=$(GATE_WATCHDOG) \
             $(if $(filter %_2state,$(1)),$$(call SIM_GATE_TWO_STATE,$$(TB_SEED)))
$(1)_C     := $$($(2)_C)
$(1)_PREP   = $$($(2)_PREP)
$(1)_RTL   := $$($(2)_FILES)
KEY_$(1)   := $(1)
endef
$(foreach pair,$(GATE_FROM),$(eval $(call gate_test,$(firstword $(subst :, ,$(pair))),$(lastword $(subst :, ,$(pair))))))

gate_reset_FILES := $(GATE_DIR)/gate_reset.f
gate_reset_TOP   := abj_gate_reset_tb
gate_reset_RTL   := dv/gate/reset_tb.f
KEY_gate_reset   := gate_reset

$(GATE_RUNS): TEST_TIMEOUT = $(GATE_TIMEOUT)
$(foreach t,$(GATE_TESTS),$(eval $(TEST_DIR)/$(SIM_TAG)/$(t)/1.result: $(GATE_DIR)/$(t).f))

$(SYN_DIR)/abj_top.v:
	$(MAKE) --no-print-directory synth

$(GATE_DIR)/abj_top_netlist.v: $(SYN_DIR)/abj_top.v
	@mkdir -p $(@D)
	sed 's/^module abj_top(/module abj_top_netlist(/' $< > $@
	@grep -q '^module abj_top_netlist(' $@ || { echo "gate: no abj_top module in $<"; rm -f $@; exit 1; }

# GATE_XPROBE=1 adds a probe that names each flop turning X after being known, except those whose
# names match the regular expression GATE_XPROBE_SKIP.
$(GATE_DIR)/abj_gate_xprobe.sv: $(GATE_DIR)/abj_top_netlist.v dv/gate/xprobe.py FORCE
	$(PYTHON) dv/gate/xprobe.py $< $@ $(if $(GATE_XPROBE_SKIP),--skip '$(GATE_XPROBE_SKIP)')

# The RTL top of the test's file list is swapped for the package files, the netlist and its wrapper.
# The unknown-value checks bind into RTL modules that the flat netlist does not have, so they stay out.
GATE_RTL_ONLY := dv/common/abj_xcheck.sv
$(GATE_DIR)/%.f: $(GATE_DIR)/abj_top_netlist.v $(if $(GATE_XPROBE),$(GATE_DIR)/abj_gate_xprobe.sv) FORCE
	@test -n "$(GATE_CELLS)" || { echo "gate: no ASAP7 cell models in $(ASAP7_DIR)/verilog/stdcell"; exit 1; }
	@grep -qx -- '-f rtl/abj_top.f' $($*_RTL) || { echo "gate: $($*_RTL) does not list rtl/abj_top.f"; exit 1; }
	@{ echo $(SIM_GATE_OPTIONS); printf '%s\n' $(GATE_CELLS); ls rtl/macros/*.sv; grep '_pkg\.sv$$' rtl/abj_top.f; \
	  echo +define+ABJ_GATE_NETLIST; echo $(GATE_DIR)/abj_top_netlist.v; \
	  $(if $(GATE_XPROBE),echo +define+ABJ_GATE_XPROBE; echo $(GATE_DIR)/abj_gate_xprobe.sv;) \
	  echo dv/gate/abj_top.sv; grep -vx -e '-f rtl/abj_top.f' $(addprefix -e ,$(GATE_RTL_ONLY)) $($*_RTL); } > $@

gate: $(GATE_RUNS)
	@pass=0; fail=0; for r in $(GATE_RUNS); do \
	  if grep -qx PASS $$r; then pass=$$((pass + 1)); else fail=$$((fail + 1)); echo "$$(cat $$r) $${r%.result}"; fi; \
	done; \
	echo "$$pass gate-level tests passed, $$fail failed"; [ $$fail -eq 0 ]

# PLACE AND ROUTE
# The top is over 600,000 cells, so it is laid out unit by unit from the same config and SDC, and
# the routed units are then timed together (make pnr-top). make pnr lays out every unit in turn
# and runs that check, make pnr BLOCK=abj_dma lays out one unit.
BLOCK      ?=
PNR_BLOCKS := abj_ldpc_core abj_cb_ctrl abj_turbo_core abj_dma abj_ldpc_enc abj_queue abj_regs abj_dispatch abj_glue abj_rst_sync
PNR_DIR     = build/pnr/$(BLOCK)
PNR_LOGS    = $(PNR_DIR)/logs/asap7/$(BLOCK)/base
PNR_REPORTS = $(PNR_DIR)/reports/asap7/$(BLOCK)/base
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(BLOCK)/base
PNR_CORES  ?= $(if $(filter 1 2 3,$(JOBS)),$(JOBS),4)
FLOW        = $(MAKE) --no-print-directory -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile \
              DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(BLOCK) WORK_HOME=$(CURDIR)/$(PNR_DIR) \
              OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(CURDIR)/$(SYN_DIR)/$(BLOCK).v NUM_CORES=$(PNR_CORES) \
              $(PNR_FLOW_VARS) $(if $(PNR_RESUME),-o $(CURDIR)/$(PNR_RESULTS)/1_2_yosys.v -o $(CURDIR)/$(PNR_RESULTS)/1_2_yosys.sdc)

# SHA-256 of every file that the layout of the unit in the shell variable unit is made from: its file
# list and the files that the list names, the layout config, constraints and hooks, and the synthesis
# settings. make pnr keeps them in PNR_DIR/sources.sha256, and make pnr-top compares them with the
# current files.
PNR_SOURCES = list=$$(ls rtl/$$unit.f syn/$$unit.f 2>/dev/null | head -n 1) && test -n "$$list" && \
              { echo $$list; sed '/^rtl\/macros\//d' $$list; echo syn/config.mk syn/abj.sdc tools/tools.mk tools/synth.tcl tools/post_detail_route.tcl; \
                grep -o '[A-Za-z_]*\.tcl' syn/config.mk | sort -u | sed 's|^|syn/|'; } | xargs sha256sum

# PNR_KEEP_NETLIST=1 lays out the netlist of the last synthesis again, for a change of layout settings.
# PNR_RESUME=1 with it keeps the stages already made and goes on from the first one missing, for a
# change that only touches a later stage (delete the results of the first stage to redo). It always
# redoes the final report stage, whose hook writes the figures and limits. Without it, every log,
# report and result of the unit's last run is deleted first, so that no figure of an older run is read.
# The manifest of sources is taken as the run starts and kept once the layout is finished. A resumed
# run records the files as they are then, for the stages it keeps as well.
# The equivalence check runs even after a timing or DRC miss, so that the report has every figure.
# The report fails on a missing figure as on a miss.
pnr: FORCE
	$(if $(filter abj_top,$(BLOCK)),$(error abj_top is laid out unit by unit: make pnr lays out every unit and times them together, make pnr BLOCK=NAME lays out one of $(PNR_BLOCKS)))
ifeq ($(BLOCK),)
	@mkdir -p build; status=0; for block in $(PNR_BLOCKS); do \
	  echo "pnr: laying out $$block, log in build/pnr-$$block.log"; \
	  $(MAKE) --no-print-directory pnr BLOCK=$$block > build/pnr-$$block.log 2>&1 || status=1; \
	done; \
	echo "pnr: timing the units together, log in build/pnr-top.log"; \
	$(MAKE) --no-print-directory pnr-top > build/pnr-top.log 2>&1 || status=1; \
	$(PYTHON) scripts/pnr_report.py $(PNR_BLOCKS) || status=1; \
	$(PYTHON) scripts/pnr_report.py --top $(TOP_DIR) || status=1; \
	exit $$status
else
	@test ! -L $(PNR_DIR) || { echo "pnr: $(PNR_DIR) is a link to a layout elsewhere, which this run would delete; remove the link first" >&2; exit 1; }
	@$(call syn_list,$(BLOCK))
	@mkdir -p $(PNR_DIR); rm -f $(EQ_DIR)/result $(EQ_DIR)/job.yaml $(PNR_DIR)/sources.sha256
	@unit=$(BLOCK); $(PNR_SOURCES) > $(PNR_DIR)/sources.new
	$(if $(PNR_KEEP_NETLIST),@test -f $(SYN_DIR)/$(BLOCK).v,$(MAKE) --no-print-directory SYN_STAGES=1 $(SYN_DIR)/$(BLOCK).stat)
	$(if $(PNR_RESUME),@rm -f $(PNR_LOGS)/6_report.log $(PNR_REPORTS)/6_figures.rpt $(PNR_REPORTS)/6_limits.rpt,@rm -rf $(PNR_LOGS) $(PNR_REPORTS) $(PNR_RESULTS))
	$(FLOW) finish
	@mv $(PNR_DIR)/sources.new $(PNR_DIR)/sources.sha256
	-@$(MAKE) --no-print-directory equivalence
	$(PYTHON) scripts/pnr_report.py $(BLOCK)
endif

# ASSEMBLED TIMING
# Times the routed units of build/pnr together at each corner, from the structural top: abj_top
# synthesized with every unit a black box, so that it holds unit instances, wires and tie cells
# alone. The netlist check fails on any other cell. The structural top must also be proven equal
# to the RTL, with the units as black boxes on both sides.
TOP_DIR     := build/top
TOP_CORNERS := WC BC
TOP_CONFIG  := syn/abj_top_units.sv
TOP_LEVELS  := abj_ldpc
TOP_LIBS     = $(shell $(MAKE) -s --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
               DESIGN_NAME=abj_top WORK_HOME=$(CURDIR)/$(TOP_DIR) print-$(1)_LIB_FILES | sed -n 's/^$(1)_LIB_FILES: //p')
TOP_NETLIST  = $(PYTHON) scripts/top_netlist.py --netlist $(TOP_DIR)/abj_top.v --top abj_top --units $(PNR_BLOCKS) \
               --levels $(TOP_LEVELS) --ties '$(SYN_TIE)' --pnr build/pnr

# Every unit must have been laid out from the current files, as its manifest shows.
pnr-top: FORCE
	@for unit in $(PNR_BLOCKS); do \
	  manifest=build/pnr/$$unit/sources.sha256; \
	  test -f $$manifest || { echo "pnr-top: $$unit has no manifest of its sources, lay it out with make pnr BLOCK=$$unit" >&2; exit 1; }; \
	  current=$$($(PNR_SOURCES) 2>&1); \
	  if [ "$$current" != "$$(cat $$manifest)" ]; then \
	    echo "pnr-top: $$unit was laid out from other files than the current ones, lay it out again with make pnr BLOCK=$$unit" >&2; \
	    echo "$$current" | diff $$manifest - | sed -n 's/^> [0-9a-f]*  /  changed: /p' >&2; exit 1; \
	  fi; \
	done
	@$(call syn_list,abj_top)
	@rm -rf $(TOP_DIR); mkdir -p $(TOP_DIR)
	$(SYNTH_TOP)
	$(TOP_NETLIST) --report $(TOP_DIR)/structure.rpt
	-@$(MAKE) --no-print-directory equivalence EQ_TOP=abj_top EQ_DIR=$(TOP_DIR)/eq EQ_NETLIST=$(TOP_DIR)/abj_top.v \
	  EQ_UNITS='$(PNR_BLOCKS)' EQ_CONFIG=$(TOP_CONFIG) EQ_CLOCKS=clk_i EQ_HINTS=
	-$(TOP_NETLIST) --spef $(TOP_DIR)/wires.spef --unit-list $(TOP_DIR)/units --port-list $(TOP_DIR)/ports
	-@$(MAKE) --no-print-directory $(TOP_CORNERS:%=$(TOP_DIR)/%/figures.rpt)
	$(PYTHON) scripts/pnr_report.py --top $(TOP_DIR)

# One run of syn/top_timing.tcl for each corner, with the libraries that the flow reads there.
$(TOP_DIR)/%/figures.rpt: FORCE
	@mkdir -p $(@D); rm -f $(@D)/*.rpt
	@echo "pnr-top: timing at $*, log in $(@D)/timing.log"
	@ABJ_CORNER=$* ABJ_LIB_FILES='$(call TOP_LIBS,$*)' ABJ_SDC=$(SYN_SDC) ABJ_TOP_NETLIST=$(TOP_DIR)/abj_top.v \
	ABJ_UNITS=$(TOP_DIR)/units ABJ_PORTS=$(TOP_DIR)/ports ABJ_TOP_PARASITICS=$(TOP_DIR)/wires.spef ABJ_FIGURES=$@ \
	ABJ_LIMITS=$(@D)/limits.rpt ABJ_PATHS=$(@D)/paths.rpt $(PNR_TOP_TIMING) > $(@D)/timing.log 2>&1 || \
	{ tail -n 5 $(@D)/timing.log; exit 1; }

# EQUIVALENCE
# Macros are black boxes on both sides, taken from their Liberty files.
EQ_DIR     = build/eq/$(BLOCK)
EQ_TOP     = $(BLOCK)
EQ_NETLIST = $(PNR_RESULTS)/6_final.v
EQ_UNITS  :=
EQ_CONFIG :=
EQ_CLOCKS := $(shell grep -qw clk_i rtl/$(BLOCK).sv 2>/dev/null && echo clk_i)
EQ_BOXES   = $(SYN_MACROS:%=$(ASAP7_DIR)/lib/NLDM/%.lib)
EQ_HINTS   = $(if $(wildcard $(SYN_DIR)/$(EQ_TOP).stages),in/stages)

equivalence: FORCE
	$(if $(EQ_TOP),,$(error equivalence needs BLOCK=NAME, a unit of $(PNR_BLOCKS)))
	@rm -rf $(EQ_DIR)/in $(EQ_DIR)/check.log $(EQ_DIR)/result; mkdir -p $(EQ_DIR)/in
	@$(call syn_list,$(EQ_TOP))
	$(EQ_REF)
	cp $(EQ_NETLIST) $(EQ_DIR)/in/net.v
	@if [ -n "$(EQ_HINTS)" ]; then cp -r $(SYN_DIR)/$(EQ_TOP).stages $(EQ_DIR)/in/stages; fi
	@$(shell mkdir -p $(EQ_DIR))$(file > $(EQ_DIR)/job.yaml,$(EQ_JOB))true
	@if $(EQ_CHECK); then echo equivalent > $(EQ_DIR)/result; \
	else echo "not proven, see $(EQ_DIR)/check.log" > $(EQ_DIR)/result; tail -n 3 $(EQ_DIR)/check.log; exit 1; fi
	@echo "equivalence: the netlist $(EQ_NETLIST) of $(EQ_TOP) equals its RTL"

clean:
	rm -rf build

FORCE:
