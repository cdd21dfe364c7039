+incdir+dv/tb
dv/tb/rsp_gmii_tb_if.sv
dv/tb/rsp_xgmii_tb_if.sv
dv/tb/rsp_apb_tb_if.sv
dv/tb/rsp_axis_tb_if.sv
dv/tb/rsp_node_tb_if.sv
dv/tb/rsp_tb_pkg.sv
dv/tb/rsp_model_pkg.sv
dv/tb/rsp_watchdog.sv
dv/tb/rsp_switch_harness.sv
dv/tb/rsp_cov_top.sv
dv/tb/rsp_cov_fwd.sv
dv/tb/rsp_cov_dupdisc.sv
dv/tb/rsp_gen_time_check.sv
dv/tb/tb_top.sv
