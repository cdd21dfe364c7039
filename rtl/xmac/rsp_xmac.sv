// 10 Gb/s MAC of port 4 with XGMII receive and transmit, crossings and timestampers.
module rsp_xmac
  import rsp_pkg::*;
  import rsp_mac_pkg::*;
  import rsp_xmac_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               xgmii_rx_clk,
    input  logic                               xgmii_rx_rst_n,
    input  logic             [    XGMII_W-1:0] xgmii_rxd,
    input  logic             [XGMII_LANES-1:0] xgmii_rxc,
    input  logic                               xgmii_tx_clk,
    input  logic                               xgmii_tx_rst_n,
    output logic             [    XGMII_W-1:0] xgmii_txd,
    output logic             [XGMII_LANES-1:0] xgmii_txc,
    input  logic                               rx_open,
           rsp_time_if.snk                     time_i,
    /* verilator lint_off UNUSEDSIGNAL */  // link_delay belongs to the transparent clock
    input  cfg_time_port_t                     tcfg,
    /* verilator lint_on UNUSEDSIGNAL */
           rsp_stream_if.src                   rx_o,
           rsp_ts_if.src                       rx_ts_o,
           rsp_stream_if.snk                   tx_i,
           rsp_ts_if.src                       tx_ts_o,
    output mac_rx_evt_t                        rx_evt,
    output mac_tx_evt_t                        tx_evt,
    output logic                               rx_in_reset,
    output logic                               tx_in_reset,
    output tx_level_t                          tx_level,
    input  logic                               selected,
    output logic                               idle,
    output xmac_status_t                       status,
    output xmac_evt_t                          xevt
);

  ts_t now;

  assign now = '{res: time_i.res, ptp: time_i.ptp};

  // RESET STATE
  logic rx_reset_flag;
  logic tx_reset_flag;

  always_ff @(posedge xgmii_rx_clk) begin
    if (!xgmii_rx_rst_n) begin
      rx_reset_flag <= 1'b1;
    end else begin
      rx_reset_flag <= 1'b0;
    end
  end

  always_ff @(posedge xgmii_tx_clk) begin
    if (!xgmii_tx_rst_n) begin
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
  logic      rx_take;
  logic      rx_open_port;
  logic      rx_wr_valid;
  logic      rx_wr_ready;
  rx_entry_t rx_wr_data;
  logic      rx_wr_flush;
  logic      rx_sfd_event;
  logic      rx_sfd_high;
  logic      rx_drop_event;
  logic      rx_busy;
  link_e     rx_link;
  logic      rx_local_entry;
  logic      rx_remote_entry;

  assign rx_take = rx_open && selected;

  rsp_sync_level #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync_open (
      .clk  (xgmii_rx_clk),
      .rst_n(1'b1),
      .d    (rx_take),
      .q    (rx_open_port)
  );

  rsp_xmac_rx u_rx (
      .clk         (xgmii_rx_clk),
      .rst_n       (xgmii_rx_rst_n),
      .xgmii_rxd   (xgmii_rxd),
      .xgmii_rxc   (xgmii_rxc),
      .open        (rx_open_port),
      .fifo_flush  (rx_wr_flush),
      .fifo_valid  (rx_wr_valid),
      .fifo_ready  (rx_wr_ready),
      .fifo_data   (rx_wr_data),
      .sfd_event   (rx_sfd_event),
      .taken_high  (rx_sfd_high),
      .drop_event  (rx_drop_event),
      .busy        (rx_busy),
      .link        (rx_link),
      .local_entry (rx_local_entry),
      .remote_entry(rx_remote_entry)
  );

  // RECEIVE CROSSING
  logic                             rx_rd_valid;
  logic                             rx_rd_ready;
  rx_entry_t                        rx_rd_data;
  logic                             rx_rd_flush;
  logic                             rx_sfd_core;
  logic                             rx_drop_core;
  logic                             rx_local_core;
  logic                             rx_remote_core;
  logic                             rx_high_core;
  logic                             rx_busy_core;
  link_e                            rx_link_core;

  /* verilator lint_off UNUSEDSIGNAL */  // the receive side never waits on its FIFO level
  logic      [RX_FIFO_DEPTH_LOG2:0] rx_wr_level;
  /* verilator lint_on UNUSEDSIGNAL */

  rsp_async_fifo #(
      .WIDTH     ($bits(rx_entry_t)),
      .DEPTH_LOG2(RX_FIFO_DEPTH_LOG2)
  ) u_rx_fifo (
      .wr_clk  (xgmii_rx_clk),
      .wr_rst_n(xgmii_rx_rst_n),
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
      .src_clk  (xgmii_rx_clk),
      .src_rst_n(xgmii_rx_rst_n),
      .src_pulse(rx_sfd_event),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(rx_sfd_core)
  );

  rsp_sync_toggle u_sync_drop (
      .src_clk  (xgmii_rx_clk),
      .src_rst_n(xgmii_rx_rst_n),
      .src_pulse(rx_drop_event),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(rx_drop_core)
  );

  rsp_sync_toggle u_sync_local (
      .src_clk  (xgmii_rx_clk),
      .src_rst_n(xgmii_rx_rst_n),
      .src_pulse(rx_local_entry),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(rx_local_core)
  );

  rsp_sync_toggle u_sync_remote (
      .src_clk  (xgmii_rx_clk),
      .src_rst_n(xgmii_rx_rst_n),
      .src_pulse(rx_remote_entry),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(rx_remote_core)
  );

  // The start lane is written with the event toggle and read a core cycle
  // after the toggle is seen, so it has settled by then.
  rsp_sync_level #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync_lane (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_sfd_high),
      .q    (rx_high_core)
  );

  rsp_sync_level #(
      .WIDTH (1),
      .STAGES(2)
  ) u_sync_busy (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_busy),
      .q    (rx_busy_core)
  );

  // LINK STATE
  // The two state bits may change together, so a value is taken only once two
  // samples in a row agree.
  logic [$bits(link_e)-1:0] link_sync;
  logic [$bits(link_e)-1:0] link_last;

  rsp_sync_level #(
      .WIDTH ($bits(link_e)),
      .STAGES(2)
  ) u_sync_link (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (rx_link),
      .q    (link_sync)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_last    <= LINK_OK;
      rx_link_core <= LINK_OK;
    end else begin
      link_last <= link_sync;
      if (link_sync == link_last) begin
        rx_link_core <= link_e'(link_sync);
      end
    end
  end

  // RECEIVE CORE SIDE
  logic rx_sfd_late;
  logic rx_ts_valid;
  ts_t  rx_ts;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_sfd_late <= 1'b0;
    end else begin
      rx_sfd_late <= rx_sfd_core;
    end
  end

  rsp_mac_ts #(
      .TRANSMIT     (1'b0),
      .OFFSET_BASE  (-XRX_EVENT_DELAY),
      .EVENT_KINDS  (2),
      .EVENT_OFFSETS(RX_LANE_OFFSETS)
  ) u_rx_ts (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_pulse(rx_sfd_late),
      .kill       (rx_rd_flush),
      .now        (now),
      .latency    (tcfg.rx_latency),
      .event_kind (rx_high_core),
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

  // A receive reset can fake one fault entry, and the flush that follows it
  // crosses with the same two flops, so each entry is held a cycle first.
  logic [1:0] rx_fault_held;
  logic [1:0] rx_fault_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_fault_held <= '0;
    end else begin
      rx_fault_held <= rx_rd_flush ? '0 : {rx_remote_core, rx_local_core};
    end
  end

  assign rx_fault_ok = rx_rd_flush || !selected ? '0 : rx_fault_held;

  // TRANSMIT CORE SIDE
  logic       tx_wr_valid;
  logic       tx_wr_ready;
  xtx_entry_t tx_wr_data;
  logic       tx_wr_flush;
  logic       tx_frame_open;
  logic       tx_dropping;
  logic       tx_discard;
  logic       tx_accept;
  logic       tx_in_valid;
  logic       tx_in_ready;
  xtx_entry_t tx_in_entry;

  assign tx_i.ready = rst_n && (!tx_in_valid || tx_in_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_in_valid <= 1'b0;
    end else if (tx_i.ready) begin
      tx_in_valid <= tx_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!tx_in_valid || tx_in_ready) begin
      tx_in_entry <= '{
          data: tx_i.word.data,
          sof: tx_i.word.sof,
          eof: tx_i.word.eof,
          last_bytes: tx_i.word.last_bytes,
          err: tx_i.word.err,
          timed: tx_i.word.sof && tx_i.act.ptp_event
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
  logic       tx_rd_valid;
  logic       tx_rd_ready;
  xtx_entry_t tx_rd_data;
  logic       tx_rd_flush;
  tx_level_t  tx_wr_level;

  rsp_async_fifo #(
      .WIDTH     ($bits(xtx_entry_t)),
      .DEPTH_LOG2(TX_FIFO_DEPTH_LOG2)
  ) u_tx_fifo (
      .wr_clk  (clk),
      .wr_rst_n(rst_n),
      .wr_valid(tx_wr_valid),
      .wr_ready(tx_wr_ready),
      .wr_data (tx_wr_data),
      .wr_flush(tx_wr_flush),
      .wr_level(tx_wr_level),
      .rd_clk  (xgmii_tx_clk),
      .rd_rst_n(xgmii_tx_rst_n),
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
  // The link state and the selection reach the transmitter as levels. The
  // transmitter answers a local fault with remote fault sequences and a
  // remote fault, or no selection, with idle.
  logic        [$bits(link_e)-1:0] tx_link_sync;
  logic        [$bits(link_e)-1:0] tx_link_last;
  link_e                           tx_link;
  logic                            tx_selected;
  logic                            tx_send_fault;
  logic                            tx_send_idle;
  logic                            tx_start_event;
  start_info_t                     tx_start_info;
  logic                            tx_frame_event;
  logic                            tx_drained_event;
  logic                            tx_underrun_event;
  logic                            tx_errored_event;

  rsp_sync_level #(
      .WIDTH ($bits(link_e) + 1),
      .STAGES(2)
  ) u_sync_tx_state (
      .clk  (xgmii_tx_clk),
      .rst_n(xgmii_tx_rst_n),
      .d    ({rx_link, selected}),
      .q    ({tx_link_sync, tx_selected})
  );

  always_ff @(posedge xgmii_tx_clk) begin
    if (!xgmii_tx_rst_n) begin
      tx_link_last <= LINK_OK;
      tx_link      <= LINK_OK;
    end else begin
      tx_link_last <= tx_link_sync;
      if (tx_link_sync == tx_link_last) begin
        tx_link <= link_e'(tx_link_sync);
      end
    end
  end

  assign tx_send_fault = tx_selected && tx_link == LINK_LOCAL_FAULT;
  assign tx_send_idle  = !tx_selected || tx_link == LINK_REMOTE_FAULT;

  rsp_xmac_tx u_tx (
      .clk           (xgmii_tx_clk),
      .rst_n         (xgmii_tx_rst_n),
      .fifo_valid    (tx_rd_valid),
      .fifo_ready    (tx_rd_ready),
      .fifo_data     (tx_rd_data),
      .fifo_flush    (tx_rd_flush),
      .send_fault    (tx_send_fault),
      .send_idle     (tx_send_idle),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .start_event   (tx_start_event),
      .start_info    (tx_start_info),
      .frame_event   (tx_frame_event),
      .drained_event (tx_drained_event),
      .underrun_event(tx_underrun_event),
      .errored_event (tx_errored_event)
  );

  // TRANSMIT EVENTS
  // As on GMII, every event is held one cycle and dropped if the flush of a
  // transmit reset is seen at either point.
  logic              tx_start_core;
  logic              tx_start_late;
  start_info_t       tx_info_core;
  logic        [3:0] tx_pulse_core;
  logic        [3:0] tx_pulse_held;
  logic        [3:0] tx_pulse_ok;

  rsp_sync_toggle u_sync_start (
      .src_clk  (xgmii_tx_clk),
      .src_rst_n(xgmii_tx_rst_n),
      .src_pulse(tx_start_event),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(tx_start_core)
  );

  rsp_sync_level #(
      .WIDTH ($bits(start_info_t)),
      .STAGES(2)
  ) u_sync_info (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (tx_start_info),
      .q    (tx_info_core)
  );

  rsp_sync_toggle u_sync_frame (
      .src_clk  (xgmii_tx_clk),
      .src_rst_n(xgmii_tx_rst_n),
      .src_pulse(tx_frame_event),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(tx_pulse_core[0])
  );

  rsp_sync_toggle u_sync_underrun (
      .src_clk  (xgmii_tx_clk),
      .src_rst_n(xgmii_tx_rst_n),
      .src_pulse(tx_underrun_event),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(tx_pulse_core[1])
  );

  rsp_sync_toggle u_sync_errored (
      .src_clk  (xgmii_tx_clk),
      .src_rst_n(xgmii_tx_rst_n),
      .src_pulse(tx_errored_event),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(tx_pulse_core[2])
  );

  rsp_sync_toggle u_sync_drained (
      .src_clk  (xgmii_tx_clk),
      .src_rst_n(xgmii_tx_rst_n),
      .src_pulse(tx_drained_event),
      .dst_clk  (clk),
      .dst_rst_n(rst_n),
      .dst_pulse(tx_pulse_core[3])
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_pulse_held <= '0;
      tx_start_late <= 1'b0;
    end else begin
      tx_pulse_held <= tx_wr_flush ? '0 : tx_pulse_core;
      tx_start_late <= tx_start_core;
    end
  end

  assign tx_pulse_ok = tx_wr_flush ? '0 : tx_pulse_held;

  // TRANSMIT RESET LOSSES
  // A drained frame ends like a sent one, so both finish a pending frame.
  localparam int PendingW = 5;  // 16 one-word frames in the FIFO, two staged, two in the pipeline

  logic                tx_handed;
  logic                tx_finished;
  logic                tx_discarded;
  logic                tx_flush_q;
  logic                tx_flush_start;
  logic [PendingW-1:0] tx_pending;
  logic [PendingW-1:0] tx_lost;
  logic                tx_reset_drop;

  assign tx_handed = tx_wr_valid && tx_wr_ready && tx_wr_data.sof;
  assign tx_finished = tx_pulse_ok[0] || tx_pulse_ok[3];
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
      .TRANSMIT     (1'b1),
      .OFFSET_BASE  (-XTX_EVENT_DELAY),
      .EVENT_KINDS  (4),
      .EVENT_OFFSETS(TX_START_OFFSETS)
  ) u_tx_ts (
      .clk        (clk),
      .rst_n      (rst_n),
      .event_pulse(tx_start_late),
      .kill       (tx_wr_flush),
      .now        (now),
      .latency    (tcfg.tx_latency),
      .event_kind (tx_info_core),
      .ts_valid   (tx_ts_o.valid),
      .ts         (tx_ts_o.ts)
  );

  // STATUS
  localparam int QuietCycles = 4;
  localparam int QuietW = $clog2(QuietCycles + 1);

  logic              rx_frame_open;
  logic              quiet;
  logic [QuietW-1:0] quiet_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rx_frame_open <= 1'b0;
    end else if (rx_o.valid && rx_o.ready) begin
      rx_frame_open <= !rx_o.word.eof;
    end
  end

  // The receive side's busy level and its FIFO pointer cross separately, so
  // idle waits a few cycles of quiet before it rises.
  assign quiet = !rx_busy_core && !rx_rd_valid && !rx_o.valid && !rx_frame_open &&
      !tx_in_valid && !tx_frame_open && tx_pending == '0 && tx_lost == '0 && tx_wr_level == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || !quiet) begin
      quiet_count <= '0;
    end else if (quiet_count != QuietW'(QuietCycles)) begin
      quiet_count <= quiet_count + 1'b1;
    end
  end

  assign idle = quiet_count == QuietW'(QuietCycles);

  assign status = '{
          local_fault: rx_link_core == LINK_LOCAL_FAULT,
          remote_fault: rx_link_core == LINK_REMOTE_FAULT,
          rx_in_reset: rx_in_reset,
          tx_in_reset: tx_in_reset
      };

  assign xevt = '{
          local_fault: rx_fault_ok[0],
          remote_fault: rx_fault_ok[1],
          tx_drained: tx_pulse_ok[3] && selected
      };

endmodule
