// PEER DELAY

localparam realtime PDELAY_LIMIT = 2.5ns;
localparam int PDELAY_INTERVAL_US = 50;
localparam int PDELAY_INTERVALS = 12;

// Time from the SFD leaving one port to the SFD arriving at the other, from the wire monitors.
function automatic realtime pdelay_cable(int from_port, int to_port, output int frames);
  rsp_gmii_phy sender = rsp_tb_env::phy(0, from_port);
  rsp_gmii_phy receiver = rsp_tb_env::phy(0, to_port);
  realtime sum = 0;
  frames = 0;
  foreach (sender.received[i]) begin
    if (i >= receiver.delivered.size()) break;
    if (!sender.received[i].same(receiver.delivered[i])) begin
      rsp_tb_log::error($sformatf("frame %0d from port %0d differs at port %0d", i, from_port,
                                  to_port));
      continue;
    end
    sum += receiver.delivered[i].sfd_time - sender.received[i].sfd_time;
    frames++;
  end
  return frames == 0 ? 0 : sum / frames;
endfunction

// Ring ports 0 and 1 of one node cabled to each other at opposite clock offsets, peer delay
// on both: tagged frames on the wire, the turnaround in every Pdelay_Resp, and a valid link
// delay within the bound of the interface specification.
task automatic test_pdelay_loop();
  rsp_apb_master apb = rsp_tb_env::apb(0);
  rsp_gmii_phy port_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy port_b = rsp_tb_env::phy(0, 1);
  bit [31:0] value;
  bit [31:0] sent[2];
  bit [31:0] received[2];
  bit [31:0] answered[2];
  bit [31:0] missed[2];
  int frames;
  int checked_turn = 0;
  realtime cable[2];
  realtime expected;
  realtime measured;

  ring_cable(1, 6'b00_0011);
  port_a.tx_ppm = 100.0;
  port_b.tx_ppm = -100.0;
  ring_start(1);
  apb.write_ok(REG_PD_INTERVAL, PDELAY_INTERVAL_US);
  apb.write_ok(REG_PD_CTRL, 32'h3);
  #(PDELAY_INTERVALS * PDELAY_INTERVAL_US * 1us + 20us);
  apb.read_ok(REG_PD_VALID, value);
  rsp_tb_env::check(value == 32'h3, $sformatf("PD_VALID 0x%0x with peer delay running", value));
  for (int p = 0; p < 2; p++) begin
    apb.read_ok(port_reg(p, REG_PORT_STATUS_OFFSET), value);
    rsp_tb_env::check(value[PORT_STATUS_LINK_DELAY_VALID],
                      $sformatf("PORT_STATUS of port %0d shows the link delay valid", p));
  end
  apb.write_ok(REG_PD_CTRL, 32'h0);
  #(20us);

  for (int p = 0; p < 2; p++) begin
    apb.read_ok(pd_port_reg(p, REG_PD_REQ_SENT), sent[p]);
    apb.read_ok(pd_port_reg(p, REG_PD_RESP_RCVD), received[p]);
    apb.read_ok(pd_port_reg(p, REG_PD_RESP_SENT), answered[p]);
    apb.read_ok(pd_port_reg(p, REG_PD_RESP_MISSED), missed[p]);
    rsp_tb_env::check(sent[p] >= PDELAY_INTERVALS - 1 && sent[p] <= PDELAY_INTERVALS + 1,
                      $sformatf("port %0d sent %0d requests in %0d intervals", p, sent[p],
                                PDELAY_INTERVALS));
    // A request in flight when peer delay is turned off may go unanswered.
    rsp_tb_env::check((received[p] == sent[p] || received[p] + 1 == sent[p]) && missed[p] == 0,
                      $sformatf("port %0d: %0d responses, %0d missed of %0d", p, received[p],
                                missed[p], sent[p]));
  end
  rsp_tb_env::check((answered[0] == sent[1] || answered[0] + 1 == sent[1]) &&
                    (answered[1] == sent[0] || answered[1] + 1 == sent[0]),
                    $sformatf("answers %0d and %0d to requests %0d and %0d", answered[0],
                              answered[1], sent[1], sent[0]));
  apb.read_ok(REG_PD_VALID, value);
  rsp_tb_env::check(value == 0, "link delays invalid once peer delay is off");

  // Every frame on the wire is a tagged peer delay message with a good FCS.
  foreach (port_b.received[i]) begin
    rsp_frame f = port_b.received[i];
    rsp_tb_env::check(f.fcs_ok && f.data.size() == 74 && f.get16(12) == 16'h892F &&
                      f.get16(18) == 16'h88F7 && f.data[0] == 8'h01 && f.data[5] == 8'h0E,
                      $sformatf("frame %0d from port 1 is a tagged peer delay message", i));
  end

  // The turnaround in each Pdelay_Resp from port 0 against the wire times.
  for (int i = 0, j = 0; i < port_a.received.size(); i++) begin
    rsp_frame resp = port_a.received[i];
    realtime turn;
    longint corr;
    if (resp.data.size() < 74 || resp.data[20] != 8'h03) continue;
    while (j < port_a.delivered.size() &&
           !(port_a.delivered[j].data[20] == 8'h02 &&
             port_a.delivered[j].get16(50) == resp.get16(50)))
      j++;
    if (j == port_a.delivered.size()) begin
      rsp_tb_log::error($sformatf("Pdelay_Resp %0d answers no request seen on port 0", i));
      break;
    end
    corr = 0;
    for (int b = 0; b < 8; b++) corr = (corr << 8) | longint'(resp.data[28+b]);
    turn = resp.sfd_time - port_a.delivered[j].sfd_time;
    rsp_tb_env::check(corr / 65536.0 * 1ns - turn <= PDELAY_LIMIT &&
                      turn - corr / 65536.0 * 1ns <= PDELAY_LIMIT,
                      $sformatf("turnaround %0.3f ns in the correctionField, %0.3f ns on the wire",
                                corr / 65536.0, turn / 1ns));
    checked_turn++;
  end
  rsp_tb_env::check(checked_turn >= PDELAY_INTERVALS - 1,
                    $sformatf("%0d turnarounds checked", checked_turn));

  // Link delay, from the last valid value
  cable[0] = pdelay_cable(0, 1, frames);
  cable[1] = pdelay_cable(1, 0, frames);
  expected = (cable[0] + cable[1]) / 2;
  for (int p = 0; p < 2; p++) begin
    apb.read_ok(pd_port_reg(p, REG_PD_DELAY), value);
    measured = $signed(value) / 65536.0 * 1ns;
    $display("MEASURE pdelay port %0d link delay %0.3f ns, cables %0.3f and %0.3f ns", p,
             measured / 1ns, cable[0] / 1ns, cable[1] / 1ns);
    rsp_tb_env::check(measured - expected <= PDELAY_LIMIT && expected - measured <= PDELAY_LIMIT,
                      $sformatf("port %0d link delay %0.3f ns, cable %0.3f ns", p, measured / 1ns,
                                expected / 1ns));
  end
  rsp_tb_env::check(rsp_tb_env::host_rx(0).packets.size() == 0,
                    "no peer delay frame reaches the host");
endtask


localparam realtime PD_BOUND = 2.5ns;  // a good sample against the cable, one-step peer
localparam realtime PD_BOUND_TWO_STEP = 3ns;  // the same with a two-step peer
localparam realtime PD_TURNAROUND_LIMIT = 2.5ns;  // our one-step answer, two timestamps
localparam bit [47:0] PD_PEER_BASE = 48'h0015_4E00_0A00;

rsp_model_pkg::rsp_ptp_peer pd_peers[int];  // by node x 8 + port

// Counters of one port's exchanges, read through the peer delay registers.
typedef struct {
  longint req_sent;
  longint resp_rcvd;
  longint missed;
  longint two_step;
  longint resp_sent;
} pd_counts_t;

task automatic pd_configure(int node, int interval_us, int shift, int lost_limit);
  rsp_apb_master apb = rsp_tb_env::apb(node);
  apb.write_ok(REG_PD_INTERVAL, 32'(interval_us));
  apb.write_ok(REG_PD_FILTER, 32'(shift));
  apb.write_ok(REG_PD_LOST_LIMIT, 32'(lost_limit));
endtask

task automatic pd_read(int node, int port, bit [15:0] offset, output longint value);
  bit [31:0] word;
  rsp_tb_env::apb(node).read_ok(pd_port_reg(port, offset), word);
  value = longint'(word);
endtask

task automatic pd_read_counts(int node, int port, output pd_counts_t counts);
  pd_read(node, port, REG_PD_REQ_SENT, counts.req_sent);
  pd_read(node, port, REG_PD_RESP_RCVD, counts.resp_rcvd);
  pd_read(node, port, REG_PD_RESP_MISSED, counts.missed);
  pd_read(node, port, REG_PD_TWO_STEP, counts.two_step);
  pd_read(node, port, REG_PD_RESP_SENT, counts.resp_sent);
endtask

task automatic pd_valid(int node, int port, output bit valid);
  bit [31:0] flags;
  bit [31:0] status;
  rsp_tb_env::apb(node).read_ok(REG_PD_VALID, flags);
  rsp_tb_env::apb(node).read_ok(port_reg(port, REG_PORT_STATUS_OFFSET), status);
  valid = flags[port];
  rsp_tb_env::check(status[PORT_STATUS_LINK_DELAY_VALID] == flags[port], $sformatf(
                    "n%0d port %0d: PORT_STATUS.LINK_DELAY_VALID is %0d, PD_VALID has %0d",
                    node,
                    port,
                    status[PORT_STATUS_LINK_DELAY_VALID],
                    flags[port]
                    ));
endtask

// The filtered link delay and the last sample against the cable.
task automatic pd_check_delay(int node, int port, realtime cable, realtime bound, int shift,
                              output longint delay);
  longint sample;
  real delay_ns;
  real sample_ns;
  real truncation = real'(1 << shift) / 65536.0;
  pd_read(node, port, REG_PD_DELAY, delay);
  pd_read(node, port, REG_PD_SAMPLE, sample);
  delay = longint'(int'(delay));
  sample = longint'(int'(sample));
  delay_ns = real'(delay) / 65536.0;
  sample_ns = real'(sample) / 65536.0;
  $display("MEASURE n%0d p%0d link delay %0.3f ns, last sample %0.3f ns, cable %0.3f ns", node,
           port, delay_ns, sample_ns, cable / 1ns);
  rsp_tb_env::check(
      sample_ns - cable / 1ns <= bound / 1ns && cable / 1ns - sample_ns <= bound / 1ns, $sformatf(
      "n%0d port %0d: last link delay sample %0.3f ns, cable %0.3f ns, bound %0.2f ns",
      node,
      port,
      sample_ns,
      cable / 1ns,
      bound / 1ns
      ));
  rsp_tb_env::check(
      delay_ns - cable / 1ns <= bound / 1ns + truncation &&
                    cable / 1ns - delay_ns <= bound / 1ns + truncation,
      $sformatf(
      "n%0d port %0d: filtered link delay %0.3f ns, cable %0.3f ns, bound %0.2f ns",
      node,
      port,
      delay_ns,
      cable / 1ns,
      bound / 1ns + truncation
      ));
endtask

// FRAMES ON THE WIRE

// Port identity of a switch port: its clock identity register, or the EUI-64 of its node address
// while the register is zero.
function automatic bit [79:0] pd_identity(bit [47:0] addr, int port, bit [63:0] clock_id);
  if (clock_id != 0) return {clock_id, 16'(port + 1)};
  return rsp_model_pkg::model_port_identity(addr, 16'(port + 1));
endfunction

// The request or response this switch must send, before its HSR tag and correctionField.
function automatic rsp_model_pkg::rsp_model_frame pd_expected(
    bit [3:0] msg, bit [47:0] addr, int port, bit [15:0] seq_id, bit [79:0] requesting = '0,
    bit [7:0] domain = 8'd0, bit [63:0] clock_id = '0);
  return rsp_model_pkg::model_make_ptp(
      msg,
      addr,
      pd_identity(addr, port, clock_id),
      seq_id,
      64'd0,
      1'b0,
      '0,
      requesting,
      1'b0,
      16'h0,
      domain,
      4'h0
  );
endfunction

function automatic void pd_expect_line(string pcap, int number, string field, string value);
  model_board.add_expect_line(pcap, $sformatf("%0d %s %s", number, field, value));
endfunction

// Every peer delay frame a port sent: requests numbered from zero in the layout of the interface
// specification, one response for every request that came in, with the turnaround in its
// correctionField, the HSR tag on a ring port, and nothing that came from elsewhere. Returns the
// counts of requests and responses sent and the HSR sequence numbers used.
function automatic void pd_check_frames(int node, int port, bit with_tag, output int requests,
                                        output int responses, output int answered_own,
                                        ref bit used_seq[int], input realtime answer_from = 0,
                                        input realtime answer_until = 1s,
                                        input bit [63:0] clock_id = '0);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
  bit [47:0] addr = ring_node_addr(node);
  string pcap = $sformatf("n%0d_p%0d_out", node, port);
  rsp_model_pkg::rsp_model_frame incoming[$];
  bit answered[int];
  bit [79:0] own_identity = pd_identity(addr, port, clock_id);
  bit answered_seq[int];
  requests  = 0;
  responses = 0;
  foreach (phy.delivered[i]) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
        phy.delivered[i]
    );
    if (!frame.fcs_ok || !frame.is_ptp()) continue;
    if (frame.ptp_msg() == PTP_PDELAY_REQ) incoming.push_back(frame);
    if (frame.ptp_msg() == PTP_PDELAY_RESP && rsp_model_pkg::model_ptp_requesting(
            frame
        ) == own_identity)
      answered_seq[frame.ptp_seq_id()] = 1'b1;
  end

  foreach (phy.received[i]) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(phy.received[i]);
    rsp_model_pkg::rsp_model_frame expected;
    string at = $sformatf("n%0d p%0d frame %0d", node, port, i + 1);
    int match = -1;
    if (frame.dst() != rsp_model_pkg::MAC_PTP_PDELAY) continue;
    rsp_tb_env::check(frame.fcs_ok, $sformatf("%s: peer delay frame with a bad FCS", at));
    rsp_tb_env::check(frame.src() == addr, $sformatf(
                      "%s: peer delay frame from %012h left, only our own may: %s",
                      at,
                      frame.src(),
                      frame.describe()
                      ));
    if (frame.src() != addr || !frame.is_ptp()) continue;
    rsp_tb_env::check(frame.has_hsr() == with_tag, $sformatf(
                      "%s: peer delay frame %s an HSR tag", at, with_tag ? "without" : "with"));
    if (frame.has_hsr()) begin
      rsp_tb_env::check(frame.hsr_path() == {3'd0, 1'(port)}, $sformatf(
                        "%s: HSR path %0h, expected %0h", at, frame.hsr_path(), port % 2));
      rsp_tb_env::check(int'(frame.hsr_lsdu()) == frame.length() - rsp_model_pkg::ETH_HDR_BYTES,
                        $sformatf(
                        "%s: LSDU size %0d for %0d bytes", at, frame.hsr_lsdu(), frame.length()));
      rsp_tb_env::check(!used_seq.exists(frame.hsr_seq()), $sformatf(
                        "%s: HSR sequence number %0d used twice", at, frame.hsr_seq()));
      used_seq[frame.hsr_seq()] = 1'b1;
    end

    case (frame.ptp_msg())
      PTP_PDELAY_REQ: begin
        expected = pd_expected(PTP_PDELAY_REQ, addr, port, 16'(requests), '0, 8'd0, clock_id);
        requests++;
      end
      PTP_PDELAY_RESP: begin
        foreach (incoming[j]) begin
          if (match < 0 && !answered.exists(
                  j
              ) && incoming[j].ptp_seq_id() == frame.ptp_seq_id() &&
                  rsp_model_pkg::model_ptp_source(
                  incoming[j]
              ) == rsp_model_pkg::model_ptp_requesting(
                  frame
              ))
            match = j;
        end
        rsp_tb_env::check(match >= 0, $sformatf(
                          "%s: response to no request: %s", at, frame.describe()));
        if (match < 0) continue;
        answered[match] = 1'b1;
        responses++;
        expected = pd_expected(
            PTP_PDELAY_RESP,
            addr,
            port,
            incoming[match].ptp_seq_id(),
            rsp_model_pkg::model_ptp_source(
                incoming[match]
            ),
            rsp_model_pkg::model_ptp_domain(
                incoming[match]),
            clock_id
        );
        begin
          realtime turnaround = frame.sfd_time - incoming[match].sfd_time;
          real written = real'(frame.ptp_correction() - incoming[match].ptp_correction()) / 65536.0;
          real error = written - turnaround / 1ns;
          rsp_tb_env::check(
              error <= PD_TURNAROUND_LIMIT / 1ns && -error <= PD_TURNAROUND_LIMIT / 1ns, $sformatf(
              "%s: turnaround written %0.3f ns, true %0.3f ns", at, written, turnaround / 1ns));
        end
      end
      default: begin
        rsp_tb_env::check(1'b0, $sformatf(
                          "%s: unexpected peer delay message: %s", at, frame.describe()));
        continue;
      end
    endcase

    // Byte for byte, with the tag and the correctionField taken from what was sent
    if (frame.has_hsr()) expected.insert_hsr_tag(frame.hsr_path(), frame.hsr_seq());
    expected.set_ptp_correction(frame.ptp_correction());
    rsp_tb_env::check(expected.data == frame.data, $sformatf(
                      "%s: %s differs from the specified layout, %s",
                      at,
                      frame.describe(),
                      diff_text(
                          frame.data, expected.data
                      )
                      ));
    pd_expect_line(pcap, i + 1, "ptp.v2.messagetype", $sformatf("0x%02x", frame.ptp_msg()));
    pd_expect_line(pcap, i + 1, "ptp.v2.sequenceid", $sformatf("%0d", expected.ptp_seq_id()));
    pd_expect_line(pcap, i + 1, "ptp.v2.sourceportid", $sformatf("%0d", port + 1));
    pd_expect_line(pcap, i + 1, "ptp.v2.controlfield", "5");
    pd_expect_line(pcap, i + 1, "ptp.v2.domainnumber", $sformatf(
                   "%0d", rsp_model_pkg::model_ptp_domain(expected)));
    pd_expect_line(pcap, i + 1, "ptp.v2.logmessageperiod", "127");
    if (frame.ptp_msg() == PTP_PDELAY_RESP) begin
      bit [79:0] requesting = rsp_model_pkg::model_ptp_requesting(expected);
      pd_expect_line(pcap, i + 1, "ptp.v2.flags.twostep", "False");
      pd_expect_line(pcap, i + 1, "ptp.v2.pdrs.requestingsourceportid", $sformatf(
                     "%0d", requesting[15:0]));
    end
  end
  answered_own = 0;
  for (int seq_id = 0; seq_id < requests; seq_id++) answered_own += answered_seq.exists(seq_id);
  foreach (incoming[j]) begin
    if (incoming[j].sfd_time < answer_from || incoming[j].sfd_time > answer_until) continue;
    rsp_tb_env::check(answered.exists(j), $sformatf(
                      "n%0d p%0d: request %0d from the peer at %0.1f ns was never answered",
                      node,
                      port,
                      incoming[j].ptp_seq_id(),
                      incoming[j].sfd_time / 1ns
                      ));
  end
endfunction

// Counters against what crossed the wire, after peer delay has been switched off and the last
// exchange has closed.
task automatic pd_check_counts(int node, int port, pd_counts_t start_counts, int requests,
                               int responses, int answered, int two_step, int missed);
  pd_counts_t now;
  pd_read_counts(node, port, now);
  rsp_tb_env::check(now.req_sent - start_counts.req_sent == requests, $sformatf(
                    "n%0d p%0d: PD_REQ_SENT moved by %0d, %0d requests left",
                    node,
                    port,
                    now.req_sent - start_counts.req_sent,
                    requests
                    ));
  rsp_tb_env::check(now.resp_sent - start_counts.resp_sent == responses, $sformatf(
                    "n%0d p%0d: PD_RESP_SENT moved by %0d, %0d responses left",
                    node,
                    port,
                    now.resp_sent - start_counts.resp_sent,
                    responses
                    ));
  rsp_tb_env::check(now.resp_rcvd - start_counts.resp_rcvd == answered, $sformatf(
                    "n%0d p%0d: PD_RESP_RCVD moved by %0d, the peer answered %0d requests",
                    node,
                    port,
                    now.resp_rcvd - start_counts.resp_rcvd,
                    answered
                    ));
  rsp_tb_env::check(now.two_step - start_counts.two_step == two_step, $sformatf(
                    "n%0d p%0d: PD_TWO_STEP moved by %0d, expected %0d",
                    node,
                    port,
                    now.two_step - start_counts.two_step,
                    two_step
                    ));
  rsp_tb_env::check(now.missed - start_counts.missed == missed, $sformatf(
                    "n%0d p%0d: PD_RESP_MISSED moved by %0d, expected %0d",
                    node,
                    port,
                    now.missed - start_counts.missed,
                    missed
                    ));
endtask

// No new exchange after the next tick, so that the last one completes and none is left to miss.
task automatic pd_wind_down(int node);
  rsp_tb_env::apb(node).write_ok(REG_PD_INTERVAL, 32'd1_000_000);
endtask

// ONE SWITCH, PEERS BEHIND THE PHY MODELS

// A peer on every GMII port: cables of different length, port clocks at +-100 ppm, one-step and
// two-step answers, HSR tags on the ring ports, and requests of the peers' own to be answered.
// A few one-step Syncs then check that the transparent clock adds the measured link delay, or
// LINK_DELAY where OVERRIDE is set.
task automatic test_pdelay_peers();
  localparam int IntervalUs = 20;
  localparam int Shift = 2;
  localparam int Intervals = 14;
  realtime cable[NUM_GMII];
  pd_counts_t start_counts[NUM_GMII];
  longint measured[NUM_GMII];
  bit used_seq[int];
  for (int port = 0; port < NUM_GMII; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    phy.rx_ppm   = port % 2 == 0 ? 100.0 : -100.0;
    phy.tx_ppm   = port % 2 == 0 ? -100.0 : 100.0;
    phy.rx_phase = real'($urandom_range(7999)) / 1000.0;
  end
  ring_start(1);
  pd_configure(0, IntervalUs, Shift, 3);
  for (int port = 0; port < NUM_GMII; port++) begin
    rsp_model_pkg::rsp_ptp_peer peer = new(0, port, PD_PEER_BASE + 48'(port));
    cable[port] = real'($urandom_range(300_000, 3_000)) * 1ps;
    peer.cable = cable[port];
    peer.two_step = port % 2 == 1;
    peer.with_tag = port < NUM_RING;
    peer.path = {3'd0, 1'(port % 2 == 0)};
    peer.request_every = (7 + port) * 1us;
    peer.start();
    pd_peers[port] = peer;
    ring_set_link_delay(0, port, 64'd777 << 16);
    pd_read_counts(0, port, start_counts[port]);
  end
  rsp_tb_env::apb(0).write_ok(REG_PD_CTRL, 32'h3F | 32'h08 << PD_CTRL_OVERRIDE_LSB);
  #(Intervals * IntervalUs * 1us);

  for (int port = 0; port < NUM_GMII; port++) begin
    bit valid;
    pd_valid(0, port, valid);
    rsp_tb_env::check(valid, $sformatf("n0 port %0d: link delay not valid", port));
    pd_check_delay(0, port, cable[port], port % 2 == 1 ? PD_BOUND_TWO_STEP : PD_BOUND, Shift,
                   measured[port]);
  end

  // Syncs through the ring ports, with the link delay the transparent clock must use
  for (int port = 0; port < NUM_RING; port++) begin
    model_board.nodes[0].link_delay[port] = port == 3 ? 64'd777 << 16 : measured[port];
  end
  for (int i = 0; i < 16; i++) begin
    ring_phy_send(0, i % NUM_RING, tc_sync(i, i % 3 == 1), 40);
    #700ns;
  end
  #(2 * IntervalUs * 1us);

  // Wind down, then switch off: the link delay is invalid at once
  for (int port = 0; port < NUM_GMII; port++) pd_peers[port].request_every = 0;
  pd_wind_down(0);
  #(3 * IntervalUs * 1us);
  ring_drain(5us);
  rsp_tb_env::apb(0).write_ok(REG_PD_CTRL, 32'h0);
  for (int port = 0; port < NUM_GMII; port++) begin
    bit valid;
    pd_valid(0, port, valid);
    rsp_tb_env::check(!valid, $sformatf(
                      "n0 port %0d: link delay still valid after ENABLE fell", port));
  end

  for (int port = 0; port < NUM_GMII; port++) begin
    int requests;
    int responses;
    int answered_own;
    rsp_model_pkg::rsp_ptp_peer peer = pd_peers[port];
    pd_check_frames(0, port, port < NUM_RING, requests, responses, answered_own, used_seq);
    rsp_tb_env::check(requests >= Intervals - 1, $sformatf(
                      "n0 p%0d: %0d requests in %0d intervals", port, requests, Intervals));
    rsp_tb_env::check(
        peer.requests_seen == requests && peer.ignored == 0 && peer.answered == requests, $sformatf(
        "n0 p%0d: the peer saw %0d requests and answered %0d of %0d",
        port,
        peer.requests_seen,
        peer.answered,
        requests
        ));
    rsp_tb_env::check(
        responses == peer.requests_sent, $sformatf(
        "n0 p%0d: %0d responses to %0d requests of the peer", port, responses, peer.requests_sent));
    pd_check_counts(0, port, start_counts[port], requests, responses, peer.answered,
                    peer.two_step ? peer.answered : 0, 0);
  end
  ring_check();
  rsp_tb_env::check(model_board.residence_error.size() > 0,
                    "no Sync had its correctionField checked");
endtask

// Lost responses, a receive reset during an exchange, and the invalid marking: port 0 loses five
// answers in a row with PD_LOST_LIMIT 3, port 1 loses two. Syncs from port 0 while its link
// delay is invalid get LINK_DELAY, and both ports measure again afterwards.
task automatic test_pdelay_lost();
  localparam int IntervalUs = 20;
  localparam int Shift = 1;
  realtime cable[2] = '{41.125ns, 9.5ns};
  pd_counts_t start_counts[2];
  longint measured;
  bit valid;
  bit used_seq[int];
  rsp_gmii_phy phy_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy phy_b = rsp_tb_env::phy(0, 1);
  phy_a.rx_ppm = -100.0;
  phy_a.tx_ppm = 100.0;
  phy_b.rx_ppm = 100.0;
  phy_b.tx_ppm = -100.0;
  ring_start(1);
  pd_configure(0, IntervalUs, Shift, 3);
  for (int port = 0; port < 2; port++) begin
    rsp_model_pkg::rsp_ptp_peer peer = new(0, port, PD_PEER_BASE + 48'(port));
    peer.cable = cable[port];
    peer.two_step = port == 1;
    peer.with_tag = 1'b1;
    peer.path = {3'd0, 1'(port == 0)};
    peer.start();
    pd_peers[port] = peer;
    pd_read_counts(0, port, start_counts[port]);
  end
  ring_set_link_delay(0, 0, 64'd123 << 16);
  rsp_tb_env::apb(0).write_ok(REG_PD_CTRL, 32'h03);
  #(6 * IntervalUs * 1us);
  pd_valid(0, 0, valid);
  rsp_tb_env::check(valid, "port 0: link delay not valid before the losses");

  // Port 0 answers nothing for five requests, port 1 skips two
  pd_peers[0].silent = 1'b1;
  pd_peers[1].silent = 1'b1;
  while (pd_peers[1].ignored < 2) #100ns;
  pd_peers[1].silent = 1'b0;
  while (pd_peers[0].ignored < 4) #100ns;
  #(IntervalUs * 1us / 2);
  pd_valid(0, 0, valid);
  rsp_tb_env::check(!valid, "port 0: link delay still valid after three missed exchanges");
  pd_valid(0, 1, valid);
  rsp_tb_env::check(valid, "port 1: link delay invalid after two missed exchanges");

  // Syncs from port 0 while its measurement is invalid
  model_board.nodes[0].link_delay[0] = 64'd123 << 16;
  for (int i = 0; i < 6; i++) begin
    ring_phy_send(0, 0, tc_sync(i, i % 2 == 1), 40);
    #600ns;
  end
  while (pd_peers[0].ignored < 5) #100ns;
  pd_peers[0].silent = 1'b0;
  #(2 * IntervalUs * 1us);
  pd_valid(0, 0, valid);
  rsp_tb_env::check(valid, "port 0: link delay not valid again after a good exchange");
  pd_check_delay(0, 0, cable[0], PD_BOUND, Shift, measured);

  // A receive reset of port 1 while its request waits for the answer
  begin
    int seen = pd_peers[1].requests_seen;
    while (pd_peers[1].requests_seen <= seen) #20ns;
    rsp_tb_env::node(0).reset_rx(1, 8);
  end
  #(3 * IntervalUs * 1us);
  pd_valid(0, 1, valid);
  rsp_tb_env::check(valid, "port 1: link delay invalid after one exchange lost to a receive reset");
  pd_check_delay(0, 1, cable[1], PD_BOUND_TWO_STEP, Shift, measured);

  pd_wind_down(0);
  #(3 * IntervalUs * 1us);
  ring_drain(5us);
  for (int port = 0; port < 2; port++) begin
    int requests;
    int responses;
    int answered_own;
    pd_counts_t now;
    pd_check_frames(0, port, 1'b1, requests, responses, answered_own, used_seq);
    pd_read_counts(0, port, now);
    rsp_tb_env::check(now.req_sent - start_counts[port].req_sent == requests, $sformatf(
                      "n0 p%0d: PD_REQ_SENT moved by %0d, %0d requests left",
                      port,
                      now.req_sent - start_counts[port].req_sent,
                      requests
                      ));
    rsp_tb_env::check(now.missed - start_counts[port].missed == (port == 0 ? 5 : 3), $sformatf(
                      "n0 p%0d: PD_RESP_MISSED moved by %0d, expected %0d",
                      port,
                      now.missed - start_counts[port].missed,
                      port == 0 ? 5 : 3
                      ));
    rsp_tb_env::check(
        now.resp_rcvd - start_counts[port].resp_rcvd <= pd_peers[port].answered &&
                      now.resp_rcvd - start_counts[port].resp_rcvd >= pd_peers[port].answered - 1,
        $sformatf(
        "n0 p%0d: PD_RESP_RCVD moved by %0d, the peer answered %0d",
        port,
        now.resp_rcvd - start_counts[port].resp_rcvd,
        pd_peers[port].answered
        ));
  end
  ring_check();
  rsp_tb_env::check(model_board.residence_error.size() > 0,
                    "no Sync had its correctionField checked");
endtask

// SFD of the last Pdelay_Req that left a port of node 0, or -1 when none has
function automatic realtime pd_last_request_at(int port);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
  for (int i = phy.received.size() - 1; i >= 0; i--) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
        phy.received[i]
    );
    if (frame.is_ptp() && frame.ptp_msg() == PTP_PDELAY_REQ) return phy.received[i].sfd_time;
  end
  return -1.0;
endfunction

// PDELAY_RX_RESET_LATE
// Port 2 measures a one-step peer that answers 1 us after each request, over a cable of
// 23.5 ns, with a filter shift of 0 so that PD_DELAY is the last good sample. For one exchange
// the peer's cable is 323.5 ns, and the port's receive reset is held for 8 receive cycles 4 us
// after that request, once the response is in. An exchange is missed when the port's receive
// domain was in reset at any time during it (interface specification, Peer delay, Link delay),
// so PD_RESP_MISSED must move by one at the next tick and PD_SAMPLE, PD_DELAY and the valid flag
// must keep the 23.5 ns of the exchange before. A later exchange at 323.5 ns without a reset
// must then show in PD_SAMPLE, so a sample of the reset exchange could not have gone unseen.
task automatic test_pdelay_rx_reset_late();
  localparam int Port = 2;
  localparam int IntervalUs = 20;
  localparam realtime Cable = 23.5ns;
  localparam realtime FarCable = 323.5ns;
  localparam realtime ResetAfter = 4us;
  rsp_model_pkg::rsp_ptp_peer peer = new(0, Port, PD_PEER_BASE + 48'(Port));
  pd_counts_t first;
  pd_counts_t second;
  longint delay;
  longint sample;
  bit valid;
  realtime request_at;
  int answered;

  ring_start(1);
  pd_configure(0, IntervalUs, 0, 3);
  peer.cable = Cable;
  peer.turnaround_low = 1us;
  peer.turnaround_high = 1us;
  peer.with_tag = 1'b1;
  peer.path = 4'h1;
  peer.start();
  pd_peers[Port] = peer;
  rsp_tb_env::apb(0).write_ok(REG_PD_CTRL, 32'h1 << Port);
  #(4 * IntervalUs * 1us);
  pd_valid(0, Port, valid);
  rsp_tb_env::check(valid, "p2: link delay not valid before the reset");
  pd_check_delay(0, Port, Cable, PD_BOUND, 0, delay);

  // The exchange before: answered at the short cable, then the cable grows for the next one
  begin
    int seen = peer.requests_seen;
    wait (peer.requests_seen > seen);
  end
  answered = peer.answered;
  wait (peer.answered > answered);
  peer.cable = FarCable;
  pd_read_counts(0, Port, first);

  // The exchange with the reset, 4 us after its request and well after its response
  begin
    int seen = peer.requests_seen;
    wait (peer.requests_seen > seen);
  end
  request_at = pd_last_request_at(Port);
  answered = peer.answered;
  #(request_at + ResetAfter - $realtime);
  rsp_tb_env::check(peer.answered == answered + 1, $sformatf(
                    "p2: the peer answered %0d requests by the reset, expected %0d",
                    peer.answered - answered, 1));
  rsp_tb_env::node(0).reset_rx(Port, 8);
  peer.cable = Cable;

  // Its tick, and a little more
  #(request_at + IntervalUs * 1us + 2us - $realtime);
  pd_read_counts(0, Port, second);
  pd_read(0, Port, REG_PD_DELAY, delay);
  pd_read(0, Port, REG_PD_SAMPLE, sample);
  pd_valid(0, Port, valid);
  $display(
      "MEASURE pdelay_rx_reset_late PD_RESP_MISSED +%0d, PD_RESP_RCVD +%0d, PD_SAMPLE %0.3f ns, PD_DELAY %0.3f ns after the exchange with a receive reset",
      second.missed - first.missed, second.resp_rcvd - first.resp_rcvd,
      real'(int'(sample)) / 65536.0, real'(int'(delay)) / 65536.0);
  rsp_tb_env::check(second.missed - first.missed == 1, $sformatf(
                    "p2: PD_RESP_MISSED moved by %0d over an exchange whose receive domain was reset 4 us after its request, expected 1",
                    second.missed - first.missed));
  rsp_tb_env::check(valid, "p2: link delay invalid after one exchange missed with PD_LOST_LIMIT 3");
  pd_check_delay(0, Port, Cable, PD_BOUND, 0, delay);

  // An exchange at the long cable with no reset is taken
  begin
    int seen = peer.requests_seen;
    wait (peer.requests_seen > seen);
  end
  answered = peer.answered;
  wait (peer.answered > answered);
  peer.cable = FarCable;
  begin
    int seen = peer.requests_seen;
    wait (peer.requests_seen > seen);
  end
  answered = peer.answered;
  wait (peer.answered > answered);
  peer.cable = Cable;
  request_at = pd_last_request_at(Port);
  #(request_at + IntervalUs * 1us + 2us - $realtime);
  pd_valid(0, Port, valid);
  rsp_tb_env::check(valid, "p2: link delay invalid after the exchange at the long cable");
  pd_read(0, Port, REG_PD_SAMPLE, sample);
  rsp_tb_env::check(
      real'(int'(sample)) / 65536.0 - FarCable / 1ns <= PD_BOUND / 1ns &&
                    FarCable / 1ns - real'(int'(sample)) / 65536.0 <= PD_BOUND / 1ns,
      $sformatf(
      "p2: PD_SAMPLE %0.3f ns after an exchange at the long cable, expected %0.3f ns",
      real'(int'(sample)) / 65536.0,
      FarCable / 1ns
      ));
  pd_read_counts(0, Port, first);
  rsp_tb_env::check(first.missed == second.missed, $sformatf(
                    "p2: PD_RESP_MISSED moved by %0d over exchanges without a reset",
                    first.missed - second.missed));
  pd_wind_down(0);
endtask

// PDELAY_REFUSED AND PDELAY_REFUSED_RESET
// Port 2 against a one-step peer that answers 1 us after each request every 20 us, over a cable
// of 23.5 ns. One answer reports a turnaround 80 us short, which puts its sample near 40 us,
// outside the +-32,768 ns a sample may take. That exchange is missed once, with or without a
// receive reset later in it, and its sample never reaches PD_SAMPLE or PD_DELAY.

localparam int PD_REFUSED_PORT = 2;
localparam int PD_REFUSED_INTERVAL_US = 20;
localparam int PD_REFUSED_SHIFT = 3;
localparam realtime PD_REFUSED_CABLE = 23.5ns;
localparam realtime PD_REFUSED_SHORT = 80us;
localparam realtime PD_REFUSED_COUNTED = 3us;  // after the request, the response is in by then
localparam realtime PD_REFUSED_RESET_AT = 4us;  // after the request
localparam longint PD_REFUSED_LINK_DELAY = 64'd777 << 16;

function automatic string pd_valid_text(bit valid);
  if (valid) return "valid";
  return "invalid";
endfunction

// Wait for the next Pdelay_Req the peer sees. It left at the tick that ended the exchange
// before, and its own answer is not in yet.
task automatic pd_next_request(rsp_model_pkg::rsp_ptp_peer peer, output realtime request_at);
  int seen = peer.requests_seen;
  wait (peer.requests_seen > seen);
  request_at = pd_last_request_at(peer.port);
endtask

// The tick that ends the current exchange: PD_RESP_MISSED against the counts of the tick before,
// and the valid flag in PD_VALID and PORT_STATUS
task automatic pd_close_exchange(rsp_model_pkg::rsp_ptp_peer peer, string what, int missed,
                                 bit expect_valid, inout pd_counts_t counts,
                                 output realtime request_at);
  pd_counts_t now;
  bit valid;
  pd_next_request(peer, request_at);
  pd_read_counts(0, peer.port, now);
  pd_valid(0, peer.port, valid);
  $display("MEASURE %s: PD_RESP_MISSED +%0d, link delay %s at the tick that ends %s",
           rsp_tb_log::test_name, now.missed - counts.missed, pd_valid_text(valid), what);
  rsp_tb_env::check(now.missed - counts.missed == missed, $sformatf(
                    "p%0d: PD_RESP_MISSED moved by %0d at the tick that ends %s, expected %0d",
                    peer.port,
                    now.missed - counts.missed,
                    what,
                    missed
                    ));
  rsp_tb_env::check(valid == expect_valid, $sformatf(
                    "p%0d: link delay %s at the tick that ends %s, expected %s",
                    peer.port,
                    pd_valid_text(valid),
                    what,
                    pd_valid_text(expect_valid)
                    ));
  counts = now;
endtask

// Power up, start the peer and run four exchanges with the link delay valid at the end
task automatic pd_refused_start(output rsp_model_pkg::rsp_ptp_peer peer,
                                output pd_counts_t counts, output realtime request_at);
  longint delay;
  bit valid;
  peer = new(0, PD_REFUSED_PORT, PD_PEER_BASE + 48'(PD_REFUSED_PORT));
  ring_start(1);
  pd_configure(0, PD_REFUSED_INTERVAL_US, PD_REFUSED_SHIFT, 3);
  ring_set_link_delay(0, PD_REFUSED_PORT, PD_REFUSED_LINK_DELAY);
  peer.cable = PD_REFUSED_CABLE;
  peer.turnaround_low = 1us;
  peer.turnaround_high = 1us;
  peer.with_tag = 1'b1;
  peer.path = 4'h1;
  peer.start();
  pd_peers[PD_REFUSED_PORT] = peer;
  rsp_tb_env::apb(0).write_ok(REG_PD_CTRL, 32'h1 << PD_REFUSED_PORT);
  repeat (5) pd_next_request(peer, request_at);
  pd_read_counts(0, PD_REFUSED_PORT, counts);
  pd_valid(0, PD_REFUSED_PORT, valid);
  rsp_tb_env::check(valid, $sformatf(
                    "p%0d: link delay not valid after four exchanges", PD_REFUSED_PORT));
  rsp_tb_env::check(counts.missed == 0, $sformatf(
                    "p%0d: PD_RESP_MISSED is %0d after four good exchanges",
                    PD_REFUSED_PORT,
                    counts.missed
                    ));
  pd_check_delay(0, PD_REFUSED_PORT, PD_REFUSED_CABLE, PD_BOUND, PD_REFUSED_SHIFT, delay);
endtask

// The exchange after the current one gets the short turnaround. Its miss counts as soon as the
// sample is refused, and with_reset then holds the receive reset of the port for 8 cycles 4 us
// after the request. silence_after leaves the requests after it unanswered. Returns at the tick
// that ends it, with counts read there.
task automatic pd_refused_exchange(rsp_model_pkg::rsp_ptp_peer peer, bit with_reset,
                                   bit silence_after, bit expect_valid, inout pd_counts_t counts,
                                   output realtime request_at);
  string what = "the refused exchange";
  pd_counts_t refused;
  longint delay;
  if (with_reset) what = {what, " with a receive reset"};

  // Its request closes the exchange before
  peer.turnaround_error = -PD_REFUSED_SHORT;
  pd_close_exchange(peer, "the exchange before the refused one", 0, 1'b1, counts, request_at);
  peer.turnaround_error = 0;
  if (silence_after) peer.silent = 1'b1;

  // Counted when refused, before any reset
  #(request_at + PD_REFUSED_COUNTED - $realtime);
  pd_read_counts(0, peer.port, refused);
  rsp_tb_env::check(peer.answered == peer.requests_seen - peer.ignored, $sformatf(
                    "p%0d: the peer has answered %0d of %0d requests by %0.1f us after the refused one",
                    peer.port,
                    peer.answered,
                    peer.requests_seen - peer.ignored,
                    PD_REFUSED_COUNTED / 1us
                    ));
  rsp_tb_env::check(refused.resp_rcvd - counts.resp_rcvd == 1, $sformatf(
                    "p%0d: PD_RESP_RCVD moved by %0d for the response of the refused exchange, expected 1",
                    peer.port,
                    refused.resp_rcvd - counts.resp_rcvd
                    ));
  rsp_tb_env::check(refused.missed - counts.missed == 1, $sformatf(
                    "p%0d: PD_RESP_MISSED moved by %0d once the sample of about 40 us was in, expected 1",
                    peer.port,
                    refused.missed - counts.missed
                    ));

  if (with_reset) begin
    rsp_tb_env::check($realtime < request_at + PD_REFUSED_RESET_AT,
                      "the receive reset is late for its exchange");
    #(request_at + PD_REFUSED_RESET_AT - $realtime);
    rsp_tb_env::node(0).reset_rx(peer.port, 8);
  end

  // Its tick: one miss, and the refused sample in neither PD_SAMPLE nor PD_DELAY
  pd_close_exchange(peer, what, 1, expect_valid, counts, request_at);
  pd_check_delay(0, peer.port, PD_REFUSED_CABLE, PD_BOUND, PD_REFUSED_SHIFT, delay);
endtask

// A good exchange after a refused one keeps or sets the flag and the value
task automatic pd_good_exchange(rsp_model_pkg::rsp_ptp_peer peer, string what,
                                inout pd_counts_t counts, output realtime request_at);
  longint delay;
  pd_close_exchange(peer, what, 0, 1'b1, counts, request_at);
  pd_check_delay(0, peer.port, PD_REFUSED_CABLE, PD_BOUND, PD_REFUSED_SHIFT, delay);
endtask

// One-step Syncs into port 2 from 4 us after a request, clear of the peer's answers
task automatic pd_refused_syncs(int first, int count, realtime request_at);
  #(request_at + 4us - $realtime);
  for (int i = 0; i < count; i++) begin
    ring_phy_send(0, PD_REFUSED_PORT, tc_sync(first + i, i % 2 == 1), 40);
    #600ns;
  end
endtask

// What the transparent clock added to each of these Syncs from port 2 to port 3 beyond its
// residence between the two SFDs, against the link delay it must add
function automatic void pd_refused_sync_check(int first, int count, realtime link, string what);
  rsp_gmii_phy ingress = rsp_tb_env::phy(0, PD_REFUSED_PORT);
  rsp_gmii_phy egress = rsp_tb_env::phy(0, PD_REFUSED_PORT + 1);
  for (int index = first; index < first + count; index++) begin
    rsp_model_pkg::rsp_model_frame sent = null;
    rsp_model_pkg::rsp_model_frame forwarded = null;
    realtime added;
    foreach (ingress.delivered[i]) begin
      rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
          ingress.delivered[i]
      );
      if (frame.is_ptp() && frame.ptp_msg() == PTP_SYNC && frame.ptp_seq_id() == 16'(index))
        sent = frame;
    end
    foreach (egress.received[i]) begin
      rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
          egress.received[i]
      );
      if (frame.is_ptp() && frame.ptp_msg() == PTP_SYNC && frame.ptp_seq_id() == 16'(index))
        forwarded = frame;
    end
    rsp_tb_env::check(sent != null, $sformatf(
                      "Sync %0d %s never reached port %0d", index, what, PD_REFUSED_PORT));
    rsp_tb_env::check(forwarded != null, $sformatf(
                      "Sync %0d %s never left port %0d", index, what, PD_REFUSED_PORT + 1));
    if (sent == null || forwarded == null) continue;
    rsp_tb_env::check(forwarded.fcs_ok, $sformatf("Sync %0d %s left with a bad FCS", index, what));
    added = real'(forwarded.ptp_correction() - sent.ptp_correction()) / 65536.0 * 1ns -
        (forwarded.sfd_time - sent.sfd_time);
    $display("MEASURE %s Sync %0d %s: link delay added %0.3f ns, expected %0.3f ns",
             rsp_tb_log::test_name, index, what, added / 1ns, link / 1ns);
    rsp_tb_env::check(added - link <= TC_LIMIT && link - added <= TC_LIMIT, $sformatf(
                      "Sync %0d %s: the transparent clock added %0.3f ns for the link of port %0d, expected %0.3f ns within %0.1f ns",
                      index,
                      what,
                      added / 1ns,
                      PD_REFUSED_PORT,
                      link / 1ns,
                      TC_LIMIT / 1ns
                      ));
  end
endfunction

// Without a receive reset, with PD_LOST_LIMIT 2
task automatic test_pdelay_refused();
  rsp_model_pkg::rsp_ptp_peer peer;
  pd_counts_t counts;
  realtime request_at;
  pd_refused_start(peer, counts, request_at);
  rsp_tb_env::apb(0).write_ok(REG_PD_LOST_LIMIT, 32'd2);
  pd_refused_exchange(peer, 1'b0, 1'b0, 1'b1, counts, request_at);
  pd_good_exchange(peer, "the good exchange after the refused one", counts, request_at);
  pd_wind_down(0);
endtask

// With PD_LOST_LIMIT 2 the refused exchange with a receive reset is one miss and leaves the link
// delay valid. With the reset value 3, a refused exchange with a reset and one unanswered
// exchange leave it valid, a second unanswered one makes it invalid, and Syncs from port 2 then
// get LINK_DELAY instead of the measured value.
task automatic test_pdelay_refused_reset();
  rsp_model_pkg::rsp_ptp_peer peer;
  pd_counts_t counts;
  realtime request_at;
  longint measured;
  int ignored;
  pd_refused_start(peer, counts, request_at);

  // PD_LOST_LIMIT 2
  rsp_tb_env::apb(0).write_ok(REG_PD_LOST_LIMIT, 32'd2);
  pd_refused_exchange(peer, 1'b1, 1'b0, 1'b1, counts, request_at);
  pd_good_exchange(peer, "the good exchange after the refused one", counts, request_at);

  // PD_LOST_LIMIT 3, and Syncs while the measured link delay is valid
  rsp_tb_env::apb(0).write_ok(REG_PD_LOST_LIMIT, 32'd3);
  pd_read(0, PD_REFUSED_PORT, REG_PD_DELAY, measured);
  pd_refused_syncs(100, 4, request_at);

  // Refused with a reset, then two exchanges unanswered
  ignored = peer.ignored;
  pd_refused_exchange(peer, 1'b1, 1'b1, 1'b1, counts, request_at);
  pd_close_exchange(peer, "the first unanswered exchange, two missed with PD_LOST_LIMIT 3", 1, 1'b1,
                    counts, request_at);
  pd_close_exchange(peer, "the second unanswered exchange, three missed with PD_LOST_LIMIT 3", 1,
                    1'b0, counts, request_at);

  // Syncs while it is invalid, in one more unanswered exchange
  pd_refused_syncs(200, 4, request_at);
  wait (peer.ignored >= ignored + 3);
  peer.silent = 1'b0;
  pd_close_exchange(peer, "the third unanswered exchange", 1, 1'b0, counts, request_at);
  pd_good_exchange(peer, "the first good exchange after three missed", counts, request_at);

  pd_wind_down(0);
  #(3 * PD_REFUSED_INTERVAL_US * 1us);
  pd_refused_sync_check(100, 4, real'(int'(measured)) / 65536.0 * 1ns,
                        "while the link delay is valid");
  pd_refused_sync_check(200, 4, real'(PD_REFUSED_LINK_DELAY) / 65536.0 * 1ns,
                        "after three missed exchanges");
endtask

// RING OF FOUR

// Mean time from the transmit timestamp point of the peer to the receive timestamp point of this
// port, taken from the PHY monitors over every peer delay frame that crossed the link.
function automatic real pd_wire_ns(int node, int port, int peer_node, int peer_port);
  rsp_gmii_phy here = rsp_tb_env::phy(node, port);
  rsp_gmii_phy there = rsp_tb_env::phy(peer_node, peer_port);
  real sum = 0.0;
  int count = 0;
  foreach (here.delivered[i]) begin
    if (here.delivered[i].dst() != rsp_model_pkg::MAC_PTP_PDELAY) continue;
    foreach (there.received[j]) begin
      if (there.received[j].data == here.delivered[i].data) begin
        sum += (here.delivered[i].sfd_time - there.received[j].sfd_time) / 1ns;
        count++;
        break;
      end
    end
  end
  rsp_tb_env::check(count > 0, $sformatf(
                    "n%0d p%0d: no peer delay frame crossed the link", node, port));
  return count > 0 ? sum / count : 0.0;
endfunction

// Every ring port measures its link at port clocks of +-100 ppm and cables of different length.
// The link delay runs between the timestamp points of the two nodes, so it is the cable plus the
// clock period between the edge that drives the SFD and the edge that samples it, and the test
// takes it from the PHY monitors. No peer delay frame is forwarded or delivered, and none touches
// the duplicate table, so the UNIQUE and DUPLICATE counters of the ring ports stay still.
task automatic test_pdelay_ring();
  localparam int IntervalUs = 25;
  localparam int Shift = 2;
  int intervals = test_count("intervals", 14);
  realtime cable[4][NUM_RING];
  counters_t frames_before[4][NUM_RING];
  longint measured[4][NUM_RING];
  realtime enabled_at;
  if (!ring_four_ready()) return;
  ring_cable(4);

  // One length per link, the same both ways; port 1 and 3 of node k face port 0 and 2 of k + 1
  for (int node = 0; node < 4; node++) begin
    for (int port = 1; port < NUM_RING; port += 2) begin
      realtime length = real'($urandom_range(200_000, 1_000)) * 1ps;
      int peer = (node + 1) % 4;
      cable[node][port]   = length;
      cable[peer][port-1] = length;
      rsp_tb_env::phy(node, port).set_cable(length);
      rsp_tb_env::phy(peer, port - 1).set_cable(length);
    end
    for (int port = 0; port < NUM_RING; port++) begin
      rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
      phy.tx_ppm = ((node + port) % 2 == 0) ? 100.0 : -100.0;
    end
  end
  ring_start(4);
  for (int node = 0; node < 4; node++) begin
    for (int port = 0; port < NUM_RING; port++)
    read_counters(node, port, frames_before[node][port]);
  end
  for (int node = 0; node < 4; node++) begin
    pd_configure(node, IntervalUs, Shift, 3);
    rsp_tb_env::apb(node).write_ok(REG_PD_CTRL, 32'h0F);
  end
  enabled_at = $realtime;
  #(intervals * IntervalUs * 1us);

  for (int node = 0; node < 4; node++) begin
    for (int port = 0; port < NUM_RING; port++) begin
      bit valid;
      pd_valid(node, port, valid);
      rsp_tb_env::check(valid, $sformatf("n%0d port %0d: link delay not valid", node, port));
      pd_read(node, port, REG_PD_DELAY, measured[node][port]);
    end
  end
  for (int node = 0; node < 4; node++) pd_wind_down(node);
  #(3 * IntervalUs * 1us);
  ring_drain(5us);

  for (int node = 0; node < 4; node++) begin
    bit used_seq[int];
    for (int port = 0; port < NUM_RING; port++) begin
      int peer_node = (port % 2 == 1) ? (node + 1) % 4 : (node + 3) % 4;
      int peer_port = port ^ 1;
      real link_ns = (pd_wire_ns(
          node, port, peer_node, peer_port
      ) + pd_wire_ns(
          peer_node, peer_port, node, port
      )) / 2.0;
      longint delay;
      int requests;
      int responses;
      int answered_own;
      counters_t frames_now;
      pd_counts_t now;
      $display("MEASURE n%0d p%0d cable %0.3f ns, timestamp point to timestamp point %0.3f ns",
               node, port, cable[node][port] / 1ns, link_ns);
      pd_check_delay(node, port, link_ns * 1ns, PD_BOUND, Shift, delay);

      // Totals since reset: the first requests may find the peer not yet enabled
      pd_check_frames(node, port, 1'b1, requests, responses, answered_own, used_seq,
                      enabled_at + 2 * IntervalUs * 1us);
      pd_read_counts(node, port, now);
      rsp_tb_env::check(
          now.req_sent == requests, $sformatf(
          "n%0d p%0d: PD_REQ_SENT is %0d, %0d requests left", node, port, now.req_sent, requests));
      rsp_tb_env::check(
          now.resp_sent == responses, $sformatf(
          "n%0d p%0d: PD_RESP_SENT is %0d, %0d responses left", node, port, now.resp_sent, responses
          ));
      rsp_tb_env::check(now.resp_rcvd == answered_own, $sformatf(
                        "n%0d p%0d: PD_RESP_RCVD is %0d, %0d requests were answered",
                        node,
                        port,
                        now.resp_rcvd,
                        answered_own
                        ));
      rsp_tb_env::check(now.missed == requests - answered_own, $sformatf(
                        "n%0d p%0d: PD_RESP_MISSED is %0d, %0d requests went unanswered",
                        node,
                        port,
                        now.missed,
                        requests - answered_own
                        ));
      rsp_tb_env::check(
          requests - answered_own <= 2, $sformatf(
          "n%0d p%0d: %0d of %0d requests unanswered", node, port, requests - answered_own, requests
          ));
      rsp_tb_env::check(now.two_step == 0, $sformatf(
                        "n%0d p%0d: PD_TWO_STEP is %0d", node, port, now.two_step));
      read_counters(node, port, frames_now);
      check_delta($sformatf("n%0d", node), port, frames_before[node][port], frames_now, CNT_UNIQUE,
                  0);
      check_delta($sformatf("n%0d", node), port, frames_before[node][port], frames_now,
                  CNT_DUPLICATE, 0);
    end
    rsp_tb_env::check(
        rsp_tb_env::host_rx(node).packets.size() == 0, $sformatf(
        "n%0d: the host got %0d frames", node, rsp_tb_env::host_rx(node).packets.size()));
  end
  ring_check();
endtask

// BOTH PTP UNITS
// Peer delay runs on all four ring ports while both copies of two-step Syncs arrive, one on each
// ring port, with their Follow_Ups, and a Follow_Up with nothing held comes in on every ring
// port. The records of every copy and port must reach both units: every copy is converted on its
// own port, every port counts its own orphan, and every port answers and measures.
task automatic test_ptp_both_units();
  localparam int IntervalUs = 20;
  localparam int Shift = 2;
  realtime cable[NUM_RING];
  pd_counts_t start_counts[NUM_RING];
  bit used_seq[int];
  ring_start(1);
  pd_configure(0, IntervalUs, Shift, 3);
  for (int port = 0; port < NUM_RING; port++) begin
    rsp_model_pkg::rsp_ptp_peer peer = new(0, port, PD_PEER_BASE + 48'(port));
    cable[port] = real'($urandom_range(120_000, 5_000)) * 1ps;
    peer.cable = cable[port];
    peer.two_step = port >= 2;
    peer.with_tag = 1'b1;
    peer.path = {3'd0, 1'(port % 2 == 0)};
    peer.start();
    pd_peers[port] = peer;
    ring_set_link_delay(0, port, longint'(25 + port) << 16);
    pd_read_counts(0, port, start_counts[port]);
  end

  // The transparent clock adds LINK_DELAY, so the model knows the link delay of every Sync
  rsp_tb_env::apb(0).write_ok(REG_PD_CTRL, 32'h0F | 32'h0F << PD_CTRL_OVERRIDE_LSB);
  for (int i = 0; i < 16; i++) begin
    int pair = i % 2;
    rsp_model_pkg::rsp_model_frame sync[2];
    rsp_model_pkg::rsp_model_frame follow_up[2];
    for (int side = 0; side < 2; side++) begin
      step_pair(STEP_GM + 48'(pair), 16'(300 + i), 16'(16'h0800 + 2 * i), {3'd0, 1'b1 ^ 1'(side)},
                i % 4 == 1, sync[side], follow_up[side]);
    end
    for (int side = 0; side < 2; side++) begin
      automatic int port = 2 * pair + side;
      automatic rsp_model_pkg::rsp_model_frame sync_copy = sync[side];
      automatic rsp_model_pkg::rsp_model_frame fu_copy = follow_up[side];
      automatic int delay = $urandom_range(4000, 200);
      fork
        begin
          ring_phy_send(0, port, sync_copy, 12);
          #(delay * 1ns);
          ring_phy_send(0, port, fu_copy, 12);
        end
      join_none
    end
    #($urandom_range(12000, 4000) * 1ns);
  end
  for (int port = 0; port < NUM_RING; port++) begin
    rsp_model_pkg::rsp_model_frame sync;
    rsp_model_pkg::rsp_model_frame follow_up;
    step_pair(STEP_GM, 16'(700 + port), 16'(16'h0900 + 2 * port), {3'd0, 1'(port)}, 1'b0, sync,
              follow_up);
    ring_phy_send(0, port, follow_up, 12);
  end
  #(4 * IntervalUs * 1us);

  for (int port = 0; port < NUM_RING; port++) begin
    bit valid;
    longint measured;
    pd_valid(0, port, valid);
    rsp_tb_env::check(valid, $sformatf("n0 port %0d: link delay not valid", port));
    pd_check_delay(0, port, cable[port], port >= 2 ? PD_BOUND_TWO_STEP : PD_BOUND, Shift, measured);
  end
  pd_wind_down(0);
  #(3 * IntervalUs * 1us);
  ring_drain(5us);
  for (int port = 0; port < NUM_RING; port++) begin
    int requests;
    int responses;
    int answered_own;
    rsp_model_pkg::rsp_ptp_peer peer = pd_peers[port];
    pd_check_frames(0, port, 1'b1, requests, responses, answered_own, used_seq);
    pd_check_counts(0, port, start_counts[port], requests, responses, peer.answered,
                    peer.two_step ? peer.answered : 0, 0);
  end
  step_finish(1, 32);
endtask
