// Flat-port shell that starts an egress tagger from reset.
module eq_tagger
  import rsp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // STREAM IN
    input  logic    in_valid,
    output logic    in_ready,
    input  word_t   in_word,
    input  action_t in_act,

    // STREAM OUT
    output logic    out_valid,
    input  logic    out_ready,
    output word_t   out_word,
    output action_t out_act
);

  // Reset on the first edge, because before it the registers hold states that
  // no reset leads to.
  logic started = 1'b0;
  logic reset_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign reset_n = rst_n && started;

  rsp_stream_if in_s ();
  rsp_stream_if out_s ();

  assign in_s.valid = in_valid;
  assign in_s.word = in_word;
  assign in_s.act = in_act;
  assign in_ready = in_s.ready;
  assign out_valid = out_s.valid;
  assign out_word = out_s.word;
  assign out_act = out_s.act;
  assign out_s.ready = out_ready;

  rsp_tagger u_tagger (
      .clk  (clk),
      .rst_n(reset_n),
      .in_i (in_s),
      .out_o(out_s)
  );
endmodule
