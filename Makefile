SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILDS ?= large small
LINT_BUILDS ?= large small formal
BUILD_DIR ?= build
JOBS ?= 2
SIM_PRUNE ?= no
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

VLT_WAIVERS := rtl/lint/verilator.vlt
# the run-once code, which registers every coverage point, is compiled without optimisation,
# because at -O1 one such file can take many minutes
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	-Wno-TIMESCALEMOD --x-assign unique --x-initial unique -O2 \
	-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0

# The benches of make test are also the coverage builds and the mutants' builds. Their C++
# is split into small files and compiled under ccache, so that a mutant recompiles only the
# files its fault changes.
TEST_SIM_FLAGS := $(VERILATOR_SIM_FLAGS) --output-groups 0 --output-split 5000 --output-split-cfuncs 1000 \
	--coverage-line --coverage-user $(if $(shell command -v ccache),-MAKEFLAGS OBJCACHE=ccache)
TEST_EXTRA_FILES := dv/cover/coverage.vlt $(wildcard dv/cover/*.sv)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_MAXSIZE ?= 1G
export CCACHE_BASEDIR ?= $(CURDIR)
TEST_ENV = BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) VERILATOR="$(VERILATOR)" \
	VERILATOR_SIM_FLAGS="$(TEST_SIM_FLAGS)" EXTRA_FILES="$(TEST_EXTRA_FILES)"

.PHONY: help lint elab test regress coverage formal formal-deep model mutants synth clean

help:
	@echo "targets: lint elab test regress coverage formal formal-deep model mutants synth clean"

# each build is linted and elaborated as its own job
lint:
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O \
	  $(foreach build,$(LINT_BUILDS),lint-verilator-$(build) lint-slang-$(build)) \
	  || { echo "lint failed"; exit 1; }
	@echo "lint passed"

lint-verilator-%:
	@echo "lint verilator $*"
	@$(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) -f rtl/nhn_$*.f --top-module nhn_top

lint-slang-%:
	@echo "lint slang $*"
	@$(SLANG) -q --error-limit=50 -f rtl/nhn_$*.f --top nhn_top

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O $(foreach build,$(BUILDS),elab-$(build)) \
	  || { echo "elab failed"; exit 1; }
	@echo "elab passed"

elab-%:
	@echo "elab $*"
	@$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log \
	  -p "read_slang -DSYNTHESIS -f rtl/nhn_$*.f --top nhn_top; \
	      hierarchy -check -top nhn_top; proc; \
	      check -assert -nolatches; \
	      select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	      write_rtlil $(BUILD_DIR)/elab/$*.il" \
	  || { echo "elab $* failed, see $(BUILD_DIR)/elab/$*.log"; exit 1; }
	@python3 scripts/undriven.py $(BUILD_DIR)/elab/$*.il

test:
	@$(TEST_ENV) SIM_PRUNE=$(SIM_PRUNE) scripts/run_tests.sh

# the random tests on REGRESS_SEEDS seeds each, not part of CI
regress:
	@$(TEST_ENV) scripts/run_tests.sh --regress

coverage:
	@$(TEST_ENV) scripts/coverage.sh

formal:
	@BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) VERILATOR="$(VERILATOR)" \
	  VERILATOR_SIM_FLAGS="$(VERILATOR_SIM_FLAGS) -j $(JOBS)" scripts/formal.sh

# the cover task and the proof to the depth of its deepest event, outside CI
formal-deep:
	@BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) FORMAL_TASKS="cover deep" FORMAL_SIM=no scripts/formal.sh

model:
	@scripts/run_models.sh $(BUILD_DIR)/model

mutants:
	@$(TEST_ENV) scripts/mutants_run.sh $(MUTANTS_ARGS)

SYNTH_BUILDS ?= large small
SYNTH_WORK := $(abspath $(BUILD_DIR))/synth
SYNTH_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  NHN_ROOT=$(CURDIR) WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(JOBS)

# flow synthesis of each build, then area, macros and timing of its netlist at the slow corner
synth:
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(SYNTH_WORK)
	@failed=0; \
	for build in $(SYNTH_BUILDS); do \
	  log=$(SYNTH_WORK)/$$build; \
	  report=$(SYNTH_WORK)/$$build-report.txt; \
	  rm -f $$report; \
	  echo "synth $$build"; \
	  $(SYNTH_FLOW) NHN_BUILD=$$build synth >$$log-synth.log 2>&1 \
	    || { echo "FAIL synth $$build: flow synthesis, see $$log-synth.log"; failed=1; continue; }; \
	  $(SYNTH_FLOW) NHN_BUILD=$$build NHN_TIMING_REPORT=$$report RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	    run >$$log-timing.log 2>&1 \
	    || { echo "FAIL synth $$build: timing, see $$log-timing.log"; failed=1; continue; }; \
	  python3 scripts/synth_report.py $$build rtl/cfg/$$build/nhn_cfg_pkg.sv $$report || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "synth failed"; exit 1; fi

clean:
	rm -rf $(BUILD_DIR)
