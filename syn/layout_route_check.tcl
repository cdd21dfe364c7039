# Hold repair of the tools folder
if {[info exists ::env(ROUTE_REPAIR_TCL)] && $::env(ROUTE_REPAIR_TCL) ne ""} {
  source $::env(ROUTE_REPAIR_TCL)
}

# Pin access obstructions
# The V3 and V4 strips over the register file pins only steer the router, so they
# are taken out before the check, which would otherwise count via spacing against
# them. Other obstructions stay.
set block [ord::get_db_block]
set regfiles {}
foreach inst [$block getInsts] {
  if {[string match fakeregfile_* [[$inst getMaster] getName]]} {
    lappend regfiles [$inst getBBox]
  }
}

set removed 0
foreach obstruction [$block getObstructions] {
  set box [$obstruction getBBox]
  if {[lsearch -exact {V3 V4} [[$box getTechLayer] getName]] < 0} {
    continue
  }
  foreach outline $regfiles {
    if {[$box xMin] >= [$outline xMin] && [$box xMax] <= [$outline xMax]
        && [$box yMin] >= [$outline yMin] && [$box yMax] <= [$outline yMax]} {
      odb::dbObstruction_destroy $obstruction
      incr removed
      break
    }
  }
}
puts "Removed $removed pin access obstructions"

# Check of the routed layout
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
file delete -force $drc_report
drt::check_drc -output_file $drc_report
