// API
//   peer = new(node, port, addr)  the PTP port of another clock, behind the PHY model of a port
//                                 that is not cabled to a switch, GMII or the XGMII of port 4
//   peer.cable                    one-way cable delay in both directions
//   peer.two_step                 answer with Pdelay_Resp and Pdelay_Resp_Follow_Up
//   peer.with_tag, peer.path        send with an HSR tag of this path, as a ring node does
//   peer.silent                   leave requests unanswered while set
//   peer.turnaround_error         added to the turnaround written in the answer to each request
//                                 seen while it is set, 0 for the true one
//   peer.request_every            send a Pdelay_Req of its own this often, 0 for never
//   peer.second_addr              address of a second responder on the same link
//   peer.second_every             every this many requests (by sequenceId) the second responder
//                                 answers too, after the peer, 0 for never
//   peer.stray_follow_up_every    every this many requests a two-step answer's Follow_Up names
//                                 the second responder as its source, 0 for never
//   peer.start()                  answer every Pdelay_Req the switch sends on the port
//   peer.requests_seen, peer.answered, peer.ignored, peer.requests_sent, peer.doubled,
//   peer.stray_follow_ups, peer.spoiled_seq[seq_id]  requests answered twice or with a stray
//                                 Follow_Up, which the switch must not take a sample from
// The peer's clock is simulation time, and its PTP time the same plus an offset chosen per
// exchange, which puts half the request receipts in the last microseconds of a second. A response
// starts on an edge of the receive clock the peer gives the switch, so the peer knows when the
// switch will sample its SFD and writes the exact turnaround. A two-step peer writes whole
// nanoseconds and carries the remainders in its correctionFields.

