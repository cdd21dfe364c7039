`include "tests/rsp_test_util.svh"
`include "tests/xgmii_tests.svh"
`include "tests/apb_tests.svh"
`include "tests/mac_tests.svh"
`include "tests/time_tests.svh"
`include "tests/reset_tests.svh"
`include "tests/host_tests.svh"
`include "tests/commit_tests.svh"
`include "tests/redundant_tests.svh"
`include "tests/ring_common.svh"
`include "tests/ring_tests.svh"
`include "tests/latency_tests.svh"
`include "tests/step_tests.svh"
`include "tests/tc_tests.svh"
`include "tests/pdelay_tests.svh"
`include "tests/pdelay_miss_tests.svh"
`include "tests/review_tests.svh"
`include "tests/dup_tests.svh"
`include "tests/supervision_tests.svh"
`include "tests/prp_tests.svh"
`include "tests/redbox_tests.svh"
`include "tests/redbox_net_tests.svh"
`include "tests/stepconv_tests.svh"
`include "tests/clock_tests.svh"
`include "tests/bmc_tests.svh"
`include "tests/bmc_limit_tests.svh"
`include "tests/gen_tests.svh"
`include "tests/gm_tests.svh"
`include "tests/step_interlink_tests.svh"
`include "tests/sup_tests.svh"
`include "tests/quadbox_smoke.svh"
`include "tests/commit_sweep_tests.svh"
`include "tests/quadbox_tests.svh"
`include "tests/qb_clock_tests.svh"
`include "tests/ptp_id_tests.svh"
`include "tests/bmc_id_tests.svh"
`include "tests/servo_reg_tests.svh"
`include "tests/latency_quadbox_tests.svh"
`include "tests/quadbox_return_tests.svh"
`include "tests/reconfig_tests.svh"
`include "tests/redbox_link_tests.svh"
`include "tests/prp_model_tests.svh"
`include "tests/cov_tests.svh"
`include "tests/xg_ptp_tests.svh"
`include "tests/xg_link_tests.svh"
`include "tests/xgmii_traffic_tests.svh"
`include "tests/lsdu_tests.svh"
`include "tests/reset_sync_tests.svh"

