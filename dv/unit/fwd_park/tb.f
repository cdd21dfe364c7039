rtl/common/rsp_pkg.sv
rtl/fwd/rsp_fwd_pkg.sv
rtl/common/rsp_hdr_if.sv
rtl/common/rsp_end_if.sv
rtl/common/rsp_dup_if.sv
rtl/common/rsp_enq_if.sv
rtl/common/rsp_copy_if.sv
rtl/common/rsp_cfg_if.sv
rtl/common/rsp_proxy_if.sv
rtl/common/rsp_hold_if.sv
rtl/common/rsp_sync_fifo.sv
rtl/common/rsp_ram_1r1w.sv
rtl/fwd/rsp_fwd_proxy.sv
rtl/fwd/rsp_fwd_arb.sv
rtl/fwd/rsp_fwd_rules.sv
rtl/fwd/rsp_fwd_issue.sv
rtl/fwd/rsp_fwd_ctx.sv
rtl/fwd/rsp_fwd_enq.sv
rtl/fwd/rsp_fwd_park.sv
rtl/fwd/rsp_fwd.sv
rtl/fwd/rsp_fwd_chk.sv
dv/unit/rsp_unit_watchdog.sv
dv/unit/fwd_park/tb.sv
