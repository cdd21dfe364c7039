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
# and the synchronizer wrappers. The one path between two port clocks is the
# 10 Gb/s MAC's link-fault state, which its transmit side synchronizes from the
# receive side.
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
# The 10 Gb/s MAC's link-fault state is synchronized like the crossings above.
set_max_delay $crossing_limit -ignore_clock_latency -from [get_clocks xgmii_rx_clk] -to [get_clocks xgmii_tx_clk]
set_false_path -hold -from [get_clocks xgmii_rx_clk] -to [get_clocks xgmii_tx_clk]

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
# GMII guarantees 2.0 ns of setup and no hold at the receiver (IEEE 802.3 clause
# 35), so receive data may change at the clock edge. The transmit pins meet the
# driver's 0.5 ns of hold and keep 500 ps beyond its 2.5 ns of setup for the board.
for {set port 0} {$port < $num_gmii} {incr port} {
  set rxd_bits {}
  set txd_bits {}
  for {set bit 0} {$bit < $gmii_width} {incr bit} {
    set index [expr {$port * $gmii_width + $bit}]
    lappend rxd_bits "gmii_rxd\[$index\]"
    lappend txd_bits "gmii_txd\[$index\]"
  }

  set rx_inputs [get_ports [concat $rxd_bits "gmii_rx_dv\[$port\]" "gmii_rx_er\[$port\]"]]
  set_input_delay -clock gmii_rx_clk_$port -max 6000 $rx_inputs
  set_input_delay -clock gmii_rx_clk_$port -min 0 $rx_inputs

  set tx_outputs [get_ports [concat $txd_bits "gmii_tx_en\[$port\]" "gmii_tx_er\[$port\]"]]
  set_output_delay -clock gmii_tx_clk_$port -max 3000 $tx_outputs
  set_output_delay -clock gmii_tx_clk_$port -min -500 $tx_outputs

  # The integrator releases each reset from a register of its clock, so it gets no hold credit either.
  set rx_reset [get_ports "gmii_rx_rst_n\[$port\]"]
  set_input_delay -clock gmii_rx_clk_$port -max 3000 $rx_reset
  set_input_delay -clock gmii_rx_clk_$port -min 0 $rx_reset
  set tx_reset [get_ports "gmii_tx_rst_n\[$port\]"]
  set_input_delay -clock gmii_tx_clk_$port -max 3000 $tx_reset
  set_input_delay -clock gmii_tx_clk_$port -min 0 $tx_reset
}

# XGMII PORTS
# The port has the 64-bit single-rate XGMII, whose pins the standard does not time.
# It faces logic of the same clock, so the inputs get no hold credit, and the other
# side is given 2,400 ps of the period at every pin.
set xgmii_inputs [get_ports {xgmii_rxd[*] xgmii_rxc[*] xgmii_rx_rst_n}]
set_input_delay -clock xgmii_rx_clk -max 2400 $xgmii_inputs
set_input_delay -clock xgmii_rx_clk -min 0 $xgmii_inputs
set xgmii_outputs [get_ports {xgmii_txd[*] xgmii_txc[*]}]
set_output_delay -clock xgmii_tx_clk -max 2400 $xgmii_outputs
set_output_delay -clock xgmii_tx_clk -min -400 $xgmii_outputs
set_input_delay -clock xgmii_tx_clk -max 2400 [get_ports xgmii_tx_rst_n]
set_input_delay -clock xgmii_tx_clk -min 0 [get_ports xgmii_tx_rst_n]
