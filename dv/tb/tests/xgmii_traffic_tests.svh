// ADDRESSES
localparam bit [47:0] XG_SAN_BASE = 48'h0015_4E00_0C00;  // nodes behind the interlink of pair 0
localparam bit [47:0] XG_SAN1_BASE = 48'h0015_4E00_0C80;  // nodes behind the interlink of pair 1
localparam bit [47:0] XG_FOREIGN = 48'h0015_4E00_0D00;  // ring nodes and unknown unicast
localparam int XG_SANS = 8;

// MATCHING
// Frames seen on one egress against the frames each source sent there. Copies from one source
// keep their order, and sources may interleave.
class xg_expect;
  string  label;
  bytes_t frames[int][$];  // by source
  int     next[int];
  int     unexpected;
  string  first_unexpected;
  int     missing;
  string  first_missing;

  function new(string label);
    this.label = label;
  endfunction

  function void add(int source, bytes_t bytes);
    frames[source].push_back(bytes);
    if (!next.exists(source)) next[source] = 0;
  endfunction

  function int total();
    int count = 0;
    foreach (frames[s]) count += frames[s].size();
    return count;
  endfunction

  // A frame further down a source's list passes over the ones before it, which count missing
  function void see(bytes_t bytes);
    foreach (frames[s]) begin
      if (next[s] < frames[s].size() && frames[s][next[s]] == bytes) begin
        next[s]++;
        return;
      end
    end
    foreach (frames[s]) begin
      for (int i = next[s] + 1; i < frames[s].size(); i++) begin
        if (frames[s][i] != bytes) continue;
        for (int j = next[s]; j < i; j++) begin
          missing++;
          if (first_missing == "") first_missing = bytes_text(frames[s][j], 24);
        end
        next[s] = i + 1;
        return;
      end
    end
    unexpected++;
    if (first_unexpected == "") first_unexpected = bytes_text(bytes, 24);
  endfunction

  function void check();
    rsp_tb_env::check(missing == 0, $sformatf("%s: %0d frames missing, first %s", label, missing,
                                              first_missing));
    rsp_tb_env::check(unexpected == 0, $sformatf("%s: %0d frames unexpected or out of order, first %s",
                                                 label, unexpected, first_unexpected));
    foreach (frames[s]) begin
      rsp_tb_env::check(next[s] == frames[s].size(), $sformatf(
                        "%s: %0d of %0d frames from source %0d came to their turn", label,
                        next[s], frames[s].size(), s));
    end
  endfunction
endclass

// Bytes of a ring copy without its tag, and the tag's sequence number and path
function automatic bytes_t xg_strip_tag(bytes_t bytes, output bit [15:0] seq,
                                        output bit [3:0] path);
  rsp_frame frame = new();
  int at;
  frame.data = bytes;
  at = frame.type_offset();
  if (frame.get16(at) != 16'h892F) begin
    seq  = '0;
    path = 4'hF;
    return bytes;
  end
  path = frame.data[at+2][7:4];
  seq  = frame.get16(at + 4);
  frame.data = {frame.data[0:at-1], frame.data[at+6:$]};
  return frame.data;
endfunction

// Checks the frames a GMII ring port sent: good FCS, the given path, one number per frame and
// the same number on both ring ports. Matches them without their tags.
function automatic void xg_check_ring(string label, int node, int port, bit [3:0] path,
                                      xg_expect wanted, ref int seq_of[string]);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
  foreach (phy.received[i]) begin
    bit [15:0] seq;
    bit [ 3:0] seen_path;
    bytes_t    plain = xg_strip_tag(phy.received[i].data, seq, seen_path);
    string     key = frame_key(plain);
    rsp_tb_env::check(phy.received[i].fcs_ok && seen_path == path, $sformatf(
                      "%s: port %0d frame %0d fcs_ok %0d path %0d", label, port, i,
                      phy.received[i].fcs_ok, seen_path));
    if (seq_of.exists(key))
      rsp_tb_env::check(seq_of[key] == int'(seq), $sformatf(
                        "%s: port %0d frame %0d has number %0d, its other copy %0d", label, port,
                        i, seq, seq_of[key]));
    else seq_of[key] = seq;
    wanted.see(plain);
  end
  wanted.check();
endfunction

// Every frame the XGMII model saw from the switch, whole, well formed and with good FCS
function automatic void xg_check_transmit(string label, int node, xg_expect wanted);
  rsp_xgmii_phy phy = rsp_tb_env::xphy(node);
  foreach (phy.received[i]) begin
    rsp_frame frame = phy.received[i];
    rsp_tb_env::check(frame.fcs_ok && !frame.cut && frame.preamble == 7 &&
                      frame.sfd_lane == (frame.lane + 7) % 8, $sformatf(
                      "%s: XGMII frame %0d fcs_ok %0d cut %0d preamble %0d start lane %0d SFD lane %0d",
                      label, i, frame.fcs_ok, frame.cut, frame.preamble, frame.lane,
                      frame.sfd_lane));
    if (wanted != null) wanted.see(frame.data);
  end
  if (wanted != null) wanted.check();
  rsp_tb_env::check(phy.violations[1] == 0, $sformatf("%s: %0d XGMII transmit violations, first %s",
                                                      label, phy.violations[1],
                                                      phy.violation_text[1]));
  if (phy.gap_count[1] > 0)
    rsp_tb_env::check(phy.gap_min[1] >= 9 && phy.unknown_words[1] == 0, $sformatf(
                      "%s: XGMII transmit gap of %0d bytes, %0d unknown words", label,
                      phy.gap_min[1], phy.unknown_words[1]));
endfunction

function automatic void xg_check_host(string label, int node, xg_expect wanted);
  rsp_axis_sink host = rsp_tb_env::host_rx(node);
  foreach (host.packets[i]) wanted.see(host.packets[i].data);
  wanted.check();
