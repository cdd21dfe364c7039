rtl/common/rsp_pkg.sv
rtl/csr/rsp_reg_pkg.sv
rtl/csr/rsp_csr_pkg.sv
rtl/common/rsp_cfg_if.sv
rtl/common/rsp_proxy_if.sv
rtl/common/rsp_time_if.sv
rtl/common/rsp_ram_1r1w.sv
rtl/common/rsp_event_counter.sv
rtl/csr/rsp_csr_proxy.sv
rtl/csr/rsp_csr_sup.sv
rtl/csr/rsp_csr_xg.sv
rtl/csr/rsp_csr_apb.sv
rtl/csr/rsp_csr_ptp.sv
rtl/csr/rsp_csr_commit.sv
rtl/csr/rsp_csr_counters.sv
rtl/csr/rsp_csr_clock.sv
rtl/csr/rsp_csr.sv
