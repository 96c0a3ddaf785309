`verilator_config

// coverage counts the RTL only, and the testbench classes compile far faster without it
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
