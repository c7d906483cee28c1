# SIMULATOR
SIM ?= poppy
SIM_FLAGS ?= --timescale 1ns/1ps
# Command template of one simulation run, filled in by the test runner and the mutation flow.
SIM_COMMAND = $(SIM) sim $(SIM_FLAGS) -f {filelist} --top {top} --seed {seed} --cache {cache} {plusargs}
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}
SIM_LINT_COMMAND = $(SIM) sim $(SIM_FLAGS) --lint-only -f {filelist} --top {top}
# A netlist with the cell models, from unknown state: $(call GATE_SIM_RUN,FILE_LIST,TOP,SEED,PLUSARGS)
GATE_SIM_RUN = $(SIM) sim $(SIM_FLAGS) -nospecify -f $(1) --top $(2) --seed $(3) $(4)

# SYNTHESIS
SYNTH ?= gatesyn
SYNTH_SCRIPT = tools/synth.tcl
SYNTH_RUN = $(SYNTH) $(SYNTH_SCRIPT)
ELAB_RUN = tools/elab.sh

# ROUTER
ROUTER ?= laypnr
ROUTER_EXE = $(shell command -v $(ROUTER))
# One build through synthesis, the OpenROAD flow on the router, the layout checks and the proof.
PNR_RUN = tools/pnr.sh

# EQUIVALENCE CHECKER
EQCHECK ?= eqcheck

# VERSIONS
TOOL_VERSIONS = $(SIM) --version; $(SYNTH) --version; $(ROUTER) -version; $(EQCHECK) --version
CHECK_TOOLS = $(SIM) $(SYNTH)
