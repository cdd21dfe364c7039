// TX_RESET_SYNC, TX_RESET_SYNC_XG
// Bursts of one-step Syncs enter port 0 and are forwarded to the egress port (port 1 by
// cut-through, or port 4 on the XGMII of an HSR-SAN RedBox), with three host frames for that port
// alone in each burst. The egress transmit reset is pulsed for 4 to 400 of its clock cycles in the
// middle of most bursts. Every frame on the egress pins must be whole with a good FCS, or be the
// one frame cut by a reset. The first Sync that arrives after a reset ends must not wait on an
// idle port for longer than the bound below. The model checks the correctionField of every Sync
// that leaves, and every frame queued for the egress port counts once in TX_FRAMES or
// TX_RESET_DROP.

localparam int TXR_BURST_SYNCS = 6;
localparam int TXR_HOST_LONGEST = 300;  // host frame bytes without FCS
localparam realtime TXR_RING_LATENCY = 1us;  // ring port to ring port target
localparam realtime TXR_XG_READ_AHEAD = 2.4us;  // wait of a ring frame for port 4 at 10 Gb/s
localparam realtime TXR_RESUME = 13 * 8ns + 13 * 2.5ns;  // after a GMII transmit reset ends
localparam realtime TXR_EITHER = 100ns;  // FCS end before a reset, counted in either counter

realtime txr_burst_start[$];  // one entry per reset
realtime txr_asserted[$];  // time step that drives the reset low, one clock edge before it acts
realtime txr_released[$];
realtime txr_ends[$];  // closing edge of each frame on the egress pins
bit      txr_in_reset;

// A Sync as an upstream ring node sends it
function automatic rsp_model_pkg::rsp_model_frame txr_sync(int index);
  return tc_sync(index, index % 3 == 1);
endfunction

// Time the first Sync after a reset may spend waiting while the egress port is idle. On a GMII
// port that is the ring latency target plus the resume the specification allows after the reset
// ends (13 transmit and 13 core cycles), plus the time to drop one frame whose first word reached
// the port during the reset, taken as the wire time of the longest frame of the test. Port 4 at
// 10 Gb/s takes a whole frame first, may read up to 2.4 us ahead, and starts a Sync 102.4 ns
// after it is ready.
function automatic realtime txr_idle_bound(int egress, rsp_model_pkg::rsp_model_frame sync);
  realtime byte_time = rsp_tb_env::port(0, egress).byte_time * 1ns;
  realtime dropping = (TXR_HOST_LONGEST + FCS_BYTES + 20) * byte_time;
  if (egress == XGMII_PORT)
    return (sync.length() + FCS_BYTES) * 8ns + TXR_RING_LATENCY + TXR_XG_READ_AHEAD + 102.4ns +
        dropping;
  return TXR_RING_LATENCY + TXR_RESUME + dropping;
endfunction

// Time within [from, to] in which the egress port was busy with frames other than frame `skip`,
// each from its preamble (on the XGMII from the timed start of a Sync) to the end of its gap
function automatic realtime txr_busy(int egress, int skip, realtime from, realtime to);
  rsp_phy  phy = rsp_tb_env::port(0, egress);
  realtime byte_time = phy.byte_time * 1ns;
  realtime busy = 0;
  realtime covered = from;
  foreach (phy.received[i]) begin
    rsp_model_pkg::rsp_model_frame view = rsp_model_pkg::rsp_model_probe::from_tb(phy.received[i]);
    realtime first = txr_ends[i] - (view.length() + FCS_BYTES + 8) * byte_time;
    realtime last = txr_ends[i] + 12 * byte_time;
    if (i == skip) continue;
    if (egress == XGMII_PORT && view.is_ptp_event()) first -= 102.4ns;
    if (first < covered) first = covered;
    if (last > to) last = to;
    if (last > first) begin
      busy += last - first;
      covered = last;
    end
  end
  return busy;
endfunction

// Transmit clock edge at which the monitor of the egress port closed each frame it saw
task automatic txr_watch_ends(rsp_phy phy);
  forever begin
    phy.tx_cycles(1);
    while (txr_ends.size() < phy.received.size()) txr_ends.push_back($realtime);
  end
endtask

