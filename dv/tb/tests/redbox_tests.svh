// REDBOX SETUP
localparam bit [47:0] SAN_ADDR = 48'h0015_4E00_0300;
localparam bit [15:0] PROXY_LEARN_MISS_ADDR = 16'h3018;
localparam bit [15:0] PROXY_OVERFLOW_ADDR = 16'h301C;
localparam bit [15:0] PROXY_INDEX_ADDR = 16'h3008;
localparam bit [15:0] PROXY_ENTRY_HI_ADDR = 16'h300C;
localparam bit [15:0] PROXY_ENTRY_LO_ADDR = 16'h3010;

// Ports 0, 1 and 4 in the given mode, pair 1 and the host as HSR node ports
task automatic set_redbox_pair0(int node, mode_e mode);
  if (redbox_on_xgmii && !xgmii_attached(node)) xgmii_attach(node, 1'b1);
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit in_pair0 = port == 0 || port == 1 || port == 4;
    set_port(node, port, port_ctrl(in_pair0 ? mode : MODE_HSR, 1'b1, port == 1 || port == 3),
             NODE_ADDR);
  end
endtask

// Set of an address in the proxy node table, each hash bit folding every fifth address bit
function automatic int proxy_set_of(bit [47:0] addr);
  int set = 0;
  for (int bit_index = 0; bit_index < 48; bit_index++) begin
    if (addr[bit_index]) set ^= 1 << (bit_index % 5);
  end
  return set;
endfunction

function automatic bytes_t tag_bytes(rsp_frame frame, bit [3:0] path, bit [15:0] seq);
  rsp_frame with_tag = frame.copy();
  with_tag.pad(MIN_FRAME_BYTES);
  with_tag.add_hsr_tag(path, seq);
  return with_tag.data;
endfunction

// The frames a port sent since its last clear, against the expected byte strings
function automatic void check_sent(string label, int port, bytes_t expected[$]);
  rsp_phy phy = rsp_tb_env::port(0, port);
  rsp_tb_env::check(phy.received.size() == expected.size(), $sformatf(
                    "%s: port %0d sent %0d frames, expected %0d", label, port,
                    phy.received.size(), expected.size()));
  foreach (expected[i]) begin
    if (i < phy.received.size()) begin
      rsp_tb_env::check(phy.received[i].fcs_ok && phy.received[i].data == expected[i], $sformatf(
                        "%s: port %0d frame %0d: %s", label, port, i,
                        diff_text(phy.received[i].data, expected[i])));
    end
  end
endfunction

// The two ring copies of one frame, path A and path B
function automatic void ring_copies(rsp_frame plain, bit [15:0] seq, output rsp_frame copy_a,
                                    output rsp_frame copy_b);
  copy_a = plain.copy();
  copy_a.add_hsr_tag(4'h0, seq);
  copy_b = plain.copy();
  copy_b.add_hsr_tag(4'h1, seq);
endfunction

function automatic void clear_all_ports(int node);
  for (int port = 0; port < NUM_GMII; port++) rsp_tb_env::port(node, port).clear();
  rsp_tb_env::host_rx(node).clear();
endfunction

// Pair 1 as an HSR-PRP RedBox on LAN B of PRP network 3, the rest as HSR node ports
task automatic set_prp_redbox_pair1(int node);
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit in_pair1 = port == 2 || port == 3 || port == 5;
    set_port(node, port, port_ctrl(in_pair1 ? MODE_HSR_PRP : MODE_HSR, 1'b1,
                                   port == 1 || port == 3 || port == 5, port == 5 ? 3'd3 : 3'd0),
             NODE_ADDR);
  end
endtask

function automatic bytes_t trailer_bytes(bytes_t plain, bit [3:0] lan, bit [15:0] seq);
  rsp_frame with_trailer = new();
  with_trailer.data = plain;
  with_trailer.add_prp_trailer(lan, seq);
  return with_trailer.data;
endfunction

// REDBOX_SMOKE
task automatic test_redbox_smoke();
  rsp_apb_master         apb = rsp_tb_env::apb(0);
  rsp_axis_sink          host = rsp_tb_env::host_rx(0);
  rsp_axis_source        source = rsp_tb_env::host_tx(0);
  counters_t             earlier          [NUM_PORTS];
  counters_t             later            [NUM_PORTS];
  rsp_frame              frame;
  rsp_frame              group;
  rsp_frame              host_frame;
  rsp_frame              copy_b;
  rsp_frame              plain;
  bit             [31:0] value;
  int                    set;

  bring_up(0);
  set_redbox_pair0(0, MODE_HSR_SAN);
  commit_ports(0, 7'h7F);
  for (int port = 0; port < NUM_PORTS; port++) read_counters(0, port, earlier[port]);

  // SAN unicast into the ring, tagged with the node's first number
  clear_all_ports(0);
  frame = data_frame(PEER_ADDR, SAN_ADDR, 100);
  rsp_tb_env::port(0, 4).send(frame);
  wait_quiet(0);
  check_sent("interlink unicast", 0, '{tag_bytes(frame, 4'h0, 16'd0)});
  check_sent("interlink unicast", 1, '{tag_bytes(frame, 4'h1, 16'd0)});
  check_sent("interlink unicast", 4, '{});
  rsp_tb_env::check(host.packets.size() == 0, "interlink unicast reached the host");

  // SAN group frame: both ring ports with the next number, the host once
  clear_all_ports(0);
  group = data_frame(GROUP_ADDR, SAN_ADDR, 80);
  rsp_tb_env::port(0, 4).send(group);
  wait_quiet(0);
  check_sent("interlink group", 0, '{tag_bytes(group, 4'h0, 16'd1)});
  check_sent("interlink group", 1, '{tag_bytes(group, 4'h1, 16'd1)});
  rsp_tb_env::check(host.packets.size() == 1 && host.packets[0].data == group.data,
                    "interlink group frame did not reach the host once, unchanged");

  // SAN frame for this node: the host alone, no sequence number taken
  clear_all_ports(0);
  frame = data_frame(NODE_ADDR, SAN_ADDR, 64);
  rsp_tb_env::port(0, 4).send(frame);
  wait_quiet(0);
  check_sent("interlink to node", 0, '{});
  check_sent("interlink to node", 1, '{});
  rsp_tb_env::check(host.packets.size() == 1 && host.packets[0].data == frame.data,
                    "interlink frame for the node did not reach the host once");

  // Ring unicast to the proxy node: the interlink once, untagged, never round the ring
  clear_all_ports(0);
  ring_copies(data_frame(SAN_ADDR, PEER_ADDR, 114), 16'h0500, frame, copy_b);
  rsp_tb_env::phy(0, 0).send(frame);
  wait_quiet(0);
  rsp_tb_env::phy(0, 1).send(copy_b);
  wait_quiet(0);
  check_sent("ring to proxy", 4, '{untagged(frame)});
  check_sent("ring to proxy", 0, '{});
  check_sent("ring to proxy", 1, '{});

  // A ring frame from the proxy node is removed as its originator's
  clear_all_ports(0);
  frame = tagged_frame(GROUP_ADDR, SAN_ADDR, 90, 16'h0600, 4'h0);
  rsp_tb_env::phy(0, 0).send(frame);
  wait_quiet(0);
  for (int port = 0; port < NUM_GMII; port++) check_sent("proxy originator", port, '{});
  rsp_tb_env::check(host.packets.size() == 0, "proxy originator frame reached the host");

  // Ring group frame from both sides: other ring port, interlink and host once each
  clear_all_ports(0);
  ring_copies(data_frame(GROUP_ADDR, PEER_ADDR, 194), 16'h0700, frame, copy_b);
  rsp_tb_env::phy(0, 0).send(frame);
  wait_quiet(0);
  rsp_tb_env::phy(0, 1).send(copy_b);
  wait_quiet(0);
  check_sent("ring group", 1, '{frame.data});
  check_sent("ring group", 0, '{});
  check_sent("ring group", 4, '{untagged(frame)});
  rsp_tb_env::check(host.packets.size() == 1 && host.packets[0].data == untagged(frame),
                    "ring group frame did not reach the host once, untagged");

  // Short host frame: tagged on the ring after padding, untagged on the interlink
  clear_all_ports(0);
  host_frame = data_frame(PEER_ADDR, NODE_ADDR, 30);
  source.send(host_frame.data, 4'd0);
  wait_quiet(0);
  check_sent("host frame", 0, '{tag_bytes(host_frame, 4'h0, 16'd2)});
  check_sent("host frame", 1, '{tag_bytes(host_frame, 4'h1, 16'd2)});
  check_sent("host frame", 4, '{padded(host_frame.data)});

  // Counters of ingress ports
  for (int port = 0; port < NUM_PORTS; port++) read_counters(0, port, later[port]);
  check_delta("redbox", 4, earlier[4], later[4], CNT_UNIQUE, 3);
  check_delta("redbox", 0, earlier[0], later[0], CNT_UNIQUE, 2);
  check_delta("redbox", 0, earlier[0], later[0], CNT_OWN, 1);
  check_delta("redbox", 1, earlier[1], later[1], CNT_UNIQUE, 0);
  check_delta("redbox", 1, earlier[1], later[1], CNT_DUPLICATE, 2);

  // The proxy entry, way 0 of its set
  set = proxy_set_of(SAN_ADDR);
  apb.read_ok(PROXY_LEARN_MISS_ADDR, value);
  rsp_tb_env::check(value == 1, $sformatf("PROXY_LEARN_MISS %0d, expected 1", value));
  apb.read_ok(PROXY_OVERFLOW_ADDR, value);
  rsp_tb_env::check(value == 0, $sformatf("PROXY_OVERFLOW %0d, expected 0", value));
  apb.write_ok(PROXY_INDEX_ADDR, 32'(set));
  apb.read_ok(PROXY_ENTRY_HI_ADDR, value);
  rsp_tb_env::check(value == {1'b1, 14'h0, 1'b0, SAN_ADDR[47:32]},
                    $sformatf("entry %0d: PROXY_ENTRY_HI 0x%08x", set, value));
  apb.read_ok(PROXY_ENTRY_LO_ADDR, value);
  rsp_tb_env::check(value == SAN_ADDR[31:0],
                    $sformatf("entry %0d: PROXY_ENTRY_LO 0x%08x", set, value));

  // Back to HSR node mode: the entry goes, and the former proxy's frames travel the ring
  set_redbox_pair0(0, MODE_HSR);
  commit_ports(0, 7'h13);
  apb.read_ok(PROXY_ENTRY_HI_ADDR, value);
  rsp_tb_env::check(value[31] == 1'b0, "proxy entry kept after the pair left RedBox mode");
  clear_all_ports(0);
  frame = tagged_frame(GROUP_ADDR, SAN_ADDR, 90, 16'h0800, 4'h0);
  rsp_tb_env::phy(0, 0).send(frame);
  wait_quiet(0);
  check_sent("former proxy", 1, '{frame.data});
  check_sent("former proxy", 4, '{});

  // HSR-PRP RedBox on pair 1
  set_prp_redbox_pair1(0);
  commit_ports(0, 7'h2C);
  for (int port = 0; port < NUM_PORTS; port++) read_counters(0, port, earlier[port]);

  // A trailer keeps its number in the tag, and the path carries network 3 and LAN B
  clear_all_ports(0);
  plain = data_frame(PEER_ADDR, SAN_ADDR, 100);
  frame = new();
  frame.data = trailer_bytes(plain.data, 4'hB, 16'h1234);
  rsp_tb_env::phy(0, 5).send(frame);
  wait_quiet(0);
  check_sent("prp trailer in", 2, '{tag_bytes(plain, 4'h7, 16'h1234)});
  check_sent("prp trailer in", 3, '{tag_bytes(plain, 4'h7, 16'h1234)});

  // Without a trailer the node's next number is used
  clear_all_ports(0);
  plain = data_frame(GROUP_ADDR, SAN_ADDR, 70);
  rsp_tb_env::phy(0, 5).send(plain);
  wait_quiet(0);
  check_sent("prp plain in", 2, '{tag_bytes(plain, 4'h7, 16'd3)});
  check_sent("prp plain in", 3, '{tag_bytes(plain, 4'h7, 16'd3)});
  rsp_tb_env::check(host.packets.size() == 1 && host.packets[0].data == plain.data,
                    "plain PRP group frame did not reach the host once");

  // A LAN A trailer on the LAN B interlink is counted and still forwarded
  clear_all_ports(0);
  plain = data_frame(PEER_ADDR, SAN_ADDR, 90);
  frame = new();
  frame.data = trailer_bytes(plain.data, 4'hA, 16'h1300);
  rsp_tb_env::phy(0, 5).send(frame);
  wait_quiet(0);
  check_sent("prp wrong lan", 2, '{tag_bytes(plain, 4'h7, 16'h1300)});

  // Ring frame to the PRP LAN: tag replaced by a LAN B trailer with the tag's number
  clear_all_ports(0);
  ring_copies(data_frame(GROUP_ADDR, PEER_ADDR, 144), 16'h0900, frame, copy_b);
  rsp_tb_env::phy(0, 2).send(frame);
  wait_quiet(0);
  check_sent("ring to prp", 3, '{frame.data});
  check_sent("ring to prp", 5, '{trailer_bytes(untagged(frame), 4'hB, 16'h0900)});

  // A ring frame that came from this PRP network stays off the interlink
  clear_all_ports(0);
  frame = data_frame(GROUP_ADDR, PEER_ADDR, 100);
  frame.add_hsr_tag(4'h6, 16'h0A00);
  rsp_tb_env::phy(0, 2).send(frame);
  wait_quiet(0);
  check_sent("ring from prp net", 3, '{frame.data});
  check_sent("ring from prp net", 5, '{});

  // Short host frame: padded to 60 before its tag or its trailer
  clear_all_ports(0);
  host_frame = data_frame(PEER_ADDR, NODE_ADDR, 30);
  source.send(host_frame.data, 4'd1);
  wait_quiet(0);
  check_sent("prp host frame", 2, '{tag_bytes(host_frame, 4'h0, 16'd4)});
  check_sent("prp host frame", 3, '{tag_bytes(host_frame, 4'h1, 16'd4)});
  check_sent("prp host frame", 5, '{trailer_bytes(host_frame.data, 4'hB, 16'd4)});

  for (int port = 0; port < NUM_PORTS; port++) read_counters(0, port, later[port]);
  check_delta("prp redbox", 5, earlier[5], later[5], CNT_UNIQUE, 3);
  check_delta("prp redbox", 5, earlier[5], later[5], CNT_WRONG_LAN, 1);
  check_delta("prp redbox", 2, earlier[2], later[2], CNT_UNIQUE, 2);
endtask

// REDBOX_LINK_TAGGED
// An HSR-tagged frame on the interlink of a RedBox pair is dropped, and a good one counts
// LINK_TAGGED of the interlink. An errored one counts ERRORED alone. The interlink of an HSR node
// pair and one taken out count nothing.
function automatic bit [31:0] link_tagged_ctrl(int port, mode_e mode, bit enable);
  bit [31:0] ctrl = port_ctrl(mode, 1'b1, port == 1 || port == 3);
  return enable ? ctrl : ctrl & ~CTRL_ENABLE;
endfunction

task automatic link_tagged_set(int pair, mode_e mode, bit link_enable);
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit    in_pair = port == 2 * pair || port == 2 * pair + 1 || port == 4 + pair;
    mode_e port_mode = in_pair ? mode : MODE_HSR;
    set_port(0, port, link_tagged_ctrl(port, port_mode, port != 4 + pair || link_enable),
             NODE_ADDR);
  end
  commit_ports(0, 7'h7F);
endtask

task automatic link_tagged_case(string label, int link, int good, int errored, int want_tagged);
  bit [31:0] tagged_before[NUM_PORTS];
  bit [31:0] tagged_after[NUM_PORTS];
  counters_t earlier;
  counters_t later;
  for (int port = 0; port < NUM_PORTS; port++)
    rsp_tb_env::apb(0).read_ok(counter_reg(port, CNT_LINK_TAGGED), tagged_before[port]);
  read_counters(0, link, earlier);
  clear_all_ports(0);
  for (int i = 0; i < good + errored; i++) begin
    rsp_frame frame = tagged_frame(
        GROUP_ADDR, SAN_ADDR, $urandom_range(60, 300), 16'(16'h0700 + i), 4'(i % 2)
    );
    frame.fcs_bad = i >= good;
    rsp_tb_env::phy(0, link).send(frame);
  end
  wait_quiet(0);
  for (int port = 0; port < NUM_PORTS; port++)
    rsp_tb_env::apb(0).read_ok(counter_reg(port, CNT_LINK_TAGGED), tagged_after[port]);
  read_counters(0, link, later);
  for (int port = 0; port < NUM_GMII; port++) check_sent(label, port, '{});
  rsp_tb_env::check(rsp_tb_env::host_rx(0).packets.size() == 0, $sformatf(
                    "%s: a tagged interlink frame reached the host", label));
  for (int port = 0; port < NUM_PORTS; port++) begin
    int want = port == link ? want_tagged : 0;
    rsp_tb_env::check(tagged_after[port] - tagged_before[port] == want, $sformatf(
                      "%s: LINK_TAGGED of port %0d moved by %0d, expected %0d",
                      label,
                      port,
                      tagged_after[port] - tagged_before[port],
                      want
                      ));
  end
  check_delta(label, link, earlier, later, CNT_ERRORED, errored);
endtask

task automatic test_redbox_link_tagged();
  bring_up(0);

  link_tagged_set(0, MODE_HSR_SAN, 1'b1);
  link_tagged_case("HSR-SAN interlink", 4, 3, 1, 3);
  link_tagged_set(0, MODE_HSR_PRP, 1'b1);
  link_tagged_case("HSR-PRP interlink", 4, 2, 1, 2);
  link_tagged_set(1, MODE_HSR_SAN, 1'b1);
  link_tagged_case("HSR-SAN interlink of pair 1", 5, 2, 0, 2);

  // Interlink taken out, and the interlink of an HSR node pair
  link_tagged_set(0, MODE_HSR_SAN, 1'b0);
  link_tagged_case("interlink taken out", 4, 2, 0, 0);
  link_tagged_set(0, MODE_HSR, 1'b1);
  link_tagged_case("HSR node interlink", 4, 2, 0, 0);
endtask
