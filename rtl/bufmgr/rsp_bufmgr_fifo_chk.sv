// Assertions on the two-word FIFOs of the buffer's writers and readers.
module rsp_bufmgr_fifo_chk #(
    parameter  int DEPTH  = 4,
    localparam int CountW = $clog2(DEPTH + 1)
) (
    input logic              clk,
    input logic              rst_n,
    input logic [       1:0] push,
    input logic [       1:0] pop,
    input logic [CountW-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_push_limit :
  assert property (push != 2'd3 && pop != 2'd3)
  else $error("more than two words moved in one cycle");

  a_no_overflow :
  assert property ((CountW + 1)'(count) + (CountW + 1)'(push) - (CountW + 1)'(pop) <=
      (CountW + 1)'(DEPTH))
  else $error("FIFO of %0d words overflows", DEPTH);

  a_no_underflow :
  assert property ((CountW + 1)'(pop) <= (CountW + 1)'(count))
  else $error("FIFO pops a word it does not hold");

endmodule

bind rsp_bufmgr_fifo rsp_bufmgr_fifo_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .count(count)
);
