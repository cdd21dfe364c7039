// Assertions of the 10 Gb/s MAC, bound into rsp_xmac.
module rsp_xmac_chk
  import rsp_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          xgmii_rx_clk,
    input logic                          xgmii_rx_rst_n,
    input logic                          xgmii_tx_clk,
    input logic                          xgmii_tx_rst_n,
    input logic        [    XGMII_W-1:0] xgmii_txd,
    input logic        [XGMII_LANES-1:0] xgmii_txc,
    input logic                          rx_valid,
    input logic                          rx_ready,
    input word_t                         rx_word,
    input logic                          rx_ts_valid,
    input logic                          tx_valid,
    input logic                          tx_ready,
    input word_t                         tx_word,
    input logic                          tx_ts_valid,
    input mac_rx_evt_t                   rx_evt,
    input logic                          tx_frame,
    input logic                          tx_drained,
    input logic                          rx_fifo_push,
    input logic                          rx_fifo_full,
    input logic                          tx_fifo_push,
    input logic                          tx_fifo_full,
    input logic                          rx_owed_push,
    input logic                          rx_owed_room,
    input logic                          rx_emit_held,
    input logic                          rx_end_valid,
    input logic                          tx_timed_event,
    input logic                          tx_untimed_start,
    input logic                          tx_timed_start,
    input logic                          tx_timed_late,     // the timed start is past its gap
    input logic                          tx_handed,
    input logic                          tx_finished,
    input logic                          tx_flush_start,
    input logic        [            4:0] tx_pending,
    input logic        [            4:0] tx_lost
);

  // STREAM HANDSHAKES
  a_rx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    rx_valid && !rx_ready |=> rx_valid && $stable(
      rx_word
  ));

  a_tx_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    tx_valid && !tx_ready |=> tx_valid && $stable(
      tx_word
  ));

  // RECEIVE FRAMING
  logic rx_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_open <= 1'b0;
    end else if (rx_valid && rx_ready) begin
      rx_open <= !rx_word.eof;
    end
  end

  a_rx_sof_first :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && !rx_open |-> rx_word.sof);

  a_rx_sof_once :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid && rx_open |-> !rx_word.sof);

  a_rx_ts_with_sof :
  assert property (@(posedge clk) disable iff (!rst_n) rx_ts_valid |-> rx_valid && rx_word.sof);

  a_tx_ts_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tx_ts_valid |=> !tx_ts_valid);

  a_rx_evt_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rx_evt));

  // A drained frame is never also a sent one.
  a_tx_drained_apart :
  assert property (@(posedge clk) disable iff (!rst_n) tx_drained |-> !tx_frame);

  // CROSSING FIFOS AND THE RECEIVE END QUEUE
  a_rx_fifo_not_full :
  assert property (@(posedge xgmii_rx_clk) disable iff (!xgmii_rx_rst_n)
    rx_fifo_push |-> !rx_fifo_full);

  a_tx_fifo_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) tx_fifo_push |-> !tx_fifo_full);

  a_rx_owed_room :
  assert property (@(posedge xgmii_rx_clk) disable iff (!xgmii_rx_rst_n)
    rx_owed_push |-> rx_owed_room);

  a_rx_one_write :
  assert property (@(posedge xgmii_rx_clk) disable iff (!xgmii_rx_rst_n)
    !(rx_emit_held && rx_end_valid));

  c_rx_owed :
  cover property (@(posedge xgmii_rx_clk) disable iff (!xgmii_rx_rst_n) rx_owed_push);

  // TRANSMIT LANES
  // A start character is only ever driven in lane 0 or lane 4.
  logic [XGMII_LANES-1:0] tx_start_lanes;

  always_comb begin
    for (int i = 0; i < XGMII_LANES; i++) begin
      tx_start_lanes[i] = xgmii_txc[i] && xgmii_txd[8*i+:8] == XGMII_START;
    end
  end

  a_tx_start_lane :
  assert property (@(posedge xgmii_tx_clk) disable iff (!xgmii_tx_rst_n)
    (tx_start_lanes & 8'hEE) == '0);

  a_tx_one_start_event :
  assert property (@(posedge xgmii_tx_clk) disable iff (!xgmii_tx_rst_n)
    !(tx_timed_event && tx_untimed_start));

  a_tx_timed_lane :
  assert property (@(posedge xgmii_tx_clk) disable iff (!xgmii_tx_rst_n)
    tx_timed_start |-> tx_timed_late);

  // TRANSMIT LOSS COUNT
  a_tx_end_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_finished && !tx_flush_start |-> tx_pending != '0);

  a_tx_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n) tx_handed |-> tx_pending != '1);

  a_tx_lost_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      tx_flush_start |-> 6'(tx_lost) + 6'(tx_pending) < 6'd31);

  a_tx_lost_paid :
  assert property (@(posedge clk) disable iff (!rst_n) tx_flush_start |-> ##[0:40] tx_lost == '0);

  // TRANSMIT GAP
  // At least five control lanes other than a start follow a terminate before
  // the next start character.
  localparam int MinIdle = 5;

  logic [3:0] idle_run;
  logic [3:0] run_next;
  logic       gap_short;

  always_comb begin
    run_next  = idle_run;
    gap_short = 1'b0;
    for (int i = 0; i < XGMII_LANES; i++) begin
      if (tx_start_lanes[i]) begin
        gap_short = gap_short || run_next < 4'(MinIdle);
        run_next  = '1;
      end else if (xgmii_txc[i] && xgmii_txd[8*i+:8] == XGMII_TERMINATE) begin
        run_next = '0;
      end else if (xgmii_txc[i] && run_next != '1) begin
        run_next = run_next + 1'b1;
      end
    end
  end

  always_ff @(posedge xgmii_tx_clk) begin
    if (!xgmii_tx_rst_n) begin
      idle_run <= '1;
    end else begin
      idle_run <= run_next;
    end
  end

  a_tx_gap :
  assert property (@(posedge xgmii_tx_clk) disable iff (!xgmii_tx_rst_n) !gap_short);

endmodule

bind rsp_xmac rsp_xmac_chk u_xmac_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .xgmii_rx_clk    (xgmii_rx_clk),
    .xgmii_rx_rst_n  (xgmii_rx_rst_n),
    .xgmii_tx_clk    (xgmii_tx_clk),
    .xgmii_tx_rst_n  (xgmii_tx_rst_n),
    .xgmii_txd       (xgmii_txd),
    .xgmii_txc       (xgmii_txc),
    .rx_valid        (rx_o.valid),
    .rx_ready        (rx_o.ready),
    .rx_word         (rx_o.word),
    .rx_ts_valid     (rx_ts_o.valid),
    .tx_valid        (tx_i.valid),
    .tx_ready        (tx_i.ready),
    .tx_word         (tx_i.word),
    .tx_ts_valid     (tx_ts_o.valid),
    .rx_evt          (rx_evt),
    .tx_frame        (tx_evt.frame),
    .tx_drained      (tx_pulse_ok[3]),
    .rx_fifo_push    (u_rx_fifo.push),
    .rx_fifo_full    (u_rx_fifo.full),
    .tx_fifo_push    (u_tx_fifo.push),
    .tx_fifo_full    (u_tx_fifo.full),
    .rx_owed_push    (u_rx.owed_push),
    .rx_owed_room    (u_rx.owed_ready),
    .rx_emit_held    (u_rx.emit_held),
    .rx_end_valid    (u_rx.end_valid),
    .tx_timed_event  (u_tx.timed_event),
    .tx_untimed_start(u_tx.token_3.kind == 2'd1 && !u_tx.token_3.timed),
    .tx_timed_start  (u_tx.issue.kind == 2'd1 && u_tx.issue.timed),
    .tx_timed_late   ($signed(u_tx.halves) <= 0),
    .tx_handed       (tx_handed),
    .tx_finished     (tx_finished),
    .tx_flush_start  (tx_flush_start),
    .tx_pending      (tx_pending),
    .tx_lost         (tx_lost)
);
