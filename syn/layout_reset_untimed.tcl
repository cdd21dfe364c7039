# Leave the reset ports untimed while their nets still have no buffers, so that
# the first repair spends nothing on paths that placement will buffer anyway.
set reset_ports [get_ports -quiet {rst_n gmii_rx_rst_n* gmii_tx_rst_n* xgmii_rx_rst_n xgmii_tx_rst_n}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
