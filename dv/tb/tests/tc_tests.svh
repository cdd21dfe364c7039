// TRANSPARENT CLOCK

localparam realtime TC_LIMIT = 5ns;
localparam longint TC_LINK_DELAY_A = 64'h0032_8000;  // 50.5 ns
localparam longint TC_LINK_DELAY_B = 64'h0010_4000;  // 16.25 ns

// One-step Sync as an upstream HSR node sends it. A suffix after the PTP message makes it long
// enough that a bad FCS is found only after its cut-through copy has started.
function automatic rsp_model_pkg::rsp_model_frame tc_sync(int index, bit vlan, int suffix = 0);
  rsp_model_pkg::rsp_model_frame sync = rsp_model_pkg::model_make_sync(
      RING_FOREIGN_BASE + 48'h50,
      16'(index),
      longint'($urandom_range(
          100_000
      )) * 65536 + $urandom_range(
          65535
      ),
      vlan,
      16'hE00A,
      {
        48'(index / 8), 32'(index % 8 * 125_000_000)
      }
  );
  repeat (suffix) sync.data.push_back(8'($urandom));
  sync.insert_hsr_tag(4'(index % 2), 16'h1000 + 16'(index));
  return sync;
endfunction

// Port clocks at the edges of their tolerance, link delays on both ring ports of pair 0.
task automatic tc_setup();
  rsp_gmii_phy port_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy port_b = rsp_tb_env::phy(0, 1);
  port_a.rx_ppm = 100.0;
  port_a.tx_ppm = -100.0;
  port_b.rx_ppm = -100.0;
  port_b.tx_ppm = 100.0;
  ring_start(1);
  ring_set_link_delay(0, 0, TC_LINK_DELAY_A);
  ring_set_link_delay(0, 1, TC_LINK_DELAY_B);
endtask

function automatic void tc_report(int syncs, int held = 0);
  int checked = 0;
  realtime worst = 0;
  foreach (model_board.residence_error[kind]) begin
    rsp_model_pkg::rsp_model_stat stat = model_board.residence_error[kind];
    checked += stat.count;
    if (stat.worst > worst) worst = stat.worst;
    $display("MEASURE tc error %s %0.3f ns worst over %0d Syncs", kind, stat.worst / 1ns,
             stat.count);
  end
  $display("WORST tc error %0.3f ns over %0d Syncs, limit %0.1f ns", worst / 1ns, checked,
           TC_LIMIT / 1ns);
  rsp_tb_env::check(checked == syncs + held, $sformatf(
                    "%0d of %0d Syncs had their correctionField checked", checked, syncs + held));
  if (held > 0) tc_report_held(held);
endfunction

// The converted Syncs alone, with the longest time one of them was held.
function automatic void tc_report_held(int held);
  rsp_model_pkg::rsp_model_seen by_match[rsp_model_pkg::rsp_model_expect];
  rsp_model_pkg::rsp_model_stepconv conv = model_board.nodes[0].stepconv;
  realtime worst = 0;
  realtime longest = 0;
  int count = 0;
  foreach (model_board.seen[i]) begin
    if (model_board.seen[i].match != null)
      by_match[model_board.seen[i].match] = model_board.seen[i];
  end
  foreach (conv.releases[i]) begin
    rsp_model_pkg::rsp_model_expect exp = conv.releases[i].exp;
    rsp_model_pkg::rsp_model_frame out;
    realtime residence;
    realtime error;
    if (!by_match.exists(exp) || exp.port >= NUM_GMII) continue;
    out = by_match[exp].frame;
    residence = out.sfd_time - exp.in_time;
    error = real'(out.ptp_correction() - exp.in_corr - model_board.nodes[0].link_delay[exp.in_port]) /
        65536.0 * 1ns - residence;
    if (error < 0) error = -error;
    if (error > worst) worst = error;
    if (conv.releases[i].follow_up.frame.sfd_time - exp.in_time > longest)
      longest = conv.releases[i].follow_up.frame.sfd_time - exp.in_time;
    count++;
  end
  $display(
      "WORST tc error held %0.3f ns over %0d two-step Syncs held up to %0.1f us, limit %0.1f ns",
      worst / 1ns, count, longest / 1us, TC_LIMIT / 1ns);
  rsp_tb_env::check(count == held, $sformatf(
                    "%0d of %0d two-step Syncs were converted and checked", count, held));
endfunction

// Two-step Syncs whose Follow_Up comes up to max_hold later, on a core clock off its nominal
// rate by clk_ppm with FREQ_ADJ correcting it, so that the rate of the residence counter shows
// over a long hold. Syncs start every spacing, alternating between ports 0 and 1.
task automatic tc_run_held(int held, realtime max_hold, realtime spacing, real clk_ppm);
  step_core_offset(0, clk_ppm);
  for (int i = 0; i < held; i++) begin
    automatic int port = i % 2;
    automatic realtime hold = max_hold * ((i * 7) % held + 1) / held;
    automatic rsp_model_pkg::rsp_model_frame sync;
    automatic rsp_model_pkg::rsp_model_frame follow_up;
    step_pair(RING_FOREIGN_BASE + 48'h70, 16'(i), 16'h4000 + 16'(2 * i), {3'd0, 1'(i / 2 % 2)},
              i % 3 == 2, sync, follow_up);
    fork
      begin
        ring_phy_send(0, port, sync, 12);
        #(hold);
        ring_phy_send(0, port, follow_up, 12);
      end
    join_none
    #(spacing);
  end
  #(max_hold);
endtask

// Syncs both ways between ports 0 and 1, idle and behind maximum-size host frames, then
// two-step Syncs held for their Follow_Up.
task automatic tc_run(int syncs, int flood_every, int held = 0, realtime max_hold = 0,
                      realtime spacing = 0);
  int good = 0;
  tc_setup();
  ring_host_gap(0, 0);
  for (int i = 0; i < syncs; i++) begin
    int port = $urandom_range(9) < 6 ? 0 : 1;
    if (flood_every > 0 && i % flood_every == 0)
      repeat (2) model_probe.host_send(0, ring_data_frame(RING_GROUP, ring_node_addr(0), 1518), 0);
    ring_phy_send(0, port, tc_sync(i, i % 3 == 1), $urandom_range(100, 12));
    good++;
    if (rsp_tb_env::phy(0, port).settled_queued() > 8) rsp_tb_env::phy(0, port).wait_idle(1ms);
  end
  if (held > 0) begin
    ring_drain(5us);
    tc_run_held(held, max_hold, spacing, 37.3);
  end
  ring_drain(20us);
  ring_check();
  tc_report(good, held);
endtask

// A Sync that turns out corrupt leaves with a bad FCS, and the Syncs behind it are not disturbed.
task automatic test_tc_sync_bad_fcs();
  rsp_model_pkg::rsp_model_frame sync;
  tc_setup();
  for (int i = 0; i < 12; i++) begin
    sync = tc_sync(i, i % 2 == 1, i % 4 == 2 ? 300 : 0);
    if (i % 4 == 2) sync.fcs_ok = 1'b0;
    ring_phy_send(0, 0, sync, 200);
  end
  ring_drain(20us);
  ring_check();
  tc_report(9);
  begin
    rsp_gmii_phy out = rsp_tb_env::phy(0, 1);
    int bad = 0;
    foreach (out.received[i]) bad += !out.received[i].fcs_ok;
    rsp_tb_env::check(bad == 3, $sformatf("%0d Syncs left with a bad FCS, 3 were corrupt", bad));
  end
endtask

task automatic test_tc_sync_check();
  tc_run(300, 25, 8, 100us, 30us);
endtask

task automatic test_tc_accuracy();
  tc_run(10_000, 40, 40, 1ms, 170us);
endtask
