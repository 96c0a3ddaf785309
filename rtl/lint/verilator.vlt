`verilator_config

// assertions name the asynchronous reset in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET

// package constants serve every build and the testbench, so one build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cfg/*.sv"

// the occupancy counts and the pass strobe are kept in nhn_top for the testbench's
// reports and have no load in the design
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/nhn_top.sv" -match "*_count*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/nhn_top.sv" -match "*pipe_pass*"
