// GRANDMASTER FAILOVER TO A REDBOX

// Pair 0 of nodes 0 to 2 is a ring whose link from node 2 to node 0 is a grandmaster model. Node 1
// is the RedBox, and node 3 has pair 0 in PRP node mode with port A cabled to the RedBox's
// interlink. Sync every 10 us, Announce every 20 us, as the best-master tests.
localparam int GM_NODES = 4;
localparam int GM_REDBOX = 1;
localparam int GM_BEHIND = 3;
localparam realtime GM_LINK = 100ns;  // grandmaster model to a switch port
localparam realtime GM_CABLED_LINK = 8ns;  // one line clock between two switches
localparam realtime GM_SNAP_AT = 9us;  // after the Syncs of the interval are used

// Core clock offsets of the four nodes, so every servo must find its rate
function automatic real gm_core_ppm(int node);
  case (node)
    0: return 20.0;
    1: return -15.0;
    2: return 8.0;
    default: return -25.0;
  endcase
endfunction

// Loop settings for a Sync interval of 10 us, with the poles of the ordinary clock tests:
// KP halves the phase error and KI x 2^SHIFT = 2^40 / (16 x 10,000 ns).
localparam int GM_KI = 53_687;
localparam int GM_KI_SHIFT = 7;

// Predicted SFD edges of the grandmaster's Syncs, by node and port
realtime gm_arrivals[int][$];

// The register block serves one transfer at a time, so these tests share the best-master tests'
// key of each node.
task automatic gm_key(int node, bit take);
  if (!bmc_apb_key.exists(node)) bmc_apb_key[node] = new(1);
  if (take) bmc_apb_key[node].get(1);
  else bmc_apb_key[node].put(1);
endtask

