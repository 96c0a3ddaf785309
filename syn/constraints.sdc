current_design $::env(DESIGN_NAME)

set clk_name core_clock
set clk_period 2222
set io_max [expr {$clk_period * 0.30}]
set io_min [expr {$clk_period * 0.05}]

create_clock -name $clk_name -period $clk_period [get_ports clk_i]

# every port, the reset included, is timed against the one clock with separate bounds
set_input_delay -max $io_max -clock $clk_name [all_inputs -no_clocks]
set_input_delay -min $io_min -clock $clk_name [all_inputs -no_clocks]
set_output_delay -max $io_max -clock $clk_name [all_outputs]
set_output_delay -min $io_min -clock $clk_name [all_outputs]
