include tools/tools.mk

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
JOBS ?= $(shell nproc)
PYTHON ?= python3

# SHIPPED BUILDS
TOP_LIST := rtl/bs_ldpc_top.f
LINT_LISTS := $(TOP_LIST) $(wildcard rtl/bs_ldpc_decoder.f)

# LINT TOOLS
VERILATOR ?= verilator
SLANG ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
VERIBLE_SYNTAX ?= verible-verilog-syntax
WAIVERS := rtl/lint_waivers.vlt
# Fixtures come from elsewhere and keep their own format.
FORMAT_FILES = $(sort $(shell find rtl dv -path dv/tests/fixtures -prune -o \
  \( -name '*.sv' -o -name '*.svh' \) -print))

# TESTS
TEST_LIST ?= dv/tests.list
TEST_TIMEOUT ?= 300
# A cold Verilator build of the top-level testbench takes several minutes.
BUILD_TIMEOUT ?= 1800
# Testbench warnings do not stop a test build, because make lint holds the shipped RTL to -Wall.
# The test runner compiles the C++ itself on its own job pool, so these options stop at Verilation.
# Verilator inlines every testbench task at each call, so a top-level test body becomes one function
# of up to 40,000 lines. The lifetime passes, whose time grows steeply with a function's length,
# took over 80% of the top-level Verilation on these and removed almost nothing, so they are off.
VERILATOR_TEST_FLAGS ?= --main --exe --timing --assert --timescale 1ns/1ps --x-assign unique --x-initial unique \
  -Wno-fatal -fno-life -fno-life-post
ONLY ?=
VERILATOR_COVERAGE ?= verilator_coverage
# The Verilator half of make test is built with coverage and keeps one data file a run. Points are
# placed in the RTL and the cover modules only, the files that make coverage counts.
COVERAGE_FLAGS ?= --coverage-line --coverage-user dv/coverage_scope.vlt
COVERAGE_DATA = $(BUILD)/test/coverage
# At -O1 the RTL's evaluation compiles in the same time as at Verilator's -Os and is optimized
# alike. The test bodies, which run once a test and make most of the top-level build's C++,
# compile in a sixth of their -Os time at -O0.
VERILATOR_MAKE_OPTIONS ?= OPT_FAST=-O1
VERILATOR_BODY_MAKE_OPTIONS ?= OPT_FAST=-O0

# TEST INPUTS
# The testbenches read the codeword pool from this path unless a +POOL= plusarg names another.
CODE_POOL ?= build/code/pool.hex
POOL_SEED ?= 1
POOL_COUNT ?= 64
# A pool for every reduced-size matrix image, which the testbenches of that size read.
REDUCED_POOLS := $(patsubst dv/tests/cases/code_matrix_z%.hex,build/code/pool_z%.hex, \
  $(wildcard dv/tests/cases/code_matrix_z*.hex))

# SYNTHESIS
SYNTH_TOP ?= bs_ldpc_decoder
SYNTH_LIST ?= rtl/$(SYNTH_TOP).f
SDC := syn/constraints.sdc

# MUTANTS
MUTANT_TABLE := dv/mutants/table.tsv
PATCH_FAULTS := dv/tb_cache/patch_faults.tsv
UNIT ?=
IDS ?=

.PHONY: help lint lint-verilator lint-slang lint-format lint-regs format elab test synth mutants mutants-draw \
	coverage fer fer-rules mask-fer mask-fer-sweep formal pnr gate-sim model tool-versions tool-commands \
	patch-faults clean

