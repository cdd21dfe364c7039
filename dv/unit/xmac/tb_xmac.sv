`timescale 1ns / 1fs

module tb;
  import rsp_pkg::*;

  // SETTINGS
  localparam real CorePeriod = 2.5;
  localparam real PortPeriod = 6.4;
  localparam real LaneTime = 0.8;
  // The synchronizer gives +-1.25 ns. A transmit time is extrapolated over up
  // to 111.2 ns from the event, which adds the port clock offset times that.
  localparam real ResLimit = 1.25 + 0.0112;
  localparam real PtpLimit = ResLimit + 1.0;
  localparam int RxLatency = 32'sd3 * 65536 + 32768;  // 3.5 ns
  localparam int TxLatency = -(32'sd2 * 65536) - 16384;  // -2.25 ns
  localparam int MinIdle = 5;

  real  rx_ppm = 87.0;
  real  tx_ppm = -93.0;

  // CLOCKS AND RESETS
  logic clk = 1'b0;
  logic xgmii_rx_clk = 1'b0;
  logic xgmii_tx_clk = 1'b0;
  logic rst_n = 1'b0;
  logic xgmii_rx_rst_n = 1'b0;
  logic xgmii_tx_rst_n = 1'b0;

  initial begin
    #0.31;
    forever #(CorePeriod / 2) clk = ~clk;
  end

  initial begin
    #1.07;
    forever #(PortPeriod * (1.0 + rx_ppm * 1e-6) / 2) xgmii_rx_clk = ~xgmii_rx_clk;
  end

  initial begin
    #3.3;
    forever #(PortPeriod * (1.0 + tx_ppm * 1e-6) / 2) xgmii_tx_clk = ~xgmii_tx_clk;
  end

  rsp_unit_watchdog #(.CYCLES(4_000_000)) u_watchdog (.clk(clk));

  // DUT
  logic [XGMII_W-1:0] xgmii_rxd = {XGMII_LANES{XGMII_IDLE}};
  logic [XGMII_LANES-1:0] xgmii_rxc = '1;
  logic [XGMII_W-1:0] xgmii_txd;
  logic [XGMII_LANES-1:0] xgmii_txc;
  logic rx_open = 1'b1;
  logic selected = 1'b1;
  logic rx_in_reset;
  logic tx_in_reset;
  logic idle;
  tx_level_t tx_level;
  cfg_time_port_t tcfg;
  mac_rx_evt_t rx_evt;
  mac_tx_evt_t tx_evt;
  xmac_status_t status;
  xmac_evt_t xevt;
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

  rsp_xmac u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .xgmii_rx_clk  (xgmii_rx_clk),
      .xgmii_rx_rst_n(xgmii_rx_rst_n),
      .xgmii_rxd     (xgmii_rxd),
      .xgmii_rxc     (xgmii_rxc),
      .xgmii_tx_clk  (xgmii_tx_clk),
      .xgmii_tx_rst_n(xgmii_tx_rst_n),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .rx_open       (rx_open),
      .time_i        (time_bus),
      .tcfg          (tcfg),
      .rx_o          (rx_bus),
      .rx_ts_o       (rx_ts_bus),
      .tx_i          (tx_bus),
      .tx_ts_o       (tx_ts_bus),
      .rx_evt        (rx_evt),
      .tx_evt        (tx_evt),
      .rx_in_reset   (rx_in_reset),
      .tx_in_reset   (tx_in_reset),
      .tx_level      (tx_level),
      .selected      (selected),
      .idle          (idle),
      .status        (status),
      .xevt          (xevt)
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
  // Plain MSB-first CRC-32 on bit-reversed bytes, one byte at a time.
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
  realtime reset_edge = 0;

  always @(posedge clk) begin
    if (!rst_n) reset_edge = $realtime;
  end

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

  function automatic void random_payload(ref byte unsigned data[$], input int length);
    data.delete();
    for (int i = 0; i < length; i++) data.push_back(8'($urandom));
  endfunction

  // RECEIVE DRIVER
  // Frames are written as a stream of lanes and cut into words, so a start
  // can follow a terminate in the same word. The SFD's word carries the
  // frame's number, and the rising edge that samples it gives its time.
  typedef struct {
    logic [XGMII_W-1:0]     data;
    logic [XGMII_LANES-1:0] ctrl;
    int                     sfd_lane;
    int                     serial;
  } rx_word_t;

  rx_word_t rx_words[$];
  rx_word_t rx_part;
  int rx_part_lanes = 0;
  int rx_serial = 0;
  real rx_sfd_at[int];
  logic [7:0] rx_fill_code = 8'h00;  // fault sequences on an empty line, 0 for idle

  function automatic void rx_lane(input logic ctrl, input logic [7:0] value, input int sfd_of);
    if (rx_part_lanes == 0) begin
      rx_part.data = '0;
      rx_part.ctrl = '0;
      rx_part.sfd_lane = -1;
      rx_part.serial = -1;
    end
    rx_part.data[8*rx_part_lanes+:8] = value;
    rx_part.ctrl[rx_part_lanes] = ctrl;
    if (sfd_of >= 0) begin
      rx_part.sfd_lane = rx_part_lanes;
      rx_part.serial   = sfd_of;
    end
    rx_part_lanes++;
    if (rx_part_lanes == XGMII_LANES) begin
      rx_words.push_back(rx_part);
      rx_part_lanes = 0;
    end
  endfunction

  function automatic void rx_idles(input int count);
    repeat (count) rx_lane(1'b1, XGMII_IDLE, -1);
  endfunction

  function automatic void rx_align(input int lane);
    while (rx_part_lanes != lane) rx_idles(1);
  endfunction

  task automatic rx_flush();
    if (rx_part_lanes != 0) rx_align(0);
    while (rx_words.size() != 0) @(negedge xgmii_rx_clk);
  endtask

  task automatic rx_throttle();
    while (rx_words.size() > 6) @(negedge xgmii_rx_clk);
  endtask

  int rx_pending_sfd = -1;
  int rx_pending_lane = 0;

  always @(negedge xgmii_rx_clk) begin
    rx_word_t w;
    if (rx_words.size() != 0) begin
      w = rx_words.pop_front();
      xgmii_rxd <= w.data;
      xgmii_rxc <= w.ctrl;
      rx_pending_sfd  = w.serial;
      rx_pending_lane = w.sfd_lane;
    end else if (rx_fill_code != 0) begin
      xgmii_rxd <= {2{rx_fill_code, 16'h0000, XGMII_SEQUENCE}};
      xgmii_rxc <= 8'h11;
      rx_pending_sfd = -1;
    end else begin
      xgmii_rxd <= {XGMII_LANES{XGMII_IDLE}};
      xgmii_rxc <= '1;
      rx_pending_sfd = -1;
    end
  end

  always @(posedge xgmii_rx_clk) begin
    if (rx_pending_sfd >= 0) begin
      rx_sfd_at[rx_pending_sfd] = counter_ns($realtime) + rx_pending_lane * LaneTime;
      rx_pending_sfd = -1;
    end
  end

  // RECEIVE SCOREBOARD
  typedef struct {
    byte unsigned data[$];
    bit           err;
    mac_rx_evt_t  cause;
    bit           check_data;
    int           serial;
  } rx_expect_t;

  rx_expect_t rx_expected[$];
  int rx_cause_expected[6];
  int rx_cause_seen[6];
  int rx_frames_seen = 0;
  bit allow_cut = 1'b0;
  int cut_frames = 0;
  byte unsigned rx_bytes[$];
  ts_t rx_sof_ts;
  bit rx_sof_ts_valid;
  bit rx_in_frame = 1'b0;
  int rx_lane_starts[2];

  function automatic int cause_index(input mac_rx_evt_t cause);
    for (int i = 0; i < 6; i++) if (cause[i]) return i;
    return -1;
  endfunction

  always @(posedge clk) begin
    if (rst_n && rx_evt != '0) begin
      check($countones(rx_evt) == 1, "rx_evt has one bit");
      if (cause_index(rx_evt) >= 0) rx_cause_seen[cause_index(rx_evt)]++;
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
        if ($test$plusargs("trace")) begin
          $display("%0t rx out %0d bytes err %0b", $realtime, rx_bytes.size(), w.err);
        end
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
    check(err == exp.err, $sformatf("rx frame %0d err %0b, expected %0b", exp.serial, err, exp.err
          ));
    if (exp.check_data) begin
      check(rx_bytes.size() == exp.data.size(), $sformatf(
            "rx frame %0d length %0d, expected %0d", exp.serial, rx_bytes.size(), exp.data.size()));
      check(rx_bytes == exp.data, $sformatf("rx frame %0d data", exp.serial));
    end
    check(rx_sof_ts_valid, "rx timestamp valid with sof");
    check(rx_sfd_at.exists(exp.serial), "rx SFD edge recorded");
    if (rx_sof_ts_valid && rx_sfd_at.exists(exp.serial)) begin
      check_ts(rx_sof_ts, rx_sfd_at[exp.serial] - real'(RxLatency) / 65536.0, "rx");
    end
  endtask

  // kind: 0 good, 1 error character, 2 runt, 3 oversize, 4 FCS error,
  // 5 fault sequence inside the frame, 6 one to four bytes after the SFD,
  // 7 bad preamble (ignored)
  task automatic rx_frame(input int kind, input int length, input int lane, input int gap,
                          input bit expect_out = 1'b1);
    byte unsigned data[$];
    byte unsigned line[$];
    logic [31:0] fcs;
    rx_expect_t exp;
    int serial = rx_serial++;
    int error_at = -1;
    int fault_at = -1;
    random_payload(data, length);
    line = data;
    fcs  = fcs_of(data);
    for (int i = 0; i < 4; i++) line.push_back(fcs[i*8+:8]);
    exp.serial = serial;
    exp.err = kind != 0;
    exp.check_data = 1'b1;
    exp.cause = '0;
    exp.data = data;
    case (kind)
      0: exp.cause.good = 1'b1;
      1: begin
        error_at = $urandom_range(line.size() - 1);
        exp.cause.gmii_err = 1'b1;
        exp.check_data = 1'b0;
      end
      2: exp.cause.runt = 1'b1;
      3: begin
        exp.cause.oversize = 1'b1;
        exp.data = data[0:MAX_FRAME_BYTES-1];
      end
      4: begin
        line[line.size()-1-$urandom_range(3)] ^= 8'h10;
        exp.cause.fcs_err = 1'b1;
      end
      5: begin
        fault_at = 8 + $urandom_range(length - 8);
        exp.cause.gmii_err = 1'b1;
        exp.check_data = 1'b0;
      end
      6: begin
        line = line[0:length-1];
        exp.cause.runt = 1'b1;
        exp.check_data = 1'b0;
      end
      default: ;
    endcase
    if ($test$plusargs("trace")) begin
      $display("%0t rx frame %0d kind %0d length %0d lane %0d gap %0d", $realtime, serial, kind,
               length, lane, gap);
    end
    rx_throttle();
    rx_align(lane);
    // An error ends the frame in the receiver before its last lanes are written.
    if (kind != 7 && expect_out) begin
      rx_expected.push_back(exp);
      rx_cause_expected[cause_index(exp.cause)]++;
      rx_lane_starts[lane/4]++;
    end
    rx_lane(1'b1, XGMII_START, -1);
    for (int i = 0; i < 6; i++) rx_lane(1'b0, (kind == 7 && i == 3) ? 8'h57 : 8'h55, -1);
    rx_lane(1'b0, 8'hD5, (kind == 7 || !expect_out) ? -1 : serial);
    foreach (line[i]) begin
      if (fault_at >= 0 && i >= fault_at && (rx_part_lanes % 4) == 0) begin
        rx_lane(1'b1, XGMII_SEQUENCE, -1);
        rx_lane(1'b0, 8'h00, -1);
        rx_lane(1'b0, 8'h00, -1);
        rx_lane(1'b0, 8'h01, -1);
        fault_at = -1;
      end
      if (i == error_at) rx_lane(1'b1, XGMII_ERROR, -1);
      else rx_lane(1'b0, line[i], -1);
      if ((i % 8) == 7) rx_throttle();
    end
    rx_lane(1'b1, XGMII_TERMINATE, -1);
    rx_idles(gap);
  endtask

  task automatic rx_mixed(input int frames);
    int kinds[7] = '{1, 2, 3, 4, 5, 6, 7};
    for (int n = 0; n < frames; n++) begin
      int kind = ($urandom_range(3) == 0) ? kinds[$urandom_range(6)] : 0;
      int length;
      case (kind)
        2: length = $urandom_range(1, 59);
        3: length = MAX_FRAME_BYTES + $urandom_range(1, 40);
        6: length = $urandom_range(0, 4);
        default:
        length = $urandom_range(MIN_FRAME_BYTES, ($urandom_range(3) == 0) ? MAX_FRAME_BYTES : 200);
      endcase
      rx_frame(kind, length, 4 * $urandom_range(1), MinIdle + $urandom_range(
               ($urandom_range(3) == 0) ? 40 : 8));
    end
    // The last word is completed at once, or its terminate waits behind idle words.
    rx_align(0);
  endtask

  // RECEIVE SINK
  bit rx_stall = 1'b0;

  always @(posedge clk) begin
    rx_bus.ready <= !rx_stall && ($urandom_range(3) != 0);
  end

  // TRANSMIT MONITOR
  // The output word is read between edges. Every start is checked for its
  // lane, the gap behind the last terminate and, for a timed frame, the
  // cycles since its event.
  typedef struct {
    byte unsigned data[$];
    bit           err;
    bit           timed;
  } tx_expect_t;

  tx_expect_t tx_expected[$];
  ts_t tx_ts_queue[$];
  int tx_frames_seen = 0;
  int tx_evt_frames = 0;
  int tx_evt_errored = 0;
  int tx_evt_underrun = 0;
  int tx_evt_reset_drop = 0;
  int tx_drained = 0;
  int tx_unselected = 0;  // drained while not selected, counted nowhere
  int tx_handed = 0;
  int local_entries = 0;
  int remote_entries = 0;
  real drained_first_ns = 0;
  real drained_last_ns = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tx_ts_bus.valid) tx_ts_queue.push_back(tx_ts_bus.ts);
      if (tx_evt.frame) tx_evt_frames++;
      if (tx_evt.errored) tx_evt_errored++;
      if (tx_evt.underrun) tx_evt_underrun++;
      if (tx_evt.reset_drop) tx_evt_reset_drop++;
      if (xevt.local_fault) local_entries++;
      if (xevt.remote_fault) remote_entries++;
      if (xevt.tx_drained) begin
        if (tx_drained == 0) drained_first_ns = $realtime;
        drained_last_ns = $realtime;
        tx_drained++;
      end
      if (tx_bus.valid && tx_bus.ready && tx_bus.word.sof) tx_handed++;
    end else begin
      tx_ts_queue.delete();
    end
  end

  int tx_cycle = 0;
  int timed_events[$];
  realtime tx_edge;

  always @(posedge xgmii_tx_clk) begin
    tx_cycle++;
    tx_edge = $realtime;
    if (u_dut.u_tx.timed_event) timed_events.push_back(tx_cycle);
  end

  typedef enum {
    CUT_NONE,
    CUT_UNDERRUN,
    CUT_RESET,
    CUT_FAULT
  } cut_e;

  cut_e tx_cut = CUT_NONE;
  bit tx_in_frame = 1'b0;
  byte unsigned tx_wire[$];
  int tx_gap = 100;  // terminate and control lanes since it
  bit tx_burst = 1'b0;
  int burst_gaps = 0;
  int burst_gap_sum = 0;
  int gap_min = 100;
  int gap_max = 0;
  int tx_lane_starts[2];
  int tx_start_cycle;
  real tx_sfd_ns;
  int tx_cuts_seen = 0;
  int rf_words = 0;
  int other_words = 0;
  int idle_words = 0;

  bit tx_reset_seen = 1'b0;

  always @(posedge xgmii_tx_clk) tx_reset_seen <= !xgmii_tx_rst_n;

  always @(negedge xgmii_tx_clk) begin
    if (tx_reset_seen) begin
      check(xgmii_txd == {XGMII_LANES{XGMII_IDLE}} && xgmii_txc == '1,
            "idle during transmit reset");
      if (tx_in_frame) begin
        tx_in_frame = 1'b0;
        tx_cut_done();
      end
    end else begin
      if (xgmii_txc == 8'h11 && xgmii_txd == {2{8'h02, 16'h0000, XGMII_SEQUENCE}}) rf_words++;
      else if (xgmii_txc == '1 && xgmii_txd == {XGMII_LANES{XGMII_IDLE}}) idle_words++;
      else other_words++;
      for (int i = 0; i < XGMII_LANES; i++) begin
        tx_lane_in(xgmii_txc[i], xgmii_txd[8*i+:8], i);
      end
    end
  end

  task automatic tx_lane_in(input logic ctrl, input logic [7:0] value, input int lane);
    if (!tx_in_frame) begin
      if (ctrl && value == XGMII_START) begin
        check(lane == 0 || lane == 4, $sformatf("tx start in lane %0d", lane));
        check(tx_gap >= MinIdle + 1, $sformatf("tx gap of %0d lanes", tx_gap));
        if (tx_burst && tx_gap < 100) begin
          burst_gaps++;
          burst_gap_sum += tx_gap;
          if (tx_gap < gap_min) gap_min = tx_gap;
          if (tx_gap > gap_max) gap_max = tx_gap;
        end
        tx_lane_starts[lane/4]++;
        tx_in_frame = 1'b1;
        tx_start_cycle = tx_cycle;
        tx_wire.delete();
        tx_wire.push_back(value);
      end else if (ctrl && value == XGMII_TERMINATE) begin
        check(1'b0, "tx terminate outside a frame");
      end else if (tx_gap < 100) begin
        tx_gap++;
      end
    end else if (ctrl && value == XGMII_TERMINATE) begin
      tx_in_frame = 1'b0;
      tx_gap = 1;
      tx_frame_done();
    end else if (ctrl) begin
      tx_in_frame = 1'b0;
      tx_gap = 100;
      tx_cut_done();
    end else begin
      tx_wire.push_back(value);
      if (tx_wire.size() == 8) tx_sfd_ns = counter_ns(tx_edge) + lane * LaneTime;
    end
  endtask

  function automatic bit tx_preamble_ok();
    if (tx_wire.size() < 8 || tx_wire[7] != 8'hD5) return 1'b0;
    for (int i = 1; i < 7; i++) if (tx_wire[i] != 8'h55) return 1'b0;
    return 1'b1;
  endfunction

  // A frame cut by a fault or a transmit reset shows no terminate.
  task automatic tx_cut_done();
    tx_expect_t exp;
    check(tx_cut == CUT_FAULT || tx_cut == CUT_RESET, "tx frame without terminate");
    tx_cuts_seen++;
    if (tx_expected.size() != 0) exp = tx_expected.pop_front();
    if (tx_cut == CUT_FAULT && tx_ts_queue.size() != 0) void'(tx_ts_queue.pop_front());
  endtask

  task automatic tx_frame_done();
    tx_expect_t exp;
    byte unsigned data[$];
    logic [31:0] fcs_seen;
    logic [31:0] fcs_good;
    tx_frames_seen++;
    check(tx_preamble_ok() && tx_wire.size() >= 12, "tx preamble and SFD");
    if (tx_wire.size() < 12) return;
    if (tx_ts_queue.size() != 0) begin
      check_ts(tx_ts_queue.pop_front(), tx_sfd_ns + real'(TxLatency) / 65536.0, "tx");
    end else begin
      check(1'b0, "tx timestamp before the SFD");
    end
    if (tx_expected.size() == 0) begin
      check(1'b0, "tx frame that was not queued");
      return;
    end
    exp = tx_expected.pop_front();
    if (exp.timed) begin
      check(timed_events.size() != 0, "timed frame has its event");
      if (timed_events.size() != 0) begin
        int delay = tx_start_cycle - timed_events.pop_front();
        check(delay == XGMII_START_DELAY, $sformatf("timed start %0d cycles after its event", delay
              ));
      end
    end
    data = tx_wire[8:tx_wire.size()-5];
    fcs_seen = {
      tx_wire[tx_wire.size()-1],
      tx_wire[tx_wire.size()-2],
      tx_wire[tx_wire.size()-3],
      tx_wire[tx_wire.size()-4]
    };
    fcs_good = fcs_of(data);
    if (tx_cut == CUT_UNDERRUN) begin
      check(data.size() < exp.data.size() && data == exp.data[0:data.size()-1],
            "underrun frame is a prefix");
      check(fcs_seen == ~fcs_good, "underrun frame has the complemented FCS");
      tx_cut = CUT_NONE;
      tx_cuts_seen++;
      return;
    end
    check(data == exp.data, $sformatf(
          "tx data (%0d bytes, expected %0d)", data.size(), exp.data.size()));
    check(fcs_seen == (exp.err ? ~fcs_good : fcs_good), "tx FCS");
  endtask

  // TRANSMIT DRIVER
  int tx_stall_after = -1;

  task automatic tx_queue(input int length, input bit err, input bit timed, input bit gaps,
                          input bit expect_out = 1'b1);
    byte unsigned data[$];
    tx_expect_t exp;
    int words;
    random_payload(data, length);
    exp.data  = data;
    exp.err   = err;
    exp.timed = timed;
    if (expect_out) tx_expected.push_back(exp);
    words = (length + 7) / 8;

    // Driven and checked between edges, so both simulators see the same handshake.
    @(negedge clk);
    for (int w = 0; w < words; w++) begin
      word_t word;
      word = '0;
      for (int i = 0; i < 8; i++) if (w * 8 + i < length) word.data[i*8+:8] = data[w*8+i];
      word.sof = w == 0;
      word.eof = w == words - 1;
      word.last_bytes = LAST_W'(length % 8);
      word.err = err && word.eof;
      if (w == tx_stall_after || gaps) begin
        tx_bus.valid = 1'b0;
        repeat (w == tx_stall_after ? 200 : $urandom_range(2)) @(negedge clk);
        if (w == tx_stall_after) tx_stall_after = -1;
      end
      tx_bus.valid = 1'b1;
      tx_bus.word = word;
      tx_bus.act = '0;
      tx_bus.act.ptp_event = timed && w == 0;
      while (!tx_bus.ready) @(negedge clk);
      @(negedge clk);
    end
    tx_bus.valid = 1'b0;
  endtask

  task automatic tx_mixed(input int frames, input bit gaps);
    for (int n = 0; n < frames; n++) begin
      tx_queue($urandom_range(MIN_FRAME_BYTES, ($urandom_range(3) == 0) ? MAX_FRAME_BYTES : 200),
               $urandom_range(7) == 0, $urandom_range(5) == 0, gaps);
    end
  endtask

  task automatic wait_quiet();
    rx_flush();
    repeat (200) @(posedge clk);
    wait (idle);
    repeat (20) @(posedge clk);
  endtask

  // TESTS
  initial begin
    int  seed;
    int  frames_before;
    int  drained_before;
    int  handed_before;
    real expect_span;
    ctl = '0;
    ctl.pulse_width = 32'd200;
    ctl.sample_period = 32'd1000;
    tx_bus.valid = 1'b0;
    tx_bus.word = '0;
    tx_bus.act = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 11;
    void'($urandom(seed));

    // RESET
    repeat (6) @(posedge xgmii_rx_clk);
    xgmii_rx_rst_n <= 1'b1;
    @(posedge xgmii_tx_clk);
    xgmii_tx_rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (100) @(posedge clk);
    check(!rx_in_reset && !tx_in_reset, "both sides out of reset");
    check(idle, "idle after reset");

    // TRAFFIC WITH PORT CLOCK OFFSETS
    fork
      rx_mixed(90);
      tx_mixed(60, 1'b1);
      begin
        repeat (400) @(posedge clk);
        check(!idle, "not idle with frames in flight");
      end
    join
    wait_quiet();

    rx_ppm = -100.0;
    tx_ppm = 100.0;
    fork
      rx_mixed(50);
      tx_mixed(40, 1'b1);
    join
    wait_quiet();

    // SHORT GAPS
    // Below the five idle lanes a transmitter keeps, as idle deletion on the
    // link can give, down to a start in lane 4 behind a terminate in lane 3.
    for (int n = 0; n < 30; n++) begin
      rx_frame(0, $urandom_range(MIN_FRAME_BYTES, 120), 4 * $urandom_range(1), $urandom_range(4));
    end
    rx_align(0);
    wait_quiet();

    // LINE RATE AND DEFICIT IDLE COUNT
    // Frames back to back from a source faster than the line.
    tx_burst = 1'b1;
    for (int n = 0; n < 120; n++) tx_queue($urandom_range(MIN_FRAME_BYTES, 300), 1'b0, 1'b0, 1'b0);
    wait_quiet();
    tx_burst = 1'b0;
    check(burst_gaps >= 110, $sformatf("%0d back-to-back gaps", burst_gaps));
    check(burst_gap_sum >= 12 * burst_gaps - 3 && burst_gap_sum <= 12 * burst_gaps + 3, $sformatf(
          "%0d gaps of %0d lanes in all", burst_gaps, burst_gap_sum));
    check(gap_min >= 9 && gap_max <= 15, $sformatf("gaps from %0d to %0d lanes", gap_min, gap_max));
    check(tx_lane_starts[0] > 20 && tx_lane_starts[1] > 20, "starts in both lanes");

    // TIMED STARTS
    for (int n = 0; n < 12; n++) begin
      tx_queue($urandom_range(MIN_FRAME_BYTES, 200), 1'b0, n % 2 == 0, 1'b0);
    end
    wait_quiet();
    check(timed_events.size() == 0, "every timed event has its frame");

    // UNDERRUN AND ERRORED FRAMES
    frames_before = tx_evt_underrun;
    tx_cut = CUT_UNDERRUN;
    tx_stall_after = 4;
    tx_queue(400, 1'b0, 1'b0, 1'b0);
    wait_quiet();
    check(tx_cut == CUT_NONE, "underrun frame seen");
    check(tx_evt_underrun == frames_before + 1, "underrun counted");
    frames_before = tx_evt_errored;
    tx_queue(100, 1'b1, 1'b0, 1'b0);
    wait_quiet();
    check(tx_evt_errored == frames_before + 1, "errored frame counted");

    // LOCAL FAULT
    // A long frame is on the wire when the fault arrives and is cut. The
    // frames behind it are drained at line rate with their start events.
    frames_before = tx_evt_frames;
    handed_before = tx_handed;
    tx_cut = CUT_FAULT;
    fork
      tx_queue(1500, 1'b0, 1'b0, 1'b0, 1'b0);
      begin
        wait (u_dut.u_tx.token_3.kind == 2'd1);
        repeat (20) @(posedge xgmii_rx_clk);
        rx_fill_code = 8'h01;
      end
    join
    wait (status.local_fault);
    repeat (10) @(posedge clk);
    check(local_entries == 1, "one local fault entry");
    for (int n = 0; n < 20; n++) tx_queue(200, 1'b0, 1'b0, 1'b0, 1'b0);
    repeat (600) @(posedge clk);
    // From the end of the cut frame to the end of the last drained one, within
    // the deficit idle count's three lanes and the event synchronizers.
    expect_span = 20 * (200 + FCS_BYTES + 8 + 12) * LaneTime * (1.0 + tx_ppm * 1e-6);
    check(
        drained_last_ns - drained_first_ns >= expect_span - PortPeriod - 2 * CorePeriod &&
              drained_last_ns - drained_first_ns <= expect_span + PortPeriod + 2 * CorePeriod,
        $sformatf(
        "drain took %.1f ns, line rate %.1f ns", drained_last_ns - drained_first_ns, expect_span));
    for (int n = 0; n < 2; n++) tx_queue(200, 1'b0, 1'b1, 1'b0, 1'b0);
    repeat (200) @(posedge clk);
    check(tx_drained == 23, $sformatf("%0d frames drained, expected 23", tx_drained));
    check(tx_evt_frames == frames_before, "drained frames are not sent");
    check(tx_cuts_seen >= 1, "frame cut by the fault");
    check(rf_words > 300 && other_words > 0, "remote fault sent during local fault");
    check(tx_ts_queue.size() == 22, $sformatf(
          "%0d start events of drained frames", tx_ts_queue.size()));
    tx_ts_queue.delete();
    timed_events.delete();
    rx_fill_code = 8'h00;
    wait (!status.local_fault);
    tx_cut = CUT_NONE;
    repeat (100) @(posedge clk);
    tx_mixed(6, 1'b0);
    wait_quiet();

    // REMOTE FAULT
    // The transmitter sends idle, drains and takes up the next frame after.
    drained_before = tx_drained;
    rx_fill_code   = 8'h02;
    wait (status.remote_fault);
    repeat (10) @(posedge clk);
    check(remote_entries == 1, "one remote fault entry");
    idle_words  = 0;
    other_words = 0;
    for (int n = 0; n < 8; n++) tx_queue(100, 1'b0, 1'b0, 1'b0, 1'b0);
    repeat (300) @(posedge clk);
    check(tx_drained == drained_before + 8, "frames drained during remote fault");
    check(other_words == 0 && idle_words > 100, "idle sent during remote fault");
    tx_ts_queue.delete();
    rx_fill_code = 8'h00;
    wait (!status.remote_fault);
    rx_mixed(10);
    tx_mixed(6, 1'b0);
    wait_quiet();

    // NOT SELECTED
    // No frame is taken, the line stays idle and nothing is counted.
    drained_before = tx_drained;
    selected = 1'b0;
    repeat (20) @(posedge clk);
    idle_words = 0;
    other_words = 0;
    frames_before = rx_frames_seen;
    for (int n = 0; n < 4; n++) rx_frame(0, 100, 0, 12, 1'b0);
    rx_align(0);
    for (int n = 0; n < 4; n++) tx_queue(100, 1'b0, 1'b0, 1'b0, 1'b0);
    tx_unselected += 4;
    wait_quiet();
    check(rx_frames_seen == frames_before, "no frame taken while not selected");
    check(other_words == 0, "idle while not selected");
    check(tx_drained == drained_before, "nothing counted while not selected");
    tx_ts_queue.delete();
    selected = 1'b1;
    repeat (20) @(posedge clk);

    // OVERFLOW
    // The sink stalls for four frames. The first fills the FIFO and ends
    // early, the others are refused whole, and all four count as overflows.
    frames_before = rx_cause_seen[0];
    rx_stall = 1'b1;
    for (int n = 0; n < 4; n++) rx_frame(0, 300, 0, 12, 1'b0);
    rx_flush();
    repeat (100) @(posedge clk);
    allow_cut = 1'b1;
    rx_stall  = 1'b0;
    wait_quiet();
    allow_cut = 1'b0;
    check(rx_cause_seen[0] == frames_before + 4, $sformatf(
          "%0d overflows", rx_cause_seen[0] - frames_before));
    rx_cause_expected[0] += 4;

    // RECEIVE RESET IN MID-FRAME
    // Only the cut frame is lost or errored. The next frames come whole.
    frames_before = rx_frames_seen;
    allow_cut = 1'b1;
    fork
      rx_frame(0, 1000, 0, 12, 1'b0);
      tx_mixed(6, 1'b0);
      begin
        repeat (60) @(posedge xgmii_rx_clk);
        xgmii_rx_rst_n <= 1'b0;
        repeat (5) @(posedge xgmii_rx_clk);
        xgmii_rx_rst_n <= 1'b1;
      end
    join
    rx_flush();
    wait_quiet();
    allow_cut = 1'b0;
    rx_mixed(10);
    wait_quiet();

    // TRANSMIT RESET IN MID-FRAME
    // Every frame handed to the port counts once as sent, drained or dropped.
    tx_cut = CUT_RESET;
    fork
      tx_queue(1200, 1'b0, 1'b0, 1'b0, 1'b0);
      rx_mixed(8);
      begin
        wait (u_dut.u_tx.token_3.kind == 2'd1);
        repeat (40) @(posedge xgmii_tx_clk);
        xgmii_tx_rst_n <= 1'b0;
        repeat (5) @(posedge xgmii_tx_clk);
        xgmii_tx_rst_n <= 1'b1;
      end
    join
    wait_quiet();
    check(tx_cuts_seen >= 2, "frame cut by the transmit reset");
    tx_cut = CUT_NONE;
    tx_expected.delete();
    tx_ts_queue.delete();
    tx_mixed(8, 1'b1);
    wait_quiet();
    check(tx_handed == tx_evt_frames + tx_drained + tx_evt_reset_drop + tx_unselected, $sformatf(
          "%0d frames handed, %0d sent, %0d drained, %0d dropped, %0d unselected",
          tx_handed,
          tx_evt_frames,
          tx_drained,
          tx_evt_reset_drop,
          tx_unselected
          ));

    // COUNTS
    for (int i = 0; i < 6; i++) begin
      check(rx_cause_seen[i] == rx_cause_expected[i], $sformatf(
            "rx_evt bit %0d counted %0d, expected %0d", i, rx_cause_seen[i], rx_cause_expected[i]));
    end
    check(rx_expected.size() == 0, $sformatf("%0d rx frames missing", rx_expected.size()));
    check(tx_expected.size() == 0, $sformatf("%0d tx frames missing", tx_expected.size()));
    check(rx_lane_starts[0] > 20 && rx_lane_starts[1] > 20, "rx starts in both lanes");
    check(tx_evt_frames == tx_frames_seen, $sformatf(
          "%0d frame events for %0d frames", tx_evt_frames, tx_frames_seen));
    check(local_entries == 1 && remote_entries == 1, "fault entries counted once each");
    $display("receive frames %0d, transmit frames %0d, drained %0d", rx_frames_seen,
             tx_frames_seen, tx_drained);
    $display("back-to-back gaps %0d, mean %.3f lanes, %0d to %0d", burst_gaps,
             real'(burst_gap_sum) / real'(burst_gaps), gap_min, gap_max);
    $display("residence timestamp error %.3f to %.3f ns", res_err_min, res_err_max);
    $display("PTP timestamp error %.3f to %.3f ns", ptp_err_min, ptp_err_max);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb: %0d checks failed", failed);
    $finish;
  end

endmodule
