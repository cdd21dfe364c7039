# Clocks and port delays of rsp_top, in the PDK's time unit (ps).

set core_period 2500
set gmii_period 8000
set num_gmii 6
set gmii_width 8
set xgmii_period 6400

# CLOCKS
create_clock -name clk -period $core_period [get_ports clk]
for {set port 0} {$port < $num_gmii} {incr port} {
  create_clock -name gmii_rx_clk_$port -period $gmii_period [get_ports "gmii_rx_clk\[$port\]"]
  create_clock -name gmii_tx_clk_$port -period $gmii_period [get_ports "gmii_tx_clk\[$port\]"]
}
create_clock -name xgmii_rx_clk -period $xgmii_period [get_ports xgmii_rx_clk]
create_clock -name xgmii_tx_clk -period $xgmii_period [get_ports xgmii_tx_clk]
set_clock_uncertainty -setup 50 [all_clocks]
# A hold check compares two edges of one clock cycle, so period jitter does not enter it and only the clock-tree skew margin is kept.
set_clock_uncertainty -hold 20 [all_clocks]

# CLOCK CROSSINGS
# Data passes between a port clock and the core only through the gray-coded FIFO
# and the synchronizer wrappers, and no logic joins two port clocks.
set crossing_limit 2000
set port_clocks [list xgmii_rx_clk xgmii_tx_clk]
for {set port 0} {$port < $num_gmii} {incr port} {
  lappend port_clocks gmii_rx_clk_$port gmii_tx_clk_$port
}
foreach port_clock $port_clocks {
  # Below one core period, so gray pointer bits and synchronizer inputs land within one period of either clock.
  set_max_delay $crossing_limit -ignore_clock_latency -from [get_clocks clk] -to [get_clocks $port_clock]
  # As above, in the other direction.
  set_max_delay $crossing_limit -ignore_clock_latency -from [get_clocks $port_clock] -to [get_clocks clk]
  # The clocks have no phase relation, so the first synchronizer stage has no hold to meet.
  set_false_path -hold -from [get_clocks clk] -to [get_clocks $port_clock]
  # As above, in the other direction.
  set_false_path -hold -from [get_clocks $port_clock] -to [get_clocks clk]
}

# CORE PORTS
set core_inputs [get_ports {rst_n s_axis_tvalid s_axis_tdata[*] s_axis_tkeep[*] s_axis_tlast
  s_axis_tdest[*] s_axis_tuser m_axis_tready psel penable pwrite paddr[*] pwdata[*] pstrb[*]
  pprot[*]}]
set core_outputs [get_ports {s_axis_tready m_axis_tvalid m_axis_tdata[*] m_axis_tkeep[*]
  m_axis_tlast m_axis_tuser prdata[*] pready pslverr pps sample_pulse irq}]
set_input_delay -clock clk -max 1000 $core_inputs
set_input_delay -clock clk -min 100 $core_inputs
set_output_delay -clock clk -max 1000 $core_outputs
set_output_delay -clock clk -min -100 $core_outputs

# GMII PORTS
# The byte buses are packed [port][bit] and flatten to one vector per signal in
# the netlist, so their bits are listed by flat index.
for {set port 0} {$port < $num_gmii} {incr port} {
  set rxd_bits {}
  set txd_bits {}
  for {set bit 0} {$bit < $gmii_width} {incr bit} {
    set index [expr {$port * $gmii_width + $bit}]
    lappend rxd_bits "gmii_rxd\[$index\]"
    lappend txd_bits "gmii_txd\[$index\]"
  }

  set rx_inputs [get_ports [concat $rxd_bits "gmii_rx_dv\[$port\]" "gmii_rx_er\[$port\]" \
    "gmii_rx_rst_n\[$port\]"]]
  set_input_delay -clock gmii_rx_clk_$port -max 3000 $rx_inputs
  set_input_delay -clock gmii_rx_clk_$port -min 500 $rx_inputs

  set tx_outputs [get_ports [concat $txd_bits "gmii_tx_en\[$port\]" "gmii_tx_er\[$port\]"]]
  set_output_delay -clock gmii_tx_clk_$port -max 3000 $tx_outputs
  set_output_delay -clock gmii_tx_clk_$port -min -500 $tx_outputs

  set tx_reset [get_ports "gmii_tx_rst_n\[$port\]"]
  set_input_delay -clock gmii_tx_clk_$port -max 3000 $tx_reset
  set_input_delay -clock gmii_tx_clk_$port -min 500 $tx_reset
}

# XGMII PORTS
# Same share of the period as the GMII pins.
set xgmii_inputs [get_ports {xgmii_rxd[*] xgmii_rxc[*] xgmii_rx_rst_n}]
set_input_delay -clock xgmii_rx_clk -max 2400 $xgmii_inputs
set_input_delay -clock xgmii_rx_clk -min 400 $xgmii_inputs
set xgmii_outputs [get_ports {xgmii_txd[*] xgmii_txc[*]}]
set_output_delay -clock xgmii_tx_clk -max 2400 $xgmii_outputs
set_output_delay -clock xgmii_tx_clk -min -400 $xgmii_outputs
set_input_delay -clock xgmii_tx_clk -max 2400 [get_ports xgmii_tx_rst_n]
set_input_delay -clock xgmii_tx_clk -min 400 [get_ports xgmii_tx_rst_n]
