// TRANSPARENT CLOCK ACROSS A QUADBOX

// Link delays of ring ports 0 to 3, in ns x 2^16
localparam longint TC_QB_LINK_DELAY[4] = '{64'h0032_8000, 64'h0010_4000, 64'h0021_C000,
                                            64'h0008_8000};

// One switch is the QuadBox, with a PHY model on each ring port. The port clocks sit at the
// edges of their tolerance, each direction of each port on its own side.
task automatic tc_quadbox_setup();
  real ppm[4][2] = '{'{100.0, -100.0}, '{-100.0, 100.0}, '{100.0, 100.0}, '{-100.0, -100.0}};
  for (int port = 0; port < NUM_RING; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    phy.rx_ppm = ppm[port][0];
    phy.tx_ppm = ppm[port][1];
  end
  ring_start(1);
  qb_set_mode(0, MODE_QUADBOX);
  for (int port = 0; port < NUM_RING; port++) ring_set_link_delay(0, port, TC_QB_LINK_DELAY[port]);
endtask

// Error of every forwarded event copy at the box against the model's residence time, split into
// copies into the other ring and copies into the same ring.
function automatic void tc_quadbox_report(int syncs, int held);
  realtime worst[2] = '{0, 0};
  int copies[2] = '{0, 0};
  int crossed[int];
  foreach (model_board.seen[i]) begin
    rsp_model_pkg::rsp_model_seen seen = model_board.seen[i];
    rsp_model_pkg::rsp_model_expect exp = seen.match;
    realtime residence;
    realtime error;
    int other_ring;
    if (exp == null || seen.node != 0 || seen.port >= NUM_RING || exp.in_port >= NUM_RING)
      continue;
    if (!seen.frame.is_ptp_event() || !seen.frame.fcs_ok) continue;
    residence = seen.frame.sfd_time - exp.in_time;
    error = real'(seen.frame.ptp_correction() - exp.in_corr -
                  model_board.nodes[0].link_delay[exp.in_port]) / 65536.0 * 1ns - residence;
    if (error < 0) error = -error;
    other_ring = seen.port / 2 != exp.in_port / 2;
    copies[other_ring]++;
    if (error > worst[other_ring]) worst[other_ring] = error;
    if (other_ring) crossed[int'(seen.frame.ptp_seq_id())] = 1;
  end
  $display("WORST tc error quadbox %0.3f ns over %0d Syncs crossing the box (%0d copies), limit %0.1f ns",
           worst[1] / 1ns, crossed.size(), copies[1], TC_LIMIT / 1ns);
  $display("MEASURE tc error quadbox same ring %0.3f ns worst over %0d copies", worst[0] / 1ns,
           copies[0]);
  rsp_tb_env::check(crossed.size() == syncs + held, $sformatf(
                    "%0d of %0d Syncs crossed the box with a checked correctionField",
                    crossed.size(), syncs + held));
  rsp_tb_env::check(copies[1] == 2 * (syncs + held) && copies[0] == syncs + held, $sformatf(
                    "%0d copies into the other ring and %0d into the same ring, expected %0d and %0d",
                    copies[1], copies[0], 2 * (syncs + held), syncs + held));
endfunction

// One-step Syncs into every ring port behind bursts of maximum-size host frames to both pairs,
// then two-step Syncs whose Follow_Up comes up to max_hold later, with the core clock off its
// rate and FREQ_ADJ correcting it.
task automatic tc_quadbox_run(int syncs, int flood_every, int held, realtime max_hold,
                              realtime spacing);
  tc_quadbox_setup();
  ring_host_gap(0, 0);
  for (int i = 0; i < syncs; i++) begin
    int port = $urandom_range(NUM_RING - 1);
    if (flood_every > 0 && i % flood_every == 0) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++)
        model_probe.host_send(0, ring_data_frame(RING_GROUP, ring_node_addr(0), 1518), pair);
    end
    ring_phy_send(0, port, tc_sync(i, i % 3 == 1), $urandom_range(100, 12));
    if (rsp_tb_env::phy(0, port).settled_queued() > 8) rsp_tb_env::phy(0, port).wait_idle(1ms);
  end
  if (held > 0) begin
    ring_drain(5us);
    step_core_offset(0, 37.3);
    for (int i = 0; i < held; i++) begin
      automatic int port = i % NUM_RING;
      automatic realtime hold = max_hold * ((i * 7) % held + 1) / held;
      automatic rsp_model_pkg::rsp_model_frame sync;
      automatic rsp_model_pkg::rsp_model_frame follow_up;
      step_pair(RING_FOREIGN_BASE + 48'h70, 16'(syncs + i), 16'h4000 + 16'(2 * i),
                {3'd0, 1'(port % 2)}, i % 3 == 2, sync, follow_up);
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
  end
  ring_drain(20us);
  ring_check();
  tc_quadbox_report(syncs, held);