class rsp_ptp_peer;
  int node;
  int port;
  bit [47:0] addr;
  realtime cable;
  bit two_step;
  bit with_tag;
  bit [3:0] path;
  bit silent;
  realtime request_every;
  realtime turnaround_low = 1us;
  realtime turnaround_high = 4us;
  realtime turnaround_error;
  bit [47:0] second_addr = 48'h0015_4E00_0DDD;
  int second_every;
  int stray_follow_up_every;

  int requests_seen;
  int answered;
  int ignored;
  int requests_sent;
  int doubled;
  int stray_follow_ups;
  bit spoiled_seq[int];
  rsp_model_frame own_requests[$];  // as sent, for the checks of the switch's responses
  int errors;

  local bit [15:0] hsr_seq;
  local bit [15:0] own_seq;
  local semaphore line;
  local int scanned;

  function new(int node_index, int port_index, bit [47:0] address);
    node = node_index;
    port = port_index;
    addr = address;
    hsr_seq = 16'h7000 + 16'(port_index) * 16'h0100;
    line = new(1);
  endfunction

  function rsp_tb_pkg::rsp_phy phy();
    return rsp_tb_pkg::rsp_tb_env::port(node, port);
  endfunction

  task start();
    fork
      watch();
      request_loop();
    join_none
  endtask

  // A message of this peer's port, or of the second responder's, untagged.
  function rsp_model_frame message(bit [3:0] msg, bit [15:0] seq_id, longint correction,
                                   bit two_step_flag, bit [79:0] stamp, bit [79:0] requesting,
                                   bit [7:0] domain, bit second = 1'b0);
    bit [47:0] source = second ? second_addr : addr;
    bit [79:0] identity = model_port_identity(source, 16'd1);
    return model_make_ptp(
        msg,
        source,
        identity,
        seq_id,
        correction,
        two_step_flag,
        stamp,
        requesting,
        1'b0,
        16'h0,
        domain,
        4'h0
    );
  endfunction

  function rsp_model_frame shape(rsp_model_frame frame);
    if (with_tag) begin
      frame.insert_hsr_tag(path, hsr_seq);
      hsr_seq++;
    end
    return frame;
  endfunction

  // REQUESTS FROM THE SWITCH
  task watch();
    forever begin
      rsp_tb_pkg::rsp_phy port_phy = phy();
      while (scanned < port_phy.settled_received()) begin
        rsp_model_frame frame = rsp_model_probe::from_tb(port_phy.received[scanned]);
        scanned++;
        if (!frame.fcs_ok || !frame.is_ptp() || frame.ptp_msg() != rsp_pkg::PTP_PDELAY_REQ)
          continue;
        requests_seen++;
        if (silent) begin
          ignored++;
          continue;
        end
        fork
          automatic rsp_model_frame request = frame;
          automatic realtime error = turnaround_error;
          answer(request, error);
        join_none
      end
      #50ns;
    end
  endtask

  // PTP time of the peer for one exchange: whole seconds, nanoseconds and the fraction below.
  function void ptp_time(real ns_total, bit [47:0] base_seconds, output bit [79:0] stamp,
                         output real fraction);
    real whole = $floor(ns_total);
    longint ns = longint'(whole);
    fraction = ns_total - whole;
    stamp = {base_seconds + 48'(ns / 1_000_000_000), 32'(ns % 1_000_000_000)};
  endfunction

  task answer(rsp_model_frame request, realtime error);
    rsp_tb_pkg::rsp_phy port_phy = phy();
    realtime t2 = request.sfd_time + cable;
    int unsigned wait_ps = $urandom_range(turnaround_high / 1ps, turnaround_low / 1ps);
    realtime wanted = t2 + wait_ps * 1ps;
    realtime period = port_phy.rx_period();
    realtime start_edge;
    realtime sfd_at;
    realtime t3;
    rsp_model_frame response;
    rsp_model_frame follow_up;
    bit [79:0] requesting = model_ptp_source(request);
    bit [15:0] seq_id = request.ptp_seq_id();
    bit [7:0] domain = model_ptp_domain(request);
    bit second = second_every > 0 && int'(seq_id) % second_every == second_every - 1;
    bit stray = two_step && stray_follow_up_every > 0 &&
        int'(seq_id) % stray_follow_up_every == stray_follow_up_every - 1;

    // Start on the receive clock edge that puts the SFD on the line near the wanted time, once
    // nothing else is queued on the port
    line.get();
    forever begin
      while (!port_phy.settled_idle()) #8ns;
      if ($realtime < wanted + cable - 10 * period) #(wanted + cable - 10 * period - $realtime);
      port_phy.rx_cycles(1);
      if (port_phy.settled_idle()) break;
    end
    start_edge = $realtime;
    sfd_at = start_edge + port_phy.sfd_after_edge();
    t3 = sfd_at - cable;

    if (!two_step) begin
      longint turnaround = longint'((t3 - t2 + error) / 1ns * 65536.0);
      response = message(
          rsp_pkg::PTP_PDELAY_RESP,
          seq_id,
          request.ptp_correction() + turnaround,
          1'b0,
          '0,
          requesting,
          domain
      );
    end else begin
      bit [47:0] base_seconds = 48'h0000_FFFF_FFF0 + 48'($urandom_range(15));
      int unsigned before_second = $urandom_range(3000, 1);
      int unsigned anywhere = $urandom_range(999_000_000);
      real offset = $urandom_range(1) ? 1.0e9 - t2 / 1ns - before_second : real'(anywhere);
      bit [79:0] receipt;
      bit [79:0] origin;
      real receipt_fraction;
      real origin_fraction;
      ptp_time(t2 / 1ns + offset, base_seconds, receipt, receipt_fraction);
      ptp_time(t3 / 1ns + offset, base_seconds, origin, origin_fraction);
      response = message(
          rsp_pkg::PTP_PDELAY_RESP,
          seq_id,
          -longint'(receipt_fraction * 65536.0),
          1'b1,
          receipt,
          requesting,
          domain
      );
      follow_up = message(
          rsp_pkg::PTP_PDELAY_RESP_FU,
          seq_id,
          request.ptp_correction() + longint'((origin_fraction + error / 1ns) * 65536.0),
          1'b0,
          origin,
          requesting,
          domain,
          stray
      );
    end
    port_phy.send(rsp_model_probe::to_tb(shape(response)));
    if (two_step) port_phy.send(rsp_model_probe::to_tb(shape(follow_up)));
    answered++;

    // The second responder's answer is a microsecond off, so a sample taken from it shows.
    if (second) begin
      rsp_model_frame extra = message(
          rsp_pkg::PTP_PDELAY_RESP,
          seq_id,
          request.ptp_correction() + longint'((t3 - t2 + 1us) / 1ns * 65536.0),
          1'b0,
          '0,
          requesting,
          domain,
          1'b1
      );
      port_phy.send(rsp_model_probe::to_tb(shape(extra)));
      doubled++;
    end
    if (stray) stray_follow_ups++;
    if (second || stray) spoiled_seq[int'(seq_id)] = 1'b1;
    while (port_phy.settled_queued() != 0) #8ns;
    line.put();
    check_sfd(response, sfd_at);
  endtask

  // The switch must have sampled the response's SFD exactly where the peer placed it.
  function void check_sfd(rsp_model_frame response, realtime sfd_at);
    rsp_tb_pkg::rsp_phy port_phy = phy();
    for (int i = port_phy.delivered.size() - 1; i >= 0; i--) begin
      realtime off = port_phy.delivered[i].sfd_time - sfd_at;
      if (off < 1ps && off > -1ps) return;
    end
    errors++;
    rsp_tb_pkg::rsp_tb_log::error($sformatf(
                                  "peer n%0d p%0d: no response SFD at %0.3f ns, the turnaround it wrote is wrong",
                                  node,
                                  port,
                                  sfd_at / 1ns
                                  ));
  endfunction

  // OWN REQUESTS
  task request_loop();
    rsp_tb_pkg::rsp_phy port_phy = phy();
    forever begin
      rsp_model_frame request;
      if (request_every == 0) begin
        #1us;
        continue;
      end
      #(request_every);
      request = message(
          rsp_pkg::PTP_PDELAY_REQ,
          own_seq,
          longint'($urandom_range(
              1000
          )),
          1'b0,
          '0,
          '0,
          8'($urandom_range(
              1))
      );
      own_seq++;
      line.get();
      request = shape(request);
      port_phy.send(rsp_model_probe::to_tb(request));
      own_requests.push_back(request);
      requests_sent++;
      while (port_phy.settled_queued() != 0) #8ns;
      line.put();
    end
  endtask
endclass