help:
	@echo "make lint elab test    checks run in CI"
	@echo "make format            formats every SystemVerilog file in place"
	@echo "make coverage          line, branch and cover-point figures of the last make test"
	@echo "make fer               RTL frame failures against the floating-point reference"
	@echo "make fer-rules         check-node rules in floating and fixed point (FER_SEED, default 7001)"
	@echo "make mask-fer          block frame failures with and without learned stuck cells"
	@echo "make mask-fer-sweep    unmasked block failures over wear, which sets the mask-fer point"
	@echo "make synth             synthesis of SYNTH_TOP (default $(SYNTH_TOP)) into $(BUILD)/synth"
	@echo "make mutants           mutation runs of $(MUTANT_TABLE)"
	@echo "make mutants-draw UNIT=name    draws the share of one unit"
	@echo "make mutants-equiv     equivalence proofs of the surviving mutants"
	@echo "make patch-faults      deliberate test bugs in the cache's tag-stage bypasses, each against its test"
	@echo "make formal            formal proofs of dv/formal at small sizes"
	@echo "make model             model checks of the defect-map cache protocol, outside CI"
	@echo "make pnr               synthesis, layout, layout checks and proofs of PNR_BUILDS, then gate-sim"
	@echo "make gate-sim          the reduced-size top's netlist from make pnr in the simulator"
	@echo "make tool-versions     versions of the EDA tools"

# LINT
lint: lint-verilator lint-slang lint-format lint-regs

# Every list is checked before the target fails, so one run shows all findings.
lint-verilator:
	@status=0; \
	for list in $(LINT_LISTS); do \
	  top=$$(basename "$$list" .f); \
	  echo "verilator lint $$top"; \
	  [ -f "$$list" ] || { echo "lint: $$list not found" >&2; status=1; continue; }; \
	  $(VERILATOR) --lint-only -Wall --top-module "$$top" $(WAIVERS) -f "$$list" || status=1; \
	done; \
	exit $$status

lint-slang:
	@status=0; \
	for list in $(LINT_LISTS); do \
	  top=$$(basename "$$list" .f); \
	  echo "slang $$top"; \
	  [ -f "$$list" ] || { echo "lint: $$list not found" >&2; status=1; continue; }; \
	  $(SLANG) --quiet --allow-toplevel-iface-ports --top "$$top" -f "$$list" || status=1; \
	done; \
	exit $$status

# The formatter leaves a file it cannot parse alone and still exits 0, so every file is parsed
# first.
lint-format:
	@echo "format check of $(words $(FORMAT_FILES)) files"
	@status=0; \
	for file in $(FORMAT_FILES); do \
	  $(VERIBLE_SYNTAX) "$$file" >/dev/null 2>&1 \
	    || { echo "format check cannot parse: $$file"; status=1; continue; }; \
	  $(VERIBLE_FORMAT) --flagfile=.verible-format-flags --verify "$$file" >/dev/null 2>&1 \
	    || { echo "format check failed: $$file"; status=1; }; \
	done; \
	exit $$status

# The firmware's register header against the interface note's register map and the register
# model of the testbenches.
lint-regs:
	$(PYTHON) dv/regs_header.py --header sw/bs_ldpc_regs.h --note doc/interface.rst \
	  --model dv/model/bs_ref_regs_pkg.sv --package rtl/bs_pkg.sv

format:
	@for file in $(FORMAT_FILES); do \
	  $(VERIBLE_FORMAT) --flagfile=.verible-format-flags --inplace "$$file"; \
	done

# ELABORATION
elab:
	@[ -f "$(TOP_LIST)" ] || { echo "elab: $(TOP_LIST) not found" >&2; exit 1; }
	$(ELAB_RUN) bs_ldpc_top $(TOP_LIST) $(BUILD)/elab

# TESTS
$(CODE_POOL): dv/code/encode.py dv/code/ldpc_code.py dv/tests/cases/code_matrix.hex
	$(PYTHON) dv/code/encode.py --seed $(POOL_SEED) --count $(POOL_COUNT) --out $@

build/code/pool_z%.hex: dv/code/encode.py dv/code/ldpc_code.py dv/tests/cases/code_matrix_z%.hex
	$(PYTHON) dv/code/encode.py --size $* --seed $(POOL_SEED) --count $(POOL_COUNT) --out $@

