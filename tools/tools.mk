# SIMULATOR
SIM_TAG     := poppy
SIM_RUN      = poppy sim -f $(TB_FILES) $(TB_C) $(addprefix --c-include ,$(C_INCLUDES)) \
               --top $(TB_TOP) --seed $(TB_SEED) --cache $(TB_CACHE) \
               --status $(TB_STATUS) --status-ended $(TB_ARGS)
SIM_RAN     := ^ran
SIM_REFUSED := ^refused
SIM_ERROR   := ^(ERROR|FATAL):

# ELABORATION CHECK
ELAB_LINT = gatesyn lint --top $(ELAB_TOP) --rules chip --no-latches -f $(ELAB_FILES)

# SYNTHESIS
SYNTH = gatesyn --top $(SYN_TOP) $(addprefix --lib ,$(SYN_LIBS)) --sdc $(SYN_SDC) \
        $(foreach cell,$(SYN_DONT_USE),--dont-use '$(cell)') $(if $(SYN_TIE),--tie-cells $(SYN_TIE)) \
        --same-polarity --threads $(JOBS) \
        --stat $(SYN_STAT) -o $(SYN_NETLIST) -f $(SYN_FILES)
SYNTH_AREA = awk -v top=$(1) '/Chip area for module/ && substr($$5, length($$5) - length(top) - 1) == top sprintf("%c:", 39) \
             { print $$NF; found = 1 } END { exit !found }' $(2)

# PLACE AND ROUTE
PNR_EXE := /usr/local/bin/laypnr

# EQUIVALENCE
EQ_REF = gatesyn ref --top $(BLOCK) -o $(EQ_DIR)/in/ref.v --findings $(EQ_DIR)/in/ref.findings -f rtl/$(BLOCK).f

comma := ,
define EQ_JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$(BLOCK)'
verilog_design2_top: '$(BLOCK)'
liberty_files: [$(subst ' ','$(comma) ',$(foreach lib,$(SYN_LIBS),'$(lib)'))]
mode: replace
golden_x: free
coarse_cells: true
$(if $(EQ_CLOCKS),clock: [$(subst ' ','$(comma) ',$(foreach clock,$(EQ_CLOCKS),'$(clock)'))])
budget_wall_s: 1800
endef

# The checker refuses inputs in its working folder, so they sit one folder below.
EQ_CHECK = (cd $(EQ_DIR) && eqcheck --config job.yaml > check.log 2>&1)