task automatic gm_servo(int node, int window);
  bmc_write(node, REG_SLEW_RATE, CLOCK_SLEW_RATE);
  bmc_write(node, REG_SERVO_WINDOW, 32'(window));
  bmc_write(node, REG_SERVO_KP, 32'(CLOCK_KP));
  bmc_write(node, REG_SERVO_KI, 32'(GM_KI) | (32'(GM_KI_SHIFT) << SERVO_KI_SHIFT_LSB));
  bmc_write(node, REG_SERVO_CTRL, SERVO_ENABLE | SERVO_STEP | SERVO_FROM_BMC);
endtask

// Puts a message of the grandmaster model on a switch port at the end of its link. A Sync's
// correctionField makes origin plus correction plus the link delay the true time at the SFD edge
// the switch samples, so the originTimestamp stays a whole nanosecond.
task automatic gm_deliver(rsp_model_pkg::rsp_model_frame message, realtime sent_at, int node,
                          int port, bit [15:0] hsr_seq);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
  rsp_model_pkg::rsp_model_frame frame = message.copy();
  realtime arrival;

  clock_wait_until(sent_at + GM_LINK);
  while (phy.settled_queued() != 0 || phy.settled_sending()) #8ns;

  // The driver starts on the first receive edge from this time step on, and the switch samples
  // the SFD eight edges later, so 72 ns after the last edge before this time step.
  arrival = phy.settled_rx_edge() + 72ns;
  if (frame.ptp_msg() == 4'h0) begin
    frame.set_ptp_correction(longint'(((arrival - sent_at) - GM_LINK) / 1ns * 65536.0));
    gm_arrivals[node*NUM_GMII+port].push_back(arrival);
  end
  frame.insert_hsr_tag({3'd0, 1'(port)}, hsr_seq);
  ring_phy_send(node, port, frame, 12);
endtask

// One message of the grandmaster into both ends of the ring.
task automatic gm_send(rsp_model_pkg::rsp_model_gm gm, rsp_model_pkg::rsp_model_frame message,
                       realtime sent_at);
  bit [15:0] hsr_seq = gm.hsr_seq++;
  fork
    gm_deliver(message, sent_at, 0, 0, hsr_seq);
    gm_deliver(message, sent_at, 2, 1, hsr_seq);
  join_none
endtask

// PTP time of a node and the instant it was sampled, by a snapshot over APB
task automatic gm_snapshot(int node, output realtime at, output longint ptp_ns);
  rsp_apb_master apb = rsp_tb_env::apb(node);
  bit [31:0] value[3];
  gm_key(node, 1'b1);
  apb.write_ok(REG_TIME_SNAP, 32'h1);
  at = apb.last_done - 2.5ns / (1.0 + rsp_tb_env::node(node).clk_ppm * 1.0e-6);
  apb.read_ok(REG_SNAP_SEC_HI, value[0]);
  apb.read_ok(REG_SNAP_SEC_LO, value[1]);
  apb.read_ok(REG_SNAP_NS, value[2]);
  gm_key(node, 1'b0);
  ptp_ns = longint'({value[0][15:0], value[1]}) * 64'd1_000_000_000 + longint'(value[2]);
endtask

// Every Sync of the grandmaster reached its switch on the edge its correction was computed for.
function automatic void gm_check_arrivals(bit [47:0] gm_mac);
  int ports[2][2] = '{'{0, 0}, '{2, 1}};
  foreach (ports[i]) begin
    int node = ports[i][0];
    int port = ports[i][1];
    rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
    realtime expected[$] = gm_arrivals[node*NUM_GMII+port];
    int seen = 0;
    int off_edge = 0;
    foreach (phy.delivered[k]) begin
      rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
          phy.delivered[k]
      );
      if (!frame.is_ptp() || frame.ptp_msg() != 4'h0 || frame.src() != gm_mac) continue;
      if (seen < expected.size()) begin
        realtime off = frame.sfd_time - expected[seen];
        if (off > 1ps || off < -1ps) off_edge++;
      end
      seen++;
    end
    rsp_tb_env::check(
        seen == expected.size() && seen > 0, $sformatf(
        "n%0d p%0d: %0d grandmaster Syncs delivered, %0d sent", node, port, seen, expected.size()));
    rsp_tb_env::check(off_edge == 0, $sformatf(
                      "n%0d p%0d: %0d Syncs reached the switch off the edge their correction assumed",
                      node,
                      port,
                      off_edge
                      ));
  end
endfunction

// Generator frames of `gen` that left a port from frame `from` on, each checked byte by byte
// against the frame the generator description gives for the group its portNumber names, tagged
// on a ring port and untagged on an interlink. The sequenceIds are collected by group, with Sync
// in index 0 and Announce in index 1.
task automatic gm_check_gen_frames(int node, int port, int from, rsp_model_pkg::model_gen_t gen,
                                   inout int ids[2][4][$], inout string lines[$]);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
  for (int i = from; i < phy.received.size(); i++) begin
    rsp_model_pkg::rsp_model_frame seen = rsp_model_pkg::rsp_model_probe::from_tb(phy.received[i]);
    rsp_model_pkg::rsp_model_frame expected;
    bit announce;
    int group;
    int at;
    if (!seen.is_ptp() || seen.src() != gen.src_mac) continue;
    at = seen.ptp_offset();
    announce = seen.ptp_msg() == 4'hB;
    group = int'(seen.get16(at + 28)) - 1;
    if (group < 0 || group > 3) begin
      rsp_tb_log::error(
          $sformatf(
          "n%0d p%0d frame %0d: generator frame with portNumber %0d", node, port, i + 1, group + 1
          ));
      continue;
    end
    expected = rsp_model_pkg::model_make_gen(announce, group, seen.ptp_seq_id(), gen);
    for (int b = 34; b < 44; b++) expected.data[rsp_model_pkg::ETH_HDR_BYTES+b] = seen.data[at+b];
    if (!announce) expected.set_ptp_correction(seen.ptp_correction());
    expected.pad();
    if (port < NUM_RING) expected.insert_hsr_tag({3'd0, 1'(port)}, seen.hsr_seq());
    rsp_tb_env::check(seen.fcs_ok, $sformatf(
                      "n%0d p%0d frame %0d: generator frame with a bad FCS", node, port, i + 1));
    rsp_tb_env::check(seen.data == expected.data, $sformatf(
                      "n%0d p%0d frame %0d: generator %s seq %0d of group %0d differs: %s",
                      node,
                      port,
                      i + 1,
                      announce ? "Announce" : "Sync",
                      seen.ptp_seq_id(),
                      group,
                      diff_text(
                          seen.data, expected.data
                      )
                      ));
    ids[announce][group].push_back(int'(seen.ptp_seq_id()));
    lines.push_back($sformatf("%0d ptp.v2.messagetype 0x%02x", i + 1, announce ? 11 : 0));
    lines.push_back($sformatf("%0d ptp.v2.sequenceid %0d", i + 1, seen.ptp_seq_id()));
    lines.push_back($sformatf("%0d ptp.v2.sourceportid %0d", i + 1, group + 1));
    lines.push_back($sformatf("%0d ptp.v2.clockidentity 0x%016h", i + 1, gen.clock_id));
    lines.push_back($sformatf("%0d ptp.v2.flags.twostep False", i + 1));
    if (port < NUM_RING) begin
      lines.push_back($sformatf("%0d hsr.laneid %0d", i + 1, port % 2));
      lines.push_back($sformatf("%0d hsr.lsdu_size %0d", i + 1, expected.hsr_lsdu()));
    end
  end
endtask

// sequenceIds of one kind and group on one port follow one another without a gap. Returns
// their number.
function automatic int gm_check_ids(string label, int ids[$]);
  for (int i = 1; i < ids.size(); i++) begin
    rsp_tb_env::check(ids[i] - ids[i-1] == 1, $sformatf(
                      "%s: sequenceId %0d follows %0d", label, ids[i], ids[i-1]));
  end
  return ids.size();
endfunction

// BMC_REDBOX_GM, BMC_REDBOX_GM_PRP
// The grandmaster model (priority1 50) stands in the ring of pair 0 between node 2 and node 0.
// Node 1 is a RedBox (priority1 90, the best of the nodes) with node 3 behind its interlink, and
// nodes 0 and 2 are ring slaves. Every node but the RedBox is slave-only, and every servo follows
// its best-master unit. The grandmaster stops. The RedBox must claim master no earlier than the
// timeout and holdoff after its last Announce and send Announce and Sync to both ring ports,
// tagged, and to its interlink, untagged (DR7). Every slave, including node 3 behind the
// interlink, must name the RedBox as grandmaster and use its Syncs, and its offset against the
// stopped grandmaster's true time must stay below 1 us with the time never moving back.
task automatic bmc_redbox_gm_run(mode_e mode, int held, int following);
  rsp_model_pkg::rsp_model_gm gm = new(CLOCK_GM_MAC, CLOCK_EPOCH_NS, 8'd50);
  rsp_model_pkg::rsp_model_bmc model[GM_NODES];
  rsp_model_pkg::model_gen_t gen[GM_NODES];
  bit [5:0] ports[GM_NODES] = '{6'h03, 6'h13, 6'h03, 6'h01};
  bit [47:0] redbox_mac = ring_node_addr(GM_REDBOX);
  bit [63:0] redbox_id = bmc_node_id(GM_REDBOX);
  realtime start;
  realtime last_announce;
  realtime snap_at[GM_NODES];
  longint snap_ptp[GM_NODES];
  longint last_ptp[GM_NODES];
  int moved_back[GM_NODES];
  real worst[GM_NODES];
  real last_offset[GM_NODES];
  real redbox_lead_worst = 0.0;
  int acquired_at = -1;
  int failed_at = -1;
  int from[NUM_GMII];
  bit [31:0] word;
  bit [31:0] samples_at_claim[GM_NODES];
  bit [31:0] samples_end[GM_NODES];
  bit [31:0] steps;
  int ids[NUM_GMII][2][4][$];
  string lines[NUM_GMII][$];
  realtime claim_limit = (BMC_TIMEOUT_TICKS + BMC_HOLDOFF_TICKS - 2 * BMC_SWEEP_TICKS) * BMC_TICK;
  int redbox_before = 0;
  string label = mode == MODE_HSR_PRP ? "HSR-PRP" : "HSR-SAN";
  int behind_ports[3] = '{0, 1, NUM_RING};

  if (!ring_four_ready()) return;

  // CABLING
  // Pair 0 ring of nodes 0 to 2, open where the grandmaster model stands, and node 3's port A on
  // the RedBox's interlink.
  for (int node = 0; node + 1 < 3; node++) begin
    rsp_tb_env::phy(node + 1, 0).set_link(1'b1, node, 1);
    rsp_tb_env::phy(node, 1).set_link(1'b1, node + 1, 0);
  end
  rsp_tb_env::phy(GM_REDBOX, NUM_RING).set_link(1'b1, GM_BEHIND, 0);
  rsp_tb_env::phy(GM_BEHIND, 0).set_link(1'b1, GM_REDBOX, NUM_RING);
  for (int node = 0; node < GM_NODES; node++) begin
    rsp_node sw = rsp_tb_env::node(node);
    sw.clk_ppm = gm_core_ppm(node);
  end
  gm_arrivals.delete();

  // CONFIGURATION
  ring_start(GM_NODES);
  redbox_set(GM_REDBOX, 0, mode);
  foreach (behind_ports[i]) begin
    set_port(GM_BEHIND, behind_ports[i], port_ctrl(MODE_PRP, 1'b1, behind_ports[i] == 1),
             ring_node_addr(GM_BEHIND));
  end
  commit_ports(GM_BEHIND, 7'h13);
  ring_set_link_delay(0, 0, longint'(GM_LINK / 1ns) << 16);
  ring_set_link_delay(2, 1, longint'(GM_LINK / 1ns) << 16);
  ring_set_link_delay(0, 1, longint'(GM_CABLED_LINK / 1ns) << 16);
  ring_set_link_delay(1, 0, longint'(GM_CABLED_LINK / 1ns) << 16);
  ring_set_link_delay(1, 1, longint'(GM_CABLED_LINK / 1ns) << 16);
  ring_set_link_delay(2, 0, longint'(GM_CABLED_LINK / 1ns) << 16);
  ring_set_link_delay(GM_REDBOX, NUM_RING, longint'(GM_CABLED_LINK / 1ns) << 16);
  ring_set_link_delay(GM_BEHIND, 0, longint'(GM_CABLED_LINK / 1ns) << 16);

  for (int node = 0; node < GM_NODES; node++) begin
    bit slave_only = node != GM_REDBOX;
    gen[node] = bmc_gen_settings(node, node == GM_REDBOX ? 8'd90 : 8'd128);
    model[node] = new();
    model[node].own = gen[node].dataset;
    model[node].ports = ports[node];
    model[node].slave_only = slave_only;
    bmc_configure(node, ports[node], gen[node]);
    if (slave_only)
      bmc_write(node, REG_BMC_CTRL,
                BMC_ENABLE | BMC_SLAVE_ONLY | (32'(ports[node]) << BMC_PORTS_LSB));
    gm_servo(node, CLOCK_WINDOW);
    moved_back[node] = 0;
    last_ptp[node] = -1;
    worst[node] = 0.0;
  end
  bmc_watch_start(GM_NODES);
  start = (real'(longint'($realtime / 1us)) + 2.0) * 1us;

  // SYNC INTERVALS
  for (int n = 0; failed_at < 0 || n < failed_at + following; n++) begin
    realtime sent_at = start + n * BMC_SYNC_INTERVAL;
    bit gm_up = failed_at < 0;
    bit acquired = 1'b1;
    clock_wait_until(sent_at);
    if (gm_up) gm_send(gm, gm.sync(sent_at), sent_at);
    if (gm_up && n % 2 == 0) begin
      clock_wait_until(sent_at + BMC_SYNC_INTERVAL / 2);
      last_announce = $realtime;
      gm_send(gm, gm.announce($realtime), $realtime);
    end
    clock_wait_until(sent_at + GM_SNAP_AT);

    fork
      begin : snapshots
        for (int node = 0; node < GM_NODES; node++) begin
          automatic int index = node;
          fork
            gm_snapshot(index, snap_at[index], snap_ptp[index]);
          join_none
        end
        wait fork;
      end
    join

    if (acquired_at < 0) begin
      for (int node = 0; node < GM_NODES; node++) begin
        bmc_read(node, REG_TIME_STATUS, word);
        acquired &= word[1];
      end
      if (acquired) acquired_at = n;
      rsp_tb_env::check(n < 100, "the servos never acquired the grandmaster");
      if (n >= 100) break;
      continue;
    end

    // Offsets against the grandmaster's true time, the RedBox's among them for the record
    for (int node = 0; node < GM_NODES; node++) begin
      real offset = real'(snap_ptp[node] - gm.epoch_ns) - snap_at[node] / 1ns;
      if (snap_ptp[node] <= last_ptp[node]) moved_back[node]++;
      last_ptp[node] = snap_ptp[node];
      if (n < acquired_at + 30) continue;
      last_offset[node] = offset;
      if (node == GM_REDBOX) begin
        if (offset > redbox_lead_worst || -offset > redbox_lead_worst)
          redbox_lead_worst = offset < 0 ? -offset : offset;
        continue;
      end
      if (offset > worst[node] || -offset > worst[node])
        worst[node] = offset < 0 ? -offset : offset;
    end

    if (failed_at < 0 && n == acquired_at + 30 + held) begin
      model[GM_REDBOX].clear();
      model[GM_REDBOX].hear(0, gm.dataset, {gm.clock_id, 16'd1});
      model[GM_REDBOX].hear(1, gm.dataset, {gm.clock_id, 16'd1});
      model[0].clear();
      model[0].hear(0, gm.dataset, {gm.clock_id, 16'd1});
      model[0].hear(1, gm.dataset, {gm.clock_id, 16'd1});
      model[2].clear();
      model[2].hear(0, gm.dataset, {gm.clock_id, 16'd1});
      model[2].hear(1, gm.dataset, {gm.clock_id, 16'd1});
      model[GM_BEHIND].clear();
      model[GM_BEHIND].hear(0, gm.dataset, {gm.clock_id, 16'd1});
      for (int node = 0; node < GM_NODES; node++)
      bmc_check_states("grandmaster in the ring", node, model[node]);
      for (int port = 0; port < NUM_GMII; port++) begin
        rsp_gmii_phy phy = rsp_tb_env::phy(GM_REDBOX, port);
        from[port] = phy.received.size();
        foreach (phy.received[i]) redbox_before += phy.received[i].src() == redbox_mac;
      end
      failed_at = n + 1;
      rsp_tb_env::note("grandmaster stops");
    end

    // Samples used once the RedBox's first Announces can have been qualified
    if (failed_at >= 0 && n == failed_at + (BMC_TIMEOUT_TICKS + 3 * BMC_HOLDOFF_TICKS) / 10)
      for (int node = 0; node < GM_NODES; node++)
      bmc_read(node, REG_SERVO_SAMPLES, samples_at_claim[node]);
  end
  if (failed_at < 0) return;
  for (int node = 0; node < GM_NODES; node++) bmc_read(node, REG_SERVO_SAMPLES, samples_end[node]);
  #(2 * BMC_SYNC_INTERVAL);
  bmc_watch_stop();

  // STATES AFTER THE FAILOVER
  rsp_tb_env::check(redbox_before == 0, $sformatf(
                    "the RedBox sent %0d frames of its own while the grandmaster ran", redbox_before
                    ));
  rsp_tb_env::check(bmc_master_at.exists(GM_REDBOX), "the RedBox never became master");
  if (bmc_master_at.exists(GM_REDBOX)) begin
    rsp_tb_env::note($sformatf(
                     "RedBox master %0.1f us after the last Announce",
                     (bmc_master_at[GM_REDBOX] - last_announce) / 1us
                     ));
    rsp_tb_env::check(bmc_master_at[GM_REDBOX] - last_announce >= claim_limit, $sformatf(
                      "the RedBox claimed master %0.1f us after the last Announce, before the timeout and holdoff",
                      (bmc_master_at[GM_REDBOX] - last_announce) / 1us
                      ));
  end
  for (int node = 0; node < GM_NODES; node++) begin
    if (node == GM_REDBOX) continue;
    rsp_tb_env::check(!bmc_master_at.exists(node), $sformatf(
                      "slave-only node %0d became master", node));
  end
  model[GM_REDBOX].clear();
  model[0].clear();
  model[0].hear(1, gen[GM_REDBOX].dataset, {redbox_id, 16'd1});
  model[2].clear();
  model[2].hear(0, gen[GM_REDBOX].dataset, {redbox_id, 16'd1});
  model[GM_BEHIND].clear();
  model[GM_BEHIND].hear(0, gen[GM_REDBOX].dataset, {redbox_id, 16'd3});
  for (int node = 0; node < GM_NODES; node++)
    bmc_check_states("RedBox grandmaster", node, model[node]);

  // Every slave used the RedBox's Syncs, one per interval at least
  for (int node = 0; node < GM_NODES; node++) begin
    int intervals = following - (BMC_TIMEOUT_TICKS + 3 * BMC_HOLDOFF_TICKS) / 10 - 2;
    if (node == GM_REDBOX) continue;
    rsp_tb_env::check(samples_end[node] - samples_at_claim[node] >= intervals, $sformatf(
                      "node %0d used %0d Syncs in the last %0d intervals, one per interval expected",
                      node,
                      samples_end[node] - samples_at_claim[node],
                      intervals
                      ));
    rsp_tb_env::check(moved_back[node] == 0, $sformatf(
                      "node %0d: the PTP time moved back at %0d snapshots", node, moved_back[node]
                      ));
    rsp_tb_env::check(worst[node] < CLOCK_LIMIT_NS, $sformatf(
                      "node %0d: offset reached %0.1f ns", node, worst[node]));
    $display(
        "MEASURE bmc_redbox_gm %s node %0d worst offset %0.2f ns, last %0.2f ns, %0d samples after the claim",
        label, node, worst[node], last_offset[node], samples_end[node] - samples_at_claim[node]);
  end
  for (int node = 0; node < GM_NODES; node++) begin
    bmc_read(node, REG_SERVO_STEPS, steps);
    rsp_tb_env::check(steps == 1, $sformatf(
                      "node %0d stepped its PTP time %0d times, once expected", node, steps));
  end
  $display("MEASURE bmc_redbox_gm %s RedBox worst offset %0.2f ns, last %0.2f ns", label,
           redbox_lead_worst, last_offset[GM_REDBOX]);

  // DR7: ANNOUNCE AND SYNC ON THE RING PAIR AND THE INTERLINK
  for (int port = 0; port < NUM_GMII; port++) begin
    if (!ports[GM_REDBOX][port]) continue;
    gm_check_gen_frames(GM_REDBOX, port, from[port], gen[GM_REDBOX], ids[port], lines[port]);
    bmc_write_expect(GM_REDBOX, port, lines[port]);
  end
  for (int port = 0; port < NUM_GMII; port++) begin
    int own = port < NUM_RING ? 0 : 2;
    if (!ports[GM_REDBOX][port]) continue;
    for (int kind = 0; kind < 2; kind++) begin
      for (int group = 0; group < 4; group++) begin
        int count = gm_check_ids(
            $sformatf(
                "RedBox p%0d %s group %0d", port, kind ? "Announce" : "Sync", group
            ),
            ids[port][kind][group]
        );
        bit wanted = port < NUM_RING ? group == 0 : group == 2;
        int least = kind ? 4 : 10;
        if (!wanted)
          rsp_tb_env::check(count == 0, $sformatf(
                            "RedBox p%0d sent %0d %ss of group %0d, none expected",
                            port,
                            count,
                            kind ? "Announce" : "Sync",
                            group
                            ));
        else
          rsp_tb_env::check(count >= least, $sformatf(
                            "RedBox p%0d sent %0d %ss of group %0d after the claim, at least %0d expected",
                            port,
                            count,
                            kind ? "Announce" : "Sync",
                            group,
                            least
                            ));
      end
      // Every copy of one message carries the same sequenceId, on every port.
      if (port > 0 && ids[port][kind][own].size() > 0 && ids[0][kind][0].size() > 0)
        rsp_tb_env::check(
            ids[port][kind][own][0] <= ids[0][kind][0][0] + 1 &&
                ids[port][kind][own][0] >= ids[0][kind][0][0] - 1,
            $sformatf(
            "RedBox p%0d sent %s ids from %0d, port 0 from %0d",
            port,
            kind ? "Announce" : "Sync",
            ids[port][kind][own][0],
            ids[0][kind][0][0]
            ));
    end
  end
  gm_check_arrivals(CLOCK_GM_MAC);
  rsp_tb_env::check(bmc_fast_changes == 0, "a port changed state twice within a holdoff");
  check_pcaps();
endtask

task automatic test_bmc_redbox_gm();
  bmc_redbox_gm_run(MODE_HSR_SAN, 5, 36);
endtask

task automatic test_bmc_redbox_gm_prp();
  bmc_redbox_gm_run(MODE_HSR_PRP, 5, 36);
endtask

// TWO-STEP GENERATOR

localparam real GM_SLAVE_LIMIT_NS = 20.0;

// Offset of a slave's PTP time against the master's, from snapshots taken together on both. Each
// PTP time is carried to the other's sampling instant at the nominal rate, which both clocks
// follow to well under a nanosecond over the few cycles between the two instants.
task automatic gm_relative(int master, int slave, output real offset_ns, output longint ptp_ns);
  realtime at [2];
  longint  ptp[2];
  fork
    gm_snapshot(master, at[0], ptp[0]);
    gm_snapshot(slave, at[1], ptp[1]);
  join
  ptp_ns = ptp[1];
  offset_ns = real'(ptp[1] - ptp[0]) - (at[1] - at[0]) / 1ns;
endtask

// Sync and Follow_Up frames of the generator on one port from frame `from` on. Every two-step
// Sync must be followed by its Follow_Up before any other generator Sync, each byte for byte as
// the generator description gives them, tagged on a ring port of an HSR pair and unchanged on
// a LAN port of a PRP pair, and the Follow_Up's preciseOriginTimestamp must be the Sync's
// originTimestamp. Returns the number of pairs.
task automatic gm_check_two_step(int node, int port, int from, rsp_model_pkg::model_gen_t gen,
                                 bit with_tag, output int pairs);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
  string pcap = $sformatf("n%0d_p%0d_out", node, port);
  rsp_model_pkg::rsp_model_frame sync;
  int sync_at = 0;
  int last_id = -1;
  pairs = 0;
  for (int i = from; i < phy.received.size(); i++) begin
    rsp_model_pkg::rsp_model_frame seen = rsp_model_pkg::rsp_model_probe::from_tb(phy.received[i]);
    rsp_model_pkg::rsp_model_frame expected;
    bit [79:0] origin;
    int at;
    if (!seen.is_ptp() || seen.src() != gen.src_mac || seen.ptp_msg() == 4'hB) continue;
    at = seen.ptp_offset();
    if (seen.ptp_msg() == 4'h0) begin
      rsp_tb_env::check(sync == null, $sformatf(
                        "n%0d p%0d frame %0d: Sync %0d follows Sync %0d without its Follow_Up",
                        node,
                        port,
                        i + 1,
                        seen.ptp_seq_id(),
                        sync == null ? 0 : sync.ptp_seq_id()
                        ));
      if (last_id >= 0)
        rsp_tb_env::check(
            int'(seen.ptp_seq_id()) == ((last_id + 1) & 16'hFFFF), $sformatf(
            "n%0d p%0d: Sync %0d follows Sync %0d", node, port, seen.ptp_seq_id(), last_id));
      last_id  = int'(seen.ptp_seq_id());
      expected = rsp_model_pkg::model_make_gen(1'b0, port / 2, seen.ptp_seq_id(), gen);
      for (int b = 34; b < 44; b++) expected.data[rsp_model_pkg::ETH_HDR_BYTES+b] = seen.data[at+b];
      expected.set_ptp_correction(seen.ptp_correction());
      sync = seen;
      sync_at = i + 1;
    end else if (seen.ptp_msg() == 4'h8) begin
      rsp_tb_env::check(sync != null && sync.ptp_seq_id() == seen.ptp_seq_id(), $sformatf(
                        "n%0d p%0d frame %0d: Follow_Up %0d without its Sync just before it",
                        node,
                        port,
                        i + 1,
                        seen.ptp_seq_id()
                        ));
      if (sync == null) continue;
      origin   = rsp_model_pkg::model_ptp_body_time(sync);
      expected = rsp_model_pkg::model_make_gen_follow_up(port / 2, sync.ptp_seq_id(), gen, origin);
      model_board.add_expect_line(
          pcap, $sformatf("%0d ptp.v2.fu.preciseorigintimestamp.seconds %0d", i + 1, origin[79:32]
          ));
      model_board.add_expect_line(
          pcap, $sformatf(
          "%0d ptp.v2.fu.preciseorigintimestamp.nanoseconds %0d", i + 1, origin[31:0]));
      sync = null;
      pairs++;
    end else begin
      rsp_tb_log::error(
          $sformatf(
          "n%0d p%0d frame %0d: generator message type %0h", node, port, i + 1, seen.ptp_msg()));
      continue;
    end
    expected.pad();
    if (with_tag) expected.insert_hsr_tag({3'd0, 1'(port)}, seen.hsr_seq());
    rsp_tb_env::check(seen.fcs_ok && seen.data == expected.data, $sformatf(
                      "n%0d p%0d frame %0d: generator %s %0d differs: %s",
                      node,
                      port,
                      i + 1,
                      seen.ptp_msg() == 4'h0 ? "Sync" : "Follow_Up",
                      seen.ptp_seq_id(),
                      diff_text(
                          seen.data, expected.data
                      )
                      ));
    model_board.add_expect_line(pcap, $sformatf(
                                "%0d ptp.v2.messagetype 0x%02x", i + 1, seen.ptp_msg()));
    model_board.add_expect_line(pcap, $sformatf(
                                "%0d ptp.v2.sequenceid %0d", i + 1, seen.ptp_seq_id()));
    model_board.add_expect_line(
        pcap, $sformatf(
        "%0d ptp.v2.flags.twostep %s", i + 1, seen.ptp_msg() == 4'h0 ? "True" : "False"));
    model_board.add_expect_line(
        pcap, $sformatf("%0d ptp.v2.controlfield %0d", i + 1, seen.ptp_msg() == 4'h0 ? 0 : 2));
  end
  rsp_tb_env::check(sync == null || phy.received.size() - sync_at < 2, $sformatf(
                    "n%0d p%0d: the last Sync %0d got no Follow_Up",
                    node,
                    port,
                    sync == null ? 0 : sync.ptp_seq_id()
                    ));
endtask

// GEN_TWO_STEP
// Pair 0 of four nodes is a ring, and pair 1 of nodes 0 and 1 a PRP pair in PRP node mode with
// LAN A and LAN B cabled. Node 0 is the best clock and master on its four ring and LAN ports.
// Node 1 is a slave on its LAN ports and nodes 2 and 3 on the ring, every one slave-only with its
// servo following its best-master unit. The generator sends one-step Syncs first and two-step
// Syncs once GEN_CTRL.TWO_STEP is set. Every two-step Sync must leave every MASTER port followed
// by its Follow_Up, tagged on the ring and unchanged on the LANs. Nodes 1 and 3 convert them into
// the ring, and the model checks every port of nodes 1 to 3, with the exact correctionField of
// every converted Sync and the step converter counters. Every slave's offset against node 0 must
// stay within the same bound in both modes.
task automatic test_gen_two_step();
  localparam int Master = 0;
  localparam int Settle = 30;
  int measured = test_count("measured", 20);
  bit [5:0] ports[4] = '{6'h0F, 6'h0C, 6'h03, 6'h03};
  real ppm[4] = '{10.0, -20.0, 15.0, -5.0};
  int prp_ports[3] = '{2, 3, 5};
  rsp_model_pkg::model_gen_t gen[4];
  int from[NUM_RING];
  real worst[2][4];
  real offset;
  longint ptp_ns;
  longint last_ptp[4];
  int moved_back[4];
  bit [31:0] word;
  bit [31:0] samples[2][4];
  int acquired_at = -1;
  int switched_at = -1;
  int pairs;

  if (!ring_four_ready()) return;
  ring_cable(4, 6'b00_0011);
  for (int port = 2; port < NUM_RING; port++) begin
    rsp_tb_env::phy(0, port).set_link(1'b1, 1, port);
    rsp_tb_env::phy(1, port).set_link(1'b1, 0, port);
  end
  for (int node = 0; node < 4; node++) begin
    rsp_node sw = rsp_tb_env::node(node);
    sw.clk_ppm = ppm[node];
    last_ptp[node] = -1;
    moved_back[node] = 0;
    worst[0][node] = 0.0;
    worst[1][node] = 0.0;
  end

  ring_start(4);
  for (int node = 0; node < 2; node++) begin
    foreach (prp_ports[i])
    set_port(node, prp_ports[i], port_ctrl(MODE_PRP, 1'b1, prp_ports[i] == 3), ring_node_addr(node
             ));
    commit_ports(node, 7'h2C);
    model_board.nodes[node].mode[1] = MODE_PRP;
  end
  for (int node = 0; node < 4; node++) begin
    for (int port = 0; port < NUM_RING; port++) begin
      if (port < 2 || node < 2)
        ring_set_link_delay(node, port, longint'(GM_CABLED_LINK / 1ns) << 16);
    end
  end
  for (int node = 0; node < 4; node++) begin
    gen[node] = bmc_gen_settings(node, node == Master ? 8'd50 : 8'd128);
    bmc_configure(node, ports[node], gen[node]);
    if (node != Master) begin
      bmc_write(node, REG_BMC_CTRL,
                BMC_ENABLE | BMC_SLAVE_ONLY | (32'(ports[node]) << BMC_PORTS_LSB));
      gm_servo(node, CLOCK_WINDOW);
    end
  end

  for (int n = 0; switched_at < 0 || n < switched_at + 5 + measured; n++) begin
    bit acquired = 1'b1;
    int phase = switched_at < 0 ? 0 : 1;
    #(BMC_SYNC_INTERVAL);
    if (acquired_at < 0) begin
      for (int node = 1; node < 4; node++) begin
        bmc_read(node, REG_TIME_STATUS, word);
        acquired &= word[1];
      end
      if (acquired) acquired_at = n;
      rsp_tb_env::check(n < 60, "the slaves never acquired node 0's time");
      if (n >= 60) break;
      continue;
    end

    for (int node = 1; node < 4; node++) begin
      gm_relative(Master, node, offset, ptp_ns);
      if (ptp_ns <= last_ptp[node]) moved_back[node]++;
      last_ptp[node] = ptp_ns;
      if (n < acquired_at + Settle || (phase == 1 && n < switched_at + 5)) continue;
      if (offset > worst[phase][node] || -offset > worst[phase][node])
        worst[phase][node] = offset < 0 ? -offset : offset;
    end

    // Two-step from here on
    if (switched_at < 0 && n == acquired_at + Settle + measured) begin
      for (int port = 0; port < NUM_RING; port++)
      from[port] = rsp_tb_env::phy(Master, port).received.size();
      for (int node = 1; node < 4; node++) bmc_read(node, REG_SERVO_SAMPLES, samples[0][node]);
      gen[Master].two_step = 1'b1;
      bmc_write(Master, REG_GEN_CTRL,
                GEN_ENABLE | GEN_TWO_STEP | (32'(gen[Master].transport) << GEN_TRANSPORT_LSB) |
                    (32'(gen[Master].sync_log) << GEN_SYNC_LOG_LSB) |
                    (32'(gen[Master].announce_log) << GEN_ANNOUNCE_LOG_LSB) |
                    (32'(gen[Master].domain) << GEN_DOMAIN_LSB));
      switched_at = n;
      rsp_tb_env::note("generator in two-step mode");
    end
  end
  if (switched_at < 0) return;
  for (int node = 1; node < 4; node++) bmc_read(node, REG_SERVO_SAMPLES, samples[1][node]);

  // Stop the generator and let the network drain
  bmc_write(Master, REG_GEN_CTRL, 32'h0);
  ring_drain(5us);

  // The one-step Syncs before the switch are left out, so the first frame may be a Follow_Up
  // whose Sync was still one-step. The check starts at the first two-step Sync.
  for (int port = 0; port < NUM_RING; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(Master, port);
    while (from[port] < phy.received.size()) begin
      rsp_model_pkg::rsp_model_frame seen = rsp_model_pkg::rsp_model_probe::from_tb(
          phy.received[from[port]]
      );
      if (seen.is_ptp() && seen.ptp_msg() == 4'h0 && seen.ptp_two_step()) break;
      from[port]++;
    end
    gm_check_two_step(Master, port, from[port], gen[Master], port < 2, pairs);
    rsp_tb_env::check(pairs >= measured, $sformatf(
                      "n0 p%0d sent %0d Syncs with their Follow_Ups in two-step mode, at least %0d expected",
                      port,
                      pairs,
                      measured
                      ));
  end

  for (int node = 1; node < 4; node++) begin
    bit [31:0] steps;
    bit [31:0] lost;
    bmc_read(node, REG_SERVO_STEPS, steps);
    bmc_read(node, REG_SERVO_FU_LOST, lost);
    rsp_tb_env::check(steps == 1, $sformatf(
                      "node %0d stepped its PTP time %0d times, once expected", node, steps));
    rsp_tb_env::check(lost == 0, $sformatf("node %0d lost %0d Follow_Ups in its servo", node, lost
                      ));
    rsp_tb_env::check(moved_back[node] == 0, $sformatf(
                      "node %0d: the PTP time moved back at %0d snapshots", node, moved_back[node]
                      ));
    rsp_tb_env::check(
        samples[1][node] - samples[0][node] >= measured, $sformatf(
        "node %0d used %0d Syncs in two-step mode", node, samples[1][node] - samples[0][node]));
    for (int phase = 0; phase < 2; phase++) begin
      rsp_tb_env::check(worst[phase][node] < GM_SLAVE_LIMIT_NS, $sformatf(
                        "node %0d: offset reached %0.2f ns with %s Syncs, limit %0.0f ns",
                        node,
                        worst[phase][node],
                        phase ? "two-step" : "one-step",
                        GM_SLAVE_LIMIT_NS
                        ));
    end
    $display(
        "MEASURE gen_two_step node %0d worst offset %0.2f ns one-step, %0.2f ns two-step, %0d samples two-step",
        node, worst[0][node], worst[1][node], samples[1][node] - samples[0][node]);
  end

  // Downstream nodes against the model; the generator's own frames were checked above.
  model_probe.collect();
  for (int i = model_board.seen.size() - 1; i >= 0; i--) begin
    if (model_board.seen[i].node == Master && model_board.seen[i].frame.src() == gen[Master].src_mac)
      model_board.seen.delete(i);
  end
  model_board.check();
  model_probe.write_expectations(rsp_tb_env::run_dir);
  rsp_tb_env::note(
      $sformatf(
      "model: %0d frames matched, %0d errors", model_board.matched_frames, model_board.errors));
  step_check_release_order();
  for (int node = 0; node < 4; node++) step_check_counts(node);
  rsp_tb_env::check(
      model_board.nodes[1].stepconv.converted >= measured &&
                        model_board.nodes[3].stepconv.converted >= measured,
      $sformatf(
      "the model released %0d Syncs at node 1 and %0d at node 3",
      model_board.nodes[1].stepconv.converted,
      model_board.nodes[3].stepconv.converted
      ));
  check_pcaps();
endtask