endtask

task automatic test_tc_quadbox_check();
  tc_quadbox_run(200, 25, 8, 100us, 30us);
endtask

task automatic test_tc_accuracy_quadbox();
  tc_quadbox_run(2_000, 40, 40, 1ms, 75us);
endtask

// QUADBOX_GM
// The network of quadbox_sync, with the link from node 2 to node 3 of ring 1 replaced by a
// grandmaster model (priority1 50). The box (priority1 90) is the best of the switches, and every
// other node is slave-only on its ring ports. Every servo follows its best-master unit. Once the
// grandmaster stops, the box must claim master on its four ring ports and send Announce and Sync
// into both rings, each pair in the ring format. Every slave must name the box, use its Syncs and
// stay within 1 us of the box's time, and no node's time may move back.
localparam int QB_GM_BOX = 0;
localparam int QB_GM_TIMEOUT_TICKS = 30;  // half the best-master tests' timeout and holdoff
localparam int QB_GM_HOLDOFF_TICKS = 15;
localparam int QB_GM_ENDS[2][2] = '{'{2, 1}, '{3, 0}};  // the model's two switch ports

function automatic real qb_gm_core_ppm(int node);
  real ppm[7] = '{20.0, -15.0, 8.0, -25.0, 12.0, -18.0, 5.0};
  return ppm[node];
endfunction

function automatic bit qb_gm_is_end(int node, int port);
  foreach (QB_GM_ENDS[i]) if (QB_GM_ENDS[i][0] == node && QB_GM_ENDS[i][1] == port) return 1'b1;
  return 1'b0;
endfunction

task automatic qb_gm_send(rsp_model_pkg::rsp_model_gm gm, rsp_model_pkg::rsp_model_frame message,
                          realtime sent_at);
  bit [15:0] hsr_seq = gm.hsr_seq++;
  fork
    gm_deliver(message, sent_at, QB_GM_ENDS[0][0], QB_GM_ENDS[0][1], hsr_seq);
    gm_deliver(message, sent_at, QB_GM_ENDS[1][0], QB_GM_ENDS[1][1], hsr_seq);
  join_none
endtask