endfunction

function automatic void xg_check_gmii(string label, int node, int port, xg_expect wanted);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
  foreach (phy.received[i]) begin
    rsp_tb_env::check(phy.received[i].fcs_ok, $sformatf("%s: port %0d frame %0d bad FCS", label,
                                                         port, i));
    wanted.see(phy.received[i].data);
  end
  wanted.check();
endfunction

// Counters that must not move in a run where nothing is dropped or cut
function automatic void xg_check_clean(string label, int port, counters_t earlier,
                                       counters_t later);
  int clean[] = '{
      CNT_RX_FCS_ERR,
      CNT_RX_GMII_ERR,
      CNT_RX_RUNT,
      CNT_RX_OVERSIZE,
      CNT_RX_OVERFLOW,
      CNT_TX_UNDERRUN,
      CNT_TX_ERRORED,
      CNT_ERRORED,
      CNT_DROP_CREDIT,
      CNT_DROP_NOCELL,
      CNT_DROP_QUOTA,
      CNT_TRUNCATED,
      CNT_DROP_FULL,
      CNT_RX_RESET_LOST,
      CNT_TX_RESET_DROP
  };
  foreach (clean[i]) check_delta(label, port, earlier, later, clean[i], 0);
endfunction

function automatic void xg_lengths(ref int lengths[$], input int spread);
  for (int len = 64; len <= 128; len++) lengths.push_back(len - FCS_BYTES);
  repeat (spread) lengths.push_back($urandom_range(129, 1522) - FCS_BYTES);
  lengths.push_back(1522 - FCS_BYTES);
endfunction

