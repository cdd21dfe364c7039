// MISSED EXCHANGES

localparam realtime PD_MISS_REFUSED = 80us;  // turnaround error, a sample of about 40 us

typedef struct {
  longint missed;
  longint multi;
  longint two_step;
  bit valid;
} pd_miss_state_t;

task automatic pd_miss_read(int port, output pd_miss_state_t state);
  pd_read(0, port, REG_PD_RESP_MISSED, state.missed);
  pd_read(0, port, REG_PD_MULTI_RESP, state.multi);
  pd_read(0, port, REG_PD_TWO_STEP, state.two_step);
  pd_valid(0, port, state.valid);
endtask

// Counts since the start of a phase and the valid flag, then the link delay against the cable.
task automatic pd_miss_expect(int port, string phase, string point, pd_miss_state_t start,
                              int missed, bit valid, realtime cable, int multi = 0,
                              int two_step = 0);
  pd_miss_state_t now;
  longint delay;
  pd_miss_read(port, now);
  $display("MEASURE pdelay_miss_orders %s, %s: PD_RESP_MISSED +%0d, PD_VALID %0d, PD_MULTI_RESP +%0d, PD_TWO_STEP +%0d",
           phase, point, now.missed - start.missed, now.valid, now.multi - start.multi,
           now.two_step - start.two_step);
  rsp_tb_env::check(now.missed - start.missed == missed, $sformatf(
                    "p%0d %s, %s: PD_RESP_MISSED moved by %0d, expected %0d", port, phase, point,
                    now.missed - start.missed, missed));
  rsp_tb_env::check(now.valid == valid, $sformatf(
                    "p%0d %s, %s: link delay %s, expected %s", port, phase, point,
                    now.valid ? "valid" : "invalid", valid ? "valid" : "invalid"));
  rsp_tb_env::check(now.multi - start.multi == multi, $sformatf(
                    "p%0d %s, %s: PD_MULTI_RESP moved by %0d, expected %0d", port, phase, point,
                    now.multi - start.multi, multi));
  rsp_tb_env::check(now.two_step - start.two_step == two_step, $sformatf(
                    "p%0d %s, %s: PD_TWO_STEP moved by %0d, expected %0d", port, phase, point,
                    now.two_step - start.two_step, two_step));
  pd_check_delay(0, port, cable, PD_BOUND, 0, delay);
endtask

task automatic pd_miss_until(string phase, realtime at);
  rsp_tb_env::check($realtime <= at, $sformatf(
                    "%s: step due at %0.1f ns came at %0.1f ns", phase, at / 1ns, $realtime / 1ns));
  if ($realtime < at) #(at - $realtime);
endtask

function automatic rsp_model_pkg::rsp_model_frame pd_miss_last_request(int port);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
  for (int i = phy.received.size() - 1; i >= 0; i--) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
        phy.received[i]
    );
    if (frame.is_ptp() && frame.ptp_msg() == PTP_PDELAY_REQ) return frame;
  end
  return null;
endfunction

task automatic pd_miss_next_request(rsp_model_pkg::rsp_ptp_peer peer,
                                    output rsp_model_pkg::rsp_model_frame request);
  int seen = peer.requests_seen;
  wait (peer.requests_seen > seen);
  request = pd_miss_last_request(peer.port);
endtask

// SFD of the last Pdelay_Resp of this sequenceId that went into the port, or -1
function automatic realtime pd_miss_answer_at(int port, bit [15:0] seq_id);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
  for (int i = phy.delivered.size() - 1; i >= 0; i--) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
        phy.delivered[i]
    );
    if (frame.is_ptp() && frame.ptp_msg() == PTP_PDELAY_RESP && frame.ptp_seq_id() == seq_id)
      return frame.sfd_time;
  end
  return -1.0;
endfunction

