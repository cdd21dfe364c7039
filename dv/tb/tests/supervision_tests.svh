// SUPERVISION SETUP

rsp_model_pkg::rsp_model_sup sup_models[int];

// Settings of one switch, mirrored in its supervision model.
task automatic sup_configure(int node, bit [47:0] addr, int unsigned interval_us, bit [7:0] dst_low,
                             bit [5:0] to_host);
  rsp_apb_master apb = rsp_tb_env::apb(node);
  sup_models[node] = new(node, addr);
  sup_models[node].interval_us = interval_us;
  sup_models[node].dst_low = dst_low;
  apb.write_ok(REG_SUP_INTERVAL, interval_us);
  apb.write_ok(REG_SUP_DST, {24'h0, dst_low});
  apb.write_ok(REG_SUP_TO_HOST, {26'h0, to_host});
endtask

// Supervision lines are appended to the expectation files, so a run starts without them.
function automatic void sup_clear_expectations();
  void'($system({"rm -f ", rsp_tb_env::run_dir, "/*.expect"}));
endfunction

// Returns the edge on which the write completed, which starts the interval timer.
task automatic sup_write_ctrl(int node, bit [1:0] pairs, output realtime at);
  rsp_apb_master apb = rsp_tb_env::apb(node);
  apb.write_ok(REG_SUP_CTRL, {30'h0, pairs});
  at = apb.last_done;
endtask

// Turned on for `rounds` intervals and a half, then off again.
task automatic sup_run(int node, bit [1:0] pairs, int rounds, output realtime on,
                       output realtime off);
  realtime half = sup_models[node].interval() / 2;
  for (int pair = 0; pair < NUM_PAIRS; pair++) sup_models[node].enable[pair] = pairs[pair];
  sup_write_ctrl(node, pairs, on);
  #(rounds * sup_models[node].interval() + half - ($realtime - on));
  sup_write_ctrl(node, 2'b00, off);
endtask

task automatic sup_read(int node, bit [15:0] addr, output longint value);
  bit [31:0] data;
  rsp_tb_env::apb(node).read_ok(addr, data);
  value = longint'(data);
endtask

// SUP_SENT of both pairs against the model, and no late tick.
task automatic sup_check_counts(int node);
  longint value;
  sup_read(node, REG_SUP_SENT0, value);
  rsp_tb_env::check(value == sup_models[node].sent(0), $sformatf(
                    "n%0d: SUP_SENT0 %0d, expected %0d", node, value, sup_models[node].sent(0)));
  sup_read(node, REG_SUP_SENT1, value);
  rsp_tb_env::check(value == sup_models[node].sent(1), $sformatf(
                    "n%0d: SUP_SENT1 %0d, expected %0d", node, value, sup_models[node].sent(1)));
  sup_read(node, REG_SUP_LATE, value);
  rsp_tb_env::check(value == 0, $sformatf("n%0d: SUP_LATE %0d, expected 0", node, value));
endtask

// SUPERVISION_RX of every GMII port counts the good supervision frames on its receive lines.
task automatic sup_check_rx_counts(int node);
  for (int port = 0; port < NUM_PORTS; port++) begin
    longint count;
    int expected = 0;
    if (port < NUM_GMII) begin
      rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
      foreach (phy.delivered[i]) begin
        rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
            phy.delivered[i]
        );
        if (frame.fcs_ok && rsp_model_pkg::model_is_supervision(frame)) expected++;
      end
    end
    ring_counter(node, port, CNT_SUPERVISION_RX, count);
    rsp_tb_env::check(count == expected, $sformatf(
                      "n%0d port %0d: SUPERVISION_RX %0d, %0d supervision frames came in",
                      node,
                      port,
                      count,
                      expected
                      ));
  end
endtask

// Supervision frames one port sent, with their positions in its capture file.
function automatic void sup_sent_on(int node, int port,
                                    output rsp_model_pkg::rsp_model_frame frames[$],
                                    output int numbers[$], input bit [47:0] src = '0);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
  frames  = {};
  numbers = {};
  foreach (phy.received[i]) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(phy.received[i]);
    if (!rsp_model_pkg::model_is_supervision(frame)) continue;
    if (src != '0 && frame.src() != src) continue;
    frames.push_back(frame);
    numbers.push_back(i + 1);
  end
endfunction

// Each frame of the pair leaves this port once, in order, within `limit` of its tick.
task automatic sup_check_port(int node, int port, bit [15:0] seqs[$], realtime limit,
                              ref realtime worst, input bit [47:0] src = '0);
  rsp_model_pkg::rsp_model_sup model = sup_models[node];
  rsp_model_pkg::rsp_model_frame seen[$];
  int numbers[$];
  string lines[$];
  int next = 0;
  sup_sent_on(node, port, seen, numbers, src);
  foreach (model.frames[i]) begin
    rsp_model_pkg::rsp_model_sup_frame item = model.frames[i];
    rsp_model_pkg::rsp_model_frame expected;
    realtime delay;
    if (item.pair != model.pair_of(port)) continue;
    expected = model.on_wire(item, port, seqs[i]);
    if (next >= seen.size()) begin
      rsp_tb_env::check(1'b0, $sformatf(
                        "n%0d port %0d: supervision frame %0d of round %0d never left: %s",
                        node,
                        port,
                        item.count,
                        item.round,
                        expected.describe()
                        ));
      next++;
      continue;
    end
    delay = seen[next].sfd_time - item.tick;
    if (delay > worst) worst = delay;
    rsp_tb_env::check(seen[next].fcs_ok && seen[next].data == expected.data, $sformatf(
                      "n%0d port %0d: supervision frame %0d is %s, expected %s (%s)",
                      node,
                      port,
                      item.count,
                      seen[next].describe(),
                      expected.describe(),
                      diff_text(
                          seen[next].data, expected.data
                      )
                      ));
    rsp_tb_env::check(delay >= 0 && delay <= limit, $sformatf(
                      "n%0d port %0d: supervision frame %0d left %0.1f ns after its tick",
                      node,
                      port,
                      item.count,
                      delay / 1ns
                      ));
    rsp_model_pkg::model_sup_wire_expect_lines(expected, numbers[next], lines);
    next++;
  end
  rsp_tb_env::check(
      seen.size() <= next, $sformatf(
      "n%0d port %0d: %0d supervision frames sent, %0d expected", node, port, seen.size(), next));
  if (lines.size() > 0)
    rsp_model_pkg::model_append_expect_file(
        $sformatf("%s/n%0d_p%0d_out.expect", rsp_tb_env::run_dir, node, port), lines);
endtask

// The node's sequence counter in the order the frames took numbers, from `first`.
function automatic void sup_numbers(int node, bit [15:0] first, output bit [15:0] seqs[$]);
  bit [15:0] next = first;
  seqs = {};
  foreach (sup_models[node].frames[i]) seqs.push_back(next++);
endfunction

// RING OF FOUR
localparam int SUP_RING_ROUNDS = 3;
localparam int unsigned SUP_RING_INTERVAL_US = 12;
localparam realtime SUP_RING_LIMIT = 5us;

task automatic sup_ring_host_frame(int node, int pair);
  model_probe.host_send(node, ring_data_frame(
                        RING_GROUP, ring_node_addr(node), $urandom_range(200, 60)), pair);
endtask

task automatic test_sup_ring();
  realtime on[4];
  realtime off[4];
  realtime worst = 0;
  bit [5:0] to_host[4] = '{6'h3F, 6'h3F, 6'h03, 6'h00};
  if (!ring_four_ready()) return;
  ring_cable(4);
  ring_start(4);
  sup_clear_expectations();

  // Host frames ahead of supervision fix where each sequence counter starts
  for (int node = 0; node < 4; node++) begin
    sup_ring_host_frame(node, 0);
    sup_ring_host_frame(node, 1);
  end
  for (int node = 0; node < 4; node++) begin
    sup_configure(node, ring_node_addr(node), SUP_RING_INTERVAL_US, 8'($urandom), to_host[node]);
    model_board.nodes[node].sup_to_host = to_host[node];
  end
  ring_drain(2us);

  // Staggered starts, and a host frame halfway through every interval
  fork
    begin : all_nodes
      for (int node = 0; node < 4; node++) begin
        automatic int index = node;
        fork
          begin
            realtime interval = sup_models[index].interval();
            #(index * 3us);
            fork
              sup_run(index, 2'b11, SUP_RING_ROUNDS, on[index], off[index]);
              begin
                #(interval / 2);
                for (int round = 0; round < SUP_RING_ROUNDS; round++) begin
                  sup_ring_host_frame(index, round % 2);
                  #(interval);
                end
              end
            join
          end
        join_none
      end
      wait fork;
    end
  join
  ring_drain();

  for (int node = 0; node < 4; node++) begin
    sup_models[node].run(on[node], off[node]);
    sup_models[node].hand_to(model_board.nodes[node]);
  end
  model_probe.collect();
  model_board.check();
  model_probe.write_expectations(rsp_tb_env::run_dir);
  rsp_model_pkg::model_sup_write_expectations(model_board, rsp_tb_env::run_dir);
  rsp_tb_env::note(
      $sformatf(
      "model: %0d frames matched, %0d errors", model_board.matched_frames, model_board.errors));

  for (int node = 0; node < 4; node++) begin
    rsp_model_pkg::rsp_model_sup model = sup_models[node];
    rsp_axis_sink host = rsp_tb_env::host_rx(node);
    int from[int][int];
    int sender;
    int ingress_pair;

    // Own frames on every ring port, on time, three rounds on both pairs
    rsp_tb_env::check(
        model.sent(0) == SUP_RING_ROUNDS && model.sent(1) == SUP_RING_ROUNDS, $sformatf(
        "n%0d: the model expects %0d and %0d frames", node, model.sent(0), model.sent(1)));
    sup_check_counts(node);
    sup_check_rx_counts(node);
    for (int port = 0; port < NUM_RING; port++) begin
      rsp_model_pkg::rsp_model_frame seen[$];
      int numbers[$];
      sup_sent_on(node, port, seen, numbers, ring_node_addr(node));
      rsp_tb_env::check(seen.size() == SUP_RING_ROUNDS, $sformatf(
                        "n%0d port %0d sent %0d own supervision frames, expected %0d",
                        node,
                        port,
                        seen.size(),
                        SUP_RING_ROUNDS
                        ));
      foreach (seen[i]) begin
        int k = -1;
        foreach (model.frames[j]) begin
          if (model.frames[j].pair == port / 2 && model.frames[j].count == seen[i].get16(22)) k = j;
        end
        if (k < 0) begin
          rsp_tb_env::check(
              1'b0, $sformatf(
              "n%0d port %0d sent an unknown supervision frame %s", node, port, seen[i].describe()
              ));
          continue;
        end
        if (seen[i].sfd_time - model.frames[k].tick > worst)
          worst = seen[i].sfd_time - model.frames[k].tick;
        rsp_tb_env::check(
            seen[i].sfd_time >= model.frames[k].tick &&
                              seen[i].sfd_time - model.frames[k].tick <= SUP_RING_LIMIT,
            $sformatf(
            "n%0d port %0d: supervision frame %0d left %0.1f ns after its tick",
            node,
            port,
            model.frames[k].count,
            (seen[i].sfd_time - model.frames[k].tick) / 1ns
            ));
      end
    end

    // Every other node's frames reach the host once per pair whose ports let them
    foreach (host.packets[i]) begin
      rsp_model_pkg::rsp_model_frame frame = new();
      frame.data = host.packets[i].data;
      if (!rsp_model_pkg::model_is_supervision(frame)) continue;
      sender = int'(frame.src() - RING_NODE_BASE);
      ingress_pair = int'(host.packets[i].status[51:50]);
      from[sender][ingress_pair]++;
    end
    for (int other = 0; other < 4; other++) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        int got = from.exists(other) && from[other].exists(pair) ? from[other][pair] : 0;
        int want = (other != node && to_host[node][2*pair] && to_host[node][2*pair+1]) ?
            SUP_RING_ROUNDS : 0;
        rsp_tb_env::check(got == want, $sformatf(
                          "n%0d host got %0d supervision frames of n%0d on pair %0d, expected %0d",
                          node,
                          got,
                          other,
                          pair,
                          want
                          ));
      end
    end
  end
  $display("MEASURE sup_ring worst tick to SFD %0.1f ns", worst / 1ns);
  check_pcaps();
endtask

// PRP PAIR
localparam int SUP_PRP_ROUNDS = 3;

// LAN A between the ports 0 and LAN B between the ports 1 of two switches.
task automatic test_sup_prp_pair();
  realtime on[2];
  realtime off[2];
  realtime worst = 0;
  bit [1:0] pairs[2] = '{2'b11, 2'b01};
  if (rsp_tb_env::num_nodes < 2) begin
    rsp_tb_log::error("sup_prp_pair needs tb_top with NUM_NODES=2 or more");
    return;
  end
  for (int node = 0; node < 2; node++) begin
    rsp_tb_env::phy(node, 0).set_link(1'b1, 1 - node, 0);
    rsp_tb_env::phy(node, 1).set_link(1'b1, 1 - node, 1);
  end
  fork
    bring_up(0);
    bring_up(1);
  join
  for (int node = 0; node < 2; node++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      mode_e mode = (port == 0 || port == 1 || port == 4) ? MODE_PRP : MODE_HSR;
      set_port(node, port, port_ctrl(mode, 1'b1, port == 1 || port == 3), ring_node_addr(node));
    end
    commit_ports(node, 7'h7F);
  end
  sup_configure(0, ring_node_addr(0), 12, 8'h00, 6'h00);
  sup_configure(1, ring_node_addr(1), 14, 8'hA5, 6'h3F);
  sup_models[0].mode[0] = MODE_PRP;
  sup_models[1].mode[0] = MODE_PRP;
  sup_clear_expectations();

  fork
    sup_run(0, pairs[0], SUP_PRP_ROUNDS, on[0], off[0]);
    sup_run(1, pairs[1], SUP_PRP_ROUNDS, on[1], off[1]);
  join
  wait_quiet(0);
  wait_quiet(1);

  for (int node = 0; node < 2; node++) begin
    bit [15:0] seqs[$];
    sup_models[node].run(on[node], off[node]);
    sup_numbers(node, 16'd0, seqs);
    for (int port = 0; port < NUM_RING; port++) sup_check_port(node, port, seqs, 3us, worst);
    for (int port = 4; port < NUM_GMII; port++) begin
      rsp_tb_env::check(rsp_tb_env::phy(node, port).received.size() == 0, $sformatf(
                        "n%0d interlink %0d sent %0d frames",
                        node,
                        port,
                        rsp_tb_env::phy(
                            node, port
                        ).received.size()
                        ));
    end
    sup_check_counts(node);
    sup_check_rx_counts(node);
  end

  // Node 1 delivers each PRP frame of node 0 once without its trailer, node 0 delivers none
  begin
    rsp_axis_sink host = rsp_tb_env::host_rx(1);
    int next = 0;
    rsp_tb_env::check(
        rsp_tb_env::host_rx(0).packets.size() == 0, $sformatf(
        "n0 host got %0d frames with SUP_TO_HOST clear", rsp_tb_env::host_rx(0).packets.size()));
    foreach (sup_models[0].frames[i]) begin
      rsp_model_pkg::rsp_model_sup_frame item = sup_models[0].frames[i];
      if (item.pair != 0) continue;
      if (next < host.packets.size()) begin
        rsp_tb_env::check(
            host.packets[next].data == item.frame.data && host.packets[next].status[51:49] <= 3'd1,
            $sformatf(
            "n1 host frame %0d: %s, expected supervision frame %0d (%s)",
            next,
            host.packets[next].sprint(),
            item.count,
            diff_text(
                host.packets[next].data, item.frame.data
            )
            ));
      end
      next++;
    end
    rsp_tb_env::check(host.packets.size() == next, $sformatf(
                      "n1 host got %0d frames, expected %0d", host.packets.size(), next));
  end
  $display("MEASURE sup_prp_pair worst tick to SFD %0.1f ns", worst / 1ns);
  check_pcaps();
endtask

// REDBOX
localparam int unsigned SUP_REDBOX_INTERVAL_US = 20;

// Pair 0 an HSR-SAN RedBox, pair 1 an HSR-PRP RedBox on LAN B of PRP network 3.
task automatic sup_redbox_setup(int node);
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit in_pair0 = port == 0 || port == 1 || port == 4;
    bit in_pair1 = port == 2 || port == 3 || port == 5;
    mode_e mode = in_pair0 ? MODE_HSR_SAN : in_pair1 ? MODE_HSR_PRP : MODE_HSR;
    set_port(node, port, port_ctrl(
             mode, 1'b1, port == 1 || port == 3 || port == 5, port == 5 ? 3'd3 : 3'd0), NODE_ADDR);
  end
  commit_ports(node, 7'h7F);
endtask

// A frame from a node behind the interlink, which it learns and tags into the ring.
task automatic sup_learn(int node, int pair, bit [47:0] addr, ref int seq_count);
  rsp_frame frame = data_frame(PEER_ADDR, addr, 64);
  rsp_tb_env::phy(node, pair == 0 ? 4 : 5).send(frame);
  seq_count++;
  wait_quiet(node, 2000);
endtask

task automatic test_sup_redbox();
  rsp_model_pkg::rsp_model_sup model;
  bit [47:0] pair0_proxies[$];
  bit [47:0] pair1_proxies[$];
  bit [47:0] late_proxy;
  bit [15:0] seqs[$];
  int seq_count = 0;
  int late_seq = 0;
  realtime on;
  realtime off;
  realtime late_at;
  realtime clear_at;
  realtime start;
  realtime worst = 0;
  sup_clear_expectations();

  bring_up(0);
  sup_redbox_setup(0);
  sup_configure(0, NODE_ADDR, SUP_REDBOX_INTERVAL_US, 8'($urandom), 6'h3F);
  model = sup_models[0];
  model.mode[0] = MODE_HSR_SAN;
  model.mode[1] = MODE_HSR_PRP;

  // Proxy addresses in random sets, so that table order differs from learning order
  for (int i = 0; i < 3; i++)
    pair0_proxies.push_back(SAN_ADDR + 48'(i * 257 + $urandom_range(255)));
  for (int i = 0; i < 2; i++) pair1_proxies.push_back(SAN_ADDR + 48'h10_0000 + 48'(i * 13));
  late_proxy = SAN_ADDR + 48'h20_0001;
  foreach (pair0_proxies[i]) begin
    sup_learn(0, 0, pair0_proxies[i], seq_count);
    rsp_tb_env::check(model.learn(0, pair0_proxies[i]) >= 0, "proxy set full in the model");
  end
  foreach (pair1_proxies[i]) begin
    sup_learn(0, 1, pair1_proxies[i], seq_count);
    rsp_tb_env::check(model.learn(1, pair1_proxies[i]) >= 0, "proxy set full in the model");
  end

  // A fourth proxy node of pair 0 is learned after the first tick, and the entries of pair 1 are
  // removed after the second
  start = $realtime;
  fork
    sup_run(0, 2'b11, 4, on, off);
    begin
      #(model.interval() * 3 / 2);
      late_at = $realtime;
      sup_learn(0, 0, late_proxy, late_seq);
      #(start + model.interval() * 5 / 2 - $realtime);
      clear_at = $realtime;
      rsp_tb_env::apb(0).write_ok(REG_PROXY_CTRL, PROXY_CLEAR_PAIR1);
    end
  join
  wait_quiet(0);

  // The model's rounds follow the same changes of its table
  model.run(on, late_at);
  void'(model.learn(0, late_proxy));
  model.run(on, clear_at, model.rounds_until(on, late_at) + 1);
  model.clear_pair(1);
  model.run(on, off, model.rounds_until(on, clear_at) + 1);
  sup_numbers(0, 16'(seq_count), seqs);
  foreach (model.frames[i]) begin
    if (model.frames[i].tick > late_at) seqs[i] = seqs[i] + 16'd1;
  end
  begin
    int proxy_frames = 0;
    foreach (model.frames[i]) proxy_frames += model.frames[i].proxy;
    rsp_tb_env::check(proxy_frames == (3 + 2) + (4 + 2) + 4 + 4, $sformatf(
                      "the model expects %0d proxy frames", proxy_frames));
  end

  for (int port = 0; port < NUM_RING; port++) sup_check_port(0, port, seqs, 8us, worst);
  for (int port = 4; port < NUM_GMII; port++) begin
    rsp_model_pkg::rsp_model_frame seen[$];
    int numbers[$];
    sup_sent_on(0, port, seen, numbers);
    rsp_tb_env::check(seen.size() == 0, $sformatf(
                      "interlink %0d sent %0d supervision frames", port, seen.size()));
  end
  rsp_tb_env::check(rsp_tb_env::host_rx(0).packets.size() == 0, $sformatf(
                    "the host got %0d frames", rsp_tb_env::host_rx(0).packets.size()));
  sup_check_counts(0);
  $display("MEASURE sup_redbox worst tick to SFD %0.1f ns", worst / 1ns);
  check_pcaps();
endtask

// HOST FLOOD
localparam int SUP_FLOOD_ROUNDS = 6;
localparam int SUP_FLOOD_FRAMES = 18;
localparam int unsigned SUP_FLOOD_INTERVAL_US = 20;

// One maximum-size local frame on the wire (1,524 bytes tagged, FCS, preamble and gap), and the
// time from the tick to the queue.
localparam realtime SUP_FLOOD_LIMIT = 12_384ns + 1_500ns;

task automatic test_sup_host_flood();
  rsp_model_pkg::rsp_model_sup model;
  rsp_axis_source source = rsp_tb_env::host_tx(0);
  rsp_frame floods[$];
  bit [15:0] seqs[$];
  int starved = 0;
  realtime on;
  realtime off;
  realtime worst = 0;
  sup_clear_expectations();

  bring_up(0);
  setup_hsr(0, NODE_ADDR);
  rsp_tb_env::apb(0).write_ok(REG_HOST_QUOTA, 32'd40);
  sup_configure(0, NODE_ADDR, SUP_FLOOD_INTERVAL_US, 8'h00, 6'h3F);
  model = sup_models[0];

  // Maximum-size host frames to pair 0 as fast as the switch takes them
  source.gap_pct = 0;
  for (int i = 0; i < SUP_FLOOD_FRAMES; i++) begin
    rsp_frame frame = data_frame(GROUP_ADDR, NODE_ADDR, 1518);
    floods.push_back(frame);
    source.send(frame.data, 4'd0);
  end
  #2us;
  fork
    sup_run(0, 2'b11, SUP_FLOOD_ROUNDS, on, off);
    begin
      // The flood must still be waiting on s_axis at every tick
      #(model.interval() + 100ns);
      for (int round = 0; round < SUP_FLOOD_ROUNDS; round++) begin
        if (source.settled_queued() == 0) starved++;
        #(model.interval());
      end
    end
  join
  rsp_tb_env::check(starved == 0, $sformatf("the host flood had run dry at %0d ticks", starved));
  source.wait_idle(400us);
  wait_quiet(0);

  // Frames and ticks as the model gives them, numbers as the wire shows them
  model.run(on, off);
  foreach (model.frames[i]) begin
    rsp_model_pkg::rsp_model_frame seen[$];
    int numbers[$];
    int k = 0;
    sup_sent_on(0, 2 * model.frames[i].pair, seen, numbers);
    for (int j = 0; j < i; j++) k += model.frames[j].pair == model.frames[i].pair;
    seqs.push_back(k < seen.size() ? seen[k].hsr_seq() : 16'hFFFF);
  end
  for (int port = 0; port < NUM_RING; port++) begin
    sup_check_port(0, port, seqs, SUP_FLOOD_LIMIT, worst);
  end
  sup_check_counts(0);

  // Host and supervision frames share one counter: every number once on each ring port
  for (int pair = 0; pair < NUM_PAIRS; pair++) begin
    rsp_gmii_phy phy_a = rsp_tb_env::phy(0, 2 * pair);
    rsp_gmii_phy phy_b = rsp_tb_env::phy(0, 2 * pair + 1);
    rsp_tb_env::check(phy_a.received.size() == phy_b.received.size(), $sformatf(
                      "pair %0d: port A sent %0d frames, port B %0d",
                      pair,
                      phy_a.received.size(),
                      phy_b.received.size()
                      ));
  end
  begin
    int count[int];
    int number;
    int total = SUP_FLOOD_FRAMES + model.frames.size();
    int next_flood = 0;
    for (int port = 0; port < NUM_RING; port += 2) begin
      rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
      foreach (phy.received[i]) begin
        rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
            phy.received[i]
        );
        number = int'(frame.hsr_seq());
        count[number]++;
        if (port == 0 && !rsp_model_pkg::model_is_supervision(frame)) begin
          frame.strip_hsr_tag();
          rsp_tb_env::check(next_flood < floods.size() && frame.data == floods[next_flood].data,
                            $sformatf("port 0 host frame %0d differs", next_flood));
          next_flood++;
        end
      end
    end
    rsp_tb_env::check(next_flood == SUP_FLOOD_FRAMES, $sformatf(
                      "port 0 sent %0d host frames, expected %0d", next_flood, SUP_FLOOD_FRAMES));
    for (int number = 0; number < total; number++) begin
      rsp_tb_env::check(count.exists(number) && count[number] == 1, $sformatf(
                        "sequence number %0d used %0d times on ports 0 and 2",
                        number,
                        count.exists(
                            number
                        ) ? count[number] : 0
                        ));
    end
    rsp_tb_env::check(
        count.size() == total, $sformatf(
        "%0d sequence numbers on ports 0 and 2, expected 0 to %0d", count.size(), total - 1));
  end
  $display("MEASURE sup_host_flood worst tick to SFD %0.1f ns", worst / 1ns);
  check_pcaps();
endtask
