// PTP MESSAGES ON EVERY PORT KIND

localparam bit [3:0] ALL_PTP_TYPES[10] = '{
    PTP_SYNC,
    PTP_DELAY_REQ,
    PTP_PDELAY_REQ,
    PTP_PDELAY_RESP,
    PTP_FOLLOW_UP,
    PTP_DELAY_RESP,
    PTP_PDELAY_RESP_FU,
    PTP_ANNOUNCE,
    PTP_SIGNALING,
    PTP_MANAGEMENT
};

// Pair 0 is a PRP node and pair 1 an HSR-SAN RedBox. Every messageType arrives once on LAN
// port 0, ring port 2, interlink 5 and from the host. Each is counted as a good frame, and no
// peer delay message of another clock leaves any GMII port. Then the pairs swap to an HSR-PRP
// RedBox and a PRP node, and one Sync on each of the three ports is counted.
task automatic test_ptp_port_kinds();
  localparam int Ports[3] = '{0, 2, 5};
  rsp_axis_source source = rsp_tb_env::host_tx(0);
  counters_t      earlier [NUM_PORTS];
  counters_t      later   [NUM_PORTS];
  int             forwarded;

  bring_up(0);
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit redbox_pair = port == 2 || port == 3 || port == 5;
    set_port(0, port, port_ctrl(redbox_pair ? MODE_HSR_SAN : MODE_PRP, 1'b1,
                                port == 1 || port == 3), NODE_ADDR);
  end
  commit_ports(0, 7'h7F);
  foreach (Ports[i]) read_counters(0, Ports[i], earlier[Ports[i]]);
  read_counters(0, HOST_PORT, earlier[HOST_PORT]);

  // Each port gets its own sequenceIds, so no two messages share a key
  foreach (ALL_PTP_TYPES[t]) begin
    foreach (Ports[i]) begin
      rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::model_make_ptp(
          ALL_PTP_TYPES[t], PEER_ADDR, rsp_model_pkg::model_port_identity(PEER_ADDR, 16'd1),
          16'(16 * i + t), 64'(t) << 16);
      frame.pad();
      if (Ports[i] == 2) frame.insert_hsr_tag(4'd0, 16'h0300 + 16'(t));
      ring_phy_send(0, Ports[i], frame, 40);
    end
    begin
      rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::model_make_ptp(
          ALL_PTP_TYPES[t], HOST_ADDR, rsp_model_pkg::model_port_identity(HOST_ADDR, 16'd1),
          16'(64 + t), '0);
      source.send(frame.data, 4'd8);
    end
  end
  source.wait_idle(400_000);
  foreach (Ports[i]) rsp_tb_env::phy(0, Ports[i]).wait_idle(400_000);
  wait_quiet(0);

  foreach (Ports[i]) begin
    read_counters(0, Ports[i], later[Ports[i]]);
    check_delta("PTP messages", Ports[i], earlier[Ports[i]], later[Ports[i]], CNT_RX_GOOD,
                $size(ALL_PTP_TYPES));
  end
  read_counters(0, HOST_PORT, later[HOST_PORT]);
  check_delta("host PTP messages", HOST_PORT, earlier[HOST_PORT], later[HOST_PORT], CNT_RX_GOOD,
              $size(ALL_PTP_TYPES));

  forwarded = 0;
  for (int port = 0; port < NUM_GMII; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    foreach (phy.received[i]) begin
      rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
          phy.received[i]);
      if (frame.src() == PEER_ADDR && frame.is_ptp()
          && frame.ptp_msg() inside {PTP_PDELAY_REQ, PTP_PDELAY_RESP, PTP_PDELAY_RESP_FU}) begin
        forwarded++;
        rsp_tb_env::check(1'b0, $sformatf("port %0d sent a peer delay message (type %0h) of %h",
                                          port, frame.ptp_msg(), PEER_ADDR));
      end
    end
  end
  $display("ptp_port_kinds: %0d messages on each of four port kinds, %0d peer delay forwarded",
           $size(ALL_PTP_TYPES), forwarded);

  // The other modes of the two pairs: pair 0 an HSR-PRP RedBox, pair 1 a PRP node
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit second_pair = port == 2 || port == 3 || port == 5;
    set_port(0, port, port_ctrl(second_pair ? MODE_PRP : MODE_HSR_PRP, 1'b1,
                                port == 1 || port == 3), NODE_ADDR);
  end
  commit_ports(0, 7'h7F);
  foreach (Ports[i]) read_counters(0, Ports[i], earlier[Ports[i]]);
  foreach (Ports[i]) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::model_make_ptp(
        PTP_SYNC, PEER_ADDR, rsp_model_pkg::model_port_identity(PEER_ADDR, 16'd1),
        16'(100 + i), '0);
    frame.pad();
    if (Ports[i] == 0) frame.insert_hsr_tag(4'd0, 16'h0400 + 16'(i));
    ring_phy_send(0, Ports[i], frame, 40);
  end
  foreach (Ports[i]) rsp_tb_env::phy(0, Ports[i]).wait_idle(400_000);
  wait_quiet(0);
  foreach (Ports[i]) begin
    read_counters(0, Ports[i], later[Ports[i]]);
    check_delta("Sync after the mode change", Ports[i], earlier[Ports[i]], later[Ports[i]],
                CNT_RX_GOOD, 1);
  end
endtask
