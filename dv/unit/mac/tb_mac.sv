`timescale 1ns / 1fs

module tb;
  import rsp_pkg::*;

  // SETTINGS
  localparam real CorePeriod = 2.5;
  localparam real PortPeriod = 8.0;
  // The synchronizer gives +-1.25 ns. The transmit time is extrapolated over
  // seven port cycles, which adds the port clock offset times 56 ns (5.6 ps).
  localparam real ResLimit = 1.25 + 0.0056;
  localparam real PtpLimit = ResLimit + 1.0;
  localparam int RxLatency = 32'sd3 * 65536 + 32768;  // 3.5 ns
  localparam int TxLatency = -(32'sd2 * 65536) - 16384;  // -2.25 ns

  real  rx_ppm = 87.0;
  real  tx_ppm = -93.0;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic gmii_rx_clk = 1'b0;
  logic gmii_tx_clk = 1'b0;
  logic rst_n = 1'b0;
  logic gmii_rx_rst_n = 1'b0;
  logic gmii_tx_rst_n = 1'b0;

  initial begin
    #0.31;
    forever #(CorePeriod / 2) clk = ~clk;
  end

  initial begin
    #1.07;
    forever #(PortPeriod * (1.0 + rx_ppm * 1e-6) / 2) gmii_rx_clk = ~gmii_rx_clk;
  end

  initial begin
    #3.3;
    forever #(PortPeriod * (1.0 + tx_ppm * 1e-6) / 2) gmii_tx_clk = ~gmii_tx_clk;
  end

  // DUT
  logic [7:0] gmii_rxd = '0;
  logic gmii_rx_dv = 1'b0;
  logic gmii_rx_er = 1'b0;
  logic [7:0] gmii_txd;
  logic gmii_tx_en;
  logic gmii_tx_er;
  logic rx_open = 1'b1;
  logic rx_in_reset;
  logic tx_in_reset;
  cfg_time_port_t tcfg;
  mac_rx_evt_t rx_evt;
  mac_tx_evt_t tx_evt;
  time_ctl_t ctl;
  time_sts_t sts;
  logic pps;
  logic sample_pulse;

  rsp_time_if time_bus ();
  rsp_stream_if rx_bus ();
  rsp_stream_if tx_bus ();
  rsp_ts_if rx_ts_bus ();
  rsp_ts_if tx_ts_bus ();

  assign tcfg = '{rx_latency: RxLatency, tx_latency: TxLatency, link_delay: '0};

  rsp_timebase u_timebase (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl         (ctl),
      .sts         (sts),
      .time_o      (time_bus),
      .pps         (pps),
      .sample_pulse(sample_pulse)
  );

  rsp_mac #(
      .PORT(0)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .gmii_rx_clk  (gmii_rx_clk),
      .gmii_rx_rst_n(gmii_rx_rst_n),
      .gmii_rxd     (gmii_rxd),
      .gmii_rx_dv   (gmii_rx_dv),
      .gmii_rx_er   (gmii_rx_er),
      .gmii_tx_clk  (gmii_tx_clk),
      .gmii_tx_rst_n(gmii_tx_rst_n),
      .gmii_txd     (gmii_txd),
      .gmii_tx_en   (gmii_tx_en),
      .gmii_tx_er   (gmii_tx_er),
      .rx_open      (rx_open),
      .time_i       (time_bus),
      .tcfg         (tcfg),
      .rx_o         (rx_bus),
      .rx_ts_o      (rx_ts_bus),
      .tx_i         (tx_bus),
      .tx_ts_o      (tx_ts_bus),
      .rx_evt       (rx_evt),
      .tx_evt       (tx_evt),
      .rx_in_reset  (rx_in_reset),
      .tx_in_reset  (tx_in_reset)
  );

  // CHECK COUNTS
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $realtime, what);
    end
  endfunction

  // REFERENCE CRC
  // Plain MSB-first CRC-32 on bit-reversed bytes, unlike the RTL's form.
  function automatic logic [31:0] reflect32(input logic [31:0] value);
    logic [31:0] out;
    for (int i = 0; i < 32; i++) out[i] = value[31-i];
    return out;
  endfunction

  function automatic logic [31:0] fcs_of(input byte unsigned data[$]);
    logic [31:0] crc = 32'hFFFFFFFF;
    foreach (data[n]) begin
      for (int i = 0; i < 8; i++) begin
        logic bit_in = data[n][i];
        logic top = crc[31] ^ bit_in;
        crc = {crc[30:0], 1'b0};
        if (top) crc = crc ^ 32'h04C11DB7;
      end
    end
    return ~reflect32(crc);
  endfunction

  // CORE TIME REFERENCE
  // The counters read zero in the cycle after the last reset edge and count
  // 2.5 ns per core edge, so with no frequency offset their value at a time t
  // is t minus the time of that edge.
  realtime reset_edge = 0;

  int core_resets = 0;

  always @(posedge clk) begin
    if (!rst_n) reset_edge = $realtime;
  end

  always @(negedge rst_n) core_resets++;

  function automatic real counter_ns(input realtime t);
    return t - reset_edge;
  endfunction

  real res_err_min = 1e9;
  real res_err_max = -1e9;
  real ptp_err_min = 1e9;
  real ptp_err_max = -1e9;

  function automatic void check_ts(input ts_t ts, input real expect_ns, input string what);
    real res_ns;
    real ptp_ns;
    real err;
    res_ns = real'(ts.res) / 65536.0;
    ptp_ns = real'(ts.ptp.sec) * 1e9 + real'(ts.ptp.ns);
    err = res_ns - expect_ns;
    if ($test$plusargs("ts_trace")) $display("TSERR %s %.4f", what, err);
    if (err < res_err_min) res_err_min = err;
    if (err > res_err_max) res_err_max = err;
    check(err >= -ResLimit && err <= ResLimit, $sformatf(
          "%s residence timestamp off by %.3f ns", what, err));
    err = ptp_ns - expect_ns;
    if (err < ptp_err_min) ptp_err_min = err;
    if (err > ptp_err_max) ptp_err_max = err;
    check(err >= -PtpLimit && err <= PtpLimit, $sformatf(
          "%s PTP timestamp off by %.3f ns", what, err));
  endfunction

  // RECEIVE SCOREBOARD
  typedef struct {
    byte unsigned data[$];
    bit           err;
    mac_rx_evt_t  cause;
    bit           check_data;
    real          sfd_ns;
  } rx_expect_t;

  rx_expect_t rx_expected[$];
  int rx_cause_expected[6];
  int rx_cause_seen[6];
  int rx_frames_seen = 0;
  bit allow_cut = 1'b0;
  bit ts_optional = 1'b0;
  int cut_frames = 0;
  byte unsigned rx_bytes[$];
  ts_t rx_sof_ts;
  bit rx_sof_ts_valid;
  bit rx_in_frame = 1'b0;

  function automatic int cause_index(input mac_rx_evt_t cause);
    for (int i = 0; i < 6; i++) if (cause[i]) return i;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && rx_evt != '0) begin
      check($countones(rx_evt) == 1, "rx_evt has one bit");
      rx_cause_seen[cause_index(rx_evt)]++;
    end
  end

  always @(posedge clk) begin
    word_t w;
    if (!rst_n) begin
      rx_in_frame = 1'b0;
      rx_bytes.delete();
    end else if (rx_bus.valid && rx_bus.ready) begin
      w = rx_bus.word;
      if (w.sof) begin
        check(!rx_in_frame, "rx sof inside a frame");
        rx_in_frame = 1'b1;
        rx_bytes.delete();
        rx_sof_ts_valid = rx_ts_bus.valid;
        rx_sof_ts = rx_ts_bus.ts;
      end
      check(rx_in_frame, "rx word outside a frame");
      for (int i = 0; i < 8; i++) begin
        if (!w.eof || w.last_bytes == 0 || i < w.last_bytes) rx_bytes.push_back(w.data[i*8+:8]);
      end
      if (w.eof) begin
        rx_in_frame = 1'b0;
        rx_frames_seen++;
        rx_frame_done(w.err);
      end
    end
  end

  task automatic rx_frame_done(input bit err);
    rx_expect_t exp;
    if (rx_expected.size() == 0) begin
      check(allow_cut && err, "rx frame that was not sent, or a cut frame not errored");
      cut_frames++;
      return;
    end
    exp = rx_expected.pop_front();
    check(err == exp.err, $sformatf("rx err %0b, expected %0b", err, exp.err));
    if (exp.check_data) begin
      check(rx_bytes.size() == exp.data.size(), $sformatf(
            "rx length %0d, expected %0d", rx_bytes.size(), exp.data.size()));
      check(rx_bytes == exp.data, "rx data");
    end
    check(rx_sof_ts_valid || ts_optional, "rx timestamp valid with sof");
    if (rx_sof_ts_valid) check_ts(rx_sof_ts, exp.sfd_ns - real'(RxLatency) / 65536.0, "rx");
  endtask

  // RECEIVE DRIVER
  task automatic rx_idle(input int cycles);
    repeat (cycles) begin
      @(negedge gmii_rx_clk);
      gmii_rx_dv <= 1'b0;
      gmii_rx_er <= 1'b0;
      gmii_rxd   <= '0;
    end
  endtask

  // Sends preamble, SFD and line bytes. The expected frame is queued at the
  // rising edge that samples the SFD byte, whose time is its timestamp.
  task automatic rx_send(input byte unsigned line[$], input int preamble, input int er_at,
                         input rx_expect_t exp, input bit expect_out);
    for (int i = 0; i < preamble; i++) begin
      @(negedge gmii_rx_clk);
      gmii_rx_dv <= 1'b1;
      gmii_rxd   <= 8'h55;
    end
    @(negedge gmii_rx_clk);
    gmii_rx_dv <= 1'b1;
    gmii_rxd   <= 8'hD5;
    @(posedge gmii_rx_clk);
    exp.sfd_ns = counter_ns($realtime);
    if (expect_out) begin
      rx_expected.push_back(exp);
      rx_cause_expected[cause_index(exp.cause)]++;
    end
    foreach (line[i]) begin
      @(negedge gmii_rx_clk);
      gmii_rxd   <= line[i];
      gmii_rx_er <= (i == er_at);
    end
    rx_idle(12);
  endtask

  function automatic void random_payload(ref byte unsigned data[$], input int length);
    data.delete();
    for (int i = 0; i < length; i++) data.push_back(8'($urandom));
  endfunction

  function automatic void append_fcs(ref byte unsigned line[$], input byte unsigned data[$]);
    logic [31:0] fcs = fcs_of(data);
    line = data;
    for (int i = 0; i < 4; i++) line.push_back(fcs[i*8+:8]);
  endfunction

  // kind: 0 good, 1 GMII error, 2 runt, 3 oversize, 4 FCS error
  task automatic rx_frame(input int kind, input int length, input bit expect_out,
                          input int preamble = -1);
    byte unsigned data[$];
    byte unsigned line[$];
    rx_expect_t exp;
    int er_at = -1;
    random_payload(data, length);
    append_fcs(line, data);
    exp.err = kind != 0;
    exp.check_data = 1'b1;
    exp.cause = '0;
    exp.data = data;
    case (kind)
      0: exp.cause.good = 1'b1;
      1: begin
        er_at = $urandom_range(length + 3);
        exp.cause.gmii_err = 1'b1;
      end
      2: exp.cause.runt = 1'b1;
      3: begin
        exp.cause.oversize = 1'b1;
        exp.data = data[0:MAX_FRAME_BYTES-1];
      end
      default: begin
        line[line.size()-1-$urandom_range(3)] ^= 8'h10;
        exp.cause.fcs_err = 1'b1;
      end
    endcase
    if (length < 0) begin
      // SFD with one to four bytes after it: all of them are taken as FCS
      exp.data.delete();
      exp.check_data = 1'b0;
    end
    rx_send(line, (preamble < 0) ? $urandom_range(7) : preamble, er_at, exp, expect_out);
  endtask

  // TRANSMIT SCOREBOARD
  typedef struct {
    byte unsigned data[$];
    bit           err;
  } tx_expect_t;

  tx_expect_t tx_expected[$];
  ts_t tx_ts_queue[$];
  int tx_frames_seen = 0;
  int tx_evt_frames = 0;
  int tx_evt_errored = 0;
  int tx_evt_underrun = 0;
  int tx_evt_reset_drop = 0;
  int tx_handed = 0;  // frames whose first word the MAC took
  int tx_handed_whole = 0;  // frames whose last word the MAC took
  typedef enum {
    CUT_NONE,
    CUT_UNDERRUN,
    CUT_RESET,
    CUT_CORE
  } cut_e;

  cut_e tx_cut = CUT_NONE;
  bit   tx_first_slot = 1'b0;
  int   tx_cuts_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tx_ts_bus.valid) tx_ts_queue.push_back(tx_ts_bus.ts);
      if (tx_evt.frame) tx_evt_frames++;
      if (tx_evt.errored) tx_evt_errored++;
      if (tx_evt.underrun) tx_evt_underrun++;
      if (tx_evt.reset_drop) tx_evt_reset_drop++;
      if (tx_bus.valid && tx_bus.ready && tx_bus.word.sof) tx_handed++;
      if (tx_bus.valid && tx_bus.ready && tx_bus.word.eof) tx_handed_whole++;
    end else begin
      tx_ts_queue.delete();
    end
  end

  realtime tx_edge;
  byte unsigned tx_wire[$];
  int tx_idle_run = 100;
  bit tx_active = 1'b0;
  real tx_sfd_ns;

  always @(posedge gmii_tx_clk) tx_edge = $realtime;

  always @(negedge gmii_tx_clk) begin
    if (gmii_tx_en) begin
      check(!gmii_tx_er, "tx_er never asserted");
      if (!tx_active) begin
        check(tx_idle_run >= 12, $sformatf("inter-frame gap of %0d bytes", tx_idle_run));
        tx_active = 1'b1;
        tx_wire.delete();
      end
      tx_wire.push_back(gmii_txd);
      if (tx_wire.size() == 8) tx_sfd_ns = counter_ns(tx_edge);
      tx_idle_run = 0;
    end else begin
      if (tx_active) begin
        tx_active = 1'b0;
        tx_frame_done();
      end
      tx_idle_run++;
    end
  end

  task automatic tx_frame_done();
    tx_expect_t exp;
    byte unsigned data[$];
    logic [31:0] fcs_seen;
    logic [31:0] fcs_good;
    bit preamble_ok = 1'b1;
    tx_frames_seen++;
    if (tx_wire.size() < 12) begin
      check(tx_cut != CUT_NONE, $sformatf("tx frame of %0d bytes", tx_wire.size()));
      return;
    end
    for (int i = 0; i < 7; i++) if (tx_wire[i] != 8'h55) preamble_ok = 1'b0;
    check(preamble_ok && tx_wire[7] == 8'hD5, "tx preamble and SFD");
    if (tx_ts_queue.size() != 0) begin
      check_ts(tx_ts_queue.pop_front(), tx_sfd_ns + real'(TxLatency) / 65536.0, "tx");
    end else begin
      check(tx_cut == CUT_RESET || tx_cut == CUT_CORE, "tx timestamp before the SFD");
    end
    if (tx_expected.size() == 0) begin
      check(tx_cut != CUT_NONE, "tx frame that was not queued");
      return;
    end
    exp = tx_expected.pop_front();

    // A transmit reset stops the frame where it is, with no FCS.
    if (tx_cut == CUT_RESET) begin
      data = tx_wire[8:tx_wire.size()-1];
      check(
          data.size() <= exp.data.size() + 4 && data[0:data.size()-5] == exp.data[0:data.size()-5],
          "tx frame cut by reset is a prefix");
      return;
    end

    data = tx_wire[8:tx_wire.size()-5];
    fcs_seen = {
      tx_wire[tx_wire.size()-1],
      tx_wire[tx_wire.size()-2],
      tx_wire[tx_wire.size()-3],
      tx_wire[tx_wire.size()-4]
    };
    fcs_good = fcs_of(data);
    if (tx_cut != CUT_NONE) begin
      check(data.size() < exp.data.size() && data == exp.data[0:data.size()-1],
            "cut tx frame is a prefix");
      check(fcs_seen == ~fcs_good, "cut tx frame has the complemented FCS");
      tx_cuts_seen++;
      if (tx_cut == CUT_CORE) tx_cut = CUT_NONE;
      return;
    end
    check(data == exp.data, $sformatf(
          "tx data (%0d bytes, expected %0d)", data.size(), exp.data.size()));
    check(fcs_seen == (exp.err ? ~fcs_good : fcs_good), "tx FCS");
  endtask

  // TRANSMIT DRIVER
  // One word every 16 core cycles, as the buffer reader's slots give them,
  // with an occasional missed slot.
  task automatic tx_queue(input int length, input bit err, input int stall_after);
    byte unsigned data[$];
    tx_expect_t exp;
    int words;
    int resets_at_start = core_resets;
    random_payload(data, length);
    exp.data = data;
    exp.err  = err;
    tx_expected.push_back(exp);
    words = (length + 7) / 8;
    for (int w = 0; w < words; w++) begin
      word_t word;
      word = '0;
      for (int i = 0; i < 8; i++) if (w * 8 + i < length) word.data[i*8+:8] = data[w*8+i];
      word.sof = w == 0;
      word.eof = w == words - 1;
      word.last_bytes = LAST_W'(length % 8);
      word.err = err && word.eof;
      if (w == stall_after) repeat (400) @(posedge clk);
      if (!(tx_first_slot && w == 0)) begin
        repeat ($urandom_range(15, ($urandom_range(9) == 0) ? 31 : 16)) @(posedge clk);
      end

      // a core reset ends the frame at the source too
      if (core_resets != resets_at_start) break;
      tx_bus.valid <= 1'b1;
      tx_bus.word  <= word;
      do @(posedge clk); while (!tx_bus.ready && core_resets == resets_at_start);
      tx_bus.valid <= 1'b0;
    end
  endtask

  // RECEIVE SINK
  bit rx_stall = 1'b0;

  always @(posedge clk) begin
    rx_bus.ready <= !rx_stall && ($urandom_range(3) != 0);
  end

  // RESTART AFTER A PORT RESET
  realtime rx_reset_end;
  bit rx_reset_seen = 1'b0;
  int rx_restart_cycles = 0;

  always @(posedge gmii_rx_rst_n) begin
    rx_reset_end  = $realtime;
    rx_reset_seen = rst_n;
  end

  // The flush is read inside the MAC to check the restart figure it documents.
  always @(posedge gmii_rx_clk) begin
    int cycles;
    if (rx_reset_seen && gmii_rx_rst_n && !u_dut.rx_wr_flush) begin
      cycles = int'(($realtime - rx_reset_end) / PortPeriod + 0.5);
      if (cycles > rx_restart_cycles) rx_restart_cycles = cycles;
      rx_reset_seen = 1'b0;
    end
  end

  // TIME BASE CHECKS
  task automatic check_time_reset();
    // first cycle after reset: zero, then one step per edge
    @(posedge clk);
    while (!rst_n) @(posedge clk);
    #0.1;
    check(time_bus.res == 64'd163840, $sformatf("res one edge after reset %0d", time_bus.res));
    check(time_bus.ptp.ns == 2 && time_bus.ptp.sec == 0, "ptp one edge after reset");
  endtask

  task automatic check_time_rate();
    res_t r0;
    res_t r1;
    ptp_time_t p0;
    ptp_time_t p1;
    real expect_res;
    @(posedge clk);
    #0.1;
    r0 = time_bus.res;
    p0 = time_bus.ptp;
    repeat (1000) @(posedge clk);
    #0.1;
    r1 = time_bus.res;
    p1 = time_bus.ptp;
    check(r1 - r0 == 64'd1000 * 163840, "residence counter, nominal rate");
    check(p1.ns - p0.ns == 2500, "PTP time, nominal rate");

    ctl.freq_adj = 32'sd1 << 30;  // +2^-10
    repeat (10) @(posedge clk);
    #0.1;
    r0 = time_bus.res;
    repeat (1024) @(posedge clk);
    #0.1;
    r1 = time_bus.res;
    expect_res = 1024.0 * 163840.0 * (1.0 + 1.0 / 1024.0);
    check(real'(r1 - r0) == expect_res, $sformatf(
          "residence counter with freq_adj: %0d, expected %.1f", r1 - r0, expect_res));
    ctl.freq_adj = 0;
    repeat (10) @(posedge clk);
  endtask

  task automatic check_time_set_slew();
    ptp_time_t start_time;
    ptp_time_t end_time;
    ptp_time_t last;
    real elapsed;
    real moved;
    bit backwards = 1'b0;
    int cycles = 0;

    // set close to a second so that pps and the sample pulse follow
    @(negedge clk);
    ctl.set = 1'b1;
    ctl.set_time = '{sec: 48'd41, ns: 32'd999_990_000};
    @(negedge clk);
    ctl.set = 1'b0;
    check(sts.acquired, "acquired after set");
    check(time_bus.ptp.sec == 41 && time_bus.ptp.ns == 999_990_000, "set value visible");

    // crossing
    wait (time_bus.ptp.sec == 42);
    #0.1;
    check(time_bus.ptp.ns < 3, "ns wraps exactly into the second");
    @(posedge clk);
    #0.1;
    check(pps && sample_pulse, "pps and sample pulse at the second");
    wait (!pps);
    check(time_bus.ptp.ns >= 200 && time_bus.ptp.ns < 206, $sformatf(
          "pps width, fell at ns %0d", time_bus.ptp.ns));
    wait (sample_pulse);
    check(time_bus.ptp.ns >= 1000 && time_bus.ptp.ns < 1006, $sformatf(
          "second sample pulse at ns %0d", time_bus.ptp.ns));

    // negative slew at the highest rate, time never runs back
    @(negedge clk);
    start_time = time_bus.ptp;
    ctl.slew = 1'b1;
    ctl.slew_offset = -32'sd1000;
    ctl.slew_rate = 16'hFFFF;
    @(negedge clk);
    ctl.slew = 1'b0;
    last = time_bus.ptp;
    while (sts.slewing || cycles < 4) begin
      @(negedge clk);
      if ({time_bus.ptp.sec, time_bus.ptp.ns} < {last.sec, last.ns}) backwards = 1'b1;
      last = time_bus.ptp;
      cycles++;
    end
    repeat (4) @(negedge clk);
    end_time = time_bus.ptp;
    elapsed = real'(cycles + 5) * CorePeriod;
    moved = (real'(end_time.sec) - real'(start_time.sec)) * 1e9 + real'(end_time.ns) - real'(start_time.ns);
    check(!backwards, "PTP time never moves back in a slew");
    check(moved - elapsed > -1000.0 - 1.0 && moved - elapsed < -1000.0 + 1.0, $sformatf(
          "slew of -1000 ns moved %.1f ns against %.1f ns elapsed", moved, elapsed));
    check(cycles > 390 && cycles < 410, $sformatf("slew took %0d cycles", cycles));
  endtask

  // Time expected j cycles after a set pulse, sampled at the falling edge: the set value
  // for two cycles, then one increment of 2.5 ns x (1 + freq_adj x 2^-40) per cycle.
  function automatic longint unsigned ns_after_set(input longint unsigned set_ns, input int j,
                                                   input logic signed [31:0] freq_adj);
    longint inc;
    inc = (longint'(5) <<< 47) + 640 * longint'(freq_adj);
    return (j < 2) ? set_ns : set_ns + longint'((longint'(j - 2) * inc) >>> 48);
  endfunction

  task automatic check_time_set_exact(input logic signed [31:0] freq_adj);
    int wrong = 0;
    longint unsigned want;
    ctl.freq_adj = freq_adj;
    repeat (10) @(negedge clk);
    ctl.set = 1'b1;
    ctl.set_time = '{sec: 48'd100, ns: 32'd1000};
    @(negedge clk);
    ctl.set = 1'b0;
    for (int j = 1; j <= 2000; j++) begin
      want = ns_after_set(1000, j, freq_adj);
      if (time_bus.ptp.sec != 48'd100 || time_bus.ptp.ns != 32'(want)) begin
        if (wrong < 5) begin
          $display("FAIL set exact, freq_adj %0d, cycle %0d after the set: %0d.%09d, expected 100.%09d",
                   freq_adj, j, time_bus.ptp.sec, time_bus.ptp.ns, want);
        end
        wrong++;
      end
      @(negedge clk);
    end
    check(wrong == 0, $sformatf("time after a set at freq_adj %0d off in %0d of 2000 cycles",
                                freq_adj, wrong));
    ctl.freq_adj = 0;
    repeat (10) @(negedge clk);
  endtask

  // The 48-bit seconds wrap to zero, with every cycle exact across the wrap.
  task automatic check_time_sec_wrap();
    int wrong = 0;
    bit wrapped = 1'b0;
    longint unsigned want;
    ptp_time_t want_time;
    @(negedge clk);
    ctl.set = 1'b1;
    ctl.set_time = '{sec: '1, ns: 32'd999_999_900};
    @(negedge clk);
    ctl.set = 1'b0;
    for (int j = 1; j <= 200; j++) begin
      want = ns_after_set(999_999_900, j, 0);
      want_time = (want >= 1_000_000_000) ? '{sec: '0, ns: 32'(want - 1_000_000_000)} :
          '{sec: '1, ns: 32'(want)};
      if (time_bus.ptp != want_time) begin
        if (wrong < 5) begin
          $display("FAIL seconds wrap, cycle %0d after the set: %0d.%09d, expected %0d.%09d", j,
                   time_bus.ptp.sec, time_bus.ptp.ns, want_time.sec, want_time.ns);
        end
        wrong++;
      end
      if (time_bus.ptp.sec == '0) wrapped = 1'b1;
      @(negedge clk);
    end
    check(wrapped && wrong == 0, $sformatf("48-bit seconds wrap, %0d cycles off", wrong));
  endtask

  // SEQUENCE
  int kinds[5] = '{0, 1, 2, 3, 4};

  task automatic wait_drained();
    int guard = 0;
    while ((rx_expected.size() != 0 || tx_expected.size() != 0) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    check(guard < 200000, "traffic drained");
    repeat (200) @(posedge clk);
  endtask

  task automatic rx_mixed(input int frames);
    for (int n = 0; n < frames; n++) begin
      int kind = ($urandom_range(3) == 0) ? kinds[$urandom_range(4)] : 0;
      int length;
      case (kind)
        2: length = $urandom_range(1, 59) - 4;
        3: length = MAX_FRAME_BYTES + $urandom_range(1, 40);
        default:
        length = $urandom_range(MIN_FRAME_BYTES, ($urandom_range(3) == 0) ? MAX_FRAME_BYTES : 200);
      endcase
      if (kind == 2 && length < 1) length = 1;
      rx_frame(kind, length, 1'b1);
    end
  endtask

  task automatic tx_mixed(input int frames);
    for (int n = 0; n < frames; n++) begin
      tx_queue($urandom_range(1, ($urandom_range(3) == 0) ? MAX_FRAME_BYTES : 200), $urandom_range(5
               ) == 0, -1);
    end
  endtask

  initial begin
    ctl = '0;
    ctl.pulse_width = 32'd200;
    ctl.sample_period = 32'd1000;
    tx_bus.valid = 1'b0;
    tx_bus.word = '0;
    tx_bus.act = '0;
    void'($urandom(7));

    // RESET
    repeat (6) @(posedge gmii_rx_clk);
    gmii_rx_rst_n <= 1'b1;
    @(posedge gmii_tx_clk);
    gmii_tx_rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    check_time_reset();
    repeat (100) @(posedge clk);
    check(!rx_in_reset && !tx_in_reset, "both sides out of reset");

    // TRAFFIC WITH PORT CLOCK OFFSETS
    fork
      rx_mixed(80);
      tx_mixed(60);
    join
    wait_drained();

    // OTHER OFFSET SIGNS
    rx_ppm = -100.0;
    tx_ppm = 100.0;
    fork
      rx_mixed(40);
      tx_mixed(30);
    join
    wait_drained();

    // OVERFLOW: the sink stalls for four frames of 300 bytes. The first one
    // fills the FIFO and ends early, the others are refused whole while its
    // end waits for room, and all four count as overflows.
    rx_stall = 1'b1;
    for (int n = 0; n < 4; n++) begin
      rx_expect_t   exp;
      byte unsigned data[$];
      byte unsigned line[$];
      random_payload(data, 300);
      append_fcs(line, data);
      exp.err = 1'b1;
      exp.check_data = 1'b0;
      exp.data = data;
      exp.cause = '0;
      exp.cause.overflow = 1'b1;
      rx_send(line, 7, -1, exp, n == 0);
      if (n != 0) rx_cause_expected[cause_index(exp.cause)]++;
    end
    rx_stall = 1'b0;
    wait_drained();
    rx_frame(0, 100, 1'b1);
    wait_drained();

    // RUNT STORM behind a stalled sink: the FIFO fills with one-word frames
    // and some frames go out without a timestamp, but none is lost or mixed up.
    rx_stall = 1'b1;
    ts_optional = 1'b1;
    for (int n = 0; n < 14; n++) rx_frame(2, $urandom_range(1, 4), 1'b1);
    repeat (50) @(posedge clk);
    rx_stall = 1'b0;
    wait_drained();
    ts_optional = 1'b0;
    rx_frame(0, 64, 1'b1);
    wait_drained();

    // PORT CLOSED: frame ignored whole
    rx_open = 1'b0;
    repeat (10) @(posedge clk);
    rx_frame(0, 100, 1'b0);
    rx_open = 1'b1;
    repeat (10) @(posedge clk);
    rx_frame(0, 100, 1'b1);
    wait_drained();

    // UNDERRUN: the reader stops for 1 us after three words
    tx_cut = CUT_UNDERRUN;
    tx_queue(400, 1'b0, 3);
    wait_drained();
    tx_cut = CUT_NONE;
    check(tx_cuts_seen == 1, "underrun frame ended with the complemented FCS");
    check(tx_evt_underrun == 1, $sformatf("one underrun counted, saw %0d", tx_evt_underrun));
    tx_queue(100, 1'b0, -1);
    wait_drained();

    // RECEIVE RESET IN MID-FRAME
    allow_cut = 1'b1;
    fork
      begin
        byte unsigned data[$];
        byte unsigned line[$];
        rx_expect_t   exp;
        random_payload(data, 500);
        append_fcs(line, data);
        rx_send(line, 7, -1, exp, 1'b0);
      end
      begin
        repeat (200) @(posedge gmii_rx_clk);
        gmii_rx_rst_n <= 1'b0;
        repeat (4) @(posedge gmii_rx_clk);
        gmii_rx_rst_n <= 1'b1;
      end
    join
    repeat (100) @(posedge clk);
    allow_cut = 1'b0;
    check(cut_frames == 1, $sformatf("receive reset cut one frame, saw %0d", cut_frames));
    rx_frame(0, 120, 1'b1);
    wait_drained();

    // RECEIVE RESET ON AN IDLE LINE, preamble 11 port cycles after it
    @(posedge gmii_rx_clk);
    gmii_rx_rst_n <= 1'b0;
    repeat (4) @(posedge gmii_rx_clk);
    gmii_rx_rst_n <= 1'b1;
    repeat (11) @(posedge gmii_rx_clk);
    rx_frame(0, 80, 1'b1, 7);
    wait_drained();

    // TRANSMIT RESET IN MID-FRAME, queued frames drain
    tx_cut = CUT_RESET;
    fork
      tx_queue(600, 1'b0, -1);
      begin
        wait (gmii_tx_en);
        repeat (100) @(posedge gmii_tx_clk);
        gmii_tx_rst_n <= 1'b0;
        fork
          tx_queue(300, 1'b0, -1);
          repeat (300) @(posedge gmii_tx_clk);
        join
        gmii_tx_rst_n <= 1'b1;
      end
    join
    repeat (100) @(posedge clk);
    tx_expected.delete();
    tx_cut = CUT_NONE;
    check(tx_frames_seen > 0, "frames sent");
    tx_queue(90, 1'b0, -1);
    wait_drained();

    // TRANSMIT RESET WITH WHOLE FRAMES IN THE FIFO: the frame cut on the wire, the one whole in
    // the FIFO and the one taken during the reset each count once as lost, and every frame handed
    // to the MAC so far counts once as sent or lost.
    begin
      int drops_before;
      int frames_before;
      int whole_before;
      drops_before = tx_evt_reset_drop;
      frames_before = tx_evt_frames;
      whole_before = tx_handed_whole;
      tx_cut = CUT_RESET;
      fork
        begin
          tx_queue(300, 1'b0, -1);
          tx_queue(64, 1'b0, -1);
          tx_queue(64, 1'b0, -1);
        end
        begin
          wait (tx_handed_whole == whole_before + 2);
          check(gmii_tx_en, "first frame still on the wire when the second is in the FIFO");
          @(posedge gmii_tx_clk);
          gmii_tx_rst_n <= 1'b0;
          repeat (300) @(posedge gmii_tx_clk);
          gmii_tx_rst_n <= 1'b1;
        end
      join
      repeat (100) @(posedge clk);
      tx_expected.delete();
      tx_cut = CUT_NONE;
      check(tx_evt_reset_drop - drops_before == 3 && tx_evt_frames == frames_before, $sformatf(
            "transmit reset with frames in the FIFO: %0d lost, %0d sent, expected 3 and 0",
            tx_evt_reset_drop - drops_before, tx_evt_frames - frames_before));
      check(tx_handed == tx_evt_frames + tx_evt_reset_drop, $sformatf(
            "%0d frames handed to the MAC, %0d sent and %0d lost", tx_handed, tx_evt_frames,
            tx_evt_reset_drop));
      tx_queue(90, 1'b0, -1);
      wait_drained();
    end

    // TRANSMIT RESET ON AN IDLE LINE: a frame offered once the reset state
    // has crossed (one port cycle and three core cycles) is sent whole
    @(posedge gmii_tx_clk);
    gmii_tx_rst_n <= 1'b0;
    repeat (4) @(posedge gmii_tx_clk);
    gmii_tx_rst_n <= 1'b1;
    @(posedge gmii_tx_clk);
    repeat (3) @(posedge clk);
    tx_first_slot = 1'b1;
    tx_queue(90, 1'b0, -1);
    tx_first_slot = 1'b0;
    wait_drained();
    check(tx_handed == tx_evt_frames + tx_evt_reset_drop, $sformatf(
          "before the core reset: %0d frames handed to the MAC, %0d sent and %0d lost", tx_handed,
          tx_evt_frames, tx_evt_reset_drop));

    // CORE RESET IN MID-FRAME ON BOTH PATHS
    tx_cut = CUT_CORE;
    tx_cuts_seen = 0;
    allow_cut = 1'b1;
    fork
      tx_queue(800, 1'b0, -1);
      begin
        byte unsigned data[$];
        byte unsigned line[$];
        rx_expect_t   exp;
        random_payload(data, 800);
        append_fcs(line, data);
        rx_send(line, 7, -1, exp, 1'b0);
      end
      begin
        wait (gmii_tx_en);
        repeat (400) @(posedge clk);
        rst_n <= 1'b0;
        repeat (8) @(posedge clk);
        rst_n <= 1'b1;

        // a frame offered in the first cycle after the core reset is sent whole
        @(posedge clk);
        tx_first_slot = 1'b1;
        tx_queue(70, 1'b0, -1);
        tx_first_slot = 1'b0;
      end
    join
    repeat (200) @(posedge clk);
    rx_expected.delete();
    check(tx_cut == CUT_NONE && tx_cuts_seen == 1,
          "core reset ended the frame with the complemented FCS");
    tx_cut = CUT_NONE;
    allow_cut = 1'b0;
    rx_frame(0, 70, 1'b1);
    wait_drained();

    // TIME BASE: RATE, SET, WRAP, PULSES, SLEW, EXACT SET, SECONDS WRAP
    // These move the counters away from the simulation time, so they come last.
    check_time_rate();
    check_time_set_slew();
    check_time_set_exact(0);
    check_time_set_exact(32'sd12345);
    check_time_set_exact(-32'sd124_076_833);
    check_time_set_exact(32'sh7FFF_FFFF);
    check_time_sec_wrap();

    // EVENT COUNTS
    for (int i = 0; i < 6; i++) begin
      check(rx_cause_seen[i] == rx_cause_expected[i], $sformatf(
            "rx_evt bit %0d counted %0d, expected %0d", i, rx_cause_seen[i], rx_cause_expected[i]));
    end
    check(tx_evt_errored >= 1, "errored frames counted");
    $display("receive frames %0d, transmit frames %0d", rx_frames_seen, tx_frames_seen);
    check(rx_restart_cycles <= 18, $sformatf(
          "receive flush ends %0d port cycles after its reset", rx_restart_cycles));
    $display("residence timestamp error %.3f to %.3f ns", res_err_min, res_err_max);
    $display("PTP timestamp error %.3f to %.3f ns", ptp_err_min, ptp_err_max);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb: %0d checks failed", failed);
    $finish;
  end

  initial begin
    #5ms;
    $display("FAIL: watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $error("tb: watchdog");
    $finish;
  end

endmodule
