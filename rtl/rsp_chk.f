rtl/common/rsp_stream_hold_chk.sv
rtl/common/rsp_event_counter_chk.sv
rtl/common/rsp_async_fifo_chk.sv
rtl/bufmgr/rsp_bufmgr_chk.sv
rtl/bufmgr/rsp_bufmgr_fifo_chk.sv
rtl/bufmgr/rsp_bufmgr_frame_fifo_chk.sv
rtl/classifier/rsp_classifier_chk.sv
rtl/csr/rsp_csr_chk.sv
rtl/dupdisc/rsp_dupdisc_chk.sv
rtl/fwd/rsp_fwd_chk.sv
rtl/fwd/rsp_fwd_proxy_chk.sv
rtl/host/rsp_host_chk.sv
rtl/pdelay/rsp_pdelay_chk.sv
rtl/mac/rsp_mac_chk.sv
rtl/xmac/rsp_xmac_chk.sv
rtl/queue/rsp_queue_chk.sv
rtl/stepconv/rsp_stepconv_chk.sv
rtl/tagger/rsp_tagger_chk.sv
rtl/tc/rsp_tc_chk.sv
rtl/timebase/rsp_timebase_chk.sv
rtl/servo/rsp_servo_chk.sv
rtl/bmc/rsp_bmc_chk.sv
rtl/ptpgen/rsp_ptpgen_chk.sv
rtl/supgen/rsp_supgen_chk.sv
rtl/top/rsp_attach_mux_chk.sv
