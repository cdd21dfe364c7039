rtl/common/rsp_pkg.sv
rtl/common/rsp_stream_if.sv
rtl/common/rsp_ts_if.sv
rtl/mac/rsp_mac_pkg.sv
rtl/common/rsp_sync_fifo.sv
rtl/common/rsp_async_fifo.sv
rtl/common/rsp_async_fifo_chk.sv
rtl/mac/rsp_mac_rx_core.sv
dv/unit/afifo/rsp_sync_level_meta.sv
dv/unit/rsp_unit_watchdog.sv
dv/unit/afifo/tb_afifo.sv
