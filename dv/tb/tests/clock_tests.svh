// ORDINARY CLOCK BEHIND A RING OF TRANSPARENT CLOCKS

localparam bit [47:0] CLOCK_GM_MAC = 48'h0015_4E00_0A01;
localparam bit [47:0] CLOCK_BACKUP_MAC = 48'h0015_4E00_0A02;
localparam bit [47:0] CLOCK_NODE_MAC = 48'h0015_4E00_0B00;
localparam longint CLOCK_EPOCH_NS = 64'd1_000_300_000_000;
localparam realtime CLOCK_INTERVAL = 25us;
localparam realtime CLOCK_SNAP_AT = 24us;  // after the Sync of the interval is used
localparam int CLOCK_HOPS = 8;
localparam real CLOCK_LINK_NS = 100.0;
localparam real CLOCK_CORE_PPM = 20.0;
localparam real CLOCK_LIMIT_NS = 1000.0;

// Loop settings for a Sync interval of 25 us (10,000 cycles). KP halves the phase error at each
// Sync, and KI x 2^SHIFT = 2^40 / (16 x 25,000) takes a sixteenth of the rate error seen, which
// together place both poles of the loop at 0.75.
localparam int CLOCK_KP = 128;
localparam int CLOCK_KI = 42_950;
localparam int CLOCK_KI_SHIFT = 6;
localparam int CLOCK_WINDOW = 3_200;  // 8 us, above the largest skew of the two copies
localparam int CLOCK_SLEW_RATE = 16'h1000;

// Hops of the ring from switch port 1 round to port 0 are numbered 0 to 7. A grandmaster that
// sits between hop g - 1 and hop g reaches port 0 through hops g to 7 and port 1 through hops
// g - 1 down to 0.
typedef int clock_path_t[$];

function automatic clock_path_t clock_path(int position, int port);
  clock_path_t hops;
  if (port == 0) for (int h = position; h < CLOCK_HOPS; h++) hops.push_back(h);
  else for (int h = position - 1; h >= 0; h--) hops.push_back(h);
  return hops;
endfunction

// Predicted SFD edges of the Syncs put on each port, checked against what the PHY model saw
realtime clock_arrivals[2][$];
int clock_forwarded_expected[2];

task automatic clock_wait_until(realtime at);
  if (at > $realtime) #(at - $realtime);
endtask

