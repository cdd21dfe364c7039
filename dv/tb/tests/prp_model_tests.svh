// PRP PAIR AGAINST THE MODEL

localparam bit [47:0] PRP_THIRD = 48'h0015_4E00_0C00;  // a doubly attached node outside the test
localparam realtime PRP_CABLE_SHORT = 100ns;
localparam realtime PRP_CABLE_LONG = 900ns;

// Pairs 0 and 1 in PRP node mode with LAN B on port B, PTP_TO_HOST set, and the model alike.
task automatic prp_model_configure(int node);
  rsp_model_pkg::rsp_model_node model = model_board.nodes[node];
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit [31:0] ctrl = port_ctrl(
        MODE_PRP, 1'b1, port < NUM_RING && port % 2 == 1
    ) | CTRL_PTP_TO_HOST;
    set_port(node, port, ctrl, ring_node_addr(node));
    model.lan[port] = port < NUM_RING && port % 2 == 1;
  end
  commit_ports(node, 7'h7F);
  for (int pair = 0; pair < NUM_PAIRS; pair++) model.mode[pair] = MODE_PRP;
  model.ptp_to_host = 1'b1;
  model.seq_from_reset = 1'b1;
endtask

// Receive-side cable delay of each LAN port. With `a_first` LAN A is the short cable into node 1
// and the long one into node 0, so the copies of each direction arrive in opposite orders.
function automatic void prp_model_cables(bit a_first);
  for (int node = 0; node < 2; node++) begin
    bit short_a = a_first ^ (node == 0);
    rsp_tb_env::phy(node, 0).set_cable(short_a ? PRP_CABLE_SHORT : PRP_CABLE_LONG);
    rsp_tb_env::phy(node, 1).set_cable(short_a ? PRP_CABLE_LONG : PRP_CABLE_SHORT);
  end
endfunction

// The last six bytes hold a trailer that fails one check: LSDU size, LAN identifier or suffix.
function automatic void prp_fake_trailer(rsp_model_pkg::rsp_model_frame frame, int flaw);
  int size = frame.length();
  int lsdu = size - 14 - (frame.has_vlan() ? VLAN_TAG_BYTES : 0);
  bit [3:0] lan = flaw == 1 ? 4'hC : 4'hA;
  frame.put16(size - 6, 16'h0777);
  frame.put16(size - 4, {lan, 12'(flaw == 0 ? lsdu + 2 : lsdu)});
  frame.put16(size - 2, flaw == 2 ? 16'h88FA : ETH_PRP_SUFFIX);
endfunction

// Random host frame of `node`: unicast to the other node, a group, or nobody, 40 to 1,500 bytes
// with a quarter of them short.
function automatic rsp_model_pkg::rsp_model_frame prp_model_host_frame(int node);
  int pick = $urandom_range(9);
  bit [47:0] dst = pick < 5 ? ring_node_addr(1 - node) : pick < 8 ? RING_GROUP : RING_NOBODY;
  int length = $urandom_range(3) == 0 ? $urandom_range(59, 40) : $urandom_range(1500, 60);
  if ($urandom_range(4) == 0)
    return rsp_model_pkg::model_make_frame(
        dst, ring_node_addr(node), length, 1'b1, {3'($urandom), 1'b0, 12'd7}, 16'h88B5, $urandom
    );
  return redbox_ipv4(dst, ring_node_addr(node), length - 34);
endfunction

// Host frames of one node for one phase, with Syncs and frames whose payload ends in a false
// trailer.
task automatic prp_model_host(int node, int frames, int phase);
  for (int i = 0; i < frames; i++) begin
    rsp_model_pkg::rsp_model_frame frame;
    if (i % 13 == 6) begin
      frame = rsp_model_pkg::model_make_sync(ring_node_addr(node), 16'(100 * phase + i), 64'd0);
    end else if (i % 11 == 3) begin
      frame = redbox_ipv4(ring_node_addr(1 - node), ring_node_addr(node), $urandom_range(300, 30));
      prp_fake_trailer(frame, (i + phase) % 3);
    end else begin
      frame = prp_model_host_frame(node);
    end
    model_probe.host_send(node, frame, 0);
    #((frame.length() * 8 + $urandom_range(2500, 200)) * 1ns);
  end
endtask

task automatic prp_model_traffic(int frames, int phase);
  fork
    prp_model_host(0, frames, phase);
    prp_model_host(1, frames, phase);
  join
endtask

// A doubly attached node outside the test reaches node 1 on pair 1, whose ports no cable joins.
// Its first copy carries the trailer of the wrong LAN and its second copy must be discarded.
// Frames with a false trailer, a PTP frame with a trailer and an interlink frame follow.
task automatic prp_model_third_party();
  rsp_model_pkg::rsp_model_frame frame = redbox_ipv4(RING_GROUP, PRP_THIRD, 120);
  rsp_model_pkg::rsp_model_frame sync = rsp_model_pkg::model_make_sync(PRP_THIRD, 16'd9, 64'd0);
  ring_phy_send(1, 2, danp_copy(frame, 1'b1, 16'h2000));
  #2us;
  ring_phy_send(1, 3, danp_copy(frame, 1'b1, 16'h2000));
  #2us;
  frame = redbox_ipv4(ring_node_addr(1), PRP_THIRD, 200);
  ring_phy_send(1, 3, danp_copy(frame, 1'b1, 16'h2001));
  ring_phy_send(1, 2, danp_copy(frame, 1'b0, 16'h2001));
  #4us;
  for (int flaw = 0; flaw < 3; flaw++) begin
    frame = redbox_ipv4(RING_GROUP, PRP_THIRD, 90 + flaw);
    prp_fake_trailer(frame, flaw);
    ring_phy_send(1, 2, frame);
    ring_phy_send(1, 3, frame.copy());
    #3us;
  end
  ring_phy_send(1, 2, danp_copy(redbox_ipv4(ring_node_addr(0), PRP_THIRD, 80), 1'b0, 16'h2002));
  sync.pad();
  ring_phy_send(1, 3, danp_copy(sync, 1'b1, 16'h2003));
  ring_phy_send(1, 4, danp_copy(redbox_ipv4(RING_GROUP, PRP_THIRD, 60), 1'b0, 16'h2004));
  #4us;
endtask

// PRP_PAIR_MODEL
// Two switches with both pairs in PRP node mode, LAN A joining the ports 0 and LAN B the ports 1.
// Every port of both switches is checked against the model.
task automatic test_prp_pair_model();
  int frames = test_count("frames", 40);

  if (rsp_tb_env::num_nodes < 2) begin
    rsp_tb_log::error("prp_pair_model needs tb_top with NUM_NODES=2 or more");
    return;
  end
  for (int node = 0; node < 2; node++) begin
    rsp_tb_env::phy(node, 0).set_link(1'b1, 1 - node, 0);
    rsp_tb_env::phy(node, 1).set_link(1'b1, 1 - node, 1);
  end
  prp_model_cables(1'b1);
  ring_start(2, 1'b1, 1'b1);
  for (int node = 0; node < 2; node++) prp_model_configure(node);

  // LAN A first into node 1, then LAN B broken for a while, then LAN B first
  prp_model_traffic(frames, 0);
  rsp_tb_env::note("first phase sent");
  ring_drain(10us);
  fork
    prp_model_traffic(frames / 2, 1);
    begin
      #($urandom_range(20, 5) * 1us);
      rsp_tb_env::phy(0, 1).cut_link(1'b1);
      rsp_tb_env::phy(1, 1).cut_link(1'b1);
      #($urandom_range(40, 25) * 1us);
      rsp_tb_env::phy(0, 1).cut_link(1'b0);
      rsp_tb_env::phy(1, 1).cut_link(1'b0);
    end
  join
  rsp_tb_env::note("LAN B restored");
  ring_drain(10us);
  prp_model_cables(1'b0);
  prp_model_traffic(frames, 2);
  prp_model_third_party();
  rsp_tb_env::note("traffic done");
  ring_drain();
  ring_check();

  // Counters against the model
  for (int node = 0; node < 2; node++) begin
    rsp_model_pkg::rsp_model_node model = model_board.nodes[node];
    redbox_check_unique(node, 7'h0F);
    for (int port = 0; port < NUM_RING; port++) begin
      longint wrong_lan;
      ring_counter(node, port, CNT_WRONG_LAN, wrong_lan);
      rsp_tb_env::check(wrong_lan == longint'(model.wrong_lan_count[port]), $sformatf(
                        "n%0d port %0d: WRONG_LAN counted %0d, the model counted %0d",
                        node,
                        port,
                        wrong_lan,
                        model.wrong_lan_count[port]
                        ));
    end
  end
  rsp_tb_env::check(model_board.nodes[1].wrong_lan_count[2] == 1,
                    "setup: the wrong-LAN frame did not reach the model");

  // The test means something only when each LAN delivered first and was discarded second
  foreach (model_board.nodes[node]) begin
    rsp_model_pkg::rsp_model_node model = model_board.nodes[node];
    if (node > 1) break;
    for (int port = 0; port < 2; port++) begin
      rsp_tb_env::check(model.unique_min[port] >= 5 && model.duplicate_min[port] >= 5, $sformatf(
                        "setup: n%0d port %0d delivered %0d and discarded %0d frames surely",
                        node,
                        port,
                        model.unique_min[port],
                        model.duplicate_min[port]
                        ));
    end
  end
endtask
