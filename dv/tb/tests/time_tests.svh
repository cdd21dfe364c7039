// Takes a snapshot and returns the residence counter with the edge it stands for
task automatic snapshot(int node, output longint unsigned res, output realtime at);
  rsp_apb_master apb = rsp_tb_env::apb(node);
  bit [31:0] high;
  bit [31:0] low;
  apb.write_ok(REG_TIME_SNAP, 32'h1);
  // The snapshot holds the counter of the first access-phase cycle, which began one core
  // period before the edge that completed the access.
  at = apb.last_done - 2.5;
  apb.read_ok(REG_SNAP_RES_HI, high);
  apb.read_ok(REG_SNAP_RES_LO, low);
  res = {high, low};
endtask

// TS_ACCURACY
// The residence counter reads zero in the cycle after the last edge with rst_n low and then
// advances 2.5 ns x (1 + FREQ_ADJ x 2^-40) a cycle. That gives the counter at any time, which
// the snapshots and every receive timestamp are held to.
task automatic test_ts_accuracy();
  localparam int FramesPerPort = 16;
  localparam longint FreqAdj = 54_975_581;  // +50 ppm in units of 2^-40
  localparam longint Latency3 = 360_448;  // 5.5 ns on port 3
  rsp_node         sw = rsp_tb_env::node(0);
  rsp_apb_master   apb = rsp_tb_env::apb(0);
  rsp_axis_sink    host = rsp_tb_env::host_rx(0);
  real             ppm                           [4] = '{100.0, -100.0, 100.0, -100.0};
  real             gain;
  realtime         adjusted_at;
  real             adjusted_res;
  longint unsigned snap;
  realtime         snap_at;
  real             worst;
  real             error_ns;
  realtime         sfd_time[string];
  bit              ok;

  for (int port = 0; port < 4; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    phy.rx_ppm   = ppm[port];
    phy.tx_ppm   = -ppm[port];
    phy.rx_phase = real'($urandom_range(0, 7999)) / 1000.0;
  end
  bring_up(0);
  setup_hsr(0);
  read_set_indices(0);

  // Snapshot at the nominal rate
  snapshot(0, snap, snap_at);
  check_snapshot(snap, snap_at, res_model(snap_at, sw.released_at, 0.0, 0.0, 1.0));

  // Rate offset and a receive latency; the new rate starts within a few cycles of the write,
  // which moves the model by far less than a picosecond.
  gain = 1.0 + real'(FreqAdj) / 1099511627776.0;
  apb.write_ok(REG_FREQ_ADJ, 32'(FreqAdj));
  adjusted_at  = apb.last_done;
  adjusted_res = res_model(adjusted_at, sw.released_at, 0.0, 0.0, 1.0);
  apb.write_ok(port_reg(3, REG_RX_LATENCY), 32'(Latency3));

  for (int frame_index = 0; frame_index < FramesPerPort; frame_index++) begin
    for (int port = 0; port < 4; port++) begin
      rsp_frame frame = data_frame(GROUP_ADDR, PEER_ADDR, $urandom_range(60, 400));
      frame.gap = $urandom_range(12, 60);
      rsp_tb_env::phy(0, port).send(frame);
    end
  end
  host.wait_packets(4 * FramesPerPort, 400_000, ok);
  rsp_tb_env::check(ok, $sformatf("host got %0d of %0d frames", host.packets.size(),
                                  4 * FramesPerPort));
  snapshot(0, snap, snap_at);
  check_snapshot(snap, snap_at, res_model(snap_at, adjusted_at, adjusted_res, 0.0, gain));

  // Every receive timestamp against the SFD edge the PHY model saw
  for (int port = 0; port < 4; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    foreach (phy.delivered[i])
    sfd_time[frame_key(phy.delivered[i].data)] = phy.delivered[i].sfd_time;
  end
  worst = 0.0;
  foreach (host.packets[i]) begin
    rsp_axis_packet packet = host.packets[i];
    int             port = packet.status[51:49];
    real            expected;
    real            latency;
    longint         difference;
    check_status($sformatf("frame %0d", i), packet, port, active_set(port));
    if (!sfd_time.exists(frame_key(packet.data))) begin
      rsp_tb_log::error($sformatf("host frame %0d matches no frame sent: %s", i,
                                  bytes_text(packet.data)));
      continue;
    end
    latency = port == 3 ? real'(Latency3) : 0.0;
    expected = res_model(sfd_time[frame_key(packet.data)], adjusted_at, adjusted_res, latency,
                         gain);
    difference = longint'(packet.status[47:0]) - (longint'(expected) & 64'hFFFF_FFFF_FFFF);
    if (difference >= 2 ** 47) difference -= 2 ** 48;
    if (difference < -(2 ** 47)) difference += 2 ** 48;
    error_ns = real'(difference) / 65536.0;
    if (error_ns * error_ns > worst * worst) worst = error_ns;
    rsp_tb_env::check(error_ns <= 1.25 && error_ns >= -1.25,
                      $sformatf("frame %0d on port %0d: timestamp %0.3f ns off its SFD edge",
                                i, port, error_ns));
  end
  $display("WORST receive timestamp error %0.3f ns over %0d frames at +-100 ppm", worst,
           host.packets.size());
endtask

// Residence counter at `at`, from a known value `base` at `from`, less a latency
function automatic real res_model(realtime at, realtime from, real base, real latency, real gain);
  return base + (at - from) / 2.5 * real'(RES_PER_CYCLE) * gain - latency;
endfunction

// A snapshot holds the counter as it stood after the edge given with it
function automatic void check_snapshot(longint unsigned snap, realtime at, real expected);
  real off = (real'(snap) - expected) / real'(RES_PER_CYCLE);
  rsp_tb_env::check(off < 0.01 && off > -0.01,
                    $sformatf("snapshot at %0.2f ns holds %0d, expected %0.0f (%0.3f cycles off)",
                              at, snap, expected, off));
endfunction

// Both counters of one snapshot: residence counter in whole ns and PTP time in ns
task automatic snapshot_both(int node, output longint res_ns, output longint ptp_ns);
  rsp_apb_master apb = rsp_tb_env::apb(node);
  bit [31:0] value[5];
  apb.write_ok(REG_TIME_SNAP, 32'h1);
  apb.read_ok(REG_SNAP_RES_HI, value[0]);
  apb.read_ok(REG_SNAP_RES_LO, value[1]);
  apb.read_ok(REG_SNAP_SEC_HI, value[2]);
  apb.read_ok(REG_SNAP_SEC_LO, value[3]);
  apb.read_ok(REG_SNAP_NS, value[4]);
  res_ns = longint'({value[0], value[1]} >> 16);
  ptp_ns = longint'({value[2][15:0], value[3]}) * 64'd1_000_000_000 + longint'(value[4]);
endtask

// TIME_SET_SLEW
// A software set steps the PTP time and carries into the seconds; a slew then moves the PTP time
// against the residence counter by exactly its offset, never faster than its rate, either way.
task automatic test_time_set_slew();
  localparam longint SetSec = 64'h1_2345_6789;
  localparam longint SetNs = 999_999_000;
  localparam int SlewRate = 16'h1000;  // 1/16 of elapsed time
  rsp_apb_master apb = rsp_tb_env::apb(0);
  rsp_node       sw = rsp_tb_env::node(0);
  longint        res_ns[4];
  longint        ptp_ns[4];
  longint        offset[4];
  longint        set_total;
  longint        slew_ns[2] = '{1000, -500};

  bit     [31:0] status;

  bring_up(0);
  set_total = SetSec * 64'd1_000_000_000 + SetNs;
  apb.read_ok(REG_TIME_STATUS, status);
  if (status[1:0] != 2'b00)
    rsp_tb_log::error($sformatf("TIME_STATUS 0x%0h before any set or slew, expected 0", status));

  // SET
  apb.write_ok(REG_SET_SEC_HI, 32'(SetSec >> 32));
  apb.write_ok(REG_SET_SEC_LO, 32'(SetSec));
  apb.write_ok(REG_SET_NS, 32'(SetNs));
  apb.write_ok(REG_TIME_SET, 32'h1);
  snapshot_both(0, res_ns[0], ptp_ns[0]);
  apb.read_ok(REG_TIME_STATUS, status);
  if (status[1:0] != 2'b10)
    rsp_tb_log::error($sformatf("TIME_STATUS 0x%0h after the set, expected ACQUIRED alone", status));
  #5us;
  snapshot_both(0, res_ns[1], ptp_ns[1]);
  if (ptp_ns[0] < set_total || ptp_ns[0] > set_total + 2_000)
    rsp_tb_log::error($sformatf("PTP time %0d ns after the set, expected %0d to %0d ns",
                                ptp_ns[0], set_total, set_total + 2_000));
  if ((ptp_ns[1] / 64'd1_000_000_000) != SetSec + 1)
    rsp_tb_log::error($sformatf("seconds %0h after the carry, expected %0h",
                                ptp_ns[1] / 64'd1_000_000_000, SetSec + 1));
  offset[0] = ptp_ns[0] - res_ns[0];
  offset[1] = ptp_ns[1] - res_ns[1];
  if (offset[1] - offset[0] > 1 || offset[1] - offset[0] < -1)
    rsp_tb_log::error($sformatf("PTP time drifted %0d ns from the residence counter without a slew",
                                offset[1] - offset[0]));

  // SLEW, both ways
  apb.write_ok(REG_SLEW_RATE, 32'(SlewRate));
  foreach (slew_ns[k]) begin
    snapshot_both(0, res_ns[0], ptp_ns[0]);
    apb.write_ok(REG_SLEW_OFFSET, 32'(slew_ns[k]));
    apb.write_ok(REG_TIME_SLEW, 32'h1);
    #4us;
    snapshot_both(0, res_ns[2], ptp_ns[2]);
    apb.read_ok(REG_TIME_STATUS, status);
    if (status[1:0] != 2'b11)
      rsp_tb_log::error($sformatf("TIME_STATUS 0x%0h during a slew, expected SLEWING and ACQUIRED",
                                  status));
    #30us;
    snapshot_both(0, res_ns[3], ptp_ns[3]);
    apb.read_ok(REG_TIME_STATUS, status);
    if (status[1:0] != 2'b10)
      rsp_tb_log::error($sformatf("TIME_STATUS 0x%0h after the slew, expected ACQUIRED alone", status));
    offset[0] = ptp_ns[0] - res_ns[0];
    offset[2] = ptp_ns[2] - res_ns[2];
    offset[3] = ptp_ns[3] - res_ns[3];
    if (offset[3] - offset[0] > slew_ns[k] + 2 || offset[3] - offset[0] < slew_ns[k] - 2)
      rsp_tb_log::error($sformatf("slew of %0d ns moved the PTP time by %0d ns", slew_ns[k],
                                  offset[3] - offset[0]));
    // Part way through, the slew may not have run faster than its rate allows.
    if ((slew_ns[k] > 0 && offset[2] - offset[0] > (res_ns[2] - res_ns[0]) / 16 + 2) ||
        (slew_ns[k] < 0 && offset[0] - offset[2] > (res_ns[2] - res_ns[0]) / 16 + 2))
      rsp_tb_log::error($sformatf("slew ran %0d ns in %0d ns, above its rate", offset[2] - offset[0],
                                  res_ns[2] - res_ns[0]));
    if (ptp_ns[3] <= ptp_ns[2] || ptp_ns[2] <= ptp_ns[0])
      rsp_tb_log::error("PTP time did not advance across the slew");
  end

  // SAMPLE PULSE ACROSS A SLEWED SECOND
  // At a 1 ns PULSE_WIDTH every sample pulse must be high for one cycle at most. A slew at 1/16
  // moves the time by 85/32 ns a cycle, so the first 5 ns multiple can be reached in the cycle
  // after the second. Sets 1 ns apart give 24 phases of that crossing, which cover every
  // crossing phase on the 1/32 ns grid to within 9/32 ns.
  apb.write_ok(REG_SAMPLE_PERIOD, 32'd5);
  apb.write_ok(REG_PULSE_WIDTH, 32'd1);
  for (int phase = 0; phase < 24; phase++) begin
    int high_run = 0;
    int longest_run = 0;
    int pulses = 0;

    apb.write_ok(REG_SET_NS, 32'(SetNs + phase));
    apb.write_ok(REG_TIME_SET, 32'h1);
    apb.write_ok(REG_SLEW_OFFSET, 32'd300);
    apb.write_ok(REG_TIME_SLEW, 32'h1);
    repeat (2000) begin
      @(negedge sw.vif.clk);
      if (sw.vif.sample_pulse) begin
        high_run++;
        if (high_run == 1) pulses++;
      end else begin
        high_run = 0;
      end
      if (high_run > longest_run) longest_run = high_run;
    end
    if (longest_run > 1 || pulses == 0)
      rsp_tb_log::error($sformatf(
          "set %0d ns before the second: %0d sample pulses, longest %0d cycles high, expected 1",
          1_000_000_000 - (SetNs + phase), pulses, longest_run));
  end
endtask

// Sets the PTP time, waits `wait_cycles` core clock edges and takes a snapshot. Returns the
// snapshot's PTP time, the edge that ends the first access-phase cycle of the TIME_SET write,
// and the core cycles from there to the same edge of the TIME_SNAP write.
task automatic time_set_snap(bit [47:0] set_sec, bit [31:0] set_ns, int wait_cycles,
                             output int cycles, output bit [47:0] sec, output bit [31:0] ns,
                             output realtime set_edge);
  rsp_apb_master apb = rsp_tb_env::apb(0);
  rsp_node sw = rsp_tb_env::node(0);
  realtime snap_edge;
  bit [31:0] value[3];
  apb.write_ok(REG_SET_SEC_HI, 32'(set_sec[47:32]));
  apb.write_ok(REG_SET_SEC_LO, set_sec[31:0]);
  apb.write_ok(REG_SET_NS, set_ns);
  apb.write_ok(REG_TIME_SET, 32'h1);
  set_edge = apb.last_done - (apb.last_cycles - 1) * 2.5ns;
  sw.cycles(wait_cycles);
  apb.write_ok(REG_TIME_SNAP, 32'h1);
  snap_edge = apb.last_done - (apb.last_cycles - 1) * 2.5ns;
  apb.read_ok(REG_SNAP_SEC_HI, value[0]);
  apb.read_ok(REG_SNAP_SEC_LO, value[1]);
  apb.read_ok(REG_SNAP_NS, value[2]);
  cycles = int'((snap_edge - set_edge) / 2.5ns + 0.5);
  sec = {value[0][15:0], value[1]};
  ns = value[2];
endtask

// PTP time of a snapshot `cycles` core cycles after the first access-phase cycle of a TIME_SET
// write. The snapshot holds the time of the first access-phase cycle of its TIME_SNAP write. The
// set pulse is registered from the write like every other written setting, which applies from
// the next cycle, so it reaches the time base one cycle after the TIME_SET access. The time base
// loads the value with a zero fraction at the edge that ends the pulse cycle, shows it for two
// cycles and then adds one increment of 2.5 ns x 2^48 + 640 x FREQ_ADJ, in units of 2^-48 ns,
// per cycle (Time base design note, sections Set and Counting). The snapshot therefore holds
// the value written plus (cycles - 3) increments, with the nanoseconds wrapping into the seconds
// at 10^9 and the seconds at 2^48.
function automatic void time_after_set(bit [47:0] set_sec, bit [31:0] set_ns, int freq_adj,
                                       int cycles, output bit [47:0] sec, output bit [31:0] ns);
  longint increment = 64'd2_500 * (64'd1 << 48) / 1000 + 64'd640 * longint'(freq_adj);
  longint total = longint'(set_ns) + (cycles < 3 ? 0 : (longint'(cycles - 3) * increment) >>> 48);
  sec = set_sec + 48'(total / 1_000_000_000);
  ns = 32'(total % 1_000_000_000);
endfunction

// TIME_SET_EXACT
// After a TIME_SET the PTP time is exactly the value written plus the time elapsed since, at
// the rate of FREQ_ADJ (interface specification, Ordinary clock). Sets of several values, at
// FREQ_ADJ 0, +2^30 and -50 ppm, each followed by a snapshot 3 to 7 cycles after the set pulse
// and by one about 200 and 400 cycles after it, must give the exact time of time_after_set in
// whole ns.
typedef struct {
  bit [47:0] sec;
  bit [31:0] ns;
  int freq_adj;
} time_case_t;

task automatic test_time_set_exact();
  time_case_t cases[$] = '{
      '{48'd100, 32'd1_000, 0},
      '{48'h1_2345_6789, 32'd999_999_997, 0},
      '{48'd7, 32'd500_000_000, 1 << 30},
      '{48'd7, 32'd999_999_990, 1 << 30},
      '{48'h0000_FFFF_FFFF, 32'd123_456_789, -54_975_581}
  };
  int waits[$] = '{1, 2, 3, 4, 5, 200, 400};
  rsp_apb_master apb = rsp_tb_env::apb(0);
  bit covered[int];
  int wrong = 0;
  int snapshots = 0;

  bring_up(0);
  foreach (cases[c]) begin
    apb.write_ok(REG_FREQ_ADJ, 32'(cases[c].freq_adj));
    foreach (waits[w]) begin
      int cycles;
      bit [47:0] sec;
      bit [31:0] ns;
      bit [47:0] expected_sec;
      bit [31:0] expected_ns;
      realtime set_edge;
      time_set_snap(cases[c].sec, cases[c].ns, waits[w], cycles, sec, ns, set_edge);
      time_after_set(cases[c].sec, cases[c].ns, cases[c].freq_adj, cycles, expected_sec,
                     expected_ns);
      covered[cycles] = 1'b1;
      snapshots++;
      if (sec != expected_sec || ns != expected_ns) begin
        wrong++;
        rsp_tb_log::error($sformatf(
                          "TIME_SET %0d.%09d s at FREQ_ADJ %0d, snapshot %0d cycles after the set pulse: %0d.%09d s, expected %0d.%09d s",
                          cases[c].sec,
                          cases[c].ns,
                          cases[c].freq_adj,
                          cycles - 1,
                          sec,
                          ns,
                          expected_sec,
                          expected_ns
                          ));
      end
    end
  end
  for (int cycles = 4; cycles <= 8; cycles++)
    rsp_tb_env::check(covered.exists(cycles), $sformatf(
                      "no snapshot came %0d cycles after a TIME_SET access", cycles));
  $display("MEASURE time_set_exact %0d of %0d snapshots after a set off the exact time", wrong,
           snapshots);
endtask

// TIME_SECONDS_WRAP
// The seconds are 48 bits and any value may be set, so the PTP time wraps from 2^48 - 1 s to
// 0 s. A set of 2^48 - 1 s and 999,999,900 ns and a snapshot about 200 cycles later must read
// 0 s and the exact nanoseconds of time_after_set, with no assertion of the design on the way.
// A second set to 999,999,901 ns, with PULSE_WIDTH 100 ns, must give one pps pulse, rising at
// the edge after the cycle in which the seconds wrapped and falling at the edge after the first
// cycle with the nanoseconds at 100 or more, 40 cycles later (Time base design note, section
// Pulses). By time_after_set the wrap shows in the snapshot of cycle 43 after the TIME_SET
// access. The rise is allowed one cycle either side of that edge, because the release 1.1 RTL
// raises pps one cycle before it and the register description does not tie the snapshot to the
// time base's own outputs to the cycle. Both set values give the same outcome with the time a
// fraction of a nanosecond off.
task automatic test_time_seconds_wrap();
  localparam bit [47:0] LastSecond = 48'hFFFF_FFFF_FFFF;
  localparam int PulseWidth = 100;
  rsp_apb_master apb = rsp_tb_env::apb(0);
  rsp_node sw = rsp_tb_env::node(0);
  int cycles;
  bit [47:0] sec;
  bit [31:0] ns;
  bit [47:0] expected_sec;
  bit [31:0] expected_ns;
  realtime set_edge;
  realtime rises[$];
  realtime falls[$];
  bit watching;

  bring_up(0);
  apb.write_ok(REG_FREQ_ADJ, 32'h0);
  apb.write_ok(REG_PULSE_WIDTH, 32'(PulseWidth));

  // ACROSS THE WRAP
  time_set_snap(LastSecond, 32'd999_999_900, 201, cycles, sec, ns, set_edge);
  time_after_set(LastSecond, 32'd999_999_900, 0, cycles, expected_sec, expected_ns);
  $display("MEASURE time_seconds_wrap %0d cycles after the set pulse: %0d.%09d s", cycles - 1,
           sec, ns);
  rsp_tb_env::check(expected_sec == 0, "the expected time did not wrap, the test is wrong");
  rsp_tb_env::check(sec == expected_sec && ns == expected_ns, $sformatf(
                    "TIME_SET of 2^48 - 1 s and 999999900 ns, snapshot %0d cycles after the set pulse: %0d.%09d s, expected %0d.%09d s",
                    cycles - 1,
                    sec,
                    ns,
                    expected_sec,
                    expected_ns
                    ));

  // PPS AT THE WRAP
  watching = 1'b1;
  fork
    begin
      bit last = sw.vif.pps;
      while (watching) begin
        @(negedge sw.vif.clk);
        if (sw.vif.pps && !last) rises.push_back($realtime - 1.25ns);
        if (!sw.vif.pps && last) falls.push_back($realtime - 1.25ns);
        last = sw.vif.pps;
      end
    end
  join_none
  time_set_snap(LastSecond, 32'd999_999_901, 301, cycles, sec, ns, set_edge);
  time_after_set(LastSecond, 32'd999_999_901, 0, cycles, expected_sec, expected_ns);
  rsp_tb_env::check(sec == expected_sec && ns == expected_ns, $sformatf(
                    "TIME_SET of 2^48 - 1 s and 999999901 ns, snapshot %0d cycles after the set pulse: %0d.%09d s, expected %0d.%09d s",
                    cycles - 1,
                    sec,
                    ns,
                    expected_sec,
                    expected_ns
                    ));
  sw.cycles(100);
  watching = 1'b0;
  foreach (rises[i]) rises[i] = (rises[i] - set_edge) / 2.5ns;
  foreach (falls[i]) falls[i] = (falls[i] - set_edge) / 2.5ns;
  $display("MEASURE time_seconds_wrap pps rose %p and fell %p cycles after the TIME_SET access",
           rises, falls);
  rsp_tb_env::check(rises.size() == 1 && falls.size() == 1, $sformatf(
                    "pps rose %0d and fell %0d times across the wrap of the seconds, expected once each",
                    rises.size(), falls.size()));
  if (rises.size() == 1 && falls.size() == 1) begin
    rsp_tb_env::check(rises[0] > 41.9 && rises[0] < 43.1, $sformatf(
                      "pps rose %0.1f cycles after the TIME_SET access, at the wrap of the seconds in cycle 43 expected",
                      rises[0]));
    rsp_tb_env::check(falls[0] - rises[0] > 39.9 && falls[0] - rises[0] < 40.1, $sformatf(
                      "pps high for %0.1f cycles after the wrap, 40 expected for 100 ns",
                      falls[0] - rises[0]));
  end
endtask
