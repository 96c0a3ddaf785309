current_design $::env(DESIGN_NAME)

set clk_name core_clock
set clk_period 2222
set io_max [expr {$clk_period * 0.30}]
set io_min [expr {$clk_period * 0.05}]

create_clock -name $clk_name -period $clk_period [get_ports clk_i]

# A unit whose clock tree reaches its registers late (syn/config.mk) times its inputs from a
# copy of the clock that reaches the launching registers NHN_IO_LATENCY ps late, as the tree
# around it would, for setup and for hold alike.
set input_clock $clk_name
if { [info exists ::env(NHN_IO_LATENCY)] && $::env(NHN_IO_LATENCY) > 0 } {
  set input_clock ${clk_name}_inputs
  create_clock -name $input_clock -period $clk_period
  set_clock_latency -source $::env(NHN_IO_LATENCY) [get_clocks $input_clock]
}

# every port, the reset included, is timed against the clock with separate bounds
set_input_delay -max $io_max -clock $input_clock [all_inputs -no_clocks]
set_input_delay -min $io_min -clock $input_clock [all_inputs -no_clocks]
set_output_delay -max $io_max -clock $clk_name [all_outputs]

# An output must hold its value until io_min after the edge, because that is what every
# input assumes of the unit driving it.
set_output_delay -min [expr {-$io_min}] -clock $clk_name [all_outputs]

# a port is driven by, or drives, a buffer of the neighbouring unit over a short wire
set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.0 [all_outputs]
