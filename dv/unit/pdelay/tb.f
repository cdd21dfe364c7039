rtl/common/rsp_pkg.sv
rtl/common/rsp_stream_if.sv
rtl/common/rsp_ts_if.sv
rtl/common/rsp_ptp_if.sv
rtl/pdelay/rsp_pdelay_pkg.sv
rtl/common/rsp_event_counter.sv
rtl/pdelay/rsp_pdelay_calc.sv
rtl/pdelay/rsp_pdelay_gen.sv
rtl/pdelay/rsp_pdelay.sv
rtl/common/rsp_stream_hold_chk.sv
rtl/pdelay/rsp_pdelay_chk.sv
dv/unit/pdelay/tb.sv
dv/unit/rsp_unit_watchdog.sv