// One-step answer from the peer, or from its second responder, with the time since the request
// plus an error as its turnaround
task automatic pd_miss_send_response(rsp_model_pkg::rsp_ptp_peer peer,
                                     rsp_model_pkg::rsp_model_frame request, string phase,
                                     realtime at, realtime error, bit second = 1'b0);
  longint turnaround;
  rsp_model_pkg::rsp_model_frame response;
  pd_miss_until(phase, at);
  turnaround = longint'(($realtime - request.sfd_time + error) / 1ns * 65536.0);
  response = peer.message(PTP_PDELAY_RESP, request.ptp_seq_id(),
                          request.ptp_correction() + turnaround, 1'b0, '0,
                          rsp_model_pkg::model_ptp_source(request),
                          rsp_model_pkg::model_ptp_domain(request), second);
  peer.phy().send(rsp_model_pkg::rsp_model_probe::to_tb(peer.shape(response)));
endtask

// Two-step answer whose Follow_Up puts the response origin an error after the true one
task automatic pd_miss_send_two_step(rsp_model_pkg::rsp_ptp_peer peer,
                                     rsp_model_pkg::rsp_model_frame request, string phase,
                                     realtime response_at, realtime follow_up_at,
                                     realtime error);
  bit [79:0] receipt = {48'd7, 32'd250_000_000};
  bit [79:0] origin;
  bit [79:0] requesting = rsp_model_pkg::model_ptp_source(request);
  bit [7:0] domain = rsp_model_pkg::model_ptp_domain(request);
  rsp_model_pkg::rsp_model_frame response;
  rsp_model_pkg::rsp_model_frame follow_up;
  pd_miss_until(phase, response_at);
  response = peer.message(PTP_PDELAY_RESP, request.ptp_seq_id(), 64'd0, 1'b1, receipt,
                          requesting, domain);
  peer.phy().send(rsp_model_pkg::rsp_model_probe::to_tb(peer.shape(response)));
  pd_miss_until(phase, follow_up_at);
  origin = receipt + 80'(longint'(($realtime - request.sfd_time + error) / 1ns));
  follow_up = peer.message(PTP_PDELAY_RESP_FU, request.ptp_seq_id(), request.ptp_correction(),
                           1'b0, origin, requesting, domain);
  peer.phy().send(rsp_model_pkg::rsp_model_probe::to_tb(peer.shape(follow_up)));
endtask

// The peer has answered the exchange before, and the link delay must be valid.
task automatic pd_miss_begin(rsp_model_pkg::rsp_ptp_peer peer, string phase,
                             output pd_miss_state_t start);
  wait (peer.answered + peer.ignored == peer.requests_seen);
  pd_miss_read(peer.port, start);
  rsp_tb_env::check(start.valid, $sformatf(
                    "p%0d %s: link delay not valid at the start", peer.port, phase));
endtask

// The tick after the exchange, then one good exchange
task automatic pd_miss_close(rsp_model_pkg::rsp_ptp_peer peer, string phase,
                             pd_miss_state_t start, realtime cable, int multi = 0,
                             int two_step = 0);
  rsp_model_pkg::rsp_model_frame request;
  pd_miss_next_request(peer, request);
  pd_miss_until(phase, request.sfd_time + 2us);
  pd_miss_expect(peer.port, phase, "after its closing tick", start, 1, 1'b1, cable, multi,
                 two_step);
  pd_miss_next_request(peer, request);
  pd_miss_until(phase, request.sfd_time + 2us);
  pd_miss_expect(peer.port, phase, "after the next good exchange", start, 1, 1'b1, cable, multi,
                 two_step);
endtask

// PDELAY_MISS_ORDERS
// Port 2 measures a one-step peer every 20 us with PD_LOST_LIMIT 2. In each phase one exchange
// is missed for two or three causes in turn, and must count one miss and leave the link delay
// valid. Phase d misses two exchanges in a row, which must make it invalid after the second only.
// Responses that must give no sample are written by the test, the peer answers the rest.
task automatic test_pdelay_miss_orders();
  localparam int Port = 2;
  localparam int IntervalUs = 20;
  localparam realtime Cable = 23.5ns;
  localparam realtime FarCable = 323.5ns;
  rsp_model_pkg::rsp_ptp_peer peer = new(0, Port, PD_PEER_BASE + 48'(Port));
  rsp_model_pkg::rsp_model_frame request;
  pd_miss_state_t start;
  bit valid;
  realtime reset_end;
  realtime answer_at;

  ring_start(1);
  pd_configure(0, IntervalUs, 0, 2);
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
  rsp_tb_env::check(valid, "p2: link delay not valid after four exchanges");
  pd_miss_next_request(peer, request);

  // A: refused, second responder, receive reset
  pd_miss_begin(peer, "phase a", start);
  peer.silent = 1'b1;
  pd_miss_next_request(peer, request);
  peer.silent = 1'b0;
  pd_miss_send_response(peer, request, "phase a", request.sfd_time + 1us, -PD_MISS_REFUSED);
  pd_miss_until("phase a", request.sfd_time + 3us);
  pd_miss_expect(Port, "phase a", "after the refused sample", start, 1, 1'b1, Cable);
  pd_miss_send_response(peer, request, "phase a", request.sfd_time + 3.5us, 0, 1'b1);
  pd_miss_until("phase a", request.sfd_time + 5.5us);
  pd_miss_expect(Port, "phase a", "after the second responder", start, 1, 1'b1, Cable, 1);
  pd_miss_until("phase a", request.sfd_time + 6us);
  rsp_tb_env::node(0).reset_rx(Port, 8);
  pd_miss_until("phase a", request.sfd_time + 8us);
  pd_miss_expect(Port, "phase a", "after the receive reset", start, 1, 1'b1, Cable, 1);
  pd_miss_close(peer, "phase a", start, Cable, 1);

  // B: receive reset, then a good answer at another cable
  pd_miss_begin(peer, "phase b", start);
  peer.cable = FarCable;
  peer.turnaround_low = 5us;
  peer.turnaround_high = 5us;
  pd_miss_next_request(peer, request);
  pd_miss_until("phase b", request.sfd_time + 1.5us);
  rsp_tb_env::node(0).reset_rx(Port, 8);
  reset_end = $realtime;
  wait (peer.answered + peer.ignored == peer.requests_seen);
  peer.cable = Cable;
  peer.turnaround_low = 1us;
  peer.turnaround_high = 1us;
  pd_miss_close(peer, "phase b", start, Cable);
  answer_at = pd_miss_answer_at(Port, request.ptp_seq_id());
  rsp_tb_env::check(answer_at > reset_end + 1us, $sformatf(
                    "p2 phase b: the answer at %0.1f ns did not come well after the reset ended at %0.1f ns",
                    answer_at / 1ns, reset_end / 1ns));

  // C: two-step answer refused at its Follow_Up, receive reset
  pd_miss_begin(peer, "phase c", start);
  peer.silent = 1'b1;
  pd_miss_next_request(peer, request);
  peer.silent = 1'b0;
  pd_miss_send_two_step(peer, request, "phase c", request.sfd_time + 1us, request.sfd_time + 2us,
                        PD_MISS_REFUSED);
  pd_miss_until("phase c", request.sfd_time + 4us);
  pd_miss_expect(Port, "phase c", "after the refused Follow_Up", start, 1, 1'b1, Cable, 0, 1);
  pd_miss_until("phase c", request.sfd_time + 5us);
  rsp_tb_env::node(0).reset_rx(Port, 8);
  pd_miss_until("phase c", request.sfd_time + 7us);
  pd_miss_expect(Port, "phase c", "after the receive reset", start, 1, 1'b1, Cable, 0, 1);
  pd_miss_close(peer, "phase c", start, Cable, 0, 1);

  // D: refused and reset in two exchanges in a row
  pd_miss_begin(peer, "phase d", start);
  peer.silent = 1'b1;
  pd_miss_next_request(peer, request);
  pd_miss_send_response(peer, request, "phase d", request.sfd_time + 1us, -PD_MISS_REFUSED);
  pd_miss_until("phase d", request.sfd_time + 3us);
  pd_miss_expect(Port, "phase d", "after the first refused sample", start, 1, 1'b1, Cable);
  pd_miss_until("phase d", request.sfd_time + 4us);
  rsp_tb_env::node(0).reset_rx(Port, 8);
  pd_miss_until("phase d", request.sfd_time + 6us);
  pd_miss_expect(Port, "phase d", "after the first receive reset", start, 1, 1'b1, Cable);

  // The second exchange answers late, so that the first one's tick is seen alone
  pd_miss_next_request(peer, request);
  peer.silent = 1'b0;
  pd_miss_until("phase d", request.sfd_time + 2us);
  pd_miss_expect(Port, "phase d", "after the first closing tick", start, 1, 1'b1, Cable);
  pd_miss_send_response(peer, request, "phase d", request.sfd_time + 6us, -PD_MISS_REFUSED);
  pd_miss_until("phase d", request.sfd_time + 8us);
  pd_miss_expect(Port, "phase d", "after the second refused sample", start, 2, 1'b0, Cable);
  pd_miss_until("phase d", request.sfd_time + 9us);
  rsp_tb_env::node(0).reset_rx(Port, 8);
  pd_miss_until("phase d", request.sfd_time + 11us);
  pd_miss_expect(Port, "phase d", "after the second receive reset", start, 2, 1'b0, Cable);
  pd_miss_next_request(peer, request);
  pd_miss_until("phase d", request.sfd_time + 2us);
  pd_miss_expect(Port, "phase d", "after the second closing tick", start, 2, 1'b0, Cable);
  pd_miss_next_request(peer, request);
  pd_miss_until("phase d", request.sfd_time + 2us);
  pd_miss_expect(Port, "phase d", "after the next good exchange", start, 2, 1'b1, Cable);

  // E: refused alone
  pd_miss_begin(peer, "phase e", start);
  peer.silent = 1'b1;
  pd_miss_next_request(peer, request);
  peer.silent = 1'b0;
  pd_miss_send_response(peer, request, "phase e", request.sfd_time + 1us, -PD_MISS_REFUSED);
  pd_miss_until("phase e", request.sfd_time + 3us);
  pd_miss_expect(Port, "phase e", "after the refused sample", start, 1, 1'b1, Cable);
  pd_miss_close(peer, "phase e", start, Cable);

  pd_wind_down(0);
  rsp_tb_env::check(peer.errors == 0, $sformatf("p2: the peer found %0d errors", peer.errors));
endtask
