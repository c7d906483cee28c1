# SIMULATOR
SIM ?= poppy
SIM_FLAGS ?= --timescale 1ns/1ps
# Command template of one simulation run, filled in by the test runner and the mutation flow.
SIM_COMMAND = $(SIM) sim $(SIM_FLAGS) -f {filelist} --top {top} --seed {seed} --cache {cache} {plusargs}
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}
SIM_LINT_COMMAND = $(SIM) sim $(SIM_FLAGS) --lint-only -f {filelist} --top {top}

# SYNTHESIS
SYNTH ?= gatesyn
SYNTH_SCRIPT = tools/synth.tcl
SYNTH_RUN = $(SYNTH) $(SYNTH_SCRIPT)
ELAB_RUN = tools/elab.sh

# ROUTER
ROUTER ?= laypnr
ROUTER_EXE = $(shell command -v $(ROUTER))

# EQUIVALENCE CHECKER
EQCHECK ?= eqcheck

# VERSIONS
TOOL_VERSIONS = $(SIM) --version; $(SYNTH) --version; $(ROUTER) -version; $(EQCHECK) --version
CHECK_TOOLS = $(SIM) $(SYNTH)
