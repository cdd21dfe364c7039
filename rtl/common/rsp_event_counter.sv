// Wrapping event counter whose carry into the upper half is taken a cycle late.
module rsp_event_counter #(
    parameter int WIDTH = 32,
    parameter int LOW_WIDTH = 16
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             event_in,
    output logic [WIDTH-1:0] value
);

  localparam int HighWidth = WIDTH - LOW_WIDTH;

  logic [LOW_WIDTH-1:0] low;
  logic [HighWidth-1:0] high;
  logic [HighWidth-1:0] high_next;  // always high + 1
  logic                 carry;

  // LOW HALF
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low   <= '0;
      carry <= 1'b0;
    end else begin
      carry <= event_in && (&low);
      if (event_in) begin
        low <= low + 1'b1;
      end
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
