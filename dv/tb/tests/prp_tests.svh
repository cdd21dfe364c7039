// PRP SETUP
localparam bit [6:0] PAIR0_PORTS = 7'h13;

// Pair 0 in the given mode on LAN A (port 0) and LAN B (port 1), pair 1 an HSR node
task automatic set_pair0(int node, mode_e mode);
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit second = pair_of(port_t'(port)) && port != HOST_PORT;
    set_port(node, port, port_ctrl(
             second ? MODE_HSR : mode, 1'b1, port == 1 || port == 3, second ? 3'd2 : 3'd1),
             NODE_ADDR);
  end
endtask

task automatic setup_prp(int node);
  set_pair0(node, MODE_PRP);
  commit_ports(node, 7'h7F);
  read_set_indices(node);
endtask

// A frame from a PRP source with the trailer of one LAN
function automatic rsp_frame prp_frame(bytes_t bytes, bit [3:0] lan, bit [15:0] seq);
  rsp_frame frame = prp_sent(bytes, lan, seq);
  frame.gap = $urandom_range(12, 300);
  return frame;
endfunction

// A short frame padded to 54 bytes ahead of its trailer, as older senders do, 60 bytes long
function automatic rsp_frame prp_short_sent(bytes_t bytes, bit [3:0] lan, bit [15:0] seq);
  rsp_frame frame = new();
  frame.data = bytes;
  frame.pad(MIN_FRAME_BYTES - 6);
  frame.data = {frame.data, seq[15:8], seq[7:0], 8'h00, 8'h00, 8'h88, 8'hFB};
  frame.put16(frame.len() - 4, {lan, 12'(frame.len() - 14)});
  return frame;
endfunction

function automatic bytes_t prp_payload(bit [47:0] dst, int body);
  return rsp_frame::build_ipv4(dst, PEER_ADDR, body).data;
endfunction

// Host packets whose bytes match, with the ingress ports they came from
function automatic int host_copies(rsp_axis_sink host, bytes_t expected, ref int ports[$]);
  int count = 0;
  ports.delete();
  foreach (host.packets[i]) begin
    if (host_match(host.packets[i].data, expected)) begin
      count++;
      ports.push_back(host.packets[i].status[51:49]);
    end
  end
  return count;
endfunction

// Frames on a LAN port that did not come from the host
function automatic int foreign_frames(rsp_gmii_phy phy);
  int count = 0;
  foreach (phy.received[i]) if (phy.received[i].src() != NODE_ADDR) count++;
  return count;
endfunction

// PRP_BASIC
task automatic test_prp_basic();
  localparam int Frames = 30;
  localparam int HostFrames = 10;
  rsp_axis_sink          host = rsp_tb_env::host_rx(0);
  rsp_axis_source        source = rsp_tb_env::host_tx(0);
  rsp_gmii_phy           lan_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy           lan_b = rsp_tb_env::phy(0, 1);
  bytes_t                payload                         [$];
  int                    copies                          [$];
  bytes_t                plain                           [$];
  int                    plain_port                      [$];
  bytes_t                host_sent                       [$];
  counters_t             earlier                         [2];
  counters_t             later                           [2];
  rsp_frame              wrong;
  bytes_t                wrong_bytes;
  int                    both;
  int                    ports                           [$];
  bit             [15:0] first_seq;
  bit                    ok;

  bring_up(0);
  setup_prp(0);
  for (int port = 0; port < 2; port++) read_counters(0, port, earlier[port]);

  // Redundant frames, some copies missing on one LAN
  both = 0;
  for (int i = 0; i < Frames; i++) begin
    int       draw = $urandom_range(0, 9);
    int       body = i % 7 == 3 ? $urandom_range(1, 20) : $urandom_range(30, 600);
    bytes_t   bytes = prp_payload(i % 2 == 0 ? GROUP_ADDR : NODE_ADDR, body);
    int       which = draw < 2 ? 1 : draw < 4 ? 2 : 3;  // bit 0 LAN A, bit 1 LAN B
    rsp_frame copy_a = prp_frame(bytes, 4'hA, 16'h0100 + 16'(i));
    rsp_frame copy_b = prp_frame(bytes, 4'hB, 16'h0100 + 16'(i));
    if (i % 7 == 3 && i > 7) begin
      copy_a.data = prp_short_sent(bytes, 4'hA, 16'h0100 + 16'(i)).data;
      copy_b.data = prp_short_sent(bytes, 4'hB, 16'h0100 + 16'(i)).data;
    end
    if (which[0]) lan_a.send(copy_a);
    if (which[1]) lan_b.send(copy_b);
    if (which == 3) both++;
    payload.push_back(bytes);
    copies.push_back(which);
  end

  // Ordinary frames: no trailer, and a tail that fails the LSDU check
  for (int port = 0; port < 2; port++) begin
    rsp_frame frame = data_frame(GROUP_ADDR, PEER_ADDR, $urandom_range(60, 300));
    rsp_frame fake = rsp_frame::build_ipv4(GROUP_ADDR, PEER_ADDR, $urandom_range(60, 300));
    int       size;
    fake.add_prp_trailer(port == 0 ? 4'hA : 4'hB, 16'h0200 + 16'(port));
    size = fake.get16(fake.len() - 4) & 16'h0FFF;
    fake.put16(fake.len() - 4, {port == 0 ? 4'hA : 4'hB, 12'(size + 1 + port)});
    rsp_tb_env::phy(0, port).send(frame);
    rsp_tb_env::phy(0, port).send(fake);
    plain.push_back(frame.data);
    plain.push_back(fake.data);
    plain_port.push_back(port);
    plain_port.push_back(port);
  end

  // A LAN B trailer received on LAN A
  wrong_bytes = prp_payload(GROUP_ADDR, 80);
  wrong = prp_frame(wrong_bytes, 4'hB, 16'h0300);
  lan_a.send(wrong);

  lan_a.wait_idle(1_000_000);
  lan_b.wait_idle(1_000_000);
  host.wait_packets(Frames + plain.size() + 1, 200_000, ok);
  wait_quiet(0);

  // Each redundant frame once, trailer removed
  foreach (payload[i]) begin
    int count = host_copies(host, padded(payload[i]), ports);
    rsp_tb_env::check(count == 1, $sformatf(
                      "frame %0d (copies %0d) reached the host %0d times", i, copies[i], count));
    if (count == 1) begin
      rsp_tb_env::check(
          copies[i] == 3 || ports[0] == copies[i] - 1, $sformatf(
          "frame %0d sent on port %0d only came from port %0d", i, copies[i] - 1, ports[0]));
    end
  end
  foreach (plain[i]) begin
    int count = host_copies(host, plain[i], ports);
    rsp_tb_env::check(
        count == 1 && ports[0] == plain_port[i], $sformatf(
        "ordinary frame %0d on port %0d reached the host %0d times", i, plain_port[i], count));
  end
  rsp_tb_env::check(host_copies(host, padded(wrong_bytes), ports) == 1,
                    "LAN B copy on LAN A did not reach the host once");
  foreach (host.packets[i]) begin
    int port = host.packets[i].status[51:49];
    check_status($sformatf("host frame %0d", i), host.packets[i], port, active_set(port));
  end
  rsp_tb_env::check(
      host.packets.size() == Frames + plain.size() + 1, $sformatf(
      "host got %0d frames, expected %0d", host.packets.size(), Frames + plain.size() + 1));
  rsp_tb_env::check(host.protocol_errors == 0, "m_axis broke the AXI4-Stream rules");

  // Nothing crosses between the LANs
  for (int port = 0; port < NUM_GMII; port++) begin
    rsp_tb_env::check(
        rsp_tb_env::phy(0, port).received.size() == 0, $sformatf(
        "port %0d sent %0d frames of LAN traffic", port, rsp_tb_env::phy(0, port).received.size()));
  end

  for (int port = 0; port < 2; port++) read_counters(0, port, later[port]);
  check_delta("wrong LAN", 0, earlier[0], later[0], CNT_WRONG_LAN, 1);
  check_delta("wrong LAN", 1, earlier[1], later[1], CNT_WRONG_LAN, 0);
  rsp_tb_env::check(delta(earlier[0], later[0], CNT_DUPLICATE) + delta(
                    earlier[1], later[1], CNT_DUPLICATE) == both, $sformatf(
                    "DUPLICATE moved by %0d and %0d for %0d second copies",
                    delta(
                        earlier[0], later[0], CNT_DUPLICATE
                    ),
                    delta(
                        earlier[1], later[1], CNT_DUPLICATE
                    ),
                    both
                    ));

  // Host frames leave on both LANs with one sequence number
  for (int i = 0; i < HostFrames; i++) begin
    bytes_t bytes = rsp_frame::build_ipv4(
        GROUP_ADDR, NODE_ADDR, i % 4 == 1 ? $urandom_range(4, 20) : $urandom_range(4, 500)
    ).data;
    source.send(bytes, 4'd0);
    host_sent.push_back(bytes);
  end
  source.wait_idle(400_000);
  wait_quiet(0);

  first_seq = 16'h0;
  if (lan_a.received.size() > 0) first_seq = lan_a.received[0].get16(lan_a.received[0].len() - 6);
  rsp_tb_env::check(first_seq == 16'h0, $sformatf(
                    "first host frame after reset has sequence number %0d", first_seq));
  for (int port = 0; port < 2; port++) begin
    rsp_gmii_phy       phy = rsp_tb_env::phy(0, port);
    bit          [3:0] lan = port == 0 ? 4'hA : 4'hB;
    int                fd = open_expect(port);
    rsp_tb_env::check(
        phy.received.size() == HostFrames, $sformatf(
        "port %0d sent %0d frames, expected %0d", port, phy.received.size(), HostFrames));
    foreach (host_sent[i]) begin
      bit [15:0] seq = first_seq + 16'(i);
      rsp_frame expected = prp_sent(host_sent[i], lan, seq);
      if (i < phy.received.size()) begin
        rsp_frame seen = phy.received[i];
        string    text = diff_text(seen.data, expected.data);
        rsp_tb_env::check(seen.fcs_ok && seen.data == expected.data, $sformatf(
                          "port %0d host frame %0d (fcs ok %0d): %s", port, i, seen.fcs_ok, text));
      end
      expect_prp(fd, i + 1, expected, lan, seq);
    end
    $fclose(fd);
  end
  rsp_tb_env::check(rsp_tb_env::phy(0, 4).received.size() == 0,
                    "the disabled interlink of pair 0 sent frames");
  check_pcaps();
endtask

// PRP_HOST_STALLED
// With the host stalled and a queue limit of four, copies arrive on both LANs. Frames whose
// LAN B copy is held back until the host has drained must then reach it exactly once.
task automatic test_prp_host_stalled();
  localparam int Frames = 16;
  localparam int BothStalled = 6;
  localparam int Limit = 4;
  rsp_axis_sink host = rsp_tb_env::host_rx(0);
  rsp_gmii_phy  lan_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy  lan_b = rsp_tb_env::phy(0, 1);
  rsp_frame     copy_b                        [Frames];
  bytes_t       payload                       [Frames];
  counters_t    earlier                       [     2];
  counters_t    later                         [     2];
  int           delivered_a;
  int           undelivered_early;
  int           refused_a;
  int           refused_b;
  int           from_b;
  int           ports                         [     $];
  bit           ok;

  bring_up(0);
  setup_prp(0);
  rsp_tb_env::apb(0).write_ok(REG_RING_LIMIT, Limit);
  rsp_tb_env::apb(0).write_ok(REG_LOCAL_LIMIT, Limit);
  for (int port = 0; port < 2; port++) read_counters(0, port, earlier[port]);
  host.ready_pct = 0;

  // LAN B trails LAN A by a random skew under one frame time
  for (int i = 0; i < Frames; i++) begin
    rsp_frame copy_a;
    payload[i] = prp_payload(i % 3 == 0 ? NODE_ADDR : GROUP_ADDR, $urandom_range(100, 200));
    copy_a = prp_frame(payload[i], 4'hA, 16'h0700 + 16'(i));
    copy_b[i] = prp_frame(payload[i], 4'hB, 16'h0700 + 16'(i));
    copy_a.gap = 40;
    copy_b[i].gap = 40;
    lan_a.send(copy_a);
  end
  rsp_tb_env::node(0).cycles($urandom_range(40, 300));
  for (int i = 0; i < BothStalled; i++) lan_b.send(copy_b[i]);
  lan_a.wait_idle(200_000);
  lan_b.wait_idle(200_000);
  wait_quiet(0);

  host.ready_pct = 100;
  host.wait_packets(Limit, 100_000, ok);
  wait_quiet(0);
  delivered_a = host.packets.size();
  rsp_tb_env::note($sformatf("%0d frames reached the host through the stall", delivered_a));
  rsp_tb_env::check(delivered_a >= Limit && delivered_a <= Limit + 1, $sformatf(
                    "host got %0d frames through a queue limit of %0d", delivered_a, Limit));

  for (int i = BothStalled; i < Frames; i++) lan_b.send(copy_b[i]);
  lan_b.wait_idle(200_000);
  wait_quiet(0);

  // Once drained, every frame whose LAN B copy came later is there once
  undelivered_early = 0;
  refused_a = 0;
  from_b = 0;
  for (int i = 0; i < Frames; i++) begin
    int count = host_copies(host, payload[i], ports);
    if (i < BothStalled) begin
      rsp_tb_env::check(count <= 1, $sformatf("frame %0d reached the host %0d times", i, count));
      undelivered_early += count == 0;
    end else begin
      rsp_tb_env::check(count == 1, $sformatf("frame %0d reached the host %0d times", i, count));
    end
    if (count == 0 || ports[0] != 0) refused_a++;
    if (count > 0 && ports[0] == 1) from_b++;
  end
  foreach (host.packets[i]) begin
    int port = host.packets[i].status[51:49];
    check_status($sformatf("host frame %0d", i), host.packets[i], port, active_set(port));
  end
  rsp_tb_env::check(host.protocol_errors == 0, "m_axis broke the AXI4-Stream rules");

  rsp_tb_env::note(
      $sformatf(
      "%0d of %0d frames with both copies in the stall were lost", undelivered_early, BothStalled));

  // Each copy not delivered was refused for credit or by the table, at its own port
  for (int port = 0; port < 2; port++) read_counters(0, port, later[port]);
  refused_b = Frames - from_b;
  check_delta("LAN A copies refused", 0, earlier[0], later[0], CNT_DROP_CREDIT, refused_a);
  check_delta("LAN A copies discarded", 0, earlier[0], later[0], CNT_DUPLICATE, 0);
  rsp_tb_env::check(delta(earlier[1], later[1], CNT_DROP_CREDIT) + delta(
                    earlier[1], later[1], CNT_DUPLICATE) == refused_b, $sformatf(
                    "port 1 DROP_CREDIT %0d and DUPLICATE %0d for %0d copies not delivered",
                    delta(
                        earlier[1], later[1], CNT_DROP_CREDIT
                    ),
                    delta(
                        earlier[1], later[1], CNT_DUPLICATE
                    ),
                    refused_b
                    ));
  rsp_tb_env::check(foreign_frames(lan_a) == 0 && foreign_frames(lan_b) == 0,
                    "LAN traffic was forwarded to the other LAN");
endtask

// PRP_COMMIT_END
// Pair 0 turns from HSR node to PRP node while a tagged frame ends on port 0. Its copy on
// port 1 is still arriving, so port 1 commits only after that copy and must discard it.
task automatic wait_commit_done(int node, bit [6:0] mask, int max_cycles = 40_000);
  rsp_node              sw = rsp_tb_env::node(node);
  rsp_apb_master        apb = rsp_tb_env::apb(node);
  longint               start = sw.cycle_count;
  bit            [31:0] pending;
  bit            [31:0] status;
  do begin
    apb.read_ok(REG_COMMIT, pending);
    apb.read_ok(REG_STATUS, status);
  end while (((pending[6:0] & mask) != 0 || status[STATUS_SWEEP_BUSY]) &&
             sw.cycle_count - start < max_cycles);
  rsp_tb_env::check((pending[6:0] & mask) == 0 && !status[STATUS_SWEEP_BUSY], $sformatf(
                    "commit of 0x%02x not done after %0d cycles", mask, max_cycles));
endtask

task automatic test_prp_commit_end();
  localparam int Steps = 53;
  localparam int Length = 300;
  localparam realtime CorePeriod = 2.5ns;
  rsp_node              sw = rsp_tb_env::node(0);
  rsp_apb_master        apb = rsp_tb_env::apb(0);
  rsp_axis_sink         host = rsp_tb_env::host_rx(0);
  rsp_gmii_phy          lan_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy          lan_b = rsp_tb_env::phy(0, 1);
  bit            [31:0] value;
  realtime              offset_min = 1e9;
  realtime              offset_max = -1e9;
  int                   ports                         [$];
  bit                   ok;

  bring_up(0);
  set_pair0(0, MODE_HSR);
  commit_ports(0, 7'h7F);

  for (int step = 0; step < Steps; step++) begin
    rsp_frame copy_a = tagged_frame(GROUP_ADDR, PEER_ADDR, Length, 16'h0900 + 16'(step), 4'h2);
    rsp_frame copy_b = copy_a.copy();
    rsp_frame after_a;
    bytes_t   after_bytes;
    bytes_t   expected = untagged(copy_a);
    int       first_packet = host.packets.size();
    int       count;
    int       old_set;
    realtime  start;
    realtime  line_end;
    realtime  offset;

    read_set_indices(0);
    old_set = active_set(0);
    set_pair0(0, MODE_PRP);

    // COMMIT lands from 12 cycles before the last byte on the line to 40 after it, one cycle
    // per step. A write before the end takes effect at the boundary of this very frame.
    copy_b.put16(14, {4'h3, copy_a.get16(14) & 16'h0FFF});
    lan_a.send(copy_a);
    @(posedge lan_a.vif.line_dv);
    start = $realtime;
    line_end = start + (copy_a.preamble + 1 + Length + 4) * 8ns;
    sw.cycles(80);
    lan_b.send(copy_b);
    while ($realtime < line_end + (step - 12) * CorePeriod - 3 * CorePeriod) sw.cycles(1);
    apb.write_ok(REG_COMMIT, {25'h0, PAIR0_PORTS});
    offset = apb.last_done - line_end;
    rsp_tb_env::check(lan_b.settled_sending(), $sformatf("step %0d: copy on port 1 ended early", step));
    if (offset < offset_min) offset_min = offset;
    if (offset > offset_max) offset_max = offset;
    wait_commit_done(0, PAIR0_PORTS);
    lan_b.wait_idle(100_000);

    // The new set takes PRP frames
    after_bytes = prp_payload(GROUP_ADDR, 100);
    after_a = prp_frame(after_bytes, 4'hA, 16'h0A00 + 16'(step));
    lan_a.send(after_a);
    lan_b.send(prp_frame(after_bytes, 4'hB, 16'h0A00 + 16'(step)));
    lan_b.wait_idle(100_000);
    host.wait_packets(first_packet + 2, 50_000, ok);
    wait_quiet(0);

    count = 0;
    for (int i = first_packet; i < host.packets.size(); i++) begin
      if (host_match(host.packets[i].data, expected)) begin
        count++;
        rsp_tb_env::check(
            host.packets[i].status[51:49] == 3'd0 && host.packets[i].status[60] == old_set,
            $sformatf(
            "step %0d: frame came from port %0d under set %0d, not port 0 under set %0d",
            step,
            host.packets[i].status[51:49],
            host.packets[i].status[60],
            old_set
            ));
      end
    end
    rsp_tb_env::check(count == 1, $sformatf(
                      "step %0d (commit %0.1f ns after the last byte): tagged frame reached the host %0d times untagged",
                      step,
                      offset,
                      count
                      ));
    for (int i = first_packet; i < host.packets.size(); i++) begin
      rsp_tb_env::check(!host_match(host.packets[i].data, copy_a.data) && !host_match(
                        host.packets[i].data, copy_b.data), $sformatf(
                        "step %0d: host got the frame with its tag", step));
    end
    count = host_copies(host, after_bytes, ports);
    rsp_tb_env::check(count == 1, $sformatf(
                      "step %0d: PRP frame after the commit reached the host %0d times", step, count
                      ));
    rsp_tb_env::check(
        host.packets.size() == first_packet + 2, $sformatf(
        "step %0d: host got %0d frames, expected 2", step, host.packets.size() - first_packet));
    apb.read_ok(port_reg(0, REG_ACTIVE_CTRL), value);
    rsp_tb_env::check(value[6:4] == 3'(MODE_PRP), $sformatf(
                      "step %0d: port 0 active mode %0d", step, value[6:4]));

    // Back to HSR for the next step
    set_pair0(0, MODE_HSR);
    commit_ports(0, PAIR0_PORTS);
  end
  rsp_tb_env::note($sformatf(
                   "COMMIT completed from %0.1f to %0.1f ns after the last byte on the line",
                   offset_min,
                   offset_max
                   ));
endtask
