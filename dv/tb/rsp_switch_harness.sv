// One or more switches with their PHY models, host models and clocks.
//
// API
//   rsp_switch_harness #(.NUM_NODES(N), .RING(r), .RING_PORTS(mask)) harness ();
//   RING cables port 1 of node k to port 0 of node k+1, and port 3 to port 2, for the ports
//   in RING_PORTS, so a ring of one loops a switch onto itself. phy.set_link(on, node, port)
//   cables the receive side of any port to the transmit side of any other while its resets
//   are low. An uncabled port is driven by its own PHY model. Handles are registered in
//   rsp_tb_env at time zero, and start() sets every model running.
module rsp_switch_harness #(
    parameter int NUM_NODES = 1,
    parameter bit RING = 1'b0,
    parameter bit [rsp_pkg::NUM_GMII-1:0] RING_PORTS = 6'b00_1111
);
  timeunit 1ns; timeprecision 1fs;
  import rsp_pkg::*;
  import rsp_tb_pkg::*;

  // TRANSMIT LINES OF EVERY PORT, FOR CABLING
  logic       net_tx_clk[NUM_NODES][NUM_GMII];
  logic [7:0] net_txd   [NUM_NODES][NUM_GMII];
  logic       net_tx_en [NUM_NODES][NUM_GMII];
  logic       net_tx_er [NUM_NODES][NUM_GMII];

  function automatic int peer_node(int node, int port);
    return (port % 2 == 1) ? (node + 1) % NUM_NODES : (node + NUM_NODES - 1) % NUM_NODES;
  endfunction

  function automatic int peer_port(int port);
    return port ^ 1;
  endfunction

  for (genvar k = 0; k < NUM_NODES; k++) begin : gen_node
    rsp_node_tb_if node_if ();
    rsp_apb_tb_if apb_if (
        .clk  (node_if.clk),
        .rst_n(node_if.rst_n)
    );
    rsp_axis_tb_if s_axis_if (
        .clk  (node_if.clk),
        .rst_n(node_if.rst_n)
    );
    rsp_axis_tb_if m_axis_if (
        .clk  (node_if.clk),
        .rst_n(node_if.rst_n)
    );

    logic [NUM_GMII-1:0]      gmii_rx_clk;
    logic [NUM_GMII-1:0][7:0] gmii_rxd;
    logic [NUM_GMII-1:0]      gmii_rx_dv;
    logic [NUM_GMII-1:0]      gmii_rx_er;
    logic [NUM_GMII-1:0]      gmii_tx_clk;
    logic [NUM_GMII-1:0][7:0] gmii_txd;
    logic [NUM_GMII-1:0]      gmii_tx_en;
    logic [NUM_GMII-1:0]      gmii_tx_er;

    for (genvar p = 0; p < NUM_GMII; p++) begin : gen_port
      rsp_gmii_tb_if gmii_if ();

      assign net_tx_clk[k][p] = gmii_if.tx_clk;
      assign net_txd[k][p] = gmii_txd[p];
      assign net_tx_en[k][p] = gmii_tx_en[p];
      assign net_tx_er[k][p] = gmii_tx_er[p];

      // Transport delay, so that a cable longer than a clock phase passes every edge. The data
      // lags the clock by one more picosecond, so the receiver samples the value that was on the
      // line before the edge, as it does without a cable.
      always @(net_tx_clk[gmii_if.peer_node][gmii_if.peer_port])
        gmii_if.cable_clk <= #(gmii_if.cable_delay)
            net_tx_clk[gmii_if.peer_node][gmii_if.peer_port];
      always @(net_txd[gmii_if.peer_node][gmii_if.peer_port])
        gmii_if.cable_d <= #(gmii_if.cable_delay + 1ps)
            net_txd[gmii_if.peer_node][gmii_if.peer_port];
      always @(net_tx_en[gmii_if.peer_node][gmii_if.peer_port])
        gmii_if.cable_en <= #(gmii_if.cable_delay + 1ps)
            net_tx_en[gmii_if.peer_node][gmii_if.peer_port];
      always @(net_tx_er[gmii_if.peer_node][gmii_if.peer_port])
        gmii_if.cable_er <= #(gmii_if.cable_delay + 1ps)
            net_tx_er[gmii_if.peer_node][gmii_if.peer_port];

      wire long_cable = gmii_if.cable_delay > 0.0;
      wire       peer_clk = long_cable ? gmii_if.cable_clk :
          net_tx_clk[gmii_if.peer_node][gmii_if.peer_port];
      wire [7:0] peer_d = long_cable ? gmii_if.cable_d : net_txd[gmii_if.peer_node][gmii_if.peer_port];
      wire       peer_en = long_cable ? gmii_if.cable_en :
          net_tx_en[gmii_if.peer_node][gmii_if.peer_port];
      wire       peer_er = long_cable ? gmii_if.cable_er :
          net_tx_er[gmii_if.peer_node][gmii_if.peer_port];

      assign gmii_if.line_clk = gmii_if.link ? peer_clk : gmii_if.rx_clk;
      assign gmii_if.line_d = !gmii_if.link ? gmii_if.rxd : gmii_if.cut ? 8'h00 : peer_d;
      assign gmii_if.line_dv = !gmii_if.link ? gmii_if.rx_dv : !gmii_if.cut && peer_en;
      assign gmii_if.line_er = !gmii_if.link ? gmii_if.rx_er : !gmii_if.cut && peer_er;

      assign gmii_rx_clk[p] = gmii_if.line_clk;
      assign gmii_rxd[p] = gmii_if.line_d;
      assign gmii_rx_dv[p] = gmii_if.line_dv;
      assign gmii_rx_er[p] = gmii_if.line_er;
      assign gmii_tx_clk[p] = gmii_if.tx_clk;
      assign gmii_if.txd = gmii_txd[p];
      assign gmii_if.tx_en = gmii_tx_en[p];
      assign gmii_if.tx_er = gmii_tx_er[p];

      initial begin
        automatic rsp_gmii_phy phy = new(gmii_if, k, p);
        phy.set_link(RING && RING_PORTS[p], peer_node(k, p), peer_port(p));
        rsp_tb_env::phys[k*NUM_GMII+p] = phy;
      end
    end

    rsp_xgmii_tb_if xgmii_if ();

    initial rsp_tb_env::xphys[k] = new(xgmii_if, k);

    rsp_top dut (
        .clk          (node_if.clk),
        .rst_n        (node_if.rst_n),
        .gmii_rx_clk  (gmii_rx_clk),
        .gmii_rx_rst_n(node_if.rx_rst_n),
        .gmii_rxd     (gmii_rxd),
        .gmii_rx_dv   (gmii_rx_dv),
        .gmii_rx_er   (gmii_rx_er),
        .gmii_tx_clk  (gmii_tx_clk),
        .gmii_tx_rst_n(node_if.tx_rst_n),
        .gmii_txd     (gmii_txd),
        .gmii_tx_en   (gmii_tx_en),
        .gmii_tx_er   (gmii_tx_er),
        .xgmii_rx_clk  (xgmii_if.rx_clk),
        .xgmii_rx_rst_n(node_if.xgmii_rx_rst_n),
        .xgmii_rxd     (xgmii_if.rxd),
        .xgmii_rxc     (xgmii_if.rxc),
        .xgmii_tx_clk  (xgmii_if.tx_clk),
        .xgmii_tx_rst_n(node_if.xgmii_tx_rst_n),
        .xgmii_txd     (xgmii_if.txd),
        .xgmii_txc     (xgmii_if.txc),
        .s_axis_tvalid(s_axis_if.tvalid),
        .s_axis_tready(s_axis_if.tready),
        .s_axis_tdata (s_axis_if.tdata),
        .s_axis_tkeep (s_axis_if.tkeep),
        .s_axis_tlast (s_axis_if.tlast),
        .s_axis_tdest (s_axis_if.tdest),
        .s_axis_tuser (s_axis_if.tuser),
        .m_axis_tvalid(m_axis_if.tvalid),
        .m_axis_tready(m_axis_if.tready),
        .m_axis_tdata (m_axis_if.tdata),
        .m_axis_tkeep (m_axis_if.tkeep),
        .m_axis_tlast (m_axis_if.tlast),
        .m_axis_tuser (m_axis_if.tuser),
        .psel         (apb_if.psel),
        .penable      (apb_if.penable),
        .pwrite       (apb_if.pwrite),
        .paddr        (apb_if.paddr),
        .pwdata       (apb_if.pwdata),
        .pstrb        (apb_if.pstrb),
        .pprot        (apb_if.pprot),
        .prdata       (apb_if.prdata),
        .pready       (apb_if.pready),
        .pslverr      (apb_if.pslverr),
        .pps          (node_if.pps),
        .sample_pulse (node_if.sample_pulse),
        .irq          (node_if.irq)
    );

    assign m_axis_if.tdest = '0;

    initial begin
      automatic rsp_node sw = new(node_if, k);
      rsp_tb_env::nodes[k] = sw;
      rsp_tb_env::apbs[k] = new(apb_if, k);
      rsp_tb_env::sources[k] = new(s_axis_if, k);
      rsp_tb_env::sinks[k] = new(m_axis_if, k);
    end
  end

  // STARTUP
  initial rsp_tb_env::num_nodes = NUM_NODES;

  task automatic start();
    for (int k = 0; k < NUM_NODES; k++) begin
      rsp_node sw = rsp_tb_env::node(k);
      for (int p = 0; p < NUM_GMII; p++) begin
        sw.phys[p] = rsp_tb_env::phy(k, p);
        sw.phys[p].open_pcap(rsp_tb_env::run_dir);
        sw.phys[p].start();
      end
      sw.xphy = rsp_tb_env::xphy(k);
      sw.xphy.open_pcap(rsp_tb_env::run_dir);
      sw.xphy.start();
      sw.start();
      rsp_tb_env::host_tx(k).start();
      rsp_tb_env::host_rx(k).start();
    end
  endtask
endmodule
