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
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	-Wno-TIMESCALEMOD --x-assign unique --x-initial unique -O2 -CFLAGS -O1 -j $(JOBS)

.PHONY: help lint elab test coverage formal model mutants synth clean

help:
	@echo "targets: lint elab test coverage formal model mutants synth clean"

lint:
	@failed=0; \
	for build in $(LINT_BUILDS); do \
	  echo "lint verilator $$build"; \
	  $(VERILATOR) --lint-only -Wall $(VLT_WAIVERS) -f rtl/nhn_$$build.f --top-module nhn_top \
	    || failed=1; \
	  echo "lint slang $$build"; \
	  $(SLANG) -q --error-limit=50 -f rtl/nhn_$$build.f --top nhn_top || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "lint failed"; exit 1; fi
	@echo "lint passed"

elab:
	@mkdir -p $(BUILD_DIR)/elab
	@failed=0; \
	for build in $(BUILDS); do \
	  echo "elab $$build"; \
	  $(YOSYS) -q -l $(BUILD_DIR)/elab/$$build.log \
	    -p "read_slang -DSYNTHESIS -f rtl/nhn_$$build.f --top nhn_top; \
	        hierarchy -check -top nhn_top; proc; \
	        check -assert -nolatches; \
	        select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	        write_rtlil $(BUILD_DIR)/elab/$$build.il" \
	    || { echo "elab $$build failed, see $(BUILD_DIR)/elab/$$build.log"; failed=1; continue; }; \
	  python3 scripts/undriven.py $(BUILD_DIR)/elab/$$build.il || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "elab failed"; exit 1; fi
	@echo "elab passed"

test:
	@BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) VERILATOR="$(VERILATOR)" SIM_PRUNE=$(SIM_PRUNE) \
	  VERILATOR_SIM_FLAGS="$(VERILATOR_SIM_FLAGS)" scripts/run_tests.sh

coverage:
	@BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) VERILATOR="$(VERILATOR)" \
	  VERILATOR_SIM_FLAGS="$(VERILATOR_SIM_FLAGS)" scripts/coverage.sh

formal:
	@BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) VERILATOR="$(VERILATOR)" \
	  VERILATOR_SIM_FLAGS="$(VERILATOR_SIM_FLAGS)" scripts/formal.sh

model:
	@scripts/run_models.sh $(BUILD_DIR)/model

mutants:
	@BUILD_DIR=$(BUILD_DIR) scripts/mutants_run.sh $(MUTANTS_ARGS)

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
