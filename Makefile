SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILDS ?= large small
LINT_BUILDS ?= large small formal
BUILD_DIR ?= build
JOBS ?= 2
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
	@BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) VERILATOR="$(VERILATOR)" \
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

SYNTH_BUILD ?= large
SYNTH_WORK := $(abspath $(BUILD_DIR))/synth

# OpenROAD flow synthesis of one build, then the snoop-filter storage counted from its macros
synth:
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@$(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  NHN_ROOT=$(CURDIR) NHN_BUILD=$(SYNTH_BUILD) WORK_HOME=$(SYNTH_WORK) synth
	@python3 scripts/synth_report.py $(SYNTH_BUILD) \
	  $(SYNTH_WORK)/results/asap7/nhn_$(SYNTH_BUILD)/base/1_synth.v \
	  $(SYNTH_WORK)/reports/asap7/nhn_$(SYNTH_BUILD)/base/synth_stat.txt

clean:
	rm -rf $(BUILD_DIR)
