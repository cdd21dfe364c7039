// Assertions on port 4's whole-frame output FIFO.
module rsp_bufmgr_frame_fifo_chk
  import rsp_pkg::*;
#(
    parameter  int DEPTH  = 256,
    localparam int LevelW = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic  [       1:0] push,
    input logic               in_eof0,
    input logic               in_eof1,
    input logic               out_valid,
    input logic               out_ready,
    input word_t              out_word,
    input logic  [LevelW-1:0] level
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // EOF WORDS HELD
  logic [LevelW-1:0] eofs;
  logic              eof_in;
  logic              eof_out;

  assign eof_in  = (push == 2'd2) ? (in_eof0 || in_eof1) : (push == 2'd1 && in_eof0);
  assign eof_out = out_valid && out_ready && out_word.eof;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eofs <= '0;
    end else begin
      eofs <= eofs + LevelW'(eof_in) - LevelW'(eof_out);
    end
  end

  a_whole_frame :
  assert property (out_valid && out_word.sof |-> eofs != '0)
  else $error("port 4 frame leaves its output FIFO before its eof word is in");

  a_pair_one_eof :
  assert property (push == 2'd2 |-> !in_eof0)
  else $error("a pair into port 4's output FIFO ends a frame on its first word");

  a_level :
  assert property ((LevelW + 1)'(level) <= (LevelW + 1)'(DEPTH) + (LevelW + 1)'(out_valid))
  else $error("port 4's output FIFO holds more than %0d words", DEPTH);

  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_word))
  else $error("port 4's output word changed before it was taken");

endmodule

bind rsp_bufmgr_frame_fifo rsp_bufmgr_frame_fifo_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .in_eof0  (in_word0.eof),
    .in_eof1  (in_word1.eof),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_word (out_word),
    .level    (level)
);
