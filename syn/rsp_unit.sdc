# Clocks and port delays of one unit of rsp_top laid out alone, in ps.

set core_period 2500
set gmii_period 8000
set xgmii_period 6400

# CLOCKS
set unit_clocks {}
foreach {name period} [list clk $core_period gmii_rx_clk $gmii_period gmii_tx_clk $gmii_period \
    xgmii_rx_clk $xgmii_period xgmii_tx_clk $xgmii_period] {
  if {[llength [get_ports -quiet $name]] > 0} {
    create_clock -name $name -period $period [get_ports $name]
    lappend unit_clocks $name
  }
}
set_clock_uncertainty -setup 50 [all_clocks]
# A hold check compares two edges of one clock cycle, so period jitter does not enter it and only the clock-tree skew margin is kept.
set_clock_uncertainty -hold 20 [all_clocks]

# CLOCK CROSSINGS
set crossing_limit 2000
foreach port_clock [lsearch -all -inline -regexp $unit_clocks {^x?gmii_}] {
  # Below one core period, so gray pointer bits and synchronizer inputs land within one period of either clock.
  set_max_delay $crossing_limit -ignore_clock_latency -from [get_clocks clk] -to [get_clocks $port_clock]
  # As above, in the other direction.
  set_max_delay $crossing_limit -ignore_clock_latency -from [get_clocks $port_clock] -to [get_clocks clk]
  # The clocks have no phase relation, so the first synchronizer stage has no hold to meet.
  set_false_path -hold -from [get_clocks clk] -to [get_clocks $port_clock]
  # As above, in the other direction.
  set_false_path -hold -from [get_clocks $port_clock] -to [get_clocks clk]
}
# The 10 Gb/s MAC's transmit side synchronizes the link-fault state of its receive side.
if {"xgmii_rx_clk" in $unit_clocks && "xgmii_tx_clk" in $unit_clocks} {
  set_max_delay $crossing_limit -ignore_clock_latency -from [get_clocks xgmii_rx_clk] -to [get_clocks xgmii_tx_clk]
  set_false_path -hold -from [get_clocks xgmii_rx_clk] -to [get_clocks xgmii_tx_clk]
}

# GMII PORTS
# The MAC's GMII and XGMII pins are pins of the chip and keep the delays of the top.
set gmii_inputs [get_ports -quiet {gmii_rxd* gmii_rx_dv gmii_rx_er}]
if {[llength $gmii_inputs] > 0} {
  set_input_delay -clock gmii_rx_clk -max 6000 $gmii_inputs
  set_input_delay -clock gmii_rx_clk -min 0 $gmii_inputs
}
set gmii_outputs [get_ports -quiet {gmii_txd* gmii_tx_en gmii_tx_er}]
if {[llength $gmii_outputs] > 0} {
  set_output_delay -clock gmii_tx_clk -max 3000 $gmii_outputs
  set_output_delay -clock gmii_tx_clk -min -500 $gmii_outputs
}
foreach {reset clock} {gmii_rx_rst_n gmii_rx_clk gmii_tx_rst_n gmii_tx_clk} {
  if {[llength [get_ports -quiet $reset]] > 0} {
    set_input_delay -clock $clock -max 3000 [get_ports $reset]
    set_input_delay -clock $clock -min 0 [get_ports $reset]
  }
}

# XGMII PORTS
set xgmii_inputs [get_ports -quiet {xgmii_rxd* xgmii_rxc* xgmii_rx_rst_n}]
if {[llength $xgmii_inputs] > 0} {
  set_input_delay -clock xgmii_rx_clk -max 2400 $xgmii_inputs
  set_input_delay -clock xgmii_rx_clk -min 0 $xgmii_inputs
}
set xgmii_outputs [get_ports -quiet {xgmii_txd* xgmii_txc*}]
if {[llength $xgmii_outputs] > 0} {
  set_output_delay -clock xgmii_tx_clk -max 2400 $xgmii_outputs
  set_output_delay -clock xgmii_tx_clk -min -400 $xgmii_outputs
}
set xgmii_tx_reset [get_ports -quiet xgmii_tx_rst_n]
if {[llength $xgmii_tx_reset] > 0} {
  set_input_delay -clock xgmii_tx_clk -max 2400 $xgmii_tx_reset
  set_input_delay -clock xgmii_tx_clk -min 0 $xgmii_tx_reset
}

# CORE PORTS
# Every other port meets a register of a neighbouring unit, which is given 40 % of
# the period for its logic and wires and at least 4 % of its own delay.
set border_max [expr {0.40 * $core_period}]
set border_min [expr {0.04 * $core_period}]
set core_inputs {}
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {$name ni $unit_clocks && ![regexp {^x?gmii_} $name]} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {![regexp {^x?gmii_} [get_full_name $port]]} {
    lappend core_outputs $port
  }
}
if {[llength $core_inputs] > 0} {
  set_input_delay -clock clk -max $border_max $core_inputs
  set_input_delay -clock clk -min $border_min $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -clock clk -max $border_max $core_outputs
  set_output_delay -clock clk -min $border_min $core_outputs
}