// Index of the reset that cut frame `index` of the egress port on the wire, or -1. The frame
// must have closed within a few clock cycles of the reset, which takes effect at the first
// transmit edge after the time step that drives it.
function automatic int txr_cut_by(int index);
  foreach (txr_asserted[r]) begin
    realtime latest = txr_asserted[r] + 56ns;
    if (latest > txr_released[r] + 16ns) latest = txr_released[r] + 16ns;
    if (txr_ends[index] > txr_asserted[r] - 16ns && txr_ends[index] < latest) return r;
  end
  return -1;
endfunction

// The egress reset, pulsed while the port sends a frame or at a random point of the burst
task automatic txr_pulse(int egress, int hold);
  rsp_node sw = rsp_tb_env::node(0);
  rsp_phy  phy = rsp_tb_env::port(0, egress);
  realtime limit = $realtime + 3us;
  if ($urandom_range(2) != 0) begin
    if (egress == XGMII_PORT) begin
      rsp_xgmii_phy xphy = rsp_tb_env::xphy(0);
      do @(posedge xphy.vif.tx_clk); while (!xphy.active[1] && $realtime < limit);
    end else begin
      rsp_gmii_phy gphy = rsp_tb_env::phy(0, egress);
      do @(posedge gphy.vif.tx_clk); while (gphy.vif.tx_en !== 1'b1 && $realtime < limit);
    end
    #($urandom_range(60) * phy.byte_time * 1ns);
  end else begin
    #($urandom_range(1500) * 1ns);
  end
  txr_asserted.push_back($realtime);
  txr_in_reset = 1'b1;
  if (egress == XGMII_PORT) sw.reset_xgmii_tx(hold);
  else sw.reset_tx(egress, hold);
  txr_released.push_back($realtime);
  txr_in_reset = 1'b0;
endtask

// One burst. With a reset, Syncs go on until two have been sent after it ended.
task automatic txr_burst(int egress, int host_dest, bit with_reset, inout int index);
  rsp_gmii_phy port_a = rsp_tb_env::phy(0, 0);
  realtime start = $realtime;
  int reset_after = $urandom_range(3, 1);
  int after_release = 0;
  bit pulsed = 1'b0;
  int sent = 0;

  for (int i = 0; i < 3; i++)
    model_probe.host_send(0, ring_data_frame(RING_FOREIGN_BASE + 48'h30 + 48'(i), ring_node_addr(0),
                                             $urandom_range(TXR_HOST_LONGEST, 60)), host_dest);
  while (sent < TXR_BURST_SYNCS || (with_reset && (txr_in_reset || after_release < 2))) begin
    bit late = pulsed && !txr_in_reset;
    ring_phy_send(0, 0, txr_sync(index), $urandom_range(60, 12));
    index++;
    sent++;
    after_release += late;
    if (with_reset && sent == reset_after) begin
      automatic int hold = $urandom_range(400, 4);
      txr_burst_start.push_back(start);
      txr_in_reset = 1'b1;
      pulsed = 1'b1;
      fork
        txr_pulse(egress, hold);
      join_none
    end
    while (port_a.settled_queued() != 0) #8ns;
    #($urandom_range(600, 50) * 1ns);
  end
endtask

// Each frame on the egress pins is whole with a good FCS, or was cut on the wire by a reset.
// Returns the whole frames, those whose FCS ended just before a reset, and the cut ones.
function automatic void txr_check_pins(int egress, output int whole, output int either,
                                       output int cut);
  rsp_phy phy = rsp_tb_env::port(0, egress);
  whole  = 0;
  either = 0;
  cut    = 0;
  foreach (phy.received[i]) begin
    rsp_frame frame = phy.received[i];
    realtime  ends = txr_ends[i];
    int       reset = txr_cut_by(i);
    bit       good = frame.fcs_ok && !frame.cut && frame.data.size() >= MIN_FRAME_BYTES;
    string    after = "";
    if (good) begin
      whole++;
      foreach (txr_asserted[r])
        if (ends > txr_asserted[r] - TXR_EITHER && ends < txr_asserted[r] + 32ns) either++;
      continue;
    end
    if (reset >= 0) begin
      cut++;
      continue;
    end
    foreach (txr_released[r]) begin
      if (txr_released[r] < ends)
        after = $sformatf(", %0.1f ns after the reset released at %0.1f ns",
                          (ends - txr_released[r]) / 1ns, txr_released[r] / 1ns);
    end
    rsp_tb_log::error($sformatf(
                      "port %0d sent a %0d-byte frame (%0d bytes and %s FCS 0x%08x%s) that ended at %0.1f ns%s; a frame leaves whole and at least 60 bytes long without FCS unless a reset cuts it on the wire",
                      egress,
                      frame.data.size() + FCS_BYTES,
                      frame.data.size(),
                      frame.fcs_seen == ~frame.fcs() ? "the complemented" : (frame.fcs_ok ? "a good" : "a bad"),
                      frame.fcs_seen,
                      frame.sfd_seen ? "" : ", no SFD",
                      ends / 1ns,
                      after
                      ));
  end
endfunction

// The first Sync into port 0 after each reset leaves the egress port without waiting on an idle
// port for longer than the bound above. Time the port spends on other frames meanwhile (a local
// frame taken before the Sync was queued, or ring frames of a higher priority) does not count.
function automatic void txr_check_resume(int egress, output realtime worst);
  rsp_gmii_phy port_a = rsp_tb_env::phy(0, 0);
  rsp_phy      phy = rsp_tb_env::port(0, egress);
  worst = 0;
  foreach (txr_released[r]) begin
    rsp_model_pkg::rsp_model_frame sync;
    string   key;
    int      index = -1;
    realtime first_out = -1;
    realtime left;
    realtime idle;
    realtime bound;
    foreach (port_a.delivered[i]) begin
      if (port_a.delivered[i].sfd_time >= txr_released[r]) begin
        sync = rsp_model_pkg::rsp_model_probe::from_tb(port_a.delivered[i]);
        break;
      end
    end
    if (sync == null) begin
      rsp_tb_log::error($sformatf("no Sync entered port 0 after the reset released at %0.1f ns",
                                  txr_released[r] / 1ns));
      continue;
    end
    bound = txr_idle_bound(egress, sync);
    if (egress == XGMII_PORT) begin
      sync.strip_hsr_tag();
      sync.pad();
    end
    key = sync.match_key();
    foreach (phy.received[i]) begin
      if (phy.received[i].sfd_time > txr_released[r] && first_out < 0)
        first_out = phy.received[i].sfd_time;
      if (rsp_model_pkg::rsp_model_probe::from_tb(phy.received[i]).match_key() == key) begin
        index = i;
        break;
      end
    end
    if (index < 0) begin
      rsp_tb_log::error($sformatf(
                        "port %0d never sent the first Sync (SFD in at %0.1f ns) after the reset released at %0.1f ns",
                        egress,
                        sync.sfd_time / 1ns,
                        txr_released[r] / 1ns
                        ));
      continue;
    end
    left = phy.received[index].sfd_time;
    idle = left - sync.sfd_time - txr_busy(egress, index, sync.sfd_time, left);
    if (idle > worst) worst = idle;
    rsp_tb_env::check(idle <= bound, $sformatf(
                      "port %0d sent the first Sync after the reset released at %0.1f ns %0.1f ns after its SFD came in at %0.1f ns, and stood idle for %0.1f ns of that, bound %0.1f ns (its first frame after the release started %0.1f ns after it)",
                      egress,
                      txr_released[r] / 1ns,
                      (left - sync.sfd_time) / 1ns,
                      sync.sfd_time / 1ns,
                      idle / 1ns,
                      bound / 1ns,
                      (first_out - txr_released[r]) / 1ns
                      ));
  end
endfunction

// The model check of ring_check, with every copy for the egress port that was queued in a burst
// before its reset ended made optional, and the frames cut by a reset taken out of what it sees.
// offered gives the frames the model expects on the egress port.
task automatic txr_model_check(input int egress, output int offered);
  rsp_model_pkg::rsp_model_node model = model_board.nodes[0];
  offered = 0;
  model_probe.collect();
  for (int i = model_board.seen.size() - 1; i >= 0; i--) begin
    rsp_model_pkg::rsp_model_seen item = model_board.seen[i];
    if (item.node != 0 || item.port != egress || item.frame.fcs_ok) continue;
    if (txr_cut_by(item.pcap_frame - 1) >= 0) model_board.seen.delete(i);
  end
  model_board.learn_seq(model);
  model.run();
  foreach (model.expected[i]) begin
    rsp_model_pkg::rsp_model_expect exp = model.expected[i];
    if (exp.port != egress) continue;
    offered++;
    foreach (txr_released[r]) begin
      if (exp.in_time >= txr_burst_start[r] && exp.in_time <= txr_released[r]) begin
        exp.must = 1'b0;
        exp.deliver = 1'b0;
      end
    end
  end
  model_board.check();
  model_probe.write_expectations(rsp_tb_env::run_dir);
  rsp_tb_env::note($sformatf("model: %0d frames matched, %0d errors", model_board.matched_frames,
                             model_board.errors));
  check_pcaps();
endtask

task automatic txr_run(int egress, int bursts);
  int        index = 0;
  int        host_dest = egress == XGMII_PORT ? XG_HOST_PORT4 : 2 + egress;
  counters_t earlier;
  counters_t later;
  counters_t ingress_earlier;
  counters_t ingress_later;
  int        whole;
  int        either;
  int        cut;
  int        offered;
  int        counted;
  int        dropped;
  int        synced = 0;
  realtime   worst = 0;
  realtime   idle_worst;

  ring_set_link_delay(0, 0, TC_LINK_DELAY_A);
  ring_host_gap(0, 0);
  fork
    txr_watch_ends(rsp_tb_env::port(0, egress));
  join_none
  read_counters(0, egress, earlier);
  read_counters(0, 0, ingress_earlier);

  // No reset in the first and the last burst
  for (int burst = 0; burst < bursts; burst++) begin
    txr_burst(egress, host_dest, burst > 0 && burst < bursts - 1, index);
    ring_drain(5us);
  end
  ring_drain(30us);
  read_counters(0, egress, later);
  read_counters(0, 0, ingress_later);

  txr_check_pins(egress, whole, either, cut);
  txr_check_resume(egress, idle_worst);
  $display("MEASURE resume idle %0.1f ns worst over %0d resets", idle_worst / 1ns,
           txr_released.size());
  txr_model_check(egress, offered);
  foreach (model_board.residence_error[kind]) begin
    synced += model_board.residence_error[kind].count;
    if (model_board.residence_error[kind].worst > worst) worst = model_board.residence_error[kind].worst;
  end
  rsp_tb_env::check(synced > 0, "no forwarded Sync had its correctionField checked");
  $display("MEASURE tc error %0.3f ns worst over %0d Sync copies", worst / 1ns, synced);
  counted = delta(earlier, later, CNT_TX_FRAMES);
  dropped = delta(earlier, later, CNT_TX_RESET_DROP);
  rsp_tb_env::note($sformatf(
                   "port %0d: %0d resets, %0d frames queued, %0d whole, %0d cut, TX_FRAMES %0d, TX_RESET_DROP %0d",
                   egress,
                   txr_released.size(),
                   offered,
                   whole,
                   cut,
                   counted,
                   dropped
                   ));
  rsp_tb_env::check(cut > 0, "no reset cut a frame on the wire");
  rsp_tb_env::check(counted <= whole && counted + either >= whole, $sformatf(
                    "port %0d: TX_FRAMES moved by %0d with %0d whole frames seen, %0d of them ended just before a reset",
                    egress,
                    counted,
                    whole,
                    either
                    ));
  rsp_tb_env::check(counted + dropped == offered, $sformatf(
                    "port %0d: TX_FRAMES %0d and TX_RESET_DROP %0d for %0d frames queued",
                    egress,
                    counted,
                    dropped,
                    offered
                    ));
  rsp_tb_env::check(whole <= offered && offered - whole >= cut, $sformatf(
                    "port %0d: %0d whole and %0d cut frames for %0d frames queued",
                    egress,
                    whole,
                    cut,
                    offered
                    ));
  check_delta("transmit reset", egress, earlier, later, CNT_TX_UNDERRUN, 0);
  check_delta("transmit reset", egress, earlier, later, CNT_DROP_FULL, 0);
  check_delta("transmit reset", 0, ingress_earlier, ingress_later, CNT_DROP_CREDIT, 0);
  check_delta("transmit reset", 0, ingress_earlier, ingress_later, CNT_DROP_NOCELL, 0);
endtask

task automatic test_tx_reset_sync();
  ring_start(1);
  model_board.nodes[0].commit_at($realtime);
  txr_run(1, test_count("bursts", 12));
endtask

task automatic test_tx_reset_sync_xg();
  xg_start(1);
  redbox_set(0, 0, MODE_HSR_SAN);
  ring_set_link_delay(0, XGMII_PORT, 64'h0007_2000);
  txr_run(XGMII_PORT, test_count("bursts", 12));
endtask
