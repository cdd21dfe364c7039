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

// QUEUE CREDIT OF EVERY CLASS

// Frames on one port that are host frames, in the order sent, with tags taken out
function automatic int host_frames_in_order(string label, int port, bytes_t sent[$]);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
  int position = 0;
  int found = 0;
  foreach (phy.received[i]) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
        phy.received[i]);
    bytes_t bytes;
    if (rsp_model_pkg::model_is_supervision(frame)) continue;
    bytes = untagged(phy.received[i]);
    while (position < sent.size() && padded(sent[position]) != bytes) position++;
    rsp_tb_env::check(position < sent.size() && phy.received[i].fcs_ok, $sformatf(
                      "%s: port %0d frame %0d is no host frame in sending order (%s)", label, port,
                      i, bytes_text(bytes)));
    position++;
    found++;
  end
  return found;
endfunction

function automatic int supervision_frames(int port);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
  int found = 0;
  foreach (phy.received[i]) begin
    found += rsp_model_pkg::model_is_supervision(
        rsp_model_pkg::rsp_model_probe::from_tb(phy.received[i]));
  end
  return found;
endfunction

task automatic clear_received();
  for (int port = 0; port < NUM_GMII; port++) rsp_tb_env::phy(0, port).received.delete();
endtask

// LOCAL_LIMIT is 4, so a few waiting entries of a class use up its credit on their port. Bursts
// from the host to port 0 alone and to pair 0, and then maximum-size frames to pair 0 with a
// supervision round every microsecond, are each delivered or refused destination by destination.
// Every refused destination counts DROP_CREDIT of port 6, and every delivered frame is whole and
// in order.
task automatic test_queue_full();
  localparam int Burst = 12;
  localparam int Paced = 10;
  rsp_axis_source        source = rsp_tb_env::host_tx(0);
  rsp_apb_master         apb = rsp_tb_env::apb(0);
  counters_t             earlier;
  counters_t             later;
  bytes_t                sent        [$];
  bit             [31:0] sup_before;
  bit             [31:0] sup_after;
  int                    delivered;
  int                    dropped;
  int                    supervision;

  bring_up(0);
  setup_hsr(0);
  apb.write_ok(REG_LOCAL_LIMIT, 32'd4);
  source.gap_pct = 0;

  // One port alone
  read_counters(0, HOST_PORT, earlier);
  for (int i = 0; i < Burst; i++) begin
    bytes_t bytes = data_frame(PEER_ADDR, HOST_ADDR, 200).data;
    sent.push_back(bytes);
    source.send(bytes, 4'd8);
  end
  source.wait_idle(400_000);
  wait_quiet(0);
  read_counters(0, HOST_PORT, later);
  delivered = host_frames_in_order("port 0 alone", 0, sent);
  dropped = delta(earlier, later, CNT_DROP_CREDIT);
  rsp_tb_env::check(delivered + dropped == Burst, $sformatf(
                    "port 0 alone: %0d frames sent, %0d delivered and %0d refused", Burst,
                    delivered, dropped));
  rsp_tb_env::check(dropped > 0, "port 0 alone: no frame was refused");
  for (int port = 1; port < NUM_GMII; port++) begin
    rsp_tb_env::check(rsp_tb_env::phy(0, port).received.size() == 0, $sformatf(
                      "port 0 alone: port %0d sent %0d frames", port,
                      rsp_tb_env::phy(0, port).received.size()));
  end
  $display("queue_full: port 0 alone, %0d delivered and %0d refused", delivered, dropped);

  // Both ports of pair 0
  clear_received();
  sent.delete();
  read_counters(0, HOST_PORT, earlier);
  for (int i = 0; i < Burst; i++) begin
    bytes_t bytes = data_frame(GROUP_ADDR, HOST_ADDR, 200).data;
    sent.push_back(bytes);
    source.send(bytes, 4'd0);
  end
  source.wait_idle(400_000);
  wait_quiet(0);
  read_counters(0, HOST_PORT, later);
  delivered = host_frames_in_order("pair 0", 0, sent) + host_frames_in_order("pair 0", 1, sent);
  dropped = delta(earlier, later, CNT_DROP_CREDIT);
  rsp_tb_env::check(delivered + dropped == 2 * Burst, $sformatf(
                    "pair 0: %0d destinations, %0d delivered and %0d refused", 2 * Burst,
                    delivered, dropped));
  rsp_tb_env::check(dropped > 0, "pair 0: no destination was refused");
  $display("queue_full: pair 0, %0d delivered and %0d refused", delivered, dropped);

  // Supervision rounds while maximum-size frames keep both ports busy
  clear_received();
  sent.delete();
  read_counters(0, HOST_PORT, earlier);
  apb.read_ok(REG_SUP_SENT0, sup_before);
  apb.write_ok(REG_SUP_INTERVAL, 32'd1);
  apb.write_ok(REG_SUP_CTRL, 32'h1);
  for (int i = 0; i < Paced; i++) begin
    bytes_t bytes = data_frame(GROUP_ADDR, HOST_ADDR, 1518).data;
    sent.push_back(bytes);
    source.send(bytes, 4'd0);
    source.wait_idle(400_000);
    #6us;
  end
  apb.write_ok(REG_SUP_CTRL, 32'h0);
  wait_quiet(0);
  read_counters(0, HOST_PORT, later);
  apb.read_ok(REG_SUP_SENT0, sup_after);
  delivered = host_frames_in_order("paced", 0, sent) + host_frames_in_order("paced", 1, sent);
  supervision = supervision_frames(0) + supervision_frames(1);
  dropped = delta(earlier, later, CNT_DROP_CREDIT);
  rsp_tb_env::check(delivered + supervision + dropped == 2 * (Paced + (sup_after - sup_before)),
                    $sformatf({"paced: %0d host and %0d supervision frames to pair 0, ",
                               "%0d and %0d delivered, %0d refused"}, Paced,
                              sup_after - sup_before, delivered, supervision, dropped));
  rsp_tb_env::check(sup_after - sup_before >= 4, $sformatf(
                    "paced: only %0d supervision frames were taken", sup_after - sup_before));
  $display("queue_full: paced, %0d host and %0d supervision frames delivered, %0d refused",
           delivered, supervision, dropped);
endtask

// PRP KEYS MET AGAIN ON THE INTERLINK

// Good frames a port sent since its last clear
function automatic void good_frames(int port, output bytes_t frames[$]);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
  frames.delete();
  foreach (phy.received[i]) if (phy.received[i].fcs_ok) frames.push_back(phy.received[i].data);
endfunction

function automatic void check_host_once(string label, bytes_t expected);
  rsp_axis_sink host = rsp_tb_env::host_rx(0);
  rsp_tb_env::check(host.packets.size() == 1 && host.packets[0].data == expected, $sformatf(
                    "%s: the host got %0d frames, expected the one frame once", label,
                    host.packets.size()));
endfunction

// Pair 1 is an HSR-PRP RedBox on LAN B of PRP network 3. A frame with a trailer makes its table
// request at its good end under the key of its source and trailer number, which a ring frame of
// the same source and tag number shares. The request finds the ring ports firm after the same
// frame came in before, sent-errored after an errored ring copy was cut through, and the egress
// of a cut-through copy provisional while its ingress is still clear. Firm and provisional ports
// are not sent the frame, the others and the host once are. Each step uses a source of its own,
// because the interlink frame makes its source a proxy node, whose ring frames are removed.
task automatic test_redbox_prp_repeat();
  counters_t         earlier;
  counters_t         later;
  rsp_frame          plain;
  rsp_frame          frame;
  rsp_frame          copy_b;
  rsp_frame          long_copy;
  rsp_frame          short_frame;
  bytes_t            seen       [$];
  bit         [15:0] seq;

  bring_up(0);
  set_prp_redbox_pair1(0);
  commit_ports(0, 7'h7F);
  read_counters(0, 5, earlier);

  // The same group frame twice from the PRP network
  clear_all_ports(0);
  plain = data_frame(GROUP_ADDR, SAN_ADDR + 48'h10, 100);
  frame = new();
  frame.data = trailer_bytes(plain.data, 4'hB, 16'h2345);
  rsp_tb_env::phy(0, 5).send(frame);
  wait_quiet(0);
  rsp_tb_env::phy(0, 5).send(frame);
  wait_quiet(0);
  check_sent("interlink repeat", 2, '{tag_bytes(plain, 4'h7, 16'h2345)});
  check_sent("interlink repeat", 3, '{tag_bytes(plain, 4'h7, 16'h2345)});
  check_sent("interlink repeat", 5, '{});
  check_host_once("interlink repeat", plain.data);

  // A ring frame of another PRP network, then its number from the interlink
  clear_all_ports(0);
  ring_copies(data_frame(GROUP_ADDR, SAN_ADDR + 48'h11, 120), 16'h2400, frame, copy_b);
  rsp_tb_env::phy(0, 2).send(frame);
  wait_quiet(0);
  plain = new();
  plain.data = untagged(frame);
  copy_b = new();
  copy_b.data = trailer_bytes(plain.data, 4'hB, 16'h2400);
  rsp_tb_env::phy(0, 5).send(copy_b);
  wait_quiet(0);
  check_sent("ring then interlink", 2, '{});
  check_sent("ring then interlink", 3, '{frame.data});
  check_sent("ring then interlink", 5, '{copy_b.data});
  check_host_once("ring then interlink", plain.data);
  read_counters(0, 5, later);
  check_delta("repeats", 5, earlier, later, CNT_UNIQUE, 1);
  check_delta("repeats", 5, earlier, later, CNT_DUPLICATE, 2);

  // An errored ring copy cut through to port 3, then the same number from the interlink
  clear_all_ports(0);
  seq = 16'h2500;
  ring_copies(data_frame(GROUP_ADDR, SAN_ADDR + 48'h12, 400), seq, frame, copy_b);
  frame.fcs_bad = 1'b1;
  rsp_tb_env::phy(0, 2).send(frame);
  wait_quiet(0);
  plain = new();
  plain.data = untagged(frame);
  copy_b = new();
  copy_b.data = trailer_bytes(plain.data, 4'hB, seq);
  rsp_tb_env::phy(0, 5).send(copy_b);
  wait_quiet(0);
  good_frames(2, seen);
  rsp_tb_env::check(seen.size() == 1 && seen[0] == tag_bytes(plain, 4'h7, seq), $sformatf(
                    "after an errored copy: port 2 sent %0d good frames, expected the tagged one",
                    seen.size()));
  good_frames(3, seen);
  rsp_tb_env::check(seen.size() == 1 && seen[0] == tag_bytes(plain, 4'h7, seq), $sformatf(
                    "after an errored copy: port 3 sent %0d good frames, expected the tagged one",
                    seen.size()));
  check_host_once("after an errored copy", plain.data);

  // The interlink copy ends while a long ring copy is still cut through to port 3
  clear_all_ports(0);
  seq = 16'h2600;
  ring_copies(data_frame(GROUP_ADDR, SAN_ADDR + 48'h13, 1400), seq, long_copy, copy_b);
  short_frame = data_frame(GROUP_ADDR, SAN_ADDR + 48'h13, 60);
  frame = new();
  frame.data = trailer_bytes(short_frame.data, 4'hB, seq);
  rsp_tb_env::phy(0, 2).send(long_copy);
  #1us;
  rsp_tb_env::phy(0, 5).send(frame);
  wait_quiet(0);
  check_sent("while cut through", 2, '{tag_bytes(short_frame, 4'h7, seq)});
  check_sent("while cut through", 3, '{long_copy.data});
  check_sent("while cut through", 5, '{});
  check_host_once("while cut through", short_frame.data);
endtask

// QUADBOX RING PORT ROLES

// Every GMII port of one switch is a QuadBox port. A tagged group frame from each ring port in
// turn goes to the other port of its ring and both ports of the other ring with its tag, and to
// the host once. Then two copies of one frame come in on ports 0 and 2, the second while the
// first is still cut through. Ports 1, 2 and 3 send the first copy once, and port 0 sends
// nothing.
task automatic test_quadbox_roles();
  rsp_axis_sink host = rsp_tb_env::host_rx(0);
  rsp_frame     frame;
  rsp_frame     copy_b;
  rsp_frame     late_copy;
  bytes_t       seen     [$];

  bring_up(0);
  set_quadbox(0);
  commit_ports(0, 7'h7F);

  for (int ingress = 0; ingress < NUM_RING; ingress++) begin
    string label = $sformatf("group frame from port %0d", ingress);
    clear_all_ports(0);
    ring_copies(data_frame(GROUP_ADDR, PEER_ADDR, 200), 16'h4100 + 16'(ingress), frame, copy_b);
    if (ingress % 2 == 1) frame = copy_b;
    rsp_tb_env::phy(0, ingress).send(frame);
    wait_quiet(0);
    for (int port = 0; port < NUM_GMII; port++) begin
      if (port < NUM_RING && port != ingress) check_sent(label, port, '{frame.data});
      else check_sent(label, port, '{});
    end
    check_host_once(label, untagged(frame));
  end

  clear_all_ports(0);
  ring_copies(data_frame(GROUP_ADDR, PEER_ADDR, 1400), 16'h4200, frame, late_copy);
  rsp_tb_env::phy(0, 0).send(frame);
  #1us;
  rsp_tb_env::phy(0, 2).send(late_copy);
  wait_quiet(0);
  check_sent("copies on both rings", 0, '{});
  for (int port = 1; port < NUM_RING; port++) begin
    good_frames(port, seen);
    rsp_tb_env::check(seen.size() == 1 && seen[0] == frame.data, $sformatf(
                      "copies on both rings: port %0d sent %0d good frames, expected one", port,
                      seen.size()));
  end
  check_host_once("copies on both rings", untagged(frame));
endtask
