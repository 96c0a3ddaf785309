# the wires of detailed routing leave an SF macro's write-data pin short of hold at the
# fast corner after the repair at global routing saw it pass, so hold is repaired again
# on the extracted wires and the new buffers are placed and routed
set_dont_use $::env(DONT_USE_CELLS)

# extracted wires
set spef $::env(RESULTS_DIR)/5_2_route_hold.spef
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $spef
read_spef $spef
file delete $spef

# hold repair and incremental routing
global_route -start_incremental
repair_timing -hold -hold_margin 5 -verbose
detailed_placement
global_route -end_incremental
detailed_route {*}$::all_args
