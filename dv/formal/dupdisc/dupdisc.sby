[tasks]
first_copy
host_once
reach

[options]
first_copy: mode prove
first_copy: depth 14
host_once: mode bmc
host_once: depth 18
reach: mode cover
reach: depth 30
multiclock off

[engines]
first_copy: smtbmc bitwuzla
host_once: abc bmc3
reach: smtbmc yices

[script]
first_copy: read_slang -DFORMAL -DCHECK_FIRST_COPY --top fv_dupdisc -f files.f
host_once: read_slang -DFORMAL -DCHECK_HOST_ONCE --top fv_dupdisc -f files.f
reach: read_slang -DFORMAL --top fv_dupdisc -f files.f
setundef -anyconst w:u_dut.g_hash*.u_hash.free_table %ci1
prep -top fv_dupdisc

[files]
files.f
../../../rtl/common/rsp_pkg.sv
../../../rtl/dupdisc/rsp_dupdisc_pkg.sv
../../../rtl/common/rsp_dup_if.sv
../../../rtl/common/rsp_ram_sp.sv
rsp_dupdisc_hash.sv
../../../rtl/dupdisc/rsp_dupdisc_walk.sv
../../../rtl/dupdisc/rsp_dupdisc.sv
../common/fv_ram_view.sv
fv_dupdisc.sv
