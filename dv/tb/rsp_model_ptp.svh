// PTP MESSAGE LAYOUT

localparam int PTP_PDELAY_BYTES = 54;
localparam int PTP_FLAGS_OFFSET = 6;
localparam int PTP_SOURCE_OFFSET = 20;
localparam int PTP_SEQ_OFFSET = 30;
localparam int PTP_BODY_OFFSET = 34;  // origin, preciseOrigin, request receipt or response origin
localparam int PTP_REQUESTING_OFFSET = 44;

function automatic bit [79:0] model_ptp_get80(rsp_model_frame frame, int offset);
  bit [79:0] value = '0;
  int at = frame.ptp_offset() + offset;
  for (int i = 0; i < 10; i++) begin
    value = {value[71:0], (at + i < frame.length()) ? frame.data[at+i] : 8'h0};
  end
  return value;
endfunction

function automatic void model_ptp_put80(rsp_model_frame frame, int offset, bit [79:0] value);
  int at = frame.ptp_offset() + offset;
  for (int i = 0; i < 10; i++) frame.data[at+i] = value[79-8*i-:8];
endfunction

function automatic bit [79:0] model_ptp_source(rsp_model_frame frame);
  return model_ptp_get80(frame, PTP_SOURCE_OFFSET);
endfunction

function automatic bit [79:0] model_ptp_body_time(rsp_model_frame frame);
  return model_ptp_get80(frame, PTP_BODY_OFFSET);
endfunction

function automatic bit [79:0] model_ptp_requesting(rsp_model_frame frame);
  return model_ptp_get80(frame, PTP_REQUESTING_OFFSET);
endfunction

function automatic bit [7:0] model_ptp_domain(rsp_model_frame frame);
  return frame.data[frame.ptp_offset()+4];
endfunction

function automatic void model_ptp_set_two_step(rsp_model_frame frame, bit two_step);
  frame.data[frame.ptp_offset()+PTP_FLAGS_OFFSET][1] = two_step;
endfunction

// Port identity of a clock whose identity is built from a MAC address (EUI-48 to EUI-64).
function automatic bit [79:0] model_port_identity(bit [47:0] addr, bit [15:0] port_number);
  return {addr[47:24], 16'hFFFE, addr[23:0], port_number};
endfunction

// Any PTP message of the layer 2 profile, untagged. Timestamps are seconds (48) and ns (32).
function automatic rsp_model_frame model_make_ptp(
    bit [3:0] msg, bit [47:0] src, bit [79:0] source_port, bit [15:0] seq_id, longint correction,
    bit two_step = 1'b0, bit [79:0] body_time = '0, bit [79:0] requesting = '0, bit vlan = 1'b0,
    bit [15:0] tci = 16'h0, bit [7:0] domain = 8'd0, bit [3:0] transport = 4'h1);
  bit [47:0] dst = (msg inside {rsp_pkg::PTP_PDELAY_REQ, rsp_pkg::PTP_PDELAY_RESP,
                                rsp_pkg::PTP_PDELAY_RESP_FU}) ? MAC_PTP_PDELAY : MAC_PTP_PRIMARY;
  int bytes = (msg inside {rsp_pkg::PTP_PDELAY_REQ, rsp_pkg::PTP_PDELAY_RESP,
                           rsp_pkg::PTP_PDELAY_RESP_FU}) ? PTP_PDELAY_BYTES : PTP_SYNC_BYTES;
  rsp_model_frame frame = model_make_frame(dst, src, ETH_HDR_BYTES, vlan, tci, 16'h88F7);
  int at = frame.tag_offset() + 2;
  bit [7:0] control;
  case (msg)
    rsp_pkg::PTP_SYNC: control = 8'd0;
    rsp_pkg::PTP_DELAY_REQ: control = 8'd1;
    rsp_pkg::PTP_FOLLOW_UP: control = 8'd2;
    rsp_pkg::PTP_DELAY_RESP: control = 8'd3;
    default: control = 8'd5;
  endcase
  frame.data = frame.data[0:at-1];
  for (int i = 0; i < bytes; i++) frame.data.push_back(8'h00);
  frame.data[at]   = {transport, msg};
  frame.data[at+1] = 8'h02;
  frame.put16(at + 2, 16'(bytes));
  frame.data[at+4] = domain;
  frame.data[at+PTP_FLAGS_OFFSET] = {6'd0, two_step, 1'b0};
  frame.set_ptp_correction(correction);
  model_ptp_put80(frame, PTP_SOURCE_OFFSET, source_port);
  frame.put16(at + PTP_SEQ_OFFSET, seq_id);
  frame.data[at+32] = control;
  frame.data[at+33] = (msg == rsp_pkg::PTP_SYNC || msg == rsp_pkg::PTP_FOLLOW_UP) ? 8'hFD : 8'h7F;
  model_ptp_put80(frame, PTP_BODY_OFFSET, body_time);
  if (msg inside {rsp_pkg::PTP_PDELAY_RESP, rsp_pkg::PTP_PDELAY_RESP_FU})
    model_ptp_put80(frame, PTP_REQUESTING_OFFSET, requesting);
  return frame;
endfunction

// Two-step Sync and its Follow_Up as a grandmaster with this source address sends them.
function automatic rsp_model_frame model_make_two_step_sync(
    bit [47:0] src, bit [15:0] seq_id, longint correction, bit vlan = 1'b0, bit [15:0] tci = 16'h0,
    bit [7:0] domain = 8'd0);
  return model_make_ptp(
      rsp_pkg::PTP_SYNC,
      src,
      model_port_identity(
          src, 16'd1
      ),
      seq_id,
      correction,
      1'b1,
      '0,
      '0,
      vlan,
      tci,
      domain
  );
endfunction

function automatic rsp_model_frame model_make_follow_up(
    bit [47:0] src, bit [15:0] seq_id, longint correction, bit [79:0] origin, bit vlan = 1'b0,
    bit [15:0] tci = 16'h0, bit [7:0] domain = 8'd0);
  return model_make_ptp(
      rsp_pkg::PTP_FOLLOW_UP,
      src,
      model_port_identity(
          src, 16'd1
      ),
      seq_id,
      correction,
      1'b0,
      origin,
      '0,
      vlan,
      tci,
      domain
  );
endfunction

// STEP CONVERTER

// One two-step Sync waiting in a hold of its ingress port.
class rsp_model_hold;
  rsp_model_rx rx;
  realtime     held_at;
  bit          maybe;  // the switch may have refused it, because a hold was freeing just then
endclass

// A converted copy, with the Follow_Up that released it, for the timing check after matching.
class rsp_model_release;
  rsp_model_expect exp;
  rsp_model_rx     follow_up;
endclass

// Range of one counter the model predicts at one port.
class rsp_model_count;
  int low;
  int high;

  function void add(bit sure);
    high++;
    if (sure) low++;
  endfunction

  function bit holds(longint value);
    return value >= low && value <= high;
  endfunction

  function string describe();
    return low == high ? $sformatf("%0d", low) : $sformatf("%0d to %0d", low, high);
  endfunction
endclass

// Holds, Follow_Up matching and timeouts of one switch. The node model hands it every good
// two-step Sync it would forward and every Follow_Up, in time order.
class rsp_model_stepconv;
  rsp_model_node node;
  int holds_per_port = 4;
  realtime hold_set_at[$];  // HOLD_TIME as software wrote it, in ticks
  int hold_ticks[$];
  realtime tick = 4096 * 2.5ns;  // one tick of the hold timer
  // The hand-over, the Follow_Up record and the release take a few cycles in the switch, so
  // outcomes this close to a timeout or a freed hold are left open.
  realtime margin = 2us;

  rsp_model_hold held[rsp_pkg::NUM_GMII][$];
  rsp_model_release releases[$];
  rsp_model_count timeouts[rsp_pkg::NUM_GMII];
  rsp_model_count orphans[rsp_pkg::NUM_GMII];
  rsp_model_count noslots[rsp_pkg::NUM_GMII];
  int converted;

  function new(rsp_model_node owner);
    node = owner;
    set_hold_time(0, 977);
    foreach (timeouts[p]) begin
      timeouts[p] = new();
      orphans[p]  = new();
      noslots[p]  = new();
    end
  endfunction

  // Tests change HOLD_TIME only while nothing is held.
  function void set_hold_time(realtime now, int ticks);
    hold_set_at.push_back(now);
    hold_ticks.push_back(ticks);
  endfunction

  function int hold_time_at(realtime now);
    int ticks = hold_ticks[0];
    foreach (hold_set_at[i]) if (hold_set_at[i] <= now) ticks = hold_ticks[i];
    return ticks;
  endfunction

  // A held Sync surely still waits until this time, and has surely expired after the next.
  function realtime live_until(rsp_model_hold hold);
    return hold.held_at + hold_time_at(hold.held_at) * tick - margin;
  endfunction

  function realtime gone_after(rsp_model_hold hold);
    return hold.held_at + (hold_time_at(hold.held_at) + 1) * tick + margin;
  endfunction

  // Holds that have surely expired by now are dropped and counted.
  function void expire(int port, realtime now);
    for (int i = held[port].size() - 1; i >= 0; i--) begin
      if (now > gone_after(held[port][i])) begin
        timeouts[port].add(!held[port][i].maybe);
        held[port].delete(i);
      end
    end
  endfunction

  // Everything still held when the run ends has expired by the time the test reads counters.
  function void finish_run();
    foreach (held[p]) begin
      foreach (held[p][i]) timeouts[p].add(!held[p][i].maybe);
      held[p].delete();
    end
  endfunction

  // A good two-step Sync at its end. Returns 0 when the rules decide it as an ordinary frame.
  function bit hand_over(rsp_model_rx rx);
    rsp_model_hold hold;
    int open = 0;
    if (!rx.good || rx.frame.length() < rx.frame.ptp_offset() + PTP_SYNC_BYTES) return 1'b0;
    expire(rx.port, rx.end_time);
    foreach (held[rx.port][i]) if (rx.end_time > live_until(held[rx.port][i])) open++;
    if (held[rx.port].size() >= holds_per_port) begin
      noslots[rx.port].add(open == 0);
      if (open == 0) return 1'b1;
    end
    hold = new();
    hold.rx = rx;
    hold.held_at = rx.end_time;
    hold.maybe = held[rx.port].size() >= holds_per_port;
    held[rx.port].push_back(hold);
    return 1'b1;
  endfunction

  function bit same_message(rsp_model_frame sync, rsp_model_frame follow_up);
    return model_ptp_source(sync) == model_ptp_source(follow_up) && model_ptp_domain(sync) ==
        model_ptp_domain(follow_up) && sync.ptp_seq_id() == follow_up.ptp_seq_id();
  endfunction

  // A good Follow_Up on a port in service releases the matching Sync held on that port alone.
  function void follow_up(rsp_model_rx rx);
    int pick = -1;
    bit sure;
    if (rx.port >= rsp_pkg::NUM_GMII) return;
    expire(rx.port, rx.end_time);
    foreach (held[rx.port][i])
    if (pick < 0 && same_message(held[rx.port][i].rx.frame, rx.frame)) pick = i;
    if (pick < 0) begin
      orphans[rx.port].add(1'b1);
      return;
    end
    sure = rx.end_time <= live_until(held[rx.port][pick]) && !held[rx.port][pick].maybe;
    if (!sure) begin
      timeouts[rx.port].add(1'b0);
      orphans[rx.port].add(1'b0);
    end
    release_sync(held[rx.port][pick].rx, rx, sure);
    held[rx.port].delete(pick);
  endfunction

  // The released Sync is decided as a store-and-forward frame now, with its table request.
  function void release_sync(rsp_model_rx sync, rsp_model_rx follow_up, bit sure);
    rsp_model_entry ent = node.entry(sync.key, node.domain_of(sync));
    realtime now = follow_up.end_time;
    bit [rsp_pkg::NUM_PORTS-1:0] wanted = '0;
    converted += sure;
    if (sync.from_interlink) begin
      release_interlink(sync, follow_up, sure);
      return;
    end
    // A QuadBox marks the ingress port of a two-step Sync at its release.
    if (sure && sync.mode == rsp_pkg::MODE_QUADBOX && sync.arrival_set)
      ent.set(sync.port, rsp_pkg::PST_FIRM, now);
    if (sync.ring_out >= 0) wanted[sync.ring_out] = 1'b1;
    wanted |= sync.cross_out;
    if (sync.deliver_host) wanted[rsp_pkg::HOST_PORT] = 1'b1;
    if (sync.deliver_interlink) wanted[node.interlink_of(node.pair_of(sync.port))] = 1'b1;
    for (int p = 0; p < rsp_pkg::NUM_PORTS; p++) begin
      bit unsure;
      if (!wanted[p]) continue;
      unsure = !sure || (now - ent.changed[p]) < node.race_window || node.near_other(sync, now, p);
      if (ent.state[p] inside {rsp_pkg::PST_CLEAR, rsp_pkg::PST_ERR}) begin
        if (sure) ent.set(p, rsp_pkg::PST_FIRM, now);
        add_copy(sync, follow_up, p, !unsure);
      end else if (unsure) begin
        add_copy(sync, follow_up, p, 1'b0);
      end
    end
  endfunction

  // A Sync from a RedBox interlink takes the node's next sequence number at its release and is
  // registered like a host frame. Its ring copies are tagged and leave one-step, and the host gets
  // it as received. A Sync that expired took no number.
  function void release_interlink(rsp_model_rx sync, rsp_model_rx follow_up, bit sure);
    int pair = node.pair_of(sync.port);
    realtime now = follow_up.end_time;
    if (sync.deliver_host) add_copy(sync, follow_up, rsp_pkg::HOST_PORT, sure);
    for (int side = 0; side < 2; side++) begin
      int port = 2 * pair + side;
      int count = node.expected.size();
      rsp_model_release item = new();
      node.add_ring_copy(sync, port, node.seq, sure);
      if (node.expected.size() == count) continue;
      item.exp = node.expected[$];
      model_ptp_set_two_step(item.exp.frame, 1'b0);
      model_ptp_put80(item.exp.frame, PTP_BODY_OFFSET, model_ptp_body_time(follow_up.frame));
      item.exp.in_corr = sync.frame.ptp_correction() + follow_up.frame.ptp_correction();
      item.follow_up   = follow_up;
      releases.push_back(item);
    end
    node.count_unique(sync.port, sure, 1'b1, 1'b1);
    node.register(pair, sync.frame.src(), node.seq, 1'b1, now);
    node.seq++;
  endfunction

  // GMII copies leave one-step with the Follow_Up folded in, the host gets the Sync as received.
  function void add_copy(rsp_model_rx sync, rsp_model_rx follow_up, int port, bit must);
    rsp_model_frame out = node.egress_form(sync, port);
    longint in_corr = sync.frame.ptp_correction();
    rsp_model_release item = new();
    out.fcs_ok = 1'b1;
    if (port < rsp_pkg::NUM_GMII) begin
      model_ptp_set_two_step(out, 1'b0);
      model_ptp_put80(out, PTP_BODY_OFFSET, model_ptp_body_time(follow_up.frame));
      in_corr += follow_up.frame.ptp_correction();
    end
    node.add(port, out, must, port >= rsp_pkg::NUM_RING, 1'b0, sync.port, sync.frame.sfd_time,
             in_corr);
    item.exp = node.expected[$];
    item.exp.key = sync.key;
    item.follow_up = follow_up;
    releases.push_back(item);
  endfunction
endclass
