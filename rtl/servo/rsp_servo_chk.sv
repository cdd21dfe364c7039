// Assertions of the servo.
module rsp_servo_chk
  import rsp_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic        [              30:0] freq_limit,
    input logic        [SERVO_WINDOW_W-1:0] window,
    input logic                             time_acquired,
    input logic                             set_valid,
    input logic                             step_busy,
    input logic                             slew_valid,
    input logic signed [              31:0] freq,
    input logic                             held_valid,
    input logic        [SERVO_WINDOW_W-1:0] held_age,
    input logic                             s6_valid,
    input logic                             step_mode,
    input logic                             emit,
    input logic        [      NUM_GMII-1:0] out_valid,
    input logic        [      NUM_GMII-1:0] out_take,
    input logic        [      NUM_GMII-1:0] out_load
);

  // STEP ONLY BEFORE ACQUISITION
  a_step_unacquired :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |-> !time_acquired);

  a_step_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) set_valid |-> step_busy);

  a_step_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(set_valid && slew_valid));

  // RATE WITHIN ITS LIMIT
  // The limit reaches the integrator through one register, so the rate follows a new limit
  // from the second cycle.
  a_freq_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ($signed(freq) <= $signed({1'b0, $past(freq_limit, 2)})) &&
                   ($signed(freq) >= -$signed({1'b0, $past(freq_limit, 2)})));

  // PAIRING
  a_held_age :
  assert property (@(posedge clk) disable iff (!rst_n) held_valid |-> held_age <= window);

  a_no_hold_in_step :
  assert property (@(posedge clk) disable iff (!rst_n) (s6_valid && step_mode) |-> emit);

  // SAMPLE REGISTERS NEVER OVERWRITTEN
  for (genvar port = 0; port < NUM_GMII; port++) begin : g_port
    a_no_overrun :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_load[port] |-> (!out_valid[port] || out_take[port]));
  end

endmodule

bind rsp_servo rsp_servo_chk u_servo_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .freq_limit   (cfg.freq_limit),
    .window       (cfg.window),
    .time_acquired(time_acquired),
    .set_valid    (set_valid),
    .step_busy    (step_busy),
    .slew_valid   (slew_valid),
    .freq         (freq),
    .held_valid   (held_valid),
    .held_age     (held_age),
    .s6_valid     (s6_valid),
    .step_mode    (step_mode),
    .emit         (emit),
    .out_valid    (u_sample.out_valid),
    .out_take     (u_sample.out_take),
    .out_load     (u_sample.out_load)
);
