-f rtl/xmac/xmac.f
rtl/timebase/rsp_timebase_pulse.sv
rtl/timebase/rsp_timebase.sv
rtl/xmac/rsp_xmac_chk.sv
rtl/timebase/rsp_timebase_chk.sv
dv/unit/rsp_unit_watchdog.sv
dv/unit/xmac/tb_xmac.sv
