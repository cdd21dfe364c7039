// QUADBOX COPIES THAT COME BACK
// One QuadBox with a PHY model on each ring port. A copy "back round ring 2" is the copy the box
// sent out of port 2, sent into port 3 as the next node of ring 2 would pass it on.
localparam int QB_RETURN_BYTES = 1400;
localparam realtime QB_RETURN_AFTER = 3us;  // from the first copy's start to the second's
localparam int QB_PARK_BYTES = 1500;
localparam int QB_PARK_SHORT = 200;

task automatic qb_return_setup();
  bring_up(0);
  set_quadbox(0);
  commit_ports(0, 7'h7F);
endtask

// Good and errored copies a port sent since its last clear, against the expected good frames in
// order and the number of errored ones
function automatic void qb_check_port(string label, int port, bytes_t good[$], int errored);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
  bytes_t      seen                           [$];
  int          bad = 0;
  foreach (phy.received[i]) begin
    if (phy.received[i].fcs_ok) seen.push_back(phy.received[i].data);
    else bad++;
  end
  rsp_tb_env::check(seen.size() == good.size() && bad == errored, $sformatf(
                    "%s: port %0d sent %0d good and %0d errored frames, expected %0d and %0d",
                    label,
                    port,
                    seen.size(),
                    bad,
                    good.size(),
                    errored
                    ));
  foreach (good[i]) begin
    if (i < seen.size())
      rsp_tb_env::check(
          seen[i] == good[i], $sformatf(
          "%s: port %0d good frame %0d: %s", label, port, i, diff_text(seen[i], good[i])));
  end
endfunction

function automatic void qb_check_host(string label, bytes_t good[$]);
  rsp_axis_sink host = rsp_tb_env::host_rx(0);
  rsp_tb_env::check(host.packets.size() == good.size(), $sformatf(
                    "%s: host got %0d frames, expected %0d", label, host.packets.size(), good.size()
                    ));
  foreach (good[i]) begin
    if (i < host.packets.size())
      rsp_tb_env::check(host.packets[i].data == good[i], $sformatf(
                        "%s: host frame %0d: %s", label, i, diff_text(host.packets[i].data, good[i])
                        ));
  end
endfunction

// The first copy starts on port 0, and the copy back round ring 2 starts on port 3 while the
// first is still being received.
task automatic qb_return_overlap(rsp_frame first, rsp_frame second);
  rsp_gmii_phy ring_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy ring_d = rsp_tb_env::phy(0, 3);
  realtime     first_end;
  ring_a.send(first);
  #(QB_RETURN_AFTER);
  ring_d.send(second);
  wait_quiet(0);
  first_end = ring_a.delivered[0].sfd_time + (first.len() + FCS_BYTES) * 8ns;
  rsp_tb_env::check(
      ring_a.delivered.size() == 1 && ring_d.delivered.size() == 1 &&
                    ring_d.delivered[0].sfd_time < first_end,
      $sformatf(
      "the copy back round ring 2 did not start while the first was received (SFD %0.1f ns, first ends %0.1f ns)",
      ring_d.delivered.size() ? ring_d.delivered[0].sfd_time : 0.0,
      first_end
      ));
endtask

// A PTP frame into port 0, then the copy that left port 2 into port 3 once the first has left
task automatic qb_return_ptp(string label, rsp_frame frame, rsp_frame follow_up = null);
  rsp_gmii_phy ring_c = rsp_tb_env::phy(0, 2);
  rsp_frame    back;
  clear_all_ports(0);
  rsp_tb_env::phy(0, 0).send(frame);
  if (follow_up != null) rsp_tb_env::phy(0, 0).send(follow_up);
  wait_quiet(0);
  for (int port = 1; port < NUM_RING; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    rsp_tb_env::check(phy.received.size() == 1 && phy.received[0].fcs_ok, $sformatf(
                      "%s: port %0d sent %0d frames, expected 1", label, port, phy.received.size()
                      ));
  end
  check_sent(label, 0, '{});
  if (ring_c.received.size() == 0) return;
  back = ring_c.received[0].copy();
  clear_all_ports(0);
  rsp_tb_env::phy(0, 3).send(back);
  wait_quiet(0);
  for (int port = 0; port < NUM_GMII; port++) check_sent({label, " back round ring 2"}, port, '{});
endtask

// QUADBOX_RETURN
task automatic test_quadbox_return();
  rsp_frame                      frame;
  rsp_frame                      corrupt;
  rsp_frame                      sync;
  rsp_frame                      follow_up;
  rsp_model_pkg::rsp_model_frame announce;
  rsp_frame                      announce_tagged = new();
  counters_t                     earlier;
  counters_t                     later;
  qb_return_setup();

  // Good first copy: the second is held for port 0 and dropped there at the first's good end.
  // Ports 1 to 3 have the first copy by cut-through, and the host gets the frame once.
  clear_all_ports(0);
  frame = tagged_frame(GROUP_ADDR, PEER_ADDR, QB_RETURN_BYTES, 16'h0100, 4'h0);
  qb_return_overlap(frame, frame.copy());
  qb_check_port("good first copy", 0, '{}, 0);
  for (int port = 1; port < NUM_RING; port++)
    qb_check_port("good first copy", port, '{frame.data}, 0);
  qb_check_host("good first copy", '{untagged(frame)});

  // Errored first copy: its cut-through copies end errored, and the good second copy goes to
  // ports 0 to 2 at its own good end, never back to port 3 that it came from.
  clear_all_ports(0);
  read_counters(0, 0, earlier);
  frame = tagged_frame(GROUP_ADDR, PEER_ADDR, QB_RETURN_BYTES, 16'h0101, 4'h0);
  corrupt = frame.copy();
  corrupt.fcs_bad = 1'b1;
  qb_return_overlap(corrupt, frame.copy());
  read_counters(0, 0, later);
  qb_check_port("errored first copy", 0, '{frame.data}, 0);
  qb_check_port("errored first copy", 1, '{frame.data}, 1);
  qb_check_port("errored first copy", 2, '{frame.data}, 1);
  qb_check_port("errored first copy", 3, '{}, 1);
  qb_check_host("errored first copy", '{untagged(frame)});
  check_delta("errored first copy", 0, earlier, later, CNT_ERRORED, 1);

  // Sync and Announce never go back into the ring they came from
  sync = quadbox_ptp(4'h0, 1'b0, 16'h0020, 64'h0000_0000_0400_0000, 80'h0000_6000_0002_0000_0000,
                     4'h0);
  qb_return_ptp("one-step Sync", sync);
  announce = rsp_model_pkg::model_make_announce(
      PEER_ADDR,
      16'h0021,
      rsp_model_pkg::model_dataset(
          8'd100, {PEER_ADDR[47:24], 16'hFFFE, PEER_ADDR[23:0]})
  );
  announce.insert_hsr_tag(4'h0, 16'h0021);
  announce_tagged.data = announce.data;
  qb_return_ptp("Announce", announce_tagged);

  // A two-step Sync marks its port at its release, and its one-step copies stay out of ring 1
  // when they come back round ring 2.
  sync = quadbox_ptp(4'h0, 1'b1, 16'h0023, 64'h0000_0000_0100_0000, '0, 4'h0);
  follow_up = quadbox_ptp(4'h8, 1'b0, 16'h0023, 64'h0000_0000_0200_0000,
                          80'h0000_6000_0003_0000_0000, 4'h0);
  qb_return_ptp("two-step Sync", sync, follow_up);

  for (int port = 0; port < NUM_RING; port++) begin
    longint drops;
    ring_counter(0, port, CNT_DROP_CREDIT, drops);
    rsp_tb_env::check(drops == 0, $sformatf("port %0d: DROP_CREDIT %0d", port, drops));
  end
endtask

// QUADBOX_PARK
// The worst case of waiting decisions: a long copy holds every ring port from its header, and
// shorter copies of the same key start on the three other ring ports after it and end before it.
// Each of the three decisions waits for the long copy's end at once. When the long copy ends good
// its ports keep it and the waiting ones are dropped. When it ends errored, only its own ingress
// port is still open, and exactly one short copy goes there. The host gets the first good end.
task automatic qb_park_trial(int long_port, bit long_good, int trial);
  string label = $sformatf("long copy on port %0d, %s", long_port, long_good ? "good" : "errored");
  rsp_frame long_copy = tagged_frame(
      GROUP_ADDR, PEER_ADDR, QB_PARK_BYTES, 16'(16'h0200 + trial), 4'(long_port % 2)
  );
  rsp_frame short_copy = tagged_frame(
      GROUP_ADDR, PEER_ADDR, QB_PARK_SHORT, 16'(16'h0200 + trial), 4'h1
  );
  rsp_gmii_phy long_phy;
  realtime long_end;
  clear_all_ports(0);
  long_copy.fcs_bad = !long_good;
  rsp_tb_env::phy(0, long_port).send(long_copy);
  for (int step = 1; step < NUM_RING; step++) begin
    int port = (long_port + step) % NUM_RING;
    #(600ns + trial * 40ns);
    rsp_tb_env::phy(0, port).send(short_copy.copy());
  end
  wait_quiet(0);

  // Every short copy must have ended before the long one
  long_phy = rsp_tb_env::phy(0, long_port);
  long_end = long_phy.delivered[0].sfd_time + (long_copy.len() + FCS_BYTES) * 8ns;
  for (int port = 0; port < NUM_RING; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    if (port == long_port) continue;
    rsp_tb_env::check(
        phy.delivered.size() == 1 && phy.delivered[0].sfd_time +
                      (short_copy.len() + FCS_BYTES) * 8ns < long_end,
        $sformatf("%s: the short copy on port %0d did not end before the long one", label, port));
  end

  for (int port = 0; port < NUM_RING; port++) begin
    if (port == long_port) qb_check_port(label, port, long_good ? '{} : '{short_copy.data}, 0);
    else qb_check_port(label, port, long_good ? '{long_copy.data} : '{}, long_good ? 0 : 1);
  end
  qb_check_host(label, '{untagged(short_copy)});
endtask

task automatic test_quadbox_park();
  int trial = 0;
  qb_return_setup();
  for (int long_port = 0; long_port < NUM_RING; long_port++) begin
    qb_park_trial(long_port, 1'b1, trial++);
    qb_park_trial(long_port, 1'b0, trial++);
  end
  for (int port = 0; port < NUM_RING; port++) begin
    longint drops;
    ring_counter(0, port, CNT_DROP_CREDIT, drops);
    rsp_tb_env::check(drops == 0, $sformatf("port %0d: DROP_CREDIT %0d", port, drops));
  end
endtask

// QUADBOX_HOST_BOTH
// A host frame for either pair leaves all four ring ports with one sequence number and the path
// of each port. A port taken out is skipped, and one whose pair is not a QuadBox pair is never
// sent a frame of the other pair.
task automatic test_quadbox_host_both();
  rsp_axis_source        source = rsp_tb_env::host_tx(0);
  rsp_frame              frame;
  bit             [15:0] seq = 0;
  qb_return_setup();

  for (int pair = 0; pair < NUM_PAIRS; pair++) begin
    clear_all_ports(0);
    frame = data_frame(GROUP_ADDR, NODE_ADDR, 80 + 40 * pair);
    source.send(frame.data, 4'(pair));
    wait_quiet(0);
    for (int port = 0; port < NUM_RING; port++)
    check_sent($sformatf("host to pair %0d", pair), port, '{tag_bytes(frame, 4'(port % 2), seq)});
    seq++;
  end

  // Port 3 out of service
  set_port(0, 3, port_ctrl(MODE_QUADBOX, 1'b1, 1'b1) & ~CTRL_ENABLE, NODE_ADDR);
  commit_ports(0, 7'h08);
  clear_all_ports(0);
  frame = data_frame(GROUP_ADDR, NODE_ADDR, 150);
  source.send(frame.data, 4'd0);
  wait_quiet(0);
  for (int port = 0; port < 3; port++)
    check_sent("port 3 out", port, '{tag_bytes(frame, 4'(port % 2), seq)});
  check_sent("port 3 out", 3, '{});
  seq++;

  // Pair 1 back to HSR node mode: a pair 0 frame stays in ring 1, and a pair 1 frame is an HSR
  // node frame of ring 2 alone.
  set_port(0, 2, port_ctrl(MODE_HSR, 1'b1, 1'b0), NODE_ADDR);
  set_port(0, 3, port_ctrl(MODE_HSR, 1'b1, 1'b1), NODE_ADDR);
  commit_ports(0, 7'h0C);
  for (int pair = 0; pair < NUM_PAIRS; pair++) begin
    clear_all_ports(0);
    frame = data_frame(GROUP_ADDR, NODE_ADDR, 100);
    source.send(frame.data, 4'(pair));
    wait_quiet(0);
    for (int port = 0; port < NUM_RING; port++)
    check_sent($sformatf("pair 1 HSR node, host to pair %0d", pair), port, port / 2 == pair ?
               '{tag_bytes(frame, 4'(port % 2), seq)} : '{});
    seq++;
  end
endtask
