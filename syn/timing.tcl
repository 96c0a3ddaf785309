source $::env(SCRIPTS_DIR)/load.tcl
set design [expr { [info exists ::env(NHN_TIMING_DESIGN)] ? $::env(NHN_TIMING_DESIGN) : "1_synth" }]
load_design $design.odb $design.sdc

set report_file $::env(NHN_TIMING_REPORT)
set path_count 20
set out [open $report_file w]

# a pin name is the kept hierarchy, then the cell with its flattened path, then the pin
proc unit_of { name } {
  if { [string first "/" $name] < 0 } {
    regsub {\[[0-9]+\]$} $name "" port
    return "port:$port"
  }
  set units [list]
  foreach part [lrange [split [file dirname $name] "/."] 0 end-1] {
    if { [string match "u_*" $part] } {
      lappend units $part
    }
  }
  if { [llength $units] == 0 } {
    return "top"
  }
  return [join $units "/"]
}

proc pin_owner { pin } {
  set name [get_full_name $pin]
  if { [string first "/" $name] < 0 } {
    return $name
  }
  return [join [lrange [split $name "/"] 0 end-1] "/"]
}

# area and cells from the database
set block [ord::get_db_block]
set std_cells 0
set std_area 0.0
set macro_count 0
set macro_area 0.0
array set macro_kinds {}
array set sf_kinds {}
set dbu [expr { double([$block getDbUnitsPerMicron]) }]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr { [$master getWidth] * [$master getHeight] / ($dbu * $dbu) }]
  if { [$master isBlock] } {
    incr macro_count
    set macro_area [expr { $macro_area + $area }]
    set kind [$master getName]
    if { [info exists macro_kinds($kind)] } {
      incr macro_kinds($kind)
    } else {
      set macro_kinds($kind) 1
    }
    if { [string match {*u_sf_array[./]*} [$inst getName]] } {
      if { [info exists sf_kinds($kind)] } {
        incr sf_kinds($kind)
      } else {
        set sf_kinds($kind) 1
      }
    }
  } else {
    incr std_cells
    set std_area [expr { $std_area + $area }]
  }
}
puts $out "cells $std_cells"
puts $out [format "std_area %.1f" $std_area]
puts $out "macros $macro_count"
puts $out [format "macro_area %.1f" $macro_area]
foreach kind [lsort [array names macro_kinds]] {
  puts $out "macro $kind $macro_kinds($kind)"
}
foreach kind [lsort [array names sf_kinds]] {
  puts $out "sf_macro $kind $sf_kinds($kind)"
}

# resets are unbuffered until placement, so only data pins are timed before it
set_false_path -from [get_ports rst_ni]
set sta_recovery_removal_checks_enabled 0

# Setup is checked with an uncertainty for the wires and clock tree that this netlist lacks.
# It is the largest loss of worst slack from floorplan to routed layout among the units of
# the pnr build (nhn_data_path, doc/results.rst). NHN_WIRE_ALLOWANCE=0 times without it.
set wire_allowance 350.0
if { [info exists ::env(NHN_WIRE_ALLOWANCE)] } {
  set wire_allowance $::env(NHN_WIRE_ALLOWANCE)
}
set_clock_uncertainty -setup $wire_allowance [get_clocks core_clock]

# high-fanout nets get the buffer trees that the flow would otherwise add after placement
repair_design -pre_placement
puts $out "buffers [expr { [llength [[ord::get_db_block] getInsts]] - $std_cells - $macro_count }]"

# every flop must be on the clock, or its paths would drop out of the figures unseen
puts $out "registers [llength [all_registers -edge_triggered]]"
puts $out "clocked_registers [llength [all_registers -edge_triggered -clock core_clock]]"

# setup at the slow corner, in picoseconds
set wns [sta::time_sta_ui [sta::worst_slack_cmd max]]
set tns [sta::time_sta_ui [sta::total_negative_slack_cmd max]]
set failing [sta::endpoint_violation_count max]
puts $out [format "period %.1f" [get_property [get_clocks core_clock] period]]
puts $out [format "wns %.1f" [expr { min($wns, 0.0) }]]
puts $out [format "tns %.1f" $tns]
puts $out "failing_endpoints $failing"
puts $out [format "wire_allowance %.1f" $wire_allowance]

# register to register, the SF and data-buffer macros counted as registers
set internal [all_registers -edge_triggered]
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend internal [get_cells [$inst getName]]
  }
}
set wns_internal ""
foreach path [find_timing_paths -from $internal -to $internal -path_delay max \
                -group_path_count 1 -endpoint_path_count 1] {
  set wns_internal [get_property $path slack]
}
if { $wns_internal != "" } {
  puts $out [format "wns_internal %.1f" $wns_internal]
}

proc put_path { out label path } {
  set units [list]
  set cells [list]
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    set unit [unit_of [get_full_name $pin]]
    if { [lindex $units end] != $unit } {
      lappend units $unit
    }
    set owner [pin_owner $pin]
    if { [lindex $cells end] != $owner } {
      lappend cells $owner
    }
  }
  puts $out [format "path %s %.1f %d %s %s %s" $label [get_property $path slack] \
    [expr { [llength $cells] - 1 }] [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]] [join $units ">"]]
}

# failing endpoints by unit, with the worst path into each
array set unit_path {}
array set unit_count {}
foreach path [find_timing_paths -path_delay max -group_path_count 1000000 \
                -endpoint_path_count 1 -slack_max 0.0] {
  set unit [unit_of [get_full_name [get_property $path endpoint]]]
  if { ![info exists unit_path($unit)] ||
       [get_property $path slack] < [get_property $unit_path($unit) slack] } {
    set unit_path($unit) $path
  }
  incr unit_count($unit)
}
foreach unit [lsort [array names unit_path]] {
  puts $out [format "unit %s %.1f %d" $unit [get_property $unit_path($unit) slack] \
    $unit_count($unit)]
  put_path $out $unit $unit_path($unit)
}

# worst paths overall
set index 0
foreach path [find_timing_paths -path_delay max -group_path_count $path_count \
                -endpoint_path_count 1 -sort_by_slack] {
  incr index
  put_path $out $index $path
}
close $out
