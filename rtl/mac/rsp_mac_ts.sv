// Timestamper that samples both counters at a synchronized port event.
module rsp_mac_ts
  import rsp_pkg::*;
  import rsp_mac_pkg::*;
#(
    parameter bit TRANSMIT = 1'b0,
    parameter longint OFFSET_BASE = TRANSMIT ? SFD_AFTER_START - TX_EVENT_DELAY : -RX_EVENT_DELAY,
    parameter int EVENT_KINDS = 1,  // kinds of event, each with its own offset
    parameter logic [EVENT_KINDS-1:0][EVENT_OFFSET_W-1:0] EVENT_OFFSETS = '0,  // unsigned, ns * 2^16
    localparam int KindW = EVENT_KINDS > 1 ? $clog2(EVENT_KINDS) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             event_pulse,
    input  logic             kill,         // drop events in flight
    input  ts_t              now,
    input  logic [     31:0] latency,      // signed, ns * 2^16
    /* verilator lint_off UNUSEDSIGNAL */  // read only with several kinds
    input  logic [KindW-1:0] event_kind,   // read with the event
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             ts_valid,
    output ts_t              ts
);

  localparam int HalfW = RES_W / 2;
  localparam int QuarterW = HalfW / 2;
  localparam int SecHalfW = SEC_W / 2;
  localparam int NsSumW = NS_W + 2;
  localparam logic signed [NsSumW-1:0] NsPerSec = NsSumW'(1_000_000_000);

  typedef enum logic [1:0] {
    SEC_KEEP,
    SEC_UP,
    SEC_DOWN
  } sec_step_e;

  // OFFSET
  // Receive times are moved back by the event delay and the latency, transmit
  // times forward to the SFD. The nanosecond offset gets half a nanosecond
  // more before rounding, because the PTP nanoseconds are truncated. The
  // latency is static, so its add is spread over four registered steps: the
  // input, the low quarter with its carry, the second quarter, then the high
  // half, which only adds the sign and the carry to a constant.
  localparam logic [RES_W-1:0] OffsetBase = RES_W'(OFFSET_BASE);

  logic        [        31:0] latency_q;
  logic        [  QuarterW:0] offset_quarter;  // low quarter, carry or borrow on top
  logic        [QuarterW-1:0] latency_upper;  // second quarter of the latency, a step late
  logic        [     HalfW:0] offset_low;  // low half, carry or borrow on top
  logic                       latency_neg;
  logic signed [   RES_W-1:0] offset;
  logic signed [    NS_W-1:0] offset_ns;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latency_q      <= '0;
      offset_quarter <= '0;
      latency_upper  <= '0;
      offset_low     <= '0;
      latency_neg    <= 1'b0;
      offset         <= '0;
      offset_ns      <= '0;
    end else begin
      latency_q <= latency;
      latency_upper <= latency_q[HalfW-1:QuarterW];
      latency_neg <= latency_upper[QuarterW-1];
      if (TRANSMIT) begin
        offset_quarter <= {1'b0, OffsetBase[QuarterW-1:0]} + {1'b0, latency_q[QuarterW-1:0]};
        offset_low <= {
          {1'b0, OffsetBase[HalfW-1:QuarterW]} + {1'b0, latency_upper}
              + (QuarterW + 1)'(offset_quarter[QuarterW]),
          offset_quarter[QuarterW-1:0]
        };
        offset <= {
          OffsetBase[RES_W-1:HalfW] - HalfW'(latency_neg) + HalfW'(offset_low[HalfW]),
          offset_low[HalfW-1:0]
        };
      end else begin
        offset_quarter <= {1'b0, OffsetBase[QuarterW-1:0]} - {1'b0, latency_q[QuarterW-1:0]};
        offset_low <= {
          {1'b0, OffsetBase[HalfW-1:QuarterW]} - {1'b0, latency_upper}
              - (QuarterW + 1)'(offset_quarter[QuarterW]),
          offset_quarter[QuarterW-1:0]
        };
        offset <= {
          OffsetBase[RES_W-1:HalfW] + HalfW'(latency_neg) - HalfW'(offset_low[HalfW]),
          offset_low[HalfW-1:0]
        };
      end
      offset_ns <= NS_W'((offset + NS) >>> TS_FRAC_W);
    end
  end

  // SAMPLE
  logic valid_0;
  ts_t  sample;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_0 <= 1'b0;
    end else begin
      valid_0 <= event_pulse && !kill;
    end
  end

  always_ff @(posedge clk) begin
    if (event_pulse) begin
      sample <= now;
    end
  end

  // EVENT OFFSET
  // The offset of each kind is added to the static nanoseconds ahead of any
  // event, its whole nanoseconds together with the static fraction so that
  // the sum is rounded once. An event then only picks its kind's sum. Like
  // the latency, the sum is spread over registered steps: the carry of the
  // fraction, the low half, then the high half, which only takes the carry.
  localparam int NsHalfW = NS_W / 2;

  logic        [EVENT_OFFSET_W-1:0] extra_res;
  logic signed [          NS_W-1:0] ns_offset;
  logic        [         HalfW+1:0] extra_low;

  if (EVENT_KINDS > 1 || EVENT_OFFSETS != '0) begin : g_event_offset
    logic        [EVENT_KINDS-1:0] frac_carry;
    logic        [      NsHalfW:0] kind_low   [EVENT_KINDS];  // carry on top
    logic signed [       NS_W-1:0] kind_ns    [EVENT_KINDS];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        frac_carry <= '0;
        for (int k = 0; k < EVENT_KINDS; k++) begin
          kind_low[k] <= '0;
          kind_ns[k]  <= '0;
        end
      end else begin
        for (int k = 0; k < EVENT_KINDS; k++) begin
          frac_carry[k] <= {1'b0, offset[TS_FRAC_W-1:0]} + {1'b0, EVENT_OFFSETS[k][TS_FRAC_W-1:0]}
              > {1'b0, {TS_FRAC_W{1'b1}}};
          kind_low[k] <= {1'b0, offset_ns[NsHalfW-1:0]}
              + (NsHalfW + 1)'(EVENT_OFFSETS[k][EVENT_OFFSET_W-1:TS_FRAC_W])
              + (NsHalfW + 1)'(frac_carry[k]);
          kind_ns[k] <= {
            offset_ns[NS_W-1:NsHalfW] + NsHalfW'(kind_low[k][NsHalfW]), kind_low[k][NsHalfW-1:0]
          };
        end
      end
    end

    always_ff @(posedge clk) begin
      if (event_pulse) begin
        extra_res <= EVENT_OFFSETS[event_kind];
        ns_offset <= kind_ns[event_kind];
      end
    end
  end else begin : g_no_event_offset
    assign extra_res = '0;
    assign ns_offset = offset_ns;
  end

  assign extra_low = (HalfW + 2)'(extra_res);

  // LOW HALF AND NANOSECOND SUM
  // Both halves of the seconds one up and one down are formed here, and the
  // next stage picks each high half by the carry of its low half.
  logic                             valid_1;
  logic        [         HalfW+1:0] res_low_1;  // two carry bits with the event offset
  logic        [         HalfW-1:0] res_high_1;
  logic        [         HalfW-1:0] offset_high_1;
  logic signed [        NsSumW-1:0] ns_sum_1;
  logic        [         SEC_W-1:0] sec_1;
  logic        [        SecHalfW:0] sec_low_up_1;  // carry on top
  logic        [        SecHalfW:0] sec_low_down_1;  // borrow on top
  logic        [SEC_W-SecHalfW-1:0] sec_high_up_1;
  logic        [SEC_W-SecHalfW-1:0] sec_high_down_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= valid_0 && !kill;
    end
  end

  always_ff @(posedge clk) begin
    res_low_1       <= {2'b00, sample.res[HalfW-1:0]} + {2'b00, offset[HalfW-1:0]} + extra_low;
    res_high_1      <= sample.res[RES_W-1:HalfW];
    offset_high_1   <= offset[RES_W-1:HalfW];
    ns_sum_1        <= signed'({2'b00, sample.ptp.ns}) + NsSumW'(ns_offset);
    sec_1           <= sample.ptp.sec;
    sec_low_up_1    <= {1'b0, sample.ptp.sec[SecHalfW-1:0]} + 1'b1;
    sec_low_down_1  <= {1'b0, sample.ptp.sec[SecHalfW-1:0]} - 1'b1;
    sec_high_up_1   <= sample.ptp.sec[SEC_W-1:SecHalfW] + 1'b1;
    sec_high_down_1 <= sample.ptp.sec[SEC_W-1:SecHalfW] - 1'b1;
  end

  // HIGH HALF AND SECOND WRAP
  logic                  valid_2;
  logic      [RES_W-1:0] res_2;
  logic      [ NS_W-1:0] ns_2;
  sec_step_e             sec_step_2;
  logic      [SEC_W-1:0] sec_2;
  logic      [SEC_W-1:0] sec_up_2;
  logic      [SEC_W-1:0] sec_down_2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_2 <= 1'b0;
    end else begin
      valid_2 <= valid_1 && !kill;
    end
  end

  always_ff @(posedge clk) begin
    res_2 <= {res_high_1 + offset_high_1 + HalfW'(res_low_1[HalfW+1:HalfW]), res_low_1[HalfW-1:0]};
    sec_2 <= sec_1;
    sec_up_2 <= {
      sec_low_up_1[SecHalfW] ? sec_high_up_1 : sec_1[SEC_W-1:SecHalfW], sec_low_up_1[SecHalfW-1:0]
    };
    sec_down_2 <= {
      sec_low_down_1[SecHalfW] ? sec_high_down_1 : sec_1[SEC_W-1:SecHalfW],
      sec_low_down_1[SecHalfW-1:0]
    };
    if (ns_sum_1 < 0) begin
      ns_2       <= NS_W'(ns_sum_1 + NsPerSec);
      sec_step_2 <= SEC_DOWN;
    end else if (ns_sum_1 >= NsPerSec) begin
      ns_2       <= NS_W'(ns_sum_1 - NsPerSec);
      sec_step_2 <= SEC_UP;
    end else begin
      ns_2       <= NS_W'(ns_sum_1);
      sec_step_2 <= SEC_KEEP;
    end
  end

  // OUTPUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ts_valid <= 1'b0;
    end else begin
      ts_valid <= valid_2 && !kill;
    end
  end

  always_ff @(posedge clk) begin
    ts.res    <= res_2;
    ts.ptp.ns <= ns_2;
    case (sec_step_2)
      SEC_UP:   ts.ptp.sec <= sec_up_2;
      SEC_DOWN: ts.ptp.sec <= sec_down_2;
      default:  ts.ptp.sec <= sec_2;
    endcase
  end

endmodule