// One node with both pairs as HSR nodes, its core clock off by `ppm`, and link delays on the
// ring ports. The PHY models of ports 0 and 1 run at the nominal rate, so their edges can be
// predicted.
task automatic clock_start(real ppm);
  rsp_node sw = rsp_tb_env::node(0);
  sw.clk_ppm = ppm;
  clock_arrivals[0].delete();
  clock_arrivals[1].delete();
  clock_forwarded_expected = '{0, 0};
  ring_start(1);
  for (int port = 0; port < 2; port++)
    ring_set_link_delay(0, port, longint'(CLOCK_LINK_NS * 65536.0));
endtask

task automatic clock_servo(bit [31:0] ctrl, bit [63:0] gm_id, int window = CLOCK_WINDOW);
  rsp_apb_master apb = rsp_tb_env::apb(0);
  apb.write_ok(REG_SLEW_RATE, CLOCK_SLEW_RATE);
  apb.write_ok(REG_SERVO_GM_HI, gm_id[63:32]);
  apb.write_ok(REG_SERVO_GM_LO, gm_id[31:0]);
  apb.write_ok(REG_SERVO_WINDOW, 32'(window));
  apb.write_ok(REG_SERVO_KP, 32'(CLOCK_KP));
  apb.write_ok(REG_SERVO_KI, 32'(CLOCK_KI) | (32'(CLOCK_KI_SHIFT) << SERVO_KI_SHIFT_LSB));
  apb.write_ok(REG_SERVO_CTRL, ctrl);
endtask

// Puts a grandmaster message on switch port `port` as the hops of its path deliver it. The
// message leaves the last hop one link delay before its SFD reaches the switch, so a Sync gets
// the residence and link delays of every hop plus their errors in its correctionField.
task automatic clock_deliver(rsp_model_pkg::rsp_model_ring ring,
                             rsp_model_pkg::rsp_model_frame message, realtime sent_at, int port,
                             clock_path_t hops, bit [15:0] hsr_seq);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
  rsp_model_pkg::rsp_model_frame frame = message.copy();
  real transit = ring.transit_ns(hops.size());
  realtime arrival;

  clock_wait_until(sent_at + transit * 1ns - 80ns);
  while (phy.settled_queued() != 0 || phy.settled_sending()) #8ns;

  // The driver starts on the first receive edge from this time step on, and the switch samples
  // the SFD eight edges later, so 72 ns after the last edge before this time step.
  arrival = phy.settled_rx_edge() + 72ns;
  if (frame.ptp_msg() == 4'h0) begin
    real correction = (arrival - sent_at) / 1ns - CLOCK_LINK_NS + ring.path_error_ns(hops);
    frame.set_ptp_correction(longint'(correction * 65536.0));
    clock_arrivals[port].push_back(arrival);
    clock_forwarded_expected[port^1]++;
  end
  frame.insert_hsr_tag({3'd0, 1'(port)}, hsr_seq);
  ring_phy_send(0, port, frame, 12);
endtask

// One message of a grandmaster to both ports, or to port 1 alone when the ring is broken.
task automatic clock_send(rsp_model_pkg::rsp_model_ring ring, rsp_model_pkg::rsp_model_gm gm,
                          rsp_model_pkg::rsp_model_frame message, realtime sent_at, int position,
                          bit broken);
  bit [15:0] hsr_seq = gm.hsr_seq++;
  for (int port = broken ? 1 : 0; port < 2; port++) begin
    automatic int p = port;
    fork
      clock_deliver(ring, message, sent_at, p, clock_path(position, p), hsr_seq);
    join_none
  end
endtask

// Offset of the PTP time against a grandmaster's true time, by a snapshot over APB
task automatic clock_offset(rsp_model_pkg::rsp_model_gm gm, output real offset_ns,
                            output longint ptp_ns);
  rsp_apb_master apb = rsp_tb_env::apb(0);
  bit [31:0] value[3];
  realtime at;
  apb.write_ok(REG_TIME_SNAP, 32'h1);
  at = apb.last_done - 2.5ns / (1.0 + rsp_tb_env::node(0).clk_ppm * 1.0e-6);
  apb.read_ok(REG_SNAP_SEC_HI, value[0]);
  apb.read_ok(REG_SNAP_SEC_LO, value[1]);
  apb.read_ok(REG_SNAP_NS, value[2]);
  ptp_ns = longint'({value[0][15:0], value[1]}) * 64'd1_000_000_000 + longint'(value[2]);
  offset_ns = real'(ptp_ns - gm.epoch_ns) - at / 1ns;
endtask

task automatic clock_read(bit [15:0] addr, output longint value);
  bit [31:0] word;
  rsp_tb_env::apb(0).read_ok(addr, word);
  value = longint'(word);
endtask

// Every Sync reached the switch on the edge its correction was computed for, and the switch
// forwarded each one to the other ring port.
function automatic void clock_check_arrivals();
  for (int port = 0; port < 2; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    rsp_gmii_phy out = rsp_tb_env::phy(0, port ^ 1);
    int seen = 0;
    int late = 0;
    int forwarded = 0;
    foreach (phy.delivered[i]) begin
      rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
          phy.delivered[i]
      );
      if (!frame.is_ptp() || frame.ptp_msg() != 4'h0) continue;
      if (seen < clock_arrivals[port].size()) begin
        realtime off = frame.sfd_time - clock_arrivals[port][seen];
        if (off > 1ps || off < -1ps) late++;
      end
      seen++;
    end
    rsp_tb_env::check(
        seen == clock_arrivals[port].size(), $sformatf(
        "port %0d: %0d Syncs delivered, %0d sent", port, seen, clock_arrivals[port].size()));
    rsp_tb_env::check(
        late == 0, $sformatf(
        "port %0d: %0d Syncs reached the switch off the edge their correction assumed", port, late
        ));
    foreach (out.received[i]) begin
      rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
          out.received[i]
      );
      if (frame.fcs_ok && frame.is_ptp() && frame.ptp_msg() == 4'h0) forwarded++;
    end
    rsp_tb_env::check(forwarded == clock_forwarded_expected[port^1], $sformatf(
                      "port %0d forwarded %0d Syncs, %0d expected",
                      port ^ 1,
                      forwarded,
                      clock_forwarded_expected[port^1]
                      ));
  end
endfunction

function automatic void clock_stats(real values[$], output real mean, output real spread,
                                    output real worst);
  real sum = 0.0;
  real squares = 0.0;
  worst = 0.0;
  foreach (values[i]) begin
    sum += values[i];
    if (values[i] > worst || -values[i] > worst) worst = values[i] < 0 ? -values[i] : values[i];
  end
  mean = values.size() > 0 ? sum / values.size() : 0.0;
  foreach (values[i]) squares += (values[i] - mean) ** 2;
  spread = values.size() > 1 ? $sqrt(squares / values.size()) : 0.0;
endfunction

// OC_ACCURACY
// A grandmaster between hops 3 and 4 sends a one-step Sync every 25 us both ways round the ring,
// four hops to each ring port of the switch. After `settle` Syncs the offset is measured at each
// of `samples` Syncs with both directions, then the path to port 0 is broken and the same is
// done with the Syncs of port 1 alone.
task automatic oc_run(int settle, int samples, bit enforce_ratio);
  rsp_model_pkg::rsp_model_gm gm = new(CLOCK_GM_MAC, CLOCK_EPOCH_NS, 8'd100);
  rsp_model_pkg::rsp_model_ring ring = new(CLOCK_HOPS, 64'(rsp_tb_env::seed));
  real offsets[2][$];
  longint pairs[4];
  longint used[4];
  longint steps;
  longint large_offsets;
  longint ptp_ns;
  longint last_ptp_ns = -1;
  int total = 2 * (settle + samples);
  realtime start;
  real mean[2];
  real spread[2];
  real worst[2];
  real offset;

  clock_start(CLOCK_CORE_PPM);
  clock_servo(SERVO_ENABLE | SERVO_STEP | (32'h03 << SERVO_PORTS_LSB), gm.clock_id);
  start = (real'(longint'($realtime / 1us)) + 2.0) * 1us;

  for (int n = 0; n < total; n++) begin
    realtime sent_at = start + n * CLOCK_INTERVAL;
    int phase = n < settle + samples ? 0 : 1;
    bit broken = phase == 1;
    int first = phase * (settle + samples) + settle;
    clock_wait_until(sent_at);
    clock_send(ring, gm, gm.sync(sent_at), sent_at, 4, broken);
    clock_wait_until(sent_at + CLOCK_SNAP_AT);
    clock_offset(gm, offset, ptp_ns);
    rsp_tb_env::check(
        ptp_ns > last_ptp_ns, $sformatf(
        "Sync %0d: PTP time %0d ns after %0d ns, it moved back", n, ptp_ns, last_ptp_ns));
    last_ptp_ns = ptp_ns;
    if (n >= first) offsets[phase].push_back(offset);
    if (n == first - 1) begin
      clock_read(REG_SERVO_PAIRS, pairs[2*phase]);
      clock_read(REG_SERVO_SAMPLES, used[2*phase]);
    end
    if (n == first + samples - 1) begin
      clock_read(REG_SERVO_PAIRS, pairs[2*phase+1]);
      clock_read(REG_SERVO_SAMPLES, used[2*phase+1]);
    end
  end
  clock_read(REG_SERVO_STEPS, steps);
  clock_read(REG_SERVO_LARGE, large_offsets);
  #20us;
  clock_check_arrivals();

  // Both copies of every Sync reach the servo and are combined; with one direction there is
  // nothing to combine and every Sync is used alone.
  rsp_tb_env::check(
      pairs[1] - pairs[0] == samples, $sformatf(
      "both directions: %0d offsets combined over %0d Syncs", pairs[1] - pairs[0], samples));
  rsp_tb_env::check(pairs[3] - pairs[2] == 0, $sformatf(
                    "one direction: %0d offsets combined", pairs[3] - pairs[2]));
  rsp_tb_env::check(used[3] - used[2] == samples, $sformatf(
                    "one direction: %0d samples used over %0d Syncs", used[3] - used[2], samples));
  rsp_tb_env::check(steps == 1, $sformatf("%0d steps of the PTP time, one expected", steps));

  for (int phase = 0; phase < 2; phase++) begin
    clock_stats(offsets[phase], mean[phase], spread[phase], worst[phase]);
    $display("MEASURE oc offset %s: std %0.2f ns, mean %0.2f ns, worst %0.2f ns over %0d Syncs",
             phase == 0 ? "both directions" : "one direction", spread[phase], mean[phase],
             worst[phase], offsets[phase].size());
    rsp_tb_env::check(worst[phase] < CLOCK_LIMIT_NS, $sformatf(
                      "offset reached %0.1f ns", worst[phase]));
  end
  $display(
      "MEASURE oc std ratio %0.3f (both / one direction), target at most 0.8, %0d large offsets",
      spread[0] / spread[1], large_offsets);
  if (enforce_ratio)
    rsp_tb_env::check(
        spread[0] <= 0.8 * spread[1], $sformatf(
        "std with both directions %0.2f ns is above 0.8 x %0.2f ns", spread[0], spread[1]));
endtask

// Both Syncs of an HSR ring reach the servo and are combined (DR6).
task automatic test_oc_sync_pairs();
  oc_run(30, 15, 1'b0);
endtask

task automatic test_oc_accuracy();
  oc_run(80, 1000, 1'b1);
endtask

// OC_FAILOVER
// Two grandmasters send Announce and Sync into the ring, the primary between hops 3 and 4 and
// the backup between hops 2 and 3, with its true time 150 ns ahead. The best-master unit picks
// the primary; the primary then stops, and the switch must follow the backup with its offset
// below 1 us and its time never moving back.
task automatic oc_failover_run(int held, int following);
  localparam int BackupLead = 150;
  rsp_model_pkg::rsp_model_gm primary = new(CLOCK_GM_MAC, CLOCK_EPOCH_NS, 8'd100);
  rsp_model_pkg::rsp_model_gm backup = new(CLOCK_BACKUP_MAC, CLOCK_EPOCH_NS + BackupLead, 8'd110);
  rsp_model_pkg::rsp_model_ring ring = new(CLOCK_HOPS, 64'(rsp_tb_env::seed) + 100);
  rsp_apb_master apb = rsp_tb_env::apb(0);
  realtime start;
  int acquired_at = -1;
  int failed_at = -1;
  int moved_back = 0;
  longint last_ptp_ns = -1;
  real settled[$];
  real failover[$];
  real offset;
  longint ptp_ns;
  longint value;
  longint gm_high;
  longint gm_low;
  longint gm_changes[2];
  bit [31:0] word;
  real mean;
  real spread;
  real worst[2];

  clock_start(CLOCK_CORE_PPM);

  // Ticks of 1 us. Announces every 50 us from each grandmaster, qualified by two within 200
  // ticks and timed out after three missed; the buckets let both grandmasters through.
  apb.write_ok(REG_CLOCK_ID_HI, rsp_model_pkg::model_clock_id(CLOCK_NODE_MAC) >> 32);
  apb.write_ok(REG_CLOCK_ID_LO, 32'(rsp_model_pkg::model_clock_id(CLOCK_NODE_MAC)));
  apb.write_ok(REG_CLOCK_COMMIT, 32'h1);
  apb.write_ok(REG_BMC_TICK, 32'd399);
  apb.write_ok(REG_BMC_QUAL, 32'd200);
  apb.write_ok(REG_BMC_TIMEOUT, 32'd150);
  apb.write_ok(REG_BMC_HOLDOFF, 32'd50);
  apb.write_ok(REG_BMC_SWEEP, 32'd9);
  apb.write_ok(REG_BMC_BUCKET, 32'd8 | (32'd10 << 16));
  apb.write_ok(REG_BMC_CTRL, BMC_ENABLE | (32'h03 << BMC_PORTS_LSB));
  clock_servo(SERVO_ENABLE | SERVO_STEP | SERVO_FROM_BMC, '0, 4_800);
  start = (real'(longint'($realtime / 1us)) + 2.0) * 1us;

  for (int n = 0; failed_at < 0 || n < failed_at + following; n++) begin
    realtime sent_at = start + n * CLOCK_INTERVAL;
    bit primary_up = failed_at < 0;
    clock_wait_until(sent_at);
    if (primary_up) clock_send(ring, primary, primary.sync(sent_at), sent_at, 4, 1'b0);
    clock_send(ring, backup, backup.sync(sent_at), sent_at, 3, 1'b0);
    if (n % 2 == 0) begin
      clock_wait_until(sent_at + CLOCK_INTERVAL / 2);
      if (primary_up)
        clock_send(ring, primary, primary.announce(sent_at + CLOCK_INTERVAL / 2),
                   sent_at + CLOCK_INTERVAL / 2, 4, 1'b0);
      clock_send(ring, backup, backup.announce(sent_at + CLOCK_INTERVAL / 2),
                 sent_at + CLOCK_INTERVAL / 2, 3, 1'b0);
    end
    clock_wait_until(sent_at + CLOCK_SNAP_AT);

    if (acquired_at < 0) begin
      apb.read_ok(REG_TIME_STATUS, word);
      if (word[1]) acquired_at = n;
      rsp_tb_env::check(n < 200, "the servo never acquired the grandmaster");
      if (n >= 200) break;
      continue;
    end
    clock_offset(primary, offset, ptp_ns);
    if (ptp_ns <= last_ptp_ns) moved_back++;
    last_ptp_ns = ptp_ns;
    if (failed_at >= 0) failover.push_back(offset);
    else if (n >= acquired_at + 40) settled.push_back(offset);
    if (failed_at < 0 && n == acquired_at + 40 + held) begin
      clock_read(REG_BMC_GM_HI, gm_high);
      clock_read(REG_BMC_GM_LO, gm_low);
      rsp_tb_env::check({gm_high[31:0], gm_low[31:0]} == primary.clock_id, $sformatf(
                        "grandmaster in use %016h before the failure, primary is %016h",
                        {
                          gm_high[31:0], gm_low[31:0]
                        },
                        primary.clock_id
                        ));
      clock_read(REG_BMC_GM_CHANGES, gm_changes[0]);
      failed_at = n + 1;
      rsp_tb_env::note("primary grandmaster stops");
    end
  end

  clock_read(REG_BMC_GM_HI, gm_high);
  clock_read(REG_BMC_GM_LO, gm_low);
  rsp_tb_env::check({gm_high[31:0], gm_low[31:0]} == backup.clock_id, $sformatf(
                    "grandmaster in use %016h after the failure, backup is %016h",
                    {
                      gm_high[31:0], gm_low[31:0]
                    },
                    backup.clock_id
                    ));
  clock_read(REG_BMC_GM_CHANGES, gm_changes[1]);
  rsp_tb_env::check(
      gm_changes[1] - gm_changes[0] == 1, $sformatf(
      "%0d changes of grandmaster in the failover, one expected", gm_changes[1] - gm_changes[0]));
  apb.read_ok(REG_BMC_STATE, word);
  rsp_tb_env::check(word[2:0] == STATE_SLAVE && word[5:3] == STATE_SLAVE, $sformatf(
                    "BMC_STATE 0x%08h after the failover, both ring ports SLAVE expected", word));
  clock_read(REG_SERVO_STEPS, value);
  rsp_tb_env::check(value == 1, $sformatf("%0d steps of the PTP time, one expected", value));
  rsp_tb_env::check(moved_back == 0, $sformatf(
                    "the PTP time moved back at %0d snapshots", moved_back));

  clock_stats(settled, mean, spread, worst[0]);
  $display(
      "MEASURE failover offset before the failure: worst %0.2f ns, std %0.2f ns over %0d Syncs",
      worst[0], spread, settled.size());
  clock_stats(failover, mean, spread, worst[1]);
  $display(
      "MEASURE failover offset from the failure on: worst %0.2f ns, last %0.2f ns over %0d Syncs, backup %0d ns ahead",
      worst[1], failover.size() > 0 ? failover[$] : 0.0, failover.size(), BackupLead);
  $display("MEASURE failover time moved back %0d times over %0d snapshots", moved_back,
           settled.size() + failover.size());
  rsp_tb_env::check(
      worst[0] < CLOCK_LIMIT_NS && worst[1] < CLOCK_LIMIT_NS, $sformatf(
      "offset reached %0.1f ns before and %0.1f ns after the failure", worst[0], worst[1]));
  rsp_tb_env::check(failover.size() >= following, "the failover was not measured");
endtask

task automatic test_oc_failover_quick();
  oc_failover_run(10, 24);
endtask

task automatic test_oc_failover();
  oc_failover_run(100, 100);
endtask

// OC_FIRST_PAIR
// Both copies of every Sync reach the two ring ports within one line clock of each other, the
// first one included, as they do at a node halfway round a ring from its grandmaster. The servo
// must step the PTP time once, at the first of them, and the time must never move back.
task automatic test_oc_first_pair();
  localparam int Syncs = 12;
  rsp_model_pkg::rsp_model_gm gm = new(CLOCK_GM_MAC, CLOCK_EPOCH_NS, 8'd100);
  rsp_model_pkg::rsp_model_ring ring = new(0, 64'(rsp_tb_env::seed));
  clock_path_t no_hops;
  longint steps;
  longint ptp_ns;
  longint last_ptp_ns = -1;
  int moved_back = 0;
  real offset;
  real worst = 0.0;
  realtime start;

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
    fork
      clock_deliver(ring, sync, sent_at, 0, no_hops, hsr_seq);
      clock_deliver(ring, sync, sent_at, 1, no_hops, hsr_seq);
    join_none
    clock_wait_until(sent_at + CLOCK_SNAP_AT);
    clock_offset(gm, offset, ptp_ns);
    if (ptp_ns <= last_ptp_ns) moved_back++;
    last_ptp_ns = ptp_ns;
    if (n > 0 && (offset > worst || -offset > worst)) worst = offset < 0 ? -offset : offset;
  end
  clock_read(REG_SERVO_STEPS, steps);
  #20us;
  clock_check_arrivals();
  $display("MEASURE oc_first_pair %0d steps, worst offset %0.2f ns after the first Sync", steps,
           worst);
  rsp_tb_env::check(steps == 1, $sformatf("%0d steps of the PTP time, one expected", steps));
  rsp_tb_env::check(moved_back == 0, $sformatf(
                    "the PTP time moved back at %0d snapshots", moved_back));
  rsp_tb_env::check(worst < CLOCK_LIMIT_NS, $sformatf("offset reached %0.1f ns", worst));
endtask
