[tasks]
originator
once_per_port
reach

[options]
originator: mode bmc
once_per_port: mode bmc
reach: mode cover
originator: depth 21
once_per_port: depth 22
reach: depth 14
reach: vcd off
multiclock off

[engines]
originator: abc bmc3
once_per_port: abc bmc3
reach: smtbmc bitwuzla

[script]
originator: read_slang -DCHECK_ORIGINATOR --top fv_fwd -f files.f
once_per_port: read_slang -DCHECK_ONCE_PER_PORT --top fv_fwd -f files.f
reach: read_slang --top fv_fwd -f files.f
setundef -anyseq w:u_dut.u_proxy.free_* %ci1
prep -top fv_fwd

[files]
files.f
../../../rtl/common/rsp_pkg.sv
../../../rtl/fwd/rsp_fwd_pkg.sv
../../../rtl/common/rsp_hdr_if.sv
../../../rtl/common/rsp_end_if.sv
../../../rtl/common/rsp_dup_if.sv
../../../rtl/common/rsp_enq_if.sv
../../../rtl/common/rsp_copy_if.sv
../../../rtl/common/rsp_cfg_if.sv
../../../rtl/common/rsp_proxy_if.sv
../../../rtl/common/rsp_hold_if.sv
../../../rtl/common/rsp_sync_fifo.sv
../../../rtl/fwd/rsp_fwd_arb.sv
rsp_fwd_proxy.sv
../../../rtl/fwd/rsp_fwd_rules.sv
../../../rtl/fwd/rsp_fwd_issue.sv
../../../rtl/fwd/rsp_fwd_ctx.sv
../../../rtl/fwd/rsp_fwd_enq.sv
../../../rtl/fwd/rsp_fwd_park.sv
../../../rtl/fwd/rsp_fwd.sv
fv_fwd.sv
