// ATTACHMENT OF PORT 4
localparam int XG_IDLE_WAIT = 20_000;  // core cycles allowed for XG_STATUS.IDLE

bit redbox_on_xgmii;  // the RedBox tests attach port 4 to the XGMII before they set pair 0

function automatic bit xgmii_attached(int node);
  return rsp_tb_env::xgmii.exists(node) && rsp_tb_env::xgmii[node];
endfunction

task automatic xgmii_wait_idle(int node, output bit idle);
  rsp_node              sw = rsp_tb_env::node(node);
  rsp_apb_master        apb = rsp_tb_env::apb(node);
  longint               start = sw.cycle_count;
  bit            [31:0] status;
  do
    apb.read_ok(REG_XG_STATUS, status);
  while (!status[XG_IDLE] && sw.cycle_count - start < XG_IDLE_WAIT);
  idle = status[XG_IDLE];
endtask

// Takes port 4 out of service, selects its attachment and puts it back as it was
task automatic xgmii_attach(int node, bit on);
  rsp_apb_master        apb = rsp_tb_env::apb(node);
  bit            [31:0] ctrl;
  bit            [31:0] value;
  bit                   idle;
  bit                   err;
  apb.read_ok(port_reg(XGMII_PORT, REG_PORT_CTRL), ctrl);
  if (ctrl & CTRL_ENABLE) begin
    apb.write_ok(port_reg(XGMII_PORT, REG_PORT_CTRL), ctrl & ~CTRL_ENABLE);
    commit_ports(node, 7'h1 << XGMII_PORT);
  end
  xgmii_wait_idle(node, idle);
  rsp_tb_env::check(
      idle, $sformatf(
      "n%0d: XG_STATUS.IDLE still clear %0d cycles after port 4 left service", node, XG_IDLE_WAIT));
  apb.write(REG_XG_CTRL, 32'(on), err);
  apb.read_ok(REG_XG_CTRL, value);
  rsp_tb_env::check(
      !err && value[0] == on, $sformatf(
      "n%0d: XG_CTRL.ATTACH write of %0d: pslverr %0d, reads %0d", node, on, err, value[0]));
  rsp_tb_env::xgmii[node] = on;
  rsp_tb_stimulus::line($sformatf("n%0d port 4 on %s", node, on ? "XGMII" : "GMII"));
  if (ctrl & CTRL_ENABLE) begin
    apb.write_ok(port_reg(XGMII_PORT, REG_PORT_CTRL), ctrl);
    commit_ports(node, 7'h1 << XGMII_PORT);
  end
endtask

// PHY MODEL ON ITS OWN LINES
function automatic void xgmii_check_delivered(string label, rsp_frame sent, rsp_frame seen,
                                              bit [1:0] lane_rule, realtime edge0);
  realtime sample = seen.sfd_time - 0.8 * seen.sfd_lane;
  realtime offset = sample - edge0;
  real     cycles = offset / 6.4;
  rsp_tb_env::check(seen.same(sent), $sformatf(
                    "%s: bytes differ %s", label, diff_text(seen.data, sent.data)));
  rsp_tb_env::check(seen.fcs_ok && !seen.er_seen && !seen.cut && seen.preamble == 7, $sformatf(
                    "%s: fcs_ok %0d er %0d cut %0d preamble %0d",
                    label,
                    seen.fcs_ok,
                    seen.er_seen,
                    seen.cut,
                    seen.preamble
                    ));
  rsp_tb_env::check(seen.lane == 0 || seen.lane == 4, $sformatf(
                    "%s: start in lane %0d", label, seen.lane));
  rsp_tb_env::check(lane_rule == 0 || seen.lane == (lane_rule == 1 ? 0 : 4), $sformatf(
                    "%s: start in lane %0d", label, seen.lane));
  rsp_tb_env::check(seen.sfd_lane == (seen.lane + 7) % 8, $sformatf(
                    "%s: SFD in lane %0d after a start in lane %0d", label, seen.sfd_lane, seen.lane
                    ));
  rsp_tb_env::check(
      cycles - $floor(cycles + 0.5) < 1e-6 && $floor(cycles + 0.5) - cycles < 1e-6, $sformatf(
      "%s: SFD time %0.4f ns is not a receive edge plus its lane", label, seen.sfd_time));
endfunction

task automatic test_xgmii_phy_loop();
  rsp_xgmii_phy phy = rsp_tb_env::xphy(0);
  rsp_frame     sent[$];
  realtime      edge0;
  real          average;
  real          slack;

  bring_up(0);
  phy.clear();
  phy.clear_stats();
  phy.rx_cycles(1);
  edge0 = phy.last_rx_edge;

  // Back to back at the average gap
  phy.start_lane = -1;
  for (int i = 0; i < 60; i++) begin
    rsp_frame frame = data_frame(GROUP_ADDR, PEER_ADDR, $urandom_range(60, 300));
    sent.push_back(frame);
    phy.send(frame);
  end
  phy.wait_idle(100_000);
  phy.rx_cycles(4);
  rsp_tb_env::check(phy.delivered.size() == sent.size(), $sformatf(
                    "%0d frames seen of %0d", phy.delivered.size(), sent.size()));
  foreach (phy.delivered[i]) begin
    if (i >= sent.size()) break;
    xgmii_check_delivered($sformatf("back to back %0d", i), sent[i], phy.delivered[i], 0, edge0);
  end
  average = phy.gap_average(0);
  slack = 3.0 / phy.gap_count[0];
  rsp_tb_env::check(phy.gap_count[0] == sent.size() - 1 && average >= 12.0 - slack &&
                    average <= 12.0 + slack && phy.gap_min[0] >= 9 && phy.gap_max[0] <= 15,
                    $sformatf("%0d gaps, average %0.3f, from %0d to %0d bytes", phy.gap_count[0],
                              average, phy.gap_min[0], phy.gap_max[0]));
  rsp_tb_env::check(phy.starts[0][0] > 0 && phy.starts[0][1] > 0, $sformatf(
                    "starts in lane 0 and 4: %0d and %0d", phy.starts[0][0], phy.starts[0][1]));

  // Fixed lanes, PCS idle insertion and deletion
  for (int rule = 1; rule <= 2; rule++) begin
    phy.clear();
    phy.clear_stats();
    sent.delete();
    phy.start_lane  = rule == 1 ? 0 : 4;
    phy.pcs_percent = 50;
    for (int i = 0; i < 30; i++) begin
      rsp_frame frame = data_frame(GROUP_ADDR, PEER_ADDR, $urandom_range(60, 200));
      frame.gap = $urandom_range(9, 16);
      sent.push_back(frame);
      phy.send(frame);
    end
    phy.wait_idle(100_000);
    phy.rx_cycles(4);
    rsp_tb_env::check(
        phy.delivered.size() == sent.size(), $sformatf(
        "lane rule %0d: %0d frames seen of %0d", rule, phy.delivered.size(), sent.size()));
    foreach (phy.delivered[i]) begin
      if (i >= sent.size()) break;
      xgmii_check_delivered($sformatf("lane rule %0d frame %0d", rule, i), sent[i],
                            phy.delivered[i], 2'(rule), edge0);
    end
    rsp_tb_env::check(phy.gap_min[0] >= 5, $sformatf("lane rule %0d: gap of %0d bytes", rule,
                                                     phy.gap_min[0]));
  end
  phy.start_lane  = 8;
  phy.pcs_percent = 0;

  // Errors
  phy.clear();
  begin
    rsp_frame error_char = data_frame(GROUP_ADDR, PEER_ADDR, 100);
    rsp_frame idle_char = data_frame(GROUP_ADDR, PEER_ADDR, 100);
    rsp_frame bad_fcs = data_frame(GROUP_ADDR, PEER_ADDR, 100);
    error_char.er_at  = 37;
    idle_char.ctrl_at = 50;
    bad_fcs.fcs_bad   = 1'b1;
    phy.send(error_char);
    phy.send(idle_char);
    phy.send(bad_fcs);
    phy.wait_idle(10_000);
    phy.rx_cycles(4);
    rsp_tb_env::check(phy.delivered.size() == 3, $sformatf(
                      "%0d of 3 errored frames seen", phy.delivered.size()));
    if (phy.delivered.size() == 3) begin
      rsp_tb_env::check(
          phy.delivered[0].er_seen && !phy.delivered[0].cut && !phy.delivered[0].fcs_ok,
          "error character not seen");
      rsp_tb_env::check(
          phy.delivered[1].er_seen && phy.delivered[1].cut && phy.delivered[1].data.size() == 46,
          "idle in a frame did not cut it");
      rsp_tb_env::check(
          !phy.delivered[2].er_seen && !phy.delivered[2].fcs_ok && phy.delivered[2].same(bad_fcs),
          "bad FCS not seen");
    end
  end

  // Fault sequences
  phy.clear_stats();
  phy.fault(rsp_xgmii_phy::LocalFault, 10);
  phy.fault(rsp_xgmii_phy::RemoteFault, 4, 20);
  phy.wait_idle(10_000);
  rsp_tb_env::check(
      phy.sequences[0][0] == 10 && phy.sequences[0][1] == 4, $sformatf(
      "fault sequences seen %0d local, %0d remote", phy.sequences[0][0], phy.sequences[0][1]));
  phy.clear();
  begin
    rsp_frame long_frame = data_frame(GROUP_ADDR, PEER_ADDR, 1500);
    phy.send(long_frame);
    #300ns;
    phy.fault_now(rsp_xgmii_phy::RemoteFault, 8);
    phy.wait_idle(10_000);
    phy.rx_cycles(4);
    rsp_tb_env::check(
        phy.delivered.size() == 1 && phy.delivered[0].cut &&
                      phy.delivered[0].data.size() < 1500 && phy.sequences[0][1] == 12,
        $sformatf(
        "fault in a frame: %0d frames, %0d remote sequences",
        phy.delivered.size(),
        phy.sequences[0][1]
        ));
  end
  rsp_tb_env::check(
      phy.violations[0] == 0, $sformatf(
      "receive lines: %0d violations, first %s", phy.violations[0], phy.violation_text[0]));

  // Port 4 is on GMII, so the XGMII transmit lines carry idle only
  rsp_tb_env::check(
      phy.words[1] > 100 && phy.idle_words[1] == phy.words[1] && phy.received.size() == 0,
      $sformatf(
      "XGMII transmit lines on GMII: %0d words, %0d idle, %0d frames",
      phy.words[1],
      phy.idle_words[1],
      phy.received.size()
      ));
endtask
