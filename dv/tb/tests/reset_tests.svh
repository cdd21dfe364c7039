// Frames a port sent, against the frames it could have sent. Whole frames must match one of
// `expected` with a good FCS. A cut frame must be a prefix of one but for its last word and,
// when `marked` is set, end with the complement of the FCS of its bytes. Returns the number
// of whole and cut frames.
function automatic void check_egress(string label, rsp_gmii_phy phy, bytes_t expected[$],
                                     output int whole, output int cut, input bit marked = 1'b1);
  whole = 0;
  cut   = 0;
  foreach (phy.received[i]) begin
    rsp_frame frame = phy.received[i];
    bit       matched = 1'b0;
    foreach (expected[j]) begin
      if (frame.fcs_ok && frame.data == expected[j]) matched = 1'b1;
    end
    if (matched) begin
      whole++;
      continue;
    end
    // The last word of a cut frame may carry filler bytes
    foreach (expected[j]) begin
      int keep = frame.data.size() - WORD_BYTES;
      if (frame.data.size() < expected[j].size() &&
          (keep <= 0 || frame.data[0:keep-1] == expected[j][0:keep-1]))
        matched = 1'b1;
    end
    cut++;
    if (!matched) begin
      string closest = "";
      string ending = frame.fcs_seen == ~frame.fcs() ? "complemented" : "other";
      foreach (expected[j]) begin
        if (expected[j].size() > 20 && frame.data.size() > 20 &&
            expected[j][0:19] == frame.data[0:19]) begin
          closest = diff_text(frame.data, expected[j]);
        end
      end
      rsp_tb_log::error($sformatf("%s: port %0d sent an unexpected frame (FCS %s) %s; %s", label,
                                  phy.port, ending, frame.sprint(), closest));
    end
    rsp_tb_env::check(!matched || !marked || frame.fcs_seen == ~frame.fcs(),
                      $sformatf("%s: port %0d cut a frame after %0d bytes with FCS 0x%08x, not %s",
                                label, phy.port, frame.len(), frame.fcs_seen,
                                $sformatf("0x%08x", ~frame.fcs())));
  end
endfunction

// Every host frame must be one of `expected`, each at most once
function automatic int check_host_frames(string label, rsp_axis_packet packets[$],
                                         bytes_t expected[$]);
  int count[string];
  foreach (expected[j]) count[frame_key(expected[j])] = 0;
  foreach (packets[i]) begin
    string key = frame_key(packets[i].data);
    bit    known = 1'b0;
    foreach (expected[j]) if (packets[i].data == expected[j]) known = 1'b1;
    rsp_tb_env::check(known, $sformatf("%s: host got an unexpected frame %s", label,
                                       bytes_text(packets[i].data)));
    if (!known) continue;
    count[key]++;
    rsp_tb_env::check(count[key] == 1, $sformatf("%s: host got a frame twice %s", label,
                                                 bytes_text(packets[i].data)));
  end
  return packets.size();
endfunction

// Returns once `port` of node 0 is receiving a frame at least `bytes` bytes in
task automatic wait_mid_receive(int port, int bytes);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
  forever begin
    @(posedge phy.vif.line_clk);
    if (phy.vif.line_dv !== 1'b1) continue;
    repeat (bytes) @(posedge phy.vif.line_clk);
    if (phy.vif.line_dv === 1'b1) return;
  end
endtask

task automatic wait_mid_transmit(int port, int bytes);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
  forever begin
    @(posedge phy.vif.tx_clk);
    if (phy.vif.tx_en !== 1'b1) continue;
    repeat (bytes) @(posedge phy.vif.tx_clk);
    if (phy.vif.tx_en === 1'b1) return;
  end
endtask

// Counts the cycles of a core reset in which pready or s_axis_tready is high, from the first
// edge that samples rst_n low. The cycle before that edge belongs to normal operation.
task automatic watch_core_reset(int node, output int violations);
  rsp_node sw = rsp_tb_env::node(node);
  violations = 0;
  do sw.cycles(1); while (sw.vif.rst_n !== 1'b0);
  sw.cycles(1);
  while (sw.vif.rst_n !== 1'b1) begin
    if (tb_pready(node) !== 1'b0 || tb_s_tready(node) !== 1'b0) violations++;
    sw.cycles(1);
  end
endtask

// The same for gmii_tx_en and gmii_tx_er in a transmit reset
task automatic watch_tx_reset(int node, int port, output int violations);
  rsp_node     sw = rsp_tb_env::node(node);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
  violations = 0;
  do phy.tx_cycles(1); while (sw.vif.tx_rst_n[port] !== 1'b0);
  phy.tx_cycles(1);
  while (sw.vif.tx_rst_n[port] !== 1'b1) begin
    if (phy.vif.tx_en !== 1'b0 || phy.vif.tx_er !== 1'b0) violations++;
    phy.tx_cycles(1);
  end
endtask

function automatic logic tb_pready(int node);
  rsp_apb_master apb = rsp_tb_env::apb(node);
  return apb.vif.pready;
endfunction

function automatic logic tb_s_tready(int node);
  rsp_axis_source source = rsp_tb_env::host_tx(node);
  return source.vif.tready;
endfunction

// First core cycle, counted from now, in which s_axis_tready is high
task automatic watch_tready(int node, output longint first_ready);
  rsp_node sw = rsp_tb_env::node(node);
  longint  start = sw.cycle_count;
  do @(posedge sw.vif.clk); while (tb_s_tready(node) !== 1'b1 && sw.cycle_count - start < 20_000);
  first_ready = sw.cycle_count - start;
endtask

// INIT_PHASE
task automatic test_init_phase();
  rsp_node              sw = rsp_tb_env::node(0);
  rsp_apb_master        apb = rsp_tb_env::apb(0);
  rsp_axis_sink         host = rsp_tb_env::host_rx(0);
  rsp_gmii_phy          ring_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy          ring_b = rsp_tb_env::phy(0, 1);
  rsp_frame             early[$];
  rsp_frame             late;
  bytes_t               host_frame;
  bit            [31:0] value;
  bit                   err;
  longint               last_busy;
  longint               first_done;
  longint               first_ready;
  counters_t            counts;
  int unsigned          counted;
  bytes_t               expected[$];
  int                   whole;
  int                   cut;
  bit                   ok;

  // A host frame and GMII frames wait from the first cycle after reset
  sw.power_up();
  host_frame = data_frame(GROUP_ADDR, HOST_ADDR, 40).data;
  rsp_tb_env::host_tx(0).send(host_frame, 4'd9);
  for (int i = 0; i < 3; i++) begin
    early.push_back(data_frame(GROUP_ADDR, PEER_ADDR, 120));
    ring_a.send(early[i]);
  end
  fork
    watch_tready(0, first_ready);
  join_none

  apb.read(REG_ID, value, err);
  rsp_tb_env::check(!err && value == ID_VALUE && apb.last_cycles == 1,
                    $sformatf("first access after reset: 0x%08x err %0d, %0d cycles", value, err,
                              apb.last_cycles));
  setup_hsr(0);
  wait_init_done(0, last_busy, first_done);
  rsp_tb_env::note($sformatf("init phase ended between %0d and %0d cycles, tready rose at %0d",
                             last_busy, first_done, first_ready));
  rsp_tb_env::check(first_ready > last_busy,
                    $sformatf("s_axis_tready high at cycle %0d, init still running at %0d",
                              first_ready, last_busy));
  apb.read_ok(REG_IRQ_STATUS, value);
  rsp_tb_env::check(value[IRQ_INIT_DONE], "IRQ_STATUS.INIT_DONE low after the init phase");

  // Frames that began during the init phase are not taken
  ring_a.wait_idle();
  sw.cycles(1000);
  foreach (early[i]) begin
    longint sfd_cycle = longint'((ring_a.delivered[i].sfd_time - sw.released_at) / 2.5);
    if (sfd_cycle > last_busy) continue;
    foreach (host.packets[j]) begin
      rsp_tb_env::check(host.packets[j].data != early[i].data,
                        $sformatf("init-phase frame %0d (SFD at cycle %0d) reached the host",
                                  i, sfd_cycle));
    end
  end
  read_counters(0, 0, counts);
  counted = counts[CNT_RX_GOOD] + counts[CNT_RX_FCS_ERR] + counts[CNT_RX_GMII_ERR] +
      counts[CNT_RX_RUNT] + counts[CNT_RX_OVERSIZE] + counts[CNT_RX_OVERFLOW];
  rsp_tb_env::check(counted <= 3 - ring_a.delivered.size() + count_after(ring_a, last_busy),
                    $sformatf("port 0 counted frames received during the init phase (RX_GOOD %0d)",
                              counts[CNT_RX_GOOD]));

  // The waiting host frame leaves on port 1, padded, and a new frame reaches the host
  ring_b.wait_received(1, 40_000, ok);
  expected.push_back(padded(host_frame));
  check_egress("host frame after init", ring_b, expected, whole, cut);
  rsp_tb_env::check(whole == 1 && cut == 0,
                    $sformatf("queued host frame: port 1 sent %0d whole and %0d cut frames",
                              whole, cut));
  late = data_frame(GROUP_ADDR, PEER_ADDR, 200);
  host.clear();
  ring_a.send(late);
  host.wait_packets(1, 40_000, ok);
  rsp_tb_env::check(ok && host.packets[0].data == late.data,
                    "frame after the init phase did not reach the host");
endtask

function automatic int count_after(rsp_gmii_phy phy, longint cycle);
  int count = 0;
  foreach (phy.delivered[i]) begin
    if ((phy.delivered[i].sfd_time - rsp_tb_env::node(0).released_at) / 2.5 > cycle) count++;
  end
  return count;
endfunction

// RESET_CORE
task automatic test_reset_core();
  rsp_node               sw = rsp_tb_env::node(0);
  rsp_apb_master         apb = rsp_tb_env::apb(0);
  rsp_axis_sink          host = rsp_tb_env::host_rx(0);
  rsp_axis_source        source = rsp_tb_env::host_tx(0);
  rsp_gmii_phy           ring_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy           ring_b = rsp_tb_env::phy(0, 1);
  rsp_gmii_phy           ring_c = rsp_tb_env::phy(0, 2);
  rsp_gmii_phy           ring_d = rsp_tb_env::phy(0, 3);
  bytes_t                to_host[$];
  bytes_t                to_b[$];
  bytes_t                to_d[$];
  int                    after_reset;
  bit             [31:0] value;
  bit                    err;
  int                    violations;
  longint                last_busy;
  longint                first_done;
  longint                first_ready;
  int                    whole;
  int                    cut;
  int                    host_before;
  bytes_t                new_frames[$];
  bit                    ok;

  bring_up(0);
  setup_hsr(0);

  // Traffic everywhere
  for (int i = 0; i < 12; i++) begin
    rsp_frame frame = data_frame(GROUP_ADDR, PEER_ADDR, $urandom_range(200, 600));
    rsp_frame hsr_frame = tagged_frame(GROUP_ADDR, PEER_ADDR, $urandom_range(200, 600), 16'(i));
    bytes_t   host_bytes = data_frame(GROUP_ADDR, HOST_ADDR, $urandom_range(200, 600)).data;
    ring_a.send(frame);
    ring_c.send(hsr_frame);
    source.send(host_bytes, 4'd9);
    to_host.push_back(frame.data);
    to_host.push_back(untagged(hsr_frame));
    to_d.push_back(hsr_frame.data);
    to_b.push_back(host_bytes);
  end

  // Core reset while port 1 transmits and port 0 receives
  wait_mid_transmit(1, 40);
  wait_mid_receive(0, 20);
  fork
    watch_core_reset(0, violations);
  join_none
  sw.reset_core(8);
  apb.read(REG_ID, value, err);
  rsp_tb_env::check(!err && value == ID_VALUE && apb.last_cycles == 1,
                    $sformatf("first access after core reset: 0x%08x err %0d, %0d cycles", value,
                              err, apb.last_cycles));
  rsp_tb_env::check(violations == 0,
                    $sformatf("pready or s_axis_tready high in %0d cycles of core reset",
                              violations));
  fork
    watch_tready(0, first_ready);
  join_none

  // Registers and counters are back at their reset values
  apb.read_ok(port_reg(0, REG_PORT_CTRL), value);
  rsp_tb_env::check(value == CTRL_CUT_THROUGH, $sformatf("PORT_CTRL after core reset 0x%08x",
                                                         value));
  apb.read_ok(counter_reg(0, CNT_RX_GOOD), value);
  rsp_tb_env::check(value == 0, $sformatf("RX_GOOD of port 0 after core reset %0d", value));
  apb.read_ok(counter_reg(6, CNT_RX_GOOD), value);
  rsp_tb_env::check(value == 0, $sformatf("RX_GOOD of port 6 after core reset %0d", value));

  setup_hsr(0);
  wait_init_done(0, last_busy, first_done);
  rsp_tb_env::check(first_ready > last_busy,
                    $sformatf("s_axis_tready high at cycle %0d, init still running at %0d",
                              first_ready, last_busy));

  // Old traffic drains. Everything at the host or on the wire is whole or cut cleanly.
  ring_a.wait_idle(400_000);
  ring_c.wait_idle(400_000);
  source.wait_idle(400_000);
  wait_quiet(0);
  check_egress("core reset", ring_b, to_b, whole, cut);
  rsp_tb_env::check(cut <= 1, $sformatf("port 1 sent %0d cut frames", cut));
  rsp_tb_env::note($sformatf("port 1: %0d whole and %0d cut frames, host source dropped %0d", whole,
                             cut, source.dropped));
  after_reset = 0;
  foreach (source.accepted[i]) begin
    bit found = 1'b0;
    if (source.accept_times[i] < sw.released_at) continue;
    after_reset++;
    foreach (ring_b.received[j]) begin
      if (ring_b.received[j].fcs_ok && ring_b.received[j].data == source.accepted[i]) found = 1'b1;
    end
    rsp_tb_env::check(found, $sformatf("host frame %0d, taken after core reset, not sent whole",
                                       i));
  end
  rsp_tb_env::check(after_reset > 0, "no host frame was waiting when core reset ended");
  check_egress("core reset", ring_d, to_d, whole, cut);
  rsp_tb_env::check(cut <= 1, $sformatf("port 3 sent %0d cut frames", cut));
  void'(check_host_frames("core reset", host.packets, to_host));

  // Traffic after reset is whole
  host_before = host.packets.size();
  ring_b.clear();
  to_b.delete();
  new_frames.delete();
  for (int i = 0; i < 6; i++) begin
    rsp_frame frame = data_frame(GROUP_ADDR, PEER_ADDR, $urandom_range(60, 600));
    bytes_t   host_bytes = data_frame(GROUP_ADDR, HOST_ADDR, $urandom_range(60, 600)).data;
    ring_a.send(frame);
    source.send(host_bytes, 4'd9);
    to_host.push_back(frame.data);
    new_frames.push_back(frame.data);
    to_b.push_back(host_bytes);
  end
  host.wait_packets(host_before + 6, 200_000, ok);
  ring_b.wait_received(6, 200_000, ok);
  wait_quiet(0);
  rsp_tb_env::check(host.packets.size() == host_before + 6,
                    $sformatf("host got %0d of 6 frames after core reset",
                              host.packets.size() - host_before));
  check_egress("after core reset", ring_b, to_b, whole, cut);
  rsp_tb_env::check(whole == 6 && cut == 0,
                    $sformatf("port 1 after core reset: %0d whole, %0d cut frames", whole, cut));
  void'(check_host_frames("after core reset", host.packets, to_host));
  foreach (new_frames[i]) begin
    bit found = 1'b0;
    foreach (host.packets[j]) if (host.packets[j].data == new_frames[i]) found = 1'b1;
    rsp_tb_env::check(found, $sformatf("frame %0d sent after core reset missing at the host", i));
  end
endtask

// RESET_RX
task automatic test_reset_rx();
  rsp_node      sw = rsp_tb_env::node(0);
  rsp_axis_sink host = rsp_tb_env::host_rx(0);
  rsp_gmii_phy  ring_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy  ring_b = rsp_tb_env::phy(0, 1);
  rsp_gmii_phy  ring_c = rsp_tb_env::phy(0, 2);
  rsp_frame     sent_a[$];
  bytes_t       to_host[$];
  bytes_t       to_b[$];
  rsp_frame     first_frame;
  rsp_frame     next_frame;
  rsp_frame     lost_frame;
  rsp_frame     last_frame;
  int           first_taken;
  counters_t    earlier;
  counters_t    later;
  int           cut_index[$];
  int           whole;
  int           cut;
  bit           ok;

  bring_up(0);
  setup_hsr(0);
  read_counters(0, 0, earlier);

  for (int i = 0; i < 16; i++) begin
    rsp_frame hsr_frame = tagged_frame(GROUP_ADDR, PEER_ADDR, $urandom_range(300, 700), 16'(i + 1));
    rsp_frame frame = data_frame(GROUP_ADDR, PEER_ADDR, $urandom_range(60, 300));
    ring_a.send(hsr_frame);
    ring_c.send(frame);
    sent_a.push_back(hsr_frame);
    to_host.push_back(untagged(hsr_frame));
    to_host.push_back(frame.data);
    to_b.push_back(hsr_frame.data);
  end

  // A receive reset in mid-frame, with the rest of the frame still arriving after it
  wait_mid_receive(0, 100);
  cut_index.push_back(ring_a.sent_count);
  sw.reset_rx(0, 8);

  // A second one in the last frame, which the PHY ends. A frame whose preamble starts in the
  // first cycle after it may be refused while the port FIFO flushes, but never taken in part.
  // The next one must be taken.
  while (ring_a.settled_queued() > 1) #8ns;
  wait_mid_receive(0, 100);
  cut_index.push_back(ring_a.sent_count);
  ring_a.abort();
  first_frame = tagged_frame(GROUP_ADDR, PEER_ADDR, 200, 16'h0F00);
  next_frame  = tagged_frame(GROUP_ADDR, PEER_ADDR, 200, 16'h0F01);
  sw.reset_rx(0, 8);
  ring_a.send(first_frame);
  ring_a.send(next_frame);
  to_host.push_back(untagged(first_frame));
  to_b.push_back(first_frame.data);
  to_host.push_back(untagged(next_frame));
  to_b.push_back(next_frame.data);

  // A third one a few bytes after an SFD, before the frame's first word crosses into the core,
  // loses that frame whole. The frame after it is taken.
  ring_a.wait_idle(400_000);
  wait_quiet(0);
  lost_frame = tagged_frame(GROUP_ADDR, PEER_ADDR, 400, 16'h0F02);
  last_frame = tagged_frame(GROUP_ADDR, PEER_ADDR, 200, 16'h0F03);
  ring_a.send(lost_frame);
  wait_mid_receive(0, 12);
  sw.reset_rx(0, 8);
  ring_a.wait_idle(400_000);
  #2us;
  ring_a.send(last_frame);
  to_host.push_back(untagged(last_frame));
  to_b.push_back(last_frame.data);

  ring_a.wait_idle(400_000);
  ring_c.wait_idle(400_000);
  wait_quiet(0);
  read_counters(0, 0, later);

  // The cut frames went nowhere whole, every other frame went everywhere once
  first_taken = 0;
  foreach (host.packets[j]) if (host.packets[j].data == untagged(first_frame)) first_taken = 1;
  rsp_tb_env::note($sformatf("frame starting in the first cycle after the reset was %s",
                             first_taken ? "taken" : "refused"));
  void'(check_host_frames("receive reset", host.packets, to_host));
  foreach (cut_index[i]) begin
    foreach (host.packets[j]) begin
      rsp_tb_env::check(host.packets[j].data != untagged(sent_a[cut_index[i]]),
                        $sformatf("frame %0d cut by a receive reset reached the host",
                                  cut_index[i]));
    end
  end
  foreach (to_host[i]) begin
    bit found = 1'b0;
    foreach (host.packets[j]) if (host.packets[j].data == to_host[i]) found = 1'b1;
    if (!found) rsp_tb_env::note($sformatf("not at the host: frame %0d of %0d", i, to_host.size()));
  end
  rsp_tb_env::check(host.packets.size() == to_host.size() - 3 + first_taken,
                    $sformatf("host got %0d frames, expected %0d", host.packets.size(),
                              to_host.size() - 3 + first_taken));
  check_egress("receive reset", ring_b, to_b, whole, cut);
  rsp_tb_env::check(whole == to_b.size() - 3 + first_taken && cut <= 2,
                    $sformatf("port 1 sent %0d whole and %0d cut frames, expected %0d whole", whole,
                              cut, to_b.size() - 3 + first_taken));
  rsp_tb_env::check(ring_b.received.size() > 0 && ring_b.received[$].data == last_frame.data,
                    "frame after a receive reset was not forwarded");
  foreach (host.packets[j]) begin
    rsp_tb_env::check(host.packets[j].data != untagged(lost_frame),
                      "frame lost to a receive reset reached the host");
  end
  foreach (ring_b.received[j]) begin
    rsp_tb_env::check(ring_b.received[j].data != lost_frame.data,
                      "frame lost to a receive reset was forwarded");
  end
  check_delta("receive reset", 0, earlier, later, CNT_RX_GOOD, sent_a.size() + first_taken);
  check_delta("receive reset", 0, earlier, later, CNT_ERRORED, 2);
  check_delta("receive reset", 0, earlier, later, CNT_RX_RESET_LOST, 1);
endtask

// RESET_TX
task automatic test_reset_tx();
  rsp_node        sw = rsp_tb_env::node(0);
  rsp_axis_sink   host = rsp_tb_env::host_rx(0);
  rsp_axis_source source = rsp_tb_env::host_tx(0);
  rsp_gmii_phy    ring_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy    ring_b = rsp_tb_env::phy(0, 1);
  bytes_t         to_host[$];
  bytes_t         to_b[$];
  bytes_t         first_frame;
  counters_t      earlier;
  counters_t      later;
  int             whole;
  int             cut;
  int             index;
  int             busy_cycles;
  int unsigned    sent_count;
  bit             ok;

  bring_up(0);
  setup_hsr(0);
  read_counters(0, 1, earlier);

  for (int i = 0; i < 16; i++) begin
    rsp_frame frame = data_frame(GROUP_ADDR, PEER_ADDR, $urandom_range(60, 400));
    bytes_t   host_bytes = data_frame(GROUP_ADDR, HOST_ADDR, $urandom_range(400, 900)).data;
    ring_a.send(frame);
    source.send(host_bytes, 4'd9);
    to_host.push_back(frame.data);
    to_b.push_back(host_bytes);
  end

  // Transmit reset in mid-frame once every host frame is queued, so that frames are taken and
  // dropped during it; the lines are low from the first edge that samples it
  source.wait_idle(400_000);
  wait_mid_transmit(1, 60);
  fork
    watch_tx_reset(0, 1, busy_cycles);
  join_none
  sw.reset_tx(1, 400);
  rsp_tb_env::check(busy_cycles == 0,
                    $sformatf("gmii_tx_en or gmii_tx_er high in %0d cycles of transmit reset",
                              busy_cycles));
  first_frame = data_frame(GROUP_ADDR, HOST_ADDR, 300).data;
  source.wait_idle(400_000);
  source.send(first_frame, 4'd9);
  to_b.push_back(first_frame);

  ring_a.wait_idle(400_000);
  source.wait_idle(400_000);
  wait_quiet(0);
  read_counters(0, 1, later);

  // Port 1 sent whole frames in host order, one cut frame, and the frame after the reset
  check_egress("transmit reset", ring_b, to_b, whole, cut, 1'b0);
  rsp_tb_env::note($sformatf("port 1: %0d whole and %0d cut frames of %0d", whole, cut,
                             to_b.size()));
  rsp_tb_env::check(cut <= 1, $sformatf("port 1 sent %0d cut frames", cut));
  index = 0;
  foreach (ring_b.received[i]) begin
    if (!ring_b.received[i].fcs_ok) continue;
    while (index < to_b.size() && to_b[index] != ring_b.received[i].data) index++;
    rsp_tb_env::check(index < to_b.size(), $sformatf("port 1 frame %0d out of host order", i));
  end
  rsp_tb_env::check(ring_b.received.size() > 0 && ring_b.received[$].data == first_frame &&
                    ring_b.received[$].fcs_ok,
                    "first frame after the transmit reset was not sent whole");
  sent_count = delta(earlier, later, CNT_TX_FRAMES);
  rsp_tb_env::check(sent_count == whole,
                    $sformatf("TX_FRAMES of port 1 moved by %0d with %0d whole frames sent",
                              sent_count, whole));
  rsp_tb_env::check(delta(earlier, later, CNT_TX_UNDERRUN) == 0,
                    "transmit reset counted as underrun");

  // The reset falls 60 bytes into a frame, so no frame ended just before it. Every frame handed
  // to port 1 and not sent whole counts TX_RESET_DROP: the cut one, any in the transmit FIFO and
  // those taken from the queue during the reset.
  rsp_tb_env::check(to_b.size() - whole - cut > 0, "no frame was queued during the reset");
  check_delta("transmit reset", 1, earlier, later, CNT_TX_RESET_DROP, to_b.size() - whole);

  // Receive side and host path untouched
  rsp_tb_env::check(host.packets.size() == to_host.size(), $sformatf("host got %0d of %0d frames",
                                                                     host.packets.size(),
                                                                     to_host.size()));
  void'(check_host_frames("transmit reset", host.packets, to_host));
endtask

// RESET_TX_COUNT
// Short host frames for port 1 alone keep whole frames in its transmit FIFO, and the transmit
// reset falls at a random point of the stream. Every frame counts once, in TX_FRAMES when it left
// whole or in TX_RESET_DROP. A frame whose FCS ended less than 100 ns before the reset may be in
// either.
localparam realtime RESET_TX_EITHER = 100ns;

task automatic reset_tx_trial(int trial, int frames, int shortest, int longest);
  rsp_node        sw = rsp_tb_env::node(0);
  rsp_axis_source source = rsp_tb_env::host_tx(0);
  rsp_gmii_phy    ring_b = rsp_tb_env::phy(0, 1);
  counters_t      earlier;
  counters_t      later;
  bytes_t         sent                            [$];
  int             whole = 0;
  int             cut = 0;
  int             either = 0;
  int             index = 0;
  int unsigned    counted;
  int unsigned    dropped;
  realtime        reset_at;

  read_counters(0, 1, earlier);
  ring_b.clear();
  for (int i = 0; i < frames; i++) begin
    bytes_t bytes = data_frame(GROUP_ADDR, HOST_ADDR, $urandom_range(longest, shortest)).data;
    source.send(bytes, 4'd9);
    sent.push_back(bytes);
  end
  wait_mid_transmit(1, 1);
  #($urandom_range(3000) * 1ns);

  // The reset falls at the next transmit clock edge, within 8 ns
  reset_at = $realtime;
  sw.reset_tx(1, 40);
  source.wait_idle(400_000);
  wait_quiet(0);
  read_counters(0, 1, later);

  // Whole frames in host order, with the frames lost at the reset left out
  foreach (ring_b.received[i]) begin
    rsp_frame frame = ring_b.received[i];
    realtime  fcs_end = frame.sfd_time + (frame.data.size() + FCS_BYTES) * 8ns;
    if (!frame.fcs_ok) begin
      cut++;
      continue;
    end
    while (index < sent.size() && padded(sent[index]) != frame.data) index++;
    rsp_tb_env::check(
        index < sent.size(), $sformatf(
        "trial %0d: port 1 frame %0d is no host frame whole, or out of order", trial, i));
    index++;
    whole++;
    if (fcs_end < reset_at + 8ns && fcs_end > reset_at - RESET_TX_EITHER) either++;
  end
  counted = delta(earlier, later, CNT_TX_FRAMES);
  dropped = delta(earlier, later, CNT_TX_RESET_DROP);
  rsp_tb_env::note($sformatf(
                   "trial %0d: %0d frames, %0d whole, %0d cut, TX_FRAMES %0d, TX_RESET_DROP %0d",
                   trial,
                   frames,
                   whole,
                   cut,
                   counted,
                   dropped
                   ));
  rsp_tb_env::check(cut <= 1, $sformatf("trial %0d: port 1 sent %0d cut frames", trial, cut));
  rsp_tb_env::check(counted <= whole && counted + either >= whole, $sformatf(
                    "trial %0d: TX_FRAMES moved by %0d with %0d whole frames, %0d of them ended just before the reset",
                    trial,
                    counted,
                    whole,
                    either
                    ));
  rsp_tb_env::check(counted + dropped == frames, $sformatf(
                    "trial %0d: TX_FRAMES %0d and TX_RESET_DROP %0d for %0d frames handed to port 1",
                    trial,
                    counted,
                    dropped,
                    frames
                    ));
  rsp_tb_env::check(delta(earlier, later, CNT_TX_UNDERRUN) == 0, $sformatf(
                    "trial %0d: transmit reset counted as underrun", trial));
endtask

task automatic test_reset_tx_count();
  bring_up(0);
  setup_hsr(0);
  for (int trial = 0; trial < 12; trial++) reset_tx_trial(trial, 12, 60, 160);
  for (int trial = 12; trial < 16; trial++) reset_tx_trial(trial, 6, 60, 1500);
endtask
