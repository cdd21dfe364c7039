// PI servo of the PTP time, combining the Syncs of both ring ports of the slave pair.
module rsp_servo
  import rsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input servo_cfg_t cfg,
    input logic [63:0] clock_id,  // this node's clockIdentity, its Syncs are ignored
    rsp_ptp_if.mon ptp_i[NUM_GMII],
    input logic [NUM_GMII-1:0][31:0] link_delay,  // ns * 2^16, signed
    rsp_time_if.snk time_i,
    input logic time_acquired,
    input time_ctl_t ctl_i,  // register controls
    output time_ctl_t ctl_o,  // to the time base
    output logic signed [31:0] offset_ns,  // last combined offset, saturated
    output logic signed [31:0] freq_o,
    output servo_evt_t evt
);

  localparam logic signed [33:0] NsPerSec = 34'sd1_000_000_000;

  // The time base shows a set value from the edge after the set pulse for two cycles. The
  // step samples the time eight cycles before the first cycle that counts on from the set
  // value, and adds the time of those cycles less the one increment that cycle adds.
  localparam logic signed [33:0] StepLatencyNs = 34'sd20;

  typedef enum logic [1:0] {
    ACT_PI,
    ACT_LARGE,
    ACT_STEP
  } action_e;

  // SAMPLES
  logic          sample_valid;
  logic          sample_bad;
  servo_sample_t sample;
  logic          fu_lost;
  logic          time_set;  // any set pulse to the time base, servo or software

  rsp_servo_sample u_sample (
      .clk     (clk),
      .rst_n   (rst_n),
      .ports   (cfg.ports),
      .domain  (cfg.domain),
      .any_gm  (cfg.any_gm),
      .gm      (cfg.gm),
      .clock_id(clock_id),
      .time_set(time_set),
      .res_low (time_i.res[31:0]),
      .ptp_i   (ptp_i),
      .valid_o (sample_valid),
      .sample_o(sample),
      .bad_o   (sample_bad),
      .fu_lost (fu_lost)
  );

  // Fields carried along the offset pipeline.
  typedef struct packed {
    port_t       port;
    logic [15:0] seq_id;
    logic [63:0] gm;
    ptp_time_t   origin;
    ptp_time_t   rx;
  } carry_t;

  // STAGE 1: LOW HALVES
  logic          s1_valid;
  carry_t        s1_carry;
  logic   [24:0] s1_sec_lo;
  logic   [32:0] s1_ns;
  logic   [32:0] s1_corr_lo;
  logic   [31:0] s1_corr_sync_hi;
  logic   [31:0] s1_corr_follow_hi;
  logic   [31:0] s1_link;
  logic   [31:0] sample_link;

  always_comb begin
    sample_link = '0;
    for (int port = 0; port < NUM_GMII; port++) begin
      if (sample.port == port_t'(port)) sample_link = link_delay[port];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= sample_valid && cfg.enable && !time_set;
  end

  always_ff @(posedge clk) begin
    s1_carry.port <= sample.port;
    s1_carry.seq_id <= sample.seq_id;
    s1_carry.gm <= sample.gm;
    s1_carry.origin <= sample.origin;
    s1_carry.rx <= sample.rx;
    s1_sec_lo <= {1'b0, sample.rx.sec[23:0]} - {1'b0, sample.origin.sec[23:0]};
    s1_ns <= {1'b0, sample.rx.ns} - {1'b0, sample.origin.ns};
    s1_corr_lo <= {1'b0, sample.corr_sync[31:0]} + {1'b0, sample.corr_follow[31:0]};
    s1_corr_sync_hi <= sample.corr_sync[63:32];
    s1_corr_follow_hi <= sample.corr_follow[63:32];
    s1_link <= sample_link;
  end

  // STAGE 2: HIGH HALVES, LINK DELAY LOW
  logic          s2_valid;
  carry_t        s2_carry;
  logic   [23:0] s2_sec_hi;
  logic   [23:0] s2_sec_lo;
  logic   [32:0] s2_ns;
  logic   [31:0] s2_corr_hi;
  logic   [32:0] s2_tot_lo;
  logic          s2_link_neg;

  always_ff @(posedge clk) begin
    if (!rst_n) s2_valid <= 1'b0;
    else s2_valid <= s1_valid && !time_set;
  end

  always_ff @(posedge clk) begin
    s2_carry <= s1_carry;
    s2_sec_hi <= s1_carry.rx.sec[47:24] - s1_carry.origin.sec[47:24] - 24'(s1_sec_lo[24]);
    s2_sec_lo <= s1_sec_lo[23:0];
    s2_ns <= s1_ns;
    s2_corr_hi <= s1_corr_sync_hi + s1_corr_follow_hi + 32'(s1_corr_lo[32]);
    s2_tot_lo <= {1'b0, s1_corr_lo[31:0]} + {1'b0, s1_link};
    s2_link_neg <= s1_link[31];
  end

  // STAGE 3: SECONDS DIFFERENCE, CORRECTION TOTAL
  logic               s3_valid;
  carry_t             s3_carry;
  logic               s3_in_range;
  logic               s3_behind;  // receive time earlier than origin
  logic signed [33:0] s3_base;  // receive minus origin, ns
  logic        [63:0] s3_tot;  // correction plus link delay, ns * 2^16

  logic        [47:0] sec_diff;
  logic               sec_same;
  logic               sec_ahead;
  logic               sec_behind;
  logic signed [33:0] sec_ns;

  assign sec_diff   = {s2_sec_hi, s2_sec_lo};
  assign sec_same   = (sec_diff == '0);
  assign sec_ahead  = (sec_diff == 48'd1);
  assign sec_behind = &sec_diff;

  always_comb begin
    sec_ns = '0;
    if (sec_ahead) sec_ns = NsPerSec;
    else if (sec_behind) sec_ns = -NsPerSec;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) s3_valid <= 1'b0;
    else s3_valid <= s2_valid && !time_set;
  end

  always_ff @(posedge clk) begin
    s3_carry <= s2_carry;
    s3_in_range <= sec_same || sec_ahead || sec_behind;
    s3_behind <= sec_diff[47];
    s3_base <= {s2_ns[32], s2_ns} + sec_ns;
    s3_tot[31:0] <= s2_tot_lo[31:0];
    s3_tot[63:32] <= s2_corr_hi + {32{s2_link_neg}} + 32'(s2_tot_lo[32]);
  end

  // STAGE 4 AND 5: OFFSET = BASE - TOTAL
  logic               s4_valid;
  carry_t             s4_carry;
  logic               s4_in_range;
  logic               s4_behind;
  logic        [32:0] s4_off_lo;
  logic signed [17:0] s4_base_hi;
  logic        [47:0] s4_tot_ns;

  always_ff @(posedge clk) begin
    if (!rst_n) s4_valid <= 1'b0;
    else s4_valid <= s3_valid && !time_set;
  end

  always_ff @(posedge clk) begin
    s4_carry <= s3_carry;
    s4_in_range <= s3_in_range;
    s4_behind <= s3_behind;
    s4_off_lo <= {1'b0, s3_base[15:0], 16'h0} - {1'b0, s3_tot[31:0]};
    s4_base_hi <= s3_base[33:16];
    s4_tot_ns <= s3_tot[63:16];
  end

  logic               s5_valid;
  carry_t             s5_carry;
  logic               s5_in_range;
  logic               s5_behind;
  logic signed [63:0] s5_off;
  logic        [47:0] s5_tot_ns;

  always_ff @(posedge clk) begin
    if (!rst_n) s5_valid <= 1'b0;
    else s5_valid <= s4_valid && !time_set;
  end

  always_ff @(posedge clk) begin
    s5_carry <= s4_carry;
    s5_in_range <= s4_in_range;
    s5_behind <= s4_behind;
    s5_off[31:0] <= s4_off_lo[31:0];
    s5_off[63:32] <= 32'(s4_base_hi) - s4_tot_ns[47:16] - 32'(s4_off_lo[32]);
    s5_tot_ns <= s4_tot_ns;
  end

  // STAGE 6: CLASSIFY
  logic               s6_valid;
  carry_t             s6_carry;
  logic               s6_small;
  logic               s6_holdable;
  logic signed [31:0] s6_e;  // ns * 2^16, valid when small
  logic signed [31:0] s6_large_ns;  // saturated offset in ns
  logic        [47:0] s6_tot_ns;

  logic               fits32;
  logic               fits48;
  logic signed [31:0] limit_q;
  logic               in_limit;
  logic signed [31:0] off_ns_sat;

  assign fits32   = (&s5_off[63:31]) || !(|s5_off[63:31]);
  assign fits48   = (&s5_off[63:47]) || !(|s5_off[63:47]);
  assign limit_q  = {1'b0, cfg.phase_limit, 16'h0};
  assign in_limit = ($signed(s5_off[31:0]) <= limit_q) && ($signed(s5_off[31:0]) >= -limit_q);

  always_comb begin
    if (!s5_in_range) off_ns_sat = s5_behind ? -32'sh7FFF_FFFF : 32'sh7FFF_FFFF;
    else if (!fits48) off_ns_sat = s5_off[63] ? -32'sh7FFF_FFFF : 32'sh7FFF_FFFF;
    else off_ns_sat = s5_off[47:16];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) s6_valid <= 1'b0;
    else s6_valid <= s5_valid && cfg.enable && !time_set;
  end

  always_ff @(posedge clk) begin
    s6_carry <= s5_carry;
    s6_small <= s5_in_range && fits32 && in_limit;
    s6_holdable <= is_ring_port(s5_carry.port) && (cfg.window != '0);
    s6_e <= s5_off[31:0];
    s6_large_ns <= off_ns_sat;
    s6_tot_ns <= s5_tot_ns;
  end

  // STAGE 7: PAIRING
  logic                             held_valid;
  port_t                            held_port;
  logic        [              15:0] held_seq;
  logic        [              63:0] held_gm;
  logic signed [              31:0] held_e;
  logic        [SERVO_WINDOW_W-1:0] held_age;

  logic                             step_busy;  // step issued, up to its set pulse
  logic                             step_mode;
  logic                             partner;
  logic                             held_due;

  logic                             emit;
  action_e                          emit_action;
  logic                             emit_pair;
  logic signed [              31:0] emit_e;
  logic signed [              31:0] emit_large_ns;
  logic                             hold_new;
  logic                             drop_held;

  // The time base reports the step one cycle after its set pulse, seven cycles after
  // the step leaves here. Samples in between were received on the old scale.
  assign step_mode = cfg.step && !time_acquired && !step_busy;
  assign partner = held_valid && s6_holdable && s6_small
      && (s6_carry.port == (held_port ^ port_t'(1)))
      && (s6_carry.seq_id == held_seq) && (s6_carry.gm == held_gm);
  assign held_due = held_valid && (held_age >= cfg.window);

  always_comb begin
    emit = 1'b0;
    emit_action = ACT_PI;
    emit_pair = 1'b0;
    emit_e = s6_e;
    emit_large_ns = s6_large_ns;
    hold_new = 1'b0;
    drop_held = 1'b0;
    if (s6_valid && step_busy) begin
      emit = 1'b0;
    end else if (s6_valid && step_mode) begin
      emit = 1'b1;
      emit_action = ACT_STEP;
      drop_held = 1'b1;
    end else if (s6_valid && !s6_small) begin
      emit = 1'b1;
      emit_action = ACT_LARGE;
    end else if (s6_valid && !s6_holdable) begin
      emit = 1'b1;
    end else if (s6_valid && partner) begin
      emit = 1'b1;
      emit_pair = 1'b1;
      emit_e = 32'(({held_e[31], held_e} + {s6_e[31], s6_e}) >>> 1);
      drop_held = 1'b1;
    end else if (s6_valid && held_valid) begin
      emit = 1'b1;
      emit_e = held_e;
      hold_new = 1'b1;
    end else if (s6_valid) begin
      hold_new = 1'b1;
    end else if (held_due) begin
      emit = 1'b1;
      emit_e = held_e;
      drop_held = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
      held_age   <= '0;
    end else if (!cfg.enable || time_set) begin
      held_valid <= 1'b0;
    end else if (hold_new) begin
      held_valid <= 1'b1;
      held_age   <= '0;
    end else if (drop_held) begin
      held_valid <= 1'b0;
    end else if (held_valid && !held_due) begin
      held_age <= held_age + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_new) begin
      held_port <= s6_carry.port;
      held_seq  <= s6_carry.seq_id;
      held_gm   <= s6_carry.gm;
      held_e    <= s6_e;
    end
  end

  // STAGE 7B: EMITTED OFFSET
  // The pair mean and the multiplies are a cycle apart, and the slew of a large
  // offset is negated here, away from the output mux. The offset is kept twice, one
  // copy for each gain, to halve its fan-out into the partial products.
  logic               r_valid;
  action_e            r_action;
  logic signed [31:0] r_e_kp;
  logic signed [31:0] r_e_ki;
  logic signed [31:0] r_large_neg;
  logic        [47:0] r_tot_ns;
  ptp_time_t          r_origin;
  ptp_time_t          r_rx;

  always_ff @(posedge clk) begin
    if (!rst_n) r_valid <= 1'b0;
    else r_valid <= emit && !time_set;
  end

  always_ff @(posedge clk) begin
    r_action <= emit_action;
    r_e_kp <= emit_e;
    r_e_ki <= emit_e;
    r_large_neg <= -emit_large_ns;
    r_tot_ns <= s6_tot_ns;
    r_origin <= s6_carry.origin;
    r_rx <= s6_carry.rx;
  end

  // STAGE 8A: PARTIAL PRODUCTS
  // Each 16 x 16 multiply is split by the bytes of its gain.
  logic               p_valid;
  action_e            p_action;
  logic signed [24:0] p_kp_hi_hi;
  logic signed [24:0] p_kp_hi_lo;
  logic        [23:0] p_kp_lo_hi;
  logic        [23:0] p_kp_lo_lo;
  logic signed [24:0] p_ki_hi_hi;
  logic signed [24:0] p_ki_hi_lo;
  logic        [23:0] p_ki_lo_hi;
  logic        [23:0] p_ki_lo_lo;
  logic signed [31:0] p_large_neg;
  logic        [47:0] p_tot_ns;
  ptp_time_t          p_origin;
  ptp_time_t          p_rx;

  always_ff @(posedge clk) begin
    if (!rst_n) p_valid <= 1'b0;
    else p_valid <= r_valid && !time_set;
  end

  always_ff @(posedge clk) begin
    p_action    <= r_action;
    p_kp_hi_hi  <= $signed(r_e_kp[31:16]) * $signed({1'b0, cfg.kp[15:8]});
    p_kp_hi_lo  <= $signed(r_e_kp[31:16]) * $signed({1'b0, cfg.kp[7:0]});
    p_kp_lo_hi  <= r_e_kp[15:0] * cfg.kp[15:8];
    p_kp_lo_lo  <= r_e_kp[15:0] * cfg.kp[7:0];
    p_ki_hi_hi  <= $signed(r_e_ki[31:16]) * $signed({1'b0, cfg.ki[15:8]});
    p_ki_hi_lo  <= $signed(r_e_ki[31:16]) * $signed({1'b0, cfg.ki[7:0]});
    p_ki_lo_hi  <= r_e_ki[15:0] * cfg.ki[15:8];
    p_ki_lo_lo  <= r_e_ki[15:0] * cfg.ki[7:0];
    p_large_neg <= r_large_neg;
    p_tot_ns    <= r_tot_ns;
    p_origin    <= r_origin;
    p_rx        <= r_rx;
  end

  // STAGE 8B: PRODUCTS, STEP ELAPSED TIME
  logic               s8_valid;
  action_e            s8_action;
  logic signed [32:0] s8_kp_hi;
  logic        [31:0] s8_kp_lo;
  logic        [15:0] s8_ki_lo;
  logic signed [32:0] s8_ki_hi;
  logic signed [31:0] s8_large_neg;
  logic signed [32:0] s8_elapsed;
  logic               s8_sec_same;
  logic signed [33:0] s8_tot_ns;
  ptp_time_t          s8_origin;

  logic               tot_fits;
  logic        [15:0] ki_lo_top;  // low product above its 16 dropped bits

  assign tot_fits  = (&p_tot_ns[47:29]) || !(|p_tot_ns[47:29]);
  assign ki_lo_top = 16'(({p_ki_lo_hi, 8'h0} + 32'(p_ki_lo_lo)) >> 16);

  always_ff @(posedge clk) begin
    if (!rst_n) s8_valid <= 1'b0;
    else s8_valid <= p_valid && !time_set;
  end

  always_ff @(posedge clk) begin
    s8_action <= p_action;
    s8_kp_hi <= {p_kp_hi_hi, 8'h0} + 33'(p_kp_hi_lo);
    s8_kp_lo <= {p_kp_lo_hi, 8'h0} + 32'(p_kp_lo_lo);
    s8_ki_hi <= {p_ki_hi_hi, 8'h0} + 33'(p_ki_hi_lo);
    s8_ki_lo <= ki_lo_top;
    s8_large_neg <= p_large_neg;
    s8_elapsed <= {1'b0, time_i.ptp.ns} - {1'b0, p_rx.ns};
    s8_sec_same <= (time_i.ptp.sec == p_rx.sec);
    if (tot_fits) s8_tot_ns <= 34'(signed'(p_tot_ns));
    else s8_tot_ns <= p_tot_ns[47] ? -34'sh0_2000_0000 : 34'sh0_2000_0000;
    s8_origin <= p_origin;
  end

  // STAGE 9: PRODUCTS, STEP SUM
  logic               s9_valid;
  action_e            s9_action;
  logic signed [24:0] s9_phase;  // (e * KP + 2^23) >> 24
  logic signed [32:0] s9_ki;  // (e * KI) >> 16
  logic signed [31:0] s9_large_neg;
  logic signed [33:0] s9_elapsed;
  logic signed [33:0] s9_tot_ns;
  ptp_time_t          s9_origin;

  logic        [16:0] kp_lo_round;  // low product plus 2^23, above its 16 dropped bits

  assign kp_lo_round = 17'(({1'b0, s8_kp_lo} + 33'h0_0080_0000) >> 16);

  always_ff @(posedge clk) begin
    if (!rst_n) s9_valid <= 1'b0;
    else s9_valid <= s8_valid && !time_set;
  end

  always_ff @(posedge clk) begin
    s9_action <= s8_action;
    s9_phase <= 25'((s8_kp_hi + $signed({16'h0, kp_lo_round})) >>> 8);
    s9_ki <= s8_ki_hi + $signed({17'h0, s8_ki_lo});
    s9_large_neg <= s8_large_neg;
    s9_elapsed <= {s8_elapsed[32], s8_elapsed} + (s8_sec_same ? 34'sd0 : NsPerSec) + StepLatencyNs;
    s9_tot_ns <= s8_tot_ns;
    s9_origin <= s8_origin;
  end

  // STAGE 10: RATE STEP SCALE, SLEW, STEP OFFSET
  logic signed [48:0] ki_wide;
  logic signed [33:0] s10_delta;
  logic               s10_pi;

  logic               slew_valid;
  logic signed [31:0] slew_ns;
  logic               s10_step;
  logic signed [34:0] s10_add_ns;
  ptp_time_t          s10_origin;

  assign ki_wide = 49'(s9_ki) <<< cfg.ki_shift;

  always_ff @(posedge clk) begin
    if (!rst_n) s10_pi <= 1'b0;
    else s10_pi <= s9_valid && (s9_action == ACT_PI) && !time_set;
  end

  // The scaled step is saturated to 34 bits; any larger step ends at the limit anyway.
  always_ff @(posedge clk) begin
    if ((&ki_wide[48:33]) || !(|ki_wide[48:33])) s10_delta <= ki_wide[33:0];
    else s10_delta <= ki_wide[48] ? {1'b1, 33'h0_0000_0001} : {1'b0, {33{1'b1}}};
  end

  // STAGE 11: CLAMP BOUNDS
  // freq - delta beyond +-limit is the same as freq beyond delta +-limit, so both bounds
  // are formed here and the integrator below only compares and subtracts.
  logic               rate_valid;
  logic signed [31:0] rate_delta;  // used only within the limit, where it fits
  logic signed [35:0] rate_upper;
  logic signed [35:0] rate_lower;
  logic signed [31:0] rate_limit;

  always_ff @(posedge clk) begin
    if (!rst_n) rate_valid <= 1'b0;
    else rate_valid <= s10_pi && !time_set;
  end

  always_ff @(posedge clk) begin
    rate_delta <= 32'(s10_delta);
    rate_upper <= 36'(s10_delta) + $signed({5'b0, cfg.freq_limit});
    rate_lower <= 36'(s10_delta) - $signed({5'b0, cfg.freq_limit});
    rate_limit <= $signed({1'b0, cfg.freq_limit});
  end

  // STAGE 12: INTEGRATOR
  // Between rate updates the rate is clamped to the limit as well, so that a lower
  // SERVO_FREQ_LIMIT holds from the second cycle after its write.
  logic signed [31:0] freq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freq <= '0;
    end else if (rate_valid && !time_set) begin
      if (36'(freq) > rate_upper) freq <= rate_limit;
      else if (36'(freq) < rate_lower) freq <= -rate_limit;
      else freq <= freq - rate_delta;
    end else if (36'(freq) > 36'(rate_limit)) begin
      freq <= rate_limit;
    end else if (36'(freq) < -36'(rate_limit)) begin
      freq <= -rate_limit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slew_valid <= 1'b0;
      s10_step   <= 1'b0;
    end else begin
      slew_valid <= s9_valid && !time_set && (((s9_action == ACT_PI) && (s9_phase != '0))
          || ((s9_action == ACT_LARGE) && (s9_large_neg != '0)));
      s10_step <= s9_valid && (s9_action == ACT_STEP) && !time_set;
    end
  end

  always_ff @(posedge clk) begin
    slew_ns <= (s9_action == ACT_LARGE) ? s9_large_neg : -32'(s9_phase);
    s10_add_ns <= 35'(s9_elapsed) + 35'(s9_tot_ns);
    s10_origin <= s9_origin;
  end

  // STEP TIME, STAGES 11 TO 13
  logic               s11_step;
  logic signed [35:0] s11_ns;
  logic        [47:0] s11_sec;
  logic               s12_step;
  logic        [31:0] s12_ns;
  logic signed [ 1:0] s12_sec_adj;
  logic        [47:0] s12_sec;
  logic               set_valid;
  ptp_time_t          set_time;

  logic signed [35:0] ns_down;
  logic        [31:0] ns_up;

  assign ns_down = s11_ns - 36'(NsPerSec);
  assign ns_up   = 32'(s11_ns + 36'(NsPerSec));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s11_step  <= 1'b0;
      s12_step  <= 1'b0;
      set_valid <= 1'b0;
    end else begin
      s11_step  <= s10_step && !time_set;
      s12_step  <= s11_step && !time_set;
      set_valid <= s12_step && !time_set;
    end
  end

  always_ff @(posedge clk) begin
    s11_ns  <= {4'h0, s10_origin.ns} + 36'(s10_add_ns);
    s11_sec <= s10_origin.sec;
    if (ns_down >= 0) begin
      s12_ns <= ns_down[31:0];
      s12_sec_adj <= 2'sd1;
    end else if (s11_ns < 0) begin
      s12_ns <= ns_up;
      s12_sec_adj <= -2'sd1;
    end else begin
      s12_ns <= s11_ns[31:0];
      s12_sec_adj <= 2'sd0;
    end
    s12_sec <= s11_sec;
    set_time.ns <= s12_ns;
    set_time.sec <= s12_sec + 48'(s12_sec_adj);
  end

  // STEP IN FLIGHT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_busy <= 1'b0;
    end else if (time_set) begin
      step_busy <= 1'b0;
    end else if (emit && (emit_action == ACT_STEP)) begin
      step_busy <= 1'b1;
    end
  end

  // OUTPUTS
  assign time_set = ctl_o.set;

  always_comb begin
    ctl_o = ctl_i;
    if (cfg.enable) begin
      ctl_o.freq_adj = freq;
      if (!ctl_i.set && set_valid) begin
        ctl_o.set = 1'b1;
        ctl_o.set_time = set_time;
      end
      if (!ctl_i.slew && slew_valid) begin
        ctl_o.slew = 1'b1;
        ctl_o.slew_offset = slew_ns;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_ns <= '0;
      evt       <= '0;
    end else begin
      if (emit) begin
        offset_ns <= (emit_action == ACT_PI) ? 32'(signed'(emit_e[31:16])) : emit_large_ns;
      end
      evt.sample  <= s6_valid && !step_busy;
      evt.pair    <= emit && emit_pair && !time_set;
      evt.fu_lost <= fu_lost;
      evt.large_offset <= emit && (emit_action == ACT_LARGE) && !time_set;
      evt.step    <= emit && (emit_action == ACT_STEP) && !time_set;
      evt.bad_origin <= sample_bad && cfg.enable;
    end
  end

  assign freq_o = freq;

endmodule
