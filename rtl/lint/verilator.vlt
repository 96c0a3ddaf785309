`verilator_config

// assertions name the asynchronous reset in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET

// package constants serve every build and the testbench, so one build leaves some unused
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/cfg/*.sv"

// the I/O-coherent port is not built yet: its inputs and the occupancy counts it
// consumes have no load in nhn_top
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/nhn_top.sv" -match "*s_axi_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/nhn_top.sv" -match "*_count*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/nhn_top.sv" -match "*pipe_pass*"
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/nhn_top.sv" -match "*io_req_credit_o*"
