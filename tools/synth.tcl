set out [lindex $argv 0]
set top [expr {[llength $argv] > 1 ? [lindex $argv 1] : "rsp_top"}]
set parameters [lrange $argv 2 end]
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM

# LIBRARIES
# The first library sets the time unit (ps), so the macros, whose files are in ns, come last.
foreach group {AO INVBUF OA SIMPLE} {
  read_liberty [lindex [lsort [glob $lib_dir/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]] 0]
}
read_liberty [lindex [lsort [glob $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib]] 0]
foreach macro {fakeram7_2048x39 fakeram_256x64 fakeregfile_128x64} {
  read_liberty $lib_dir/$macro.lib
}

# SOURCES
set sources {}
foreach list {rtl/rsp_top.f rtl/rsp_macros.f} {
  set handle [open $list]
  foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line ne "" && ![string match "#*" $line] && ![string match "//*" $line]} {
      lappend sources $line
    }
  }
  close $handle
}
set parameter_args {}
foreach parameter $parameters {
  lappend parameter_args -parameter $parameter
}
read_rtl -top $top -define RSP_MACROS {*}$parameter_args {*}$sources

# DESIGN
# Modules keep their names but are optimised across their borders, so area and
# paths can be told apart by unit while the logic is built as one design.
set_keep_hierarchy -all -across
set_reset_inputs {rst_n gmii_rx_rst_n gmii_tx_rst_n xgmii_rx_rst_n xgmii_tx_rst_n}

# Registers keep the polarity of the RTL, so that equivalence checking can pair them.
# Registers without a reset keep an unknown power-up value. Otherwise one that only
# ever loads a single value becomes a constant and differs from the RTL until its first
# load, which the equivalence check sees at macro pins (the queue's pool write data).
# The 4 clocks match the reset cycles of the check.
set_design_rules -same_polarity -keep_power_up 4
set_thread_count [expr {[info exists ::env(NPROC)] ? $::env(NPROC) : 2}]

# XOR and XNOR cells are left out. Their fast-corner arcs are grouped unlike the
# slow corner's, and layout timing drops the unmatched group with a warning.
set_dont_use {XOR2* XNOR2*}

read_sdc [expr {$top eq "rsp_top" ? "syn/rsp_top.sdc" : "syn/rsp_unit.sdc"}]
synthesize -stages $out/stages

# NETLIST AND REPORTS
write_netlist -flat $out/${top}_net.v
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -group_count 100000 -slack_max 500 -format end > $out/endpoints.txt
report_checks -path_count 5 > $out/paths.txt
report_checks -group_count 100000 -slack_max 0 > $out/violators.txt
report_check_types -violators > $out/check_types.txt

# WORST SLACK PER CLOCK
set handle [open $out/clocks.txt w]
puts $handle [format "%-16s %10s %8s" clock worst_ps endpoints]
foreach clock [all_clocks] {
  set name [get_full_name $clock]
  set clock_worst 1e30
  set count 0
  foreach pin [all_registers -clock $name -data_pins] {
    set slack [get_property $pin slack_max]
    if {$slack < 1e29} {
      incr count
      if {$slack < $clock_worst} {
        set clock_worst $slack
      }
    }
  }
  puts $handle [format "%-16s %10.1f %8d" $name $clock_worst $count]
}
close $handle

# AREA AND PATHS PER UNIT INSTANCE
# Names inside a kept module read instance/rest, so the text before the first
# slash names the unit instance.
proc unit_of {name} {
  set slash [string first / $name]
  if {$slash < 0} {
    return top
  }
  return [string range $name 0 [expr {$slash - 1}]]
}

proc add_to {array_name key value} {
  upvar $array_name values
  if {![info exists values($key)]} {
    set values($key) 0
  }
  set values($key) [expr {$values($key) + $value}]
}

array set cell_count {}
array set cell_area {}
array set macro_count {}
array set macro_area {}
foreach cell [get_cells *] {
  set unit [unit_of [get_full_name $cell]]
  set area [get_property $cell area]
  if {[get_property $cell is_macro]} {
    add_to macro_count $unit 1
    add_to macro_area $unit $area
  } else {
    add_to cell_count $unit 1
    add_to cell_area $unit $area
  }
}

# Paths into, out of and inside each unit, from the endpoint list. Macro pins
# are kept apart because their nets are left unbuffered until layout.
proc unit_type {name} {
  regsub {^g_\w+\[\d+\]\.} [unit_of $name] "" type
  return $type
}

array set worst {}
set handle [open $out/endpoints.txt]
foreach line [split [read $handle] "\n"] {
  if {![regexp {^Endpoint (.+), slack (\S+), from (.+)$} $line -> end slack start]} {
    continue
  }
  set end_unit [unit_type $end]
  set start_unit [unit_type $start]
  if {[string first / $end] < 0} {
    set key $start_unit,out
  } elseif {![string match */D $end]} {
    set key $end_unit,macro
  } elseif {$start_unit eq $end_unit} {
    set key $end_unit,inside
  } else {
    set key $end_unit,in
    if {![info exists worst($start_unit,out)] || $slack < [lindex $worst($start_unit,out) 0]} {
      set worst($start_unit,out) [list $slack $start $end]
    }
  }
  if {![info exists worst($key)] || $slack < [lindex $worst($key) 0]} {
    set worst($key) [list $slack $start $end]
  }
}
close $handle

set handle [open $out/unit_paths.txt w]
foreach key [lsort [array names worst]] {
  lassign $worst($key) slack start end
  puts $handle [format "%-24s %10.1f  %s -> %s" $key $slack $start $end]
}
close $handle

set handle [open $out/units.txt w]
puts $handle [format "%-28s %8s %12s %7s %12s" instance cells area macros macro_area]
foreach unit [lsort [array names cell_count]] {
  add_to macro_count $unit 0
  add_to macro_area $unit 0.0
  puts $handle [format "%-28s %8d %12.1f %7d %12.1f" $unit $cell_count($unit) $cell_area($unit) \
    $macro_count($unit) $macro_area($unit)]
}
close $handle

set detail $out/unit_path_detail.txt
file delete $detail
foreach key [lsort [array names worst]] {
  lassign $worst($key) slack start end
  if {$slack < 100} {
    report_checks -from $start -to $end >> $detail
  }
}
