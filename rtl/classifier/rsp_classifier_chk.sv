// Assertions bound to every ingress classifier.
module rsp_classifier_chk
  import rsp_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     in_valid,
    input logic     in_ready,
    input word_t    in_word,
    input logic     out_valid,
    input logic     out_ready,
    input word_t    out_word,
    input logic     admit_valid,
    input logic     trunc_valid,
    input logic     truncated,
    input logic     hdr_valid,
    input logic     hdr_ready,
    input hdr_rec_t hdr_rec,
    input logic     end_valid,
    input logic     end_ready,
    input end_rec_t end_rec,
    input logic     ptp_valid,
    input logic     ptp_ready,
    input ptp_rec_t ptp_rec,
    input logic     busy
);

  localparam int CountW = 16;

  // HANDSHAKES
  logic in_stalled;
  word_t in_word_q;
  logic out_stalled;
  word_t out_word_q;
  logic hdr_stalled;
  hdr_rec_t hdr_rec_q;
  logic end_stalled;
  end_rec_t end_rec_q;
  logic ptp_stalled;
  ptp_rec_t ptp_rec_q;

  always_ff @(posedge clk) begin
    in_stalled  <= rst_n && in_valid && !in_ready;
    in_word_q   <= in_word;
    out_stalled <= rst_n && out_valid && !out_ready;
    out_word_q  <= out_word;
    hdr_stalled <= rst_n && hdr_valid && !hdr_ready;
    hdr_rec_q   <= hdr_rec;
    end_stalled <= rst_n && end_valid && !end_ready;
    end_rec_q   <= end_rec;
    ptp_stalled <= rst_n && ptp_valid && !ptp_ready;
    ptp_rec_q   <= ptp_rec;
  end

  a_in_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_stalled |-> in_valid && (in_word == in_word_q));

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_stalled |-> out_valid && (out_word == out_word_q));

  a_hdr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_stalled |-> hdr_valid && (hdr_rec == hdr_rec_q));

  a_end_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_stalled |-> end_valid && (end_rec == end_rec_q));

  a_ptp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptp_stalled |-> ptp_valid && (ptp_rec == ptp_rec_q));

  a_admit_with_sof :
  assert property (@(posedge clk) disable iff (!rst_n)
      admit_valid |-> out_valid && out_ready && out_word.sof);

  // OUTPUT FRAMING
  a_sof_is_meta :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_word.sof == out_word.meta) && !(out_word.meta && out_word.eof));

  a_busy_on_sof :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_word.sof |-> busy);

  // RECORD ORDER
  logic [CountW-1:0] frames_in;
  logic [CountW-1:0] hdr_taken;
  logic [CountW-1:0] end_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frames_in <= '0;
      hdr_taken <= '0;
      end_taken <= '0;
    end else begin
      if (in_valid && in_ready && in_word.eof) begin
        frames_in <= frames_in + 1'b1;
      end
      if (hdr_valid && hdr_ready) begin
        hdr_taken <= hdr_taken + 1'b1;
      end
      if (end_valid && end_ready) begin
        end_taken <= end_taken + 1'b1;
      end
    end
  end

  // Every frame gives one header record and then one end record, and at most
  // three frames have ended without their end record taken.
  a_end_after_hdr :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> CountW'(hdr_taken - end_taken) != '0);

  a_hdr_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      CountW'(hdr_taken - end_taken) <= CountW'(3));

  a_end_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      CountW'(frames_in - end_taken) <= CountW'(3));

  a_no_idle_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> (frames_in == end_taken));

  // EOF ERR AGAINST THE RECORDS
  // The err of every eof word handed to the buffer must say what forwarding
  // reads from the records: the receive err or an LSDU size mismatch of a
  // tagged frame. A frame the buffer truncated is errored whatever its eof word said.
  localparam int QueueDepth = 8;
  localparam int PtrW = $clog2(QueueDepth);

  logic [QueueDepth-1:0] eof_err_q;
  logic [QueueDepth-1:0] hsr_q;
  logic [QueueDepth-1:0] trunc_q;
  logic [QueueDepth-1:0] want_err_q;
  logic [QueueDepth-1:0] want_trunc_q;
  logic [PtrW:0] eof_wr;
  logic [PtrW:0] eof_rd;
  logic [PtrW:0] hsr_wr;
  logic [PtrW:0] hsr_rd;
  logic [PtrW:0] trunc_wr;
  logic [PtrW:0] trunc_rd;
  logic [PtrW:0] want_wr;
  logic [PtrW:0] want_rd;
  logic out_eof;
  logic end_take;
  logic end_hsr;
  logic end_trunc;
  logic end_errored;
  logic compare;
  logic got_err;
  logic want_err;
  logic want_trunc;

  assign out_eof = out_valid && out_ready && out_word.eof;
  assign end_take = end_valid && end_ready;
  assign end_hsr = hsr_q[hsr_rd[PtrW-1:0]];
  assign end_trunc = end_rec.admitted && trunc_q[trunc_rd[PtrW-1:0]];
  assign end_errored = end_rec.err || (end_hsr && !end_rec.hsr_lsdu_ok);
  assign compare = (eof_wr != eof_rd) && (want_wr != want_rd);
  assign got_err = eof_err_q[eof_rd[PtrW-1:0]];
  assign want_err = want_err_q[want_rd[PtrW-1:0]];
  assign want_trunc = want_trunc_q[want_rd[PtrW-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eof_wr   <= '0;
      eof_rd   <= '0;
      hsr_wr   <= '0;
      hsr_rd   <= '0;
      trunc_wr <= '0;
      trunc_rd <= '0;
      want_wr  <= '0;
      want_rd  <= '0;
    end else begin
      if (out_eof) begin
        eof_err_q[eof_wr[PtrW-1:0]] <= out_word.err;
        eof_wr <= eof_wr + 1'b1;
      end
      if (hdr_valid && hdr_ready) begin
        hsr_q[hsr_wr[PtrW-1:0]] <= hdr_rec.hsr;
        hsr_wr <= hsr_wr + 1'b1;
      end
      if (trunc_valid) begin
        trunc_q[trunc_wr[PtrW-1:0]] <= truncated;
        trunc_wr <= trunc_wr + 1'b1;
      end
      if (end_take) begin
        want_err_q[want_wr[PtrW-1:0]] <= end_errored;
        want_trunc_q[want_wr[PtrW-1:0]] <= end_trunc;
        want_wr <= want_wr + 1'b1;
        hsr_rd <= hsr_rd + 1'b1;
        if (end_rec.admitted) begin
          trunc_rd <= trunc_rd + 1'b1;
        end
      end
      if (compare) begin
        eof_rd  <= eof_rd + 1'b1;
        want_rd <= want_rd + 1'b1;
      end
    end
  end

  a_trunc_before_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_take && end_rec.admitted |-> trunc_wr != trunc_rd);

  a_eof_err_is_errored :
  assert property (@(posedge clk) disable iff (!rst_n)
      compare |-> want_trunc ? want_err : (got_err == want_err));

  a_scoreboard_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      (PtrW + 1)'(eof_wr - eof_rd) < (PtrW + 1)'(QueueDepth) &&
      (PtrW + 1)'(want_wr - want_rd) < (PtrW + 1)'(QueueDepth));

endmodule

bind rsp_classifier rsp_classifier_chk u_classifier_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_i.valid),
    .in_ready   (in_i.ready),
    .in_word    (in_i.word),
    .out_valid  (out_o.valid),
    .out_ready  (out_o.ready),
    .out_word   (out_o.word),
    .admit_valid(admit_i.valid),
    .trunc_valid(admit_i.trunc_valid),
    .truncated  (admit_i.truncated),
    .hdr_valid  (hdr_o.valid),
    .hdr_ready  (hdr_o.ready),
    .hdr_rec    (hdr_o.rec),
    .end_valid  (end_o.valid),
    .end_ready  (end_o.ready),
    .end_rec    (end_o.rec),
    .ptp_valid  (ptp_o.valid),
    .ptp_ready  (ptp_o.ready),
    .ptp_rec    (ptp_o.rec),
    .busy       (busy)
);
