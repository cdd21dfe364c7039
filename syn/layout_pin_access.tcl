# Keep via cuts off the pin column of every register file macro.
# The abstract has wide M4 power rails 24 nm inside its pin ends, and the M4 pad
# of any via centred on a pin reaches past that spacing. Blocking V3 and V4 over
# the pins makes the router enter each pin on M4 from outside the macro.

set block [ord::get_db_block]
set tech [ord::get_db_tech]
set reach [ord::microns_to_dbu 0.060]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![string match fakeregfile_* [$master getName]]} {
    continue
  }
  set box [$inst getBBox]
  set x_min 1e12
  set x_max -1e12
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    set x_min [expr {min($x_min, [$pin xMin])}]
    set x_max [expr {max($x_max, [$pin xMax])}]
  }

  # The strip runs from the pin edge inwards over the pins and the rail ends.
  if {$x_min - [$box xMin] < [$box xMax] - $x_max} {
    set x1 $x_min
    set x2 [expr {$x_min + $reach}]
  } else {
    set x1 [expr {$x_max - $reach}]
    set x2 $x_max
  }
  foreach layer {V3 V4} {
    odb::dbObstruction_create $block [$tech findLayer $layer] $x1 [$box yMin] $x2 [$box yMax]
  }
}
