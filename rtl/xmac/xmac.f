rtl/common/rsp_pkg.sv
rtl/common/rsp_stream_if.sv
rtl/common/rsp_ts_if.sv
rtl/common/rsp_time_if.sv
rtl/common/rsp_sync_fifo.sv
rtl/common/rsp_sync_level.sv
rtl/common/rsp_sync_toggle.sv
rtl/common/rsp_async_fifo.sv
rtl/mac/rsp_mac_pkg.sv
rtl/mac/rsp_mac_ts.sv
rtl/mac/rsp_mac_rx_core.sv
rtl/xmac/rsp_xmac_pkg.sv
rtl/xmac/rsp_xmac_crc.sv
rtl/xmac/rsp_xmac_fault.sv
rtl/xmac/rsp_xmac_rx.sv
rtl/xmac/rsp_xmac_tx.sv
rtl/xmac/rsp_xmac.sv
