// Flop FIFO that takes and gives up to two words a cycle.
module rsp_bufmgr_fifo #(
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 4,
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic [      1:0] push,      // words written, in_data0 first
    input logic [WIDTH-1:0] in_data0,
    input logic [WIDTH-1:0] in_data1,

    input  logic [       1:0] pop,        // words taken from the head
    output logic [ WIDTH-1:0] out_data0,  // head
    output logic [ WIDTH-1:0] out_data1,  // word behind the head
    output logic [CountW-1:0] count
);

  localparam int PtrW = $clog2(DEPTH);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PtrW-1:0] wr_ptr;
  logic [PtrW-1:0] rd_ptr;
  logic [PtrW-1:0] wr_ptr_next;
  logic [PtrW-1:0] rd_ptr_next;

  assign wr_ptr_next = wr_ptr + 1'b1;
  assign rd_ptr_next = rd_ptr + 1'b1;
  assign out_data0   = mem[rd_ptr];
  assign out_data1   = mem[rd_ptr_next];

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      wr_ptr <= wr_ptr + PtrW'(push);
      rd_ptr <= rd_ptr + PtrW'(pop);
      count  <= count + CountW'(push) - CountW'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push != '0) begin
      mem[wr_ptr] <= in_data0;
    end
    if (push == 2'd2) begin
      mem[wr_ptr_next] <= in_data1;
    end
  end

endmodule
