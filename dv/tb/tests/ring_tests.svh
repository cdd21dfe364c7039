// RING OF FOUR

// Random host traffic from every node on both pairs, checked port by port against the model.
task automatic ring_host_frames(int rounds, int gap_pct = 60);
  for (int node = 0; node < 4; node++) ring_host_gap(node, gap_pct);
  for (int round = 0; round < rounds; round++) begin
    for (int node = 0; node < 4; node++) begin
      bit [47:0] dst;
      int length;
      int pick = $urandom_range(9);
      if (pick < 4) dst = (pick == 0) ? 48'hFFFF_FFFF_FFFF : RING_GROUP;
      else if (pick < 8) dst = ring_node_addr((node + 1 + $urandom_range(2)) % 4);
      else dst = RING_FOREIGN_BASE + 48'($urandom_range(15));
      pick = $urandom_range(15);
      if (pick == 0) length = $urandom_range(1518, 1200);
      else if (pick == 1) length = $urandom_range(59, 20);
      else length = $urandom_range(256, 60);
      model_probe.host_send(node, ring_data_frame(
                            dst, ring_node_addr(node), length, $urandom_range(3) == 0),
                            $urandom_range(1));
    end
  end
endtask

task automatic test_ring_host_traffic();
  if (!ring_four_ready()) return;
  ring_cable(4);
  ring_start(4);
  ring_host_frames(test_count("rounds", 24));
  ring_drain();
  ring_check();
endtask

// Frames that come back to their sender are removed, and a unicast stops at its destination.
task automatic test_ring_own_sole();
  longint own;
  if (!ring_four_ready()) return;
  ring_cable(4);
  ring_start(4);
  for (int node = 0; node < 4; node++) begin
    bit [47:0] addr = ring_node_addr(node);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      model_probe.host_send(node, ring_data_frame(ring_node_addr((node + 2) % 4), addr, 100), pair);
      model_probe.host_send(node, ring_data_frame(ring_node_addr((node + 1) % 4), addr, 64), pair);
      model_probe.host_send(node, ring_data_frame(RING_FOREIGN_BASE, addr, 200), pair);
      model_probe.host_send(node, ring_data_frame(48'hFFFF_FFFF_FFFF, addr, 80, 1'b1), pair);

      // A Sync never marks its arrival port, so both copies go all the way round to the sender.
      model_probe.host_send(node, rsp_model_pkg::model_make_sync(addr, 16'(pair), 64'd0), pair);
    end
  end
  ring_drain();
  ring_check();

  for (int node = 0; node < 4; node++) begin
    ring_counter_sum(node, 7'h0F, CNT_OWN, own);
    rsp_tb_env::check(own == longint'(model_board.nodes[node].own_removed), $sformatf(
                      "n%0d: OWN counted %0d frames, the model removed %0d",
                      node,
                      own,
                      model_board.nodes[node].own_removed
                      ));
    rsp_tb_env::check(
        model_board.nodes[node].own_removed >= 4, $sformatf(
        "n%0d: only %0d frames came back to their sender", node, model_board.nodes[node].own_removed
        ));
  end
endtask

