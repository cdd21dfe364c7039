rsp_pkg.sv
rsp_dupdisc_pkg.sv
rsp_dup_if.sv
rsp_ram_sp.sv
rsp_dupdisc_hash.sv
rsp_dupdisc_walk.sv
rsp_dupdisc.sv
fv_ram_view.sv
fv_dupdisc.sv
