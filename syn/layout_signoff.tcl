# Worst setup and hold slack per corner and clock, and the counts that sign-off
# reads, in one report beside the flow's own.

# The search gives one path per path group, and the crossings into a clock form a
# group of their own beside that clock's, so the worst of all groups is taken.
proc worst_slack {corner clock delay} {
  set paths [find_timing_paths -path_delay $delay -corner $corner -to [get_clocks $clock] \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $paths] == 0} {
    return none
  }
  set worst [get_property [lindex $paths 0] slack]
  foreach path $paths {
    set worst [expr {min($worst, [get_property $path slack])}]
  }
  return [format %.1f $worst]
}

set handle [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# SLACK
puts $handle "section slack"
foreach corner $::env(CORNERS) {
  foreach clock [all_clocks] {
    set name [get_name $clock]
    puts $handle [format "slack %s %s %.0f %s %s" $corner $name [get_property $clock period] \
      [worst_slack $corner $name max] [worst_slack $corner $name min]]
  }
}

# CELLS AND AREA
puts $handle "section cells"
set block [ord::get_db_block]
set macros 0
set macro_area 0.0
set cells 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP" || [$master getType] eq "ENDCAP"} {
    continue
  }
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
set die [$block getDieArea]
set die_area [expr {[ord::dbu_to_microns [$die dx]] * [ord::dbu_to_microns [$die dy]]}]
puts $handle [format "cells %d %.1f" $cells $cell_area]
puts $handle [format "macros %d %.1f" $macros $macro_area]
puts $handle [format "core %.1f" $core_area]
puts $handle [format "die %.1f" $die_area]
puts $handle [format "utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# WIRING
puts $handle "section wiring"
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $handle "unrouted $unrouted"
puts $handle "section end"
close $handle
