// PTP ACROSS THE 10 GB/S INTERLINK

localparam realtime XG_ROUND = 16 * 2.5ns;  // buffer round of 16 slots
localparam int XG_PHASE_BINS = 80;  // 0.5 ns bins of the round
localparam bit [47:0] XG_PROXY_BASE = 48'h0015_4E00_0C00;  // nodes behind port 4
localparam bit [47:0] XG_GM = 48'h0015_4E00_0C80;  // master behind port 4
localparam int XG_HOST_PORT4 = 6;  // host_send destination of port 4 alone (TDEST 12)

bit xg_load_on;
int xg_load_rx;
int xg_load_tx;

// Power up every node and configure it as ring_start does, with port 4 of each on its XGMII.
// ATTACH is written after the init phase and before the first commit, while port 4 is out of
// service and holds no frame.
task automatic xg_start(int nodes, bit cut_through = 1'b1, bit ptp_to_host = 1'b0);
  model_board = new();
  model_probe = new(model_board);
  for (int node = 0; node < nodes; node++) void'(model_board.add_node(ring_node_addr(node)));
  fork
    begin : power_up_all
      for (int node = 0; node < nodes; node++) begin
        automatic int index = node;
        fork
          rsp_tb_env::node(index).power_up();
        join_none
      end
      wait fork;
    end
  join
  for (int node = 0; node < nodes; node++) begin
    longint last_busy;
    longint first_done;
    wait_init_done(node, last_busy, first_done);
    xgmii_attach(node, 1'b1);
    model_board.nodes[node].byte_time[XGMII_PORT] = 0.8ns;
    ring_configure(node, cut_through, ptp_to_host);
  end
endtask

function automatic rsp_xgmii_phy xg_phy(int node);
  return rsp_tb_env::xphy(node);
endfunction

function automatic void xg_send(int node, rsp_model_pkg::rsp_model_frame frame, int gap = 12);
  rsp_frame line_frame = rsp_model_pkg::rsp_model_probe::to_tb(frame);
  line_frame.gap = gap;
  xg_phy(node).send(line_frame);
endfunction

// Phase of a time within the buffer round, counted from the core clock edge that released core
// reset. The round's own origin is fixed from that edge, so an even spread here is an even spread
// over the slots.
function automatic real xg_round_phase(int node, realtime at);
  rsp_node sw = rsp_tb_env::node(node);
  real round = XG_ROUND / 1ns / (1.0 + sw.clk_ppm * 1.0e-6);
  real since = (at - sw.released_at) / 1ns;
  return since - round * $floor(since / round);
endfunction

function automatic int xg_phase_bin(int node, realtime at);
  int bin = int'($floor(xg_round_phase(node, at) / (XG_ROUND / 1ns) * XG_PHASE_BINS));
  return bin < XG_PHASE_BINS ? bin : XG_PHASE_BINS - 1;
endfunction

// Starts a frame on a GMII port of node 0 at whichever of the next five receive edges puts its
// SFD into the phase bin hit least so far. Five edges span the round, and the drift of the port
// clock moves the five choices through the bins between them.
task automatic xg_send_at_phase(int port, rsp_model_pkg::rsp_model_frame frame,
                                ref int planned[XG_PHASE_BINS]);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
  realtime period;
  int wait_edges = 1;
  int least = 1 << 30;
  while (phy.settled_queued() != 0) #8ns;
  phy.rx_cycles(1);
  period = phy.rx_period();
  for (int candidate = 1; candidate <= 5; candidate++) begin
    int bin = xg_phase_bin(0, $realtime + candidate * period + phy.sfd_after_edge());
    if (planned[bin] < least) begin
      least = planned[bin];
      wait_edges = candidate;
    end
  end
  phy.rx_cycles(wait_edges);
  planned[xg_phase_bin(0, $realtime+phy.sfd_after_edge())]++;
  ring_phy_send(0, port, frame, 12);
endtask

// BACKGROUND LOAD ON PORT 4
// Two proxy nodes are learned first, so that frames between them stay on their own network: the
// RedBox takes them at line rate into the buffer and sends them nowhere. The host sends to port 4
// alone as fast as it may, and ring frames to the interlink add to that.
task automatic xg_learn_proxies(int node);
  for (int i = 0; i < 2; i++)
    xg_send(node, ring_data_frame(ring_node_addr(node), XG_PROXY_BASE + 48'(i), 60), 12);
  xg_phy(node).wait_idle(10us);
  #2us;
endtask

// Frame lengths without FCS, mostly near the worst length for the buffer slots (69 bytes with FCS)
function automatic int xg_flood_length();
  int pick = $urandom_range(99);
  if (pick < 60) return $urandom_range(65, 60);
  if (pick < 90) return $urandom_range(400, 66);
  return $urandom_range(1514, 401);
endfunction

task automatic xg_rx_flood(int node);
  rsp_xgmii_phy phy = xg_phy(node);
  int index = 0;
  while (xg_load_on) begin
    if (phy.settled_queued() < 4) begin
      bit [47:0] from = XG_PROXY_BASE + 48'(index % 2);
      bit [47:0] to = XG_PROXY_BASE + 48'((index + 1) % 2);
      xg_send(node, ring_data_frame(to, from, xg_flood_length()), 12);
      index++;
      xg_load_rx++;
    end else begin
      #20ns;
    end
  end
endtask

task automatic xg_tx_flood(int node);
  rsp_axis_source source = rsp_tb_env::host_tx(node);
  while (xg_load_on) begin
    if (source.settled_queued() < 2) begin
      model_probe.host_send(node, ring_data_frame(
                            XG_PROXY_BASE + 48'h10, ring_node_addr(node), xg_flood_length()),
                            XG_HOST_PORT4);
      xg_load_tx++;
    end else begin
      #50ns;
    end
  end
endtask

// Pair 0 of the node becomes an HSR-SAN RedBox, its proxies are learned and both floods run
// until xg_load_stop.
task automatic xg_load_start(int node, bit transmit = 1'b1, bit pair1 = 1'b0);
  redbox_set(node, 0, MODE_HSR_SAN);
  ring_host_gap(node, 0);
  xg_learn_proxies(node);
  xg_load_on = 1'b1;
  fork
    xg_rx_flood(node);
  join_none
  if (transmit)
    fork
      xg_tx_flood(node);
    join_none
  if (pair1)
    fork
      xg_ring_flood(node, 2);
      xg_ring_flood(node, 3);
    join_none
endtask

// Ring frames through pair 1 at line rate, so that its ports leave no buffer slot idle
task automatic xg_ring_flood(int node, int port);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
  int index = 0;
  while (xg_load_on) begin
    if (phy.settled_queued() < 4) begin
      ring_phy_send(node, port, ring_tagged_frame(
                    RING_FOREIGN_BASE + 48'h20,
                    RING_FOREIGN_BASE + 48'h30 + 48'(port),
                    16'(index),
                    $urandom_range(
                        1514, 60
                    ),
                    1'b0,
                    port[0]
                    ), 12);
      index++;
    end else begin
      #100ns;
    end
  end
endtask

function automatic void xg_load_stop();
  xg_load_on = 1'b0;
endfunction

// Share of the wire that port 4 was busy in each direction over [from, to), preamble and a 12
// byte gap counted with every frame.
function automatic void xg_load_share(int node, realtime from, realtime to, output real rx,
                                      output real tx);
  rsp_xgmii_phy phy = xg_phy(node);
  real rx_ns = 0.0;
  real tx_ns = 0.0;
  foreach (phy.delivered[i]) begin
    if (phy.delivered[i].sfd_time >= from && phy.delivered[i].sfd_time < to)
      rx_ns += 0.8 * (phy.delivered[i].data.size() + FCS_BYTES + 8 + 12);
  end
  foreach (phy.received[i]) begin
    if (phy.received[i].sfd_time >= from && phy.received[i].sfd_time < to)
      tx_ns += 0.8 * (phy.received[i].data.size() + FCS_BYTES + 8 + 12);
  end
  rx = rx_ns / ((to - from) / 1ns);
  tx = tx_ns / ((to - from) / 1ns);
endfunction

localparam int XG_LOSS_COUNTERS[7] = '{
    CNT_TX_UNDERRUN,
    CNT_RX_OVERFLOW,
    CNT_DROP_NOCELL,
    CNT_DROP_QUOTA,
    CNT_TRUNCATED,
    CNT_DROP_FULL,
    CNT_DROP_CREDIT
};

// Nothing admitted may be lost and no port may have underrun, and every frame left with a good FCS, on port 4 too
// unless faults may have cut frames there.
task automatic xg_ptp_check_clean(int node, bit port4_whole = 1'b1);
  longint count;
  int bad = 0;
  rsp_gmii_phy phy;
  rsp_xgmii_phy xphy = xg_phy(node);
  for (int port = 0; port < NUM_GMII; port++) begin
    foreach (XG_LOSS_COUNTERS[i]) begin
      ring_counter(node, port, XG_LOSS_COUNTERS[i], count);
      rsp_tb_env::check(
          count == 0, $sformatf(
          "n%0d port %0d: %s is %0d", node, port, COUNTER_NAMES[XG_LOSS_COUNTERS[i]], count));
    end
    if (port == XGMII_PORT) continue;
    phy = rsp_tb_env::phy(node, port);
    foreach (phy.received[i]) bad += !phy.received[i].fcs_ok;
  end
  if (port4_whole) foreach (xphy.received[i]) bad += !xphy.received[i].fcs_ok;
  rsp_tb_env::check(bad == 0, $sformatf("n%0d: %0d frames left with a bad FCS", node, bad));
endtask

// CORRECTIONFIELD BY DIRECTION
// Every matched event message between GMII ports, grouped by the way it crossed port 4.
function automatic void xg_tc_report(int want_ring, int want_to_xg, int want_from_xg);
  rsp_model_pkg::rsp_model_stat ways[string];
  int want[string];
  want["ring_to_ring"] = want_ring;
  want["ring_to_xg"]   = want_to_xg;
  want["xg_to_ring"]   = want_from_xg;
  foreach (want[way]) ways[way] = new();
  foreach (model_board.seen[i]) begin
    rsp_model_pkg::rsp_model_seen obs = model_board.seen[i];
    rsp_model_pkg::rsp_model_expect exp = obs.match;
    string way;
    real error;
    if (exp == null || !obs.frame.is_ptp_event() || !obs.frame.fcs_ok ||
        exp.in_port >= NUM_GMII || obs.port >= NUM_GMII)
      continue;
    way = exp.in_port == XGMII_PORT ? "xg_to_ring" : obs.port == XGMII_PORT ? "ring_to_xg" :
        "ring_to_ring";
    error = real'(obs.frame.ptp_correction() - exp.in_corr -
                  model_board.nodes[exp.node].link_delay[exp.in_port]) / 65536.0 -
        (obs.frame.sfd_time - exp.in_time) / 1ns;
    ways[way].add((error < 0 ? -error : error) * 1ns, obs.frame.length() + FCS_BYTES);
  end
  foreach (want[way]) begin
    rsp_model_pkg::rsp_model_stat stat = ways[way];
    if (want[way] == 0 && stat.count == 0) continue;
    $display("WORST tc error %s %0.3f ns over %0d Syncs, limit %0.1f ns", way,
             stat.count > 0 ? stat.worst / 1ns : 0.0, stat.count, TC_LIMIT / 1ns);
    rsp_tb_env::check(stat.count >= want[way], $sformatf(
                      "%s: %0d Syncs checked, at least %0d expected", way, stat.count, want[way]));
    rsp_tb_env::check(stat.count == 0 || stat.worst <= TC_LIMIT, $sformatf(
                      "%s: correctionField off by up to %0.3f ns", way, stat.worst / 1ns));
  end
endfunction

// DR14: SYNC PHASE ACROSS THE BUFFER ROUND
// One-step and two-step Syncs cross ring port to ring port of one node while port 4 runs at
// 10 Gb/s. The receive clocks of ports 0 and 1 are 100 ppm off the core clock in opposite
// senses, so the SFDs drift 0.1 ns per microsecond against the round. Five rx cycles nearly fill
// a round, so 80 us of Syncs sweep every phase of it, and the run checks that each 0.5 ns bin was
// hit. Syncs also reach port 4 with the tag removed and are checked there.
task automatic tc_xg_phase_run(int syncs, int held);
  int planned[XG_PHASE_BINS];
  int hits[XG_PHASE_BINS];
  int hit_count = 0;
  int one_step = 0;
  int two_step = 0;
  realtime from;
  real rx_share;
  real tx_share;
  rsp_gmii_phy port_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy port_b = rsp_tb_env::phy(0, 1);
  rsp_xgmii_phy xphy = xg_phy(0);
  port_a.rx_ppm = 100.0;
  port_a.tx_ppm = -100.0;
  port_b.rx_ppm = -100.0;
  port_b.tx_ppm = 100.0;
  xphy.rx_ppm   = 100.0;
  xphy.tx_ppm   = -100.0;
  xg_start(1);
  ring_set_link_delay(0, 0, TC_LINK_DELAY_A);
  ring_set_link_delay(0, 1, TC_LINK_DELAY_B);
  xg_load_start(0, 1'b1, 1'b1);
  from = $realtime;

  for (int i = 0; i < syncs + held; i++) begin
    int port = i % 2;
    if (held > 0 && two_step < held && i % ((syncs + held) / held) == 0) begin
      rsp_model_pkg::rsp_model_frame sync;
      rsp_model_pkg::rsp_model_frame follow_up;
      step_pair(RING_FOREIGN_BASE + 48'h71, 16'(two_step), 16'h4000 + 16'(2 * two_step), {
                3'd0, 1'(port)}, two_step % 3 == 2, sync, follow_up);
      xg_send_at_phase(port, sync, planned);
      ring_phy_send(0, port, follow_up, $urandom_range(300, 12));
      two_step++;
    end else begin
      xg_send_at_phase(port, tc_sync(i, i % 3 == 1), planned);
      one_step++;
    end
    #($urandom_range(900, 300) * 1ns);
  end
  port_a.wait_idle(1ms);
  port_b.wait_idle(1ms);
  #20us;
  xg_load_stop();
  xg_load_share(0, from, $realtime, rx_share, tx_share);
  ring_drain(20us);
  ring_check();
  xg_ptp_check_clean(0);

  // Phase of every Sync's SFD on its ingress port
  for (int port = 0; port < 2; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    foreach (phy.delivered[i]) begin
      rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
          phy.delivered[i]
      );
      if (frame.is_ptp_event()) hits[xg_phase_bin(0, frame.sfd_time)]++;
    end
  end
  foreach (hits[i]) hit_count += hits[i] > 0;
  $display(
      "MEASURE tc_xg_phase bins=%0d of %0d, port 4 rx=%0.3f tx=%0.3f of line rate, %0d in %0d out",
      hit_count, XG_PHASE_BINS, rx_share, tx_share, xg_load_rx, xg_load_tx);
  rsp_tb_env::check(hit_count == XG_PHASE_BINS, $sformatf(
                    "Sync arrivals hit %0d of %0d phase bins of the round", hit_count, XG_PHASE_BINS
                    ));
  rsp_tb_env::check(rx_share > 0.9, $sformatf(
                    "port 4 received at %0.3f of line rate under the flood", rx_share));
  tc_report(2 * one_step, 2 * two_step);
  xg_tc_report(one_step + two_step, one_step + two_step, 0);
endtask

task automatic test_tc_xg_phase();
  tc_xg_phase_run(test_count("syncs", 600), test_count("held", 24));
endtask

// TC ACCURACY ACROSS THE INTERLINK
// Pair 0 is an HSR-SAN RedBox with its interlink on the XGMII. Syncs come from the ring on
// both ring ports and leave on the other ring port and port 4, and Syncs of a master behind port
// 4 leave on both ring ports. Port clocks are at the edges of their tolerance, and maximum-size
// host frames to each of ports 0, 1 and 4 alone come in between. They take no sequence number,
// because a host frame and an interlink Sync decided close together may take theirs in either
// order.
task automatic tc_xg_run(int syncs, int flood_every, int held);
  int from_ring = 0;
  int from_xg = 0;
  int two_step = 0;
  rsp_gmii_phy port_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy port_b = rsp_tb_env::phy(0, 1);
  rsp_xgmii_phy xphy = xg_phy(0);
  port_a.rx_ppm = 100.0;
  port_a.tx_ppm = -100.0;
  port_b.rx_ppm = -100.0;
  port_b.tx_ppm = 100.0;
  xphy.rx_ppm   = -100.0;
  xphy.tx_ppm   = 100.0;
  xg_start(1);
  redbox_set(0, 0, MODE_HSR_SAN);
  ring_set_link_delay(0, 0, TC_LINK_DELAY_A);
  ring_set_link_delay(0, 1, TC_LINK_DELAY_B);
  ring_set_link_delay(0, XGMII_PORT, 64'h0007_2000);  // 7.125 ns
  ring_host_gap(0, 0);
  for (int i = 0; i < syncs; i++) begin
    int pick = $urandom_range(9);
    if (flood_every > 0 && i % flood_every == 0) begin
      for (int port = 0; port < 2; port++)
      model_probe.host_send(0, ring_data_frame(RING_FOREIGN_BASE + 48'h21, ring_node_addr(0), 1514),
                            2 + port);
      model_probe.host_send(0, ring_data_frame(XG_PROXY_BASE + 48'h10, ring_node_addr(0), 1514),
                            XG_HOST_PORT4);
    end
    if (pick < 5) begin
      rsp_model_pkg::rsp_model_frame sync = rsp_model_pkg::model_make_sync(
          XG_GM,
          16'(i),
          longint'($urandom_range(
              100_000
          )) * 65536 + $urandom_range(
              65535
          ),
          i % 3 == 1,
          16'hE00A,
          {
            48'(i / 8), 32'(i % 8 * 125_000_000)
          }
      );
      sync.pad();
      xg_send(0, sync, $urandom_range(100, 12));
      from_xg++;
    end else begin
      int port = pick < 8 ? 0 : 1;
      ring_phy_send(0, port, tc_sync(i, i % 3 == 1), $urandom_range(100, 12));
      from_ring++;
    end

    // Interlink Syncs arrive ten times faster than a ring port sends them, so every Sync is
    // spaced to keep the ring ports below their line rate and no queue limit is reached.
    #($urandom_range(1400, 700) * 1ns);
    for (int port = 0; port < 2; port++)
    if (rsp_tb_env::phy(0, port).settled_queued() > 8) rsp_tb_env::phy(0, port).wait_idle(1ms);
  end

  // Two-step Syncs from behind port 4, held for their Follow_Up
  ring_drain(5us);
  for (int i = 0; i < held; i++) begin
    rsp_model_pkg::rsp_model_frame sync;
    rsp_model_pkg::rsp_model_frame follow_up;
    step_interlink_pair(XG_GM + 48'h1, 16'(1000 + i), i % 3 == 2, sync, follow_up);
    xg_send(0, sync, 12);
    #($urandom_range(30_000, 500) * 1ns);
    xg_send(0, follow_up, 12);
    #($urandom_range(20_000, 5_000) * 1ns);
    two_step++;
  end
  ring_drain(20us);
  ring_check();
  xg_ptp_check_clean(0);
  tc_report(from_ring * 2 + from_xg * 2, two_step * 2);
  xg_tc_report(from_ring, from_ring, from_xg * 2 + two_step * 2);
endtask

task automatic test_tc_xg_check();
  tc_xg_run(300, 25, 8);
endtask

task automatic test_tc_accuracy_xg();
  tc_xg_run(10_000, 40, 40);
endtask

// LATENCY WITH PORT 4 AT 10 GB/S
// The latency runs of ring_start's single node, with pair 0 an HSR-SAN RedBox whose interlink
// runs at line rate in both directions throughout.
task automatic latency_xg_sweep(int smallest, int largest, int step, int syncs);
  int expected[string];
  realtime from;
  real rx_share;
  real tx_share;
  xg_start(1);
  xg_load_start(0);
  from = $realtime;
  expected["data"] = 0;
  expected["data_vlan"] = 0;
  expected["sync"] = 0;
  expected["sync_vlan"] = 0;
  for (int bytes = smallest; bytes <= largest; bytes += step) begin
    bit [15:0] seq = 16'(expected["data"]);
    ring_phy_send(0, 0, ring_tagged_frame(
                  RING_FOREIGN_BASE, RING_FOREIGN_BASE + 48'h40, seq, bytes - 4), 64);
    ring_phy_send(0, 2, ring_tagged_frame(
                  RING_FOREIGN_BASE, RING_FOREIGN_BASE + 48'h41, seq, bytes - 4, 1'b1), 64);
    expected["data"]++;
    expected["data_vlan"]++;
    if (rsp_tb_env::phy(0, 0).settled_queued() > 8) rsp_tb_env::phy(0, 0).wait_idle(1ms);
  end
  for (int i = 0; i < syncs; i++) begin
    rsp_model_pkg::rsp_model_frame sync = rsp_model_pkg::model_make_sync(
        RING_FOREIGN_BASE + 48'h42, 16'(i), longint'(i) << 16, i % 2 == 1, 16'hE00A
    );
    sync.insert_hsr_tag(4'h0, 16'h0800 + 16'(i));
    ring_phy_send(0, i % 2 == 1 ? 3 : 1, sync, 2000);
    expected[i%2==1?"sync_vlan" : "sync"]++;
  end
  rsp_tb_env::phy(0, 0).wait_idle(100ms);
  rsp_tb_env::phy(0, 1).wait_idle(100ms);
  rsp_tb_env::phy(0, 3).wait_idle(100ms);
  xg_load_stop();
  xg_load_share(0, from, $realtime, rx_share, tx_share);
  ring_drain(20us);
  model_board.check_latency = 1'b1;
  ring_check();
  xg_ptp_check_clean(0);
  $display("MEASURE latency_xg port 4 rx=%0.3f tx=%0.3f of line rate", rx_share, tx_share);
  rsp_tb_env::check(rx_share > 0.9, $sformatf(
                    "port 4 received at %0.3f of line rate during the sweep", rx_share));
  latency_report("latency_xg", LATENCY_LIMIT, expected, model_board.latency);
endtask

task automatic test_latency_xg_idle();
  latency_xg_sweep(64, 1522, 1, 400);
endtask

task automatic test_latency_xg_idle_quick();
  latency_xg_sweep(64, 1522, 97, 8);
endtask

// Ring frames cross port 1 while the host keeps it busy with maximum-size frames and port 4 runs
// at line rate. A ring frame may wait for the local frame already on port 1, and no longer.
task automatic latency_xg_load_run(int ring_frames);
  localparam bit [47:0] Source = RING_FOREIGN_BASE + 48'h43;
  int expected[string];
  int local_sent;
  realtime from;
  real rx_share;
  real tx_share;
  rsp_gmii_phy egress = rsp_tb_env::phy(0, 1);
  xg_start(1);
  xg_load_start(0, 1'b0);
  from = $realtime;
  for (int i = 0; i < ring_frames * 2; i++) begin
    model_probe.host_send(0, ring_data_frame(RING_GROUP, ring_node_addr(0), 1518), 0);
    if (i % 2 == 1)
      model_probe.host_send(0, ring_data_frame(XG_PROXY_BASE + 48'h10, ring_node_addr(0), 1518),
                            XG_HOST_PORT4);
  end
  #5us;
  expected["data"] = 0;
  expected["data_vlan"] = 0;
  for (int i = 0; i < ring_frames; i++) begin
    bit vlan = i % 2 == 1;
    int left = 0;
    realtime give_up;
    ring_phy_send(0, 0, ring_tagged_frame(
                  RING_FOREIGN_BASE, Source, 16'(i), $urandom_range(1518, 60), vlan), 12);
    expected[vlan?"data_vlan" : "data"]++;
    give_up = $realtime + 100us;
    while (left <= i && $realtime < give_up) begin
      #100ns;
      left = 0;
      foreach (egress.received[j]) left += egress.received[j].src() == Source;
    end
    #($urandom_range(13_000) * 1ns);
  end
  local_sent = 0;
  foreach (egress.received[i]) local_sent += egress.received[i].src() == ring_node_addr(0);
  rsp_tb_env::check(local_sent >= ring_frames / 2, $sformatf(
                    "only %0d local frames left port 1 under the flood", local_sent));
  xg_load_stop();
  xg_load_share(0, from, $realtime, rx_share, tx_share);
  ring_drain();
  model_board.check_latency = 1'b0;
  ring_check();
  xg_ptp_check_clean(0);
  $display("MEASURE latency_xg_load port 4 rx=%0.3f tx=%0.3f of line rate", rx_share, tx_share);
  rsp_tb_env::check(rx_share > 0.9, $sformatf(
                    "port 4 received at %0.3f of line rate during the run", rx_share));
  latency_report("latency_xg_load", LATENCY_LIMIT + LATENCY_LOCAL_FRAME, expected,
                 model_board.latency);
endtask

task automatic test_latency_xg_load();
  latency_xg_load_run(200);
endtask

task automatic test_latency_xg_load_quick();
  latency_xg_load_run(12);
endtask

// SYNC BURST FROM THE INTERLINK
// Syncs of a master behind port 4 come back to back at 10 Gb/s, ten times faster than the ring
// ports send them, beside ring Syncs crossing from one ring port to the other and bursts of host
// frames to ports 0, 1 and 4 alone. Queue
// limits may drop copies, so the model is not used. Every copy that leaves a ring port must have
// a good FCS and its correctionField within the bound of its wire residence time, and every copy
// bound for a ring port must have left it or been counted in DROP_FULL there, or dropped whole
// with DROP_QUOTA of port 4.
task automatic xg_sync_burst_run(int syncs, int flood_every);
  rsp_xgmii_phy xphy = xg_phy(0);
  realtime in_time[int];
  longint in_corr[int];
  int bound_for = 0;
  int seen = 0;
  int checked = 0;
  realtime worst = 0;
  longint drop_full[2];
  longint drop_quota;
  rsp_gmii_phy port_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy port_b = rsp_tb_env::phy(0, 1);
  port_a.rx_ppm = 100.0;
  port_a.tx_ppm = -100.0;
  port_b.rx_ppm = -100.0;
  port_b.tx_ppm = 100.0;
  xphy.rx_ppm   = -100.0;
  xphy.tx_ppm   = 100.0;
  xg_start(1);
  redbox_set(0, 0, MODE_HSR_SAN);
  ring_set_link_delay(0, 0, TC_LINK_DELAY_A);
  ring_set_link_delay(0, 1, TC_LINK_DELAY_B);
  ring_set_link_delay(0, XGMII_PORT, 64'h0007_2000);  // 7.125 ns
  ring_host_gap(0, 0);
  for (int i = 0; i < syncs; i++) begin
    int pick = $urandom_range(9);
    if (flood_every > 0 && i % flood_every == 0) begin
      for (int port = 0; port < 2; port++) begin
        model_probe.host_send(0, ring_data_frame(RING_FOREIGN_BASE + 48'h21, ring_node_addr(0), 1514
                              ), 2 + port);
        bound_for++;
      end
      model_probe.host_send(0, ring_data_frame(XG_PROXY_BASE + 48'h10, ring_node_addr(0), 1514),
                            XG_HOST_PORT4);
    end
    if (pick < 5) begin
      rsp_model_pkg::rsp_model_frame sync = rsp_model_pkg::model_make_sync(
          XG_GM,
          16'(i),
          longint'($urandom_range(
              100_000
          )) * 65536 + $urandom_range(
              65535
          ),
          i % 3 == 1,
          16'hE00A,
          {
            48'(i / 8), 32'(i % 8 * 125_000_000)
          }
      );
      sync.pad();
      xg_send(0, sync, $urandom_range(100, 12));
      bound_for += 2;
    end else begin
      ring_phy_send(0, pick < 8 ? 0 : 1, tc_sync(i, i % 3 == 1), $urandom_range(100, 12));
      bound_for++;
    end
    if (xphy.settled_queued() > 8) xphy.wait_idle(1ms);
    for (int port = 0; port < 2; port++)
    if (rsp_tb_env::phy(0, port).settled_queued() > 8) rsp_tb_env::phy(0, port).wait_idle(1ms);
  end
  for (int port = 0; port < 2; port++) rsp_tb_env::phy(0, port).wait_idle(1ms);
  xphy.wait_idle(1ms);
  ring_drain(20us);

  // Every Sync copy on the ring ports against its arrival on port 4
  foreach (xphy.delivered[i]) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
        xphy.delivered[i]
    );
    if (!frame.is_ptp_event() || frame.src() != XG_GM) continue;
    in_time[frame.ptp_seq_id()] = frame.sfd_time;
    in_corr[frame.ptp_seq_id()] = frame.ptp_correction();
  end
  for (int port = 0; port < 2; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    foreach (phy.received[i]) begin
      rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
          phy.received[i]
      );
      real error;
      int id;
      rsp_tb_env::check(frame.fcs_ok, $sformatf("port %0d frame %0d left with a bad FCS", port, i));
      seen++;
      if (!frame.is_ptp_event() || frame.src() != XG_GM) continue;
      id = frame.ptp_seq_id();
      if (!in_time.exists(id)) continue;
      error = real'(frame.ptp_correction() - in_corr[id] - 64'h0007_2000) / 65536.0 -
          (frame.sfd_time - in_time[id]) / 1ns;
      if (error < 0) error = -error;
      if (error * 1ns > worst) worst = error * 1ns;
      rsp_tb_env::check(error * 1ns <= TC_LIMIT, $sformatf(
                        "Sync %0d on port %0d: correctionField off by %0.3f ns", id, port, error));
      checked++;
    end
    ring_counter(0, port, CNT_DROP_FULL, drop_full[port]);
  end
  ring_counter(0, XGMII_PORT, CNT_DROP_QUOTA, drop_quota);
  $display(
      "WORST tc error xg_burst %0.3f ns over %0d Syncs, %0d copies dropped at full queues, %0d Syncs over the quota",
      worst / 1ns, checked, drop_full[0] + drop_full[1], drop_quota);
  rsp_tb_env::check(seen + drop_full[0] + drop_full[1] + 2 * drop_quota == bound_for, $sformatf(
                    "%0d frames left ports 0 and 1, %0d and %0d dropped at full queues, %0d Syncs over the quota, of %0d bound for them",
                    seen,
                    drop_full[0],
                    drop_full[1],
                    drop_quota,
                    bound_for
                    ));
  rsp_tb_env::check(checked > 0, "no Sync from port 4 left a ring port");
endtask

task automatic test_xg_sync_burst();
  xg_sync_burst_run(test_count("syncs", 300), 25);
endtask
