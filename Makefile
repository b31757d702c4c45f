# Kawau-GBDT build targets

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
.SECONDEXPANSION:

BUILD_DIR ?= build
NPROC ?= $(shell nproc)
PYTHON ?= python3
export FLOW_HOME ?= /opt/orfs/flow

FILE_LIST := rtl/kw_top.f
WAIVERS := rtl/kw_lint.vlt
RTL_DEPS := $(FILE_LIST) $(WAIVERS) $(wildcard rtl/*.sv rtl/*.svh)

# Simulation builds. SIM_BUILD picks the configuration of the top-level testbench; a reduced
# build gets a folder of its own.
SIM_BUILD ?= KW_CFG
SIM_DIR := $(BUILD_DIR)/sim$(if $(filter-out KW_CFG,$(SIM_BUILD)),_$(SIM_BUILD))
SIM_BIN := $(SIM_DIR)/Vtb_top
TB_LIST := dv/tb/tb.f
TB_DEPS := $(wildcard dv/tb/* dv/formal/kw_props.sv dv/formal/kw_props_arbiter.sv sw/*.h)
# Verilator's DFG pass merges the logic of the full design into a few functions of over 60,000
# lines each, which gcc takes hours to compile, so it is turned off and long functions are split.
# Output groups are off because with -j they join the C++ into one file per job, each of which
# then takes gcc longer than all the small files together.
# At -O1 the evaluation code takes twice as long to build as at -O0 but simulates nine times
# faster, so only the initialization code builds at -O0. SIM_OPT changes the level of the
# evaluation code, and SIM_FLAGS adds Verilator options.
SIM_OPT ?= -O1
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wall -Wno-fatal -j $(NPROC) \
	--x-assign unique --x-initial unique --output-split 20000 --output-split-cfuncs 3000 --output-groups 0 -fno-dfg \
	-MAKEFLAGS OPT_FAST=$(SIM_OPT) -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 $(SIM_FLAGS)

# C sources and waivers next to a testbench that its file list does not name
c_sources = $(filter-out $(shell cat $(1) 2>/dev/null),$(wildcard $(dir $(1))*.c $(dir $(1))*.cc $(dir $(1))*.cpp $(dir $(1))*.vlt))

# Elaboration of the shipped build. A run that passes either limit fails, and ELAB_BUILD picks
# another build.
ELAB_BUILD ?= KW_CFG
ELAB_TIMEOUT ?= 600
ELAB_MEMORY_KB ?= 12582912

# Coverage build, at a reduced size so that every test fits the time of a CI run. Its evaluation
# code builds at -O0, because at this size that cuts the build to about a third while the tests
# run only about twice as long, and CI runs few of them.
COV_BUILD ?= KW_CFG_SMALL
COV_OPT ?= -O0
COV_DIR := $(BUILD_DIR)/coverage
COV_BIN := $(COV_DIR)/sim/Vtb_top
COV_EXCLUSIONS := dv/coverage/exclusions.txt
# CI runs only the tests of this list, which make coverage-select chooses from a run of every test
COV_CI_LIST := dv/coverage/ci_tests.txt

# Synthesis and layout
UNIT ?=
export KW_UNITS := kw_ingress kw_arbiter kw_msgsplit kw_extract kw_instcam kw_state kw_feature kw_binner kw_node \
	kw_tree kw_align kw_ctx kw_csr
SYN_DIR := $(BUILD_DIR)/syn
PNR_DIR := $(BUILD_DIR)/pnr
# Virtual memory cap of every synthesis and layout process, in KB
SYNTH_MEMORY_KB ?= 20971520

.PHONY: help ci lint elab test targets sim coverage coverage-ci coverage-select formal mutants synth synth-unit pnr \
	gls gls-rtl clean

help:
	@echo "make ci                  lint, elab, test, formal, coverage-ci and mutants, as CI runs them"
	@echo "make lint                Verilator -Wall and slang on the shipped, layout and proof builds"
	@echo "make elab                Yosys elaboration: no latch, loop, undriven or multiply driven net"
	@echo "make test                unit and top-level tests of dv/tests/tests.txt"
	@echo "make test TEST=n SEED=s  one test (a top-level test, or a unit testbench by its folder name)"
	@echo "make targets             the four targets at full length on the shipped build (not in CI)"
	@echo "make coverage            line, branch and cover-point coverage of every test at $(COV_BUILD)"
	@echo "make coverage-ci         the same targets from the tests of $(COV_CI_LIST), as CI runs them"
	@echo "make coverage-select     make coverage, then rewrite $(COV_CI_LIST)"
	@echo "make formal              SymbiYosys proofs at the proof build"
	@echo "make mutants             every mutant of the table in one guarded build at the reduced size"
	@echo "make mutants MUTANT=n    one mutant (or several) on its own copy at the reduced build"
	@echo "make synth               ASAP7 synthesis of every unit at full size, stage timing table"
	@echo "make synth-unit UNIT=u   the same for one unit"
	@echo "make pnr [UNIT=u]        ORFS layout and sign-off of each unit (or one) at the layout build"
	@echo "make fanout              largest fan-out of each unit at the shipped and layout builds (not in CI)"
	@echo "make gls                 synthesized kw_top at $(GLS_BUILD): tests in Verilator, reset from X in Icarus"
	@echo "make gls-rtl             the checks of make gls on the RTL, without synthesis"
	@echo "make clean               remove $(BUILD_DIR)/"

ci: lint elab test formal coverage-ci mutants

lint:
	@scripts/lint.sh $(BUILD_DIR)/lint

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab: Yosys elaboration of kw_top at $(ELAB_BUILD), limits $(ELAB_TIMEOUT) s and $(ELAB_MEMORY_KB) KB, log in $(BUILD_DIR)/elab/elab.log"
	@ulimit -v $(ELAB_MEMORY_KB); \
	TMPDIR=/tmp KW_BUILD=$(ELAB_BUILD) KW_FILE_LIST=$(FILE_LIST) KW_LOG=$(BUILD_DIR)/elab/elab.log \
		/usr/bin/time -f "elab: %e s, peak %M KB" timeout $(ELAB_TIMEOUT) \
		yosys -q -l $(BUILD_DIR)/elab/elab.log -c scripts/elab.tcl || { \
		status=$$?; \
		if [[ $$status == 124 ]]; then echo "elab: FAILED, over $(ELAB_TIMEOUT) s"; \
		else echo "elab: FAILED with status $$status (out of memory under $(ELAB_MEMORY_KB) KB, or a check failed)"; fi; \
		exit 1; }

# Top-level testbench, one build for every test
sim: $(SIM_BIN)

$(SIM_BIN): $(RTL_DEPS) $(TB_DEPS)
	@test -f $(TB_LIST) || { echo "sim: $(TB_LIST) is missing, the top-level testbench cannot be built"; exit 1; }
	@mkdir -p $(SIM_DIR)
	@echo "sim: building tb_top at $(SIM_BUILD) with Verilator, log in $(SIM_DIR)/build.log"
	@start=$$(date +%s); \
	if verilator $(VERILATOR_SIM_FLAGS) +define+KW_BUILD=$(SIM_BUILD) --top-module tb_top -Mdir $(SIM_DIR) -o Vtb_top \
		$(WAIVERS) -f $(FILE_LIST) -f $(TB_LIST) $(call c_sources,$(TB_LIST)) >$(SIM_DIR)/build.log 2>&1; then \
		echo "sim: built in $$(( $$(date +%s) - start )) s, $$(grep -c '^%Warning' $(SIM_DIR)/build.log || true) warnings"; \
	else \
		grep -E '^%Error|error:' $(SIM_DIR)/build.log | head -20; \
		echo "sim: build FAILED after $$(( $$(date +%s) - start )) s"; exit 1; \
	fi

# Unit testbenches, dv/unit/<name>/tb.f with top module tb_<name>. A pattern rule takes one stem,
# so each build is stamped by a file of fixed name beside its binary. The arbiter bench includes the
# merge model of dv/tb.
unit-%: $(BUILD_DIR)/unit/%/built ;

.PRECIOUS: $(BUILD_DIR)/unit/%/built

$(BUILD_DIR)/unit/%/built: $(RTL_DEPS) $$(wildcard dv/unit/$$*/*) $(wildcard dv/tb/*.svh)
	@test -f dv/unit/$*/tb.f || { echo "unit: dv/unit/$*/tb.f is missing"; exit 1; }
	@mkdir -p $(@D)
	@echo "unit: building tb_$*, log in $(@D)/build.log"
	@if verilator $(VERILATOR_SIM_FLAGS) --top-module tb_$* -Mdir $(@D) -o Vtb_$* \
		$(WAIVERS) -f dv/unit/$*/tb.f $(call c_sources,dv/unit/$*/tb.f) >$(@D)/build.log 2>&1; then \
		touch $@; echo "unit: tb_$* built"; \
	else \
		grep -E '^%Error|error:' $(@D)/build.log | head -20; \
		echo "unit: tb_$* build FAILED"; exit 1; \
	fi

test:
	@$(PYTHON) scripts/run_tests.py --build-dir $(BUILD_DIR) --sim-bin $(SIM_BIN) --jobs $(NPROC) \
		$(if $(TEST),--test $(TEST)) $(if $(SEED),--seed $(SEED))

# The targets at their full figures, outside CI
targets:
	@$(PYTHON) scripts/run_tests.py --list dv/tests/targets.txt --report --build-dir $(BUILD_DIR) \
		--sim-bin $(SIM_BIN) --jobs $(NPROC) --timeout 14400

# Line, branch and user coverage of the top-level tests
$(COV_BIN): $(RTL_DEPS) $(TB_DEPS)
	@mkdir -p $(@D)
	@echo "coverage: building tb_top at $(COV_BUILD) with line and user coverage at $(COV_OPT), log in $(@D)/build.log"
	@start=$$(date +%s); \
	if verilator $(subst OPT_FAST=$(SIM_OPT),OPT_FAST=$(COV_OPT),$(VERILATOR_SIM_FLAGS)) \
		--coverage-line --coverage-user +define+KW_BUILD=$(COV_BUILD) \
		--top-module tb_top -Mdir $(@D) -o Vtb_top \
		$(WAIVERS) -f $(FILE_LIST) -f $(TB_LIST) $(call c_sources,$(TB_LIST)) >$(@D)/build.log 2>&1; then \
		echo "coverage: built in $$(( $$(date +%s) - start )) s"; \
	else \
		grep -E '^%Error|error:' $(@D)/build.log | head -20; \
		echo "coverage: build FAILED after $$(( $$(date +%s) - start )) s"; exit 1; \
	fi

coverage: $(COV_BIN)
	@$(PYTHON) scripts/coverage.py --build-dir $(COV_DIR) --sim-bin $(COV_BIN) --jobs $(NPROC) \
		--exclusions $(COV_EXCLUSIONS) --build-name $(COV_BUILD)

coverage-ci: $(COV_BIN)
	@$(PYTHON) scripts/coverage.py --build-dir $(COV_DIR)/ci --list $(COV_CI_LIST) --sim-bin $(COV_BIN) \
		--jobs $(NPROC) --exclusions $(COV_EXCLUSIONS) --build-name $(COV_BUILD)

coverage-select: $(COV_BIN)
	@$(PYTHON) scripts/coverage.py --build-dir $(COV_DIR) --sim-bin $(COV_BIN) --jobs $(NPROC) \
		--exclusions $(COV_EXCLUSIONS) --build-name $(COV_BUILD) --select-into $(COV_CI_LIST)

# Proofs at the proof build, three solver runs at a time
FORMAL_JOBS ?= 3

formal:
	@$(PYTHON) dv/formal/run_proofs.py --build-dir $(BUILD_DIR)/formal --jobs $(FORMAL_JOBS)

# Mutants at the reduced build. Without MUTANT, every row goes into one guarded copy of the
# sources, built once and run with each row's +MUTANT=<id> (a row whose change is fixed at
# elaboration gets its own copy). MUTANT=<ids> builds each named row on its own copy, after an
# unmodified copy that fills the ccache the copies share.
MUTANT_JOBS ?= $(NPROC)

mutants:
	@$(PYTHON) scripts/mutants.py $(if $(MUTANT),run,guarded) --build-dir $(BUILD_DIR)/mutants \
		--jobs $(MUTANT_JOBS) $(MUTANT)

# Synthesis of every unit at the shipped size, or of one unit with UNIT=. The design is synthesized
# unit by unit with the crossing budgets of syn/kw.sdc, because the largest units already take
# ABC more than an hour on their own.
synth:
	@failed=""; \
	for unit in $(KW_UNITS); do \
		(ulimit -v $(SYNTH_MEMORY_KB); scripts/orfs.sh synth $$unit KW_CFG $(SYN_DIR)/$$unit) || failed="$$failed $$unit"; \
	done; \
	$(PYTHON) scripts/synth_table.py --syn-dir $(SYN_DIR) --out $(SYN_DIR)/table.md $(KW_UNITS) || failed="$$failed table"; \
	if [[ -n $$failed ]]; then echo "synth: FAILED:$$failed"; exit 1; fi

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: give UNIT=, one of $(KW_UNITS)"; exit 1; }
	@ulimit -v $(SYNTH_MEMORY_KB); scripts/orfs.sh synth $(UNIT) KW_CFG $(SYN_DIR)/$(UNIT)
	@$(PYTHON) scripts/synth_table.py --syn-dir $(SYN_DIR) $(UNIT)

# Layout of each unit (or one with UNIT=) at the layout build, with NUM_CORES router and placer
# threads. Every unit is run, and the target fails if any of them does. PNR_RESUME=1 continues a
# stopped layout after its last finished stage.
NUM_CORES ?= $(NPROC)
PNR_RESUME ?= 0
# Units past 40,000 cells at KW_CFG_PNR are laid out at a reduced layout build: kw_state at
# KW_CFG_PNR_STATE (two state words), kw_arbiter at KW_CFG_PNR_ARBITER (four filter entries), the
# others at KW_CFG_PNR_REDUCED
PNR_REDUCED_UNITS := kw_extract kw_instcam kw_feature kw_binner kw_node kw_tree
PNR_STATE_UNITS := kw_state
PNR_ARBITER_UNITS := kw_arbiter
layout_build = $(if $(filter $(1),$(PNR_REDUCED_UNITS)),KW_CFG_PNR_REDUCED,$(if \
	$(filter $(1),$(PNR_STATE_UNITS)),KW_CFG_PNR_STATE,$(if \
	$(filter $(1),$(PNR_ARBITER_UNITS)),KW_CFG_PNR_ARBITER,KW_CFG_PNR)))
PNR_UNITS := $(foreach unit,$(if $(UNIT),$(UNIT),$(KW_UNITS)),$(unit):$(call layout_build,$(unit)))

pnr:
	@failed=""; \
	for item in $(PNR_UNITS); do \
		unit=$${item%%:*}; build=$${item#*:}; \
		(ulimit -v $(SYNTH_MEMORY_KB); NUM_CORES=$(NUM_CORES) KW_PNR_RESUME=$(PNR_RESUME) scripts/orfs.sh pnr $$unit \
			$$build $(PNR_DIR)/$$unit) || \
			failed="$$failed $$unit"; \
	done; \
	if [[ -n $$failed ]]; then echo "pnr: FAILED:$$failed"; exit 1; fi

# Fan-out of every unit at the shipped build, from make synth-unit, against its layout build. A
# layout build whose figures are missing or come from other sources is synthesized first. The
# target fails on missing figures and on a driver that drives more loads at the shipped build than
# its signal does at the layout build.
FANOUT_UNITS := $(foreach unit,$(KW_UNITS),$(unit):$(call layout_build,$(unit)))

.PHONY: fanout
fanout:
	@failed=""; \
	for item in $(FANOUT_UNITS); do \
		unit=$${item%%:*}; build=$${item#*:}; \
		$(PYTHON) scripts/fanout_table.py check $(PNR_DIR)/$$unit $$unit $$build || \
			(ulimit -v $(SYNTH_MEMORY_KB); scripts/orfs.sh synth $$unit $$build $(PNR_DIR)/$$unit) || \
			failed="$$failed $$unit"; \
	done; \
	$(PYTHON) scripts/fanout_table.py table --syn-dir $(SYN_DIR) --layout-dir $(PNR_DIR) \
		--out $(SYN_DIR)/fanout.md $(FANOUT_UNITS) || failed="$$failed table"; \
	if [[ -n $$failed ]]; then echo "fanout: FAILED:$$failed"; exit 1; fi

# Gate-level check of the whole block at a reduced build. GLS_TESTS lists the top-level tests to
# run on the netlist as name:seed. The two-line tests run both lines with loss and FCS errors, and
# ab_reset resets in mid-traffic on both lines. No test that compares the state RAM is listed,
# because the netlist keeps no RAM array by name.
GLS_BUILD ?= KW_CFG_SMALL
GLS_TESTS ?= smoke:1 random:1 ab_reset:1 ab_swap:1

gls:
	@ulimit -v $(SYNTH_MEMORY_KB); GLS_TESTS="$(GLS_TESTS)" scripts/gls.sh $(GLS_BUILD) $(BUILD_DIR)/gls $(NPROC)

# The checks of make gls with the RTL of kw_top in place of the netlist: the same testbench build
# and tests in Verilator, and the reset check in Icarus on the RTL elaborated flat by Yosys.
gls-rtl:
	@GLS_TESTS="$(GLS_TESTS)" scripts/gls.sh $(GLS_BUILD) $(BUILD_DIR)/gls-rtl $(NPROC) rtl

clean:
	rm -rf $(BUILD_DIR)
