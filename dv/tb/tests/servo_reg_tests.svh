// SERVO REGISTERS

localparam longint SERVO_REGS_FREQ_LIMIT = 219_902_325;  // reset value, 200 ppm
localparam longint SERVO_REGS_UNSURE = 4;  // ns, timestamp and snapshot error of a known offset
localparam realtime SERVO_REGS_HOLD = 1us;  // Sync on the line after it was sent

typedef struct {
  longint  expected;  // offset of the port 0 copy made by the test, ns
  longint  offset;  // SERVO_OFFSET
  longint  slew;  // PTP time against the residence counter over the Sync, ns
  longint  freq;  // SERVO_FREQ
  longint  beyond;  // SERVO_LARGE over the Sync
  longint  pairs;  // SERVO_PAIRS over the Sync
  longint  steps;  // SERVO_STEPS over the Sync
  real     slope;  // PTP time against the residence counter per core cycle during the slew
  bit      slewing;  // TIME_STATUS.SLEWING when the Sync was done with
  bit      acquired;
} servo_regs_result_t;

realtime servo_regs_next;
longint  servo_regs_freq;  // SERVO_FREQ after the last Sync

task automatic servo_regs_snap(output realtime at, output real res_ns, output longint ptp_ns);
  rsp_apb_master apb = rsp_tb_env::apb(0);
  bit [31:0] value[5];
  apb.write_ok(REG_TIME_SNAP, 32'h1);
  at = apb.last_done - 2.5ns;
  apb.read_ok(REG_SNAP_RES_HI, value[0]);
  apb.read_ok(REG_SNAP_RES_LO, value[1]);
  apb.read_ok(REG_SNAP_SEC_HI, value[2]);
  apb.read_ok(REG_SNAP_SEC_LO, value[3]);
  apb.read_ok(REG_SNAP_NS, value[4]);
  res_ns = real'({value[0], value[1]}) / 65536.0;
  ptp_ns = longint'({value[2][15:0], value[3]}) * 64'd1_000_000_000 + longint'(value[4]);
endtask

task automatic servo_regs_read(bit [15:0] addr, output longint value);
  bit [31:0] word;
  rsp_tb_env::apb(0).read_ok(addr, word);
  value = longint'(signed'(word));
endtask

