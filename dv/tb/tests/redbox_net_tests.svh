// REDBOX SETUP

localparam bit [47:0] SAN_BASE = 48'h0015_4E00_0A00;  // singly attached nodes behind an interlink
localparam bit [47:0] DANP_BASE = 48'h0015_4E00_0B00;  // doubly attached PRP nodes
localparam bit [47:0] SV_GROUP = 48'h010C_CD04_0001;
localparam bit [15:0] ETH_SV = 16'h88BA;
localparam bit [15:0] ETH_GOOSE = 16'h88B8;
localparam bit [2:0] PRP_NET = 3'd5;

// Ring ports and interlink of one pair in `mode`, committed, and the model set alike. The interlink
// carries the PRP LAN and network of an HSR-PRP RedBox.
task automatic redbox_set(int node, int pair, mode_e mode, bit lan = 1'b0,
                          bit [2:0] prp_net = PRP_NET);
  rsp_model_pkg::rsp_model_node model = model_board.nodes[node];
  bit [47:0] addr = ring_node_addr(node);
  int interlink = NUM_RING + pair;
  bit [31:0] extra = model.ptp_to_host ? CTRL_PTP_TO_HOST : 0;
  if (redbox_on_xgmii && pair == 0 && !xgmii_attached(node)) begin
    xgmii_attach(node, 1'b1);
    model.byte_time[NUM_RING] = rsp_model_pkg::XG_BYTE_TIME;
  end
  for (int side = 0; side < 2; side++) begin
    set_port(node, 2 * pair + side, port_ctrl(mode, model.cut_through[pair]) | extra, addr);
  end
  set_port(node, interlink, port_ctrl(mode, 1'b1, lan, prp_net) | extra, addr);
  commit_ports(node, 7'(32'h3 << (2 * pair)) | 7'(32'h1 << interlink));
  model.mode[pair] = mode;
  model.interlink_lan[pair] = lan;
  model.interlink_net_id[pair] = prp_net;
  model.seq_from_reset = 1'b1;
  model.commit_at($realtime);
endtask

// A frame as a doubly attached node sends it, with the trailer of one LAN
function automatic rsp_model_pkg::rsp_model_frame danp_copy(rsp_model_pkg::rsp_model_frame frame,
                                                            bit lan, bit [15:0] seq);
  rsp_model_pkg::rsp_model_frame copy = frame.copy();
  copy.append_prp_trailer(lan ? 4'hB : 4'hA, seq);
  return copy;
endfunction

// IPv4 packet from the model's frame builder, so that tshark finds what follows it
function automatic rsp_model_pkg::rsp_model_frame redbox_ipv4(bit [47:0] dst, bit [47:0] src,
                                                              int body);
  rsp_model_pkg::rsp_model_frame frame = new();
  frame.data = rsp_frame::build_ipv4(dst, src, body).data;
  return frame;
endfunction

// Sends the copy for LAN B `skew` ns after the one for LAN A (before it when negative).
task automatic redbox_two_lans(int node_a, int node_b, rsp_model_pkg::rsp_model_frame copy_a,
                               rsp_model_pkg::rsp_model_frame copy_b, int skew = 0);
  if (skew < 0) begin
    ring_phy_send(node_b, NUM_RING, copy_b);
    #((-skew) * 1ns);
    ring_phy_send(node_a, NUM_RING, copy_a);
  end else begin
    ring_phy_send(node_a, NUM_RING, copy_a);
    #(skew * 1ns);
    ring_phy_send(node_b, NUM_RING, copy_b);
  end
endtask

// PROXY REGISTERS

// Reads every entry and both counters of the proxy node table and hands them to the model, which
// compares them with its own table at this time.
task automatic redbox_read_proxy(int node, int first = 0, int count = rsp_model_pkg::PROXY_ENTRIES,
                                 int stride = 1);
  rsp_apb_master apb = rsp_tb_env::apb(node);
  bit [31:0] miss;
  bit [31:0] overflow;
  apb.read_ok(REG_PROXY_LEARN_MISS, miss);
  apb.read_ok(REG_PROXY_OVERFLOW, overflow);
  for (int i = 0; i < count; i++) begin
    rsp_model_pkg::rsp_model_proxy_read read = new();
    read.entry = first + i * stride;
    read.learn_miss = miss;
    read.overflow = overflow;
    redbox_proxy_index(node, read.entry);
    apb.read_ok(REG_PROXY_ENTRY_HI, read.entry_hi);
    apb.read_ok(REG_PROXY_ENTRY_LO, read.entry_lo);
    apb.read_ok(REG_PROXY_ENTRY_AGE, read.entry_age);
    model_board.nodes[node].note_proxy_read($realtime, read);
  end
endtask

// The entry registers sample PROXY_INDEX two cycles ahead of a read, so the write is given time.
task automatic redbox_proxy_index(int node, int entry);
  rsp_tb_env::apb(node).write_ok(REG_PROXY_INDEX, 32'(entry));
  rsp_tb_env::node(node).cycles(4);
endtask

// PROXY_CTRL written now, and the same removal in the model's replay
task automatic redbox_proxy_clear(int node, bit [3:0] clear, int entry = 0);
  rsp_model_pkg::rsp_model_proxy_read write = new();
  if (clear[3]) redbox_proxy_index(node, entry);
  rsp_tb_env::apb(node).write_ok(REG_PROXY_CTRL, 32'(clear));
  write.clear = clear;
  write.entry = entry;
  model_board.nodes[node].note_proxy_read($realtime, write);
  rsp_tb_env::node(node).cycles(4);
endtask

// Entry of the table that holds `addr` for `pair`, -1 when none, read through the registers
task automatic redbox_find_proxy(int node, int pair, bit [47:0] addr, output int found);
  rsp_apb_master apb = rsp_tb_env::apb(node);
  bit [4:0] set = rsp_model_pkg::rsp_model_node::proxy_set(addr);
  found = -1;
  for (int way = 0; way < rsp_model_pkg::PROXY_WAYS; way++) begin
    int e = way * rsp_model_pkg::PROXY_SETS + set;
    bit [31:0] hi;
    bit [31:0] lo;
    redbox_proxy_index(node, e);
    apb.read_ok(REG_PROXY_ENTRY_HI, hi);
    apb.read_ok(REG_PROXY_ENTRY_LO, lo);
    if (hi[PROXY_ENTRY_VALID] && hi[PROXY_ENTRY_PAIR] == pair[0] && {hi[15:0], lo} == addr)
      found = e;
  end
endtask

// Frames with this source and these bytes (tag or trailer aside) that left a port with a good FCS
function automatic int redbox_count(int node, int port, bit [47:0] src, bytes_t bytes);
  rsp_phy phy = rsp_tb_env::port(node, port);
  int count = 0;
  foreach (phy.received[i]) begin
    rsp_model_pkg::rsp_model_frame seen;
    if (!phy.received[i].fcs_ok || phy.received[i].src() != src) continue;
    seen = rsp_model_pkg::rsp_model_probe::from_tb(phy.received[i]);
    seen.strip_hsr_tag();
    seen.strip_prp_trailer();
    if (review_padded_copy(seen.data, bytes)) count++;
  end
  return count;
endfunction

// OWN of the ring ports of one node against the removals the model counted
task automatic redbox_check_own(int node);
  rsp_model_pkg::rsp_model_node model = model_board.nodes[node];
  for (int port = 0; port < NUM_RING; port++) begin
    longint own;
    ring_counter(node, port, CNT_OWN, own);
    rsp_tb_env::check(own == longint'(model.own_count[port]), $sformatf(
                      "n%0d port %0d: OWN counted %0d frames, the model removed %0d",
                      node,
                      port,
                      own,
                      model.own_count[port]
                      ));
  end
endtask

// UNIQUE and DUPLICATE of the given ports within the bounds the model leaves them
task automatic redbox_check_unique(int node, bit [NUM_PORTS-1:0] ports);
  rsp_model_pkg::rsp_model_node model = model_board.nodes[node];
  for (int port = 0; port < NUM_PORTS; port++) begin
    longint unique_count;
    longint duplicate_count;
    if (!ports[port]) continue;
    ring_counter(node, port, CNT_UNIQUE, unique_count);
    ring_counter(node, port, CNT_DUPLICATE, duplicate_count);
    rsp_tb_env::check(
        unique_count >= model.unique_min[port] && unique_count <= model.unique_max[port], $sformatf(
        "n%0d port %0d: UNIQUE counted %0d, the model allows %0d to %0d",
        node,
        port,
        unique_count,
        model.unique_min[port],
        model.unique_max[port]
        ));
    rsp_tb_env::check(
        duplicate_count >= model.duplicate_min[port] &&
                      duplicate_count <= model.duplicate_max[port],
        $sformatf(
        "n%0d port %0d: DUPLICATE counted %0d, the model allows %0d to %0d",
        node,
        port,
        duplicate_count,
        model.duplicate_min[port],
        model.duplicate_max[port]
        ));
  end
endtask

// REDBOX_SAN_RING
// Node 0 joins pair 0 of a ring of four to a SAN of six nodes, played by the PHY model on its
// interlink. The SAN nodes talk to the ring, then the ring hosts talk to them and to each other.
task automatic test_redbox_san_ring();
  localparam int SanNodes = 6;
  bytes_t to_san[$];
  bit [47:0] to_san_src[$];
  bit [47:0] san_dst[$];
  bit [47:0] addr0;
  int own_total;

  if (!ring_four_ready()) return;
  ring_cable(4);
  ring_start(4);
  redbox_set(0, 0, MODE_HSR_SAN);
  redbox_set(2, 1, MODE_HSR_SAN);
  addr0 = ring_node_addr(0);

  // Pair 1 of node 2 is a RedBox as well, for a SAN of its own on port 5
  for (int i = 0; i < 3; i++) begin
    bit [47:0] san = SAN_BASE + 48'h100 + 48'(i);
    ring_phy_send(2, NUM_RING + 1, ring_data_frame(
                  i == 1 ? ring_node_addr(3) : RING_GROUP, san, $urandom_range(300, 60)), 100);
  end
  #10us;
  for (int i = 0; i < 3; i++) begin
    model_probe.host_send(1, ring_data_frame(SAN_BASE + 48'h100 + 48'(i), ring_node_addr(1), 80),
                          1);
  end

  // SAN nodes introduce themselves with group frames, then unicasts to a ring node, the RedBox
  // itself and an address nobody owns. Short frames are among them.
  for (int i = 0; i < SanNodes; i++) begin
    bit [47:0] san = SAN_BASE + 48'(i);
    ring_phy_send(0, 4, ring_data_frame(
                  RING_GROUP, san, i == 2 ? 60 : $urandom_range(400, 64), i % 3 == 1),
                  $urandom_range(200, 12));
  end
  for (int i = 0; i < SanNodes; i++) begin
    bit [47:0] san = SAN_BASE + 48'(i);
    ring_phy_send(0, 4, ring_data_frame(ring_node_addr(1 + i % 3), san, $urandom_range(300, 60)),
                  40);
    ring_phy_send(0, 4, ring_data_frame(i % 2 ? addr0 : RING_NOBODY, san, $urandom_range(300, 60)),
                  40);
  end

  // A Sync never marks its arrival port, so both ring copies come back to the RedBox
  for (int i = 0; i < 2; i++) begin
    rsp_model_pkg::rsp_model_frame sync = rsp_model_pkg::model_make_sync(
        SAN_BASE + 48'(i), 16'(i), 64'd0
    );
    sync.pad();
    ring_phy_send(0, 4, sync, 200);
  end
  ring_drain(10us);
  redbox_read_proxy(0);

  // Ring hosts send to SAN nodes (sole destination at the RedBox), to the group and to each other
  for (int round = 0; round < 4; round++) begin
    for (int node = 1; node < 4; node++) begin
      bit [47:0] addr = ring_node_addr(node);
      bit [47:0] dst;
      int pick = $urandom_range(5);
      rsp_model_pkg::rsp_model_frame frame;
      int pair;
      if (pick < 3) dst = SAN_BASE + 48'($urandom_range(SanNodes - 1));
      else if (pick == 3) dst = RING_GROUP;
      else if (pick == 4) dst = ring_node_addr(1 + (node % 3));
      else dst = RING_NOBODY;
      pair = $urandom_range(3) == 0;
      frame = ring_data_frame(
          dst, addr, round == 1 ? $urandom_range(59, 30) : $urandom_range(500, 60), round == 2);
      model_probe.host_send(node, frame, pair);
      if (pair == 0 && dst != ring_node_addr(1 + (node % 3))) begin
        to_san.push_back(frame.data);
        to_san_src.push_back(addr);
        san_dst.push_back(dst);
      end
    end
    // The RedBox's own host sends on its pair, so the frame reaches the ring and the SAN
    model_probe.host_send(
        0, ring_data_frame(
        round % 2 ? RING_GROUP : SAN_BASE + 48'(round), addr0, round == 3 ? 40 : 120), 0);
    #($urandom_range(3000, 500) * 1ns);
  end
  ring_drain();
  ring_check();

  // Frames for the SAN left the interlink exactly once, and unicasts to proxy nodes stopped there
  foreach (to_san[i]) begin
    int count = redbox_count(0, 4, to_san_src[i], to_san[i]);
    rsp_tb_env::check(count == 1 || (to_san_src[i] == addr0), $sformatf(
                      "frame %0d from %012h to %012h left the interlink %0d times",
                      i,
                      to_san_src[i],
                      san_dst[i],
                      count
                      ));
    if (san_dst[i] >= SAN_BASE && san_dst[i] < SAN_BASE + SanNodes) begin
      for (int port = 0; port < 2; port++) begin
        rsp_tb_env::check(
            redbox_count(0, port, to_san_src[i], to_san[i]) == 0, $sformatf(
            "unicast %0d to proxy node %012h passed the RedBox on port %0d", i, san_dst[i], port));
      end
    end
  end

  // SAN frames came back round the ring and were removed as their proxy's
  redbox_check_own(0);
  redbox_check_unique(0, 7'h13);
  redbox_check_unique(2, 7'h2C);
  own_total = 0;
  for (int port = 0; port < 2; port++) own_total += model_board.nodes[0].own_count[port];
  rsp_tb_env::check(own_total >= 4, $sformatf(
                    "setup: only %0d ring frames came back to the RedBox", own_total));
  rsp_tb_env::check(
      model_board.nodes[0].proxy_learn_miss == SanNodes, $sformatf(
      "setup: the model learned %0d proxy nodes", model_board.nodes[0].proxy_learn_miss));
endtask

// REDBOX_PRP_PAIR
// Nodes 0 and 2 of a ring of four are HSR-PRP RedBoxes of one PRP network, node 0 on LAN A and
// node 2 on LAN B. The PHY models on their interlinks play the two LANs with their nodes.
task automatic redbox_prp_start(bit ptp_to_host = 1'b0);
  ring_cable(4);
  ring_start(4, 1'b1, ptp_to_host);
  redbox_set(0, 0, MODE_HSR_PRP, 1'b0);
  redbox_set(2, 0, MODE_HSR_PRP, 1'b1);
endtask

task automatic test_redbox_prp_pair();
  int frames = test_count("frames", 16);
  bytes_t to_lan[$];
  bit [47:0] to_lan_src[$];
  rsp_model_pkg::rsp_model_frame wrong;
  longint wrong_lan;

  if (!ring_four_ready()) return;
  redbox_prp_start();

  // DANPs send on both LANs with a drifting skew, some frames on one LAN alone, some short ones
  // padded before the trailer and some padded to 54 bytes as older senders do
  for (int i = 0; i < frames; i++) begin
    bit [47:0] danp = DANP_BASE + 48'(i % 4);
    bit [47:0] dst = i % 3 == 0 ? RING_GROUP : ring_node_addr(1 + 2 * (i % 2));
    rsp_model_pkg::rsp_model_frame frame = redbox_ipv4(
        dst, danp, i % 5 == 2 ? $urandom_range(20, 1) : $urandom_range(400, 40)
    );
    rsp_model_pkg::rsp_model_frame copy_a = danp_copy(frame, 1'b0, 16'h0400 + 16'(i));
    rsp_model_pkg::rsp_model_frame copy_b = danp_copy(frame, 1'b1, 16'h0400 + 16'(i));
    if (i == 7) begin
      copy_a.data = prp_short_sent(frame.data, 4'hA, 16'h0400 + 16'(i)).data;
      copy_b.data = prp_short_sent(frame.data, 4'hB, 16'h0400 + 16'(i)).data;
    end
    if (i % 6 == 4) ring_phy_send(0, NUM_RING, copy_a);
    else if (i % 6 == 5) ring_phy_send(2, NUM_RING, copy_b);
    else redbox_two_lans(0, 2, copy_a, copy_b, int'($urandom_range(4000)) - 2000);
    #($urandom_range(3000, 800) * 1ns);
  end

  // A node on LAN A alone sends without a trailer, and a LAN B trailer arrives on LAN A
  ring_phy_send(0, NUM_RING, redbox_ipv4(RING_GROUP, SAN_BASE, 100));
  ring_phy_send(0, NUM_RING, redbox_ipv4(ring_node_addr(3), SAN_BASE, 30));
  wrong = danp_copy(redbox_ipv4(RING_GROUP, DANP_BASE + 48'h10, 80), 1'b1, 16'h0500);
  ring_phy_send(0, NUM_RING, wrong);

  // A one-step Sync from a DANP on both LANs goes into the ring without a trailer
  wrong = rsp_model_pkg::model_make_sync(DANP_BASE + 48'h20, 16'd1, 64'd0);
  wrong.pad();
  redbox_two_lans(0, 2, wrong, wrong.copy(), 300);
  ring_drain(10us);

  // Ring hosts send to the PRP network: each LAN gets the frame once with its own trailer
  for (int i = 0; i < frames; i++) begin
    int node = i % 2 ? 1 : 3;
    bit [47:0] dst = i % 3 == 0 ? RING_GROUP : DANP_BASE + 48'(i % 4);
    rsp_model_pkg::rsp_model_frame frame = redbox_ipv4(
        dst, ring_node_addr(node), i % 4 == 1 ? $urandom_range(20, 4) : $urandom_range(600, 40)
    );
    model_probe.host_send(node, frame, 0);
    to_lan.push_back(frame.data);
    to_lan_src.push_back(ring_node_addr(node));
    #($urandom_range(2000, 300) * 1ns);
  end
  model_probe.host_send(1, rsp_model_pkg::model_make_sync(ring_node_addr(1), 16'd7, 64'd0), 0);
  model_probe.host_send(0, redbox_ipv4(RING_GROUP, ring_node_addr(0), 50), 0);
  model_probe.host_send(2, redbox_ipv4(DANP_BASE, ring_node_addr(2), 200), 0);
  ring_drain();
  ring_check();

  foreach (to_lan[i]) begin
    for (int lan = 0; lan < 2; lan++) begin
      int count = redbox_count(2 * lan, NUM_RING, to_lan_src[i], to_lan[i]);
      rsp_tb_env::check(count == 1, $sformatf(
                        "ring frame %0d left LAN %s %0d times", i, lan ? "B" : "A", count));
    end
  end

  // Frames from the PRP network never went back into it
  for (int lan = 0; lan < 2; lan++) begin
    rsp_phy phy = rsp_tb_env::port(2 * lan, NUM_RING);
    foreach (phy.received[i]) begin
      bit [47:0] src = phy.received[i].src();
      rsp_tb_env::check(src < DANP_BASE || src >= DANP_BASE + 48'h100, $sformatf(
                        "LAN %s got back a frame of PRP node %012h", lan ? "B" : "A", src));
      rsp_tb_env::check(src != SAN_BASE, "a frame of the LAN A node came back to a LAN");
    end
  end

  ring_counter(0, NUM_RING, CNT_WRONG_LAN, wrong_lan);
  rsp_tb_env::check(
      wrong_lan == longint'(model_board.nodes[0].wrong_lan_count[NUM_RING]) && wrong_lan == 1,
      $sformatf("n0 interlink WRONG_LAN %0d, expected 1", wrong_lan));
  for (int node = 0; node < 4; node += 2) begin
    redbox_check_own(node);
    redbox_check_unique(node, 7'h13);
  end
endtask

// REDBOX_R2_SV
// A PRP grandmaster sends one-step Syncs without a trailer and sampled values with one through
// both RedBoxes. Each RedBox gives Sync k the sequence number k, and the sampled value k carries
// k in its trailer, so a Sync and a sampled value share source and sequence number.
task automatic test_redbox_r2_sv();
  localparam bit [47:0] Master = DANP_BASE + 48'h40;
  int rounds = test_count("rounds", 12);
  bytes_t sampled[];

  if (!ring_four_ready()) return;
  sampled = new[rounds];
  redbox_prp_start(1'b1);

  for (int k = 0; k < rounds; k++) begin
    rsp_model_pkg::rsp_model_frame sync = rsp_model_pkg::model_make_sync(Master, 16'(k), 64'd0);
    rsp_model_pkg::rsp_model_frame value = rsp_model_pkg::model_make_frame(
        SV_GROUP, Master, k % 3 == 0 ? 50 : $urandom_range(200, 80), 1'b0, 16'h0, ETH_SV, $urandom
    );
    sync.pad();
    redbox_two_lans(0, 2, sync, sync.copy(), int'($urandom_range(600)) - 300);
    #($urandom_range(2500, 1500) * 1ns);

    // The first copy of the sampled value is the one that must get through
    redbox_two_lans(0, 2, danp_copy(value, 1'b0, 16'(k)), danp_copy(value, 1'b1, 16'(k)),
                    k % 2 ? int'($urandom_range(3000, 1000)) : -int'($urandom_range(3000, 1000)));
    sampled[k] = value.data;
    #($urandom_range(6000, 4000) * 1ns);
  end
  ring_drain();
  ring_check();

  // The test means something only when the numbers met
  for (int k = 0; k < rounds; k++) begin
    for (int node = 0; node < 4; node += 2) begin
      rsp_phy phy = rsp_tb_env::port(node, 0);
      int syncs = 0;
      foreach (phy.received[i]) begin
        rsp_model_pkg::rsp_model_frame seen = rsp_model_pkg::rsp_model_probe::from_tb(
            phy.received[i]
        );
        if (seen.src() != Master || !seen.is_ptp() || seen.ptp_seq_id() != 16'(k)) continue;
        syncs++;
        rsp_tb_env::check(
            seen.hsr_seq() == 16'(k), $sformatf(
            "setup: Sync %0d left n%0d with sequence number %0d", k, node, seen.hsr_seq()));
      end
      rsp_tb_env::check(syncs == 1, $sformatf("Sync %0d left n%0d port 0 %0d times", k, node, syncs
                        ));
    end
    for (int node = 0; node < 4; node++) begin
      int count = review_count_host(node, sampled[k]);
      rsp_tb_env::check(count == 1, $sformatf(
                        "sampled value %0d reached the host of n%0d %0d times", k, node, count));
    end
  end
  for (int node = 0; node < 4; node += 2) redbox_check_unique(node, 7'h13);
endtask

// REDBOX_HOST_INTERLINK
// Review case R5: pair 0 is an HSR-SAN RedBox and pair 1 an HSR-PRP RedBox on LAN B. Host frames
// to either pair leave both ring ports tagged and the interlink untagged or with a trailer that
// carries the ring copies' sequence number.
task automatic test_redbox_host_interlink();
  localparam int Frames = 20;
  rsp_model_pkg::rsp_model_frame sent[$];
  int dest[$];

  ring_start(1);
  redbox_set(0, 0, MODE_HSR_SAN);
  redbox_set(0, 1, MODE_HSR_PRP, 1'b1);
  for (int i = 0; i < Frames; i++) begin
    int pair = i % 2;
    rsp_model_pkg::rsp_model_frame frame;
    if (i % 5 == 4) frame = rsp_model_pkg::model_make_sync(ring_node_addr(0), 16'(i), 64'd0);
    else if (i % 3 == 0)
      frame = rsp_model_pkg::model_make_frame(
          RING_GROUP, ring_node_addr(0), i % 2 ? 40 : 300, 1'b0, 16'h0, ETH_GOOSE, $urandom
      );
    else
      frame = redbox_ipv4(
          RING_GROUP,
          ring_node_addr(
              0
          ),
          i % 4 == 1 ? $urandom_range(
              20, 2
          ) : $urandom_range(
              500, 30)
      );
    model_probe.host_send(0, frame, pair);
    sent.push_back(frame);
    dest.push_back(pair);
  end
  ring_drain(10us);
  ring_check();

  // Interlink copies carry the numbers of their ring copies
  foreach (sent[i]) begin
    int interlink = NUM_RING + dest[i];
    rsp_gmii_phy ring_phy = rsp_tb_env::phy(0, 2 * dest[i]);
    rsp_phy link_phy = rsp_tb_env::port(0, interlink);
    int ring_seq = -1;
    int found = 0;
    foreach (ring_phy.received[j]) begin
      rsp_model_pkg::rsp_model_frame seen = rsp_model_pkg::rsp_model_probe::from_tb(
          ring_phy.received[j]
      );
      int seq = seen.hsr_seq();
      seen.strip_hsr_tag();
      if (review_padded_copy(seen.data, sent[i].data)) ring_seq = seq;
    end
    foreach (link_phy.received[j]) begin
      rsp_model_pkg::rsp_model_frame seen = rsp_model_pkg::rsp_model_probe::from_tb(
          link_phy.received[j]
      );
      bit has_trailer = seen.has_prp();
      int seq = seen.prp_seq();
      seen.strip_prp_trailer();
      if (!review_padded_copy(seen.data, sent[i].data)) continue;
      found++;
      rsp_tb_env::check(seen.data.size() >= MIN_FRAME_BYTES, $sformatf(
                        "frame %0d left interlink %0d with %0d bytes before its trailer",
                        i,
                        interlink,
                        seen.data.size()
                        ));
      if (dest[i] == 1 && !sent[i].is_ptp())
        rsp_tb_env::check(has_trailer && seq == ring_seq, $sformatf(
                          "frame %0d left the PRP interlink with trailer %0d sequence number %0d, ring copies %0d",
                          i,
                          has_trailer,
                          seq,
                          ring_seq
                          ));
      else
        rsp_tb_env::check(!has_trailer, $sformatf(
                          "frame %0d left interlink %0d with a trailer", i, interlink));
    end
    rsp_tb_env::check(
        found == 1 && ring_seq >= 0, $sformatf(
        "frame %0d: %0d interlink copies, ring sequence number %0d", i, found, ring_seq));
  end
endtask

// REDBOX_DR4
// Review case DR4: a RedBox learns a SAN node, is then committed to HSR node mode, and the SAN
// node turns up on the ring. Its frames must be forwarded and delivered, not removed as own.
task automatic test_redbox_dr4();
  localparam bit [47:0] Moved = SAN_BASE + 48'h33;
  int found;
  longint own_before;
  longint own_after;
  bit [47:0] addr0;

  ring_start(1);
  addr0 = ring_node_addr(0);
  redbox_set(0, 0, MODE_HSR_SAN);
  ring_phy_send(0, NUM_RING, ring_data_frame(RING_GROUP, Moved, 100));
  ring_phy_send(0, NUM_RING, ring_data_frame(RING_GROUP, SAN_BASE + 48'h34, 100));
  ring_drain(5us);
  redbox_find_proxy(0, 0, Moved, found);
  rsp_tb_env::check(found >= 0, "setup: the SAN node was not learned");
  redbox_read_proxy(0);

  // While it is a RedBox, the ring frames of the proxy node are removed
  ring_phy_send(0, 0, ring_tagged_frame(RING_GROUP, Moved, 16'h0010, 120));
  ring_phy_send(0, 1, ring_tagged_frame(Moved, RING_FOREIGN_BASE, 16'h0011, 120));
  ring_drain(5us);
  ring_counter_sum(0, 7'h0F, CNT_OWN, own_before);

  // Pair 0 becomes an HSR node, which must clear its proxy entries
  redbox_set(0, 0, MODE_HSR);
  redbox_read_proxy(0);
  redbox_find_proxy(0, 0, Moved, found);
  rsp_tb_env::check(found < 0, $sformatf(
                    "proxy entry %0d still holds the SAN node after the commit", found));

  // The node now sits on the ring and talks through node 0
  for (int i = 0; i < 6; i++) begin
    bit [47:0] dst = i % 3 == 0 ? RING_GROUP : i % 3 == 1 ? addr0 : RING_FOREIGN_BASE;
    ring_phy_send(0, i % 2, ring_tagged_frame(
                  dst, Moved, 16'h0100 + 16'(i), $urandom_range(300, 66), 1'b0, i % 2), 80);
    ring_phy_send(0, 1 - i % 2, ring_tagged_frame(
                  Moved,
                  RING_FOREIGN_BASE + 48'h1,
                  16'h0200 + 16'(i),
                  $urandom_range(
                      300, 66
                  ),
                  1'b0,
                  1 - i % 2
                  ), 80);
  end
  model_probe.host_send(0, ring_data_frame(Moved, addr0, 90), 0);
  ring_drain(10us);
  ring_counter_sum(0, 7'h0F, CNT_OWN, own_after);
  rsp_tb_env::check(own_after == own_before, $sformatf(
                    "%0d frames of the former proxy node were removed as own after the commit",
                    own_after - own_before
                    ));
  ring_check();
  redbox_check_own(0);
  redbox_check_unique(0, 7'h13);
endtask

// REDBOX_PROXY_TABLE
// Learning into the four ways of one set, overflow, removal of one entry and of a pair, and
// ageing with PROXY_FORGET = 2, each seen in the registers and in what the ring ports do.
task automatic test_redbox_proxy_table();
  bit [47:0] same_set[$];
  bit [47:0] other;
  bit [4:0] set;
  rsp_model_pkg::rsp_model_node model;
  rsp_apb_master apb;
  rsp_node sw;
  int found;

  ring_start(1);
  model = model_board.nodes[0];
  apb = rsp_tb_env::apb(0);
  sw = rsp_tb_env::node(0);
  redbox_set(0, 0, MODE_HSR_SAN);
  redbox_set(0, 1, MODE_HSR_SAN);

  // Five addresses of one set: the fifth finds every way taken
  set = rsp_model_pkg::rsp_model_node::proxy_set(SAN_BASE);
  for (bit [47:0] addr = SAN_BASE; same_set.size() < 5; addr++) begin
    if (rsp_model_pkg::rsp_model_node::proxy_set(addr) == set) same_set.push_back(addr);
  end
  foreach (same_set[i])
    ring_phy_send(0, NUM_RING, ring_data_frame(RING_GROUP, same_set[i], 80), 40);
  ring_phy_send(0, NUM_RING, ring_data_frame(RING_GROUP, same_set[0], 80), 40);
  other = SAN_BASE + 48'h1000;
  ring_phy_send(0, NUM_RING + 1, ring_data_frame(RING_GROUP, other, 80), 40);
  ring_drain(5us);
  redbox_read_proxy(0);

  // The overflowed address is no proxy node: its ring frames pass, the others' are removed
  ring_phy_send(0, 0, ring_tagged_frame(RING_GROUP, same_set[4], 16'h0001, 100));
  ring_phy_send(0, 0, ring_tagged_frame(RING_GROUP, same_set[1], 16'h0002, 100));
  ring_phy_send(0, 1, ring_tagged_frame(same_set[2], RING_FOREIGN_BASE, 16'h0003, 100, 1'b0, 1'b1));
  ring_drain(5us);

  // One entry removed by index, then pair 1's entries; a new learn takes the freed way
  redbox_proxy_clear(0, 4'(PROXY_CLEAR_ENTRY), rsp_model_pkg::PROXY_SETS + int'(set));
  redbox_proxy_clear(0, 4'(PROXY_CLEAR_PAIR1));
  redbox_find_proxy(0, 0, same_set[1], found);
  rsp_tb_env::check(found < 0, "CLEAR_ENTRY left the entry in the table");
  redbox_find_proxy(0, 1, other, found);
  rsp_tb_env::check(found < 0, "CLEAR_PAIR1 left the entry of pair 1 in the table");
  ring_phy_send(0, NUM_RING, ring_data_frame(RING_GROUP, same_set[4], 70), 40);
  ring_drain(5us);
  redbox_find_proxy(0, 0, same_set[4], found);
  rsp_tb_env::check(found == rsp_model_pkg::PROXY_SETS + int'(set), $sformatf(
                    "a new address took entry %0d, not the freed way", found));
  redbox_read_proxy(0);

  // Ageing: the entries are kept for one tick and gone after two
  apb.write_ok(REG_PROXY_FORGET, 32'd2);
  model.proxy_forget = 2;
  ring_phy_send(0, NUM_RING, ring_data_frame(RING_GROUP, same_set[0], 70), 40);
  ring_drain(5us);
  sw.cycles(1 << 19);
  redbox_read_proxy(0, int'(set), rsp_model_pkg::PROXY_WAYS, rsp_model_pkg::PROXY_SETS);
  ring_phy_send(0, 0, ring_tagged_frame(RING_GROUP, same_set[0], 16'h0010, 100));
  ring_drain(5us);
  sw.cycles(3 << 19);
  redbox_read_proxy(0, int'(set), rsp_model_pkg::PROXY_WAYS, rsp_model_pkg::PROXY_SETS);
  ring_phy_send(0, 0, ring_tagged_frame(RING_GROUP, same_set[0], 16'h0011, 100));
  ring_phy_send(0, 1, ring_tagged_frame(same_set[4], RING_FOREIGN_BASE, 16'h0012, 100, 1'b0, 1'b1));
  ring_drain(5us);
  apb.write_ok(REG_PROXY_FORGET, PROXY_FORGET_RESET);
  ring_check();
  redbox_check_own(0);
  redbox_check_unique(0, 7'h3F);
endtask

// REDBOX_LINK_PROXY
// Two proxy nodes of pair 0 send each other a unicast on the interlink, which stays off the ring.
// A unicast from one of them to a node outside, and the same unicast on the interlink of pair 1,
// whose table never learned the destination, go into the ring, and so does the first unicast once
// pair 0's entries are removed.
task automatic test_redbox_link_proxy();
  bit [47:0] node_a = SAN_BASE + 48'h21;
  bit [47:0] node_b = SAN_BASE + 48'h22;
  bit [47:0] outside = RING_FOREIGN_BASE + 48'h7;
  rsp_model_pkg::rsp_model_frame to_peer;
  rsp_model_pkg::rsp_model_frame to_outside;
  rsp_model_pkg::rsp_model_frame to_peer_pair1;
  rsp_model_pkg::rsp_model_frame after_clear;
  int found;

  ring_start(1);
  redbox_set(0, 0, MODE_HSR_SAN);
  redbox_set(0, 1, MODE_HSR_SAN);

  // Both nodes learned from their group frames
  ring_phy_send(0, NUM_RING, ring_data_frame(RING_GROUP, node_a, 80), 40);
  ring_phy_send(0, NUM_RING, ring_data_frame(RING_GROUP, node_b, 80), 40);
  ring_drain(5us);
  redbox_find_proxy(0, 0, node_b, found);
  rsp_tb_env::check(found >= 0, "the second proxy node was not learned");

  // Node to node on the interlink, and node to outside
  to_peer = ring_data_frame(node_b, node_a, 90);
  to_outside = ring_data_frame(outside, node_a, 91);
  ring_phy_send(0, NUM_RING, to_peer, 40);
  ring_phy_send(0, NUM_RING, to_outside, 40);
  to_peer_pair1 = ring_data_frame(node_b, node_a, 92);
  ring_phy_send(0, NUM_RING + 1, to_peer_pair1, 40);
  ring_drain(5us);
  for (int port = 0; port < NUM_RING; port++) begin
    int in_pair0 = port < 2;
    rsp_tb_env::check(redbox_count(0, port, node_a, to_peer.data) == 0, $sformatf(
                      "port %0d sent a unicast between two proxy nodes of pair 0", port));
    rsp_tb_env::check(redbox_count(0, port, node_a, to_outside.data) == in_pair0, $sformatf(
                      "port %0d sent the unicast to an outside node %0d times, expected %0d",
                      port, redbox_count(0, port, node_a, to_outside.data), in_pair0));
    rsp_tb_env::check(redbox_count(0, port, node_a, to_peer_pair1.data) == !in_pair0, $sformatf(
                      "port %0d sent pair 1's unicast %0d times, expected %0d", port,
                      redbox_count(0, port, node_a, to_peer_pair1.data), !in_pair0));
  end

  // Without the entries of pair 0 the same unicast enters the ring
  redbox_proxy_clear(0, 4'(PROXY_CLEAR_PAIR0));
  after_clear = ring_data_frame(node_b, node_a, 93);
  ring_phy_send(0, NUM_RING, after_clear, 40);
  ring_drain(5us);
  for (int port = 0; port < 2; port++) begin
    rsp_tb_env::check(redbox_count(0, port, node_a, after_clear.data) == 1, $sformatf(
                      "port %0d did not send the unicast once after CLEAR_PAIR0", port));
  end

  ring_check();
  redbox_read_proxy(0);
  redbox_check_own(0);
  redbox_check_unique(0, 7'h3F);
endtask
