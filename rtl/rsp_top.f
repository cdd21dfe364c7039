rtl/common/rsp_pkg.sv
rtl/csr/rsp_reg_pkg.sv
rtl/csr/rsp_csr_pkg.sv
rtl/mac/rsp_mac_pkg.sv
rtl/xmac/rsp_xmac_pkg.sv
rtl/dupdisc/rsp_dupdisc_pkg.sv
rtl/dupdisc/rsp_dupdisc_h3_pkg.sv
rtl/fwd/rsp_fwd_pkg.sv
rtl/pdelay/rsp_pdelay_pkg.sv
rtl/common/rsp_stream_if.sv
rtl/common/rsp_admit_if.sv
rtl/common/rsp_hdr_if.sv
rtl/common/rsp_end_if.sv
rtl/common/rsp_ptp_if.sv
rtl/common/rsp_ts_if.sv
rtl/common/rsp_time_if.sv
rtl/common/rsp_dup_if.sv
rtl/common/rsp_enq_if.sv
rtl/common/rsp_deq_if.sv
rtl/common/rsp_copy_if.sv
rtl/common/rsp_hold_if.sv
rtl/common/rsp_patch_if.sv
rtl/common/rsp_cfg_if.sv
rtl/common/rsp_proxy_if.sv
rtl/common/rsp_ram_sp.sv
rtl/common/rsp_ram_1r1w.sv
rtl/common/rsp_sync_fifo.sv
rtl/common/rsp_sync_level.sv
rtl/common/rsp_event_counter.sv
rtl/common/rsp_sync_toggle.sv
rtl/common/rsp_async_fifo.sv
rtl/mac/rsp_mac_rx.sv
rtl/mac/rsp_mac_tx.sv
rtl/mac/rsp_mac_ts.sv
rtl/mac/rsp_mac_rx_core.sv
rtl/mac/rsp_mac.sv
rtl/xmac/rsp_xmac_crc.sv
rtl/xmac/rsp_xmac_fault.sv
rtl/xmac/rsp_xmac_rx.sv
rtl/xmac/rsp_xmac_tx.sv
rtl/xmac/rsp_xmac.sv
rtl/timebase/rsp_timebase_pulse.sv
rtl/timebase/rsp_timebase.sv
rtl/classifier/rsp_classifier_ptp.sv
rtl/classifier/rsp_classifier.sv
rtl/tagger/rsp_tagger.sv
rtl/tc/rsp_tc.sv
rtl/bufmgr/rsp_bufmgr_arb.sv
rtl/bufmgr/rsp_bufmgr_fifo.sv
rtl/bufmgr/rsp_bufmgr_frame_fifo.sv
rtl/bufmgr/rsp_bufmgr_ram.sv
rtl/bufmgr/rsp_bufmgr_free.sv
rtl/bufmgr/rsp_bufmgr_acct.sv
rtl/bufmgr/rsp_bufmgr_wr.sv
rtl/bufmgr/rsp_bufmgr_rd.sv
rtl/bufmgr/rsp_bufmgr.sv
rtl/queue/rsp_queue_credit.sv
rtl/queue/rsp_queue.sv
rtl/dupdisc/rsp_dupdisc_hash.sv
rtl/dupdisc/rsp_dupdisc_walk.sv
rtl/dupdisc/rsp_dupdisc.sv
rtl/fwd/rsp_fwd_arb.sv
rtl/fwd/rsp_fwd_proxy.sv
rtl/fwd/rsp_fwd_rules.sv
rtl/fwd/rsp_fwd_issue.sv
rtl/fwd/rsp_fwd_ctx.sv
rtl/fwd/rsp_fwd_enq.sv
rtl/fwd/rsp_fwd_park.sv
rtl/fwd/rsp_fwd.sv
rtl/stepconv/rsp_stepconv.sv
rtl/host/rsp_host_rx.sv
rtl/host/rsp_host_mux.sv
rtl/host/rsp_host_tx.sv
rtl/host/rsp_host.sv
rtl/pdelay/rsp_pdelay_calc.sv
rtl/pdelay/rsp_pdelay_gen.sv
rtl/pdelay/rsp_pdelay.sv
rtl/csr/rsp_csr_proxy.sv
rtl/csr/rsp_csr_sup.sv
rtl/csr/rsp_csr_xg.sv
rtl/csr/rsp_csr_apb.sv
rtl/csr/rsp_csr_ptp.sv
rtl/csr/rsp_csr_commit.sv
rtl/csr/rsp_csr_counters.sv
rtl/csr/rsp_csr_clock.sv
rtl/csr/rsp_csr.sv
rtl/servo/rsp_servo_sample.sv
rtl/servo/rsp_servo.sv
rtl/bmc/rsp_bmc.sv
rtl/ptpgen/rsp_ptpgen.sv
rtl/top/rsp_ptp_fork.sv
rtl/supgen/rsp_supgen.sv
rtl/top/rsp_attach_mux.sv
rtl/top/rsp_top.sv
