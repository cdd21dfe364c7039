# Time the reset ports again before the constraints are written for placement.
unset_path_exceptions -from [get_ports {rst_n gmii_rx_rst_n* gmii_tx_rst_n*}]