// Cycle budget of each test on the core clock of node 0; returns 0 for an unknown name
function automatic bit select_test(string name);
  case (name)
    "apb_regs": rsp_tb_env::budget = 60_000;
    "init_phase": rsp_tb_env::budget = 100_000;
    "mac_errors": rsp_tb_env::budget = 600_000;
    "ts_accuracy": rsp_tb_env::budget = 400_000;
    "time_set_slew": rsp_tb_env::budget = 200_000;
    "time_set_exact": rsp_tb_env::budget = 100_000;
    "time_seconds_wrap": rsp_tb_env::budget = 100_000;
    "reset_core": rsp_tb_env::budget = 800_000;
    "reset_rx": rsp_tb_env::budget = 600_000;
    "reset_tx": rsp_tb_env::budget = 600_000;
    "reset_tx_count": rsp_tb_env::budget = 600_000;
    "host_backpressure": rsp_tb_env::budget = 1_200_000;
    "host_errors": rsp_tb_env::budget = 200_000;
    "apb_commit": rsp_tb_env::budget = 800_000;
    "host_ring_host": rsp_tb_env::budget = 400_000;
    "host_prp_send": rsp_tb_env::budget = 300_000;
    "review_reset_core": rsp_tb_env::budget = 200_000;
    "review_corrupt_copy": rsp_tb_env::budget = 150_000;
    "review_short_loop": rsp_tb_env::budget = 120_000;
    "review_seq_counter": rsp_tb_env::budget = 80_000;
    "review_host_rate": rsp_tb_env::budget = 120_000;
    "review_commit_sweep": rsp_tb_env::budget = 150_000;
    "dup_seq_wrap": rsp_tb_env::budget = 100_000;
    "dup_forget_time": rsp_tb_env::budget = 150_000;
    "dup_close_copies": rsp_tb_env::budget = 250_000;
    "sup_ring": rsp_tb_env::budget = 200_000;
    "sup_prp_pair": rsp_tb_env::budget = 150_000;
    "sup_redbox": rsp_tb_env::budget = 200_000;
    "sup_host_flood": rsp_tb_env::budget = 300_000;
    "ring_host_traffic": rsp_tb_env::budget = 150_000;
    "ring_own_sole": rsp_tb_env::budget = 80_000;
    "ring_link_break": rsp_tb_env::budget = 150_000;
    "ring_bad_fcs_cut": rsp_tb_env::budget = 80_000;
    "ring_sync": rsp_tb_env::budget = 100_000;
    "ring_corrupt_short": rsp_tb_env::budget = 80_000;
    "ring_corrupt_header": rsp_tb_env::budget = 60_000;
    "ring_seq_wrap": rsp_tb_env::budget = 60_000;
    "ring_host_backpressure": rsp_tb_env::budget = 300_000;
    "ring_queue_credit": rsp_tb_env::budget = 80_000;
    "ring_buffer_exhaust": rsp_tb_env::budget = 900_000;
    "ring_line_rate": rsp_tb_env::budget = 120_000;
    "latency_idle_quick": rsp_tb_env::budget = 150_000;
    "latency_load_quick": rsp_tb_env::budget = 400_000;
    "tc_sync_bad_fcs": rsp_tb_env::budget = 80_000;
    "tc_sync_check": rsp_tb_env::budget = 600_000;
    "latency_idle": rsp_tb_env::budget = 8_000_000;
    "latency_load": rsp_tb_env::budget = 5_000_000;
    "tc_accuracy": rsp_tb_env::budget = 13_000_000;
    "prp_basic": rsp_tb_env::budget = 200_000;
    "ptp_port_kinds": rsp_tb_env::budget = 200_000;
    "prp_host_stalled": rsp_tb_env::budget = 150_000;
    "prp_commit_end": rsp_tb_env::budget = 800_000;
    "pdelay_loop": rsp_tb_env::budget = 400_000;
    "redbox_smoke": rsp_tb_env::budget = 400_000;
    "quadbox_smoke": rsp_tb_env::budget = 300_000;
    "redbox_san_ring": rsp_tb_env::budget = 400_000;
    "redbox_prp_pair": rsp_tb_env::budget = 400_000;
    "redbox_r2_sv": rsp_tb_env::budget = 400_000;
    "redbox_host_interlink": rsp_tb_env::budget = 150_000;
    "redbox_link_other_commit": rsp_tb_env::budget = 400_000;
    "redbox_dr4": rsp_tb_env::budget = 150_000;
    "redbox_proxy_table": rsp_tb_env::budget = 3_000_000;
    "redbox_link_proxy": rsp_tb_env::budget = 400_000;
    "ring_two_step": rsp_tb_env::budget = 100_000;
    "oc_sync_pairs": rsp_tb_env::budget = 1_200_000;
    "oc_first_pair": rsp_tb_env::budget = 200_000;
    "oc_accuracy": rsp_tb_env::budget = 25_000_000;
    "oc_failover_quick": rsp_tb_env::budget = 1_200_000;
    "oc_failover": rsp_tb_env::budget = 4_000_000;
    "bmc_ring": rsp_tb_env::budget = 700_000;
    "bmc_storm": rsp_tb_env::budget = 400_000;
    "bmc_storm_live_gm": rsp_tb_env::budget = 200_000;
    "bmc_bucket_resize": rsp_tb_env::budget = 200_000;
    "bmc_bucket_rate": rsp_tb_env::budget = 1_200_000;
    "bmc_reenable": rsp_tb_env::budget = 100_000;
    "gen_flood": rsp_tb_env::budget = 300_000;
    "gen_two_step_smoke": rsp_tb_env::budget = 300_000;
    "gen_two_step_slave": rsp_tb_env::budget = 600_000;
    "bmc_redbox_gm": rsp_tb_env::budget = 800_000;
    "bmc_redbox_gm_prp": rsp_tb_env::budget = 800_000;
    "gen_two_step": rsp_tb_env::budget = 800_000;
    "sup_smoke": rsp_tb_env::budget = 400_000;
    "step_ring": rsp_tb_env::budget = 200_000;
    "step_both_copies": rsp_tb_env::budget = 200_000;
    "step_lost_follow_up": rsp_tb_env::budget = 500_000;
    "step_timeouts": rsp_tb_env::budget = 1_600_000;
    "step_port_out": rsp_tb_env::budget = 300_000;
    "step_interlink": rsp_tb_env::budget = 300_000;
    "step_interlink_lost": rsp_tb_env::budget = 300_000;
    "pdelay_peers": rsp_tb_env::budget = 300_000;
    "pdelay_lost": rsp_tb_env::budget = 400_000;
    "pdelay_rx_reset_late": rsp_tb_env::budget = 300_000;
    "pdelay_miss_orders": rsp_tb_env::budget = 250_000;
    "pdelay_refused": rsp_tb_env::budget = 300_000;
    "pdelay_refused_reset": rsp_tb_env::budget = 400_000;
    "pdelay_ring": rsp_tb_env::budget = 300_000;
    "ptp_both_units": rsp_tb_env::budget = 300_000;
    "commit_every_rx_cycle": rsp_tb_env::budget = 4_000_000;
    "commit_rx_other_copy": rsp_tb_env::budget = 4_000_000;
    "redbox_ends_together": rsp_tb_env::budget = 100_000;
    "commit_every_tx_cycle": rsp_tb_env::budget = 4_000_000;
    "commit_every_tx_cycle_256": rsp_tb_env::budget = 2_500_000;
    "commit_tx_cut_256": rsp_tb_env::budget = 2_500_000;
    "commit_tx_window": rsp_tb_env::budget = 2_500_000;
    "quadbox_ring": rsp_tb_env::budget = 400_000;
    "quadbox_r3": rsp_tb_env::budget = 200_000;
    "quadbox_r4": rsp_tb_env::budget = 500_000;
    "quadbox_sync": rsp_tb_env::budget = 300_000;
    "quadbox_commit": rsp_tb_env::budget = 600_000;
    "tc_quadbox_check": rsp_tb_env::budget = 900_000;
    "tc_accuracy_quadbox": rsp_tb_env::budget = 3_000_000;
    "quadbox_gm": rsp_tb_env::budget = 400_000;
    "ptp_clock_id": rsp_tb_env::budget = 400_000;
    "bmc_gm_id_commit": rsp_tb_env::budget = 400_000;
    "pdelay_two_responders": rsp_tb_env::budget = 250_000;
    "servo_bad_origin": rsp_tb_env::budget = 150_000;
    "servo_time_set": rsp_tb_env::budget = 1_300_000;
    "servo_regs": rsp_tb_env::budget = 400_000;
    "reconfig_short": rsp_tb_env::budget = 600_000;
    "reconfig_run": rsp_tb_env::budget = 8_000_000;
    "prp_pair_model": rsp_tb_env::budget = 600_000;
    "latency_quadbox_idle": rsp_tb_env::budget = 2_000_000;
    "latency_quadbox_load": rsp_tb_env::budget = 2_000_000;
    "quadbox_return": rsp_tb_env::budget = 300_000;
    "quadbox_park": rsp_tb_env::budget = 300_000;
    "quadbox_host_both": rsp_tb_env::budget = 200_000;
    "redbox_link_tagged": rsp_tb_env::budget = 200_000;
    "queue_full": rsp_tb_env::budget = 200_000;
    "redbox_prp_repeat": rsp_tb_env::budget = 200_000;
    "quadbox_roles": rsp_tb_env::budget = 200_000;
    "xgmii_phy_loop": rsp_tb_env::budget = 200_000;
    "tc_xg_phase": rsp_tb_env::budget = 2_000_000;
    "tc_xg_check": rsp_tb_env::budget = 1_000_000;
    "tc_accuracy_xg": rsp_tb_env::budget = 20_000_000;
    "latency_xg_idle": rsp_tb_env::budget = 8_000_000;
    "latency_xg_idle_quick": rsp_tb_env::budget = 300_000;
    "latency_xg_load": rsp_tb_env::budget = 5_000_000;
    "latency_xg_load_quick": rsp_tb_env::budget = 500_000;
    "pdelay_xg": rsp_tb_env::budget = 300_000;
    "pdelay_xg_two_step": rsp_tb_env::budget = 300_000;
    "xg_fault": rsp_tb_env::budget = 1_500_000;
    "xg_sync_burst": rsp_tb_env::budget = 600_000;
    "xg_line_rate": rsp_tb_env::budget = 8_000_000;
    "xg_quota_flood": rsp_tb_env::budget = 4_000_000;
    "xg_reset_rx": rsp_tb_env::budget = 600_000;
    "xg_reset_tx": rsp_tb_env::budget = 600_000;
    "xg_attach": rsp_tb_env::budget = 800_000;
    "xg_commit_midframe": rsp_tb_env::budget = 400_000;
    "redbox_smoke_xg": rsp_tb_env::budget = 400_000;
    "redbox_san_ring_xg": rsp_tb_env::budget = 400_000;
    "redbox_prp_pair_xg": rsp_tb_env::budget = 400_000;
    "lsdu_cut_through": rsp_tb_env::budget = 800_000;
    "tx_reset_sync": rsp_tb_env::budget = 800_000;
    "tx_reset_sync_xg": rsp_tb_env::budget = 800_000;
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

