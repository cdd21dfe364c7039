// Reservations and published credits per egress and class.
module rsp_queue_credit
  import rsp_pkg::*;
#(
    localparam int CountW = QENTRY_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    input cfg_glb_t                 glb,
    input logic     [NUM_PORTS-1:0] port_up,
    input logic     [   CountW-1:0] pool_free,

    // RESERVATIONS
    input logic       rsv_valid,
    input port_mask_t rsv_mask,
    input qclass_e    rsv_class,
    input logic       unrsv_valid,
    input port_mask_t unrsv_mask,
    input qclass_e    unrsv_class,

    // ENQUEUE OUTCOME
    input logic    used_valid,  // an enqueue was processed, room or not
    input port_t   used_port,
    input qclass_e used_class,

    // DEPTH AND ITS STEPS IN THIS CYCLE
    input logic [NUM_PORTS-1:0][NUM_QCLASS-1:0][CountW-1:0] depth,
    input logic [NUM_PORTS-1:0][NUM_QCLASS-1:0]             depth_up,
    input logic [NUM_PORTS-1:0][NUM_QCLASS-1:0]             depth_down,

    output logic [NUM_PORTS-1:0][NUM_QCLASS-1:0] credit,
    output logic                                 rsv_underflow
);

  localparam int SumW = CountW + 2;
  localparam int StepW = $clog2(NUM_PORTS + 1);
  localparam int DeltaW = StepW + 1;  // signed change of the total, -8 to 7
  localparam int Deltas = 2 ** DeltaW;

  // Up to seven reservations may land in the cycle a credit is read, so the
  // pool keeps that many entries in hand beyond the two of every list.
  localparam int PoolMargin = NUM_PORTS + 2;

  logic [NUM_PORTS-1:0][NUM_QCLASS-1:0][CountW-1:0] rsv;
  logic [NUM_PORTS-1:0][NUM_QCLASS-1:0][CountW-1:0] rsv_next;
  logic [NUM_PORTS-1:0][NUM_QCLASS-1:0]             underflow;
  logic [     SumW-1:0]                             rsv_total;
  logic [     SumW-1:0]                             rsv_total_next;
  logic [NUM_PORTS-1:0][NUM_QCLASS-1:0]             step_up;
  logic [NUM_PORTS-1:0][NUM_QCLASS-1:0]             step_unrsv;
  logic [NUM_PORTS-1:0][NUM_QCLASS-1:0]             step_used;
  logic [    StepW-1:0]                             count_up;
  logic [    StepW-1:0]                             count_unrsv;
  logic [   DeltaW-1:0]                             delta_down;
  logic [   DeltaW-1:0]                             delta_up;
  logic [     SumW-1:0]                             total_at       [Deltas];

  // RESERVATION COUNTS
  // The total moves by the counted steps of this cycle rather than being summed
  // over all 28 counts, which was too deep for one cycle.
  always_comb begin
    for (int g = 0; g < NUM_PORTS; g++) begin
      for (int c = 0; c < NUM_QCLASS; c++) begin
        logic down_unrsv;
        logic down_used;
        logic was_zero;
        logic was_one;
        logic left_after_unrsv;
        step_up[g][c] = rsv_valid && rsv_mask[g] && rsv_class == qclass_e'(c);
        down_unrsv = unrsv_valid && unrsv_mask[g] && unrsv_class == qclass_e'(c);
        down_used = used_valid && used_port == port_t'(g) && used_class == qclass_e'(c);
        was_zero = rsv[g][c] == '0;
        was_one = rsv[g][c] == CountW'(1);
        underflow[g][c] = down_unrsv && was_zero && !step_up[g][c];
        step_unrsv[g][c] = down_unrsv && (!was_zero || step_up[g][c]);
        left_after_unrsv = step_unrsv[g][c] ? (!was_zero && !was_one) || (was_one && step_up[g][c]) :
            !was_zero || step_up[g][c];
        step_used[g][c] = down_used && left_after_unrsv;
        rsv_next[g][c] = rsv[g][c] + CountW'(step_up[g][c]) - CountW'(step_unrsv[g][c]) -
            CountW'(step_used[g][c]);
      end
    end
  end

  // RESERVATION TOTAL
  // A reservation comes late in the cycle from the issue stage of forwarding, and an enqueue
  // late from the queue's limit check. All the reservation's ports are of one class, so it adds
  // the count of its mask whatever the class. Every total a cycle can give is formed from the
  // register first, the steps of the cycle form a small signed change that selects one, and the
  // reservation's valid picks between the changes with and without it. A return never shares a
  // cycle with a reservation (the queue checker asserts it), so returns are counted without it.
  always_comb begin
    count_up    = '0;
    count_unrsv = '0;
    for (int g = 0; g < NUM_PORTS; g++) begin
      count_up = count_up + StepW'(rsv_mask[g]);
      for (int c = 0; c < NUM_QCLASS; c++) begin
        count_unrsv = count_unrsv + StepW'(unrsv_valid && unrsv_mask[g]
            && unrsv_class == qclass_e'(c) && rsv[g][c] != '0);
      end
    end
    delta_down = -DeltaW'(count_unrsv) - DeltaW'(|step_used);
    delta_up   = DeltaW'(count_up) + delta_down;
  end

  always_comb begin
    for (int k = 0; k < Deltas; k++) begin
      total_at[k] = rsv_total + SumW'($signed(DeltaW'(k)));
    end
    rsv_total_next = rsv_valid ? total_at[delta_up] : total_at[delta_down];
  end

  // CREDITS
  // A credit is published only while two entries remain after every
  // reservation, because forwarding reads it one cycle late. The room left
  // before this cycle's steps is formed from registers, and the steps, which
  // move depth and reservations by -3 to +2 together, are compared with it.
  // The outcome is formed for both values of the late reservation step, which
  // then selects one.
  localparam int RoomW = SumW + 1;

  logic [NUM_PORTS-1:0][NUM_QCLASS-1:0] list_ok;

  always_comb begin
    for (int g = 0; g < NUM_PORTS; g++) begin
      for (int c = 0; c < NUM_QCLASS; c++) begin
        logic signed [RoomW-1:0] room;
        logic signed [      3:0] steps;
        logic        [      1:0] ok;
        logic                    down_unrsv;
        logic                    down_used;
        logic                    was_zero;
        logic                    was_one;
        logic                    unrsv_step;
        logic                    used_step;
        room = $signed(RoomW'((c == int'(QC_RING)) ? glb.ring_limit : glb.local_limit)) -
            $signed(RoomW'(depth[g][c])) - $signed(RoomW'(rsv[g][c])) - RoomW'(2);
        down_unrsv = unrsv_valid && unrsv_mask[g] && unrsv_class == qclass_e'(c);
        down_used = used_valid && used_port == port_t'(g) && used_class == qclass_e'(c);
        was_zero = rsv[g][c] == '0;
        was_one = rsv[g][c] == CountW'(1);
        for (int up = 0; up < 2; up++) begin
          unrsv_step = down_unrsv && (!was_zero || up == 1);
          used_step = down_used && (unrsv_step ? (!was_zero && !was_one) || (was_one && up == 1) :
              !was_zero || up == 1);
          steps = 4'(depth_up[g][c]) - 4'(depth_down[g][c]) + 4'(up) - 4'(unrsv_step) -
              4'(used_step);
          ok[up] = room >= RoomW'(2) || (room >= -RoomW'(3) && steps <= 4'(room));
        end
        list_ok[g][c] = ok[step_up[g][c]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsv           <= '0;
      rsv_total     <= '0;
      credit        <= '0;
      rsv_underflow <= 1'b0;
    end else begin
      rsv           <= rsv_next;
      rsv_total     <= rsv_total_next;
      rsv_underflow <= |underflow;
      for (int g = 0; g < NUM_PORTS; g++) begin
        for (int c = 0; c < NUM_QCLASS; c++) begin
          credit[g][c] <= enable && port_up[g] && list_ok[g][c] &&
              rsv_total + SumW'(PoolMargin) <= SumW'(pool_free);
        end
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // only the depth limits apply here
  logic unused_glb;
  assign unused_glb = ^{glb.forget_time, glb.host_quota, glb.il0_quota, glb.il1_quota, glb.xgmii_attach, glb.gen_reserve, glb.hold_time};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
