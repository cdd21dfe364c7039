// Port MAC with GMII receive and transmit, crossing FIFOs and timestamper.
module rsp_mac
  import rsp_pkg::*;
  import rsp_mac_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // names the instance, the logic is the same on every port
    parameter int PORT = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   gmii_rx_clk,
    input  logic                   gmii_rx_rst_n,
    input  logic             [7:0] gmii_rxd,
    input  logic                   gmii_rx_dv,
    input  logic                   gmii_rx_er,
    input  logic                   gmii_tx_clk,
    input  logic                   gmii_tx_rst_n,
    output logic             [7:0] gmii_txd,
    output logic                   gmii_tx_en,
    output logic                   gmii_tx_er,
    input  logic                   rx_open,
           rsp_time_if.snk         time_i,
    /* verilator lint_off UNUSEDSIGNAL */  // link_delay belongs to the transparent clock
    input  cfg_time_port_t         tcfg,
    /* verilator lint_on UNUSEDSIGNAL */
           rsp_stream_if.src       rx_o,
           rsp_ts_if.src           rx_ts_o,
           rsp_stream_if.snk       tx_i,
           rsp_ts_if.src           tx_ts_o,
    output mac_rx_evt_t            rx_evt,
    output mac_tx_evt_t            tx_evt,
    output logic                   rx_in_reset,
    output logic                   tx_in_reset,
    output tx_level_t              tx_level,
    output logic                   idle
);

  ts_t now;

  assign now = '{res: time_i.res, ptp: time_i.ptp};

  // RESET STATE
  // The flags cross as "in reset" so that they read zero right after a core
  // reset. Until the real state arrives the flush holds tx_i back, and no
  // frame is dropped that the port could still send.
  logic rx_reset_flag;
  logic tx_reset_flag;

  always_ff @(posedge gmii_rx_clk) begin
    if (!gmii_rx_rst_n) begin
      rx_reset_flag <= 1'b1;
    end else begin
      rx_reset_flag <= 1'b0;
    end
  end

  always_ff @(posedge gmii_tx_clk) begin
    if (!gmii_tx_rst_n) begin
      tx_reset_flag <= 1'b1;
    end else begin
      tx_reset_flag <= 1'b0;
    end
  end

  rsp_sync_level #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync_rx_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_reset_flag),
      .q    (rx_in_reset)
  );

  rsp_sync_level #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync_tx_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (tx_reset_flag),
      .q    (tx_in_reset)
  );

  // RECEIVE PORT SIDE
  logic      rx_open_port;
  logic      rx_wr_valid;
  logic      rx_wr_ready;
  rx_entry_t rx_wr_data;
  logic      rx_wr_flush;
  logic      rx_sfd_event;
  logic      rx_drop_event;

  // The open level is synchronized through a receive reset too, so that a
  // preamble in the first cycle after that reset already sees it.
  rsp_sync_level #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync_open (
      .clk  (gmii_rx_clk),
      .rst_n(1'b1),
      .d    (rx_open),
      .q    (rx_open_port)
  );

  rsp_mac_rx u_rx (
      .clk       (gmii_rx_clk),
      .rst_n     (gmii_rx_rst_n),
      .gmii_rxd  (gmii_rxd),
      .gmii_rx_dv(gmii_rx_dv),
      .gmii_rx_er(gmii_rx_er),
      .open      (rx_open_port),
      .fifo_flush(rx_wr_flush),
      .fifo_valid(rx_wr_valid),
      .fifo_ready(rx_wr_ready),
      .fifo_data (rx_wr_data),
      .sfd_event (rx_sfd_event),
      .drop_event(rx_drop_event)
  );

  // RECEIVE CROSSING
  logic                             rx_rd_valid;
  logic                             rx_rd_ready;
  rx_entry_t                        rx_rd_data;
  logic                             rx_rd_flush;
  logic                             rx_sfd_core;
  logic                             rx_drop_core;

  /* verilator lint_off UNUSEDSIGNAL */  // the receive side never waits on its FIFO level
  logic      [RX_FIFO_DEPTH_LOG2:0] rx_wr_level;
  /* verilator lint_on UNUSEDSIGNAL */

  rsp_async_fifo #(
      .WIDTH     ($bits(rx_entry_t)),
      .DEPTH_LOG2(RX_FIFO_DEPTH_LOG2)
  ) u_rx_fifo (
      .wr_clk  (gmii_rx_clk),
      .wr_rst_n(gmii_rx_rst_n),
      .wr_valid(rx_wr_valid),
      .wr_ready(rx_wr_ready),
      .wr_data (rx_wr_data),
      .wr_flush(rx_wr_flush),
      .wr_level(rx_wr_level),
      .rd_clk  (clk),
      .rd_rst_n(rst_n),
      .rd_valid(rx_rd_valid),
      .rd_ready(rx_rd_ready),
      .rd_data (rx_rd_data),
      .rd_flush(rx_rd_flush)
  );

  rsp_sync_toggle u_sync_sfd (
      .src_clk  (gmii_rx_clk),
      .src_rst_n(gmii_rx_rst_n),
      .src_pulse(rx_sfd_event),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(rx_sfd_core)
  );

  rsp_sync_toggle u_sync_drop (
      .src_clk  (gmii_rx_clk),
      .src_rst_n(gmii_rx_rst_n),
      .src_pulse(rx_drop_event),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(rx_drop_core)
  );

  // RECEIVE CORE SIDE
  logic rx_ts_valid;
  ts_t  rx_ts;

  rsp_mac_ts #(
      .TRANSMIT(1'b0)
  ) u_rx_ts (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_pulse(rx_sfd_core),
      .kill       (rx_rd_flush),
      .now        (now),
      .latency    (tcfg.rx_latency),
      .event_kind ('0),
      .ts_valid   (rx_ts_valid),
      .ts         (rx_ts)
  );

  rsp_mac_rx_core u_rx_core (
      .clk       (clk),
      .rst_n     (rst_n),
      .fifo_valid(rx_rd_valid),
      .fifo_ready(rx_rd_ready),
      .fifo_data (rx_rd_data),
      .fifo_flush(rx_rd_flush),
      .ts_valid  (rx_ts_valid),
      .ts        (rx_ts),
      .drop_pulse(rx_drop_core),
      .sfd_pulse (rx_sfd_core),
      .rx_o      (rx_o),
      .rx_ts_o   (rx_ts_o),
      .rx_evt    (rx_evt)
  );

  // TRANSMIT CORE SIDE
  // Words are taken and dropped while the transmit side is in reset, so that
  // queued frames drain, and a frame cut by a flush is dropped to its end.
  // After the reset the flush handshake holds tx_i back instead, so the first
  // frame offered after the reset is sent whole.
  logic      tx_wr_valid;
  logic      tx_wr_ready;
  tx_entry_t tx_wr_data;
  logic      tx_wr_flush;
  logic      tx_frame_open;
  logic      tx_dropping;
  logic      tx_discard;
  logic      tx_accept;
  logic      tx_in_valid;
  logic      tx_in_ready;
  tx_entry_t tx_in_entry;

  // The words pass one register before the FIFO, so that the rewriter's
  // output logic does not reach the FIFO's write decode in the same cycle.
  assign tx_i.ready = rst_n && (!tx_in_valid || tx_in_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_in_valid <= 1'b0;
    end else if (tx_i.ready) begin
      tx_in_valid <= tx_i.valid;
    end
  end

  // The word loads whenever the register is free, so neither the rewriter's
  // valid nor the core reset is part of its enable.
  always_ff @(posedge clk) begin
    if (!tx_in_valid || tx_in_ready) begin
      tx_in_entry <= '{
          data: tx_i.word.data,
          sof: tx_i.word.sof,
          eof: tx_i.word.eof,
          last_bytes: tx_i.word.last_bytes,
          err: tx_i.word.err
      };
    end
  end

  assign tx_discard  = tx_in_reset || tx_dropping;
  assign tx_in_ready = tx_discard || tx_wr_ready;
  assign tx_accept   = tx_in_valid && tx_in_ready;
  assign tx_wr_valid = tx_in_valid && !tx_discard;
  assign tx_wr_data  = tx_in_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_frame_open <= 1'b0;
      tx_dropping   <= 1'b0;
    end else begin
      if (tx_accept) begin
        tx_frame_open <= !tx_in_entry.eof;
      end
      if (tx_accept && tx_in_entry.eof) begin
        tx_dropping <= 1'b0;
      end else if ((tx_wr_flush || tx_in_reset) && (tx_frame_open || tx_accept)) begin
        tx_dropping <= 1'b1;
      end
    end
  end

  // TRANSMIT CROSSING
  logic      tx_rd_valid;
  logic      tx_rd_ready;
  tx_entry_t tx_rd_data;
  logic      tx_rd_flush;
  tx_level_t tx_wr_level;

  rsp_async_fifo #(
      .WIDTH     ($bits(tx_entry_t)),
      .DEPTH_LOG2(TX_FIFO_DEPTH_LOG2)
  ) u_tx_fifo (
      .wr_clk  (clk),
      .wr_rst_n(rst_n),
      .wr_valid(tx_wr_valid),
      .wr_ready(tx_wr_ready),
      .wr_data (tx_wr_data),
      .wr_flush(tx_wr_flush),
      .wr_level(tx_wr_level),
      .rd_clk  (gmii_tx_clk),
      .rd_rst_n(gmii_tx_rst_n),
      .rd_valid(tx_rd_valid),
      .rd_ready(tx_rd_ready),
      .rd_data (tx_rd_data),
      .rd_flush(tx_rd_flush)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_level <= '0;
    end else begin
      tx_level <= tx_wr_level;
    end
  end

  // TRANSMIT PORT SIDE
  logic tx_start_event;
  logic tx_frame_event;
  logic tx_underrun_event;
  logic tx_errored_event;

  rsp_mac_tx u_tx (
      .clk           (gmii_tx_clk),
      .rst_n         (gmii_tx_rst_n),
      .fifo_valid    (tx_rd_valid),
      .fifo_ready    (tx_rd_ready),
      .fifo_data     (tx_rd_data),
      .fifo_flush    (tx_rd_flush),
      .gmii_txd      (gmii_txd),
      .gmii_tx_en    (gmii_tx_en),
      .gmii_tx_er    (gmii_tx_er),
      .start_event   (tx_start_event),
      .frame_event   (tx_frame_event),
      .underrun_event(tx_underrun_event),
      .errored_event (tx_errored_event)
  );

  // TRANSMIT EVENTS
  // A transmit reset flips the toggles back and can fake one event. The flush
  // it raises arrives within a cycle of that event, so every event is held one
  // cycle and dropped if the flush is seen at either point.
  logic       tx_start_core;
  logic [2:0] tx_pulse_core;
  logic [2:0] tx_pulse_held;
  logic [2:0] tx_pulse_ok;

  rsp_sync_toggle u_sync_start (
      .src_clk  (gmii_tx_clk),
      .src_rst_n(gmii_tx_rst_n),
      .src_pulse(tx_start_event),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(tx_start_core)
  );

  rsp_sync_toggle u_sync_frame (
      .src_clk  (gmii_tx_clk),
      .src_rst_n(gmii_tx_rst_n),
      .src_pulse(tx_frame_event),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(tx_pulse_core[0])
  );

  rsp_sync_toggle u_sync_underrun (
      .src_clk  (gmii_tx_clk),
      .src_rst_n(gmii_tx_rst_n),
      .src_pulse(tx_underrun_event),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(tx_pulse_core[1])
  );

  rsp_sync_toggle u_sync_errored (
      .src_clk  (gmii_tx_clk),
      .src_rst_n(gmii_tx_rst_n),
      .src_pulse(tx_errored_event),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(tx_pulse_core[2])
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_pulse_held <= '0;
    end else begin
      tx_pulse_held <= tx_wr_flush ? '0 : tx_pulse_core;
    end
  end

  assign tx_pulse_ok = tx_wr_flush ? '0 : tx_pulse_held;

  // TRANSMIT RESET LOSSES
  // A frame is pending from its first word entering the FIFO until the port reports its end.
  // The flush of a transmit reset moves every pending frame to the lost count, which also takes
  // the frames discarded during the reset and pays them out one per cycle. End events are
  // dropped during the flush, so a frame that finished just before it counts as lost instead.
  localparam int PendingW = 5;  // 16 one-word frames in the FIFO, two staged, one on the wire

  logic                tx_handed;
  logic                tx_finished;
  logic                tx_discarded;
  logic                tx_flush_q;
  logic                tx_flush_start;
  logic [PendingW-1:0] tx_pending;
  logic [PendingW-1:0] tx_lost;
  logic                tx_reset_drop;

  assign tx_handed = tx_wr_valid && tx_wr_ready && tx_wr_data.sof;
  assign tx_finished = tx_pulse_ok[0];
  assign tx_discarded = tx_accept && tx_in_entry.sof && tx_in_reset;
  assign tx_flush_start = tx_wr_flush && !tx_flush_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_flush_q    <= 1'b0;
      tx_pending    <= '0;
      tx_lost       <= '0;
      tx_reset_drop <= 1'b0;
    end else begin
      tx_flush_q <= tx_wr_flush;
      if (tx_flush_start) begin
        tx_pending <= '0;
      end else begin
        tx_pending <= tx_pending + PendingW'(tx_handed) - PendingW'(tx_finished);
      end
      tx_lost <= tx_lost + (tx_flush_start ? tx_pending : '0) + PendingW'(tx_discarded)
          - PendingW'(tx_lost != '0);
      tx_reset_drop <= tx_lost != '0;
    end
  end

  assign tx_evt = '{
          reset_drop: tx_reset_drop,
          frame: tx_pulse_ok[0],
          underrun: tx_pulse_ok[1],
          errored: tx_pulse_ok[2]
      };

  rsp_mac_ts #(
      .TRANSMIT(1'b1)
  ) u_tx_ts (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_pulse(tx_start_core),
      .kill       (tx_wr_flush),
      .now        (now),
      .latency    (tcfg.tx_latency),
      .event_kind ('0),
      .ts_valid   (tx_ts_o.valid),
      .ts         (tx_ts_o.ts)
  );

  // IDLE
  // A frame on the receive pins shows up only when its first word reaches the FIFO, up to about
  // 20 port cycles after its preamble began. Idle therefore also waits until rx_open has been low
  // for 96 core cycles (240 ns), so a frame that slipped in as the port closed is always seen.
  localparam int ClosedWait = 96;
  localparam int ClosedW = $clog2(ClosedWait + 1);

  logic               rx_frame_open;
  logic [ClosedW-1:0] closed_cycles;
  logic               idle_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_frame_open <= 1'b0;
    end else if (rx_o.valid && rx_o.ready) begin
      rx_frame_open <= !rx_o.word.eof;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || rx_open) begin
      closed_cycles <= '0;
    end else if (closed_cycles != ClosedW'(ClosedWait)) begin
      closed_cycles <= closed_cycles + 1'b1;
    end
  end

  assign idle_next = closed_cycles == ClosedW'(ClosedWait) && !rx_frame_open && !rx_o.valid &&
      !rx_rd_valid && !tx_in_valid && !tx_frame_open && tx_wr_level == '0 && tx_pending == '0 &&
      tx_lost == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle <= 1'b0;
    end else begin
      idle <= idle_next;
    end
  end

endmodule
