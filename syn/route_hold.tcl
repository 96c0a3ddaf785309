# The wires of detailed routing can leave an SF macro's write-data pin short of hold at the
# fast corner after the repair at global routing saw it pass. Hold is therefore checked on
# the extracted wires and repaired, with the new buffers placed and routed, until it is met
# or three repairs have been made.
set_dont_use $::env(DONT_USE_CELLS)
define_process_corner -ext_model_index 0 X
set spef $::env(RESULTS_DIR)/5_2_route_hold.spef

proc read_routed_wires { spef } {
  extract_parasitics -ext_model_file $::env(RCX_RULES)
  write_spef $spef
  read_spef $spef
  file delete $spef
}

read_routed_wires $spef
for { set pass 0 } { $pass < 3 && [worst_slack -min] < 0.0 } { incr pass } {
  puts "hold repair after routing, pass [expr { $pass + 1 }], worst hold slack [worst_slack -min]"
  global_route -start_incremental
  repair_timing -hold -hold_margin 5 -verbose
  detailed_placement
  global_route -end_incremental
  detailed_route {*}$::all_args
  read_routed_wires $spef
}
puts "hold after routing, worst slack [worst_slack -min]"
