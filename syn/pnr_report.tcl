source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set out [open $::env(NHN_PNR_REPORT) w]

# wire parasitics of the routed layout
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]
set sta_recovery_removal_checks_enabled 1

# area and utilization
set block [ord::get_db_block]
set dbu [expr { double([$block getDbUnitsPerMicron]) }]
set std_cells 0
set std_area 0.0
set macro_count 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { [$master getWidth] * [$master getHeight] / ($dbu * $dbu) }]
  if { [$master isBlock] } {
    incr macro_count
    set macro_area [expr { $macro_area + $area }]
  } elseif { [$master getType] == "CORE" } {
    incr std_cells
    set std_area [expr { $std_area + $area }]
  }
}
set core [$block getCoreArea]
set core_area [expr { [$core dx] * [$core dy] / ($dbu * $dbu) }]
set die [$block getDieArea]
set die_area [expr { [$die dx] * [$die dy] / ($dbu * $dbu) }]
puts $out "cells $std_cells"
puts $out [format "std_area %.1f" $std_area]
puts $out "macros $macro_count"
puts $out [format "macro_area %.1f" $macro_area]
puts $out [format "core_area %.1f" $core_area]
puts $out [format "die_area %.1f" $die_area]
puts $out [format "utilization %.1f" [expr { 100.0 * ($std_area + $macro_area) / $core_area }]]

# a signal net with two or more pins and no wire is unrouted
set nets 0
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  if { [$net getITermCount] + [$net getBTermCount] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out "routed_nets [expr { $nets - $unrouted }]"
puts $out "unrouted_nets $unrouted"

# setup and hold at each corner, reset recovery and removal included
puts $out [format "period %.1f" [get_property [get_clocks core_clock] period]]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    # a path found here is freed by the next search, so its names are taken at once
    set worst ""
    foreach path [find_timing_paths -corner $corner -path_delay $delay -group_path_count 1 \
                    -endpoint_path_count 1] {
      set slack [get_property $path slack]
      if { $worst == "" || $slack < $worst } {
        set worst $slack
        set start [get_full_name [get_property $path startpoint]]
        set end [get_full_name [get_property $path endpoint]]
      }
    }
    set failing 0
    foreach path [find_timing_paths -corner $corner -path_delay $delay \
                    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0.0] {
      if { [get_property $path slack] < 0.0 } {
        incr failing
      }
    }
    if { $worst != "" } {
      puts $out [format "slack %s %s %.1f %d" $corner $check $worst $failing]
      puts $out [format "path %s %s %s %s" $corner $check $start $end]
    }
  }
}
close $out
