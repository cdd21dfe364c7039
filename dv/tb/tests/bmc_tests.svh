// BEST MASTER AND GENERATOR AT THE TOP

// Ticks of 1 us. Announces every 20 us, qualified by two within 100 ticks, timed out after three
// missed. Sweeps every 5 ticks.
localparam int BMC_TICK_CYCLES = 400;
localparam int BMC_QUAL_TICKS = 100;
localparam int BMC_TIMEOUT_TICKS = 60;
localparam int BMC_HOLDOFF_TICKS = 30;
localparam int BMC_SWEEP_TICKS = 5;
localparam realtime BMC_TICK = 1us;
localparam realtime BMC_ANNOUNCE_INTERVAL = 20us;
localparam realtime BMC_SYNC_INTERVAL = 10us;
localparam realtime BMC_POLL = 500ns;
localparam bit [47:0] BMC_GEN_DST = 48'h011B_1900_0000;

// The register block serves one transfer at a time, so every access of these tests to a node
// takes its key.
semaphore bmc_apb_key[int];
bit bmc_watching;
int bmc_holdoff_ticks = BMC_HOLDOFF_TICKS;  // what the watch holds a port to
int bmc_state[int][6];
realtime bmc_changed_at[int][6];
int bmc_changes[int];
int bmc_fast_changes;
realtime bmc_master_at[int];

task automatic bmc_read(int node, bit [15:0] addr, output bit [31:0] value);
  if (!bmc_apb_key.exists(node)) bmc_apb_key[node] = new(1);
  bmc_apb_key[node].get(1);
  rsp_tb_env::apb(node).read_ok(addr, value);
  bmc_apb_key[node].put(1);
endtask

task automatic bmc_write(int node, bit [15:0] addr, bit [31:0] value);
  if (!bmc_apb_key.exists(node)) bmc_apb_key[node] = new(1);
  bmc_apb_key[node].get(1);
  rsp_tb_env::apb(node).write_ok(addr, value);
  bmc_apb_key[node].put(1);
endtask

function automatic bit [63:0] bmc_node_id(int node);
  return rsp_model_pkg::model_clock_id(ring_node_addr(node));
endfunction

function automatic rsp_model_pkg::model_gen_t bmc_gen_settings(int node, bit [7:0] priority1);
  rsp_model_pkg::model_gen_t gen;
  gen.dst_mac = BMC_GEN_DST;
  gen.src_mac = ring_node_addr(node);
  gen.transport = 4'h1;
  gen.sync_log = 8'hFD;
  gen.announce_log = 8'h01;
  gen.domain = 8'd0;
  gen.announce_flags = 16'h0008;
  gen.utc_offset = 16'd37;
  gen.time_source = 8'hA0;
  gen.clock_id = bmc_node_id(node);
  gen.dataset = rsp_model_pkg::model_dataset(priority1, bmc_node_id(node));
  return gen;
endfunction