task automatic run_test(string name);
  case (name)
    "apb_regs": test_apb_regs();
    "init_phase": test_init_phase();
    "mac_errors": test_mac_errors();
    "ts_accuracy": test_ts_accuracy();
    "time_set_slew": test_time_set_slew();
    "time_set_exact": test_time_set_exact();
    "time_seconds_wrap": test_time_seconds_wrap();
    "reset_core": test_reset_core();
    "reset_rx": test_reset_rx();
    "reset_tx": test_reset_tx();
    "reset_tx_count": test_reset_tx_count();
    "host_backpressure": test_host_backpressure();
    "host_errors": test_host_errors();
    "apb_commit": test_apb_commit();
    "host_ring_host": test_host_ring_host();
    "host_prp_send": test_host_prp_send();
    "review_reset_core": test_review_reset_core();
    "review_corrupt_copy": test_review_corrupt_copy();
    "review_short_loop": test_review_short_loop();
    "review_seq_counter": test_review_seq_counter();
    "review_host_rate": test_review_host_rate();
    "review_commit_sweep": test_review_commit_sweep();
    "dup_seq_wrap": test_dup_seq_wrap();
    "dup_forget_time": test_dup_forget_time();
    "dup_close_copies": test_dup_close_copies();
    "sup_ring": test_sup_ring();
    "sup_prp_pair": test_sup_prp_pair();
    "sup_redbox": test_sup_redbox();
    "sup_host_flood": test_sup_host_flood();
    "ring_host_traffic": test_ring_host_traffic();
    "ring_own_sole": test_ring_own_sole();
    "ring_link_break": test_ring_link_break();
    "ring_bad_fcs_cut": test_ring_bad_fcs_cut();
    "ring_sync": test_ring_sync();
    "ring_corrupt_short": test_ring_corrupt_short();
    "ring_corrupt_header": test_ring_corrupt_header();
    "ring_seq_wrap": test_ring_seq_wrap();
    "ring_host_backpressure": test_ring_host_backpressure();
    "ring_queue_credit": test_ring_queue_credit();
    "ring_buffer_exhaust": test_ring_buffer_exhaust();
    "ring_line_rate": test_ring_line_rate();
    "latency_idle_quick": test_latency_idle_quick();
    "latency_load_quick": test_latency_load_quick();
    "tc_sync_bad_fcs": test_tc_sync_bad_fcs();
    "tc_sync_check": test_tc_sync_check();
    "latency_idle": test_latency_idle();
    "latency_load": test_latency_load();
    "tc_accuracy": test_tc_accuracy();
    "prp_basic": test_prp_basic();
    "ptp_port_kinds": test_ptp_port_kinds();
    "prp_host_stalled": test_prp_host_stalled();
    "prp_commit_end": test_prp_commit_end();
    "pdelay_loop": test_pdelay_loop();
    "redbox_smoke": test_redbox_smoke();
    "quadbox_smoke": test_quadbox_smoke();
    "redbox_san_ring": test_redbox_san_ring();
    "redbox_prp_pair": test_redbox_prp_pair();
    "redbox_r2_sv": test_redbox_r2_sv();
    "redbox_host_interlink": test_redbox_host_interlink();
    "redbox_link_other_commit": test_redbox_link_other_commit();
    "redbox_dr4": test_redbox_dr4();
    "redbox_proxy_table": test_redbox_proxy_table();
    "redbox_link_proxy": test_redbox_link_proxy();
    "ring_two_step": test_ring_two_step();
    "oc_sync_pairs": test_oc_sync_pairs();
    "oc_first_pair": test_oc_first_pair();
    "oc_accuracy": test_oc_accuracy();
    "oc_failover_quick": test_oc_failover_quick();
    "oc_failover": test_oc_failover();
    "bmc_ring": test_bmc_ring();
    "bmc_storm": test_bmc_storm();
    "bmc_storm_live_gm": test_bmc_storm_live_gm();
    "bmc_bucket_resize": test_bmc_bucket_resize();
    "bmc_bucket_rate": test_bmc_bucket_rate();
    "bmc_reenable": test_bmc_reenable();
    "gen_flood": test_gen_flood();
    "gen_two_step_smoke": test_gen_two_step_smoke();
    "gen_two_step_slave": test_gen_two_step_slave();
    "bmc_redbox_gm": test_bmc_redbox_gm();
    "bmc_redbox_gm_prp": test_bmc_redbox_gm_prp();
    "gen_two_step": test_gen_two_step();
    "sup_smoke": test_sup_smoke();
    "step_ring": test_step_ring();
    "step_both_copies": test_step_both_copies();
    "step_lost_follow_up": test_step_lost_follow_up();
    "step_timeouts": test_step_timeouts();
    "step_port_out": test_step_port_out();
    "step_interlink": test_step_interlink();
    "step_interlink_lost": test_step_interlink_lost();
    "pdelay_peers": test_pdelay_peers();
    "pdelay_lost": test_pdelay_lost();
    "pdelay_rx_reset_late": test_pdelay_rx_reset_late();
    "pdelay_miss_orders": test_pdelay_miss_orders();
    "pdelay_refused": test_pdelay_refused();
    "pdelay_refused_reset": test_pdelay_refused_reset();
    "pdelay_ring": test_pdelay_ring();
    "ptp_both_units": test_ptp_both_units();
    "commit_every_rx_cycle": test_commit_every_rx_cycle();
    "commit_rx_other_copy": test_commit_rx_other_copy();
    "redbox_ends_together": test_redbox_ends_together();
    "commit_every_tx_cycle": test_commit_every_tx_cycle();
    "commit_every_tx_cycle_256": test_commit_every_tx_cycle_256();
    "commit_tx_cut_256": test_commit_tx_cut_256();
    "commit_tx_window": test_commit_tx_window();
    "quadbox_ring": test_quadbox_ring();
    "quadbox_r3": test_quadbox_r3();
    "quadbox_r4": test_quadbox_r4();
    "quadbox_sync": test_quadbox_sync();
    "quadbox_commit": test_quadbox_commit();
    "tc_quadbox_check": test_tc_quadbox_check();
    "tc_accuracy_quadbox": test_tc_accuracy_quadbox();
    "quadbox_gm": test_quadbox_gm();
    "ptp_clock_id": test_ptp_clock_id();
    "bmc_gm_id_commit": test_bmc_gm_id_commit();
    "pdelay_two_responders": test_pdelay_two_responders();
    "servo_bad_origin": test_servo_bad_origin();
    "servo_time_set": test_servo_time_set();
    "servo_regs": test_servo_regs();
    "reconfig_short": test_reconfig_short();
    "reconfig_run": test_reconfig_run();
    "prp_pair_model": test_prp_pair_model();
    "latency_quadbox_idle": test_latency_quadbox_idle();
    "latency_quadbox_load": test_latency_quadbox_load();
    "quadbox_return": test_quadbox_return();
    "quadbox_park": test_quadbox_park();
    "quadbox_host_both": test_quadbox_host_both();
    "redbox_link_tagged": test_redbox_link_tagged();
    "queue_full": test_queue_full();
    "redbox_prp_repeat": test_redbox_prp_repeat();
    "quadbox_roles": test_quadbox_roles();
    "xgmii_phy_loop": test_xgmii_phy_loop();
    "tc_xg_phase": test_tc_xg_phase();
    "tc_xg_check": test_tc_xg_check();
    "tc_accuracy_xg": test_tc_accuracy_xg();
    "latency_xg_idle": test_latency_xg_idle();
    "latency_xg_idle_quick": test_latency_xg_idle_quick();
    "latency_xg_load": test_latency_xg_load();
    "latency_xg_load_quick": test_latency_xg_load_quick();
    "pdelay_xg": test_pdelay_xg();
    "pdelay_xg_two_step": test_pdelay_xg_two_step();
    "xg_fault": test_xg_fault();
    "xg_sync_burst": test_xg_sync_burst();
    "xg_line_rate": test_xg_line_rate();
    "xg_quota_flood": test_xg_quota_flood();
    "xg_reset_rx": test_xg_reset_rx();
    "xg_reset_tx": test_xg_reset_tx();
    "xg_attach": test_xg_attach();
    "xg_commit_midframe": test_xg_commit_midframe();
    "redbox_smoke_xg": begin
      redbox_on_xgmii = 1'b1;
      test_redbox_smoke();
    end
    "redbox_san_ring_xg": begin
      redbox_on_xgmii = 1'b1;
      test_redbox_san_ring();
    end
    "redbox_prp_pair_xg": begin
      redbox_on_xgmii = 1'b1;
      test_redbox_prp_pair();
    end
    "lsdu_cut_through": test_lsdu_cut_through();
    "tx_reset_sync": test_tx_reset_sync();
    "tx_reset_sync_xg": test_tx_reset_sync_xg();
    default: ;
  endcase
endtask
