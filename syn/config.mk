export PLATFORM = asap7

NHN_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
NHN_BUILD ?= large
NHN_UNIT ?= nhn_top
export DESIGN_NAME = $(NHN_UNIT)
export DESIGN_NICKNAME = nhn_$(NHN_BUILD)$(patsubst nhn_%,_%,$(filter-out nhn_top,$(NHN_UNIT)))

# same sources as the simulation file lists, with the build's configuration package first
export VERILOG_FILES = $(NHN_ROOT)/rtl/cfg/$(NHN_BUILD)/nhn_cfg_pkg.sv \
  $(addprefix $(NHN_ROOT)/,$(shell grep -v '^[-+]' $(NHN_ROOT)/rtl/nhn_common.f))
export VERILOG_INCLUDE_DIRS = $(NHN_ROOT)/rtl/include
export VERILOG_DEFINES = -D NHN_ASAP7_MACROS
export SDC_FILE = $(NHN_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# each unit is mapped on its own, because one ABC run over the flat large build does not finish
export SYNTH_HIERARCHICAL = 1
# the reduced build is small enough for one ABC run, which gives fewer cells than a mapping by unit
ifeq ($(NHN_BUILD),pnr)
export SYNTH_HIERARCHICAL = 0
endif
export ADDER_MAP_FILE :=

# snoop-filter ways and data-buffer columns map to the platform's macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib
export GDS_ALLOW_EMPTY = fake.*

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# the SF macro is 166.6 um tall, so the unit that holds it gets a core wide enough to take it
ifeq ($(NHN_UNIT),nhn_req_pipe)
export CORE_UTILIZATION = 20
# the macro pins sit on M4 along one short edge, so a wider halo keeps cells off their access tracks
export MACRO_PLACE_HALO = 10 10
endif