# A run of the whole list starts its coverage data afresh, and a run with ONLY replaces the data of
# the tests it runs.
test: $(CODE_POOL) $(REDUCED_POOLS)
	$(if $(ONLY),,rm -rf $(COVERAGE_DATA))
	$(PYTHON) dv/run_tests.py --list $(TEST_LIST) --build $(BUILD)/test --jobs $(JOBS) \
	  --timeout $(TEST_TIMEOUT) --build-timeout $(BUILD_TIMEOUT) --sim-command '$(SIM_COMMAND)' \
	  --verilator $(VERILATOR) --sim-random-init '$(SIM_RANDOM_INIT)' \
	  --verilator-flags '$(VERILATOR_TEST_FLAGS) $(COVERAGE_FLAGS)' --waivers $(WAIVERS) --only '$(ONLY)' \
	  --coverage-dir $(COVERAGE_DATA) --make-options '$(VERILATOR_MAKE_OPTIONS)' \
	  --body-make-options '$(VERILATOR_BODY_MAKE_OPTIONS)'

# SYNTHESIS
synth:
	@[ -f "$(SYNTH_LIST)" ] || { echo "synth: $(SYNTH_LIST) not found" >&2; exit 1; }
	@mkdir -p $(BUILD)/synth
	$(SYNTH_RUN) $(SYNTH_TOP) $(SYNTH_LIST) $(BUILD)/synth $(SDC) $(JOBS) > $(BUILD)/synth/$(SYNTH_TOP).log 2>&1 \
	  || { tail -20 $(BUILD)/synth/$(SYNTH_TOP).log; exit 1; }
	@tail -4 $(BUILD)/synth/$(SYNTH_TOP).log
	@cat $(BUILD)/synth/summary.txt

# MUTANTS
mutants: $(CODE_POOL) $(REDUCED_POOLS)
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --build $(BUILD)/mutants \
	  --sim-command '$(SIM_COMMAND)' --sim-lint-command '$(SIM_LINT_COMMAND)' --tests $(TEST_LIST) \
	  --jobs $(JOBS) $(if $(IDS),--ids $(IDS))

mutants-draw:
	@[ -n "$(UNIT)" ] || { echo "mutants-draw: give UNIT=name" >&2; exit 1; }
	$(PYTHON) dv/mutants/draw.py --unit $(UNIT) --table $(MUTANT_TABLE)

# Deliberate test bugs in the bypasses of the cache's tag stage, each run against the test that
# must catch it.
patch-faults: $(CODE_POOL)
	$(PYTHON) dv/mutants/run.py --table $(PATCH_FAULTS) --build $(BUILD)/patch_faults \
	  --sim-command '$(SIM_COMMAND)' --sim-lint-command '$(SIM_LINT_COMMAND)' --tests $(TEST_LIST) \
	  --jobs $(JOBS) $(if $(IDS),--ids $(IDS))

# Proofs of the mutants that no test can kill. Each also shows that a real change on the same
# logic is not proved.
.PHONY: mutants-equiv
mutants-equiv:
	dv/mutants/prove_equiv.sh --build $(BUILD)/mutants_equiv --jobs $(JOBS)

# COVERAGE
# Figures come from the data that make test left, so the suite is never run twice.
coverage:
	$(PYTHON) dv/coverage.py --data $(COVERAGE_DATA) --out $(BUILD)/coverage --tests $(TEST_LIST) \
	  --exclusions dv/coverage_exclusions.txt --plan doc/test_plan.rst --filelist $(TOP_LIST) \
	  --verilator-coverage $(VERILATOR_COVERAGE)

# FER
FER_DIR := build/fer
FER_TIMEOUT ?= 7200
FER_INPUTS := dv/fer/study.py dv/fer/channel.py dv/fer/bp_float.py dv/fer/minsum_fixed.py \
  dv/code/encode.py dv/code/ldpc_code.py dv/tests/cases/code_matrix.hex

$(FER_DIR)/frames_settings.txt: $(FER_INPUTS)
	$(PYTHON) dv/fer/study.py --frames

FER_SEED ?= 7001

fer-rules:
	$(PYTHON) dv/fer/rules.py --float --fixed --seed $(FER_SEED) --jobs 2