task automatic test_quadbox_gm();
  localparam int Settled = 6;
  localparam int Following = 22;
  rsp_model_pkg::rsp_model_gm gm = new(CLOCK_GM_MAC, CLOCK_EPOCH_NS, 8'd50);
  rsp_model_pkg::model_gen_t gen[7];
  bit [5:0] ports[7];
  bit [63:0] box_id = bmc_node_id(QB_GM_BOX);
  realtime start;
  realtime last_announce;
  realtime snap_at[7];
  longint snap_ptp[7];
  longint last_ptp[7];
  int moved_back[7];
  real worst_gm[7];
  real worst_box[7];
  real last_box[7];
  int acquired_at = -1;
  int failed_at = -1;
  int from[NUM_RING];
  bit [31:0] word;
  bit [31:0] high;
  bit [31:0] low;
  bit [31:0] samples_at_claim[7];
  bit [31:0] samples_end[7];
  bit [31:0] steps;
  int ids[NUM_RING][2][4][$];
  string lines[NUM_RING][$];
  int box_before = 0;
  int nodes;
  realtime claim_limit = (QB_GM_TIMEOUT_TICKS + QB_GM_HOLDOFF_TICKS - 2 * BMC_SWEEP_TICKS) * BMC_TICK;
  int claim_intervals = (QB_GM_TIMEOUT_TICKS + 3 * QB_GM_HOLDOFF_TICKS + 9) / 10;

  qb_topology = QB_ONE_BOX;
  if (!qb_ready()) return;
  nodes = qb_node_count();

  // CABLING
  // Both rings of quadbox_sync, with ring 1 open where the grandmaster model stands
  qb_layout(QB_ONE_BOX);
  qb_cable();
  foreach (QB_GM_ENDS[i]) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(QB_GM_ENDS[i][0], QB_GM_ENDS[i][1]);
    phy.set_link(1'b0);
  end
  for (int node = 0; node < nodes; node++) begin
    rsp_node sw = rsp_tb_env::node(node);
    sw.clk_ppm = qb_gm_core_ppm(node);
  end
  gm_arrivals.delete();

  // CONFIGURATION
  ring_start(nodes);
  qb_set_mode(QB_GM_BOX, MODE_QUADBOX);
  for (int node = 0; node < nodes; node++) begin
    bit box = node == QB_GM_BOX;
    ports[node] = box ? 6'h0F : 6'h03;
    for (int port = 0; port < NUM_RING; port++) begin
      realtime link = qb_gm_is_end(node, port) ? GM_LINK : GM_CABLED_LINK;
      if (ports[node][port]) ring_set_link_delay(node, port, longint'(link / 1ns) << 16);
    end
    gen[node] = bmc_gen_settings(node, box ? 8'd90 : 8'd128);
    bmc_configure(node, ports[node], gen[node]);
    bmc_write(node, REG_BMC_TIMEOUT, QB_GM_TIMEOUT_TICKS);
    bmc_write(node, REG_BMC_HOLDOFF, QB_GM_HOLDOFF_TICKS);
    if (!box)
      bmc_write(node, REG_BMC_CTRL,
                BMC_ENABLE | BMC_SLAVE_ONLY | (32'(ports[node]) << BMC_PORTS_LSB));
    gm_servo(node, CLOCK_WINDOW);
    last_ptp[node] = -1;
  end
  bmc_holdoff_ticks = QB_GM_HOLDOFF_TICKS;
  bmc_watch_start(nodes);
  start = (real'(longint'($realtime / 1us)) + 2.0) * 1us;

  // SYNC INTERVALS
  for (int n = 0; failed_at < 0 || n < failed_at + Following; n++) begin
    realtime sent_at = start + n * BMC_SYNC_INTERVAL;
    bit gm_up = failed_at < 0;
    bit acquired = 1'b1;
    clock_wait_until(sent_at);
    if (gm_up) qb_gm_send(gm, gm.sync(sent_at), sent_at);
    if (gm_up && n % 2 == 0) begin
      clock_wait_until(sent_at + BMC_SYNC_INTERVAL / 2);
      last_announce = $realtime;
      qb_gm_send(gm, gm.announce($realtime), $realtime);
    end
    clock_wait_until(sent_at + GM_SNAP_AT);
    fork
      begin : snapshots
        for (int node = 0; node < nodes; node++) begin
          automatic int index = node;
          fork
            gm_snapshot(index, snap_at[index], snap_ptp[index]);
          join_none
        end
        wait fork;
      end
    join

    if (acquired_at < 0) begin
      for (int node = 0; node < nodes; node++) begin
        bmc_read(node, REG_TIME_STATUS, word);
        acquired &= word[1];
      end
      if (acquired) acquired_at = n;
      rsp_tb_env::check(n < 60, "the servos never acquired the grandmaster");
      if (n >= 60) break;
      continue;
    end

    // Against the grandmaster's true time while it runs, against the box once it is gone
    for (int node = 0; node < nodes; node++) begin
      real offset_gm = real'(snap_ptp[node] - gm.epoch_ns) - snap_at[node] / 1ns;
      real offset_box = real'(snap_ptp[node] - snap_ptp[QB_GM_BOX]) -
          (snap_at[node] - snap_at[QB_GM_BOX]) / 1ns;
      if (snap_ptp[node] <= last_ptp[node]) moved_back[node]++;
      last_ptp[node] = snap_ptp[node];
      if (offset_gm < 0) offset_gm = -offset_gm;
      if (offset_box < 0) offset_box = -offset_box;
      if (failed_at < 0) begin
        if (n >= acquired_at + 3 && offset_gm > worst_gm[node]) worst_gm[node] = offset_gm;
      end else if (node != QB_GM_BOX) begin
        if (offset_box > worst_box[node]) worst_box[node] = offset_box;
        last_box[node] = offset_box;
      end
    end

    if (failed_at < 0 && n == acquired_at + Settled) begin
      for (int port = 0; port < NUM_RING; port++) begin
        rsp_gmii_phy phy = rsp_tb_env::phy(QB_GM_BOX, port);
        from[port] = phy.received.size();
        foreach (phy.received[i]) box_before += phy.received[i].src() == ring_node_addr(QB_GM_BOX);
      end
      failed_at = n + 1;
      rsp_tb_env::note("grandmaster stops");
    end
    if (failed_at >= 0 && n == failed_at + claim_intervals)
      for (int node = 0; node < nodes; node++)
      bmc_read(node, REG_SERVO_SAMPLES, samples_at_claim[node]);
  end
  if (failed_at < 0) return;
  for (int node = 0; node < nodes; node++) bmc_read(node, REG_SERVO_SAMPLES, samples_end[node]);
  #(2 * BMC_SYNC_INTERVAL);
  bmc_watch_stop();

  // THE BOX CLAIMS
  rsp_tb_env::check(box_before == 0, $sformatf(
                    "the box sent %0d frames of its own while the grandmaster ran", box_before));
  rsp_tb_env::check(bmc_master_at.exists(QB_GM_BOX), "the box never became master");
  if (bmc_master_at.exists(QB_GM_BOX)) begin
    rsp_tb_env::note($sformatf("box master %0.1f us after the last Announce",
                               (bmc_master_at[QB_GM_BOX] - last_announce) / 1us));
    rsp_tb_env::check(bmc_master_at[QB_GM_BOX] - last_announce >= claim_limit, $sformatf(
                      "the box claimed master %0.1f us after the last Announce, before the timeout and holdoff",
                      (bmc_master_at[QB_GM_BOX] - last_announce) / 1us));
  end
  bmc_read(QB_GM_BOX, REG_BMC_STATE, word);
  for (int port = 0; port < NUM_RING; port++)
    rsp_tb_env::check(int'(word[3*port+:3]) == STATE_MASTER, $sformatf(
                      "box p%0d is %s, MASTER expected", port, PORT_STATE_NAMES[word[3*port+:3]]));
  rsp_tb_env::check(word[BMC_GRANDMASTER] == 1'b1, "the box does not call itself grandmaster");

  // EVERY SLAVE FOLLOWS THE BOX
  for (int node = 0; node < nodes; node++) begin
    int slaves = 0;
    int intervals = Following - claim_intervals - 2;
    if (node == QB_GM_BOX) continue;
    rsp_tb_env::check(!bmc_master_at.exists(node), $sformatf("slave-only n%0d became master", node));
    bmc_read(node, REG_BMC_STATE, word);
    bmc_read(node, REG_BMC_GM_HI, high);
    bmc_read(node, REG_BMC_GM_LO, low);
    for (int port = 0; port < NUM_RING; port++) slaves += word[3*port+:3] == STATE_SLAVE;
    rsp_tb_env::check(slaves > 0, $sformatf("n%0d has no SLAVE port (BMC_STATE 0x%05x)", node,
                                            word[17:0]));
    rsp_tb_env::check({high, low} == box_id, $sformatf(
                      "n%0d names grandmaster %016h, the box is %016h", node, {high, low}, box_id));
    rsp_tb_env::check(samples_end[node] - samples_at_claim[node] >= intervals, $sformatf(
                      "n%0d used %0d Syncs in the last %0d intervals, one per interval expected",
                      node, samples_end[node] - samples_at_claim[node], intervals));
    rsp_tb_env::check(worst_gm[node] < CLOCK_LIMIT_NS, $sformatf(
                      "n%0d: offset to the grandmaster reached %0.1f ns", node, worst_gm[node]));
    rsp_tb_env::check(worst_box[node] < CLOCK_LIMIT_NS, $sformatf(
                      "n%0d: offset to the box reached %0.1f ns", node, worst_box[node]));
    $display("MEASURE quadbox_gm n%0d ring %0d worst offset %0.2f ns to the grandmaster, %0.2f ns to the box, last %0.2f ns",
             node, qb_ring_of(node) + 1, worst_gm[node], worst_box[node], last_box[node]);
  end
  for (int node = 0; node < nodes; node++) begin
    rsp_tb_env::check(moved_back[node] == 0, $sformatf(
                      "n%0d: the PTP time moved back at %0d snapshots", node, moved_back[node]));
    bmc_read(node, REG_SERVO_STEPS, steps);
    rsp_tb_env::check(steps == 1, $sformatf("n%0d stepped its PTP time %0d times, once expected",
                                            node, steps));
  end

  // ANNOUNCE AND SYNC INTO BOTH RINGS, EACH IN ITS PAIR'S RING FORMAT
  for (int port = 0; port < NUM_RING; port++) begin
    int own = port / 2;
    gm_check_gen_frames(QB_GM_BOX, port, from[port], gen[QB_GM_BOX], ids[port], lines[port]);
    bmc_write_expect(QB_GM_BOX, port, lines[port]);
    for (int kind = 0; kind < 2; kind++) begin
      for (int group = 0; group < 4; group++) begin
        int count = gm_check_ids($sformatf("box p%0d %s group %0d", port,
                                           kind ? "Announce" : "Sync", group),
                                 ids[port][kind][group]);
        int least = kind ? 4 : 10;
        if (group != own)
          rsp_tb_env::check(count == 0, $sformatf("box p%0d sent %0d %ss of group %0d, none expected",
                                                  port, count, kind ? "Announce" : "Sync", group));
        else
          rsp_tb_env::check(count >= least, $sformatf(
                            "box p%0d sent %0d %ss of group %0d after the claim, at least %0d expected",
                            port, count, kind ? "Announce" : "Sync", group, least));
      end
    end
  end
  rsp_tb_env::check(bmc_fast_changes == 0, "a port changed state twice within a holdoff");
  check_pcaps();
endtask