// One Sync copy on `port`, `hold` after the grandmaster sent it, with `extra_ns` added to the
// correction that the hops would have written.
task automatic servo_regs_deliver(rsp_model_pkg::rsp_model_frame sync, realtime sent_at, int port,
                                  realtime hold, longint extra_ns, bit [15:0] hsr_seq);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
  rsp_model_pkg::rsp_model_frame frame = sync.copy();
  real correction;
  realtime arrival;
  clock_wait_until(sent_at + hold - 80ns);
  while (phy.settled_queued() != 0 || phy.settled_sending()) #8ns;
  arrival = phy.settled_rx_edge() + 72ns;
  correction = (arrival - sent_at) / 1ns - CLOCK_LINK_NS + real'(extra_ns);
  frame.set_ptp_correction(longint'(correction * 65536.0));
  frame.insert_hsr_tag({3'd0, 1'(port)}, hsr_seq);
  ring_phy_send(0, port, frame, 12);
endtask

// One Sync whose port 0 copy shows the switch `inject` ns ahead of where it is. With `skew` of
// zero only port 0 gets it, else port 1 gets a copy `skew` later with `extra1` ns more
// correction. The PTP time against the residence counter is compared before and 20 us after,
// and with `slope_from` set its rate over 1,600 cycles from then on.
task automatic servo_regs_sync(rsp_model_pkg::rsp_model_gm gm, longint inject,
                               output servo_regs_result_t result, input realtime skew = 0,
                               input longint extra1 = 0, input realtime slope_from = 0);
  realtime sent_at = servo_regs_next;
  realtime at[4];
  real res_ns[4];
  longint ptp_ns[4];
  longint earlier[3];
  longint after[3];
  bit [31:0] status;
  rsp_model_pkg::rsp_model_frame sync;
  bit [15:0] hsr_seq;

  servo_regs_next += CLOCK_INTERVAL;
  clock_wait_until(sent_at - 3us);
  servo_regs_snap(at[0], res_ns[0], ptp_ns[0]);
  servo_regs_read(REG_SERVO_LARGE, earlier[0]);
  servo_regs_read(REG_SERVO_PAIRS, earlier[1]);
  servo_regs_read(REG_SERVO_STEPS, earlier[2]);
  result.expected = ptp_ns[0] - gm.epoch_ns - longint'(at[0] / 1ns) + inject;

  clock_wait_until(sent_at);
  sync = gm.sync(sent_at);
  rsp_model_pkg::model_set_origin(sync, gm.epoch_ns + longint'(sent_at / 1ns) - inject);
  hsr_seq = gm.hsr_seq++;
  fork
    servo_regs_deliver(sync, sent_at, 0, SERVO_REGS_HOLD, 0, hsr_seq);
  join_none
  if (skew > 0)
    fork
      servo_regs_deliver(sync, sent_at, 1, SERVO_REGS_HOLD + skew, extra1, hsr_seq);
    join_none

  result.slope = 0.0;
  if (slope_from > 0) begin
    clock_wait_until(sent_at + slope_from);
    servo_regs_snap(at[2], res_ns[2], ptp_ns[2]);
    clock_wait_until(sent_at + slope_from + 4us);
    servo_regs_snap(at[3], res_ns[3], ptp_ns[3]);
    result.slope = ((real'(ptp_ns[3]) - res_ns[3]) - (real'(ptp_ns[2]) - res_ns[2])) /
        ((at[3] - at[2]) / 2.5ns);
  end

  clock_wait_until(sent_at + 20us);
  servo_regs_snap(at[1], res_ns[1], ptp_ns[1]);
  result.slew = longint'((real'(ptp_ns[1]) - res_ns[1]) - (real'(ptp_ns[0]) - res_ns[0]));
  servo_regs_read(REG_SERVO_OFFSET, result.offset);
  servo_regs_read(REG_SERVO_FREQ, result.freq);
  servo_regs_read(REG_SERVO_LARGE, after[0]);
  servo_regs_read(REG_SERVO_PAIRS, after[1]);
  servo_regs_read(REG_SERVO_STEPS, after[2]);
  result.beyond = after[0] - earlier[0];
  result.pairs = after[1] - earlier[1];
  result.steps = after[2] - earlier[2];
  rsp_tb_env::apb(0).read_ok(REG_TIME_STATUS, status);
  result.slewing = status[0];
  result.acquired = status[1];
endtask

// Holds one used offset of about `expected` ns (within `unsure`) to the loop rules of the model
// with its current settings, from the rate the servo had before.
function automatic void servo_regs_expect(string label, rsp_model_pkg::rsp_model_servo model,
                                          longint expected, servo_regs_result_t result,
                                          longint unsure = SERVO_REGS_UNSURE);
  longint low = (expected - unsure) <<< 16;
  longint high = (expected + unsure) <<< 16;
  longint slew_min = model.slew(high) - 2;
  longint slew_max = model.slew(low) + 2;
  longint freq_min = model.rate(servo_regs_freq, high);
  longint freq_max = model.rate(servo_regs_freq, low);
  bit beyond = model.beyond_limit(low);

  rsp_tb_env::check(model.beyond_limit(high) == beyond, $sformatf(
                    "%s: the test put the offset %0d ns too near the phase limit", label,
                    expected));
  rsp_tb_env::check(result.offset >= expected - unsure && result.offset <= expected + unsure,
                    $sformatf("%s: SERVO_OFFSET %0d ns, %0d +- %0d expected", label,
                              result.offset, expected, unsure));
  rsp_tb_env::check(result.slew >= slew_min && result.slew <= slew_max, $sformatf(
                    "%s: slew of %0d ns, %0d to %0d expected", label, result.slew, slew_min,
                    slew_max));
  rsp_tb_env::check(result.freq >= freq_min && result.freq <= freq_max, $sformatf(
                    "%s: SERVO_FREQ %0d, %0d to %0d expected", label, result.freq, freq_min,
                    freq_max));
  rsp_tb_env::check(result.beyond == longint'(beyond), $sformatf(
                    "%s: SERVO_LARGE grew by %0d, %0d expected", label, result.beyond, beyond));
  rsp_tb_env::check(!result.slewing, $sformatf("%s: still slewing 20 us after the Sync", label));
  $display("MEASURE servo_regs %s: offset %0d ns (%0d expected), slew %0d ns (%0d to %0d), freq %0d (%0d to %0d), large %0d",
           label, result.offset, expected, result.slew, slew_min, slew_max, result.freq,
           freq_min, freq_max, result.beyond);
  servo_regs_freq = result.freq;
endfunction

task automatic servo_regs_gains(rsp_model_pkg::rsp_model_servo model, int kp, int ki,
                                int ki_shift);
  rsp_apb_master apb = rsp_tb_env::apb(0);
  apb.write_ok(REG_SERVO_KP, 32'(kp));
  apb.write_ok(REG_SERVO_KI, 32'(ki) | (32'(ki_shift) << SERVO_KI_SHIFT_LSB));
  model.kp = kp;
  model.ki = ki;
  model.ki_shift = ki_shift;
endtask

// Port 1's copy of one Sync `skew` after port 0's. Combined, the pair is the mean of the two
// offsets. Apart, each copy is used alone, so the second one shows the 600 ns that the first
// left, and the two slews add up to about 600 ns.
task automatic servo_regs_window(rsp_model_pkg::rsp_model_gm gm,
                                 rsp_model_pkg::rsp_model_servo model, realtime skew, bit paired,
                                 string label);
  localparam longint Extra = 600;
  servo_regs_result_t result;
  longint expected;
  servo_regs_sync(gm, 0, result, skew, Extra);
  rsp_tb_env::check(result.pairs == longint'(paired), $sformatf(
                    "%s: SERVO_PAIRS grew by %0d, %0d expected", label, result.pairs, paired));
  if (paired) begin
    servo_regs_expect(label, model, result.expected - Extra / 2, result);
  end else begin
    expected = model.slew(result.expected <<< 16) + model.slew(-Extra <<< 16);
    rsp_tb_env::check(result.offset >= -Extra - 2 * SERVO_REGS_UNSURE &&
                      result.offset <= -Extra + 2 * SERVO_REGS_UNSURE, $sformatf(
                      "%s: SERVO_OFFSET %0d ns, the later copy alone (%0d) expected", label,
                      result.offset, -Extra));
    rsp_tb_env::check(result.slew >= expected - 2 * SERVO_REGS_UNSURE - 2 &&
                      result.slew <= expected + 2 * SERVO_REGS_UNSURE + 2, $sformatf(
                      "%s: slews of %0d ns, %0d expected from two lone copies", label,
                      result.slew, expected));
    $display("MEASURE servo_regs %s: offset %0d ns (%0d expected), slew %0d ns (%0d expected), pairs %0d",
             label, result.offset, -Extra, result.slew, expected, result.pairs);
  end
