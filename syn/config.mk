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

# A unit laid out alone carries every port on its die edge. Its core is sized from its
# cells at CORE_UTILIZATION, or larger where its ports need more edge than that gives, at
# NHN_PORT_EDGE um of die perimeter per port (syn/floorplan.tcl), which keeps the ports
# to 40% of the pin slots at the placer's two-track spacing. Cells are spread to
# PLACE_DENSITY, because the first routing pass of nhn_trackers at 0.60 left 2,831
# violations, nearly all of them on M2 and M3.
export CORE_UTILIZATION = 30
export NHN_PORT_EDGE = 0.24
export PRE_FLOORPLAN_TCL = $(NHN_ROOT)/syn/floorplan.tcl
export PLACE_DENSITY = 0.45

# Hold is repaired with 20 ps to spare, because detailed routing left outputs of nhn_rsp_in
# 2.3 ps short of the fast-corner hold limit after the repair at global routing found none.
export HOLD_SLACK_MARGIN = 20
export MACRO_PLACE_HALO = 2 2

# The SF macros are 20.33 x 166.6 um with every pin on M4 along one long edge. They stand
# against the left and right edges of the core, facing each other (syn/macro_place.tcl),
# with the logic between them and above. No port is placed on the die edge beside a macro,
# because the macro blocks M1 to M4 there.
ifeq ($(NHN_UNIT),nhn_req_pipe)
export CORE_UTILIZATION :=
export DIE_AREA = 0 0 92.016 199.8
export CORE_AREA = 1.08 1.08 90.936 198.72
export MACRO_PLACEMENT_TCL = $(NHN_ROOT)/syn/macro_place.tcl
export MACRO_PLACE_HALO = 4 4
export PLACE_PINS_ARGS = -exclude left:0-172 -exclude right:0-172 -exclude bottom:0-26 -exclude bottom:66-93
# Its clock tree reaches the registers behind its inputs late, and the 20 ps hold margin
# needs more buffers than the resizer allows, so hold is repaired to zero slack before
# routing and again on the extracted wires after it (syn/route_hold.tcl).
export HOLD_SLACK_MARGIN = 0
export POST_DETAIL_ROUTE_TCL = $(NHN_ROOT)/syn/route_hold.tcl
endif

# At the fast corner the clock tree of nhn_data_path reaches its registers about 240 ps
# after the clock port, later than the 111 ps minimum input delay, and hold repair at its
# inputs ran out of buffers (7,110 inserted, -180 ps left at 3,191 endpoints). The
# registers that drive its inputs sit on the same late tree in a chip, so its inputs are
# timed from a clock that reaches them 200 ps late.
ifeq ($(NHN_UNIT),nhn_data_path)
export NHN_IO_LATENCY = 200
endif

# ABC maps the builds of make synth for the period less the wire allowance they are timed with
# (syn/timing.tcl), because against the whole period it trades the paths that fail there for
# area. The layouts of the pnr build time their own wires and keep the period.
ifneq ($(NHN_BUILD),pnr)
export ABC_CLOCK_PERIOD_IN_PS = 1872
endif
