// Port 4 attachment: connects the core to the GMII MAC or to the XGMII MAC.
module rsp_attach_mux
  import rsp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic attach,   // XG_CTRL.ATTACH
    output logic selected, // the XGMII MAC is port 4, registered

    // CORE SIDE
    input  logic             rx_open,
           rsp_stream_if.src rx_o,
           rsp_ts_if.src     rx_ts_o,
           rsp_stream_if.snk tx_i,
           rsp_ts_if.src     tx_ts_o,
    output mac_rx_evt_t      rx_evt,
    output mac_tx_evt_t      tx_evt,
    output logic             rx_in_reset,
    output logic             tx_in_reset,
    output tx_level_t        tx_level,
    output logic             idle,

    // GMII MAC
    output logic             gmii_rx_open,
           rsp_stream_if.snk gmii_rx,
           rsp_ts_if.snk     gmii_rx_ts,
           rsp_stream_if.src gmii_tx,
           rsp_ts_if.snk     gmii_tx_ts,
    input  mac_rx_evt_t      gmii_rx_evt,
    input  mac_tx_evt_t      gmii_tx_evt,
    input  logic             gmii_rx_in_reset,
    input  logic             gmii_tx_in_reset,
    input  tx_level_t        gmii_tx_level,
    input  logic             gmii_idle,

    // XGMII MAC
    output logic             xg_rx_open,
           rsp_stream_if.snk xg_rx,
           rsp_ts_if.snk     xg_rx_ts,
           rsp_stream_if.src xg_tx,
           rsp_ts_if.snk     xg_tx_ts,
    input  mac_rx_evt_t      xg_rx_evt,
    input  mac_tx_evt_t      xg_tx_evt,
    input  logic             xg_rx_in_reset,
    input  logic             xg_tx_in_reset,
    input  tx_level_t        xg_tx_level,
    input  logic             xg_idle
);

  // SELECTION
  // The register block allows a change only with both MACs idle, but their idle flags lag the
  // core streams by a few cycles. The select therefore follows ATTACH only at a frame boundary
  // of both streams, after one quiet cycle in which neither MAC is connected, so that no frame
  // is ever split between the two MACs. A word offered and not taken also delays the quiet
  // cycle, which would otherwise withdraw it.
  logic tx_frame_open;
  logic rx_frame_open;
  logic tx_stalled;
  logic rx_stalled;
  logic quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_frame_open <= 1'b0;
      rx_frame_open <= 1'b0;
      tx_stalled    <= 1'b0;
      rx_stalled    <= 1'b0;
    end else begin
      tx_stalled <= tx_i.valid && !tx_i.ready;
      rx_stalled <= rx_o.valid && !rx_o.ready;
      if (tx_i.valid && tx_i.ready) begin
        tx_frame_open <= !tx_i.word.eof;
      end
      if (rx_o.valid && rx_o.ready) begin
        rx_frame_open <= !rx_o.word.eof;
      end
    end
  end

  assign quiet = attach != selected && !tx_frame_open && !rx_frame_open && !tx_stalled &&
      !rx_stalled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      selected <= 1'b0;
    end else if (quiet) begin
      selected <= attach;
    end
  end

  // RECEIVE
  // The unselected MAC is drained rather than stalled, so a stray frame cannot hold it busy.
  assign gmii_rx_open = rx_open && !selected && !quiet;
  assign xg_rx_open = rx_open && selected && !quiet;

  assign rx_o.valid = !quiet && (selected ? xg_rx.valid : gmii_rx.valid);
  assign rx_o.word = selected ? xg_rx.word : gmii_rx.word;
  assign rx_o.act = selected ? xg_rx.act : gmii_rx.act;
  assign gmii_rx.ready = !quiet && (selected || rx_o.ready);
  assign xg_rx.ready = !quiet && (!selected || rx_o.ready);

  assign rx_ts_o.valid = !quiet && (selected ? xg_rx_ts.valid : gmii_rx_ts.valid);
  assign rx_ts_o.ts = selected ? xg_rx_ts.ts : gmii_rx_ts.ts;

  assign rx_evt = (quiet ? '0 : (selected ? xg_rx_evt : gmii_rx_evt));

  // TRANSMIT
  assign gmii_tx.valid = tx_i.valid && !selected && !quiet;
  assign gmii_tx.word = tx_i.word;
  assign gmii_tx.act = tx_i.act;
  assign xg_tx.valid = tx_i.valid && selected && !quiet;
  assign xg_tx.word = tx_i.word;
  assign xg_tx.act = tx_i.act;
  assign tx_i.ready = !quiet && (selected ? xg_tx.ready : gmii_tx.ready);

  assign tx_ts_o.valid = !quiet && (selected ? xg_tx_ts.valid : gmii_tx_ts.valid);
  assign tx_ts_o.ts = selected ? xg_tx_ts.ts : gmii_tx_ts.ts;

  assign tx_evt = (quiet ? '0 : (selected ? xg_tx_evt : gmii_tx_evt));

  // LEVELS
  assign rx_in_reset = selected ? xg_rx_in_reset : gmii_rx_in_reset;
  assign tx_in_reset = selected ? xg_tx_in_reset : gmii_tx_in_reset;
  assign tx_level = selected ? xg_tx_level : gmii_tx_level;
  assign idle = gmii_idle && xg_idle;

endmodule