// Best-master unit and generator of one node, with the dataset of `gen`.
task automatic bmc_configure(int node, bit [5:0] ports, rsp_model_pkg::model_gen_t gen,
                             int sync_cycles = 4_000, int announce_cycles = 8_000,
                             int bucket_ticks = 2);
  bmc_write(node, REG_CLOCK_ID_HI, gen.clock_id[63:32]);
  bmc_write(node, REG_CLOCK_ID_LO, gen.clock_id[31:0]);
  bmc_write(node, REG_CLOCK_COMMIT, 32'h1);
  bmc_write(node, REG_BMC_DATASET, {
            gen.dataset.priority2,
            gen.dataset.clock_accuracy,
            gen.dataset.clock_class,
            gen.dataset.priority1
            });
  bmc_write(node, REG_BMC_VARIANCE, 32'(gen.dataset.variance));
  bmc_write(node, REG_BMC_TICK, BMC_TICK_CYCLES - 1);
  bmc_write(node, REG_BMC_QUAL, BMC_QUAL_TICKS);
  bmc_write(node, REG_BMC_TIMEOUT, BMC_TIMEOUT_TICKS);
  bmc_write(node, REG_BMC_HOLDOFF, BMC_HOLDOFF_TICKS);
  bmc_write(node, REG_BMC_SWEEP, BMC_SWEEP_TICKS - 1);
  bmc_write(node, REG_BMC_BUCKET, 32'd8 | (32'(bucket_ticks) << 16));

  bmc_write(node, REG_GEN_SYNC_PERIOD, 32'(sync_cycles));
  bmc_write(node, REG_GEN_ANNOUNCE_PERIOD, 32'(announce_cycles));
  bmc_write(node, REG_GEN_DST_MAC_HI, 32'(gen.dst_mac[47:32]));
  bmc_write(node, REG_GEN_DST_MAC_LO, gen.dst_mac[31:0]);
  bmc_write(node, REG_GEN_SRC_MAC_HI, 32'(gen.src_mac[47:32]));
  bmc_write(node, REG_GEN_SRC_MAC_LO, gen.src_mac[31:0]);
  bmc_write(node, REG_GEN_ANNOUNCE, {gen.utc_offset, gen.announce_flags});
  bmc_write(node, REG_GEN_TIME_SOURCE, 32'(gen.time_source));
  bmc_write(node, REG_GEN_CTRL,
            GEN_ENABLE | (32'(gen.transport) << GEN_TRANSPORT_LSB) |
                                (32'(gen.sync_log) << GEN_SYNC_LOG_LSB) |
                                (32'(gen.announce_log) << GEN_ANNOUNCE_LOG_LSB) |
                                (32'(gen.domain) << GEN_DOMAIN_LSB));
  bmc_write(node, REG_BMC_CTRL, BMC_ENABLE | (32'(ports) << BMC_PORTS_LSB));
endtask

// Reads BMC_STATE of a node every 500 ns and fails a port that changes state twice within the
// holdoff. The poll can see a change up to one poll late, which the limit allows for.
task automatic bmc_watch(int node);
  bit [31:0] word;
  bmc_changes[node] = 0;
  for (int p = 0; p < 6; p++) begin
    bmc_state[node][p] = STATE_DISABLED;
    bmc_changed_at[node][p] = -1s;
  end
  while (bmc_watching) begin
    bmc_read(node, REG_BMC_STATE, word);
    for (int p = 0; p < 6; p++) begin
      int state = int'(word[3*p+:3]);
      if (state == bmc_state[node][p]) continue;
      if (state != STATE_DISABLED && bmc_changed_at[node][p] >= 0 &&
          $realtime - bmc_changed_at[node][p] < bmc_holdoff_ticks * BMC_TICK - BMC_POLL - 50ns) begin
        bmc_fast_changes++;
        rsp_tb_log::error($sformatf(
                          "n%0d p%0d: %s to %s %0.0f ns after its last change, holdoff %0d us",
                          node,
                          p,
                          PORT_STATE_NAMES[bmc_state[node][p]],
                          PORT_STATE_NAMES[state],
                          ($realtime - bmc_changed_at[node][p]) / 1ns,
                          bmc_holdoff_ticks
                          ));
      end
      if (state == STATE_MASTER && !bmc_master_at.exists(node)) bmc_master_at[node] = $realtime;
      bmc_state[node][p] = state;
      bmc_changed_at[node][p] = $realtime;
      bmc_changes[node]++;
    end
    #(BMC_POLL);
  end
endtask

task automatic bmc_watch_start(int nodes);
  bmc_watching = 1'b1;
  bmc_fast_changes = 0;
  for (int node = 0; node < nodes; node++) begin
    automatic int index = node;
    fork
      bmc_watch(index);
    join_none
  end
endtask

task automatic bmc_watch_stop();
  bmc_watching = 1'b0;
  #(2 * BMC_POLL);
endtask

// Port states, grandmaster flag and grandmaster identity of a node against the model's decision
task automatic bmc_check_states(string label, int node, rsp_model_pkg::rsp_model_bmc model);
  bit [31:0] word;
  bit [31:0] high;
  bit [31:0] low;
  model.decide();
  bmc_read(node, REG_BMC_STATE, word);
  bmc_read(node, REG_BMC_GM_HI, high);
  bmc_read(node, REG_BMC_GM_LO, low);
  for (int p = 0; p < 6; p++) begin
    rsp_tb_env::check(int'(word[3*p+:3]) == model.state[p], $sformatf(
                      "%s: n%0d p%0d is %s, expected %s",
                      label,
                      node,
                      p,
                      word[3*p+:3] < 5 ? PORT_STATE_NAMES[word[3*p+:3]] : "unknown",
                      PORT_STATE_NAMES[model.state[p]]
                      ));
  end
  rsp_tb_env::check(word[BMC_GRANDMASTER] == model.grandmaster, $sformatf(
                    "%s: n%0d GRANDMASTER is %0d, expected %0d",
                    label,
                    node,
                    word[BMC_GRANDMASTER],
                    model.grandmaster
                    ));
  if (model.gm_id != 0)
    rsp_tb_env::check(
        {high, low} == model.gm_id, $sformatf(
        "%s: n%0d names grandmaster %016h, expected %016h", label, node, {high, low}, model.gm_id));
endtask

// Generator frames of `gen` that left port `port` of a node since frame `from`, each checked
// byte by byte against the frame the generator description gives, with their sequenceIds.
task automatic bmc_check_gen_frames(int node, int port, int from, rsp_model_pkg::model_gen_t gen,
                                    inout int syncs[6][$], inout int announces[6][$],
                                    inout string expect_lines[$]);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
  int group = port < 4 ? port / 2 : port - 2;
  for (int i = from; i < phy.received.size(); i++) begin
    rsp_model_pkg::rsp_model_frame seen = rsp_model_pkg::rsp_model_probe::from_tb(phy.received[i]);
    rsp_model_pkg::rsp_model_frame expected;
    bit announce;
    int at;
    if (!seen.is_ptp()) continue;
    at = seen.ptp_offset();
    if (seen.src() != gen.src_mac) continue;
    announce = seen.ptp_msg() == 4'hB;
    expected = rsp_model_pkg::model_make_gen(announce, group, seen.ptp_seq_id(), gen);
    for (int b = 34; b < 44; b++) expected.data[rsp_model_pkg::ETH_HDR_BYTES+b] = seen.data[at+b];
    if (!announce) expected.set_ptp_correction(seen.ptp_correction());
    expected.pad();
    if (port < 4) expected.insert_hsr_tag({3'd0, 1'(port)}, seen.hsr_seq());
    rsp_tb_env::check(seen.fcs_ok, $sformatf(
                      "n%0d p%0d frame %0d: generator frame with a bad FCS", node, port, i + 1));
    rsp_tb_env::check(seen.data == expected.data, $sformatf(
                      "n%0d p%0d frame %0d: generator %s seq %0d differs: %s",
                      node,
                      port,
                      i + 1,
                      announce ? "Announce" : "Sync",
                      seen.ptp_seq_id(),
                      diff_text(
                          seen.data, expected.data
                      )
                      ));
    if (announce) announces[port].push_back(int'(seen.ptp_seq_id()));
    else syncs[port].push_back(int'(seen.ptp_seq_id()));
    expect_lines.push_back($sformatf("%0d ptp.v2.messagetype 0x%02x", i + 1, announce ? 11 : 0));
    expect_lines.push_back($sformatf("%0d ptp.v2.sequenceid %0d", i + 1, seen.ptp_seq_id()));
    expect_lines.push_back($sformatf("%0d ptp.v2.sourceportid %0d", i + 1, group + 1));
    expect_lines.push_back($sformatf("%0d ptp.v2.clockidentity 0x%016h", i + 1, gen.clock_id));
    if (announce)
      expect_lines.push_back($sformatf("%0d ptp.v2.an.priority1 %0d", i + 1, gen.dataset.priority1
                             ));
    if (port < 4) begin
      expect_lines.push_back($sformatf("%0d hsr.laneid %0d", i + 1, port % 2));
      expect_lines.push_back($sformatf("%0d hsr.lsdu_size %0d", i + 1, expected.hsr_lsdu()));
    end
  end
endtask

function automatic void bmc_write_expect(int node, int port, string lines[$]);
  int fd;
  if (lines.size() == 0) return;
  fd = $fopen($sformatf("%s/n%0d_p%0d_out.expect", rsp_tb_env::run_dir, node, port), "w");
  if (fd == 0) begin
    rsp_tb_log::error("cannot write a pcap expectation file");
    return;
  end
  foreach (lines[i]) $fwrite(fd, "%s\n", lines[i]);
  $fclose(fd);
endfunction

// Sequence ids follow one another without a gap on every port, and every port got the same
// ones. A message on its way out when the window opened or closed may be missing on some ports,
// so the first and last id of a port may differ from the others' by one. Returns the ids that
// every port got.
function automatic int bmc_check_sequence(string label, int ids[6][$]);
  int low = 1 << 30;
  int high = -1;
  for (int port = 0; port < 6; port++) begin
    if (ids[port].size() == 0) begin
      rsp_tb_log::error($sformatf("%s: nothing left port %0d", label, port));
      return 0;
    end
    for (int i = 1; i < ids[port].size(); i++) begin
      rsp_tb_env::check(
          ids[port][i] - ids[port][i-1] == 1, $sformatf(
          "%s: p%0d sequenceId %0d follows %0d", label, port, ids[port][i], ids[port][i-1]));
    end
    if (ids[port][0] < low) low = ids[port][0];
    if (ids[port][$] > high) high = ids[port][$];
  end
  for (int port = 0; port < 6; port++) begin
    rsp_tb_env::check(ids[port][0] <= low + 1 && ids[port][$] >= high - 1, $sformatf(
                      "%s: p%0d sent ids %0d to %0d, the generator sent %0d to %0d",
                      label,
                      port,
                      ids[port][0],
                      ids[port][$],
                      low,
                      high
                      ));
  end
  return high - low - 1;
endfunction

// Sends Announce and Sync of a grandmaster model, HSR-tagged, on the ports given until stopped.
bit bmc_gm_running;
realtime bmc_gm_last_announce;
task automatic bmc_gm_run(rsp_model_pkg::rsp_model_gm gm, int node, int ports[$], bit [3:0] path);
  realtime next_announce = $realtime;
  while (bmc_gm_running) begin
    bit [15:0] hsr_seq;
    rsp_model_pkg::rsp_model_frame frame;
    if ($realtime >= next_announce) begin
      frame = gm.announce($realtime);
      bmc_gm_last_announce = $realtime;
      next_announce += BMC_ANNOUNCE_INTERVAL;
    end else begin
      frame = gm.sync(real'(longint'($realtime / 1ns)) * 1ns);
    end
    hsr_seq = gm.hsr_seq++;
    frame.insert_hsr_tag(path, hsr_seq);
    foreach (ports[i]) ring_phy_send(node, ports[i], frame, 12);
    #(BMC_SYNC_INTERVAL / 2);
  end
endtask

// BMC_RING
// Four nodes, pair 1 cabled into a ring, pair 0 a ring whose link from node 3 to node 0 is a
// grandmaster model. Every node must take both ports of pair 0 as slaves. When the grandmaster
// stops, node 2 (priority1 90, the best of the nodes) must claim the grandmaster role no earlier
// than the timeout plus the holdoff, send Announce and Sync to each of its six ports in that
// port's format (tagged on both pairs, untagged on the interlinks, DR7), and the other nodes must
// follow it. No port changes state twice within a holdoff.
task automatic test_bmc_ring();
  localparam int Nodes = 4;
  localparam int NewMaster = 2;
  rsp_model_pkg::rsp_model_gm gm = new(CLOCK_GM_MAC, CLOCK_EPOCH_NS, 8'd50);
  rsp_model_pkg::rsp_model_bmc model[Nodes];
  rsp_model_pkg::model_gen_t gen[Nodes];
  int gm_ports[$] = '{0};
  realtime last_announce;
  int from[6];
  int syncs[6][$];
  int announces[6][$];
  string lines[6][$];
  bit [31:0] word;
  bit [31:0] sent_before[2];
  bit [31:0] sent_after[2];
  bit [31:0] late;
  int sync_count;
  int announce_count;

  if (!ring_four_ready()) return;

  // Pair 1 is a ring; on pair 0 the grandmaster model stands between node 3 and node 0.
  ring_cable(Nodes, 6'b00_1100);
  for (int node = 0; node + 1 < Nodes; node++) begin
    rsp_tb_env::phy(node + 1, 0).set_link(1'b1, node, 1);
    rsp_tb_env::phy(node, 1).set_link(1'b1, node + 1, 0);
  end
  ring_start(Nodes);
  for (int node = 0; node < Nodes; node++) begin
    bit [5:0] ports = node == NewMaster ? 6'h3F : 6'h0F;
    gen[node] = bmc_gen_settings(node, node == NewMaster ? 8'd90 : 8'd128);
    model[node] = new();
    model[node].own = gen[node].dataset;
    model[node].ports = ports;
    bmc_configure(node, ports, gen[node]);
  end
  bmc_watch_start(Nodes);

  // GRANDMASTER ON THE RING
  bmc_gm_running = 1'b1;
  fork
    bmc_gm_run(gm, 0, '{0}, 4'h0);
    bmc_gm_run(gm, Nodes - 1, '{1}, 4'h1);
  join_none
  #((BMC_TIMEOUT_TICKS + 3 * BMC_HOLDOFF_TICKS) * BMC_TICK);
  for (int node = 0; node < Nodes; node++) begin
    model[node].clear();
    model[node].hear(0, gm.dataset, {gm.clock_id, 16'd1});
    model[node].hear(1, gm.dataset, {gm.clock_id, 16'd1});
    bmc_check_states("grandmaster on the ring", node, model[node]);
  end

  // GRANDMASTER FAILS
  bmc_gm_running = 1'b0;
  last_announce  = bmc_gm_last_announce;
  #((BMC_TIMEOUT_TICKS + 4 * BMC_HOLDOFF_TICKS + 40) * BMC_TICK);
  rsp_tb_env::check(bmc_master_at.exists(NewMaster), $sformatf("n%0d never became master", NewMaster
                    ));
  for (int node = 0; node < Nodes; node++) begin
    if (!bmc_master_at.exists(node)) continue;
    rsp_tb_env::note($sformatf(
                     "n%0d master %0.1f us after the last Announce",
                     node,
                     (bmc_master_at[node] - last_announce) / 1us
                     ));
    rsp_tb_env::check(
        bmc_master_at[node] - last_announce >= (BMC_TIMEOUT_TICKS +
                      BMC_HOLDOFF_TICKS - 2 * BMC_SWEEP_TICKS) * BMC_TICK,
        $sformatf(
        "n%0d claimed master %0.1f us after the last Announce, before the timeout and holdoff",
        node,
        (bmc_master_at[node] - last_announce) / 1us
        ));
  end
  for (int node = 0; node < Nodes; node++) begin
    model[node].clear();
    if (node == NewMaster) continue;
    // Node 2's pair 0 frames reach node 1 on port 1 and node 3 on port 0 and stop at the model
    // behind node 0; pair 1 is a whole ring.
    model[node].hear(node < NewMaster ? 1 : 0, gen[NewMaster].dataset, {
                     bmc_node_id(NewMaster), 16'd1});
    model[node].hear(2, gen[NewMaster].dataset, {bmc_node_id(NewMaster), 16'd2});
    model[node].hear(3, gen[NewMaster].dataset, {bmc_node_id(NewMaster), 16'd2});
  end
  for (int node = 0; node < Nodes; node++)
    bmc_check_states("node 2 grandmaster", node, model[node]);

  // DR7: EVERY PORT IN MASTER STATE, IN ITS FORMAT
  for (int port = 0; port < 6; port++)
    from[port] = rsp_tb_env::phy(NewMaster, port).received.size();
  bmc_read(NewMaster, REG_GEN_SYNC_SENT, sent_before[0]);
  bmc_read(NewMaster, REG_GEN_ANNOUNCE_SENT, sent_before[1]);
  #120us;

  bmc_read(NewMaster, REG_GEN_SYNC_SENT, sent_after[0]);
  bmc_read(NewMaster, REG_GEN_ANNOUNCE_SENT, sent_after[1]);
  bmc_read(NewMaster, REG_GEN_LATE, late);
  #30us;
  bmc_watch_stop();

  for (int port = 0; port < 6; port++) begin
    bmc_check_gen_frames(NewMaster, port, from[port], gen[NewMaster], syncs, announces,
                         lines[port]);
    bmc_write_expect(NewMaster, port, lines[port]);
  end
  sync_count = bmc_check_sequence($sformatf("n%0d Sync", NewMaster), syncs);
  announce_count = bmc_check_sequence($sformatf("n%0d Announce", NewMaster), announces);
  rsp_tb_env::check(
      sync_count >= 10 && announce_count >= 4, $sformatf(
      "%0d Syncs and %0d Announces left every port in 150 us", sync_count, announce_count));
  rsp_tb_env::check(late == 0, $sformatf("GEN_LATE is %0d", late));
  $display(
      "MEASURE bmc_ring n%0d sent %0d Syncs and %0d Announces to every port in 150 us, GEN_SYNC_SENT moved %0d, GEN_ANNOUNCE_SENT %0d",
      NewMaster, sync_count, announce_count, sent_after[0] - sent_before[0],
      sent_after[1] - sent_before[1]);
  rsp_tb_env::check(bmc_fast_changes == 0, "a port changed state twice within a holdoff");
  check_pcaps();
endtask

// BMC_STORM
// One node with a grandmaster on both ring ports of pair 0. The grandmaster stops, and eight
// backup masters answer with a storm of Announces on all four ring ports at line rate for
// 200 us, then go on every 20 us each. No port may change state twice within a holdoff, the
// buckets must drop part of the storm, every Announce must still be forwarded to the other ring
// port, and the best backup must end up as the grandmaster in use, heard on both ports of pair 0.
task automatic test_bmc_storm();
  localparam int Backups = 8;
  localparam realtime StormTime = 200us;
  localparam realtime CalmTime = 250us;
  rsp_model_pkg::rsp_model_gm gm = new(CLOCK_GM_MAC, CLOCK_EPOCH_NS, 8'd50);
  rsp_model_pkg::rsp_model_gm backup[Backups];
  rsp_model_pkg::rsp_model_bmc model = new();
  rsp_model_pkg::model_gen_t gen = bmc_gen_settings(0, 8'd128);
  bit [31:0] drops;
  bit [31:0] taken;
  int storm_sent[4];
  longint count;
  realtime storm_end;

  ring_start(1);
  for (int k = 0; k < Backups; k++) begin
    backup[k] = new(CLOCK_BACKUP_MAC + 48'(k << 8), CLOCK_EPOCH_NS, 8'(60 + k));
  end
  model.own   = gen.dataset;
  model.ports = 6'h0F;
  bmc_configure(0, 6'h0F, gen);
  bmc_watch_start(1);

  bmc_gm_running = 1'b1;
  fork
    bmc_gm_run(gm, 0, '{0, 1}, 4'h0);
  join_none
  #((BMC_TIMEOUT_TICKS + 3 * BMC_HOLDOFF_TICKS) * BMC_TICK);
  model.hear(0, gm.dataset, {gm.clock_id, 16'd1});
  model.hear(1, gm.dataset, {gm.clock_id, 16'd1});
  bmc_check_states("grandmaster heard", 0, model);
  bmc_gm_running = 1'b0;
  #(BMC_SYNC_INTERVAL);

  // STORM: the backups in random order, back to back on every ring port
  storm_end = $realtime + StormTime;
  for (int port = 0; port < 4; port++) begin
    automatic int p = port;
    fork
      while ($realtime < storm_end) begin
        int k = $urandom_range(Backups - 1);
        rsp_model_pkg::rsp_model_frame frame = backup[k].announce($realtime);
        frame.insert_hsr_tag({3'd0, 1'(p)}, backup[k].hsr_seq++);
        ring_phy_send(0, p, frame, 12);
        storm_sent[p]++;
        rsp_tb_env::phy(0, p).wait_idle(10us);
      end
    join_none
  end
  #(StormTime + 1us);

  // CALM: every backup once every 20 us on every ring port
  for (realtime at = 0; at < CalmTime; at += BMC_ANNOUNCE_INTERVAL) begin
    for (int k = 0; k < Backups; k++) begin
      rsp_model_pkg::rsp_model_frame frame = backup[k].announce($realtime);
      for (int port = 0; port < 4; port++) begin
        rsp_model_pkg::rsp_model_frame copy = frame.copy();
        copy.insert_hsr_tag({3'd0, 1'(port)}, backup[k].hsr_seq);
        ring_phy_send(0, port, copy, 12);
      end
      backup[k].hsr_seq++;
    end
    #(BMC_ANNOUNCE_INTERVAL);
  end
  #10us;
  bmc_watch_stop();

  model.clear();
  for (int k = 0; k < Backups; k++) begin
    for (int port = 0; port < 4; port++)
    model.hear(port, backup[k].dataset, {backup[k].clock_id, 16'd1});
  end
  bmc_check_states("after the storm", 0, model);
  bmc_read(0, REG_BMC_RATE_DROPS, drops);
  bmc_read(0, REG_BMC_TAKEN, taken);
  rsp_tb_env::check(drops > 0, "no Announce of the storm was dropped by the buckets");

  // Every Announce that came in on a ring port left the other one, and nothing was dropped.
  for (int port = 0; port < 4; port++) begin
    rsp_gmii_phy in_phy = rsp_tb_env::phy(0, port);
    rsp_gmii_phy out_phy = rsp_tb_env::phy(0, port ^ 1);
    int arrived = 0;
    int forwarded = 0;
    foreach (in_phy.delivered[i]) begin
      rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
          in_phy.delivered[i]
      );
      if (frame.is_ptp() && frame.ptp_msg() == 4'hB) arrived++;
    end
    foreach (out_phy.received[i]) begin
      rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
          out_phy.received[i]
      );
      if (frame.fcs_ok && frame.is_ptp() && frame.ptp_msg() == 4'hB && frame.src() != gen.src_mac)
        forwarded++;
    end
    rsp_tb_env::check(
        forwarded == arrived, $sformatf(
        "p%0d took %0d Announces and p%0d forwarded %0d", port, arrived, port ^ 1, forwarded));
    foreach (COUNTER_NAMES[counter]) begin
      if (counter < CNT_DROP_CREDIT || counter > CNT_DROP_FLUSH) continue;
      ring_counter(0, port, counter, count);
      rsp_tb_env::check(count == 0, $sformatf(
                        "p%0d: %s is %0d after the storm", port, COUNTER_NAMES[counter], count));
    end
  end
  $display(
      "MEASURE bmc_storm %0d Announces on each ring port in %0.0f us, %0d compared, %0d dropped by the buckets, %0d state changes",
      storm_sent[0], StormTime / 1us, taken, drops, bmc_changes[0]);
  rsp_tb_env::check(bmc_fast_changes == 0, "a port changed state twice within a holdoff");
endtask

// GEN_FLOOD
// A node that is grandmaster on all six ports while its host sends 1,518-byte frames to both
// pairs as fast as it is let. Every Sync and Announce must leave every port with the same
// sequenceIds as on the idle interlinks, and a Sync on a ring port may wait behind one local
// frame at most (DR8).
task automatic test_gen_flood();
  localparam int Floods = 40;
  localparam realtime LocalFrame = 12_384ns;  // 1,518 bytes with tag, preamble and gap
  rsp_model_pkg::model_gen_t gen = bmc_gen_settings(0, 8'd128);
  rsp_axis_source source = rsp_tb_env::host_tx(0);
  int from[6];
  int syncs[6][$];
  int announces[6][$];
  string lines[6][$];
  realtime left_at[6][int];
  realtime worst_wait = 0;
  bit [31:0] word;
  bit [31:0] late;
  int sync_count;
  int announce_count;
  int host_left[4];
  longint count;

  ring_start(1);
  bmc_configure(0, 6'h3F, gen);
  #((BMC_TIMEOUT_TICKS + 2 * BMC_HOLDOFF_TICKS + 2 * BMC_SWEEP_TICKS) * BMC_TICK);
  bmc_read(0, REG_BMC_STATE, word);
  rsp_tb_env::check(word == ((32'h1 << BMC_GRANDMASTER) | 32'o222222), $sformatf(
                    "BMC_STATE 0x%08h with no Announce heard, every port MASTER expected", word));

  for (int port = 0; port < 6; port++) from[port] = rsp_tb_env::phy(0, port).received.size();
  #40us;
  source.gap_pct = 0;
  for (int i = 0; i < Floods; i++) begin
    rsp_model_pkg::rsp_model_frame frame = ring_data_frame(RING_GROUP, ring_node_addr(0), 1518);
    source.send(frame.data, 4'(i % 2));
  end
  #260us;
  rsp_tb_env::check(source.sent == Floods, $sformatf(
                    "the host sent %0d of %0d frames in 260 us", source.sent, Floods));
  #30us;
  bmc_read(0, REG_GEN_LATE, late);

  for (int port = 0; port < 6; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    bmc_check_gen_frames(0, port, from[port], gen, syncs, announces, lines[port]);
    bmc_write_expect(0, port, lines[port]);
    for (int i = from[port]; i < phy.received.size(); i++) begin
      rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
          phy.received[i]
      );
      if (frame.is_ptp() && frame.ptp_msg() == 4'h0)
        left_at[port][frame.ptp_seq_id()] = phy.received[i].sfd_time;
      else if (port < 4 && frame.length() == 1524) host_left[port]++;
    end
  end
  sync_count = bmc_check_sequence("Sync", syncs);
  announce_count = bmc_check_sequence("Announce", announces);

  // A Sync on a ring port against the same Sync on the idle interlink of its pair
  for (int port = 0; port < 4; port++) begin
    int seq;
    int slow = 0;
    if (!left_at[port].first(seq)) continue;
    do begin
      realtime wait_time;
      if (!left_at[4+port/2].exists(seq)) continue;
      wait_time = left_at[port][seq] - left_at[4+port/2][seq];
      if (wait_time > worst_wait) worst_wait = wait_time;
      if (wait_time > LocalFrame + 1us) slow++;
    end while (left_at[port].next(
        seq
    ));
    rsp_tb_env::check(
        slow == 0, $sformatf(
        "p%0d: %0d Syncs left more than one local frame after their interlink copy", port, slow));
  end
  for (int port = 0; port < 4; port++) begin
    rsp_tb_env::check(host_left[port] == Floods / 2, $sformatf(
                      "p%0d sent %0d host frames of %0d", port, host_left[port], Floods / 2));
  end
  for (int port = 0; port < NUM_PORTS; port++) begin
    foreach (COUNTER_NAMES[counter]) begin
      if (counter < CNT_DROP_CREDIT || counter > CNT_DROP_FLUSH) continue;
      ring_counter(0, port, counter, count);
      if (count != 0)
        rsp_tb_env::note($sformatf("p%0d %s %0d", port, COUNTER_NAMES[counter], count));
    end
  end
  rsp_tb_env::check(late == 0, $sformatf("GEN_LATE is %0d", late));
  rsp_tb_env::check(
      sync_count >= 30 && announce_count >= 14, $sformatf(
      "%0d Syncs and %0d Announces left every port in 330 us", sync_count, announce_count));
  $display(
      "MEASURE gen_flood %0d Syncs and %0d Announces on every port, worst Sync wait on a ring port %0.0f ns, GEN_LATE %0d",
      sync_count, announce_count, worst_wait / 1ns, late);
  check_pcaps();
endtask
