// QUADBOX RULES OF ONE SWITCH
//
// The node model hands tagged ring frames of a QuadBox to this class at header and end time. All
// four ring ports are one duplicate domain, so one table entry per key carries all four ports.
class rsp_model_quadbox;
  rsp_model_node node;

  // Membership commits made during traffic, from the model's commit time to the end of the
  // COMMIT write, with the QuadBox pairs before and after
  realtime commit_from[$];
  realtime commit_written[$];
  bit [rsp_pkg::NUM_PAIRS-1:0] member_before[$];
  bit [rsp_pkg::NUM_PAIRS-1:0] member_after[$];
  bit commit_seen[$];  // the replay has applied it
  realtime commit_last[int];  // the last ring port's adoption, once worked out
  int host_open = 0;  // host frames whose copies into the other ring a commit left open

  function new(rsp_model_node owner);
    node = owner;
  endfunction

  function void add_commit(realtime from, realtime written);
    commit_from.push_back(from);
    commit_written.push_back(written);
    member_before.push_back('0);
    member_after.push_back('0);
    commit_seen.push_back(1'b0);
  endfunction

  // Commits that change QuadBox membership land on each port at its own frame boundary. A ring
  // frame meets one when its first word, or a decision up to the race window after its end, may
  // fall between the commit and the last ring port's adoption. It may then take either set, so
  // its copies are left open, and the epoch change may let a second copy through.
  function bit in_flux(rsp_model_rx rx);
    foreach (commit_from[k]) begin
      if (!commit_last.exists(k)) begin
        commit_last[k] = commit_from[k];
        for (int port = 0; port < rsp_pkg::NUM_RING; port++) begin
          if (adopted_by(k, port) > commit_last[k]) commit_last[k] = adopted_by(k, port);
        end
      end
      if (rx.frame.sfd_time <= commit_last[k] && rx.end_time + node.race_window >= commit_from[k])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // An earlier copy of the key that met such a commit may or may not have taken the ports of the
  // other ring, so the table state it left is open to every later copy of the key.
  function bit key_met_flux(rsp_model_rx rx);
    rsp_model_rx copies[$] = node.key_frames[rx.key];
    foreach (copies[i]) begin
      if (copies[i] != rx && copies[i].flux && copies[i].hdr_time < rx.hdr_time) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit member(int pair);
    return node.mode[pair] == rsp_pkg::MODE_QUADBOX;
  endfunction

  function int other_pair(int pair);
    return 1 - pair;
  endfunction

  // Old entries never discard after a commit that changes membership.
  function void apply(rsp_model_config settings, realtime at);
    bit [rsp_pkg::NUM_PAIRS-1:0] was;
    bit [rsp_pkg::NUM_PAIRS-1:0] now;
    for (int q = 0; q < rsp_pkg::NUM_PAIRS; q++) begin
      was[q] = member(q);
      now[q] = settings.mode[q] == rsp_pkg::MODE_QUADBOX;
    end
    foreach (commit_from[k]) begin
      if (commit_from[k] != at) continue;
      member_before[k] = was;
      member_after[k]  = now;
      commit_seen[k]   = 1'b1;
    end
    if (was != now) begin
      node.table_entries.delete();
      node.table_epoch++;
    end
  endfunction

  // ADOPTION OF A COMMIT
  // A port takes the new set at its first ingress frame boundary after the COMMIT write. A frame
  // whose SFD comes before the write, or within the race window after it, may hold the port to
  // that frame's end.
  function realtime adopted_by(int index, int port);
    realtime last = commit_written[index];
    if (!node.port_frames.exists(port)) return last + node.race_window;
    foreach (node.port_frames[port][i]) begin
      rsp_model_rx rx = node.port_frames[port][i];
      if (rx.frame.sfd_time <= commit_written[index] + node.race_window && rx.end_time > last)
        last = rx.end_time;
    end
    return last + node.race_window;
  endfunction

  // Whether the active set of the port may and must be a QuadBox set somewhere in [from, to].
  // Outside every commit's window the set is the one the replay has applied.
  function void port_member(int port, realtime from, realtime to, output bit may, output bit must);
    int pair = node.pair_of(port);
    may  = member(pair);
    must = may;
    foreach (commit_from[k]) begin
      if (!commit_seen[k] || to < commit_from[k] || from > adopted_by(k, port)) continue;
      may  = member_before[k][pair] || member_after[k][pair];
      must = member_before[k][pair] && member_after[k][pair];
    end
  endfunction

  // HEADER TIME
  // A tagged frame that is not the node's own. Ring copies keep the tag as received.
  function void header(rsp_model_rx rx);
    int pair = node.pair_of(rx.port);
    int other = other_pair(pair);
    rsp_model_frame frame = rx.frame;
    bit [3:0] msg = frame.ptp_msg();
    bit sole = frame.dst() == rx.node_addr;
    bit forward;
    rx.mode = rsp_pkg::MODE_QUADBOX;
    rx.flux = in_flux(rx) || key_met_flux(rx);
    rx.use_table = 1'b1;
    if (frame.is_ptp()) begin
      rx.deliver_host = node.ptp_to_host;
      rx.held = msg == rsp_pkg::PTP_SYNC && frame.ptp_two_step();
      forward = !sole && msg inside {rsp_pkg::PTP_SYNC, rsp_pkg::PTP_ANNOUNCE};
      rx.arrival_set = forward;
    end else begin
      rx.arrival_set  = 1'b1;
      rx.deliver_host = sole || frame.is_group();
      if (model_is_supervision(frame)) rx.deliver_host &= node.sup_to_host[rx.port];
      forward = !sole;
    end
    rx.ring_out  = -1;
    rx.cross_out = '0;
    if (forward) begin
      if (node.enable[node.partner(rx.port)]) rx.ring_out = node.partner(rx.port);
      for (int side = 0; side < 2; side++) begin
        int port = 2 * other + side;
        if (node.enable[port] && (member(other) || rx.flux)) rx.cross_out[port] = 1'b1;
      end
    end
    rx.ring_ct = node.cut_through[pair] && !rx.held && (rx.ring_out >= 0 || rx.cross_out != 0);

    // The ingress port is marked at the header of every frame that goes to a ring port, so that
    // a copy coming back round the other ring is held for it. A two-step Sync marks it only at
    // its release.
    rx.ingress_mark = 1'b0;
    if (forward && !rx.held && (rx.ring_out >= 0 || rx.cross_out != 0)) begin
      rsp_model_entry ent = node.entry(rx.key);
      if (ent.state[rx.port] == rsp_pkg::PST_CLEAR) begin
        ent.set(rx.port, rsp_pkg::PST_PROV, rx.hdr_time);
        rx.ingress_mark = 1'b1;
      end
    end
    if (rx.ring_ct) begin
      bit [6:0] ports = outputs(rx);
      for (int p = 0; p < rsp_pkg::NUM_RING; p++) if (ports[p]) grant_header(rx, p);
    end
  endfunction

  function bit [6:0] outputs(rsp_model_rx rx);
    bit [6:0] ports = rx.cross_out;
    if (rx.ring_out >= 0) ports[rx.ring_out] = 1'b1;
    return ports;
  endfunction

  // Cut-through grant on one ring port, as for the other ring port of an HSR node.
  function void grant_header(rsp_model_rx rx, int port);
    rsp_model_entry ent = node.entry(rx.key);
    bit unsure = (rx.hdr_time - ent.changed[port]) < node.race_window || near_other(
        rx, rx.hdr_time, port
    );
    case (ent.state[port])
      rsp_pkg::PST_CLEAR: begin
        rx.granted[port] = 1'b1;
        rx.unsure[port]  = unsure;
        ent.set(port, rsp_pkg::PST_PROV, rx.hdr_time);
        add_copy(rx, port, !unsure && (rx.good || rx.frame.length() >= node.errored_sure_bytes),
                 1'b1);
      end
      rsp_pkg::PST_PROV, rsp_pkg::PST_ERR: begin
        rx.deferred[port] = 1'b1;
        rx.unsure[port]   = unsure;
      end
      rsp_pkg::PST_FIRM: if (unsure || rx.flux) add_copy(rx, port, 1'b0, 1'b1);
      default: ;
    endcase
  endfunction

  // Copies of a frame that meets a commit are all open, and may leave twice. The host may take
  // it a third time, from the domain of the other pair when the pairs part.
  function void add_copy(rsp_model_rx rx, int port, bit must, bit cut);
    node.add_copy(rx, port, must && !rx.flux, cut);
    if (!rx.flux) return;
    node.add_copy(rx, port, 1'b0, cut);
    node.expected[$].key = {rx.key, "/epoch"};
    if (port != rsp_pkg::HOST_PORT) return;
    node.add_copy(rx, port, 1'b0, cut);
    node.expected[$].key = {rx.key, "/domain"};
  endfunction

  // Another copy of the key decides on this port close to now. Every ring port of a QuadBox is a
  // destination of every other, so any header grant of another copy on another port races, and
  // any end-time mark or grant races on every port.
  function bit near_other(rsp_model_rx rx, realtime now, int port);
    rsp_model_rx copies[$] = node.key_frames[rx.key];
    foreach (copies[i]) begin
      rsp_model_rx other = copies[i];
      realtime to_hdr = other.hdr_time - now;
      realtime to_end = other.end_time - now;
      bit hdr_near = to_hdr < node.race_window && to_hdr > -node.race_window;
      bit end_near = to_end < node.race_window && to_end > -node.race_window;
      if (other == rx) continue;
      if (hdr_near && port < rsp_pkg::NUM_RING) return 1'b1;
      if (end_near) return 1'b1;
    end
    return 1'b0;
  endfunction

  // END TIME
  // UNIQUE counts a frame granted to the host or to the other ring, DUPLICATE one whose request
  // granted neither.
  function void finish(rsp_model_rx rx);
    rsp_model_entry ent = node.entry(rx.key);
    bit [6:0] late = rx.deferred;
    bit [6:0] counted = rx.cross_out;
    bit sure;
    bit maybe;
    bit [6:0] marked = rx.granted;
    if (rx.ingress_mark) marked[rx.port] = 1'b1;
    if (!rx.good) begin
      for (int p = 0; p < rsp_pkg::NUM_PORTS; p++) begin
        if (marked[p] && ent.state[p] == rsp_pkg::PST_PROV)
          ent.set(p, rsp_pkg::PST_ERR, rx.end_time);
      end
      return;
    end

    for (int p = 0; p < rsp_pkg::NUM_PORTS; p++) begin
      if (marked[p] && ent.state[p] == rsp_pkg::PST_PROV)
        ent.set(p, rsp_pkg::PST_FIRM, rx.end_time);
    end
    if (rx.arrival_set) ent.set(rx.port, rsp_pkg::PST_FIRM, rx.end_time);
    if (!rx.ring_ct) late |= outputs(rx);
    if (rx.deliver_host) late[rsp_pkg::HOST_PORT] = 1'b1;
    grant_late(rx, ent, late);

    counted[rsp_pkg::HOST_PORT] = rx.deliver_host;
    if (counted == 0) return;
    sure  = ((rx.sure_sent | (rx.granted & ~rx.unsure)) & counted) != 0 && !rx.flux;
    maybe = ((rx.maybe_sent | rx.granted) & counted) != 0;
    node.count_unique(rx.port, sure, maybe || rx.flux, 1'b1);
  endfunction

  // Store-and-forward grants at the good end, held copies among them.
  function void grant_late(rsp_model_rx rx, rsp_model_entry ent, bit [6:0] late);
    for (int p = 0; p < rsp_pkg::NUM_PORTS; p++) begin
      bit unsure;
      if (!late[p]) continue;
      unsure = rx.unsure[p] || (rx.end_time - ent.changed[p]) < node.race_window ||
          near_other(rx, rx.end_time, p);
      if (ent.state[p] inside {rsp_pkg::PST_CLEAR, rsp_pkg::PST_ERR}) begin
        ent.set(p, rsp_pkg::PST_FIRM, rx.end_time);
        rx.maybe_sent[p] = 1'b1;
        rx.sure_sent[p]  = !unsure;
        add_copy(rx, p, !unsure, 1'b0);
      end else if (unsure || rx.flux) begin
        rx.maybe_sent[p] = 1'b1;
        add_copy(rx, p, 1'b0, 1'b0);
      end
    end
  endfunction
endclass
