`verilator_config

// The package carries constants and helpers that a given build may not use.
lint_off -rule UNUSEDPARAM -file "*rtl/common/rsp_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rsp_pkg.sv"

// The PTP record carries every field any PTP unit takes, and no one build
// reads them all (the Announce fields and the handle are read by few units).
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/rsp_ptp_if.sv" -match "*'rec'*"
