SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILDS ?= large small pnr
LINT_BUILDS ?= large small formal pnr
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
# files its fault changes. Every file includes the header of the model class, so a fault must
# leave that class as it was. DFG and expression lifting are off because their temporaries are
# class members whose names and places shift with any change in the design, and
# dv/tb/bench.vlt keeps registers that nothing reads.
TEST_SIM_FLAGS := $(VERILATOR_SIM_FLAGS) -fno-dfg -fno-lift-expr --output-groups 0 --output-split 5000 \
	--output-split-cfuncs 1000 --coverage-line --coverage-user \
	$(if $(shell command -v ccache),-MAKEFLAGS OBJCACHE=ccache)
TEST_EXTRA_FILES := dv/tb/bench.vlt dv/cover/coverage.vlt $(wildcard dv/cover/*.sv)
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_MAXSIZE ?= 1G
export CCACHE_BASEDIR ?= $(CURDIR)
TEST_ENV = BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) VERILATOR="$(VERILATOR)" \
	VERILATOR_SIM_FLAGS="$(TEST_SIM_FLAGS)" EXTRA_FILES="$(TEST_EXTRA_FILES)"

.PHONY: help lint elab test regress coverage formal formal-deep formal-prove formal-one-active formal-bounds model mutants synth pnr gls-netlist gls gls-x clean

help:
	@echo "targets: lint elab test regress coverage formal formal-deep formal-prove formal-one-active formal-bounds model mutants synth pnr gls gls-x clean"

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

# the cover tasks and the proof to the depth of the deepest event, outside CI
formal-deep:
	@BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) FORMAL_TASKS="cover cover_chain deep" FORMAL_SIM=no \
	  scripts/formal.sh

# k-induction of one_active and the invariants, outside CI
formal-prove:
	@BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) FORMAL_TASKS="prove" FORMAL_SIM=no scripts/formal.sh

# one_active on the request pipeline and the trackers alone, outside CI
formal-one-active:
	@BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) FORMAL_SBY=formal/nhn_formal_pipe.sby \
	  FORMAL_TASKS="one_active rule_offer rule_walk" FORMAL_SIM=no scripts/formal.sh

# k-induction of each progress property alone, and the I/O cover events, outside CI
FORMAL_BOUND_TASKS := bound_pass bound_visit bound_reentry bound_park bound_chain bound_exec \
	bound_admit bound_deliver bound_promote bound_gap cover_io

formal-bounds:
	@BUILD_DIR=$(BUILD_DIR) JOBS=$(JOBS) FORMAL_TASKS="$(FORMAL_BOUND_TASKS)" FORMAL_SIM=no \
	  scripts/formal.sh

# MODEL_CONFIG=full checks the protocol model at its full size, which runs for hours (doc/models.rst)
model:
	@scripts/run_models.sh $(BUILD_DIR)/model

mutants:
	@$(TEST_ENV) scripts/mutants_run.sh $(MUTANTS_ARGS)

SYNTH_BUILDS ?= large small
SYNTH_WORK := $(abspath $(BUILD_DIR))/synth
# a unit synthesized alone (NHN_UNIT) gets the flow's design name nhn_<build>_<unit>
SYNTH_UNIT := $(or $(NHN_UNIT),nhn_top)
SYNTH_SUFFIX := $(patsubst nhn_%,_%,$(filter-out nhn_top,$(SYNTH_UNIT)))
SYNTH_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  NHN_ROOT=$(CURDIR) WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(JOBS)

# flow synthesis of each build, then area, macros and timing of its netlist at the slow corner
synth:
	@test -n "$(FLOW_HOME)" || { echo "FAIL synth: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(SYNTH_WORK)
	@failed=0; \
	for build in $(SYNTH_BUILDS); do \
	  log=$(SYNTH_WORK)/$${build}$(SYNTH_SUFFIX); \
	  report=$(SYNTH_WORK)/$${build}$(SYNTH_SUFFIX)-report.txt; \
	  rm -f $$report; \
	  echo "synth $$build"; \
	  $(SYNTH_FLOW) NHN_BUILD=$$build synth >$$log-synth.log 2>&1 \
	    || { echo "FAIL synth $$build: flow synthesis, see $$log-synth.log"; failed=1; continue; }; \
	  $(SYNTH_FLOW) NHN_BUILD=$$build NHN_TIMING_REPORT=$$report RUN_SCRIPT=$(CURDIR)/syn/timing.tcl \
	    run >$$log-timing.log 2>&1 \
	    || { echo "FAIL synth $$build: timing, see $$log-timing.log"; failed=1; continue; }; \
	  python3 scripts/synth_report.py $$build $(SYNTH_UNIT) rtl/cfg/$$build/nhn_cfg_pkg.sv $$report \
	    $(SYNTH_WORK)/reports/asap7/nhn_$${build}$(SYNTH_SUFFIX)/base/synth_stat.txt || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "synth failed"; exit 1; fi

PNR_BUILD ?= pnr
PNR_UNITS ?= nhn_req_pipe nhn_ctrl nhn_rsp_in nhn_rsp_out nhn_snoop nhn_ingress nhn_trackers \
  nhn_mem_port nhn_io_port nhn_data_path
PNR_WORK := $(abspath $(BUILD_DIR))/pnr
PNR_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  NHN_ROOT=$(CURDIR) NHN_BUILD=$(PNR_BUILD) WORK_HOME=$(PNR_WORK) NUM_CORES=$(JOBS)

# layout of each unit of the reduced build, then routing, DRC and both corners of each
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FAIL pnr: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@failed=0; \
	for unit in $(PNR_UNITS); do \
	  name=$${unit#nhn_}; \
	  log=$(PNR_WORK)/$$name; \
	  report=$(PNR_WORK)/$$name-report.txt; \
	  rm -f $$report; \
	  echo "pnr $$unit"; \
	  $(PNR_FLOW) NHN_UNIT=$$unit finish >$$log-flow.log 2>&1 \
	    || { echo "FAIL pnr $$unit: flow, see $$log-flow.log"; failed=1; continue; }; \
	  $(PNR_FLOW) NHN_UNIT=$$unit NHN_PNR_REPORT=$$report RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl \
	    run >$$log-report.log 2>&1 \
	    || { echo "FAIL pnr $$unit: report, see $$log-report.log"; failed=1; continue; }; \
	  python3 scripts/pnr_report.py $$unit $$report \
	    $(PNR_WORK)/logs/asap7/nhn_$(PNR_BUILD)_$$name/base/5_2_route.json || failed=1; \
	done; \
	if [ $$failed -ne 0 ]; then echo "pnr failed"; exit 1; fi
	@echo "pnr passed"

GLS_WORK := $(abspath $(BUILD_DIR))/gls
GLS_NETLIST = $(PNR_WORK)/results/asap7/nhn_$(PNR_BUILD)/base/1_2_yosys.v
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
GLS_VERILATOR_CELLS = $(filter-out %/asap7sc7p5t_SEQ_RVT_TT_220101.v,$(GLS_CELLS)) dv/gls/asap7sc7p5t_seq.sv
GLS_PACKAGES = +incdir+rtl/include rtl/cfg/$(PNR_BUILD)/nhn_cfg_pkg.sv \
  $(filter rtl/pkg/%,$(shell cat rtl/nhn_common.f))
GLS_TEST ?= smoke

gls-netlist:
	@test -n "$(FLOW_HOME)" || { echo "FAIL gls: FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }
	@mkdir -p $(GLS_WORK)
	@$(PNR_FLOW) synth >$(GLS_WORK)/synth.log 2>&1 \
	  || { echo "FAIL gls: flow synthesis of $(PNR_BUILD), see $(GLS_WORK)/synth.log"; exit 1; }

# One top-level test on the synthesized netlist of the reduced build. The cells are inlined,
# because as modules the 88,000 instances each get an object and a scope, which adds about 70
# symbol-table files to the build. All the C++ is compiled without optimisation.
gls: gls-netlist
	@echo "gls $(PNR_BUILD) $(GLS_TEST)"
	@rm -rf $(GLS_WORK)/obj
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_GLOBAL=-O0 \
	  --output-split 20000 -DNHN_GATE_LEVEL -Wno-SPECIFYIGN -j $(JOBS) \
	  -Mdir $(GLS_WORK)/obj -o sim $(GLS_VERILATOR_CELLS) dv/gls/fakeram7_2048x39.sv $(GLS_NETLIST) \
	  $(GLS_PACKAGES) -f dv/tb/tb.f --top-module nhn_tb_top >$(GLS_WORK)/compile.log 2>&1 \
	  || { echo "FAIL gls: build, see $(GLS_WORK)/compile.log"; exit 1; }
	@$(GLS_WORK)/obj/sim +TEST=$(GLS_TEST) +SEED=1 +verilator+seed+1 +verilator+rand+reset+2 \
	  >$(GLS_WORK)/$(GLS_TEST).log 2>&1 || true
	@grep -q "^TEST $(GLS_TEST) PASSED" $(GLS_WORK)/$(GLS_TEST).log \
	  || { echo "FAIL gls $(GLS_TEST), see $(GLS_WORK)/$(GLS_TEST).log"; exit 1; }
	@echo "gls passed"

# the same netlist from X in Icarus, through reset, with every control output checked
gls-x: gls-netlist
	@echo "gls-x $(PNR_BUILD)"
	@iverilog -g2012 -o $(GLS_WORK)/x.vvp -s nhn_gls_x_tb $(GLS_CELLS) dv/gls/fakeram7_2048x39.sv \
	  $(GLS_NETLIST) rtl/cfg/$(PNR_BUILD)/nhn_cfg_pkg.sv dv/gls/nhn_gls_x_tb.sv \
	  >$(GLS_WORK)/x-compile.log 2>&1 \
	  || { echo "FAIL gls-x: build, see $(GLS_WORK)/x-compile.log"; exit 1; }
	@vvp -n $(GLS_WORK)/x.vvp >$(GLS_WORK)/x.log 2>&1 || true
	@grep -q "^TEST gls_x PASSED" $(GLS_WORK)/x.log \
	  || { echo "FAIL gls-x, see $(GLS_WORK)/x.log"; exit 1; }
	@echo "gls-x passed"

clean:
	rm -rf $(BUILD_DIR)
