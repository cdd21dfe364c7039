// Checker of the split event counter: one step per counted event, wrapping.
module rsp_event_counter_chk #(
    parameter int WIDTH = 32,
    parameter int INC_WIDTH = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [INC_WIDTH-1:0] increment,
    input logic [    WIDTH-1:0] value
);

  a_reset_zero :
  assert property (@(posedge clk) !rst_n |=> value == '0);

  a_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> value == WIDTH'($past(
      value
  ) + WIDTH'($past(
      increment
  ))));

endmodule

bind rsp_event_counter rsp_event_counter_chk #(
    .WIDTH    (WIDTH),
    .INC_WIDTH(INC_WIDTH)
) u_event_counter_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .increment(increment),
    .value    (value)
);
