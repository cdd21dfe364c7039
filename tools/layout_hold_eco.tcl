# Repair hold, and setup where that breaks it, on extracted wires after detailed
# routing, then route and extract the touched nets again.
# The repairs before routing time wires estimated from global routes. On the bank
# address nets of the shared buffer that estimate gave about 47 ps more delay than
# extraction, so paths into the macro pins that met hold there by 20 ps missed it
# after routing. Ends that meet hold by the margin here are left as they are.

set hold_margin 5
set route_args [list -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt -verbose 1]
if {[info exists ::env(DETAILED_ROUTE_END_ITERATION)]} {
  lappend route_args -droute_end_iter $::env(DETAILED_ROUTE_END_ITERATION)
}

repair_routed_timing -hold_margin $hold_margin \
  -extract_args [list -ext_model_file $::env(RCX_RULES)] \
  -route_args $route_args
