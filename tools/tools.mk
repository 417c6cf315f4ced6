# SIMULATOR
SIM_TAG     := poppy
SIM_RUN      = poppy sim -f $(TB_FILES) $(TB_C) $(addprefix --c-include ,$(C_INCLUDES)) \
               --top $(TB_TOP) --seed $(TB_SEED) --cache $(TB_CACHE) \
               --status $(TB_STATUS) --status-ended $(TB_ARGS)
SIM_RAN     := ^ran
SIM_REFUSED := ^refused
SIM_ERROR   := ^(ERROR|FATAL):

# GATE-LEVEL SIMULATION
# The cell models run without their specify blocks. SIM_GATE_TWO_STATE starts every flop and macro
# word of the netlist at a random 0 or 1 drawn from the seed given, instead of X.
SIM_GATE_OPTIONS  := -nospecify
SIM_GATE_TWO_STATE = --two-state=random:$(1) --two-state-module abj_top_netlist --two-state-fast

# ELABORATION CHECK
# gatesyn lint only warns of a read that can pass the end of an array (SV-276) and of a written x
# that can reach two-state logic (SV-217), and no option turns those two codes alone into errors,
# so the step keeps the messages and fails on either code.
ELAB_FAIL_CODES := SV-276|SV-217
ELAB_LINT = mkdir -p $(@D); \
            gatesyn lint --top $(ELAB_TOP) --rules chip --no-latches -f $(ELAB_FILES) > $@.log 2>&1; \
            status=$$?; cat $@.log; \
            if grep -Eq '\[($(ELAB_FAIL_CODES))\]' $@.log; then \
              echo "elaboration: $(ELAB_TOP) warns of $(ELAB_FAIL_CODES), which fail this step" >&2; exit 1; \
            fi; \
            exit $$status

# SYNTHESIS
# tools/synth.tcl writes the netlist and its reports (.stat, .results, .ends, .paths, .summary,
# .failing) into SYN_DIR.
SYNTH = SYN_DONT_USE='$(SYN_DONT_USE)' SYN_TIE='$(SYN_TIE)' SYN_STAGES='$(SYN_STAGES)' \
        gatesyn tools/synth.tcl $(SYN_TOP) $(SYN_FILES) $(SYN_SDC) $(SYN_DIR) $(JOBS) $(SYN_LIBS) \
        > $(SYN_LOG) 2>&1 || { tail -n 20 $(SYN_LOG); exit 1; }
SYNTH_AREA = awk -v top=$(1) '/Chip area for module/ && substr($$5, length($$5) - length(top) - 1) == top sprintf("%c:", 39) \
             { print $$NF; found = 1 } END { exit !found }' $(2)

# STRUCTURAL TOP
# tools/synth_top.tcl writes TOP_DIR/abj_top.v, with every unit of PNR_BLOCKS a black box.
SYNTH_TOP = SYN_TIE='$(SYN_TIE)' SYN_UNITS='$(PNR_BLOCKS)' SYN_LEVELS='$(TOP_LEVELS)' \
            gatesyn tools/synth_top.tcl abj_top $(SYN_DIR)/abj_top.f $(TOP_CONFIG) $(TOP_DIR) $(SYN_LIBS) \
            > $(TOP_DIR)/abj_top.log 2>&1 || { tail -n 20 $(TOP_DIR)/abj_top.log; exit 1; }

# PLACE AND ROUTE
PNR_EXE := /usr/local/bin/laypnr

# Without a skew limit, laypnr's clock tree gives the macro clock pins of abj_ldpc_core skew on
# purpose, up to 370 ps ahead of the flops, and hold repair then pads every macro read. Under
# -max_skew 60 it builds a tree of 9 levels with 45.5 ps of skew. Every unit with macros takes the
# limit. The flow's own two options stay, because CTS_ARGS replaces them.
PNR_MACRO_UNITS := abj_ldpc_core abj_dma abj_ldpc_enc
$(foreach unit,$(PNR_MACRO_UNITS),$(eval PNR_CTS_ARGS_$(unit) := -sink_clustering_enable -repair_clock_nets -max_skew 60))
# The repair after detailed routing uses laypnr's own command, so its hook stands here.
PNR_FLOW_VARS = $(if $(PNR_CTS_ARGS_$(BLOCK)),CTS_ARGS='$(PNR_CTS_ARGS_$(BLOCK))') \
                POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/post_detail_route.tcl

# ASSEMBLED TIMING
# syn/top_timing.tcl takes its inputs from the environment (ABJ_ variables, see the Makefile).
PNR_TOP_TIMING = $(PNR_EXE) -exit -no_init -no_splash -threads $(PNR_CORES) syn/top_timing.tcl

# EQUIVALENCE
# The structural top names its units in EQ_UNITS, black boxes bound by the configuration EQ_CONFIG.
EQ_REF = gatesyn ref --top $(EQ_TOP) $(addprefix --lib ,$(EQ_BOXES)) $(addprefix --blackbox ,$(EQ_UNITS)) \
         $(if $(EQ_CONFIG),--config $(basename $(notdir $(EQ_CONFIG)))) -o $(EQ_DIR)/in/ref.v \
         --findings $(EQ_DIR)/in/ref.findings -f $(SYN_DIR)/$(EQ_TOP).f $(EQ_CONFIG)

comma := ,
define EQ_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$(EQ_TOP)'
verilog_design2_top: '$(EQ_TOP)'
liberty_files: [$(subst ' ','$(comma) ',$(foreach lib,$(SYN_LIBS),'$(lib)'))]
mode: replace
golden_x: free
coarse_cells: true
$(if $(EQ_CLOCKS),clock: [$(subst ' ','$(comma) ',$(foreach clock,$(EQ_CLOCKS),'$(clock)'))])
$(if $(EQ_HINTS),hints: ['$(EQ_HINTS)'])
budget_wall_s: 3600
endef

# The checker refuses inputs in its working folder, so they sit one folder below. Where the reference
# holds x (a read past the end of an array, an undriven bit or a full or parallel case), any value
# may stand for it, so the job takes golden_x: dont_care and its pass line says so.
EQ_X_KINDS := x|undriven|full_case|parallel_case
EQ_CHECK = (cd $(EQ_DIR) && { ! grep -Eq '^($(EQ_X_KINDS)) ' in/ref.findings || \
             sed -i 's/^golden_x: free$$/golden_x: dont_care/' job.yaml; } && \
             eqcheck --config job.yaml > check.log 2>&1)
