current_design $::env(DESIGN_NAME)

set clk_name core_clock
set clk_period 2222
set io_max [expr {$clk_period * 0.30}]
set io_min [expr {$clk_period * 0.05}]

create_clock -name $clk_name -period $clk_period [get_ports clk_i]

# A unit whose clock tree reaches its registers later than the minimum input delay times
# its inputs for hold from a copy of the clock that reaches the launching registers
# NHN_IO_HOLD_LATENCY ps late, as the tree around it would (syn/config.mk). Setup is
# still timed from the ideal edge.
set input_clock $clk_name
if { [info exists ::env(NHN_IO_HOLD_LATENCY)] && $::env(NHN_IO_HOLD_LATENCY) > 0 } {
  set input_clock ${clk_name}_inputs
  create_clock -name $input_clock -period $clk_period
  set_clock_latency -source -min $::env(NHN_IO_HOLD_LATENCY) [get_clocks $input_clock]
  set_clock_latency -source -max 0 [get_clocks $input_clock]
}

# every port, the reset included, is timed against the clock with separate bounds
set_input_delay -max $io_max -clock $input_clock [all_inputs -no_clocks]
set_input_delay -min $io_min -clock $input_clock [all_inputs -no_clocks]
set_output_delay -max $io_max -clock $clk_name [all_outputs]
set_output_delay -min $io_min -clock $clk_name [all_outputs]
