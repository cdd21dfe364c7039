# Time the reset ports again before the constraints are written for placement.
set reset_ports [get_ports -quiet {rst_n gmii_rx_rst_n* gmii_tx_rst_n* xgmii_rx_rst_n xgmii_tx_rst_n}]
if {[llength $reset_ports] > 0} {
  unset_path_exceptions -from $reset_ports
}
