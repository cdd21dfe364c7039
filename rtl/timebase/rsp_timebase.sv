// Time base with a syntonized residence counter and a slew-limited PTP time counter.
module rsp_timebase
  import rsp_pkg::*;
(
    input  logic           clk,
    input  logic           rst_n,
    input  time_ctl_t      ctl,
    output time_sts_t      sts,
           rsp_time_if.src time_o,
    output logic           pps,
    output logic           sample_pulse
);

  // Both counters count in units of 2^-48 ns. The residence counter is the
  // upper 64 bits of its accumulator, and the PTP time keeps a 48-bit
  // fraction under its ns field.
  localparam int FracW = 48;
  localparam int IncW = 52;
  localparam int ChunkW = 32;
  localparam int AdjW = 42;
  localparam int SlewW = 49;  // remaining slew, units of 2^31 of the fraction
  localparam int StepW = 20;
  localparam int SlewShift = 31;
  localparam int NsLowW = 8;
  localparam int NsHighW = NS_W - NsLowW;
  localparam int IntW = IncW - FracW;
  localparam int FracHalfW = FracW / 2;
  localparam int SecChunkW = 16;
  localparam int SecChunks = SEC_W / SecChunkW;

  localparam logic [IncW-1:0] IncNominal = IncW'(5) << 47;  // 2.5 ns
  localparam logic [NS_W-1:0] NsPerSec = NS_W'(1_000_000_000);
  localparam logic [NsHighW-1:0] NsHighLast = NsHighW'((NsPerSec >> NsLowW) - 1);

  // Each counter is split into chunks whose carries are registered, so a
  // chunk runs one step ahead of the chunk above it. Reset loads the steps
  // that nominal counting would have reached, so the snapshot reads zero in
  // the first cycle after reset and advances by one step every cycle.
  localparam logic [ChunkW-1:0] ResMidAtReset = ChunkW'(IncNominal >> ChunkW);
  localparam logic [NS_W-1:0] NsAtReset = NS_W'(IncNominal >> FracW);
  localparam logic [IntW-1:0] IntNominal = IntW'(IncNominal >> FracW);
  localparam logic [FracHalfW-1:0] IncHighNominal = FracHalfW'(IncNominal >> FracHalfW);

  // RATE
  logic signed [AdjW-1:0] adj_scaled;
  logic [IncW-1:0] inc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adj_scaled <= '0;
      inc        <= IncNominal;
    end else begin
      adj_scaled <= (AdjW'(ctl.freq_adj) <<< 9) + (AdjW'(ctl.freq_adj) <<< 7);
      inc        <= IncNominal + IncW'(adj_scaled);
    end
  end

  // SLEW
  // The slew adds at most 5 * slew_rate units of 2^31 per cycle, which is
  // slew_rate * 2^-16 of a nominal cycle. The step is also kept below the
  // increment itself, so a negative slew never stops or reverses the PTP time
  // even with the largest negative frequency offset.
  logic        [SlewW-1:0] slew_left;
  logic                    slew_down;
  logic        [StepW-1:0] step_limit;
  logic        [StepW-1:0] step_rate;
  logic        [StepW-1:0] step;
  logic        [  SlewW:0] slew_diff;
  logic        [StepW-1:0] extra;
  logic                    extra_down;
  logic        [ IncW-1:0] ptp_inc;
  logic                    set_ok;
  logic                    set_ns_ok;  // set_time.ns is under one second, previous cycle
  logic signed [     32:0] slew_wide;
  logic        [     32:0] slew_size;
  logic        [     32:0] slew_size_q;
  logic                    slew_neg_q;
  logic                    slew_load;  // ctl.slew one cycle late, dropped by a set

  assign slew_wide = 33'(ctl.slew_offset);
  assign slew_size = slew_wide < 0 ? -slew_wide : slew_wide;
  // set_time is written by an APB access of its own, at least two cycles before
  // the set pulse, so its check can be registered.
  assign set_ok = ctl.set && set_ns_ok;
  assign slew_diff = {1'b0, slew_left} - (SlewW + 1)'(step);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slew_size_q <= '0;
      slew_neg_q  <= 1'b0;
      slew_load   <= 1'b0;
      set_ns_ok   <= 1'b0;
    end else begin
      set_ns_ok   <= ctl.set_time.ns < NsPerSec;
      slew_size_q <= slew_size;
      slew_neg_q  <= ctl.slew_offset[31];
      slew_load   <= ctl.slew && !set_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_rate  <= '0;
      step_limit <= '0;
      step       <= '0;
      slew_left  <= '0;
      slew_down  <= 1'b0;
      extra      <= '0;
      extra_down <= 1'b0;
      ptp_inc    <= IncNominal;
    end else begin
      step_rate  <= StepW'(ctl.slew_rate) * StepW'(5);
      step_limit <= StepW'(inc >> SlewShift) - 1'b1;
      step       <= (step_rate > step_limit) ? step_limit : step_rate;

      if (slew_diff[SlewW]) begin
        extra     <= StepW'(slew_left);
        slew_left <= '0;
      end else begin
        extra     <= step;
        slew_left <= slew_diff[SlewW-1:0];
      end
      extra_down <= slew_down;

      if (set_ok) begin
        slew_left <= '0;
      end else if (slew_load) begin
        slew_down <= slew_neg_q;
        slew_left <= SlewW'(slew_size_q) << 17;
      end

      if (extra_down) begin
        ptp_inc <= inc - (IncW'(extra) << SlewShift);
      end else begin
        ptp_inc <= inc + (IncW'(extra) << SlewShift);
      end

      // A set drops the slew steps already on their way to the counter as well.
      if (set_ok) begin
        extra   <= '0;
        ptp_inc <= inc;
      end
    end
  end

  // RESIDENCE COUNTER
  logic [ChunkW-1:0] res_frac;
  logic              res_frac_carry;
  logic [ChunkW-1:0] res_mid;
  logic              res_mid_carry;
  logic [ChunkW-1:0] res_top;
  logic [ChunkW-1:0] res_mid_out;
  logic [ChunkW-1:0] inc_mid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_frac       <= '0;
      res_frac_carry <= 1'b0;
      inc_mid        <= ResMidAtReset;
      res_mid        <= ResMidAtReset;
      res_mid_carry  <= 1'b0;
      res_top        <= '0;
      res_mid_out    <= '0;
    end else begin
      {res_frac_carry, res_frac} <= {1'b0, res_frac} + {1'b0, inc[ChunkW-1:0]};
      inc_mid <= ChunkW'(inc >> ChunkW);
      {res_mid_carry, res_mid} <= {1'b0, res_mid} + {1'b0, inc_mid} + (ChunkW + 1)'(res_frac_carry);
      res_top <= res_top + ChunkW'(res_mid_carry);
      res_mid_out <= res_mid;
    end
  end

  // PTP TIME
  logic [FracHalfW-1:0] frac_low;
  logic                 frac_low_carry;
  logic [FracHalfW-1:0] inc_high;
  logic [     IntW-1:0] inc_int;
  logic [FracHalfW-1:0] ptp_frac;  // upper half of the fraction
  logic                 ptp_frac_carry;
  logic [     IntW-1:0] ptp_int;
  logic [    SEC_W-1:0] sec_plus;  // each chunk of ptp_sec plus one, previous cycle
  logic [SecChunks-2:0] sec_ones;  // the chunks below are all ones, previous cycle
  logic [    SEC_W-1:0] sec_next;
  logic [     NS_W-1:0] ptp_ns;
  logic                 ptp_wrap;
  logic [    SEC_W-1:0] ptp_sec;
  logic [     NS_W-1:0] ptp_ns_out;
  logic [     NsLowW:0] ns_low_sum;
  logic [  NsHighW-1:0] ns_high_plus;  // upper part of ptp_ns plus one
  logic                 ns_carry;
  logic                 ns_wrap;
  logic                 set_seen;

  // The nanoseconds are added in their low byte only. A step is at most 16 ns,
  // so the upper part moves by one at a carry and takes a precomputed sum. One
  // second is 0x3B9ACA00, whose low byte is zero, so the second wraps exactly
  // when the low byte carries out while the upper part is one below it, and the
  // wrapped value is the low byte alone.
  assign ns_low_sum = {1'b0, ptp_ns[NsLowW-1:0]} + (NsLowW + 1)'(ptp_int) +
      (NsLowW + 1)'(ptp_frac_carry);
  assign ns_carry = ns_low_sum[NsLowW];
  assign ns_wrap = ns_carry && ptp_ns[NS_W-1:NsLowW] == NsHighLast;

  // The seconds are incremented a cycle ahead in 16-bit chunks, so the wrap
  // only selects. The sums are stale in the cycle after a wrap or a set. No
  // wrap can fall in that cycle, because a set clears ptp_wrap and two wraps
  // are a second apart.
  logic [SecChunks-2:0] chunk_ones;
  logic [SecChunks-2:0] ones_below;

  for (genvar c = 0; c < SecChunks - 1; c++) begin : g_sec_chunk
    assign chunk_ones[c] = &ptp_sec[c*SecChunkW+:SecChunkW];
    assign ones_below[c] = &chunk_ones[c:0];
  end

  always_comb begin
    sec_next[SecChunkW-1:0] = sec_plus[SecChunkW-1:0];
    for (int c = 1; c < SecChunks; c++) begin
      sec_next[c*SecChunkW+:SecChunkW] = sec_ones[c-1] ? sec_plus[c*SecChunkW+:SecChunkW] :
          ptp_sec[c*SecChunkW+:SecChunkW];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frac_low       <= '0;
      frac_low_carry <= 1'b0;
      inc_high       <= IncHighNominal;
      inc_int        <= IntNominal;
      ptp_frac       <= '0;
      ptp_frac_carry <= 1'b1;
      ptp_int        <= IntNominal;
      ptp_ns         <= NsAtReset;
      ns_high_plus   <= NsHighW'(NsAtReset >> NsLowW) + 1'b1;
      ptp_wrap       <= 1'b0;
      ptp_sec        <= '0;
      sec_plus       <= {SecChunks{SecChunkW'(1)}};
      sec_ones       <= '0;
      ptp_ns_out     <= '0;
      set_seen       <= 1'b0;
    end else begin
      {frac_low_carry, frac_low} <= {1'b0, frac_low} + {1'b0, ptp_inc[FracHalfW-1:0]};
      inc_high <= ptp_inc[FracW-1:FracHalfW];
      inc_int <= ptp_inc[IncW-1:FracW];
      {ptp_frac_carry, ptp_frac} <= {1'b0, ptp_frac} + {1'b0, inc_high} +
          (FracHalfW + 1)'(frac_low_carry);
      ptp_int <= inc_int;
      if (ns_wrap) begin
        ptp_ns       <= NS_W'(ns_low_sum[NsLowW-1:0]);
        ns_high_plus <= NsHighW'(1);
        ptp_wrap     <= 1'b1;
      end else begin
        ptp_ns   <= {ns_carry ? ns_high_plus : ptp_ns[NS_W-1:NsLowW], ns_low_sum[NsLowW-1:0]};
        ptp_wrap <= 1'b0;
        if (ns_carry) begin
          ns_high_plus <= ns_high_plus + 1'b1;
        end
      end
      if (ptp_wrap) begin
        ptp_sec <= sec_next;
      end
      for (int c = 0; c < SecChunks; c++) begin
        sec_plus[c*SecChunkW+:SecChunkW] <= ptp_sec[c*SecChunkW+:SecChunkW] + 1'b1;
      end
      sec_ones   <= ones_below;
      ptp_ns_out <= ptp_ns;

      // The fraction chunks run ahead of the nanoseconds, so a set loads them with
      // the fraction of the first step (upper half) and of the first two (lower half).
      if (set_ok) begin
        frac_low       <= {inc[FracHalfW-2:0], 1'b0};
        frac_low_carry <= inc[FracHalfW-1];
        ptp_frac       <= inc[FracW-1:FracHalfW];
        ptp_frac_carry <= 1'b0;
        ptp_ns         <= ctl.set_time.ns;
        ns_high_plus   <= ctl.set_time.ns[NS_W-1:NsLowW] + 1'b1;
        ptp_wrap       <= 1'b0;
        ptp_sec        <= ctl.set_time.sec;
        ptp_ns_out     <= ctl.set_time.ns;
        inc_high       <= inc[FracW-1:FracHalfW];
        inc_int        <= inc[IncW-1:FracW];
        ptp_int        <= inc[IncW-1:FracW];
      end
      set_seen <= set_ok;
    end
  end

  assign time_o.res = {res_top, res_mid_out};
  assign time_o.ptp = '{sec: ptp_sec, ns: ptp_ns_out};

  // STATUS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sts <= '0;
    end else begin
      sts.slewing <= slew_left != '0 || (slew_load && slew_size_q != '0) ||
          (ctl.slew && !set_ok && ctl.slew_offset != 0);
      if (set_ok) begin
        sts.acquired <= 1'b1;
      end
    end
  end

  // PULSES
  rsp_timebase_pulse u_pulse (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (time_o.ptp),
      .stepped      (set_seen),
      .sample_period(ctl.sample_period),
      .pulse_width  (ctl.pulse_width),
      .pps          (pps),
      .sample_pulse (sample_pulse)
  );

endmodule
