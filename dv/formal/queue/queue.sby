[tasks]
once
drained
reach

[options]
once: mode bmc
drained: mode bmc
reach: mode cover
once: depth 15
drained: depth 54
reach: depth 12
multiclock off

[engines]
once: smtbmc bitwuzla
drained: abc bmc3
reach: smtbmc yices

[script]
once: read_slang -DCHECK_ONCE --top fv_queue -f files.f
drained: read_slang -DCHECK_DRAINED -DREADERS_ALWAYS_READY --top fv_queue -f files.f
reach: read_slang --top fv_queue -f files.f
prep -top fv_queue

[files]
files.f
../../../rtl/common/rsp_pkg.sv
../../../rtl/common/rsp_enq_if.sv
../../../rtl/common/rsp_deq_if.sv
../../../rtl/common/rsp_ram_sp.sv
../../../rtl/common/rsp_ram_1r1w.sv
../../../rtl/common/rsp_sync_fifo.sv
../../../rtl/bufmgr/rsp_bufmgr_arb.sv
../../../rtl/queue/rsp_queue_credit.sv
../../../rtl/queue/rsp_queue.sv
fv_queue.sv
