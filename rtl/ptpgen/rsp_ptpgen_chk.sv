// Assertions of the PTP generator.
module rsp_ptpgen_chk
  import rsp_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        valid,
    input logic        ready,
    input word_t       word,
    input logic  [3:0] dest,
    input logic  [1:0] kind
);

  // HANDSHAKE
  rsp_stream_hold_chk #(
      .CHECK_ACT(1'b0)
  ) u_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(valid),
      .ready(ready),
      .word (word),
      .act  ('0)
  );

  // FRAMES
  logic in_frame;

  always_ff @(posedge clk) begin
    if (!rst_n) in_frame <= 1'b0;
    else if (valid && ready) in_frame <= !word.eof;
  end

  a_dest_steady :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame |-> $stable(dest));

  a_kind_steady :
  assert property (@(posedge clk) disable iff (!rst_n) in_frame |-> $stable(kind));

  a_sof_first :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> (word.sof == !in_frame));

  // FOLLOW_UP ORDER
  localparam logic [1:0] KindSync = 2'd0;
  localparam logic [1:0] KindFollowUp = 2'd1;

  logic [1:0] last_kind;
  logic [3:0] last_dest;
  logic       last_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_seen <= 1'b0;
      last_kind <= KindSync;
      last_dest <= '0;
    end else if (valid && ready && word.eof) begin
      last_seen <= 1'b1;
      last_kind <= kind;
      last_dest <= dest;
    end
  end

  a_follow_up_after_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid && word.sof && (kind == KindFollowUp)
      |-> last_seen && (last_kind == KindSync) && (last_dest == dest));

endmodule

bind rsp_ptpgen rsp_ptpgen_chk u_ptpgen_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(gen_o.valid),
    .ready(gen_o.ready),
    .word (gen_o.word),
    .dest (gen_dest),
    .kind (kind)
);
