// Wrapping event counter whose carry into the upper half is taken a cycle late.
module rsp_event_counter #(
    parameter int WIDTH = 32,
    parameter int LOW_WIDTH = 16,
    parameter int INC_WIDTH = 1  // events that can be counted in one cycle, as a count
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [INC_WIDTH-1:0] increment,
    output logic [    WIDTH-1:0] value
);

  localparam int HighWidth = WIDTH - LOW_WIDTH;

  logic [LOW_WIDTH-1:0] low;
  logic [  LOW_WIDTH:0] low_sum;
  logic [HighWidth-1:0] high;
  logic [HighWidth-1:0] high_next;  // always high + 1
  logic                 carry;

  // LOW HALF
  assign low_sum = {1'b0, low} + (LOW_WIDTH + 1)'(increment);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low   <= '0;
      carry <= 1'b0;
    end else begin
      low   <= low_sum[LOW_WIDTH-1:0];
      carry <= low_sum[LOW_WIDTH];
    end
  end

  // HIGH HALF
  // The pending carry selects the precomputed increment, so a read never sees the low half
  // wrapped without the high half having moved.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high      <= '0;
      high_next <= HighWidth'(1);
    end else if (carry) begin
      high      <= high_next;
      high_next <= high_next + 1'b1;
    end
  end

  assign value = {carry ? high_next : high, low};

endmodule