fer: $(FER_DIR)/frames_settings.txt $(CODE_POOL)
	rm -f $(FER_DIR)/rtl_results.txt
	$(PYTHON) dv/run_tests.py --list dv/fer/fer.list --build $(FER_DIR)/run --simulators sim \
	  --timeout $(FER_TIMEOUT) --sim-command '$(SIM_COMMAND)'
	$(PYTHON) dv/fer/compare.py --dir $(FER_DIR) --exact

# MASK-ASSISTED FER
# The same frames run unmasked and with their stuck cells learned, through the whole block.
MASK_FER_DIR := build/mask_fer

mask-fer: $(CODE_POOL)
	rm -rf $(MASK_FER_DIR)
	mkdir -p $(MASK_FER_DIR)
	$(PYTHON) dv/run_tests.py --list dv/fer/mask.list --build $(MASK_FER_DIR)/run --simulators sim \
	  --jobs $(JOBS) --timeout $(FER_TIMEOUT) --sim-command '$(SIM_COMMAND)'
	$(PYTHON) dv/fer/mask_compare.py --dir $(MASK_FER_DIR) --frames 1000

# Unmasked frames 0 to 99 at each wear, the sweep that places the mask-fer operating point.
MASK_SWEEP_DIR := build/mask_fer_sweep
MASK_SWEEP_WEARS ?= 3.20 3.25 3.30 3.35 3.38 3.40 3.42 3.45

mask-fer-sweep: $(CODE_POOL)
	rm -rf $(MASK_SWEEP_DIR)
	mkdir -p $(MASK_SWEEP_DIR)
	for wear in $(MASK_SWEEP_WEARS); do \
	  echo "mask_sweep_$$wear dv/tb_top/tb_top.f tb_top 1 +TEST=mask_fer +MASK_FER=plain" \
	    "+FRAME_FIRST=0 +FRAME_COUNT=100 +WEAR=$$wear +FER_OUT=$(MASK_SWEEP_DIR)/plain_$$wear.txt" \
	    "+WATCHDOG=60000000"; \
	done > $(MASK_SWEEP_DIR)/sweep.list
	$(PYTHON) dv/run_tests.py --list $(MASK_SWEEP_DIR)/sweep.list --build $(MASK_SWEEP_DIR)/run \
	  --simulators sim --jobs $(JOBS) --timeout $(FER_TIMEOUT) --sim-command '$(SIM_COMMAND)'
	@for wear in $(MASK_SWEEP_WEARS); do \
	  awk -v wear=$$wear '{ frames++; if ($$2 == 0) failures++; if (NF != 5 || $$2 == 1 && $$5 != 0) bad++ } \
	    END { if (frames != 100) { print "wear " wear ": " frames + 0 " frames, 100 expected"; exit 1 } \
	          if (bad) { print "wear " wear ": " bad " lines malformed or OK without a zero syndrome"; exit 1 } \
	          print "wear " wear ": " failures + 0 " failures of 100" }' $(MASK_SWEEP_DIR)/plain_$$wear.txt; \
	done

# PROTOCOL MODELS
MODEL_DIR = $(BUILD)/model
MODELS := defect_messages defect_pipeline
MODEL_TIMEOUT ?= 300
RUMUR ?= rumur
MODEL_CC ?= cc

$(MODEL_DIR)/%.c: dv/protocol/%.m
	@mkdir -p $(MODEL_DIR)
	$(RUMUR) --threads $(JOBS) --output $@ $<

$(MODEL_DIR)/%: $(MODEL_DIR)/%.c
	$(MODEL_CC) -O2 -mcx16 -o $@ $< -lpthread

# Every model runs before the target fails. A verifier that runs out of time fails like one that
# finds a violation.
model: $(addprefix $(MODEL_DIR)/,$(MODELS))
	@status=0; \
	for name in $(MODELS); do \
	  echo "model $$name"; \
	  log=$(MODEL_DIR)/$$name.log; \
	  start=$$(date +%s); \
	  if timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$$name > $$log 2>&1; then rc=0; else rc=$$?; fi; \
	  echo "model $$name: exit $$rc after $$(( $$(date +%s) - start )) s"; \
	  if [ $$rc -eq 0 ] && grep -q "No error found" $$log; then \
	    grep -E "states, .* rules fired" $$log; \
	  else \
	    [ $$rc -eq 124 ] && echo "model $$name: no verdict within $(MODEL_TIMEOUT) s" >&2; \
	    grep -A2 "error trace for" $$log >&2 || true; \
	    echo "model $$name: failed, see $$log" >&2; \
	    status=1; \
	  fi; \
	done; \
	exit $$status