endtask

// SERVO_REGS
// One switch with a nominal core clock follows a grandmaster model on port 0, and the test moves
// the origin of single Syncs to make offsets it knows to a few nanoseconds. Each servo setting
// is changed in turn, and the slew (PTP time against the residence counter), SERVO_OFFSET,
// SERVO_FREQ and the counters must follow the loop rules for the new value.
task automatic test_servo_regs();
  localparam bit [31:0] Port0 = 32'h01 << SERVO_PORTS_LSB;
  localparam bit [31:0] BothPorts = 32'h03 << SERVO_PORTS_LSB;
  rsp_model_pkg::rsp_model_gm gm = new(CLOCK_GM_MAC, CLOCK_EPOCH_NS, 8'd100);
  rsp_model_pkg::rsp_model_servo model = new();
  rsp_apb_master apb = rsp_tb_env::apb(0);
  servo_regs_result_t result;
  longint expected;
  realtime at[2];
  real res_ns[2];
  longint ptp_ns[2];
  real excess;
  real predicted;

  clock_start(0.0);
  apb.write_ok(REG_SERVO_GM_HI, gm.clock_id[63:32]);
  apb.write_ok(REG_SERVO_GM_LO, gm.clock_id[31:0]);
  apb.write_ok(REG_SERVO_WINDOW, 32'd0);
  servo_regs_gains(model, 256, 0, 0);
  apb.write_ok(REG_SLEW_RATE, 32'hFFFF);
  servo_regs_freq = 0;
  servo_regs_next = (real'(longint'($realtime / 1us)) + 5.0) * 1us;

  // STEP clear: the first Sync is out of range and slewed at the full SLEW_RATE
  apb.write_ok(REG_SERVO_CTRL, SERVO_ENABLE | Port0);
  servo_regs_sync(gm, 0, result, 0, 0, 5us);
  predicted = 65535.0 / 65536.0 * 2.5;
  $display("MEASURE servo_regs STEP clear: %0d steps, %0d large, acquired %0d, slewing %0d, slope %0.4f ns per cycle (%0.4f expected)",
           result.steps, result.beyond, result.acquired, result.slewing, result.slope, predicted);
  rsp_tb_env::check(result.steps == 0 && !result.acquired, $sformatf(
                    "STEP clear: %0d steps, acquired %0d, the time must not be set", result.steps,
                    result.acquired));
  rsp_tb_env::check(result.beyond == 1, $sformatf(
                    "STEP clear: SERVO_LARGE grew by %0d, the out-of-range Sync must count",
                    result.beyond));
  rsp_tb_env::check(result.slewing, "STEP clear: no slew of the out-of-range offset running");
  rsp_tb_env::check(result.slope > predicted - 0.002 && result.slope < predicted + 0.002,
                    $sformatf("SLEW_RATE 0xFFFF: PTP time gains %0.4f ns per cycle, %0.4f expected",
                              result.slope, predicted));
  rsp_tb_env::check(result.freq == 0, $sformatf(
                    "STEP clear: SERVO_FREQ %0d after an out-of-range Sync", result.freq));

  // STEP set: the next Sync steps. The step adds the PTP time elapsed since the receipt, which
  // a running slew would stretch, so a software slew of zero ends the slew first.
  apb.write_ok(REG_SLEW_OFFSET, 32'd0);
  apb.write_ok(REG_TIME_SLEW, 32'h1);
  apb.write_ok(REG_SERVO_CTRL, SERVO_ENABLE | SERVO_STEP | Port0);
  servo_regs_sync(gm, 0, result);
  rsp_tb_env::check(result.steps == 1 && result.acquired && !result.slewing, $sformatf(
                    "STEP set: %0d steps, acquired %0d, slewing %0d, one step expected",
                    result.steps, result.acquired, result.slewing));
  servo_regs_sync(gm, 0, result);
  $display("MEASURE servo_regs step landed %0d ns off the grandmaster", result.expected);
  rsp_tb_env::check(result.expected >= -SERVO_REGS_UNSURE && result.expected <= SERVO_REGS_UNSURE,
                    $sformatf("the step landed %0d ns off the grandmaster", result.expected));
  servo_regs_expect("after the step", model, result.expected, result);

  // KP of 1/4, 2 and 1
  servo_regs_gains(model, 64, 0, 0);
  servo_regs_sync(gm, 4000, result);
  servo_regs_expect("KP 64", model, result.expected, result);
  servo_regs_gains(model, 512, 0, 0);
  servo_regs_sync(gm, 0, result);
  servo_regs_expect("KP 512", model, result.expected, result);
  servo_regs_gains(model, 256, 0, 0);
  servo_regs_sync(gm, 0, result);
  servo_regs_expect("KP 256", model, result.expected, result);

  // KI and its shift, with no phase term
  servo_regs_gains(model, 0, 5000, 3);
  servo_regs_sync(gm, 2000, result);
  servo_regs_expect("KI 5000 shift 3", model, result.expected, result);
  servo_regs_gains(model, 0, 3000, 2);
  servo_regs_sync(gm, -2000, result);
  servo_regs_expect("KI 3000 shift 2", model, result.expected, result);
  servo_regs_gains(model, 0, 5000, 3);
  servo_regs_sync(gm, -1400, result);
  servo_regs_expect("KI 5000 shift 3, back", model, result.expected, result);

  // SERVO_FREQ_LIMIT clamps both ways, and the time base runs at the clamped rate. The limit is
  // lowered only while the rate is within it, because the servo checker holds freq_adj to the
  // limit in every cycle.
  apb.write_ok(REG_SERVO_FREQ_LIMIT, 32'd20_000_000);
  model.freq_limit = 20_000_000;
  servo_regs_sync(gm, 2000, result);
  servo_regs_expect("FREQ_LIMIT 20,000,000 low", model, result.expected, result);
  rsp_tb_env::check(result.freq == -20_000_000, $sformatf(
                    "FREQ_LIMIT 20,000,000: SERVO_FREQ %0d, clamped to -20,000,000 expected",
                    result.freq));
  servo_regs_sync(gm, -4000, result);
  servo_regs_expect("FREQ_LIMIT 20,000,000 high", model, result.expected, result);
  rsp_tb_env::check(result.freq == 20_000_000, $sformatf(
                    "FREQ_LIMIT 20,000,000: SERVO_FREQ %0d, clamped to 20,000,000 expected",
                    result.freq));
  servo_regs_snap(at[0], res_ns[0], ptp_ns[0]);
  #40us;
  servo_regs_snap(at[1], res_ns[1], ptp_ns[1]);
  excess = (res_ns[1] - res_ns[0]) - (at[1] - at[0]) / 1ns;
  predicted = (at[1] - at[0]) / 1ns * 20_000_000.0 / 2.0 ** 40;
  $display("MEASURE servo_regs FREQ_LIMIT: residence counter gained %0.4f ns in %0.1f us, %0.4f expected",
           excess, (at[1] - at[0]) / 1us, predicted);
  rsp_tb_env::check(excess > predicted - 0.01 && excess < predicted + 0.01, $sformatf(
                    "residence counter gained %0.4f ns over nominal, %0.4f expected at the limit",
                    excess, predicted));
  servo_regs_next = (real'(longint'($realtime / 1us)) + 5.0) * 1us;

  // SERVO_PHASE_LIMIT of 500 ns: 800 ns is slewed whole at SLEW_RATE 0x1000 and leaves the rate
  apb.write_ok(REG_SERVO_FREQ_LIMIT, 32'(SERVO_REGS_FREQ_LIMIT));
  model.freq_limit = SERVO_REGS_FREQ_LIMIT;
  servo_regs_gains(model, 256, 1000, 0);
  apb.write_ok(REG_SERVO_PHASE_LIMIT, 32'd500);
  model.phase_limit = 500;
  apb.write_ok(REG_SLEW_RATE, 32'h1000);
  servo_regs_sync(gm, 800, result, 0, 0, 3us);
  servo_regs_expect("PHASE_LIMIT 500, 800 ns", model, result.expected, result);
  rsp_tb_env::check(result.slope < -0.1562 && result.slope > -0.1564, $sformatf(
                    "SLEW_RATE 0x1000: PTP time moved %0.4f ns per cycle, -0.15625 expected",
                    result.slope));
  $display("MEASURE servo_regs SLEW_RATE 0x1000: slope %0.4f ns per cycle (-0.15625 expected)",
           result.slope);
  servo_regs_sync(gm, 0, result);
  servo_regs_expect("PHASE_LIMIT 500, back", model, result.expected, result);
  servo_regs_sync(gm, 300, result);
  servo_regs_expect("PHASE_LIMIT 500, 300 ns", model, result.expected, result);
  apb.write_ok(REG_SERVO_PHASE_LIMIT, 32'd1000);
  model.phase_limit = 1000;
  servo_regs_sync(gm, 800, result);
  servo_regs_expect("PHASE_LIMIT 1000, 800 ns", model, result.expected, result);

  // SERVO_WINDOW of 2 us pairs copies 1.2 us apart and not 3.2 us apart, one of 5 us pairs
  // both, and zero pairs none. Port 1's copy carries 600 ns more correction, so a pair shows
  // half of it.
  servo_regs_gains(model, 256, 0, 0);
  apb.write_ok(REG_SERVO_PHASE_LIMIT, 32'd10_000);
  model.phase_limit = 10_000;
  apb.write_ok(REG_SLEW_RATE, 32'hFFFF);
  apb.write_ok(REG_SERVO_CTRL, SERVO_ENABLE | SERVO_STEP | BothPorts);
  servo_regs_sync(gm, 0, result);
  servo_regs_expect("both ports, settle", model, result.expected, result);
  apb.write_ok(REG_SERVO_WINDOW, 32'd800);
  servo_regs_window(gm, model, 1.2us, 1'b1, "WINDOW 800, 1.2 us apart");
  servo_regs_window(gm, model, 3.2us, 1'b0, "WINDOW 800, 3.2 us apart");
  apb.write_ok(REG_SERVO_WINDOW, 32'd2000);
  servo_regs_window(gm, model, 3.2us, 1'b1, "WINDOW 2000, 3.2 us apart");
  apb.write_ok(REG_SERVO_WINDOW, 32'd0);
  servo_regs_window(gm, model, 2.0us, 1'b0, "WINDOW 0, 2 us apart");
endtask
