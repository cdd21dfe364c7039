# Leave the reset ports untimed while their nets still have no buffers, so that
# the first repair spends nothing on paths that placement will buffer anyway.
set_false_path -from [get_ports {rst_n gmii_rx_rst_n* gmii_tx_rst_n*}]
