// Checker of the asynchronous FIFO: gray steps of one bit, frozen pointers in reset, bounded fill.
module rsp_async_fifo_chk #(
    parameter int DEPTH_LOG2 = 4,
    localparam int PtrW = DEPTH_LOG2 + 1
) (
    input logic            wr_clk,
    input logic            wr_rst_n,
    input logic            wr_flush,
    input logic            wr_walk,
    input logic            push,
    input logic            full,
    input logic [PtrW-1:0] wr_bin,
    input logic [PtrW-1:0] wr_gray,
    input logic [PtrW-1:0] rd_gray_at_wr,
    input logic            rd_clk,
    input logic            rd_rst_n,
    input logic            rd_flush,
    input logic            rd_walk,
    input logic            pop,
    input logic [PtrW-1:0] rd_bin,
    input logic [PtrW-1:0] rd_gray,
    input logic [PtrW-1:0] wr_gray_at_rd
);

  localparam int Depth = 1 << DEPTH_LOG2;

  function automatic logic [PtrW-1:0] gray2bin(input logic [PtrW-1:0] gray);
    logic [PtrW-1:0] bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = PtrW - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // GRAY CODE
  // The step checks start at the second edge of each clock, once $past holds a real sample.
  logic wr_started;
  logic rd_started;

  initial begin
    wr_started = 1'b0;
    rd_started = 1'b0;
  end

  always @(posedge wr_clk) wr_started <= 1'b1;
  always @(posedge rd_clk) rd_started <= 1'b1;

  a_wr_gray_one_bit :
  assert property (@(posedge wr_clk) wr_started |-> $countones(wr_gray ^ $past(wr_gray)) <= 1);

  a_rd_gray_one_bit :
  assert property (@(posedge rd_clk) rd_started |-> $countones(rd_gray ^ $past(rd_gray)) <= 1);

  a_wr_frozen_in_reset :
  assert property (@(posedge wr_clk) wr_started && !wr_rst_n |=> $stable(wr_gray));

  a_rd_frozen_in_reset :
  assert property (@(posedge rd_clk) rd_started && !rd_rst_n |=> $stable(rd_gray));

  a_wr_gray_follows_bin :
  assert property (@(posedge wr_clk) !wr_flush |-> wr_gray == (wr_bin ^ (wr_bin >> 1)));

  a_rd_gray_follows_bin :
  assert property (@(posedge rd_clk) !rd_flush |-> rd_gray == (rd_bin ^ (rd_bin >> 1)));

  // A pointer is cleared only while the other side flushes. The other clock's
  // flush is sampled here as a plain level, which a simulation checker may do.
  a_wr_walk_while_rd_flushes :
  assert property (@(posedge wr_clk) wr_walk |-> rd_flush);

  a_rd_walk_while_wr_flushes :
  assert property (@(posedge rd_clk) rd_walk |-> wr_flush);

  // FILL
  a_no_push_when_full :
  assert property (@(posedge wr_clk) push |-> !full && !wr_flush);

  a_no_pop_in_flush :
  assert property (@(posedge rd_clk) pop |-> !rd_flush && rd_gray != wr_gray_at_rd);

  a_wr_fill :
  assert property (@(posedge wr_clk) !wr_flush |-> PtrW'(wr_bin - gray2bin(
      rd_gray_at_wr
  )) <= PtrW'(Depth));

  a_rd_fill :
  assert property (@(posedge rd_clk) !rd_flush |-> PtrW'(gray2bin(
      wr_gray_at_rd
  ) - rd_bin) <= PtrW'(Depth));

endmodule

bind rsp_async_fifo rsp_async_fifo_chk #(
    .DEPTH_LOG2(DEPTH_LOG2)
) u_async_fifo_chk (
    .wr_clk       (wr_clk),
    .wr_rst_n     (wr_rst_n),
    .wr_flush     (wr_flush),
    .wr_walk      (wr_walk),
    .push         (push),
    .full         (full),
    .wr_bin       (wr_bin),
    .wr_gray      (wr_gray),
    .rd_gray_at_wr(rd_gray_at_wr),
    .rd_clk       (rd_clk),
    .rd_rst_n     (rd_rst_n),
    .rd_flush     (rd_flush),
    .rd_walk      (rd_walk),
    .pop          (pop),
    .rd_bin       (rd_bin),
    .rd_gray      (rd_gray),
    .wr_gray_at_rd(wr_gray_at_rd)
);
