// Checker of the split event counter: one step per event, wrapping.
module rsp_event_counter_chk #(
    parameter int WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             event_in,
    input logic [WIDTH-1:0] value
);

  a_reset_zero :
  assert property (@(posedge clk) !rst_n |=> value == '0);

  a_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> value == WIDTH'($past(
      value
  ) + WIDTH'($past(
      event_in
  ))));

endmodule

bind rsp_event_counter rsp_event_counter_chk #(
    .WIDTH(WIDTH)
) u_event_counter_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .event_in(event_in),
    .value   (value)
);
