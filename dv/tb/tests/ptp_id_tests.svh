// CLOCK IDENTITY, SECOND RESPONDERS, SERVO ORIGIN AND TIME SET

localparam bit [63:0] PTP_ID_A = 64'h0011_2233_4455_6677;
localparam bit [63:0] PTP_ID_B = 64'h8899_AABB_CCDD_EEF0;
localparam int PTP_ID_INTERVAL_US = 20;

// Clock identity of the node, written to the shadow pair and made active by CLOCK_COMMIT
task automatic ptp_commit_clock_id(int node, bit [63:0] id);
  bmc_write(node, REG_CLOCK_ID_HI, id[63:32]);
  bmc_write(node, REG_CLOCK_ID_LO, id[31:0]);
  bmc_write(node, REG_CLOCK_COMMIT, 32'h1);
endtask

task automatic ptp_check_active_id(int node, bit [63:0] id);
  bit [31:0] high;
  bit [31:0] low;
  bmc_read(node, REG_ACTIVE_CLOCK_ID_HI, high);
  bmc_read(node, REG_ACTIVE_CLOCK_ID_LO, low);
  rsp_tb_env::check({high, low} == id, $sformatf(
                    "n%0d: ACTIVE_CLOCK_ID %016h, expected %016h", node, {high, low}, id));
endtask

// Wait until every GMII port of node 0 has sent a Pdelay_Req after `since`, so every port has
// an exchange in flight
task automatic ptp_wait_requests(realtime since);
  bit seen[NUM_GMII];
  int found = 0;
  while (found < NUM_GMII) begin
    #50ns;
    for (int port = 0; port < NUM_GMII; port++) begin
      rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
      if (seen[port]) continue;
      foreach (phy.received[i]) begin
        rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
            phy.received[i]
        );
        if (frame.sfd_time > since && frame.is_ptp() && frame.ptp_msg() == PTP_PDELAY_REQ)
          seen[port] = 1'b1;
      end
      if (seen[port]) found++;
    end
  end
endtask

// Peer delay frames of this node on one port that started between `from` and `up_to` carry
// sourcePortIdentity `identity`. Returns how many there were.
function automatic int ptp_check_pd_source(int node, int port, realtime from, realtime up_to,
                                           bit [79:0] identity, string label);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
  int count = 0;
  foreach (phy.received[i]) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(phy.received[i]);
    if (frame.sfd_time < from || frame.sfd_time >= up_to) continue;
    if (!frame.is_ptp() || frame.src() != ring_node_addr(node)) continue;
    if (!(frame.ptp_msg() inside {PTP_PDELAY_REQ, PTP_PDELAY_RESP})) continue;
    count++;
    rsp_tb_env::check(rsp_model_pkg::model_ptp_source(frame) == identity, $sformatf(
                      "%s: n%0d p%0d frame %0d (%s) carries identity %020h, expected %020h",
                      label, node, port, i + 1, frame.describe(),
                      rsp_model_pkg::model_ptp_source(frame), identity));
  end
  return count;
endfunction

