`verilator_config

// TESTBENCH AND CHECKERS
// Only the shipped RTL is counted, so the rest gets no line or branch points. The collectors
// (dv/tb/rsp_cov_*.sv) keep theirs, because their covergroups are the cover points.
coverage_off -file "*dv/tb/*.svh"
coverage_off -file "*dv/tb/tb_top.sv"
coverage_off -file "*dv/tb/rsp_switch_harness.sv"
coverage_off -file "*dv/tb/rsp_watchdog.sv"
coverage_off -file "*dv/unit/*"
coverage_off -file "*_chk.sv"
