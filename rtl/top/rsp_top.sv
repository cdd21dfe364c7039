// Raspite-HSR switch core: six GMII ports, an XGMII for port 4, host stream port and APB registers.
module rsp_top
  import rsp_pkg::*;
(
    // CORE
    input logic clk,
    input logic rst_n,

    // GMII
    input  logic [NUM_GMII-1:0]      gmii_rx_clk,
    input  logic [NUM_GMII-1:0]      gmii_rx_rst_n,
    input  logic [NUM_GMII-1:0][7:0] gmii_rxd,
    input  logic [NUM_GMII-1:0]      gmii_rx_dv,
    input  logic [NUM_GMII-1:0]      gmii_rx_er,
    input  logic [NUM_GMII-1:0]      gmii_tx_clk,
    input  logic [NUM_GMII-1:0]      gmii_tx_rst_n,
    output logic [NUM_GMII-1:0][7:0] gmii_txd,
    output logic [NUM_GMII-1:0]      gmii_tx_en,
    output logic [NUM_GMII-1:0]      gmii_tx_er,

    // XGMII OF PORT 4
    input  logic                   xgmii_rx_clk,
    input  logic                   xgmii_rx_rst_n,
    input  logic [    XGMII_W-1:0] xgmii_rxd,
    input  logic [XGMII_LANES-1:0] xgmii_rxc,
    input  logic                   xgmii_tx_clk,
    input  logic                   xgmii_tx_rst_n,
    output logic [    XGMII_W-1:0] xgmii_txd,
    output logic [XGMII_LANES-1:0] xgmii_txc,

    // HOST TO SWITCH
    input  logic        s_axis_tvalid,
    output logic        s_axis_tready,
    input  logic [63:0] s_axis_tdata,
    input  logic [ 7:0] s_axis_tkeep,
    input  logic        s_axis_tlast,
    input  logic [ 3:0] s_axis_tdest,
    input  logic        s_axis_tuser,

    // SWITCH TO HOST
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic [ 7:0] m_axis_tkeep,
    output logic        m_axis_tlast,
    output logic        m_axis_tuser,

    // APB
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // TIME AND INTERRUPT
    output logic pps,
    output logic sample_pulse,
    output logic irq
);

  localparam int NumGen = 3;

  // PTP record consumers: the step converter, and a place kept for peer delay
  localparam int PtpSinks = 2;
  localparam int SinkStepconv = 0;
  localparam int SinkPdelay = 1;

  // INTERFACES
  rsp_time_if time_bus ();
  rsp_cfg_if cfg_bus ();
  rsp_proxy_if proxy_bus ();
  rsp_stream_if ingress[NUM_PORTS] ();
  rsp_ts_if ingress_ts[NUM_PORTS] ();
  rsp_stream_if classified[NUM_PORTS] ();
  rsp_admit_if admit[NUM_PORTS] ();
  rsp_hdr_if hdr[NUM_PORTS] ();
  rsp_end_if end_rec[NUM_PORTS] ();
  rsp_ptp_if ptp_rec[NUM_PORTS] ();
  rsp_ptp_if ptp_conv[NUM_PORTS] ();
  rsp_ptp_if ptp_pd[NUM_PORTS] ();
  rsp_hold_if hold ();
  rsp_patch_if patch ();
  rsp_dup_if dup ();
  rsp_enq_if enq ();
  rsp_copy_if copy ();
  rsp_deq_if deq[NUM_PORTS] ();
  rsp_stream_if readout[NUM_PORTS] ();
  rsp_stream_if formatted[NUM_PORTS] ();
  rsp_stream_if egress[NUM_GMII] ();
  rsp_ts_if egress_ts[NUM_GMII] ();
  rsp_stream_if generated[NumGen] ();
  rsp_ts_if generated_ts[NumGen] ();
  rsp_ts_if req_sent[NUM_GMII] ();

  // MAC SIDE OF THE GMII PORTS
  rsp_stream_if gmii_mac_rx[NUM_GMII] ();
  rsp_ts_if gmii_mac_rx_ts[NUM_GMII] ();
  rsp_stream_if gmii_mac_tx[NUM_GMII] ();
  rsp_ts_if gmii_mac_tx_ts[NUM_GMII] ();
  mac_rx_evt_t gmii_mac_rx_evt[NUM_GMII];
  mac_tx_evt_t gmii_mac_tx_evt[NUM_GMII];
  tx_level_t gmii_mac_tx_level[NUM_GMII];
  logic [NUM_GMII-1:0] gmii_mac_open;
  logic [NUM_GMII-1:0] gmii_mac_rx_in_reset;
  logic [NUM_GMII-1:0] gmii_mac_tx_in_reset;
  logic [NUM_GMII-1:0] gmii_mac_idle;

  // XGMII MAC OF PORT 4
  rsp_stream_if xg_rx ();
  rsp_ts_if xg_rx_ts ();
  rsp_stream_if xg_tx ();
  rsp_ts_if xg_tx_ts ();
  mac_rx_evt_t xg_rx_evt;
  mac_tx_evt_t xg_tx_evt;
  tx_level_t xg_tx_level;
  logic xg_open;
  logic xg_rx_in_reset;
  logic xg_tx_in_reset;
  logic xg_selected;
  logic xg_mac_idle;
  logic xg_idle;  // both MACs of port 4
  xmac_status_t xg_status;
  xmac_evt_t xg_evt;

  // STATUS AND EVENTS
  time_ctl_t                             time_ctl;
  time_sts_t                             time_sts;
  mac_rx_evt_t                           mac_rx_evt       [ NUM_GMII];
  mac_tx_evt_t                           mac_tx_evt       [ NUM_GMII];
  tx_level_t                             mac_tx_level     [ NUM_GMII];
  mac_rx_evt_t                           host_rx_evt;
  mac_tx_evt_t                           host_tx_evt;
  fwd_evt_t                              fwd_evt          [NUM_PORTS];
  buf_evt_t                              buf_evt          [NUM_PORTS];
  que_evt_t                              que_evt          [NUM_PORTS];
  step_evt_t                             step_evt         [NUM_PORTS];
  logic            [ NUM_GMII-1:0]       rx_in_reset;
  logic            [ NUM_GMII-1:0]       tx_in_reset;
  logic            [NUM_PORTS-1:0]       classifier_busy;
  logic            [NUM_PORTS-1:0][ 1:0] inflight;
  logic            [NUM_PORTS-1:0]       port_up;
  logic            [ NUM_GMII-1:0]       rx_open;
  logic            [          3:0]       host_dest;
  logic            [   NumGen-1:0][ 3:0] generated_dest;
  logic                                  host_gen;
  logic            [NUM_PORTS-1:0]       pdelay_ready;
  pdelay_cfg_t                           pdelay_cfg;
  pdelay_sts_t                           pdelay_sts;
  cfg_port_t                             active_set       [ NUM_GMII];
  logic                                  host_room;
  logic                                  buffer_init_done;
  logic                                  queue_init_done;
  logic                                  table_init_done;
  logic                                  init_done;
  logic            [          1:0]       sweep_req;
  logic            [          1:0][ 1:0] sweep_epoch;
  logic            [          1:0]       sweep_done;
  logic                                  table_evict;

  // CLOCK UNITS
  time_ctl_t                             reg_time_ctl;
  servo_cfg_t                            servo_reg_cfg;
  servo_cfg_t                            servo_cfg;
  logic                                  servo_from_bmc;
  logic signed     [         31:0]       servo_offset;
  logic signed     [         31:0]       servo_freq;
  servo_evt_t                            servo_evt;
  logic            [ NUM_GMII-1:0][31:0] link_delay;
  bmc_cfg_t                              bmc_cfg;
  ptp_port_state_e                       bmc_state        [ NUM_GMII];
  logic            [ NUM_GMII-1:0]       slave_ports;
  logic            [ NUM_GMII-1:0]       master_ports;
  logic            [         63:0]       bmc_gm;
  logic                                  grandmaster;
  bmc_evt_t                              bmc_evt;
  logic            [         63:0]       active_clock_id;
  logic            [         63:0]       node_clock_id;
  ptpgen_cfg_t                           gen_cfg;
  ptpgen_evt_t                           gen_evt;

  // SUPERVISION
  sup_cfg_t                              sup_cfg;
  sup_evt_t                              sup_evt;
  mode_e                                 sup_mode         [NUM_PAIRS];
  logic            [         47:0]       sup_addr         [NUM_PAIRS];

  // The register block takes the events as packed vectors of all seven ports.
  mac_rx_evt_t     [NUM_PORTS-1:0]       mac_rx_count;
  mac_tx_evt_t     [NUM_PORTS-1:0]       mac_tx_count;
  fwd_evt_t        [NUM_PORTS-1:0]       fwd_count;
  buf_evt_t        [NUM_PORTS-1:0]       buf_count;
  que_evt_t        [NUM_PORTS-1:0]       que_count;
  step_evt_t       [NUM_PORTS-1:0]       step_count;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_count
    if (port < NUM_GMII) begin : g_mac
      assign mac_rx_count[port] = mac_rx_evt[port];
      assign mac_tx_count[port] = mac_tx_evt[port];
    end else begin : g_host
      assign mac_rx_count[port] = host_rx_evt;
      assign mac_tx_count[port] = host_tx_evt;
    end
    assign fwd_count[port] = fwd_evt[port];
    assign buf_count[port] = buf_evt[port];
    assign que_count[port] = que_evt[port];
    assign step_count[port] = step_evt[port];
  end

  assign init_done = buffer_init_done && queue_init_done && table_init_done;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_up
    assign port_up[port] = cfg_bus.set[port][cfg_bus.idx[port]].enable;
  end

  for (genvar port = 0; port < NUM_GMII; port++) begin : g_active
    assign active_set[port] = cfg_bus.set[port][cfg_bus.idx[port]];
  end

  // TIME BASE
  rsp_timebase u_timebase (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl         (time_ctl),
      .sts         (time_sts),
      .time_o      (time_bus),
      .pps         (pps),
      .sample_pulse(sample_pulse)
  );

  // GMII PORTS
  for (genvar port = 0; port < NUM_GMII; port++) begin : g_gmii
    assign rx_open[port] = init_done && port_up[port];

    rsp_mac #(
        .PORT(port)
    ) u_mac (
        .clk          (clk),
        .rst_n        (rst_n),
        .gmii_rx_clk  (gmii_rx_clk[port]),
        .gmii_rx_rst_n(gmii_rx_rst_n[port]),
        .gmii_rxd     (gmii_rxd[port]),
        .gmii_rx_dv   (gmii_rx_dv[port]),
        .gmii_rx_er   (gmii_rx_er[port]),
        .gmii_tx_clk  (gmii_tx_clk[port]),
        .gmii_tx_rst_n(gmii_tx_rst_n[port]),
        .gmii_txd     (gmii_txd[port]),
        .gmii_tx_en   (gmii_tx_en[port]),
        .gmii_tx_er   (gmii_tx_er[port]),
        .rx_open      (gmii_mac_open[port]),
        .time_i       (time_bus),
        .tcfg         (cfg_bus.tport[port]),
        .rx_o         (gmii_mac_rx[port]),
        .rx_ts_o      (gmii_mac_rx_ts[port]),
        .tx_i         (gmii_mac_tx[port]),
        .tx_ts_o      (gmii_mac_tx_ts[port]),
        .rx_evt       (gmii_mac_rx_evt[port]),
        .tx_evt       (gmii_mac_tx_evt[port]),
        .rx_in_reset  (gmii_mac_rx_in_reset[port]),
        .tx_in_reset  (gmii_mac_tx_in_reset[port]),
        .tx_level     (gmii_mac_tx_level[port]),
        .idle         (gmii_mac_idle[port])
    );

    if (port != XGMII_PORT) begin : g_direct
      assign gmii_mac_open[port] = rx_open[port];
      assign ingress[port].valid = gmii_mac_rx[port].valid;
      assign ingress[port].word = gmii_mac_rx[port].word;
      assign ingress[port].act = gmii_mac_rx[port].act;
      assign gmii_mac_rx[port].ready = ingress[port].ready;
      assign ingress_ts[port].valid = gmii_mac_rx_ts[port].valid;
      assign ingress_ts[port].ts = gmii_mac_rx_ts[port].ts;
      assign gmii_mac_tx[port].valid = egress[port].valid;
      assign gmii_mac_tx[port].word = egress[port].word;
      assign gmii_mac_tx[port].act = egress[port].act;
      assign egress[port].ready = gmii_mac_tx[port].ready;
      assign egress_ts[port].valid = gmii_mac_tx_ts[port].valid;
      assign egress_ts[port].ts = gmii_mac_tx_ts[port].ts;
      assign mac_rx_evt[port] = gmii_mac_rx_evt[port];
      assign mac_tx_evt[port] = gmii_mac_tx_evt[port];
      assign rx_in_reset[port] = gmii_mac_rx_in_reset[port];
      assign tx_in_reset[port] = gmii_mac_tx_in_reset[port];
      assign mac_tx_level[port] = gmii_mac_tx_level[port];
    end

    rsp_tc #(
        .PORT(port)
    ) u_tc (
        .clk        (clk),
        .rst_n      (rst_n),
        .tx_in_reset(tx_in_reset[port]),
        .in_i       (formatted[port]),
        .out_o      (egress[port]),
        .tx_ts_i    (egress_ts[port]),
        .cfg        (cfg_bus),
        .req_ts_o   (req_sent[port])
    );
  end

  /* verilator lint_off UNUSEDSIGNAL */  // only port 4 reports its idle state
  logic unused_idle;
  assign unused_idle = ^{gmii_mac_idle[NUM_GMII-1:XGMII_PORT+1], gmii_mac_idle[XGMII_PORT-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // XGMII OF PORT 4
  rsp_xmac u_xmac (
      .clk           (clk),
      .rst_n         (rst_n),
      .xgmii_rx_clk  (xgmii_rx_clk),
      .xgmii_rx_rst_n(xgmii_rx_rst_n),
      .xgmii_rxd     (xgmii_rxd),
      .xgmii_rxc     (xgmii_rxc),
      .xgmii_tx_clk  (xgmii_tx_clk),
      .xgmii_tx_rst_n(xgmii_tx_rst_n),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .rx_open       (xg_open),
      .time_i        (time_bus),
      .tcfg          (cfg_bus.tport[XGMII_PORT]),
      .rx_o          (xg_rx),
      .rx_ts_o       (xg_rx_ts),
      .tx_i          (xg_tx),
      .tx_ts_o       (xg_tx_ts),
      .rx_evt        (xg_rx_evt),
      .tx_evt        (xg_tx_evt),
      .rx_in_reset   (xg_rx_in_reset),
      .tx_in_reset   (xg_tx_in_reset),
      .tx_level      (xg_tx_level),
      .selected      (xg_selected),
      .idle          (xg_mac_idle),
      .status        (xg_status),
      .xevt          (xg_evt)
  );

  rsp_attach_mux u_attach (
      .clk             (clk),
      .rst_n           (rst_n),
      .attach          (cfg_bus.glb.xgmii_attach),
      .selected        (xg_selected),
      .rx_open         (rx_open[XGMII_PORT]),
      .rx_o            (ingress[XGMII_PORT]),
      .rx_ts_o         (ingress_ts[XGMII_PORT]),
      .tx_i            (egress[XGMII_PORT]),
      .tx_ts_o         (egress_ts[XGMII_PORT]),
      .rx_evt          (mac_rx_evt[XGMII_PORT]),
      .tx_evt          (mac_tx_evt[XGMII_PORT]),
      .rx_in_reset     (rx_in_reset[XGMII_PORT]),
      .tx_in_reset     (tx_in_reset[XGMII_PORT]),
      .tx_level        (mac_tx_level[XGMII_PORT]),
      .idle            (xg_idle),
      .gmii_rx_open    (gmii_mac_open[XGMII_PORT]),
      .gmii_rx         (gmii_mac_rx[XGMII_PORT]),
      .gmii_rx_ts      (gmii_mac_rx_ts[XGMII_PORT]),
      .gmii_tx         (gmii_mac_tx[XGMII_PORT]),
      .gmii_tx_ts      (gmii_mac_tx_ts[XGMII_PORT]),
      .gmii_rx_evt     (gmii_mac_rx_evt[XGMII_PORT]),
      .gmii_tx_evt     (gmii_mac_tx_evt[XGMII_PORT]),
      .gmii_rx_in_reset(gmii_mac_rx_in_reset[XGMII_PORT]),
      .gmii_tx_in_reset(gmii_mac_tx_in_reset[XGMII_PORT]),
      .gmii_tx_level   (gmii_mac_tx_level[XGMII_PORT]),
      .gmii_idle       (gmii_mac_idle[XGMII_PORT]),
      .xg_rx_open      (xg_open),
      .xg_rx           (xg_rx),
      .xg_rx_ts        (xg_rx_ts),
      .xg_tx           (xg_tx),
      .xg_tx_ts        (xg_tx_ts),
      .xg_rx_evt       (xg_rx_evt),
      .xg_tx_evt       (xg_tx_evt),
      .xg_rx_in_reset  (xg_rx_in_reset),
      .xg_tx_in_reset  (xg_tx_in_reset),
      .xg_tx_level     (xg_tx_level),
      .xg_idle         (xg_mac_idle)
  );

  // CLOCK IDENTITY
  // One register feeds all four PTP units, so a commit reaches them in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) node_clock_id <= '0;
    else node_clock_id <= clock_identity(active_clock_id, active_set[0].node_addr);
  end

  // PEER DELAY
  // Generator stream 0 carries peer delay frames.
  rsp_pdelay u_pdelay (
      .clk        (clk),
      .rst_n      (rst_n),
      .ptp_i      (ptp_pd),
      .ptp_ready  (pdelay_ready),
      .req_ts_i   (req_sent),
      .gen_o      (generated[0]),
      .gen_dest   (generated_dest[0]),
      .gen_ts_o   (generated_ts[0]),
      .active     (active_set),
      .clock_id   (node_clock_id),
      .pcfg       (pdelay_cfg),
      .rx_in_reset(rx_in_reset),
      .psts       (pdelay_sts)
  );

  // CLOCK UNITS
  for (genvar port = 0; port < NUM_GMII; port++) begin : g_clock_port
    assign link_delay[port]   = cfg_bus.tport[port].link_delay;
    assign master_ports[port] = (bmc_state[port] == PS_MASTER);
  end

  rsp_bmc u_bmc (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (bmc_cfg),
      .clock_id   (node_clock_id),
      .ptp_i      (ptp_rec[0:NUM_GMII-1]),
      .state      (bmc_state),
      .slave_ports(slave_ports),
      .gm_id      (bmc_gm),
      .grandmaster(grandmaster),
      .evt        (bmc_evt)
  );

  // With the best-master unit in charge, it names the slave ports and the grandmaster.
  always_comb begin
    servo_cfg = servo_reg_cfg;
    if (servo_from_bmc) begin
      servo_cfg.ports  = slave_ports;
      servo_cfg.gm     = bmc_gm;
      servo_cfg.any_gm = 1'b0;
    end
  end

  rsp_servo u_servo (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (servo_cfg),
      .clock_id     (node_clock_id),
      .ptp_i        (ptp_rec[0:NUM_GMII-1]),
      .link_delay   (link_delay),
      .time_i       (time_bus),
      .time_acquired(time_sts.acquired),
      .ctl_i        (reg_time_ctl),
      .ctl_o        (time_ctl),
      .offset_ns    (servo_offset),
      .freq_o       (servo_freq),
      .evt          (servo_evt)
  );

  rsp_ptpgen u_ptpgen (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (gen_cfg),
      .clock_id(node_clock_id),
      .master  (master_ports),
      .time_i  (time_bus),
      .gen_o   (generated[1]),
      .gen_dest(generated_dest[1]),
      .evt     (gen_evt)
  );

  // SUPERVISION
  // Generator stream 2 carries supervision frames, which follow port A of each pair.
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_sup_pair
    assign sup_mode[pair] = active_set[2*pair].mode;
    assign sup_addr[pair] = active_set[2*pair].node_addr;
  end

  rsp_supgen u_supgen (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (sup_cfg),
      .pair_mode(sup_mode),
      .pair_addr(sup_addr),
      .proxy    (proxy_bus),
      .gen_o    (generated[2]),
      .gen_dest (generated_dest[2]),
      .evt      (sup_evt)
  );

  // HOST PORT
  // The PTP and supervision generators take their timestamps from the mux.
  assign generated_ts[1].valid = 1'b0;
  assign generated_ts[1].ts    = '0;
  assign generated_ts[2].valid = 1'b0;
  assign generated_ts[2].ts    = '0;

  rsp_host #(
      .NUM_GEN(NumGen)
  ) u_host (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tdest (s_axis_tdest),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .time_i       (time_bus),
      .init_done    (init_done),
      .host_room    (host_room),
      .rx_o         (ingress[HOST_PORT]),
      .rx_ts_o      (ingress_ts[HOST_PORT]),
      .rx_dest      (host_dest),
      .rx_gen       (host_gen),
      .gen_i        (generated),
      .gen_dest     (generated_dest),
      .gen_ts_i     (generated_ts),
      .tx_i         (formatted[HOST_PORT]),
      .rx_evt       (host_rx_evt),
      .tx_evt       (host_tx_evt)
  );

  // CLASSIFIERS AND TAGGERS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    rsp_classifier #(
        .PORT(port)
    ) u_classifier (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_i    (ingress[port]),
        .in_ts_i (ingress_ts[port]),
        .in_dest ((port == HOST_PORT) ? host_dest : 4'd0),
        .in_gen  ((port == HOST_PORT) ? host_gen : 1'b0),
        .cfg_idx (cfg_bus.idx[port]),
        .busy    (classifier_busy[port]),
        .out_o   (classified[port]),
        .admit_i (admit[port]),
        .hdr_o   (hdr[port]),
        .end_o   (end_rec[port]),
        .ptp_o   (ptp_rec[port])
    );

    // PTP RECORDS
    rsp_ptp_if ptp_copy[PtpSinks] ();

    rsp_ptp_fork #(
        .NUM_SINKS(PtpSinks)
    ) u_ptp_fork (
        .clk  (clk),
        .rst_n(rst_n),
        .in_i (ptp_rec[port]),
        .out_o(ptp_copy)
    );

    assign ptp_conv[port].valid = ptp_copy[SinkStepconv].valid;
    assign ptp_conv[port].rec = ptp_copy[SinkStepconv].rec;
    assign ptp_copy[SinkStepconv].ready = ptp_conv[port].ready;

    assign ptp_pd[port].valid = ptp_copy[SinkPdelay].valid;
    assign ptp_pd[port].rec = ptp_copy[SinkPdelay].rec;
    assign ptp_pd[port].ready = pdelay_ready[port];
    assign ptp_copy[SinkPdelay].ready = pdelay_ready[port];

    rsp_tagger #(
        .PORT(port)
    ) u_tagger (
        .clk  (clk),
        .rst_n(rst_n),
        .in_i (readout[port]),
        .out_o(formatted[port])
    );
  end

  // FORWARDING
  rsp_fwd u_fwd (
      .clk     (clk),
      .rst_n   (rst_n),
      .hdr_i   (hdr),
      .end_i   (end_rec),
      .dup_o   (dup),
      .enq_o   (enq),
      .copy_o  (copy),
      .hold_o  (hold),
      .cfg     (cfg_bus),
      .proxy   (proxy_bus),
      .inflight(inflight),
      .evt     (fwd_evt)
  );

  rsp_stepconv u_stepconv (
      .clk      (clk),
      .rst_n    (rst_n),
      .ptp_i    (ptp_conv),
      .hold_i   (hold),
      .patch_o  (patch),
      .hold_time(cfg_bus.glb.hold_time),
      .evt      (step_evt)
  );

  rsp_dupdisc u_dupdisc (
      .clk        (clk),
      .rst_n      (rst_n),
      .dup_i      (dup),
      .forget_time(cfg_bus.glb.forget_time),
      .sweep_req  (sweep_req),
      .sweep_epoch(sweep_epoch),
      .sweep_done (sweep_done),
      .init_done  (table_init_done),
      .evict      (table_evict)
  );

  // BUFFER AND QUEUES
  rsp_bufmgr u_bufmgr (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_i     (classified),
      .admit_o  (admit),
      .copy_i   (copy),
      .patch_i  (patch),
      .deq_i    (deq),
      .rd_o     (readout),
      .glb      (cfg_bus.glb),
      .tx_level (mac_tx_level),
      .host_room(host_room),
      .init_done(buffer_init_done),
      .evt      (buf_evt)
  );

  rsp_queue u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .enq_i    (enq),
      .deq_o    (deq),
      .glb      (cfg_bus.glb),
      .port_up  (port_up),
      .init_done(queue_init_done),
      .evt      (que_evt)
  );

  // REGISTERS
  rsp_csr u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .cfg           (cfg_bus),
      .busy          (classifier_busy),
      .inflight      (inflight),
      .init_done     (init_done),
      .time_i        (time_bus),
      .time_sts      (time_sts),
      .time_ctl      (reg_time_ctl),
      .sweep_req     (sweep_req),
      .sweep_epoch   (sweep_epoch),
      .sweep_done    (sweep_done),
      .mac_rx_evt    (mac_rx_count),
      .mac_tx_evt    (mac_tx_count),
      .fwd_evt       (fwd_count),
      .buf_evt       (buf_count),
      .que_evt       (que_count),
      .table_evict   (table_evict),
      .rx_in_reset   (rx_in_reset),
      .tx_in_reset   (tx_in_reset),
      .xg_idle       (xg_idle),
      .xg_status     (xg_status),
      .xg_evt        (xg_evt),
      .servo_cfg     (servo_reg_cfg),
      .servo_from_bmc(servo_from_bmc),
      .servo_offset  (servo_offset),
      .servo_freq    (servo_freq),
      .servo_evt     (servo_evt),
      .bmc_cfg       (bmc_cfg),
      .bmc_state     (bmc_state),
      .grandmaster   (grandmaster),
      .bmc_gm        (bmc_gm),
      .bmc_evt       (bmc_evt),
      .gen_cfg       (gen_cfg),
      .gen_evt       (gen_evt),
      .clock_id      (active_clock_id),
      .pdelay_cfg    (pdelay_cfg),
      .pdelay_sts    (pdelay_sts),
      .proxy         (proxy_bus),
      .step_evt      (step_count),
      .sup_cfg       (sup_cfg),
      .sup_evt       (sup_evt),
      .irq           (irq)
  );

endmodule