// PTP_CLOCK_ID
// The node starts with a zero clock identity, which stands for the EUI-64 of port 0's node
// address, and runs peer delay with a peer on every port. The former per-port registers must
// answer with PSLVERR, and a shadow write must change nothing until CLOCK_COMMIT. Identity A and
// then identity B are committed while every port has an exchange in flight, which must cost no
// exchange, and every peer delay frame of every port carries the identity of its time with its
// own portNumber. With B the node becomes grandmaster, and its Announces and Syncs carry B. The
// servo then takes no Sync whose clockIdentity is its own, even with ANY_GM.
task automatic test_ptp_clock_id();
  localparam int Shift = 2;
  localparam realtime Settle = 2us;  // frames already on their way out at a commit
  realtime cable[NUM_GMII];
  pd_counts_t start_counts[NUM_GMII];
  pd_counts_t end_counts[NUM_GMII];
  realtime window_from[3];
  realtime window_until[3];
  bit [63:0] window_id[3];
  rsp_model_pkg::model_gen_t gen;
  int from[NUM_GMII];
  int ids[NUM_GMII][2][4][$];
  string lines[NUM_GMII][$];
  bit [31:0] word;
  bit [31:0] samples[3];
  bit [63:0] fallback = rsp_model_pkg::model_clock_id(ring_node_addr(0));

  ring_start(1);
  pd_configure(0, PTP_ID_INTERVAL_US, Shift, 3);

  // FORMER PER-PORT ADDRESSES
  for (int port = 0; port <= NUM_GMII; port++) begin
    for (int offset = 0; offset < 16; offset += 4) begin
      bit error;
      bit [31:0] value;
      bit [15:0] addr = port_reg(port, REG_FORMER_CLOCK_ID + 16'(offset));
      rsp_tb_env::apb(0).write(addr, 32'h1234_5678, error);
      rsp_tb_env::check(error, $sformatf("write of former clock identity 0x%04x without PSLVERR",
                                         addr));
      rsp_tb_env::apb(0).read(addr, value, error);
      rsp_tb_env::check(error && value == 0, $sformatf(
                        "read of former clock identity 0x%04x: err %0d data 0x%08x", addr, error,
                        value));
    end
  end

  // SHADOW PAIR WITHOUT A COMMIT
  bmc_write(0, REG_CLOCK_ID_HI, PTP_ID_A[63:32]);
  bmc_write(0, REG_CLOCK_ID_LO, PTP_ID_A[31:0]);
  bmc_read(0, REG_CLOCK_ID_HI, word);
  rsp_tb_env::check(word == PTP_ID_A[63:32], $sformatf("CLOCK_ID_HI reads 0x%08h", word));
  ptp_check_active_id(0, 64'h0);

  for (int port = 0; port < NUM_GMII; port++) begin
    rsp_model_pkg::rsp_ptp_peer peer = new(0, port, PD_PEER_BASE + 48'(port));
    cable[port] = real'(20 + 10 * port) * 1ns;
    peer.cable = cable[port];
    peer.two_step = port % 2 == 1;
    peer.with_tag = port < NUM_RING;
    peer.path = {3'd0, 1'(port % 2 == 0)};
    peer.request_every = (7 + port) * 1us;
    peer.start();
    pd_peers[port] = peer;
    pd_read_counts(0, port, start_counts[port]);
  end
  rsp_tb_env::apb(0).write_ok(REG_PD_CTRL, 32'h3F);
  #(4 * PTP_ID_INTERVAL_US * 1us);

  // A AND THEN B, WITH AN EXCHANGE IN FLIGHT ON EVERY PORT
  window_from[0] = 0;
  window_id = '{fallback, PTP_ID_A, PTP_ID_B};
  for (int change = 1; change < 3; change++) begin
    ptp_wait_requests($realtime);
    window_until[change-1] = $realtime;
    ptp_commit_clock_id(0, window_id[change]);
    window_from[change] = $realtime + Settle;
    rsp_tb_env::note($sformatf("identity %0d committed with a request out on every port", change));
    ptp_check_active_id(0, window_id[change]);
    #(4 * PTP_ID_INTERVAL_US * 1us);
  end
  for (int port = 0; port < NUM_GMII; port++) pd_peers[port].request_every = 0;
  pd_wind_down(0);
  #(3 * PTP_ID_INTERVAL_US * 1us);
  window_until[2] = 1s;
  for (int port = 0; port < NUM_GMII; port++) begin
    bit valid;
    pd_valid(0, port, valid);
    rsp_tb_env::check(valid, $sformatf("n0 p%0d: link delay not valid", port));
  end
  rsp_tb_env::apb(0).write_ok(REG_PD_CTRL, 32'h0);

  for (int port = 0; port < NUM_GMII; port++) begin
    for (int k = 0; k < 3; k++) begin
      int count = ptp_check_pd_source(0, port, window_from[k], window_until[k],
                                      {window_id[k], 16'(port + 1)}, $sformatf("identity %0d", k));
      rsp_tb_env::check(count >= 3, $sformatf(
                        "n0 p%0d: %0d peer delay frames under identity %0d, too few", port, count,
                        k));
    end
    pd_read_counts(0, port, end_counts[port]);
    rsp_tb_env::check(end_counts[port].missed == start_counts[port].missed, $sformatf(
                      "n0 p%0d: PD_RESP_MISSED moved by %0d, every exchange was answered", port,
                      end_counts[port].missed - start_counts[port].missed));
    rsp_tb_env::check(pd_peers[port].answered == pd_peers[port].requests_seen, $sformatf(
                      "n0 p%0d: the peer answered %0d of %0d requests", port,
                      pd_peers[port].answered, pd_peers[port].requests_seen));
  end

  // THE NODE AS GRANDMASTER WITH IDENTITY B
  gen = bmc_gen_settings(0, 8'd90);
  gen.clock_id = PTP_ID_B;
  gen.dataset.gm_identity = PTP_ID_B;
  bmc_configure(0, 6'h3F, gen);
  #((BMC_TIMEOUT_TICKS + 2 * BMC_HOLDOFF_TICKS + 2 * BMC_SWEEP_TICKS) * BMC_TICK);
  bmc_read(0, REG_BMC_STATE, word);
  rsp_tb_env::check(word == ((32'h1 << BMC_GRANDMASTER) | 32'o222222), $sformatf(
                    "BMC_STATE 0x%08h with no Announce heard, every port MASTER expected", word));
  begin
    bit [31:0] high;
    bit [31:0] low;
    bmc_read(0, REG_BMC_GM_HI, high);
    bmc_read(0, REG_BMC_GM_LO, low);
    rsp_tb_env::check({high, low} == PTP_ID_B, $sformatf(
                      "BMC_GM %016h as grandmaster, identity B expected", {high, low}));
  end
  for (int port = 0; port < NUM_GMII; port++) from[port] = rsp_tb_env::phy(0, port).received.size();
  #60us;
  for (int port = 0; port < NUM_GMII; port++) begin
    int own = port < NUM_RING ? port / 2 : port - 2;
    gm_check_gen_frames(0, port, from[port], gen, ids[port], lines[port]);
    bmc_write_expect(0, port, lines[port]);
    rsp_tb_env::check(ids[port][0][own].size() >= 4 && ids[port][1][own].size() >= 2, $sformatf(
                      "n0 p%0d: %0d Syncs and %0d Announces of identity B in 60 us", port,
                      ids[port][0][own].size(), ids[port][1][own].size()));
  end

  // THE SERVO IGNORES ITS OWN IDENTITY
  bmc_write(0, REG_SERVO_WINDOW, 32'd0);
  bmc_write(0, REG_SERVO_CTRL, SERVO_ENABLE | SERVO_ANY_GM | (32'h03 << SERVO_PORTS_LSB));
  bmc_read(0, REG_SERVO_SAMPLES, samples[0]);
  for (int i = 0; i < 6; i++) begin
    bit mine = i < 3;
    rsp_model_pkg::rsp_model_frame sync = rsp_model_pkg::model_make_ptp(
        PTP_SYNC, RING_FOREIGN_BASE + 48'h90, mine ? {PTP_ID_B, 16'd1} :
        rsp_model_pkg::model_port_identity(RING_FOREIGN_BASE + 48'h90, 16'd1),
        16'(i), 64'd0, 1'b0, {48'd0, 32'(longint'($realtime / 1ns))});
    sync.insert_hsr_tag(4'h0, 16'h2000 + 16'(i));
    ring_phy_send(0, 0, sync, 12);
    #3us;
    if (i == 2) bmc_read(0, REG_SERVO_SAMPLES, samples[1]);
  end
  bmc_read(0, REG_SERVO_SAMPLES, samples[2]);
  rsp_tb_env::check(samples[1] == samples[0] && samples[2] - samples[1] == 3, $sformatf(
                    "SERVO_SAMPLES moved by %0d for three Syncs of its own identity and by %0d for three of another, 0 and 3 expected",
                    samples[1] - samples[0], samples[2] - samples[1]));
  check_pcaps();
endtask

// PDELAY_TWO_RESPONDERS
// A second responder on the links of ports 0 and 1 answers some requests after the peer, a
// microsecond off, and on port 1 some two-step answers get a Follow_Up that names the second
// responder. Each such exchange gives no sample and counts PD_RESP_MISSED, and a doubled answer
// counts PD_MULTI_RESP once. Port 2 has a peer alone. Every sample and filtered value read
// between the ticks stays within the bound of its cable.
task automatic test_pdelay_two_responders();
  localparam int Shift = 2;
  localparam int Intervals = 16;
  int second_every[3] = '{3, 4, 0};
  int stray_every[3] = '{0, 5, 0};
  realtime cable[3];
  pd_counts_t start_counts[3];
  pd_counts_t end_counts[3];
  longint multi[2][3];
  real worst[3] = '{0.0, 0.0, 0.0};

  ring_start(1);
  pd_configure(0, PTP_ID_INTERVAL_US, Shift, 100);
  for (int port = 0; port < 3; port++) begin
    rsp_model_pkg::rsp_ptp_peer peer = new(0, port, PD_PEER_BASE + 48'(port));
    cable[port] = real'($urandom_range(200_000, 5_000)) * 1ps;
    peer.cable = cable[port];
    peer.two_step = port == 1;
    peer.with_tag = 1'b1;
    peer.path = {3'd0, 1'(port % 2 == 0)};
    peer.second_every = second_every[port];
    peer.stray_follow_up_every = stray_every[port];
    peer.start();
    pd_peers[port] = peer;
    pd_read_counts(0, port, start_counts[port]);
    pd_read(0, port, REG_PD_MULTI_RESP, multi[0][port]);
  end
  rsp_tb_env::apb(0).write_ok(REG_PD_CTRL, 32'h07);

  // Between ticks, so that no read meets a sample on its way into the filter
  #(PTP_ID_INTERVAL_US * 1us / 2);
  for (int interval = 0; interval < Intervals; interval++) begin
    #(PTP_ID_INTERVAL_US * 1us);
    if (interval < 2) continue;
    for (int port = 0; port < 3; port++) begin
      longint sample;
      longint delay;
      real bound = port == 1 ? PD_BOUND_TWO_STEP / 1ns : PD_BOUND / 1ns;
      real sample_error;
      real delay_error;
      pd_read(0, port, REG_PD_SAMPLE, sample);
      pd_read(0, port, REG_PD_DELAY, delay);
      sample_error = real'(longint'(int'(sample))) / 65536.0 - cable[port] / 1ns;
      delay_error = real'(longint'(int'(delay))) / 65536.0 - cable[port] / 1ns;
      if (sample_error < 0) sample_error = -sample_error;
      if (delay_error < 0) delay_error = -delay_error;
      if (sample_error > worst[port]) worst[port] = sample_error;
      rsp_tb_env::check(sample_error <= bound && delay_error <= bound + real'(1 << Shift) / 65536.0,
                        $sformatf("n0 p%0d interval %0d: sample %0.3f ns and link delay %0.3f ns off the cable",
                                  port, interval, sample_error, delay_error));
    end
  end
  for (int port = 0; port < 3; port++) pd_peers[port].request_every = 0;
  pd_wind_down(0);
  #(3 * PTP_ID_INTERVAL_US * 1us);

  for (int port = 0; port < 3; port++) begin
    rsp_model_pkg::rsp_ptp_peer peer = pd_peers[port];
    bit valid;
    pd_read_counts(0, port, end_counts[port]);
    pd_read(0, port, REG_PD_MULTI_RESP, multi[1][port]);
    pd_valid(0, port, valid);
    $display("MEASURE pdelay_two_responders p%0d: %0d requests, %0d answered twice, %0d stray Follow_Ups, PD_MULTI_RESP %0d, PD_RESP_MISSED %0d, worst sample %0.3f ns",
             port, peer.requests_seen, peer.doubled, peer.stray_follow_ups,
             multi[1][port] - multi[0][port], end_counts[port].missed - start_counts[port].missed,
             worst[port]);
    rsp_tb_env::check(valid, $sformatf("n0 p%0d: link delay not valid", port));
    rsp_tb_env::check(multi[1][port] - multi[0][port] == peer.doubled, $sformatf(
                      "n0 p%0d: PD_MULTI_RESP moved by %0d, %0d exchanges had a second answer",
                      port, multi[1][port] - multi[0][port], peer.doubled));
    rsp_tb_env::check(end_counts[port].missed - start_counts[port].missed == peer.spoiled_seq.size(),
                      $sformatf("n0 p%0d: PD_RESP_MISSED moved by %0d, %0d exchanges were spoiled",
                                port, end_counts[port].missed - start_counts[port].missed,
                                peer.spoiled_seq.size()));
    if (port < 2)
      rsp_tb_env::check(peer.spoiled_seq.size() >= 3, $sformatf(
                        "n0 p%0d: only %0d exchanges spoiled", port, peer.spoiled_seq.size()));
  end
endtask

// SERVO_BAD_ORIGIN
// The first Sync of a grandmaster has originTimestamp nanoseconds of 10^9 or more on both ring
// ports, and the next one is two-step with such a preciseOriginTimestamp. Each is refused and
// counts SERVO_BAD_ORIGIN, and the time stays unset. The next good Sync steps it once.
task automatic test_servo_bad_origin();
  localparam int Syncs = 10;
  rsp_model_pkg::rsp_model_gm gm = new(CLOCK_GM_MAC, CLOCK_EPOCH_NS, 8'd100);
  rsp_model_pkg::rsp_model_ring ring = new(0, 64'(rsp_tb_env::seed));
  clock_path_t no_hops;
  longint value;
  longint ptp_ns;
  longint last_ptp_ns = -1;
  int moved_back = 0;
  real offset;
  real worst = 0.0;
  realtime start;
  bit [31:0] status;

  clock_start(CLOCK_CORE_PPM);
  clock_servo(SERVO_ENABLE | SERVO_STEP | (32'h03 << SERVO_PORTS_LSB), gm.clock_id);
  start = (real'(longint'($realtime / 1us)) + 2.0) * 1us;
  for (int n = 0; n < Syncs; n++) begin
    realtime sent_at = start + n * CLOCK_INTERVAL;
    rsp_model_pkg::rsp_model_frame sync;
    bit [15:0] hsr_seq;
    clock_wait_until(sent_at);
    sync = gm.sync(sent_at);
    hsr_seq = gm.hsr_seq++;
    if (n == 0) begin
      // Nanoseconds of 1,000,000,007 in the originTimestamp
      sync.put16(sync.ptp_offset() + 40, 16'h3B9A);
      sync.put16(sync.ptp_offset() + 42, 16'hCA07);
    end
    if (n == 1) begin
      rsp_model_pkg::rsp_model_frame follow_up = rsp_model_pkg::model_make_follow_up(
          gm.mac, sync.ptp_seq_id(), 64'd0, {48'd1000, 32'hFFFF_FF00});
      rsp_model_pkg::model_ptp_set_two_step(sync, 1'b1);
      follow_up.insert_hsr_tag(4'h0, hsr_seq + 16'h100);
      fork
        clock_deliver(ring, sync, sent_at, 0, no_hops, hsr_seq);
      join_none
      #6us;
      ring_phy_send(0, 0, follow_up, 12);
    end else begin
      fork
        clock_deliver(ring, sync, sent_at, 0, no_hops, hsr_seq);
        clock_deliver(ring, sync, sent_at, 1, no_hops, hsr_seq);
      join_none
    end
    clock_wait_until(sent_at + CLOCK_SNAP_AT);
    if (n < 2) begin
      clock_read(REG_SERVO_BAD_ORIGIN, value);
      rsp_tb_env::check(value == (n == 0 ? 2 : 3), $sformatf(
                        "SERVO_BAD_ORIGIN %0d after Sync %0d, %0d expected", value, n,
                        n == 0 ? 2 : 3));
      clock_read(REG_SERVO_SAMPLES, value);
      rsp_tb_env::check(value == 0, $sformatf("SERVO_SAMPLES %0d after refused Syncs", value));
      clock_read(REG_SERVO_STEPS, value);
      rsp_tb_env::check(value == 0, $sformatf("SERVO_STEPS %0d after refused Syncs", value));
      rsp_tb_env::apb(0).read_ok(REG_TIME_STATUS, status);
      rsp_tb_env::check(!status[1], "the PTP time counts as acquired after refused Syncs only");
      continue;
    end
    clock_offset(gm, offset, ptp_ns);
    if (ptp_ns <= last_ptp_ns) moved_back++;
    last_ptp_ns = ptp_ns;
    if (offset > worst || -offset > worst) worst = offset < 0 ? -offset : offset;
  end
  clock_read(REG_SERVO_STEPS, value);
  $display("MEASURE servo_bad_origin %0d steps, worst offset %0.2f ns after the first good Sync",
           value, worst);
  rsp_tb_env::check(value == 1, $sformatf("%0d steps of the PTP time, one expected", value));
  clock_read(REG_SERVO_BAD_ORIGIN, value);
  rsp_tb_env::check(value == 3, $sformatf("SERVO_BAD_ORIGIN %0d at the end, 3 expected", value));
  rsp_tb_env::check(moved_back == 0, $sformatf("the PTP time moved back at %0d snapshots",
                                               moved_back));
  rsp_tb_env::check(worst < CLOCK_LIMIT_NS, $sformatf("offset reached %0.1f ns", worst));
endtask

// SERVO_TIME_SET
// The servo follows a grandmaster on both ring ports. One Sync comes 10 us off, which starts a
// long slew, and the next one reaches port 0 alone and waits for its partner. Software then sets
// the PTP time, and no Sync follows. From the set on, the PTP time must run exactly with the
// residence counter from the value written: nothing the servo had in flight may move it.
task automatic test_servo_time_set();
  localparam longint SetSec = 64'h0_0123_4567;
  localparam longint SetNs = 400_000_000;
  rsp_model_pkg::rsp_model_gm gm = new(CLOCK_GM_MAC, CLOCK_EPOCH_NS, 8'd100);
  rsp_model_pkg::rsp_model_ring ring = new(0, 64'(rsp_tb_env::seed));
  rsp_apb_master apb = rsp_tb_env::apb(0);
  clock_path_t no_hops;
  longint res_ns[6];
  longint ptp_ns[6];
  longint set_total = SetSec * 64'd1_000_000_000 + SetNs;
  longint value;
  realtime start;
  realtime set_at;
  realtime snap_at[6];
  realtime lone_at;
  bit [31:0] status;

  clock_start(CLOCK_CORE_PPM);
  clock_servo(SERVO_ENABLE | SERVO_STEP | (32'h03 << SERVO_PORTS_LSB), gm.clock_id);
  start = (real'(longint'($realtime / 1us)) + 2.0) * 1us;
  for (int n = 0; n < 8; n++) begin
    realtime sent_at = start + n * CLOCK_INTERVAL;
    rsp_model_pkg::rsp_model_frame sync;
    bit [15:0] hsr_seq;
    clock_wait_until(sent_at);
    sync = gm.sync(sent_at);
    hsr_seq = gm.hsr_seq++;
    if (n == 6)
      rsp_model_pkg::model_set_origin(sync, gm.epoch_ns + longint'(sent_at / 1ns) - 64'd10_000);
    fork
      clock_deliver(ring, sync, sent_at, 0, no_hops, hsr_seq);
    join_none
    if (n < 7)
      fork
        clock_deliver(ring, sync, sent_at, 1, no_hops, hsr_seq);
      join_none
    else lone_at = sent_at;
  end

  // The lone copy is in the pairing window and the slew of the 10 us error is running
  clock_wait_until(lone_at + 2us);
  apb.read_ok(REG_TIME_STATUS, status);
  rsp_tb_env::check(status[0], "no slew running when the time is set");
  apb.write_ok(REG_SET_SEC_HI, 32'(SetSec >> 32));
  apb.write_ok(REG_SET_SEC_LO, 32'(SetSec));
  apb.write_ok(REG_SET_NS, 32'(SetNs));
  apb.write_ok(REG_TIME_SET, 32'h1);
  set_at = apb.last_done;
  snapshot_both(0, res_ns[0], ptp_ns[0]);
  for (int k = 1; k < 6; k++) begin
    #(k * 8us);
    snapshot_both(0, res_ns[k], ptp_ns[k]);
    snap_at[k] = $realtime;
  end
  apb.read_ok(REG_TIME_STATUS, status);
  rsp_tb_env::check(status[1:0] == 2'b10, $sformatf(
                    "TIME_STATUS 0x%0h after the set, ACQUIRED alone expected", status));
  rsp_tb_env::check(ptp_ns[0] >= set_total && ptp_ns[0] - set_total <= 200, $sformatf(
                    "PTP time %0d ns right after the set of %0d ns", ptp_ns[0], set_total));
  for (int k = 1; k < 6; k++) begin
    longint drift = (ptp_ns[k] - res_ns[k]) - (ptp_ns[0] - res_ns[0]);
    rsp_tb_env::check(drift <= 1 && drift >= -1, $sformatf(
                      "PTP time moved %0d ns against the residence counter %0.1f us after the set",
                      drift, (snap_at[k] - set_at) / 1us));
  end
  clock_read(REG_SERVO_STEPS, value);
  rsp_tb_env::check(value == 1, $sformatf("%0d steps of the PTP time, one expected", value));
  $display("MEASURE servo_time_set PTP time %0d ns after the set value right after it, %0d ns of drift against the residence counter over %0.1f us",
           ptp_ns[0] - set_total, (ptp_ns[5] - res_ns[5]) - (ptp_ns[0] - res_ns[0]),
           ($realtime - set_at) / 1us);
  servo_set_sweep(gm, ring);
endtask

// A Sync on the old time scale gives a slew of several seconds. The set lands 0 to 79 core
// cycles after the end of the Sync on the wire, so that over the sweep it meets the sample at
// every stage of the servo. Nothing of that sample may reach the time base after the set.
task automatic servo_set_sweep(rsp_model_pkg::rsp_model_gm gm, rsp_model_pkg::rsp_model_ring ring);
  localparam longint SetSec = 64'h0_0000_0100;
  rsp_apb_master apb = rsp_tb_env::apb(0);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, 0);
  rsp_node sw = rsp_tb_env::node(0);
  clock_path_t no_hops;
  int moved = 0;
  longint worst = 0;
  apb.write_ok(REG_SERVO_WINDOW, 32'd0);
  apb.write_ok(REG_SET_SEC_HI, 32'(SetSec >> 32));
  apb.write_ok(REG_SET_SEC_LO, 32'(SetSec));
  for (int delay = 0; delay < 80; delay++) begin
    longint res_ns[2];
    longint ptp_ns[2];
    longint drift;
    realtime sent_at = $realtime;
    rsp_model_pkg::rsp_model_frame sync = gm.sync(sent_at);
    int seen = phy.settled_delivered();
    bit [31:0] status;
    apb.write_ok(REG_SET_NS, 32'(delay * 1000));
    fork
      clock_deliver(ring, sync, sent_at, 0, no_hops, gm.hsr_seq++);
    join_none
    while (phy.settled_delivered() == seen) @(posedge sw.vif.clk);
    repeat (delay) @(posedge sw.vif.clk);
    apb.write_ok(REG_TIME_SET, 32'h1);
    snapshot_both(0, res_ns[0], ptp_ns[0]);
    #20us;
    snapshot_both(0, res_ns[1], ptp_ns[1]);
    apb.read_ok(REG_TIME_STATUS, status);
    drift = (ptp_ns[1] - res_ns[1]) - (ptp_ns[0] - res_ns[0]);
    if (drift > 1 || drift < -1 || status[0]) moved++;
    if (drift > worst || -drift > worst) worst = drift < 0 ? -drift : drift;
    rsp_tb_env::check(drift <= 1 && drift >= -1 && !status[0], $sformatf(
                      "set %0d cycles after a Sync ended: the PTP time moved %0d ns against the residence counter in 20 us, TIME_STATUS 0x%0h",
                      delay, drift, status));
  end
  $display("MEASURE servo_time_set sweep of 80 set cycles after a Sync, %0d moved the time, worst %0d ns",
           moved, worst);
endtask