# LAYOUT
# Each build is name:top:Z, then optionally a comma list of the top's parameters (NAME=VALUE) and
# defines (+NAME=VALUE). The whole block is laid out at a reduced circulant size that keeps every
# unit, and the slot buffer alone at full size with the plane RAM macros. One 1R1W RAM at the size of
# the decoder's APP RAM at Z = 16 checks the routing of the register-file macros on its own.
# The whole block keeps its units through synthesis (@MODULE), so that its netlist is proved against
# the RTL unit by unit and the routed netlist against the synthesized one.
PNR_TOP_UNITS := bs_apb_regs bs_job_scheduler bs_sense_rx bs_slot_buffer bs_output_formatter \
  bs_defect_cache bs_stuck_learner bs_ldpc_decoder bs_dec_*
PNR_COMMA := ,
PNR_SPACE := $(subst x, ,x)
PNR_BUILDS ?= top_z16:bs_ldpc_top:16:$(subst $(PNR_SPACE),$(PNR_COMMA),$(addprefix @,$(PNR_TOP_UNITS))) \
  slot_buffer_z256:bs_slot_buffer:256 ram_app_z16:bs_ram_1r1w:16:WIDTH=96,DEPTH=144
PNR_CORES ?= 4
PNR_STEPS ?= synth layout proof

# Every build runs before the target fails.
pnr:
	@status=0; \
	for build in $(PNR_BUILDS); do \
	  IFS=: read -r name top size settings <<< "$$build"; \
	  $(PNR_RUN) $$name $$top $$size $(BUILD)/pnr/$$name $(PNR_CORES) '$(PNR_STEPS)' "$$settings" || status=1; \
	done; \
	$(MAKE) --no-print-directory gate-sim || status=1; \
	exit $$status

# GATE-LEVEL SIMULATION
# The synthesized netlist of the reduced-size top runs the smoke test and the reset check from
# unknown state, with the platform's cell models and the team's macro models. GATE_NETLIST names
# another netlist, for example one synthesized with its units kept.
GATE_SIZE := 16
GATE_NETLIST ?= $(BUILD)/pnr/top_z16/synth/bs_ldpc_top.v
GATE_DIR := $(BUILD)/gate_sim
CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
# The cover points bind to units by name and read their insides, which a netlist with its units
# kept does not have, so they are left out.
GATE_TB_FILES := $(filter-out dv/cover/%,$(shell sed -n '/^dv\//p; /^+incdir+dv/p' dv/tb_top/tb_top.f))

gate-sim: build/code/pool_z$(GATE_SIZE).hex
	@[ -f "$(GATE_NETLIST)" ] || { echo "gate-sim: $(GATE_NETLIST) not found, run make pnr" >&2; exit 1; }
	@[ -n "$(word 2,$(CELL_MODELS))" ] || { echo "gate-sim: no cell models under FLOW_HOME" >&2; exit 1; }
	@mkdir -p $(GATE_DIR)
	@{ echo "+define+BS_Z=$(GATE_SIZE)"; echo "+define+BS_GATE_LEVEL"; \
	  sed -n '/^rtl\/bs_.*pkg\.sv/p; /^rtl\/bs_.*_if\.sv/p; /^rtl\/macros\//p' rtl/bs_ldpc_top.f; \
	  printf '%s\n' $(CELL_MODELS) $(GATE_NETLIST); } > $(GATE_DIR)/netlist.f
	@{ echo "-f $(GATE_DIR)/netlist.f"; echo dv/tb_gate/tb_gate_reset.sv; } > $(GATE_DIR)/reset.f
	@{ echo "-f $(GATE_DIR)/netlist.f"; printf '%s\n' $(GATE_TB_FILES); } > $(GATE_DIR)/smoke.f
	@status=0; \
	echo "gate-sim reset"; \
	$(call GATE_SIM_RUN,$(GATE_DIR)/reset.f,tb_gate_reset,1,) > $(GATE_DIR)/reset.log 2>&1 \
	  && tail -1 $(GATE_DIR)/reset.log || { tail -20 $(GATE_DIR)/reset.log; status=1; }; \
	echo "gate-sim smoke"; \
	$(call GATE_SIM_RUN,$(GATE_DIR)/smoke.f,tb_top,1,+TEST=smoke) > $(GATE_DIR)/smoke.log 2>&1 \
	  && tail -3 $(GATE_DIR)/smoke.log || { tail -20 $(GATE_DIR)/smoke.log; status=1; }; \
	exit $$status


