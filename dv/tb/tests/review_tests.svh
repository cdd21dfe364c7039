// LINKS THROUGH THE TESTBENCH

localparam int REVIEW_LINKS = 64;  // node x NUM_GMII + port of the receiving side
localparam int REVIEW_HIT_NONE = 0;
localparam int REVIEW_HIT_SEQ = 1;  // tag sequence number raised by one
localparam int REVIEW_HIT_PAYLOAD = 2;  // one payload byte flipped

int        review_hit_kind   [REVIEW_LINKS] = '{default: REVIEW_HIT_NONE};
bit [47:0] review_hit_source [REVIEW_LINKS] = '{default: '0};
int        review_hit_count  [REVIEW_LINKS] = '{default: 0};
bit [47:0] review_drop_source[REVIEW_LINKS] = '{default: '0};  // frames of this source end at the bridge
bit        review_drop_armed [REVIEW_LINKS] = '{default: 1'b0};

function automatic int review_link(int node, int port);
  return node * NUM_GMII + port;
endfunction

// A bit error on the wire: the bytes change and the FCS no longer matches them.
function automatic void review_corrupt(int link, rsp_frame frame);
  int at;
  if (review_hit_kind[link] == REVIEW_HIT_NONE) return;
  if (frame.src() != review_hit_source[link] || frame.get16(frame.type_offset()) != ETH_HSR) return;
  at = frame.type_offset();
  if (review_hit_kind[link] == REVIEW_HIT_SEQ) frame.put16(at + 4, frame.get16(at + 4) + 16'd1);
  else begin
    int hit = frame.data.size() - 8;
    frame.data[hit] = frame.data[hit] ^ 8'h81;
  end
  frame.fcs_bad = 1'b1;
  review_hit_kind[link] = REVIEW_HIT_NONE;
  review_hit_count[link]++;
endfunction

// Each frame that a bridged port sends is put on the receive lines of its peer once it has
// ended, with its bytes and its FCS verdict. The link is store-and-forward, so a test can corrupt
// or remove a frame on the way. One process serves every bridge, because in Verilator only the
// last of several bridge processes forked from a loop carried frames.
int review_bridge_from[$];
int review_bridge_to[$];
int review_bridge_count[REVIEW_LINKS] = '{default: 0};  // frames put on the receiving side
bit review_bridges_running = 1'b0;

task automatic review_run_bridges();
  int done[$];
  forever begin
    #4ns;
    while (done.size() < review_bridge_from.size()) done.push_back(0);
    foreach (review_bridge_from[i]) begin
      rsp_gmii_phy sender = rsp_tb_env::phy(review_bridge_from[i] / NUM_GMII, review_bridge_from[i] % NUM_GMII);
      rsp_gmii_phy receiver = rsp_tb_env::phy(review_bridge_to[i] / NUM_GMII, review_bridge_to[i] % NUM_GMII);
      int          link = review_bridge_to[i];
      while (sender.received.size() > done[i]) begin
        rsp_frame frame = sender.received[done[i]].copy();
        done[i]++;
        if (frame.data.size() < rsp_model_pkg::ETH_HDR_BYTES) continue;
        if (review_drop_armed[link] && frame.src() == review_drop_source[link]) continue;
        frame.fcs_bad = !frame.fcs_ok;
        frame.er_at = -1;
        frame.preamble = 7;
        frame.gap = 12;
        review_corrupt(link, frame);
        receiver.send(frame);
        review_bridge_count[link]++;
      end
    end
  end
endtask

task automatic review_bridge_pair(int node_a, int port_a, int node_b, int port_b);
  review_bridge_from.push_back(review_link(node_a, port_a));
  review_bridge_to.push_back(review_link(node_b, port_b));
  review_bridge_from.push_back(review_link(node_b, port_b));
  review_bridge_to.push_back(review_link(node_a, port_a));
  if (!review_bridges_running) begin
    review_bridges_running = 1'b1;
    fork
      review_run_bridges();
    join_none
  end
endtask

// Every bridge must have carried traffic, or the test proved nothing about its link. With
// `into_b` clear, bridges into port 1 (the ring's other direction) are left out.
function automatic void review_check_bridges(bit into_b = 1'b1);
  foreach (review_bridge_to[i]) begin
    int link = review_bridge_to[i];
    if (!into_b && link % NUM_GMII == 1) continue;
    rsp_tb_env::check(review_bridge_count[link] > 0, $sformatf(
                      "setup: the bridge into n%0d port %0d carried no frame", link / NUM_GMII,
                      link % NUM_GMII));
  end
endfunction

// Pair 1 is cabled straight. Pair 0 of node k reaches node k + 1 through testbench bridges,
// except where `cabled` has bit k set.
task automatic review_ring_bridged(int nodes, bit [7:0] cabled = '0);
  ring_cable(nodes, 6'b00_1100);
  for (int node = 0; node < nodes; node++) begin
    int next = (node + 1) % nodes;
    if (cabled[node]) begin
      rsp_tb_env::phy(next, 0).set_link(1'b1, node, 1);
      rsp_tb_env::phy(node, 1).set_link(1'b1, next, 0);
    end else begin
      review_bridge_pair(node, 1, next, 0);
    end
  end
endtask

// Returns once (node, port) is `bytes` into receiving a frame. The caller must wait for a core
// clock edge before an APB access, because an access started in the time step of an edge can
// lose its setup phase.
task automatic review_wait_receiving(int node, int port, int bytes);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
  forever begin
    @(posedge phy.vif.line_clk);
    if (phy.vif.line_dv !== 1'b1) continue;
    repeat (bytes) @(posedge phy.vif.line_clk);
    if (phy.vif.line_dv === 1'b1) return;
  end
endtask

// MODEL AND CONTENT CHECKS

task automatic review_model_check();
  model_probe.collect();
  model_board.check();
  rsp_tb_env::note($sformatf("model: %0d frames matched, %0d errors", model_board.matched_frames,
                             model_board.errors));
endtask

// Copies of one frame that left a port with a good FCS, matched by source and sequence number
function automatic int review_count_tx(int node, int port, bit [47:0] src, bit [15:0] seq,
                                       bit good_only = 1'b1);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
  int          count = 0;
  foreach (phy.received[i]) begin
    rsp_frame frame = phy.received[i];
    if (frame.data.size() < 18 || frame.src() != src) continue;
    if (frame.get16(frame.type_offset()) != ETH_HSR || frame.get16(frame.type_offset() + 4) != seq)
      continue;
    if (good_only && !frame.fcs_ok) continue;
    count++;
  end
  return count;
endfunction

// No tagged frame leaves a ring port twice with a good FCS, nor twice with a bad one
function automatic void review_check_once(int nodes);
  for (int node = 0; node < nodes; node++) begin
    for (int port = 0; port < NUM_RING; port++) begin
      rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
      int          count[string];
      foreach (phy.received[i]) begin
        rsp_frame frame = phy.received[i];
        int       at;
        string    key;
        if (frame.data.size() < 20) continue;
        at = frame.type_offset();
        if (frame.get16(at) != ETH_HSR) continue;
        key = $sformatf("%012h/%04h/%0d", frame.src(), frame.get16(at + 4), frame.fcs_ok);
        count[key] = count.exists(key) ? count[key] + 1 : 1;
        rsp_tb_env::check(count[key] == 1, $sformatf(
                          "n%0d port %0d sent source %012h sequence number 0x%04x %s %0d times", node, port,
                          frame.src(), frame.get16(at + 4), frame.fcs_ok ? "good" : "errored", count[key]));
      end
    end
  end
endfunction

// Times the host of `node` got `bytes`. Zero padding up to the minimum frame is accepted, since
// the specification leaves open whether m_axis frames are padded.
function automatic int review_count_host(int node, bytes_t bytes);
  rsp_axis_sink sink = rsp_tb_env::host_rx(node);
  int           count = 0;
  foreach (sink.packets[i]) count += review_padded_copy(sink.packets[i].data, bytes);
  return count;
endfunction

// A frame on the wire is the original with zero bytes padded at its end, if any
function automatic bit review_padded_copy(bytes_t seen, bytes_t original);
  if (seen.size() < original.size() || seen.size() > MIN_FRAME_BYTES && seen.size() != original.size())
    return 1'b0;
  foreach (seen[i]) begin
    if (i < original.size() && seen[i] != original[i]) return 1'b0;
    if (i >= original.size() && seen[i] != 8'h00) return 1'b0;
  end
  return 1'b1;
endfunction

// Every good frame on a GMII port, with its tag removed and padding ignored, must be one that
// entered the switch. `sources` holds those frames as they entered, untagged.
function automatic void review_known_content(string label, int node, bytes_t sources[$]);
  rsp_axis_sink sink = rsp_tb_env::host_rx(node);
  for (int port = 0; port < NUM_GMII; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
    foreach (phy.received[i]) begin
      bytes_t seen;
      bit     known = 1'b0;
      if (!phy.received[i].fcs_ok) continue;
      seen = untagged(phy.received[i]);
      foreach (sources[j]) known |= review_padded_copy(seen, sources[j]);
      rsp_tb_env::check(known, $sformatf("%s: port %0d sent a good frame that never entered: %s",
                                         label, port, phy.received[i].sprint()));
    end
  end
  foreach (sink.packets[i]) begin
    bytes_t seen = sink.packets[i].data;
    bit     known = 1'b0;
    foreach (sources[j]) known |= review_padded_copy(seen, sources[j]);
    rsp_tb_env::check(known, $sformatf("%s: the host got a frame that never entered: %s", label,
                                       bytes_text(seen)));
  end
endfunction

// REVIEW_RESET_CORE
// The buffer and queues are full of frames for a stalled host when the core reset comes. A host
// frame waits for the first cycle after the init phase, and then every port carries traffic.
// Stale links would show as a frame sent twice or a good FCS over wrong bytes.
task automatic test_review_reset_core();
  rsp_node        sw = rsp_tb_env::node(0);
  rsp_apb_master  apb = rsp_tb_env::apb(0);
  rsp_axis_source source = rsp_tb_env::host_tx(0);
  rsp_axis_sink   sink = rsp_tb_env::host_rx(0);
  bytes_t         entered[$];
  longint         last_busy;
  longint         first_done;
  longint         accepted_at;
  int             waiting;
  bit      [31:0] status;

  ring_start(1);

  // Fill the buffer
  sink.ready_pct = 0;
  for (int i = 0; i < 8; i++) begin
    for (int port = 0; port < NUM_GMII; port++) begin
      int length = (i < 6) ? $urandom_range(1400, 600) : $urandom_range(300, 80);
      rsp_frame frame;
      if (port < NUM_RING)
        frame = tagged_frame(GROUP_ADDR, RING_FOREIGN_BASE + 48'(port), length, 16'h0400 + 16'(i));
      else frame = data_frame(GROUP_ADDR, RING_FOREIGN_BASE + 48'(port), length);
      frame.gap = 12;
      rsp_tb_env::phy(0, port).send(frame);
      entered.push_back(untagged(frame));
    end
  end
  for (int i = 0; i < 6; i++) begin
    bytes_t bytes = data_frame(GROUP_ADDR, ring_node_addr(0), $urandom_range(900, 100)).data;
    source.send(bytes, 4'(i % 2));
    entered.push_back(bytes);
  end
  source.wait_idle(200_000);

  // Core reset while the last, short frames come in
  for (int port = 0; port < NUM_GMII; port++) begin
    while (rsp_tb_env::phy(0, port).settled_queued() > 1) #100ns;
  end
  begin
    bit receiving = 1'b0;
    for (int port = 0; port < NUM_GMII; port++) receiving |= rsp_tb_env::phy(0, port).settled_sending();
    rsp_tb_env::check(receiving, "setup: no port was receiving when the core reset came");
  end
  sw.reset_core(8);

  // A fresh model from the end of the reset, the host frame already waiting for tready
  model_board = new();
  model_probe = new(model_board);
  void'(model_board.add_node(ring_node_addr(0)));
  waiting = source.accept_times.size();
  model_probe.host_count[0] = waiting;
  begin
    rsp_model_pkg::rsp_model_frame first = ring_data_frame(GROUP_ADDR, ring_node_addr(0), 200);
    model_probe.host_send(0, first, 0);
    entered.push_back(first.data);
  end
  ring_configure(0);
  apb.read_ok(REG_STATUS, status);
  rsp_tb_env::check(!status[STATUS_INIT_DONE],
                    "setup: configuration was not done inside the init phase");

  // Old frames are gone from the lines before the init phase ends
  for (int port = 0; port < NUM_GMII; port++) rsp_tb_env::phy(0, port).wait_idle(20_000);
  sw.cycles(1);
  apb.read_ok(REG_STATUS, status);
  rsp_tb_env::check(!status[STATUS_INIT_DONE],
                    "setup: GMII traffic from before the reset outlasted the init phase");
  review_known_content("before and at the core reset", 0, entered);
  for (int port = 0; port < NUM_GMII; port++) rsp_tb_env::phy(0, port).clear();
  sink.clear();
  sink.ready_pct = 100;

  wait_init_done(0, last_busy, first_done);
  source.wait_idle(20_000);

  // The waiting frame has 25 beats, and its first must be taken once the init phase is over.
  if (source.accept_times.size() > waiting) begin
    accepted_at = longint'((source.accept_times[waiting] - sw.released_at) / 2.5);
    rsp_tb_env::note($sformatf("host frame waiting from the reset taken whole %0d cycles after it", accepted_at));
    rsp_tb_env::check(accepted_at <= longint'(INIT_CYCLES + 25 + 16), $sformatf(
                      "host frame waiting from the reset taken whole only %0d cycles after it", accepted_at));
  end else begin
    rsp_tb_log::error("host frame waiting from the reset was never taken");
  end

  // Traffic on every port
  for (int i = 0; i < 10; i++) begin
    for (int port = 0; port < NUM_GMII; port++) begin
      int length = $urandom_range(500, 66);
      rsp_model_pkg::rsp_model_frame frame;
      if (port < NUM_RING)
        frame = ring_tagged_frame(i % 3 == 0 ? ring_node_addr(0) : GROUP_ADDR, RING_FOREIGN_BASE + 48'(port),
                                  16'h0800 + 16'(i), length, i % 4 == 1);
      else frame = ring_data_frame(GROUP_ADDR, RING_FOREIGN_BASE + 48'(port), length);
      ring_phy_send(0, port, frame, 12);
      entered.push_back(frame.data);
    end
    begin
      rsp_model_pkg::rsp_model_frame frame = ring_data_frame(GROUP_ADDR, ring_node_addr(0),
                                                             $urandom_range(400, 60));
      model_probe.host_send(0, frame, i % 2);
      entered.push_back(frame.data);
    end
  end
  ring_drain(30us);
  review_model_check();
  for (int i = 0; i < entered.size(); i++) entered[i] = untagged_bytes(entered[i]);
  review_known_content("after the init phase", 0, entered);
endtask

function automatic bytes_t untagged_bytes(bytes_t bytes);
  rsp_frame frame = new();
  frame.data = bytes;
  return untagged(frame);
endfunction

// REVIEW_CORRUPT_COPY
// Ring of four on pair 0 through bridges. Node s sends a frame, and its copy into node s + 1 is
// hit by a bit error: first in the sequence number, which then equals the next frame of s, then
// in the payload. Every other node must deliver every frame once.
task automatic test_review_corrupt_copy();
  bytes_t sent[4][$];

  if (!ring_four_ready()) return;
  review_ring_bridged(4);
  ring_start(4);

  for (int kind = REVIEW_HIT_SEQ; kind <= REVIEW_HIT_PAYLOAD; kind++) begin
    for (int node = 0; node < 4; node++) begin
      int link = review_link((node + 1) % 4, 0);
      review_hit_kind[link] = kind;
      review_hit_source[link] = ring_node_addr(node);
    end

    // The hit frame, then the frame whose number the hit may have copied
    for (int round = 0; round < 2; round++) begin
      for (int node = 0; node < 4; node++) begin
        rsp_model_pkg::rsp_model_frame frame = ring_data_frame(RING_GROUP, ring_node_addr(node),
                                                               $urandom_range(320, 240));
        model_probe.host_send(node, frame, 0);
        sent[node].push_back(frame.data);
      end
      #15us;
    end
  end
  ring_drain(20us);

  for (int node = 0; node < 4; node++) begin
    int link = review_link((node + 1) % 4, 0);
    rsp_tb_env::check(review_hit_count[link] == 2, $sformatf(
                      "setup: %0d of 2 frames of n%0d were hit on the way into n%0d",
                      review_hit_count[link], node, (node + 1) % 4));
  end
  for (int node = 0; node < 4; node++) begin
    foreach (sent[node][i]) begin
      for (int host = 0; host < 4; host++) begin
        int count;
        if (host == node) continue;
        count = review_count_host(host, sent[node][i]);
        rsp_tb_env::check(count == 1, $sformatf("frame %0d of n%0d reached the host of n%0d %0d times", i,
                                                node, host, count));
      end
    end
  end
  review_check_once(4);
  review_check_bridges();
  review_model_check();
endtask

// REVIEW_SHORT_LOOP
// A tagged frame with a bad FCS whose source no node owns goes round pair 0 once. On its second
// pass every node holds it until its FCS is known, so it crosses each link at most once per
// direction and no host sees it.
task automatic test_review_short_loop();
  localparam bit [15:0] ShortSeq = 16'h0A01;
  localparam bit [15:0] LongSeq = 16'h0A02;
  rsp_model_pkg::rsp_model_frame short_frame;
  rsp_model_pkg::rsp_model_frame long_frame;

  if (!ring_four_ready()) return;
  review_ring_bridged(4);
  ring_start(4);

  short_frame = ring_tagged_frame(RING_GROUP, RING_NOBODY, ShortSeq, MIN_FRAME_BYTES);
  short_frame.fcs_ok = 1'b0;
  long_frame = ring_tagged_frame(RING_GROUP, RING_NOBODY, LongSeq, 400);
  long_frame.fcs_ok = 1'b0;
  ring_phy_send(0, 0, short_frame, 12);
  #30us;
  ring_phy_send(2, 0, long_frame, 12);
  ring_drain(30us);

  for (int node = 0; node < 4; node++) begin
    for (int port = 0; port < 2; port++) begin
      int short_count = review_count_tx(node, port, RING_NOBODY, ShortSeq, 1'b0);
      int long_count = review_count_tx(node, port, RING_NOBODY, LongSeq, 1'b0);
      rsp_tb_env::check(short_count <= 1, $sformatf(
                        "short errored frame crossed the link out of n%0d port %0d %0d times", node,
                        port, short_count));
      rsp_tb_env::check(long_count <= 1, $sformatf(
                        "long errored frame crossed the link out of n%0d port %0d %0d times", node,
                        port, long_count));

      // The long frame surely starts cut-through on its first pass, one way round
      rsp_tb_env::check(long_count == (port == 1 ? 1 : 0), $sformatf(
                        "long errored frame left n%0d port %0d %0d times, expected %0d", node, port,
                        long_count, port == 1 ? 1 : 0));
      rsp_tb_env::check(review_count_tx(node, port, RING_NOBODY, ShortSeq) +
                        review_count_tx(node, port, RING_NOBODY, LongSeq) == 0,
                        $sformatf("n%0d port %0d sent the errored frame with a good FCS", node, port));
    end
    for (int i = 0; i < rsp_tb_env::host_rx(node).packets.size(); i++) begin
      bytes_t bytes = rsp_tb_env::host_rx(node).packets[i].data;
      rsp_tb_env::check(!(bytes.size() >= 12 && {bytes[6], bytes[7], bytes[8], bytes[9], bytes[10], bytes[11]}
                          == RING_NOBODY), $sformatf("the errored frame reached the host of n%0d", node));
    end
  end
  review_check_once(4);
  review_check_bridges(1'b0);
  review_model_check();
endtask

// REVIEW_SEQ_COUNTER
// Host frames alternate between pair 0 and pair 1, with a frame for one port alone now and then.
// The tags on the wire must count up by one per redundant frame, across both pairs.
task automatic test_review_seq_counter();
  localparam int Frames = 24;
  int        dest[Frames];
  bytes_t    bytes[Frames];
  bit [15:0] base;
  bit        have_base = 1'b0;
  int        redundant = 0;

  ring_start(1);
  for (int i = 0; i < Frames; i++) begin
    rsp_model_pkg::rsp_model_frame frame = ring_data_frame(i % 5 == 0 ? RING_GROUP : RING_FOREIGN_BASE,
                                                           ring_node_addr(0), $urandom_range(200, 40),
                                                           i % 4 == 3);
    dest[i] = (i % 6 == 5) ? 2 : i % 2;
    bytes[i] = frame.data;
    model_probe.host_send(0, frame, dest[i]);
  end
  ring_drain(20us);

  for (int i = 0; i < Frames; i++) begin
    if (dest[i] >= NUM_PAIRS) begin
      rsp_gmii_phy phy = rsp_tb_env::phy(0, 0);
      int          count = 0;
      foreach (phy.received[j]) count += phy.received[j].fcs_ok && phy.received[j].data == padded(bytes[i]);
      rsp_tb_env::check(count == 1, $sformatf("frame %0d for port 0 alone left it %0d times unchanged",
                                              i, count));
      continue;
    end
    for (int side = 0; side < 2; side++) begin
      int          port = 2 * dest[i] + side;
      rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
      int          count = 0;
      foreach (phy.received[j]) begin
        rsp_frame  frame = phy.received[j];
        int        at = frame.type_offset();
        bit [15:0] tag_info;
        bit [15:0] seq;
        if (!frame.fcs_ok || frame.get16(at) != ETH_HSR || !review_padded_copy(untagged(frame), bytes[i]))
          continue;
        count++;
        tag_info = frame.get16(at + 2);
        seq = frame.get16(at + 4);
        if (!have_base) begin
          base = seq - 16'(redundant);
          have_base = 1'b1;
        end
        rsp_tb_env::check(seq == base + 16'(redundant), $sformatf(
                          "frame %0d (redundant frame %0d, pair %0d) left port %0d with sequence number 0x%04x, expected 0x%04x",
                          i, redundant, dest[i], port, seq, base + 16'(redundant)));
        rsp_tb_env::check(tag_info[15:12] == {3'd0, side[0]}, $sformatf(
                          "frame %0d on port %0d: path identifier %0h", i, port, tag_info[15:12]));
        rsp_tb_env::check(int'(tag_info[11:0]) == frame.data.size() - at - 2, $sformatf(
                          "frame %0d on port %0d: LSDU size %0d for %0d bytes behind the tag", i, port,
                          tag_info[11:0], frame.data.size() - at - 2));
      end
      rsp_tb_env::check(count == 1, $sformatf("frame %0d left port %0d tagged %0d times", i, port, count));
    end
    redundant++;
  end
  review_model_check();
endtask

// REVIEW_HOST_RATE
// Copies of 64-byte multicast frames come in on both ports of both pairs at line rate, so the
// host must take one frame every 336 ns. The host reads at full rate and nothing may be dropped.
task automatic test_review_host_rate();
  localparam int Frames = 110;
  counters_t start_counts[NUM_PORTS];
  counters_t end_counts[NUM_PORTS];
  bytes_t    expected[NUM_PAIRS][Frames];

  ring_start(1);
  for (int port = 0; port < NUM_PORTS; port++) read_counters(0, port, start_counts[port]);
  rsp_tb_env::host_rx(0).ready_pct = 100;
  for (int i = 0; i < Frames; i++) begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      rsp_model_pkg::rsp_model_frame frame = ring_tagged_frame(RING_GROUP, RING_FOREIGN_BASE + 48'h40 + 48'(pair),
                                                               16'(i), MIN_FRAME_BYTES);
      ring_phy_send(0, 2 * pair, frame, 12);
      ring_phy_send(0, 2 * pair + 1, frame, 12);
      expected[pair][i] = untagged(rsp_model_pkg::rsp_model_probe::to_tb(frame));
    end
  end
  ring_drain(10us);
  rsp_tb_env::node(0).cycles(1);
  for (int port = 0; port < NUM_PORTS; port++) read_counters(0, port, end_counts[port]);

  for (int port = 0; port < NUM_RING; port++) begin
    check_delta("host rate", port, start_counts[port], end_counts[port], CNT_RX_GOOD, Frames);
    check_delta("host rate", port, start_counts[port], end_counts[port], CNT_DROP_CREDIT, 0);
    check_delta("host rate", port, start_counts[port], end_counts[port], CNT_DROP_NOCELL, 0);
  end
  check_delta("host rate", HOST_PORT, start_counts[HOST_PORT], end_counts[HOST_PORT], CNT_DROP_FULL, 0);
  check_delta("host rate", HOST_PORT, start_counts[HOST_PORT], end_counts[HOST_PORT], CNT_TX_FRAMES,
              NUM_PAIRS * Frames);
  rsp_tb_env::check(rsp_tb_env::host_rx(0).packets.size() == NUM_PAIRS * Frames, $sformatf(
                    "host got %0d frames, %0d sent", rsp_tb_env::host_rx(0).packets.size(),
                    NUM_PAIRS * Frames));
  for (int pair = 0; pair < NUM_PAIRS; pair++) begin
    for (int i = 0; i < Frames; i++) begin
      int count = review_count_host(0, expected[pair][i]);
      rsp_tb_env::check(count == 1, $sformatf("frame %0d of pair %0d reached the host %0d times", i, pair,
                                              count));
    end
  end
endtask

// REVIEW_COMMIT_SWEEP
// Domain 0 gets a new node address while a maximum-size frame is in flight on port 1. Port 0
// copies at once and is committed again at once; that commit must wait for the sweep of the first
// round. Domain 1 carries traffic throughout and must lose and duplicate nothing.
task automatic test_review_commit_sweep();
  localparam bit [47:0] NewAddr = 48'h0015_4E00_0EEE;
  rsp_apb_master apb = rsp_tb_env::apb(0);
  rsp_node       sw = rsp_tb_env::node(0);
  rsp_frame      ring_frames[$];
  bytes_t        host_frames[$];
  rsp_frame      big;
  bit     [31:0] domain;
  bit     [31:0] commit;
  bit     [31:0] irq;
  bit     [31:0] last_domain = '1;
  bit     [31:0] last_commit = '1;
  bit     [31:0] last_irq = '1;
  bit     [31:0] value;
  bit     [ 1:0] epoch0;
  bit     [ 1:0] epoch1;
  bit            epoch_checked = 1'b0;
  bit            commit_was_clear = 1'b0;
  bit            settled;
  bit            second_copied = 1'b0;
  int            samples = 0;
  longint        start;

  ring_start(1);
  apb.read_ok(REG_DOMAIN, domain);
  epoch0 = domain[1:0];
  epoch1 = domain[9:8];

  // Domain 1 traffic: ring frames from port 2 and host frames to pair 1
  for (int i = 0; i < 30; i++) begin
    rsp_frame frame = tagged_frame(GROUP_ADDR, RING_FOREIGN_BASE + 48'h60, $urandom_range(600, 60),
                                   16'h0C00 + 16'(i));
    frame.gap = $urandom_range(40, 12);
    rsp_tb_env::phy(0, 2).send(frame);
    ring_frames.push_back(frame);
    if (i % 3 == 0) begin
      bytes_t bytes = data_frame(GROUP_ADDR, ring_node_addr(0), $urandom_range(300, 60)).data;
      rsp_tb_env::host_tx(0).send(bytes, 4'd1);
      host_frames.push_back(bytes);
    end
  end

  // The maximum-size frame on port 1
  big = tagged_frame(GROUP_ADDR, RING_FOREIGN_BASE + 48'h61, MAX_FRAME_BYTES, 16'h0D00);
  rsp_tb_env::phy(0, 1).send(big);
  review_wait_receiving(0, 1, 100);
  sw.cycles(1);

  // First commit of domain 0
  apb.write_ok(REG_IRQ_STATUS, 32'h1F);
  for (int port = 0; port < NUM_GMII; port++) begin
    if (port == 0 || port == 1 || port == 4)
      set_port(0, port, port_ctrl(MODE_HSR), NewAddr);
  end
  apb.write_ok(REG_COMMIT, 32'h13);
  start = sw.cycle_count;
  do apb.read_ok(REG_COMMIT, commit); while (commit[0] && sw.cycle_count - start < 4000);
  apb.read_ok(REG_DOMAIN, domain);
  rsp_tb_env::check(!commit[0], "port 0 did not copy its set while its receive side was idle");
  rsp_tb_env::check(domain[1:0] == epoch0 + 2'd1 && domain[16], $sformatf(
                    "after the first copy DOMAIN is 0x%08x, expected epoch %0d in a round", domain,
                    epoch0 + 2'd1));
  rsp_tb_env::check(rsp_tb_env::phy(0, 1).settled_sending(), "setup: the maximum-size frame ended too early");

  // Second commit of port 0, back to back
  set_port(0, 0, port_ctrl(MODE_HSR), ring_node_addr(0));
  apb.write_ok(REG_COMMIT, 32'h01);
  rsp_tb_env::note($sformatf("second commit written, first commit left DOMAIN 0x%08x", domain));

  // IRQ_STATUS is read last in each sample, so a copy seen in DOMAIN or COMMIT has happened
  // before the SWEEP_DONE bit that goes with it was read. DOMAIN is read first, so the loop ends
  // only on a DOMAIN read that follows a clear COMMIT.
  start = sw.cycle_count;
  do begin
    apb.read_ok(REG_DOMAIN, domain);
    apb.read_ok(REG_COMMIT, commit);
    apb.read_ok(REG_IRQ_STATUS, irq);
    samples++;
    if (domain != last_domain || commit != last_commit || irq != last_irq)
      rsp_tb_env::note($sformatf("DOMAIN 0x%08x COMMIT 0x%02x IRQ_STATUS 0x%02x", domain, commit, irq));
    last_domain = domain;
    last_commit = commit;
    last_irq = irq;
    if (!commit[0] && !second_copied) begin
      second_copied = 1'b1;
      rsp_tb_env::check(irq[2], $sformatf(
                        "second commit of port 0 copied before the first sweep ended (sample %0d)", samples));
    end
    if (domain[1:0] == epoch0 + 2'd2 && !epoch_checked) begin
      epoch_checked = 1'b1;
      rsp_tb_env::check(irq[2], "epoch of domain 0 advanced twice before the first sweep ended");
    end
    settled = commit[6:0] == 0 && domain[16] == 1'b0 && commit_was_clear;
    commit_was_clear = commit[6:0] == 0;
  end while (!settled && sw.cycle_count - start < 60_000);
  rsp_tb_env::check(settled, $sformatf(
                    "commits not done after 60,000 cycles: COMMIT 0x%02x DOMAIN 0x%08x", commit[6:0], domain));
  rsp_tb_env::check(samples > 2, $sformatf("setup: the second commit finished after %0d samples", samples));
  rsp_tb_env::check(domain[1:0] == epoch0 + 2'd2 && domain[9:8] == epoch1, $sformatf(
                    "DOMAIN 0x%08x, expected epochs %0d and %0d", domain, epoch0 + 2'd2, epoch1));

  // Active sets
  for (int port = 0; port < NUM_GMII; port++) begin
    bit [1:0] want = (port == 0 || port == 1 || port == 4) ? epoch0 + 2'd2 : epoch1;
    apb.read_ok(port_reg(port, REG_ACTIVE_CTRL), value);
    rsp_tb_env::check(value[17:16] == want, $sformatf("port %0d active epoch %0d, expected %0d", port,
                                                      value[17:16], want));
  end
  apb.read_ok(port_reg(0, REG_ACTIVE_ADDR_LO), value);
  rsp_tb_env::check(value == 32'(ring_node_addr(0)), $sformatf(
                    "port 0 active address 0x%08x after the second commit", value));
  apb.read_ok(port_reg(1, REG_ACTIVE_ADDR_LO), value);
  rsp_tb_env::check(value == 32'(NewAddr), $sformatf(
                    "port 1 active address 0x%08x after the first commit", value));

  // Nothing lost or duplicated on domain 1, and the big frame finished under its old set
  rsp_tb_env::phy(0, 2).wait_idle(400_000);
  rsp_tb_env::host_tx(0).wait_idle(400_000);
  wait_quiet(0);
  foreach (ring_frames[i]) begin
    int out = review_count_tx(0, 3, RING_FOREIGN_BASE + 48'h60, 16'h0C00 + 16'(i));
    int host = review_count_host(0, untagged(ring_frames[i]));
    rsp_tb_env::check(out == 1, $sformatf("ring frame %0d left port 3 %0d times", i, out));
    rsp_tb_env::check(host == 1, $sformatf("ring frame %0d reached the host %0d times", i, host));
  end
  foreach (host_frames[i]) begin
    for (int port = 2; port < 4; port++) begin
      rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
      int          count = 0;
      foreach (phy.received[j])
        count += phy.received[j].fcs_ok && review_padded_copy(untagged(phy.received[j]), host_frames[i]);
      rsp_tb_env::check(count == 1, $sformatf("host frame %0d left port %0d %0d times", i, port, count));
    end
  end
  rsp_tb_env::check(review_count_tx(0, 0, RING_FOREIGN_BASE + 48'h61, 16'h0D00) == 1,
                    "the maximum-size frame did not leave port 0 once");
  rsp_tb_env::check(review_count_host(0, untagged(big)) == 1,
                    "the maximum-size frame did not reach the host once");
endtask
