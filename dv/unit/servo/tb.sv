// Unit testbench of the servo, closed through the time base to a grandmaster model.
`timescale 1ns / 1ps

module tb;
  import rsp_pkg::*;

  localparam int Interval = 2000;  // cycles between Syncs
  localparam int PairGap = 120;  // cycles from copy A to copy B
  localparam int Window = 400;
  localparam longint Sec0 = 64'd1_700_000_000;
  localparam longint NsPerSec = 64'd1_000_000_000;
  localparam int Kp = 256;
  localparam int Ki = 40000;
  localparam int KiShift = 8;
  localparam int PhaseLimit = 20_000;
  localparam int FreqLimit = 32'h0400_0000;  // about 61 ppm
  localparam logic [63:0] GmIdentity = 64'h0011_22FF_FE33_4455;
  localparam logic [63:0] OtherGm = 64'h0011_22FF_FE99_8877;
  localparam logic [63:0] OwnClockId = 64'h0011_22FF_FE00_0001;  // this node
  localparam logic [63:0] NewClockId = 64'h0011_22FF_FE00_0002;  // committed later
  localparam int FirstGaps[6] = '{0, 1, 3, 6, 8, 12};  // cycles between the first copies
  localparam int RateSyncs = 2000;  // Syncs over which the rate found is measured

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // DUT AND TIME BASE
  rsp_ptp_if ptp[NUM_GMII] ();
  rsp_time_if time_bus ();

  servo_cfg_t                       cfg;
  time_ctl_t                        sw_ctl;
  time_ctl_t                        tb_ctl;
  time_sts_t                        sts;
  logic      [NUM_GMII-1:0][31:0]   link_q;
  logic signed [31:0]               offset_ns;
  logic signed [31:0]               freq;
  servo_evt_t                       evt;
  logic        [63:0]               own_id = OwnClockId;

  rsp_timebase u_timebase (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl         (tb_ctl),
      .sts         (sts),
      .time_o      (time_bus),
      .pps         (),
      .sample_pulse()
  );

  rsp_servo u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .clock_id  (own_id),
      .ptp_i     (ptp),
      .link_delay(link_q),
      .time_i    (time_bus),
      .time_acquired(sts.acquired),
      .ctl_i     (sw_ctl),
      .ctl_o     (tb_ctl),
      .offset_ns (offset_ns),
      .freq_o    (freq),
      .evt       (evt)
  );

  rsp_unit_watchdog #(.CYCLES(8_000_000)) u_watchdog (.clk(clk));

  // RECORD DRIVERS
  logic     [NUM_GMII-1:0] drv_valid;
  ptp_rec_t                drv_rec  [NUM_GMII];

  for (genvar port = 0; port < NUM_GMII; port++) begin : g_drv
    assign ptp[port].valid = drv_valid[port];
    assign ptp[port].rec   = drv_rec[port];
    assign ptp[port].ready = 1'b1;
  end

  // GRANDMASTER MODEL
  longint cycle = 0;
  real gm_base_ns = 0.0;  // grandmaster time at cycle_base, ns after Sec0
  longint cycle_base = 0;
  real drift = 0.0;  // grandmaster rate relative to the nominal core clock

  always @(posedge clk) cycle <= cycle + 1;

  function automatic real gm_now();
    return gm_base_ns + real'(cycle - cycle_base) * 2.5 * (1.0 + drift);
  endfunction

  task automatic set_drift(real value);
    gm_base_ns = gm_now();
    cycle_base = cycle;
    drift = value;
  endtask

  function automatic real local_minus_gm();
    real local_ns;
    local_ns = real'(longint'(time_bus.ptp.sec) - Sec0) * 1.0e9 + real'(time_bus.ptp.ns);
    return local_ns - gm_now();
  endfunction

  // REFERENCE OF THE LOOP
  int passed = 0;
  int failed = 0;
  longint exp_freq = 0;
  longint exp_slews[$];
  longint got_slews[$];
  bit model_acquired = 0;
  bit held = 0;
  int held_port;
  int held_seq;
  logic [63:0] held_gm;
  longint held_e;
  longint held_cycle;
  int exp_steps = 0;
  int exp_pairs = 0;
  int exp_large = 0;
  int exp_lost = 0;
  int got_steps = 0;
  int got_pairs = 0;
  int got_large = 0;
  int got_lost = 0;
  int got_samples = 0;
  int got_bad = 0;
  int dump_fd = 0;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s (cycle %0d)", what, cycle);
    end
  endtask

  function automatic longint clamp(longint value, longint limit);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  task automatic model_pi(longint e);
    longint phase;
    longint delta;
    phase = (e * Kp + (64'sd1 <<< 23)) >>> 24;
    delta = ((e * Ki) >>> 16) <<< KiShift;
    if (phase != 0) exp_slews.push_back(-phase);
    exp_freq = clamp(exp_freq - delta, FreqLimit);
    if (dump_fd != 0) $fdisplay(dump_fd, "PI %0d %0d %0d", e, -phase, exp_freq);
  endtask

  task automatic model_large(longint e);
    longint ns;
    ns = e >>> 16;
    if (ns > 64'sh7FFF_FFFF) ns = 64'sh7FFF_FFFF;
    if (ns < -64'sh7FFF_FFFF) ns = -64'sh7FFF_FFFF;
    if (ns != 0) exp_slews.push_back(-ns);
    exp_large++;
    if (dump_fd != 0) $fdisplay(dump_fd, "LARGE %0d %0d %0d", e, -ns, exp_freq);
  endtask

  // Flush a held sample whose window has ended.
  task automatic model_expire();
    if (held && (cycle - held_cycle > Window + 8)) begin
      model_pi(held_e);
      held = 0;
    end
  endtask

  task automatic model_sample(int port, int seq, logic [63:0] gm, longint e, bit in_range);
    bit fits_limit;
    bit holdable;
    bit partner;
    model_expire();
    if (!model_acquired) begin
      model_acquired = 1;
      exp_steps++;
      return;
    end
    fits_limit = in_range && (e <= longint'(PhaseLimit) * 65536) && (e >= -longint'(PhaseLimit) * 65536);
    holdable = (port < NUM_RING) && (Window != 0);
    partner = held && holdable && fits_limit && ((held_port ^ 1) == port) && (held_seq == seq)
        && (held_gm == gm);
    if (!fits_limit) begin
      model_large(in_range ? e : (e < 0 ? -(64'sd1 <<< 62) : (64'sd1 <<< 62)));
    end else if (!holdable) begin
      model_pi(e);
    end else if (partner) begin
      model_pi((held_e + e) >>> 1);
      exp_pairs++;
      held = 0;
    end else if (held) begin
      model_pi(held_e);
      held_port = port;
      held_seq = seq;
      held_gm = gm;
      held_e = e;
      held_cycle = cycle;
    end else begin
      held = 1;
      held_port = port;
      held_seq = seq;
      held_gm = gm;
      held_e = e;
      held_cycle = cycle;
    end
  endtask

  // SYNC SOURCE
  // Builds the record a Sync (or two-step Sync and Follow_Up) of the grandmaster leaves at
  // the receive timestamper of a port, with the transparent clocks' correction off by noise.
  real extra_delay = 0.0;  // long paths give corrections above 2^32 in ns x 2^16

  function automatic real path_delay(int port);
    return 1000.0 + 37.0 * port + extra_delay;
  endfunction

  function automatic real link_ns(int port);
    return 100.0 + 10.0 * port;
  endfunction

  // A stamp taken earlier can be given, with the grandmaster time of its cycle.
  task automatic send_sync(int port, int seq, real noise_ns, bit two_step, logic [63:0] gm,
                           bit to_model, bit follow_on_other = 0, bit early = 0,
                           ts_t stamp = '0, real stamp_gm_ns = 0.0, bit bad_origin = 0);
    ts_t rx_ts;
    real gm_ns;
    real origin_total;
    real origin_floor;
    longint origin_sec;
    longint origin_ns;
    longint corr;
    longint corr_sync;
    ptp_time_t rx;
    longint diff_ns;
    longint e;
    bit in_range;

    @(negedge clk);
    rx_ts = early ? stamp : '{res: time_bus.res, ptp: time_bus.ptp};
    rx = rx_ts.ptp;
    gm_ns = early ? stamp_gm_ns : gm_now();
    origin_total = gm_ns - path_delay(port);
    origin_floor = $floor(origin_total);
    origin_sec = Sec0 + longint'($floor(origin_floor / 1.0e9));
    origin_ns = longint'(origin_floor - $floor(origin_floor / 1.0e9) * 1.0e9);
    corr = longint'((path_delay(port) - link_ns(port) + (origin_total - origin_floor) + noise_ns)
                    * 65536.0);
    corr_sync = two_step ? corr / 3 : corr;
    if (bad_origin) origin_ns += NsPerSec;

    drv_rec[port] = '0;
    drv_rec[port].port = port_t'(port);
    drv_rec[port].msg_type = PTP_SYNC;
    drv_rec[port].two_step = two_step;
    drv_rec[port].domain = 8'd0;
    drv_rec[port].seq_id = 16'(seq);
    drv_rec[port].src_port_id = {gm, 16'd1};
    drv_rec[port].correction = corr_sync;
    drv_rec[port].timestamp = two_step ? '0 : {48'(origin_sec), 32'(origin_ns)};
    drv_rec[port].rx_ts = rx_ts;
    drv_valid[port] = 1'b1;
    @(negedge clk);
    drv_valid[port] = 1'b0;

    if (two_step) begin
      int fu_port;
      fu_port = follow_on_other ? (port ^ 1) : port;
      repeat (30) @(negedge clk);
      drv_rec[fu_port] = '0;
      drv_rec[fu_port].port = port_t'(fu_port);
      drv_rec[fu_port].msg_type = PTP_FOLLOW_UP;
      drv_rec[fu_port].domain = 8'd0;
      drv_rec[fu_port].seq_id = 16'(seq);
      drv_rec[fu_port].src_port_id = {gm, 16'd1};
      drv_rec[fu_port].correction = corr - corr_sync;
      drv_rec[fu_port].timestamp = {48'(origin_sec), 32'(origin_ns)};
      drv_valid[fu_port] = 1'b1;
      @(negedge clk);
      drv_valid[fu_port] = 1'b0;
    end

    if (!to_model) return;
    diff_ns = (longint'(rx.sec) - origin_sec) * NsPerSec + longint'(rx.ns) - origin_ns;
    in_range = (longint'(rx.sec) - origin_sec <= 1) && (longint'(rx.sec) - origin_sec >= -1);
    e = diff_ns * 65536 - corr - longint'(link_q[port]);
    model_sample(port, seq, gm, e, in_range);
  endtask

  // Both copies of one Sync, A first, then the end of the interval.
  task automatic send_pair(int seq, real noise_a, real noise_b, bit two_step = 0);
    send_sync(0, seq, noise_a, two_step, GmIdentity, 1);
    repeat (PairGap) @(negedge clk);
    send_sync(1, seq, noise_b, two_step, GmIdentity, 1);
  endtask

  // OBSERVED SERVO OUTPUT
  always @(posedge clk) begin
    if (rst_n) begin
      if (tb_ctl.slew && !sw_ctl.slew) got_slews.push_back(longint'(tb_ctl.slew_offset));
      if (evt.step) got_steps++;
      if (evt.pair) got_pairs++;
      if (evt.large_offset) got_large++;
      if (evt.fu_lost) got_lost++;
      if (evt.sample) got_samples++;
      if (evt.bad_origin) got_bad++;
    end
  end

  task automatic compare_outputs(string where);
    bit same;
    same = (exp_slews.size() == got_slews.size());
    if (same) begin
      foreach (exp_slews[index]) same &= (exp_slews[index] == got_slews[index]);
    end
    check(same, $sformatf("%s: %0d slews %p, expected %0d %p", where, got_slews.size(),
                          got_slews, exp_slews.size(), exp_slews));
    check(longint'(freq) == exp_freq, $sformatf("%s: freq_adj %0d, expected %0d", where, freq,
                                                exp_freq));
    if (dump_fd != 0) begin
      string line;
      line = $sformatf("RTL %0d", freq);
      foreach (got_slews[index]) line = {line, $sformatf(" %0d", got_slews[index])};
      $fdisplay(dump_fd, "%s", line);
    end
    exp_slews.delete();
    got_slews.delete();
  endtask

  task automatic settle_interval(int used);
    repeat (Interval - used) @(negedge clk);
    model_expire();
  endtask

  // TESTS
  task automatic reset_all();
    rst_n = 1'b0;
    drv_valid = '0;
    sw_ctl = '0;
    sw_ctl.slew_rate = 16'd16384;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.step = 1'b1;
    cfg.ports = 6'b11_1111;
    cfg.gm = GmIdentity;
    cfg.window = SERVO_WINDOW_W'(Window);
    cfg.kp = 16'(Kp);
    cfg.ki = 16'(Ki);
    cfg.ki_shift = 4'(KiShift);
    cfg.phase_limit = 15'(PhaseLimit);
    cfg.freq_limit = 31'(FreqLimit);
    for (int port = 0; port < NUM_GMII; port++) link_q[port] = 32'(longint'(link_ns(port) * 65536.0));
    exp_freq = 0;
    model_acquired = 0;
    held = 0;
    exp_slews.delete();
    got_slews.delete();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
  endtask

  // Acquisition, step and lock with a rate offset, both copies, no noise, then the rate found
  // over RateSyncs intervals.
  task automatic test_lock();
    real error;
    int seq;
    res_t res_start;
    real gm_start;
    real res_advance;
    real gm_advance;
    real found;
    real phase_start;
    longint net_slew;
    set_drift(30.0e-6);
    send_sync(0, 1, 0.0, 0, GmIdentity, 1);
    repeat (40) @(negedge clk);
    error = local_minus_gm();
    check(error > -3.0 && error < 3.0, $sformatf("step lands within 3 ns, off by %0.2f ns", error));
    check(got_steps == 1, "one step");
    repeat (PairGap - 40) @(negedge clk);
    send_sync(1, 1, 0.0, 0, GmIdentity, 1);
    settle_interval(PairGap + 2);
    compare_outputs("after step");
    for (seq = 2; seq < 160; seq++) begin
      send_pair(seq, 0.0, 0.0);
      settle_interval(PairGap + 2);
      compare_outputs($sformatf("lock seq %0d", seq));
    end
    error = local_minus_gm();
    check(error > -2.0 && error < 2.0, $sformatf("locked within 2 ns, off by %0.2f ns", error));

    // The rate found is the mean of freq_adj, which the residence counter shows exactly, since
    // it runs at freq_adj and is never slewed. A single reading of freq_adj does not show it:
    // offsets are whole nanoseconds, and 1 ns moves freq_adj by Ki x 2^KiShift (31 % of 30 ppm
    // here), so it steps by about 15 % from one Sync to the next.
    // Over the window the residence counter gains on the grandmaster the change of phase less
    // the net slew. The net slew is the rate left to the phase term, and the phase is held
    // within 2 ns at both ends. 3 % of 30 ppm over 2,000 intervals of 5.005 us is 9 ns, so the
    // phase moves the measure by at most 1.3 % of the rate, and 3 % stays the tolerance.
    res_start = time_bus.res;
    gm_start = gm_now();
    phase_start = error;
    net_slew = 0;
    for (seq = 160; seq < 160 + RateSyncs; seq++) begin
      send_pair(seq, 0.0, 0.0);
      settle_interval(PairGap + 2);
      foreach (got_slews[index]) net_slew += got_slews[index];
      compare_outputs($sformatf("rate window seq %0d", seq));
    end
    res_advance = real'(time_bus.res - res_start) / 65536.0;
    gm_advance = gm_now() - gm_start;
    found = (1.0 + drift) * res_advance / gm_advance - 1.0;
    error = local_minus_gm();
    $display("MEASURE servo rate %0.4f ppm over %0d Syncs for %0.4f ppm, net slew %0d ns, %s",
             found * 1.0e6, RateSyncs, drift * 1.0e6, net_slew,
             $sformatf("phase %0.2f to %0.2f ns", phase_start, error));
    check(error > -2.0 && error < 2.0, $sformatf("still locked within 2 ns, off by %0.2f ns",
                                                 error));
    check(found > drift * 0.97 && found < drift * 1.03, $sformatf(
          "rate found: %0.3f ppm over %0d Syncs for %0.3f ppm, freq_adj %0d at the end",
          found * 1.0e6, RateSyncs, drift * 1.0e6, freq));
    check(got_steps == 1, "never stepped again");
  endtask

  // Gaussian noise on both copies; the pair mean is what the loop takes.
  task automatic test_noise();
    int seed;
    seed = 7;
    for (int seq = 200; seq < 260; seq++) begin
      send_pair(seq, 20.0 * $dist_normal(seed, 0, 1000) / 1000.0,
                20.0 * $dist_normal(seed, 0, 1000) / 1000.0);
      settle_interval(PairGap + 2);
      compare_outputs($sformatf("noise seq %0d", seq));
    end
  endtask

  // Partner late, Follow_Up on the other port, another grandmaster, an interlink sample.
  task automatic test_pairing();
    int pairs_before;
    pairs_before = got_pairs;
    send_sync(0, 300, 0.0, 0, GmIdentity, 1);
    repeat (Window + 60) @(negedge clk);
    model_expire();
    send_sync(1, 300, 0.0, 0, GmIdentity, 1);
    settle_interval(Window + 62);
    compare_outputs("late partner");
    check(got_pairs == pairs_before, "late partner not paired");

    send_sync(0, 301, 0.0, 1, GmIdentity, 0, 1);
    repeat (Window + 60) @(negedge clk);
    compare_outputs("follow-up on the other port");
    send_sync(0, 302, 0.0, 1, GmIdentity, 1);
    repeat (PairGap) @(negedge clk);
    send_sync(1, 302, 0.0, 1, GmIdentity, 1);
    settle_interval(2 * PairGap + 64);
    compare_outputs("two-step pair");

    send_sync(2, 303, 0.0, 0, OtherGm, 0);
    send_sync(4, 304, 0.0, 0, GmIdentity, 1);
    settle_interval(4);
    compare_outputs("other grandmaster and interlink");

    check(got_lost == 1, "Sync 301 left waiting and overwritten by 302 is counted");
    send_sync(0, 305, 0.0, 1, GmIdentity, 0, 1);
    send_sync(0, 306, 0.0, 1, GmIdentity, 0, 1);
    settle_interval(70);
    check(got_lost == 2, "overwritten two-step Sync counted");
    compare_outputs("lost Follow_Up");
  endtask

  // A large offset is slewed whole and leaves the rate alone.
  task automatic test_large();
    real error;
    int large_before;
    large_before = got_large;
    send_sync(0, 400, 60_000.0, 0, GmIdentity, 1);
    repeat (PairGap) @(negedge clk);
    send_sync(1, 400, 0.0, 0, GmIdentity, 1);
    settle_interval(PairGap + 2);
    compare_outputs("large offset");
    check(got_large == large_before + 1, "large offset counted");
    for (int seq = 401; seq < 440; seq++) begin
      send_pair(seq, 0.0, 0.0);
      settle_interval(PairGap + 2);
      compare_outputs($sformatf("recovery seq %0d", seq));
    end
    error = local_minus_gm();
    check(error > -2.0 && error < 2.0, $sformatf("locked again within 2 ns, off by %0.2f ns",
                                                 error));
  endtask

  // Corrections of over 65 us fill the upper half of the correction sum.
  task automatic test_long_path();
    real error;
    extra_delay = 150_000.0;
    for (int seq = 450; seq < 480; seq++) begin
      send_pair(seq, 0.0, 0.0);
      settle_interval(PairGap + 2);
      compare_outputs($sformatf("long path seq %0d", seq));
    end
    error = local_minus_gm();
    check(error > -2.0 && error < 2.0, $sformatf("long path locked, off by %0.2f ns", error));
    extra_delay = 0.0;
  endtask

  // A rate change of the grandmaster is followed without a step.
  task automatic test_rate_change();
    real error;
    set_drift(-20.0e-6);
    for (int seq = 500; seq < 700; seq++) begin
      send_pair(seq, 0.0, 0.0);
      settle_interval(PairGap + 2);
      compare_outputs($sformatf("rate change seq %0d", seq));
    end
    error = local_minus_gm();
    check(error > -2.0 && error < 2.0, $sformatf("rate change followed, off by %0.2f ns", error));
    check(got_steps == 1, "no step at a rate change");
  endtask

  // Both copies of the first Sync after a reset, the second one gap cycles after the first,
  // or stamped with the first and handed over after the step. Only the first may be used.
  task automatic test_first_pair(int first, int gap, bit late_record);
    int second;
    int seq;
    string name;
    real error;
    second = first ^ 1;
    seq = 800 + 20 * first + gap + (late_record ? 10 : 0);
    name = late_record ? $sformatf("first Sync on %0d, stamped copy on %0d after the step", first,
                                   second) :
        $sformatf("first Sync on %0d, copy on %0d %0d cycles later", first, second, gap);
    reset_all();
    got_steps = 0;
    got_pairs = 0;
    got_large = 0;

    fork
      send_sync(first, seq, 0.0, 0, GmIdentity, 0);
      begin
        if (late_record) begin
          ts_t stamp;
          real stamp_gm_ns;
          @(negedge clk);
          stamp = '{res: time_bus.res, ptp: time_bus.ptp};
          stamp_gm_ns = gm_now();
          repeat (40) @(negedge clk);
          send_sync(second, seq, 0.0, 0, GmIdentity, 0, 0, 1, stamp, stamp_gm_ns);
        end else begin
          repeat (gap) @(negedge clk);
          send_sync(second, seq, 0.0, 0, GmIdentity, 0);
        end
      end
    join
    repeat (40) @(negedge clk);
    error = local_minus_gm();
    check(error > -3.0 && error < 3.0, $sformatf("%s: step lands within 3 ns, off by %0.2f ns",
                                                 name, error));
    repeat (Window + 20) @(negedge clk);
    check(got_steps == 1, $sformatf("%s: %0d steps, one expected", name, got_steps));
    check(sts.acquired, $sformatf("%s: time acquired", name));
    check(got_slews.size() == 0, $sformatf("%s: %0d slews %p, none expected", name,
                                           got_slews.size(), got_slews));
    check(got_pairs == 0 && got_large == 0, $sformatf("%s: %0d pairs and %0d large, none expected",
                                                      name, got_pairs, got_large));
    check(u_dut.u_sample.out_valid == '0 && !u_dut.held_valid,
          $sformatf("%s: nothing left waiting", name));

    // The loop goes on from the step as the model predicts.
    got_slews.delete();
    exp_slews.delete();
    model_acquired = 1;
    held = 0;
    for (int next = seq + 1; next < seq + 5; next++) begin
      send_pair(next, 0.0, 0.0);
      settle_interval(PairGap + 2);
      compare_outputs($sformatf("%s: Sync %0d", name, next));
    end
    check(got_steps == 1, $sformatf("%s: never stepped again", name));
    error = local_minus_gm();
    check(error > -2.0 && error < 2.0, $sformatf("%s: locked within 2 ns, off by %0.2f ns", name,
                                                 error));
  endtask

  // Syncs and Follow_Ups of this node's own identity are ignored, also with ANY_GM.
  task automatic test_own_clock();
    int samples_before;
    int lost_before;
    samples_before = got_samples;
    lost_before = got_lost;
    cfg.any_gm = 1'b1;
    send_sync(0, 710, 0.0, 0, OwnClockId, 0);
    send_sync(1, 711, 0.0, 1, OwnClockId, 0);
    send_sync(1, 712, 0.0, 1, OwnClockId, 0);
    settle_interval(80);
    compare_outputs("own Syncs");
    check(got_samples == samples_before, $sformatf("own Syncs: %0d samples, none expected",
                                                   got_samples - samples_before));
    check(got_lost == lost_before, "own two-step Syncs never pending");
    cfg.any_gm = 1'b0;

    // A commit of a new identity between a two-step Sync and its Follow_Up leaves the Sync
    // pending, and the Follow_Up completes it.
    fork
      send_sync(0, 713, 0.0, 1, GmIdentity, 1);
      begin
        repeat (10) @(negedge clk);
        own_id = NewClockId;
      end
    join
    settle_interval(Window + 80);
    compare_outputs("two-step Sync across an identity commit");
    check(got_samples == samples_before + 1, "the Sync across the commit is used");
    own_id = OwnClockId;
  endtask

  // An origin of 10^9 ns or more never steps, is counted, and the next good Sync steps.
  task automatic test_bad_origin();
    real error;
    reset_all();
    got_steps = 0;
    got_bad = 0;
    got_samples = 0;
    send_sync(0, 950, 0.0, 0, GmIdentity, 0, 0, 0, '0, 0.0, 1);
    repeat (Window + 40) @(negedge clk);
    check(got_bad == 1 && got_steps == 0 && !sts.acquired && got_samples == 0,
          $sformatf("bad one-step origin: %0d counted, %0d steps", got_bad, got_steps));
    send_sync(1, 951, 0.0, 1, GmIdentity, 0, 0, 0, '0, 0.0, 1);
    repeat (Window + 40) @(negedge clk);
    check(got_bad == 2 && got_steps == 0 && !sts.acquired && got_samples == 0,
          $sformatf("bad Follow_Up origin: %0d counted, %0d steps", got_bad, got_steps));
    check(u_dut.u_sample.g_port[1].pend_valid == 1'b0, "bad Follow_Up empties the pending Sync");
    send_sync(0, 952, 0.0, 0, GmIdentity, 0);
    repeat (40) @(negedge clk);
    error = local_minus_gm();
    check(got_steps == 1 && got_bad == 2, "the next good Sync steps");
    check(error > -3.0 && error < 3.0, $sformatf("step after a bad origin within 3 ns, off by %0.2f ns",
                                                 error));
    check(got_slews.size() == 0, "no slew from a refused origin");
  endtask

  // A software set while a sample is anywhere in the servo. Nothing of it may reach the time
  // base after the set, and the time counts on from the value written exactly as it does
  // with nothing in flight.
  localparam int SetSettle = 21;  // cycles from the set pulse to the time read

  task automatic set_time_now(int delay, bit send, real noise, int seq, output longint after);
    longint target;
    ptp_time_t value;
    int slews_at_set;
    longint freq_at_set;
    target = longint'(gm_now()) + 1000;
    value.sec = 48'(Sec0 + target / NsPerSec);
    value.ns = 32'(target % NsPerSec);
    sw_ctl.set_time = value;
    repeat (2) @(negedge clk);
    if (send) send_sync(seq % 2, seq, noise, 0, GmIdentity, 0);
    repeat (delay) @(negedge clk);
    sw_ctl.set = 1'b1;
    @(negedge clk);
    sw_ctl.set = 1'b0;
    slews_at_set = got_slews.size();
    freq_at_set = longint'(freq);
    repeat (SetSettle - 1) @(negedge clk);
    after = (longint'(time_bus.ptp.sec) - longint'(value.sec)) * NsPerSec
        + longint'(time_bus.ptp.ns) - longint'(value.ns);
    check(got_slews.size() == slews_at_set, $sformatf(
          "set %0d cycles after a Sync: %0d slews after the set", delay,
          got_slews.size() - slews_at_set));
    check(longint'(freq) == freq_at_set, $sformatf(
          "set %0d cycles after a Sync: freq_adj moved after the set", delay));
    check(!sts.slewing, $sformatf("set %0d cycles after a Sync: time base still slewing", delay));
    check(!u_dut.step_busy, $sformatf("set %0d cycles after a Sync: no step left", delay));
  endtask

  task automatic test_set_flush();
    longint base;
    longint after;
    reset_all();
    got_steps = 0;
    send_sync(0, 900, 0.0, 0, GmIdentity, 0);
    repeat (Window + 40) @(negedge clk);
    check(got_steps == 1, "acquired before the set cases");
    set_time_now(0, 0, 0.0, 0, base);
    check(base >= 40 && base <= 52, $sformatf("time %0d ns after the set with nothing in flight",
                                              base));
    for (int delay = 0; delay < 20; delay++) begin
      set_time_now(delay, 1, 300.0, 910 + 2 * delay, after);
      check(after >= base - 1 && after <= base + 1, $sformatf(
            "set %0d cycles after a small offset: %0d ns after the set, %0d expected", delay,
            after, base));
      set_time_now(delay, 1, 40_000.0, 911 + 2 * delay, after);
      check(after >= base - 1 && after <= base + 1, $sformatf(
            "set %0d cycles after a large offset: %0d ns after the set, %0d expected", delay,
            after, base));
    end

    // The servo's own step on its way to the time base is dropped by a software set.
    for (int delay = 0; delay < 24; delay++) begin
      reset_all();
      set_time_now(delay, 1, 0.0, 980 + delay, after);
      check(after >= base - 1 && after <= base + 1, $sformatf(
            "set %0d cycles after a first Sync: %0d ns after the set, %0d expected", delay,
            after, base));
      repeat (Window + 40) @(negedge clk);
      check(sts.acquired && !u_dut.step_busy, $sformatf(
            "set %0d cycles after a first Sync: acquired, no step left", delay));
    end
  endtask

  // A lower rate limit clamps the rate at once, without a Sync.
  task automatic test_limit_lower();
    longint rate_in;
    longint limit;
    rate_in = longint'(freq);
    limit = (rate_in < 0 ? -rate_in : rate_in) / 2;
    check(limit > 1000, $sformatf("rate %0d to clamp before the limit change", rate_in));
    cfg.freq_limit = 31'(limit);
    repeat (3) @(negedge clk);
    check(longint'(freq) == (rate_in < 0 ? -limit : limit), $sformatf(
          "rate %0d clamped to %0d by a lower limit, expected %0d", rate_in, freq,
          rate_in < 0 ? -limit : limit));
    cfg.freq_limit = 31'(FreqLimit);
    repeat (Interval) @(negedge clk);
    check(longint'(freq) == (rate_in < 0 ? -limit : limit), "a raised limit leaves the rate");
  endtask

  initial begin
    string dump;
    if ($value$plusargs("dump=%s", dump)) begin
      dump_fd = $fopen(dump, "w");
      $fdisplay(dump_fd, "PARAMS %0d %0d %0d %0d", Kp, Ki, KiShift, FreqLimit);
    end
    reset_all();
    test_lock();
    test_noise();
    test_pairing();
    test_large();
    test_long_path();
    test_rate_change();
    test_own_clock();
    check(got_pairs == exp_pairs, $sformatf("%0d pairs, expected %0d", got_pairs, exp_pairs));
    check(got_large == exp_large, $sformatf("%0d large, expected %0d", got_large, exp_large));
    check(got_steps == exp_steps, $sformatf("%0d steps, expected %0d", got_steps, exp_steps));
    if (dump_fd != 0) $fclose(dump_fd);
    dump_fd = 0;
    test_limit_lower();
    foreach (FirstGaps[index]) begin
      test_first_pair(0, FirstGaps[index], 0);
      test_first_pair(1, FirstGaps[index], 0);
    end
    test_first_pair(0, 0, 1);
    test_first_pair(1, 0, 1);
    test_bad_origin();
    test_set_flush();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