# FORMAL
# Each proof is a harness under dv/formal and, where its file has tasks, one task after a dash.
# A proof passes only on sby's PASS, so a counterexample, an undecided induction, an error or the
# time-out fails the target once every proof has run.
FORMAL_DIR = $(BUILD)/formal
FORMAL_TIMEOUT ?= 3600
SBY ?= sby
# A proof that finds a fault in the design stays in and is listed here with its known issue. It
# must end in FAIL with a counterexample; a pass or any other end fails the target.
FORMAL_XFAIL :=
FORMAL_PROOFS := job_scheduler-ownership job_scheduler-order job_scheduler-lookup sense_rx defect_cache-ownership \
  defect_cache-answer dec_front dec_term sched_order-count3 sched_order-count4 fifo stuck_learner \
  learn_lists-order learn_lists-capacity learn_lists-keeps learn_select learn_scan mask_expander \
  defect_serve-bound defect_serve-reach

$(FORMAL_DIR)/%.result:
	@name=$*; file=$${name%%-*}; task=$${name#$$file}; task=$${task#-}; \
	start=$$(date +%s); \
	if timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$* dv/formal/$$file.sby $$task \
	    > $(FORMAL_DIR)/$*.log 2>&1; then rc=0; else rc=$$?; fi; \
	status=$$(sed -n 's/.*DONE (\([A-Z]*\),.*/\1/p' $(FORMAL_DIR)/$*.log | tail -1); \
	[ $$rc -eq 124 ] && status=TIMEOUT; \
	mode=$$(awk -v task="$$task:" '$$1 == "mode" || ($$1 == task && $$2 == "mode") { print $$NF }' dv/formal/$$file.sby); \
	depth=$$(awk -v task="$$task:" '$$1 == "depth" || ($$1 == task && $$2 == "depth") { print $$NF }' dv/formal/$$file.sby); \
	printf '%-24s %-8s %-6s %-6s %4d s\n' $* "$${status:-ERROR}" "$${mode:-?}" "$${depth:--}" \
	  $$(( $$(date +%s) - start )) | tee $@

formal:
	@command -v $(SBY) >/dev/null || { echo "formal: $(SBY) not found" >&2; exit 1; }
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@printf '%-24s %-8s %-6s %-6s %6s\n' proof result mode depth time
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))
	@failed=$$(awk -v known=" $(FORMAL_XFAIL) " \
	  '($$2 != "PASS" && $$2 != "FAIL") || ($$2 == "FAIL") != (index(known, " " $$1 " ") > 0) \
	  { printf "%s ", $$1 }' $(FORMAL_DIR)/*.result); \
	count=$$(cat $(FORMAL_DIR)/*.result | wc -l); \
	if [ $$count -ne $(words $(FORMAL_PROOFS)) ] || [ -n "$$failed" ]; then \
	  echo "formal: $${failed}failed or passed against its listing, see $(FORMAL_DIR)" >&2; exit 1; \
	fi; \
	echo "formal: $$count proofs as listed, $(words $(FORMAL_XFAIL)) of them known failures"

tool-versions:
	@$(TOOL_VERSIONS)

tool-commands:
	@echo $(CHECK_TOOLS)

clean:
	rm -rf $(BUILD)