// One link of each ring is cut for a while, and every node still gets every frame once.
task automatic test_ring_link_break();
  int rounds = test_count("rounds", 12);
  if (!ring_four_ready()) return;
  ring_cable(4);
  ring_start(4);
  rsp_tb_env::phy(2, 0).cut_link(1'b1);
  rsp_tb_env::phy(0, 2).cut_link(1'b1);
  ring_host_frames(rounds);
  ring_drain();

  // The lines are idle after the drain, so the links come back between frames.
  rsp_tb_env::phy(2, 0).cut_link(1'b0);
  rsp_tb_env::phy(0, 2).cut_link(1'b0);
  ring_host_frames((rounds * 2 + 2) / 3);
  ring_drain();
  ring_check();
endtask

// The next frame on the cable into (node, port) is cut short after some bytes, so the receiver
// finds a bad FCS long after its cut-through copy has started.
task automatic ring_truncate(int node, int port, int after_bytes);
  rsp_gmii_phy receiver = rsp_tb_env::phy(node, port);
  rsp_gmii_phy sender = rsp_tb_env::phy((node + 3) % 4, port ^ 1);
  @(posedge sender.vif.tx_en);
  repeat (after_bytes + 8) @(posedge sender.vif.tx_clk);
  receiver.cut_link(1'b1);
  @(negedge sender.vif.tx_en);
  receiver.cut_link(1'b0);
endtask

task automatic test_ring_bad_fcs_cut();
  longint errored;
  if (!ring_four_ready()) return;
  ring_cable(4);
  ring_start(4);
  fork
    ring_truncate(1, 0, 400);
    ring_truncate(3, 2, 300);
  join_none
  ring_host_gap(0, 0);
  ring_host_gap(2, 0);
  for (int i = 0; i < 4; i++) begin
    model_probe.host_send(0, ring_data_frame(RING_GROUP, ring_node_addr(0), 600), 0);
    model_probe.host_send(2, ring_data_frame(RING_GROUP, ring_node_addr(2), 500, 1'b1), 1);
  end
  ring_drain();
  ring_check();

  ring_counter(1, 0, CNT_RX_FCS_ERR, errored);
  rsp_tb_env::check(errored == 1, $sformatf("n1 port 0: RX_FCS_ERR %0d after one cut frame", errored
                    ));
  ring_counter(3, 2, CNT_RX_FCS_ERR, errored);
  rsp_tb_env::check(errored == 1, $sformatf("n3 port 2: RX_FCS_ERR %0d after one cut frame", errored
                    ));
endtask

// Syncs from node 0 travel both ways round the ring, and every hop adds its residence and link delay.
task automatic test_ring_sync();
  int syncs = test_count("syncs", 24);
  if (!ring_four_ready()) return;
  ring_cable(4);
  ring_start(4);
  for (int node = 0; node < 4; node++) begin
    for (int port = 0; port < NUM_RING; port++) begin
      ring_set_link_delay(node, port, longint'(10 + 7 * node + port) << 16);
    end
  end
  ring_host_frames(test_count("rounds", 6), 80);
  for (int i = 0; i < syncs; i++) begin
    longint correction = longint'($urandom_range(5000)) << 16;
    model_probe.host_send(0, rsp_model_pkg::model_make_sync(
                          ring_node_addr(0), 16'(i), correction, i % 2 == 1, 16'hE00A),
                          i % 4 == 3 ? 1 : 0);
    #($urandom_range(3000, 500) * 1ns);
  end
  ring_drain();
  ring_check();
  rsp_tb_env::check(model_board.residence_error.size() > 0, "no forwarded Sync was checked");
  foreach (model_board.residence_error[kind]) begin
    $display("MEASURE ring tc error %s %0.3f ns worst over %0d hops", kind,
             model_board.residence_error[kind].worst / 1ns,
             model_board.residence_error[kind].count);
  end
endtask

// ONE SWITCH, RING PORTS DRIVEN BY PHY MODELS

// A short frame whose source was corrupted to an address nobody owns comes round a second time
// and must stop there, and the good copy still gets through.
task automatic test_ring_corrupt_short();
  bit [47:0] source = RING_FOREIGN_BASE + 48'h1;
  ring_start(1);
  for (int i = 0; i < 2; i++) begin
    int length = i == 0 ? 64 : 600;
    bit [15:0] seq = 16'h0100 + 16'(i);
    rsp_model_pkg::rsp_model_frame good = ring_tagged_frame(RING_GROUP, source, seq, length);
    rsp_model_pkg::rsp_model_frame corrupt = good.copy();
    corrupt.data[8] ^= 8'h5A;
    corrupt.fcs_ok = 1'b0;
    ring_phy_send(0, 0, corrupt, 200);
    ring_phy_send(0, 0, corrupt, 200);
    rsp_tb_env::phy(0, 0).wait_idle(100us);
    ring_phy_send(0, 1, good, 200);
    rsp_tb_env::phy(0, 1).wait_idle(100us);
    ring_phy_send(0, 0, good, 200);
  end
  ring_drain();
  ring_check();
endtask

// A copy whose sequence number was hit by a bit error neither blocks the good copy nor the later
// frame that really has that number.
task automatic test_ring_corrupt_header();
  bit [47:0] source = RING_FOREIGN_BASE + 48'h2;
  rsp_model_pkg::rsp_model_frame first = ring_tagged_frame(RING_GROUP, source, 16'h0204, 300);
  rsp_model_pkg::rsp_model_frame second = ring_tagged_frame(RING_GROUP, source, 16'h0205, 300);
  rsp_model_pkg::rsp_model_frame corrupt = first.copy();
  corrupt.put16(corrupt.tag_offset() + 4, 16'h0205);
  corrupt.fcs_ok = 1'b0;
  ring_start(1);

  ring_phy_send(0, 0, corrupt, 100);
  rsp_tb_env::phy(0, 0).wait_idle(100us);
  ring_phy_send(0, 1, first, 100);
  rsp_tb_env::phy(0, 1).wait_idle(100us);
  ring_phy_send(0, 0, second, 100);
  rsp_tb_env::phy(0, 0).wait_idle(100us);
  ring_phy_send(0, 1, second, 100);

  // A corrupt destination address on the other pair, then the good frame with the same key
  second  = ring_tagged_frame(RING_GROUP, source, 16'h0300, 256, 1'b1);
  corrupt = second.copy();
  corrupt.data[4] ^= 8'h07;
  corrupt.fcs_ok = 1'b0;
  ring_phy_send(0, 2, corrupt, 100);
  ring_phy_send(0, 2, second, 100);
  ring_drain();
  ring_check();
endtask

// Sequence numbers of another node pass 0xFFFF with copies on both ports, and the node's own run on.
task automatic test_ring_seq_wrap();
  bit [47:0] source = RING_FOREIGN_BASE + 48'h3;
  ring_start(1);
  for (int i = 0; i < 8; i++) begin
    bit [15:0] seq = 16'hFFFC + 16'(i);
    rsp_model_pkg::rsp_model_frame frame = ring_tagged_frame(RING_GROUP, source, seq, 120);
    ring_phy_send(0, 0, frame, 40);
    ring_phy_send(0, 1, frame, 40);
    frame = ring_tagged_frame(ring_node_addr(0), source, seq, 90, 1'b1);
    ring_phy_send(0, 2, frame, 40);
    ring_phy_send(0, 3, frame, 40);
    model_probe.host_send(0, ring_data_frame(RING_GROUP, ring_node_addr(0), 70), i % 2);
  end
  ring_drain();
  ring_check();
endtask

// The host takes a beat now and then while copies of each frame come in on both ring ports.
task automatic test_ring_host_backpressure();
  ring_start(1);
  ring_host_ready(0, 3);
  for (int i = 0; i < 60; i++) begin
    rsp_model_pkg::rsp_model_frame frame = ring_tagged_frame(
        RING_GROUP,
        RING_FOREIGN_BASE + 48'(i % 3),
        16'(i),
        $urandom_range(
            400, 64
        ),
        $urandom_range(
            3) == 0
    );
    ring_phy_send(0, 0, frame, $urandom_range(300, 12));
    if (i % 4 != 0) #($urandom_range(2000) * 1ns);
    ring_phy_send(0, 1, frame, $urandom_range(300, 12));
    rsp_tb_env::phy(0, 1).wait_idle(100us);
  end
  ring_drain(20us);
  ring_host_ready(0, 100);
  ring_drain();
  ring_check();
endtask

// A full host queue refuses further copies for lack of credit. A refused copy sets no table bit,
// so the second copy of the same frame is delivered once the host drains.
task automatic test_ring_queue_credit();
  localparam int Frames = 12;
  localparam int Limit = 4;
  rsp_model_pkg::rsp_model_frame frames[Frames];
  rsp_axis_sink sink = rsp_tb_env::host_rx(0);
  rsp_gmii_phy port1 = rsp_tb_env::phy(0, 1);
  int held;
  int delivered[Frames];
  longint refused;
  longint forwarded;

  ring_start(1);
  rsp_tb_env::apb(0).write_ok(REG_RING_LIMIT, Limit);
  rsp_tb_env::apb(0).write_ok(REG_LOCAL_LIMIT, Limit);
  sink.ready_pct = 0;
  foreach (frames[i]) begin
    frames[i] = ring_tagged_frame(RING_GROUP, RING_FOREIGN_BASE + 48'h4, 16'h0500 + 16'(i), 128);
    ring_phy_send(0, 0, frames[i], 200);
  end
  ring_drain(20us);
  ring_counter(0, 0, CNT_DROP_CREDIT, refused);
  forwarded = 0;
  foreach (port1.received[i]) forwarded += port1.received[i].fcs_ok;
  rsp_tb_env::check(forwarded == Frames, $sformatf(
                    "port 1 forwarded %0d of %0d frames while the host was full", forwarded, Frames
                    ));

  sink.ready_pct = 100;
  ring_drain(20us);
  held = sink.packets.size();
  rsp_tb_env::check(held >= Limit && held <= Limit + 1, $sformatf(
                    "host got %0d frames through a queue limit of %0d", held, Limit));
  rsp_tb_env::check(
      refused == longint'(Frames - held), $sformatf(
      "DROP_CREDIT of port 0 is %0d, %0d host copies were refused", refused, Frames - held));

  foreach (frames[i]) ring_phy_send(0, 1, frames[i], 200);
  ring_drain(20us);
  foreach (sink.packets[p]) begin
    bit found = 1'b0;
    foreach (frames[i]) begin
      rsp_model_pkg::rsp_model_frame host = frames[i].copy();
      host.strip_hsr_tag();
      if (host.data == sink.packets[p].data) begin
        delivered[i]++;
        found = 1'b1;
      end
    end
    rsp_tb_env::check(found, $sformatf(
                      "host got a frame that was never sent: %s", sink.packets[p].sprint()));
  end
  foreach (delivered[i]) begin
    rsp_tb_env::check(delivered[i] == 1, $sformatf(
                      "frame %0d reached the host %0d times", i, delivered[i]));
  end
  rsp_tb_env::check(
      rsp_tb_env::phy(0, 0).received.size() == 0, $sformatf(
      "port 0 sent %0d frames back towards their sender", rsp_tb_env::phy(0, 0).received.size()));
endtask

// With the host stalled, large frames on four ring ports fill the buffer. Frames that find no cell
// are dropped whole or truncated and counted, nothing leaves twice, and the buffer comes back.
task automatic test_ring_buffer_exhaust();
  localparam int PerPort = 45;
  rsp_model_pkg::rsp_model_frame sent[NUM_RING][$];
  rsp_model_pkg::rsp_model_frame port_frames[$];
  rsp_axis_sink sink = rsp_tb_env::host_rx(0);
  int good_out[NUM_RING];
  int lost;

  ring_start(1);
  rsp_tb_env::apb(0).write_ok(REG_RING_LIMIT, 32'hFFF);
  sink.ready_pct = 0;
  for (int i = 0; i < PerPort; i++) begin
    for (int port = 0; port < NUM_RING; port++) begin
      rsp_model_pkg::rsp_model_frame frame = ring_tagged_frame(
          RING_GROUP, RING_FOREIGN_BASE + 48'h10 + 48'(port), 16'(i), 1500
      );
      sent[port].push_back(frame);
      ring_phy_send(0, port, frame, 12);
    end
  end
  ring_drain(20us);

  lost = 0;
  for (int port = 0; port < NUM_RING; port++) begin
    rsp_gmii_phy out = rsp_tb_env::phy(0, port ^ 1);
    longint nocell;
    longint truncated;
    ring_counter(0, port, CNT_DROP_NOCELL, nocell);
    ring_counter(0, port, CNT_TRUNCATED, truncated);
    good_out[port] = 0;
    port_frames = sent[port];
    foreach (out.received[i]) begin
      int hits = 0;
      if (!out.received[i].fcs_ok) continue;
      foreach (port_frames[j]) hits += port_frames[j].data == out.received[i].data;
      rsp_tb_env::check(hits == 1, $sformatf(
                        "port %0d sent a good frame that port %0d never took", port ^ 1, port));
      good_out[port]++;
    end
    rsp_tb_env::check(good_out[port] + nocell + truncated == PerPort, $sformatf(
                      "port %0d: %0d forwarded + %0d dropped + %0d truncated, %0d sent",
                      port,
                      good_out[port],
                      nocell,
                      truncated,
                      PerPort
                      ));
    lost += int'(nocell + truncated);
  end
  rsp_tb_env::check(lost > 0, "the buffer never ran out; the test did not reach exhaustion");

  sink.ready_pct = 100;
  ring_drain(100us);
  foreach (sink.packets[p]) begin
    int hits = 0;
    for (int port = 0; port < NUM_RING; port++) begin
      port_frames = sent[port];
      foreach (port_frames[j]) begin
        rsp_model_pkg::rsp_model_frame host = port_frames[j].copy();
        host.strip_hsr_tag();
        hits += host.data == sink.packets[p].data;
      end
    end
    rsp_tb_env::check(
        hits == 1, $sformatf(
        "host frame %0d matches %0d sent frames: %s", p, hits, sink.packets[p].sprint()));
  end
  rsp_tb_env::check(sink.packets.size() == good_out[0] + good_out[1] + good_out[2] + good_out[3],
                    $sformatf(
                    "host got %0d frames, %0d were admitted whole",
                    sink.packets.size(),
                    good_out[0] + good_out[1] + good_out[2] + good_out[3]
                    ));

  // The buffer must be whole again, so a second round must pass the model check.
  sink.clear();
  for (int node = 0; node < 1; node++) begin
    for (int port = 0; port < NUM_GMII; port++) rsp_tb_env::phy(node, port).clear();
  end
  for (int i = 0; i < 8; i++) begin
    for (int port = 0; port < NUM_RING; port++) begin
      ring_phy_send(0, port, ring_tagged_frame(
                    RING_GROUP, RING_FOREIGN_BASE + 48'h20 + 48'(port), 16'(i), 1500), 12);
    end
  end
  ring_drain();
  for (int port = 0; port < NUM_RING; port++) begin
    longint nocell;
    longint truncated;
    ring_counter(0, port, CNT_DROP_NOCELL, nocell);
    ring_counter(0, port, CNT_TRUNCATED, truncated);
    rsp_tb_env::note(
        $sformatf(
        "port %0d after both rounds: DROP_NOCELL %0d, TRUNCATED %0d", port, nocell, truncated));
  end
  ring_check();
endtask

// 64-byte frames at line rate into all six GMII ports while the host sends as fast as it may.
task automatic test_ring_line_rate();
  localparam int Frames = 100;
  ring_start(1);
  ring_host_gap(0, 0);
  for (int i = 0; i < Frames; i++) begin
    ring_phy_send(0, 0, ring_tagged_frame(ring_node_addr(0), RING_FOREIGN_BASE + 48'h30, 16'(i), 60
                  ), 12);
    ring_phy_send(0, 1, ring_tagged_frame(ring_node_addr(0), RING_FOREIGN_BASE + 48'h31, 16'(i), 60
                  ), 12);
    ring_phy_send(0, 2, ring_tagged_frame(RING_GROUP, RING_FOREIGN_BASE + 48'h32, 16'(i), 60), 12);
    ring_phy_send(0, 3, ring_tagged_frame(RING_GROUP, RING_FOREIGN_BASE + 48'h33, 16'(i), 60), 12);
    ring_phy_send(0, 4, ring_data_frame(RING_GROUP, RING_FOREIGN_BASE + 48'h34, 60), 12);
    ring_phy_send(0, 5, ring_data_frame(RING_GROUP, RING_FOREIGN_BASE + 48'h35, 60), 12);
    model_probe.host_send(0, ring_data_frame(RING_GROUP, ring_node_addr(0), 60), 0);
  end
  ring_drain();
  ring_check();
  for (int port = 0; port < NUM_RING; port++) begin
    longint good;
    ring_counter(0, port, CNT_RX_GOOD, good);
    rsp_tb_env::check(good == Frames, $sformatf("port %0d: RX_GOOD %0d of %0d", port, good, Frames
                      ));
  end
endtask