// Pair 0 as an HSR-SAN RedBox with port 4 on XGMII, the rest as HSR node ports
task automatic xg_redbox_setup(int node, mode_e pair1 = MODE_HSR);
  xgmii_attach(node, 1'b1);
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit    in_pair0 = port == 0 || port == 1 || port == 4;
    bit    in_pair1 = port == 2 || port == 3 || port == 5;
    mode_e mode = in_pair0 ? MODE_HSR_SAN : in_pair1 ? pair1 : MODE_HSR;
    set_port(node, port, port_ctrl(mode, 1'b1, port == 1 || port == 3), NODE_ADDR);
  end
  commit_ports(node, 7'h7F);
endtask

// Frames from each SAN node to the host, so the RedBox has them all in its proxy table
task automatic xg_learn_sans(int node, bit [47:0] base, int port, xg_expect to_host);
  rsp_phy phy = rsp_tb_env::port(node, port);
  for (int i = 0; i < XG_SANS; i++) begin
    rsp_frame frame = data_frame(NODE_ADDR, base + 48'(i), 80);
    phy.send(frame);
    to_host.add(port, frame.data);
  end
  phy.wait_idle(100_000);
  wait_quiet(node);
endtask

// XG_LINE_RATE
// Port 4 receives at 10 Gb/s line rate while every GMII port receives at line rate, and sends
// what the ring and the host give it. Pair 0 is an HSR-SAN RedBox. Most interlink frames are
// for other SAN nodes and go nowhere, one in eight is for the host and one in 32 for the ring.
// Ring frames on ports 0 and 1 are for SAN nodes and go to the interlink alone, pair 1 forwards
// ring traffic round its ring, and the frames of port 5 are dropped by its HSR pair. The host
// sends to pair 0 at about a quarter of a gigabit. Every frame must arrive whole.
task automatic test_xg_line_rate();
  int           rounds = test_count("rounds", 4);
  int           spread = test_count("spread", 40);
  rsp_xgmii_phy xphy = rsp_tb_env::xphy(0);
  rsp_axis_source source = rsp_tb_env::host_tx(0);
  xg_expect     to_host = new("host");
  xg_expect     to_a = new("port 0");
  xg_expect     to_b = new("port 1");
  xg_expect     to_c = new("port 2");
  xg_expect     to_d = new("port 3");
  xg_expect     to_link = new("interlink");
  int           lengths[$];
  int           sent[NUM_PORTS];
  int           seq_of[string];
  counters_t    earlier[NUM_PORTS];
  counters_t    later[NUM_PORTS];
  realtime      start;
  bit           host_done = 1'b0;

  bring_up(0);
  xg_redbox_setup(0);
  xg_lengths(lengths, spread);
  xg_learn_sans(0, XG_SAN_BASE, XGMII_PORT, to_host);
  for (int port = 0; port < NUM_PORTS; port++) read_counters(0, port, earlier[port]);
  for (int port = 0; port < NUM_GMII; port++) rsp_tb_env::phy(0, port).clear();
  xphy.clear();
  xphy.clear_stats();
  start = $realtime;

  // Ring ports and port 5 at line rate, the same lengths each
  for (int round = 0; round < rounds; round++) begin
    foreach (lengths[i]) begin
      int       n = round * lengths.size() + i;
      int       len = lengths[i] + FCS_BYTES;
      rsp_frame to_san0 = tagged_frame(XG_SAN_BASE + 48'(n % XG_SANS), XG_FOREIGN + 48'h10, len,
                                       16'(16'h1000 + n), 4'h0);
      rsp_frame to_san1 = tagged_frame(XG_SAN_BASE + 48'((n + 3) % XG_SANS), XG_FOREIGN + 48'h11,
                                       len, 16'(16'h3000 + n), 4'h1);
      rsp_frame round_c = tagged_frame(XG_FOREIGN + 48'h2, XG_FOREIGN + 48'h12, len,
                                       16'(16'h5000 + n), 4'h0);
      rsp_frame round_d = tagged_frame(XG_FOREIGN + 48'h2, XG_FOREIGN + 48'h13, len,
                                       16'(16'h7000 + n), 4'h1);
      rsp_frame dropped = data_frame(NODE_ADDR, XG_SAN1_BASE, lengths[i]);
      rsp_tb_env::phy(0, 0).send(to_san0);
      rsp_tb_env::phy(0, 1).send(to_san1);
      rsp_tb_env::phy(0, 2).send(round_c);
      rsp_tb_env::phy(0, 3).send(round_d);
      rsp_tb_env::phy(0, 5).send(dropped);
      to_link.add(0, padded(untagged(to_san0)));
      to_link.add(1, padded(untagged(to_san1)));
      to_d.add(2, round_c.data);
      to_c.add(3, round_d.data);
      for (int port = 0; port < 4; port++) sent[port]++;
      sent[5]++;
    end
  end

  // The interlink at ten times that rate
  for (int round = 0; round < 10 * rounds; round++) begin
    foreach (lengths[i]) begin
      int       n = round * lengths.size() + i;
      bit [47:0] src = XG_SAN_BASE + 48'(n % XG_SANS);
      rsp_frame frame;
      if (n % 8 == 0) begin
        frame = data_frame(NODE_ADDR, src, lengths[i]);
        to_host.add(XGMII_PORT, frame.data);
      end else if (n % 32 == 4) begin
        frame = data_frame(XG_FOREIGN + 48'h1, src, lengths[i]);
        to_a.add(XGMII_PORT, padded(frame.data));
        to_b.add(XGMII_PORT, padded(frame.data));
      end else begin
        frame = data_frame(XG_SAN_BASE + 48'((n + 1) % XG_SANS), src, lengths[i]);
      end
      xphy.send(frame);
      sent[XGMII_PORT]++;
    end
  end

  // The host, paced to about a quarter of a gigabit
  fork
    begin
      for (int i = 0; i < rounds * 24; i++) begin
        rsp_frame frame = data_frame(XG_FOREIGN + 48'h3, NODE_ADDR,
                                     lengths[$urandom_range(lengths.size() - 1)]);
        source.send(frame.data, 4'd0);
        to_a.add(HOST_PORT, padded(frame.data));
        to_b.add(HOST_PORT, padded(frame.data));
        to_link.add(HOST_PORT, padded(frame.data));
        #(4 * rsp_model_pkg::model_wire_time(frame.data.size(), rsp_model_pkg::GMII_BYTE_TIME));
      end
      host_done = 1'b1;
    end
  join_none

  // A wait fork would also wait for the models this thread started
  wait (host_done);
  for (int port = 0; port < NUM_GMII; port++) rsp_tb_env::port(0, port).wait_idle(20_000_000);
  source.wait_idle(20_000_000);
  rsp_tb_env::note($sformatf(
                   "sources done after %0.1f us, interlink gaps %0.3f bytes on average, %0d to %0d, %0d gaps",
                   ($realtime - start) / 1us, xphy.gap_average(0), xphy.gap_min[0],
                   xphy.gap_max[0], xphy.gap_count[0]));
  wait_quiet(0, 4000, 2_000_000);
  for (int port = 0; port < NUM_PORTS; port++) read_counters(0, port, later[port]);

  // Where every frame went
  xg_check_host("line rate", 0, to_host);
  xg_check_ring("line rate", 0, 0, 4'h0, to_a, seq_of);
  xg_check_ring("line rate", 0, 1, 4'h1, to_b, seq_of);
  xg_check_gmii("line rate", 0, 2, to_c);
  xg_check_gmii("line rate", 0, 3, to_d);
  rsp_tb_env::check(rsp_tb_env::phy(0, 5).received.size() == 0, $sformatf(
                    "line rate: port 5 sent %0d frames", rsp_tb_env::phy(0, 5).received.size()));
  xg_check_transmit("line rate", 0, to_link);

  // The receive sides took every frame at line rate
  rsp_tb_env::check(xphy.gap_average(0) <= 12.1, $sformatf(
                    "line rate: the interlink model sent with %0.3f bytes of gap on average",
                    xphy.gap_average(0)));
  for (int port = 0; port < NUM_PORTS; port++) begin
    int unsigned good = later[port][CNT_RX_GOOD] - earlier[port][CNT_RX_GOOD];
    int unsigned tx = later[port][CNT_TX_FRAMES] - earlier[port][CNT_TX_FRAMES];
    int          out = port == XGMII_PORT ? xphy.received.size() :
        port < NUM_GMII ? rsp_tb_env::phy(0, port).received.size() : -1;
    xg_check_clean("line rate", port, earlier[port], later[port]);
    if (port < NUM_GMII) begin
      rsp_tb_env::check(good == sent[port], $sformatf(
                        "line rate: port %0d RX_GOOD moved by %0d, %0d frames sent", port, good,
                        sent[port]));
      rsp_tb_env::check(tx == out, $sformatf("line rate: port %0d TX_FRAMES moved by %0d, %0d seen",
                                             port, tx, out));
    end
  end
endtask

// XG_QUOTA_FLOOD
// Port 4 floods pair 0, a 1 Gb/s ring, at 10 Gb/s while the host and port 5 send to pair 1.
// Both pairs are HSR-SAN RedBoxes. Port 4's excess is dropped against IL0_QUOTA, and the host
// and port 5 lose nothing and never wait on port 4.
localparam realtime XG_HOST_WAIT = 2us;  // longest a paced host frame may wait for s_axis

task automatic test_xg_quota_flood();
  int           flood = test_count("frames", 3000);
  rsp_xgmii_phy xphy = rsp_tb_env::xphy(0);
  rsp_axis_source source = rsp_tb_env::host_tx(0);
  rsp_gmii_phy  link1 = rsp_tb_env::phy(0, 5);
  xg_expect     to_host = new("host");
  xg_expect     to_c = new("port 2");
  xg_expect     to_d = new("port 3");
  xg_expect     to_link1 = new("port 5");
  rsp_model_pkg::rsp_model_quota_books books = new();
  rsp_frame     flood_frames[$];
  int           seq_of[string];
  int           copies[string];
  counters_t    earlier[NUM_PORTS];
  counters_t    later[NUM_PORTS];
  realtime      duration = 0;
  realtime      worst_wait = 0;
  int           host_frames = 0;
  int           link_frames = 0;
  string        text;

  bring_up(0);
  xg_redbox_setup(0, MODE_HSR_SAN);
  xg_learn_sans(0, XG_SAN_BASE, XGMII_PORT, to_host);
  xg_learn_sans(0, XG_SAN1_BASE, 5, to_host);
  for (int port = 0; port < NUM_PORTS; port++) read_counters(0, port, earlier[port]);
  for (int port = 0; port < NUM_GMII; port++) rsp_tb_env::phy(0, port).clear();
  xphy.clear();
  xphy.clear_stats();

  // The flood
  for (int i = 0; i < flood; i++) begin
    rsp_frame frame = data_frame(XG_FOREIGN + 48'h1, XG_SAN_BASE + 48'(i % XG_SANS),
                                 $urandom_range(60, 1518));
    xphy.send(frame);
    flood_frames.push_back(frame);
    books.sent(2);
    duration += rsp_model_pkg::model_wire_time(frame.data.size(), rsp_model_pkg::XG_BYTE_TIME);
  end

  // Host and port 5 to pair 1 at about 0.3 and 0.4 Gb/s, over the same time
  fork
    begin
      realtime stop_at = $realtime + duration;
      while ($realtime < stop_at) begin
        rsp_frame frame = data_frame(XG_FOREIGN + 48'h5, NODE_ADDR, $urandom_range(60, 1518));
        realtime  offered = $realtime;
        int       index = source.first_times.size();
        source.send(frame.data, 4'd1);
        to_c.add(HOST_PORT, padded(frame.data));
        to_d.add(HOST_PORT, padded(frame.data));
        to_link1.add(HOST_PORT, padded(frame.data));
        host_frames++;
        while (source.first_times.size() <= index && $realtime - offered < 100us) #2.5ns;
        if (source.first_times.size() > index && source.first_times[index] - offered > worst_wait)
          worst_wait = source.first_times[index] - offered;
        #(3 * rsp_model_pkg::model_wire_time(frame.data.size(), rsp_model_pkg::GMII_BYTE_TIME));
      end
    end
    begin
      realtime stop_at = $realtime + duration;
      while ($realtime < stop_at) begin
        rsp_frame frame = data_frame(XG_FOREIGN + 48'h6, XG_SAN1_BASE + 48'(link_frames % XG_SANS),
                                     $urandom_range(60, 1518));
        frame.gap = (frame.data.size() + 24) * 3 / 2;
        link1.send(frame);
        to_c.add(5, padded(frame.data));
        to_d.add(5, padded(frame.data));
        link_frames++;
        link1.wait_idle(100_000);
      end
    end
  join

  xphy.wait_idle(20_000_000);
  wait_quiet(0, 4000, 4_000_000);
  for (int port = 0; port < NUM_PORTS; port++) read_counters(0, port, later[port]);
  rsp_tb_env::note($sformatf(
                   "%0d flood frames over %0.1f us, %0d host and %0d port 5 frames, host waited %0.1f ns at most",
                   flood, duration / 1us, host_frames, link_frames, worst_wait / 1ns));

  // Pair 1, the host and port 5 lost nothing
  xg_check_ring("quota flood", 0, 2, 4'h0, to_c, seq_of);
  xg_check_ring("quota flood", 0, 3, 4'h1, to_d, seq_of);
  xg_check_gmii("quota flood", 0, 5, to_link1);
  xg_check_host("quota flood", 0, to_host);
  rsp_tb_env::check(source.sent == host_frames && worst_wait <= XG_HOST_WAIT, $sformatf(
                    "quota flood: host sent %0d of %0d frames, waited up to %0.1f ns", source.sent,
                    host_frames, worst_wait / 1ns));
  for (int port = 2; port < NUM_PORTS; port++) begin
    if (port == XGMII_PORT) continue;
    xg_check_clean("quota flood", port, earlier[port], later[port]);
  end
  check_delta("quota flood", 5, earlier[5], later[5], CNT_RX_GOOD, link_frames);

  // Port 4's excess went against its own quota, and every copy is accounted for
  foreach (flood_frames[i]) copies[frame_key(padded(flood_frames[i].data))] = 0;
  for (int port = 0; port < 2; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    foreach (phy.received[i]) begin
      bit [15:0] seq;
      bit [ 3:0] path;
      string     key = frame_key(xg_strip_tag(phy.received[i].data, seq, path));
      rsp_tb_env::check(phy.received[i].fcs_ok && copies.exists(key), $sformatf(
                        "quota flood: port %0d frame %0d is no flood frame or has a bad FCS", port,
                        i));
      if (copies.exists(key)) copies[key]++;
    end
  end
  foreach (copies[key]) begin
    rsp_tb_env::check(copies[key] <= 2, "quota flood: a flood frame left a ring port twice");
    books.seen(copies[key]);
  end
  check_delta("quota flood", XGMII_PORT, earlier[XGMII_PORT], later[XGMII_PORT], CNT_RX_GOOD,
              flood);
  check_delta("quota flood", XGMII_PORT, earlier[XGMII_PORT], later[XGMII_PORT], CNT_DROP_NOCELL,
              0);
  rsp_tb_env::check(later[XGMII_PORT][CNT_DROP_QUOTA] - earlier[XGMII_PORT][CNT_DROP_QUOTA] > 0,
                    "quota flood: port 4 reached no quota");
  rsp_tb_env::check(books.balanced(
                    2,
                    later[XGMII_PORT][CNT_DROP_QUOTA] - earlier[XGMII_PORT][CNT_DROP_QUOTA],
                    later[XGMII_PORT][CNT_DROP_CREDIT] - earlier[XGMII_PORT][CNT_DROP_CREDIT] +
                        later[0][CNT_DROP_FULL] - earlier[0][CNT_DROP_FULL] +
                        later[1][CNT_DROP_FULL] - earlier[1][CNT_DROP_FULL],
                    text
                    ), {"quota flood: copies of port 4 do not balance its drop counters: ", text});
  rsp_tb_env::note({"quota flood: ", text});

  // The quota is free again once the ring has drained
  for (int port = 0; port < 2; port++) rsp_tb_env::phy(0, port).clear();
  begin
    rsp_frame after = data_frame(XG_FOREIGN + 48'h1, XG_SAN_BASE, 200);
    xphy.send(after);
    wait_quiet(0);
    for (int port = 0; port < 2; port++) begin
      rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
      bit [15:0] seq;
      bit [ 3:0] path;
      rsp_tb_env::check(phy.received.size() == 1 &&
                        xg_strip_tag(phy.received[0].data, seq, path) == after.data, $sformatf(
                        "quota flood: port %0d did not send the frame after the flood", port));
    end
  end
endtask

// XG_RESET_RX
// The XGMII receive reset alone: it clears a local fault, cuts the frame in flight, and a frame
// whose Start comes in the first cycle after it is taken whole or not at all.
task automatic xg_wait_mid_receive(int bytes);
  rsp_xgmii_phy phy = rsp_tb_env::xphy(0);
  do @(posedge phy.vif.rx_clk); while (!(phy.sending && phy.index > bytes + 8));
endtask

task automatic test_xg_reset_rx();
  rsp_node             sw = rsp_tb_env::node(0);
  rsp_apb_master       apb = rsp_tb_env::apb(0);
  rsp_xgmii_phy        xphy = rsp_tb_env::xphy(0);
  rsp_axis_sink        host = rsp_tb_env::host_rx(0);
  rsp_model_pkg::rsp_model_link_fault link = new();
  xg_expect            to_host = new("host");
  xg_expect            learned = new("learning");
  rsp_frame            stream[$];
  rsp_frame            first_frame;
  rsp_frame            next_frame;
  int                  cut_index[$];
  int                  first_taken = 0;
  counters_t           earlier;
  counters_t           later;
  bit           [31:0] status;
  bit           [31:0] faults;
  bit                  err;
  int                  base;

  bring_up(0);
  xg_redbox_setup(0);

  // A local fault, then the reset before 128 quiet columns have passed
  xphy.fault(rsp_xgmii_phy::LocalFault, 8, 4);
  for (int i = 0; i < 8; i++) begin
    link.step(1);
    link.idle(4);
  end
  xphy.wait_idle(10_000);
  #60ns;
  apb.read_ok(REG_XG_STATUS, status);
  apb.read_ok(REG_XG_LOCAL_FAULTS, faults);
  rsp_tb_env::check(status[XG_LOCAL_FAULT] == (link.state == 1) && faults == link.entries[1],
                    $sformatf("local fault: XG_STATUS 0x%03x, XG_LOCAL_FAULTS %0d, model %0d and %0d",
                              status, faults, link.state, link.entries[1]));
  sw.reset_xgmii_rx(8);
  apb.read(REG_XG_STATUS, status, err);
  rsp_tb_env::check(!err, "XG_STATUS read in the first cycle after a receive reset: pslverr");
  sw.cycles(8);
  apb.read_ok(REG_XG_STATUS, status);
  rsp_tb_env::check(!status[XG_LOCAL_FAULT] && !status[XG_RX_IN_RESET], $sformatf(
                    "after the receive reset XG_STATUS is 0x%03x", status));

  // The reset as the core sees it
  fork
    sw.reset_xgmii_rx(64);
    begin
      #200ns;
      apb.read_ok(REG_XG_STATUS, status);
      rsp_tb_env::check(status[XG_RX_IN_RESET] && !status[XG_TX_IN_RESET], $sformatf(
                        "during a receive reset XG_STATUS is 0x%03x", status));
    end
  join
  sw.cycles(8);

  // Mid-frame, with the rest of the frame arriving after it
  xg_learn_sans(0, XG_SAN_BASE, XGMII_PORT, learned);
  host.clear();
  read_counters(0, XGMII_PORT, earlier);
  base = xphy.sent_count;
  // The rest of a frame cut 400 bytes in lasts at least 250 bytes, so the next frame starts
  // after the FIFO flush that follows the reset (at most 13 receive and 13 core cycles).
  for (int i = 0; i < 16; i++) begin
    rsp_frame frame = data_frame(NODE_ADDR, XG_SAN_BASE + 48'(i % XG_SANS),
                                 $urandom_range(650, 900));
    xphy.send(frame);
    stream.push_back(frame);
  end
  while (xphy.sent_count < base + 5) @(posedge xphy.vif.rx_clk);
  xg_wait_mid_receive(400);
  cut_index.push_back(xphy.sent_count);
  sw.reset_xgmii_rx(8);

  // In the last frame, which the model ends at once, then a Start right after the reset
  while (xphy.settled_queued() > 1) #3.2ns;
  xg_wait_mid_receive(400);
  cut_index.push_back(xphy.sent_count);
  xphy.abort();
  first_frame = data_frame(NODE_ADDR, XG_SAN_BASE + 48'h1, 300);
  next_frame  = data_frame(NODE_ADDR, XG_SAN_BASE + 48'h2, 300);
  first_frame.lane = 0;
  sw.reset_xgmii_rx(8);
  xphy.send(first_frame);
  xphy.send(next_frame);
  xphy.wait_idle(100_000);
  wait_quiet(0);
  read_counters(0, XGMII_PORT, later);

  begin
    int first_stream = base;
    foreach (host.packets[j]) if (host.packets[j].data == first_frame.data) first_taken = 1;
    rsp_tb_env::note($sformatf("frame starting in the first cycle after the reset was %s",
                               first_taken ? "taken" : "refused"));
    foreach (stream[i]) begin
      bit is_cut = 1'b0;
      foreach (cut_index[c]) if (first_stream + i == cut_index[c]) is_cut = 1'b1;
      if (!is_cut) to_host.add(XGMII_PORT, stream[i].data);
      else begin
        foreach (host.packets[j]) begin
          rsp_tb_env::check(host.packets[j].data != stream[i].data, $sformatf(
                            "frame %0d cut by a receive reset reached the host", i));
        end
      end
    end
    if (first_taken) to_host.add(XGMII_PORT, first_frame.data);
    to_host.add(XGMII_PORT, next_frame.data);
    xg_check_host("receive reset", 0, to_host);
    check_delta("receive reset", XGMII_PORT, earlier, later, CNT_RX_GOOD,
                stream.size() - 2 + first_taken + 1);
    check_delta("receive reset", XGMII_PORT, earlier, later, CNT_ERRORED, 2);
    check_delta("receive reset", XGMII_PORT, earlier, later, CNT_RX_RESET_LOST, 0);
  end
endtask

// XG_RESET_TX
// The XGMII transmit reset alone, in the middle of a frame to the interlink: idle on every lane
// during it, the frame cut, every frame counted once in TX_FRAMES or TX_RESET_DROP, and the
// frames after it sent whole.
task automatic test_xg_reset_tx();
  rsp_node             sw = rsp_tb_env::node(0);
  rsp_apb_master       apb = rsp_tb_env::apb(0);
  rsp_xgmii_phy        xphy = rsp_tb_env::xphy(0);
  rsp_gmii_phy         ring_a = rsp_tb_env::phy(0, 0);
  xg_expect            unused = new("host");
  counters_t           earlier;
  counters_t           later;
  rsp_frame            frames[$];
  int                  handed;
  int                  whole = 0;
  int                  cut = 0;
  int                  busy_words = 0;
  int                  reset_words = 0;
  bit           [31:0] status;
  bit                  err;
  bit                  watching = 1'b1;

  bring_up(0);
  xg_redbox_setup(0);
  xg_learn_sans(0, XG_SAN_BASE, XGMII_PORT, unused);
  read_counters(0, XGMII_PORT, earlier);
  xphy.clear();
  xphy.clear_stats();

  // Ring frames for SAN nodes, each to the interlink alone
  for (int i = 0; i < 24; i++) begin
    rsp_frame frame = tagged_frame(XG_SAN_BASE + 48'(i % XG_SANS), XG_FOREIGN + 48'h10,
                                   $urandom_range(400, 1500), 16'(16'h2000 + i), 4'h0);
    ring_a.send(frame);
    frames.push_back(frame);
  end

  // Idle on every lane while the reset is sampled low
  fork
    begin
      logic was_low = 1'b0;
      while (watching) begin
        @(posedge xphy.vif.tx_clk);
        if (was_low) begin
          reset_words++;
          if (xphy.vif.txc !== '1 || xphy.vif.txd !== {8{XGMII_IDLE}}) busy_words++;
        end
        was_low = sw.vif.xgmii_tx_rst_n === 1'b0;
      end
    end
  join_none

  while (xphy.received.size() < 4) #10ns;
  do @(posedge xphy.vif.tx_clk); while (!(xphy.active[1] && xphy.open_bytes[1].size() > 100));
  sw.reset_xgmii_tx(8);
  apb.read(REG_XG_STATUS, status, err);
  rsp_tb_env::check(!err, "XG_STATUS read in the first cycle after a transmit reset: pslverr");

  fork
    sw.reset_xgmii_tx(64);
    begin
      #200ns;
      apb.read_ok(REG_XG_STATUS, status);
      rsp_tb_env::check(status[XG_TX_IN_RESET] && !status[XG_RX_IN_RESET], $sformatf(
                        "during a transmit reset XG_STATUS is 0x%03x", status));
    end
  join

  ring_a.wait_idle(400_000);
  wait_quiet(0);
  watching = 1'b0;
  read_counters(0, XGMII_PORT, later);

  foreach (xphy.received[i]) begin
    if (xphy.received[i].fcs_ok && !xphy.received[i].cut) whole++;
    else cut++;
  end
  handed = frames.size();
  rsp_tb_env::check(reset_words > 60 && busy_words == 0, $sformatf(
                    "transmit reset: %0d of %0d words in reset were not idle", busy_words,
                    reset_words));
  rsp_tb_env::check(cut >= 1, "transmit reset: no frame was cut on the XGMII");
  rsp_tb_env::check(xphy.received.size() > 0 && xphy.received[$].fcs_ok &&
                    xphy.received[$].data == untagged(frames[$]),
                    "transmit reset: the last frame did not leave whole");
  check_delta("transmit reset", XGMII_PORT, earlier, later, CNT_TX_FRAMES, whole);
  rsp_tb_env::check(
      later[CNT_TX_FRAMES] - earlier[CNT_TX_FRAMES] + later[CNT_TX_RESET_DROP] -
          earlier[CNT_TX_RESET_DROP] == handed,
      $sformatf("transmit reset: TX_FRAMES %0d and TX_RESET_DROP %0d for %0d frames",
                later[CNT_TX_FRAMES] - earlier[CNT_TX_FRAMES],
                later[CNT_TX_RESET_DROP] - earlier[CNT_TX_RESET_DROP], handed));
  foreach (xphy.received[i]) begin
    bit known = 1'b0;
    foreach (frames[j]) if (xphy.received[i].data == untagged(frames[j])) known = 1'b1;
    if (xphy.received[i].fcs_ok)
      rsp_tb_env::check(known, $sformatf("transmit reset: XGMII frame %0d is not a ring frame", i));
  end
  rsp_tb_env::check(xphy.violations[1] == 0, $sformatf("transmit reset: %0d violations, first %s",
                                                       xphy.violations[1],
                                                       xphy.violation_text[1]));
endtask

// XG_ATTACH
// XG_CTRL.ATTACH is refused while port 4 is in service or has a commit pending, and accepted
// when it is out of service and idle. The unselected MAC takes nothing, counts nothing and
// drives idle. A select write leaves traffic on other ports untouched.
task automatic xg_attach_refused(string label, bit [31:0] value);
  rsp_apb_master        apb = rsp_tb_env::apb(0);
  bit            [31:0] old_value;
  bit            [31:0] new_value;
  bit                   err;
  apb.read_ok(REG_XG_CTRL, old_value);
  apb.write(REG_XG_CTRL, value, err);
  apb.read_ok(REG_XG_CTRL, new_value);
  rsp_tb_env::check(err && new_value == old_value, $sformatf(
                    "%s: XG_CTRL write of %0d: pslverr %0d, 0x%08x before and 0x%08x after",
                    label, value, err, old_value, new_value));
endtask

task automatic test_xg_attach();
  rsp_node             sw = rsp_tb_env::node(0);
  rsp_apb_master       apb = rsp_tb_env::apb(0);
  rsp_xgmii_phy        xphy = rsp_tb_env::xphy(0);
  rsp_gmii_phy         gphy = rsp_tb_env::phy(0, XGMII_PORT);
  rsp_axis_sink        host = rsp_tb_env::host_rx(0);
  counters_t           earlier;
  counters_t           later;
  xg_expect            to_c = new("port 2");
  xg_expect            to_d = new("port 3");
  bit           [31:0] ctrl;
  bit           [31:0] pending;
  bit           [31:0] status;
  bit                  err;
  int                  refused_while_pending = 0;
  longint              start;

  bring_up(0);
  set_redbox_pair0(0, MODE_HSR_SAN);
  commit_ports(0, 7'h7F);

  // In service
  xg_attach_refused("in service", XG_ATTACH);
  apb.write(REG_XG_CTRL, 0, err);
  rsp_tb_env::check(!err, "a write of the value ATTACH holds got pslverr");

  // Out of service, with a commit of port 4 pending. A node address change on port 0 starts an
  // epoch round, port 4 copies in it, and a second commit of port 4 waits for the round's end.
  apb.read_ok(port_reg(XGMII_PORT, REG_PORT_CTRL), ctrl);
  apb.write_ok(port_reg(XGMII_PORT, REG_PORT_CTRL), ctrl & ~CTRL_ENABLE);
  commit_ports(0, 7'h10);
  apb.write_ok(port_reg(0, REG_NODE_ADDR_LO), NODE_ADDR_B[31:0]);
  apb.write_ok(REG_COMMIT, 32'h01);
  start = sw.cycle_count;
  do begin
    apb.read_ok(REG_COMMIT, pending);
    apb.read_ok(REG_DOMAIN, status);
  end while ((pending[0] || pending[XGMII_PORT] || !status[16]) &&
             sw.cycle_count - start < 10_000);
  apb.write_ok(REG_COMMIT, 32'h10);
  for (int attempt = 0; attempt < 4; attempt++) begin
    bit [31:0] pending_before;
    bit [31:0] pending_after;
    apb.read_ok(REG_COMMIT, pending_before);
    apb.read_ok(REG_XG_CTRL, ctrl);
    apb.write(REG_XG_CTRL, XG_ATTACH, err);
    apb.read_ok(REG_COMMIT, pending_after);
    if (pending_before[XGMII_PORT] && pending_after[XGMII_PORT]) begin
      refused_while_pending++;
      apb.read_ok(REG_XG_CTRL, status);
      rsp_tb_env::check(err && status == ctrl, $sformatf(
                        "commit pending: XG_CTRL write got pslverr %0d, reads 0x%08x", err,
                        status));
    end else if (!err) begin
      break;
    end
  end
  rsp_tb_env::check(refused_while_pending > 0,
                    "commit pending: the commit of port 4 never stayed pending around a write");
  commit_ports(0, 7'h00);

  // Out of service and idle, with ring traffic on pair 1 across the write
  read_counters(0, XGMII_PORT, earlier);
  for (int i = 0; i < 40; i++) begin
    rsp_frame round_c = tagged_frame(XG_FOREIGN + 48'h2, XG_FOREIGN + 48'h12,
                                     $urandom_range(64, 600), 16'(16'h5000 + i), 4'h0);
    rsp_frame round_d = tagged_frame(XG_FOREIGN + 48'h2, XG_FOREIGN + 48'h13,
                                     $urandom_range(64, 600), 16'(16'h7000 + i), 4'h1);
    rsp_tb_env::phy(0, 2).send(round_c);
    rsp_tb_env::phy(0, 3).send(round_d);
    to_d.add(2, round_c.data);
    to_c.add(3, round_d.data);
  end
  #3us;
  xgmii_attach(0, 1'b1);
  apb.read_ok(port_reg(XGMII_PORT, REG_PORT_CTRL), ctrl);
  apb.write_ok(port_reg(XGMII_PORT, REG_PORT_CTRL), ctrl | CTRL_ENABLE);
  commit_ports(0, 7'h10);
  rsp_tb_env::phy(0, 2).wait_idle(1_000_000);
  rsp_tb_env::phy(0, 3).wait_idle(1_000_000);
  wait_quiet(0);
  xg_check_gmii("select under traffic", 0, 2, to_c);
  xg_check_gmii("select under traffic", 0, 3, to_d);

  // On XGMII: the GMII MAC of port 4 takes nothing and sends nothing
  host.clear();
  gphy.clear();
  xphy.clear();
  read_counters(0, XGMII_PORT, earlier);
  begin
    rsp_frame on_gmii = data_frame(NODE_ADDR, XG_SAN_BASE + 48'h7, 100);
    rsp_frame on_xgmii = data_frame(NODE_ADDR, XG_SAN_BASE + 48'h6, 100);
    rsp_frame to_link = data_frame(XG_FOREIGN + 48'h3, NODE_ADDR, 100);
    gphy.send(on_gmii);
    xphy.send(on_xgmii);
    rsp_tb_env::host_tx(0).send(to_link.data, 4'd0);
    gphy.wait_idle(100_000);
    xphy.wait_idle(100_000);
    wait_quiet(0);
    read_counters(0, XGMII_PORT, later);
    rsp_tb_env::check(host.packets.size() == 1 && host.packets[0].data == on_xgmii.data,
                      "on XGMII: the host did not get the XGMII frame alone");
    check_delta("on XGMII", XGMII_PORT, earlier, later, CNT_RX_GOOD, 1);
    check_delta("on XGMII", XGMII_PORT, earlier, later, CNT_TX_FRAMES, 1);
    rsp_tb_env::check(gphy.received.size() == 0 && xphy.received.size() == 1 &&
                      xphy.received[0].data == padded(to_link.data), $sformatf(
                      "on XGMII: GMII port 4 sent %0d frames, XGMII %0d", gphy.received.size(),
                      xphy.received.size()));
  end

  // Back on GMII: the XGMII MAC takes nothing and drives idle only
  xgmii_attach(0, 1'b0);
  host.clear();
  gphy.clear();
  xphy.clear();
  xphy.clear_stats();
  read_counters(0, XGMII_PORT, earlier);
  begin
    rsp_frame on_gmii = data_frame(NODE_ADDR, XG_SAN_BASE + 48'h7, 100);
    rsp_frame on_xgmii = data_frame(NODE_ADDR, XG_SAN_BASE + 48'h6, 100);
    rsp_frame to_link = data_frame(XG_FOREIGN + 48'h3, NODE_ADDR, 100);
    bit [31:0] drained;
    xphy.send(on_xgmii);
    gphy.send(on_gmii);
    xphy.fault(rsp_xgmii_phy::LocalFault, 64);
    rsp_tb_env::host_tx(0).send(to_link.data, 4'd0);
    gphy.wait_idle(100_000);
    xphy.wait_idle(100_000);
    wait_quiet(0);
    read_counters(0, XGMII_PORT, later);
    apb.read_ok(REG_XG_LOCAL_FAULTS, status);
    apb.read_ok(REG_XG_TX_DRAINED, drained);
    rsp_tb_env::check(host.packets.size() == 1 && host.packets[0].data == on_gmii.data,
                      "on GMII: the host did not get the GMII frame alone");
    check_delta("on GMII", XGMII_PORT, earlier, later, CNT_RX_GOOD, 1);
    rsp_tb_env::check(xphy.received.size() == 0 && xphy.idle_words[1] == xphy.words[1] &&
                      gphy.received.size() == 1, $sformatf(
                      "on GMII: XGMII sent %0d frames and %0d words other than idle, GMII %0d frames",
                      xphy.received.size(), xphy.words[1] - xphy.idle_words[1],
                      gphy.received.size()));
    rsp_tb_env::check(status == 0 && drained == 0, $sformatf(
                      "on GMII: XG_LOCAL_FAULTS %0d and XG_TX_DRAINED %0d", status, drained));
  end
endtask

// XG_COMMIT_MIDFRAME
// A commit of port 4 while a long frame arrives on the XGMII: the frame finishes under the set it
// started with. The node address of port 4 moves away from the frame's destination, so the
// frame goes to the host under the old set and round the ring under the new one.
task automatic test_xg_commit_midframe();
  rsp_apb_master       apb = rsp_tb_env::apb(0);
  rsp_xgmii_phy        xphy = rsp_tb_env::xphy(0);
  rsp_axis_sink        host = rsp_tb_env::host_rx(0);
  xg_expect            unused = new("host");
  rsp_frame            long_frame;
  rsp_frame            later_frame;
  bit           [31:0] pending;
  bit                  seen_pending = 1'b0;
  int                  seq_of[string];
  xg_expect            to_a = new("port 0");
  xg_expect            to_b = new("port 1");

  bring_up(0);
  xg_redbox_setup(0);
  xg_learn_sans(0, XG_SAN_BASE, XGMII_PORT, unused);
  host.clear();
  for (int port = 0; port < 2; port++) rsp_tb_env::phy(0, port).clear();

  long_frame  = data_frame(NODE_ADDR, XG_SAN_BASE, 1518);
  later_frame = data_frame(NODE_ADDR, XG_SAN_BASE + 48'h1, 200);
  apb.write_ok(port_reg(XGMII_PORT, REG_NODE_ADDR_LO), NODE_ADDR_B[31:0]);
  xphy.send(long_frame);
  xg_wait_mid_receive(200);
  apb.write_ok(REG_COMMIT, 32'h10);
  while (xphy.settled_sending()) begin
    apb.read_ok(REG_COMMIT, pending);
    if (pending[XGMII_PORT] && xphy.settled_sending()) seen_pending = 1'b1;
  end
  commit_ports(0, 7'h00);
  xphy.send(later_frame);
  xphy.wait_idle(100_000);
  wait_quiet(0);

  rsp_tb_env::check(seen_pending, "the commit of port 4 did not wait for the frame's end");
  rsp_tb_env::check(host.packets.size() == 1 && host.packets[0].data == long_frame.data, $sformatf(
                    "the frame in flight did not reach the host alone under its old set (%0d frames)",
                    host.packets.size()));
  to_a.add(XGMII_PORT, later_frame.data);
  to_b.add(XGMII_PORT, later_frame.data);
  xg_check_ring("commit mid-frame", 0, 0, 4'h0, to_a, seq_of);
  xg_check_ring("commit mid-frame", 0, 1, 4'h1, to_b, seq_of);
endtask
