// Assertions bound to every transparent clock rewriter.
module rsp_tc_chk
  import rsp_pkg::*;
#(
    parameter int OWED_W = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 in_valid,
    input logic                 in_ready,
    input word_t                in_word,
    input action_t              in_act,
    input logic                 out_valid,
    input logic                 out_ready,
    input word_t                out_word,
    input logic                 out_timed,    // ptp_event of the outgoing action
    input logic                 hold_start,   // first correctionField word taken into the hold
    input logic                 waiting,      // correctionField words held
    input logic                 event_in,     // egress time of the held frame known
    input logic                 releasing,    // a held word is offered
    input logic                 tx_in_reset,
    input logic                 sof_out,      // sof word taken by the MAC
    input logic                 lost,         // current frame dropped by a transmit reset
    input logic    [OWED_W-1:0] owed
);

  localparam int CountW = 16;
  localparam int ReleaseBound = 8;  // cycles from the egress event to the held word offered

  // HANDSHAKES
  rsp_stream_hold_chk u_in_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(in_valid),
      .ready(in_ready),
      .word (in_word),
      .act  (in_act)
  );

  rsp_stream_hold_chk #(
      .CHECK_ACT(1'b0)
  ) u_out_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .word (out_word),
      .act  ('0)
  );

  a_out_no_meta :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !out_word.meta);

  // HOLD
  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting && event_in |-> ##[1:ReleaseBound] !waiting);

  a_lost_no_event :
  assert property (@(posedge clk) disable iff (!rst_n) lost |-> !event_in);

  a_no_take_while_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (waiting || releasing) |-> !(in_valid && in_ready));

  // TIMED START
  // The 10 Gb/s MAC starts a frame with ptp_event on its sof word a fixed time after its egress
  // event, so every frame whose words are held must carry the flag.
  logic timed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timed <= 1'b0;
    end else if (out_valid && out_ready && out_word.sof) begin
      timed <= out_timed;
    end
  end

  a_held_frame_timed :
  assert property (@(posedge clk) disable iff (!rst_n) hold_start |-> timed);

  // TRANSMIT RESET
  // Only a sof taken in the reset cycle itself may be owed after it.
  a_owed_reset :
  assert property (@(posedge clk) disable iff (!rst_n) tx_in_reset && !sof_out |=> owed == '0);

  a_owed_reset_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_in_reset && sof_out |=> owed == OWED_W'(1));

  a_no_wait_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) waiting && tx_in_reset |=> !waiting);

  a_lost_released :
  assert property (@(posedge clk) disable iff (!rst_n) waiting && lost |=> !waiting);

  // FRAME COUNT
  logic [CountW-1:0] frames_in;
  logic [CountW-1:0] frames_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_in  <= '0;
      frames_out <= '0;
    end else begin
      if (in_valid && in_ready && !in_word.meta && in_word.eof) begin
        frames_in <= frames_in + 1'b1;
      end
      if (out_valid && out_ready && out_word.eof) begin
        frames_out <= frames_out + 1'b1;
      end
    end
  end

  // A frame leaves with its last word, or one held word later.
  a_frames_balance :
  assert property (@(posedge clk) disable iff (!rst_n)
      CountW'(frames_in - frames_out) <= CountW'(1));

endmodule

bind rsp_tc rsp_tc_chk #(
    .OWED_W(OwedW)
) u_tc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_i.valid),
    .in_ready   (in_i.ready),
    .in_word    (in_i.word),
    .in_act     (in_i.act),
    .out_valid  (out_o.valid),
    .out_ready  (out_o.ready),
    .out_word   (out_o.word),
    .out_timed  (out_o.act.ptp_event),
    .hold_start (data_take && hold_word && !hold_count),
    .waiting    (state == TC_WAIT),
    .event_in   (event_in),
    .releasing  (release_word),
    .tx_in_reset(tx_in_reset),
    .sof_out    (sof_out),
    .lost       (lost),
    .owed       (owed)
);
