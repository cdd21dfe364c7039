// Assertions of the port MAC, bound into every rsp_mac instance.
module rsp_mac_chk
  import rsp_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              gmii_rx_clk,
    input logic              gmii_rx_rst_n,
    input logic              gmii_tx_clk,
    input logic              gmii_tx_rst_n,
    input logic              gmii_tx_en,
    input logic              rx_valid,
    input logic              rx_ready,
    input word_t             rx_word,
    input logic              rx_ts_valid,
    input logic              tx_valid,
    input logic              tx_ready,
    input word_t             tx_word,
    input logic              tx_ts_valid,
    input mac_rx_evt_t       rx_evt,
    input logic              rx_fifo_push,
    input logic              rx_fifo_full,
    input logic              tx_fifo_push,
    input logic              tx_fifo_full,
    input logic              rx_waiting,      // a sof word waits for its timestamp
    input logic              ts_queue_push,
    input logic              ts_queue_room,
    input logic              tx_handed,
    input logic              tx_finished,
    input logic              tx_flush_start,
    input logic        [4:0] tx_pending,
    input logic        [4:0] tx_lost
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

  a_rx_no_meta :
  assert property (@(posedge clk) disable iff (!rst_n) rx_valid |-> !rx_word.meta);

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

  // TIMESTAMPS
  a_rx_ts_with_sof :
  assert property (@(posedge clk) disable iff (!rst_n) rx_ts_valid |-> rx_valid && rx_word.sof);

  a_tx_ts_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) tx_ts_valid |=> !tx_ts_valid);

  // Only frames under 64 bytes behind a stalled reader can fill the queue.
  c_ts_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) ts_queue_push && !ts_queue_room);

  // A sof word waits only a few cycles for its timestamp.
  localparam logic [4:0] WaitLimit = 5'd16;
  logic [4:0] wait_count;

  always_ff @(posedge clk) begin
    if (!rst_n || !rx_waiting) begin
      wait_count <= '0;
    end else if (wait_count != '1) begin
      wait_count <= wait_count + 1'b1;
    end
  end

  a_rx_ts_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count < WaitLimit);

  a_rx_evt_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rx_evt));

  // CROSSING FIFOS
  a_rx_fifo_not_full :
  assert property (@(posedge gmii_rx_clk) disable iff (!gmii_rx_rst_n)
    rx_fifo_push |-> !rx_fifo_full);

  a_tx_fifo_not_full :
  assert property (@(posedge clk) disable iff (!rst_n) tx_fifo_push |-> !tx_fifo_full);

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
  logic [3:0] idle_count;

  always_ff @(posedge gmii_tx_clk) begin
    if (!gmii_tx_rst_n) begin
      idle_count <= '1;
    end else if (gmii_tx_en) begin
      idle_count <= '0;
    end else if (idle_count != '1) begin
      idle_count <= idle_count + 1'b1;
    end
  end

  a_tx_gap :
  assert property (@(posedge gmii_tx_clk) disable iff (!gmii_tx_rst_n) $rose(
      gmii_tx_en
  ) |-> idle_count >= 4'd12);

endmodule

bind rsp_mac rsp_mac_chk u_mac_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .gmii_rx_clk   (gmii_rx_clk),
    .gmii_rx_rst_n (gmii_rx_rst_n),
    .gmii_tx_clk   (gmii_tx_clk),
    .gmii_tx_rst_n (gmii_tx_rst_n),
    .gmii_tx_en    (gmii_tx_en),
    .rx_valid      (rx_o.valid),
    .rx_ready      (rx_o.ready),
    .rx_word       (rx_o.word),
    .rx_ts_valid   (rx_ts_o.valid),
    .tx_valid      (tx_i.valid),
    .tx_ready      (tx_i.ready),
    .tx_word       (tx_i.word),
    .tx_ts_valid   (tx_ts_o.valid),
    .rx_evt        (rx_evt),
    .rx_fifo_push  (u_rx_fifo.push),
    .rx_fifo_full  (u_rx_fifo.full),
    .tx_fifo_push  (u_tx_fifo.push),
    .tx_fifo_full  (u_tx_fifo.full),
    .rx_waiting    (u_rx_core.fifo_valid && u_rx_core.fifo_data.sof && !u_rx_core.resolved),
    .ts_queue_push (u_rx_core.ts_valid),
    .ts_queue_room (u_rx_core.u_ts_queue.in_ready),
    .tx_handed     (tx_handed),
    .tx_finished   (tx_finished),
    .tx_flush_start(tx_flush_start),
    .tx_pending    (tx_pending),
    .tx_lost       (tx_lost)
);
