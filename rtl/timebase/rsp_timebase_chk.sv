// Assertions of the time base.
module rsp_timebase_chk
  import rsp_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input res_t      res,
    input ptp_time_t ptp,
    input logic      set_seen,
    input logic      pps
);

  localparam logic [NS_W-1:0] NsPerSec = NS_W'(1_000_000_000);
  localparam int MaxStep = 6;  // ns per cycle with the largest offset and slew

  logic started;
  logic [NS_W-1:0] last_field;
  logic [SEC_W-1:0] last_sec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else begin
      started <= 1'b1;
    end
    last_field <= ptp.ns;
    last_sec   <= ptp.sec;
  end

  // COUNTERS
  a_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) ptp.ns < NsPerSec);

  a_res_advances :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> res > $past(res));

  // The 48-bit seconds wrap to zero, which is the one step down that counts as forward.
  logic sec_wrapped;

  assign sec_wrapped = (last_sec == '1) && (ptp.sec == '0);

  a_ptp_never_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && !set_seen |-> ptp.sec > last_sec || sec_wrapped ||
      (ptp.sec == last_sec && ptp.ns >= last_field));

  a_second_wrap_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && !set_seen && ptp.sec != last_sec |->
      ptp.sec == last_sec + 1'b1 && ptp.ns + (NsPerSec - last_field) <= NS_W'(MaxStep));

  a_step_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    started && !set_seen && ptp.sec == last_sec |-> ptp.ns - last_field <= NS_W'(MaxStep));

  // PULSES
  a_pps_at_second :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      pps
  ) |-> $past(
      ptp.sec
  ) != $past(
      ptp.sec, 2
  ));

endmodule

bind rsp_timebase rsp_timebase_chk u_timebase_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .res     (time_o.res),
    .ptp     (time_o.ptp),
    .set_seen(set_seen),
    .pps     (pps)
);
