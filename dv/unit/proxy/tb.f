rtl/common/rsp_pkg.sv
rtl/fwd/rsp_fwd_pkg.sv
rtl/common/rsp_proxy_if.sv
rtl/common/rsp_ram_1r1w.sv
rtl/fwd/rsp_fwd_proxy.sv
rtl/fwd/rsp_fwd_proxy_chk.sv
dv/unit/proxy/tb.sv
dv/unit/rsp_unit_watchdog.sv
