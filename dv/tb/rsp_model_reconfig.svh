// Delivery model of the reconfiguration run: every frame against the configuration timeline.
// API
//   rc = new()
//   rc.set_config(node, pair, cfg, at)     configuration of a node's pair from `at` on
//   rc.touch(node, pair, from, to, new_epoch, takes_out)  ports of the node's pair may take a
//                                          new set within [from, to], with a new mode or node
//                                          address, or with a port out of service
//   rc.taken(id, from, to)                 the source took the frame in over [from, to]
//   rc.rings_joined(node, at)              the rings of the node are joined from `at` on
//   rc.rings_parted(node, at)              and apart again from `at` on
//   rc.sent(id, node, pair, from_link, dst, src, at)
//   rc.seen_host(id, node, port, at)       frame on m_axis of node, received on port
//   rc.seen_wire(id, node, port, at, bytes)  good copy on the transmit lines of a GMII port
//   rc.check(max_report)                   fills checked, lost, duplicated and the other counts
// Pair 0 of the four nodes is a ring (port 1 of node k to port 0 of node k + 1). Pair 1 forms
// two networks of two nodes, {0, 1} and {2, 3}, cabled port 2 to port 2 and port 3 to port 3,
// which run as an HSR ring of two or as a PRP pair. A change touches a frame at a node only when
// its ports may take the new set while the node handles the frame. The rules for what each frame must do are in the verification document, section
// Reconfiguration run.

localparam int RC_NODES = 4;

typedef struct {
  mode_e     mode;
  bit [2:0]  enable;  // A, B, interlink
  bit [47:0] addr;
} rc_pair_cfg_t;

class rc_frame_rec;
  int             id;
  int             node;
  int             pair;
  bit             from_link;
  bit      [47:0] dst;
  bit      [47:0] src;
  realtime        sent_at;
  realtime        last_seen;
  int             host_count[RC_NODES][NUM_PAIRS];
  int             wire_count[RC_NODES][ NUM_GMII];
  realtime        wire_first[RC_NODES][ NUM_GMII];  // first good copy out of each port
  realtime        wire_last[RC_NODES][ NUM_GMII];
  realtime        host_last[RC_NODES][NUM_PAIRS];
  realtime        line_time;  // longest copy on a line, preamble and gap included
  bit             taken;
  realtime        taken_from;  // first beat at the host port, or SFD at the interlink
  realtime        taken_to;
  realtime        leave_by[ NUM_GMII];  // a copy queued at the source has left by then
endclass

class rsp_model_reconfig;
  localparam realtime AFTER_SEEN = 2us;  // window end after the last sighting of a frame
  localparam realtime MIN_WINDOW = 5us;
  localparam realtime UNSEEN_WINDOW = 30us;  // window of a frame seen nowhere
  localparam realtime LONGEST_FRAME = 12.5us;  // 1,536 bytes on the line, tag and preamble included
  localparam realtime SETTLE = 1us;  // after a node's last copy of a frame, for its decisions
  localparam realtime RACE = 400ns;  // from a local frame's last beat or end to its decision
  localparam int HOST = 0;
  localparam int LINK = 1;
  localparam int EXPECT_NONE = 0;
  localparam int EXPECT_ONE = 1;
  localparam int EXPECT_ANY = 2;

  rc_pair_cfg_t cfg_list[RC_NODES][NUM_PAIRS][$];
  realtime cfg_from[RC_NODES][NUM_PAIRS][$];
  realtime touch_from[RC_NODES][NUM_PAIRS][$];
  realtime touch_to[RC_NODES][NUM_PAIRS][$];
  bit touch_epoch[RC_NODES][NUM_PAIRS][$];
  bit touch_out[RC_NODES][NUM_PAIRS][$];
  realtime joined_from[RC_NODES][$];
  realtime joined_to[RC_NODES][$];
  rc_frame_rec frames[int];
  realtime out_arrived[RC_NODES][NUM_GMII][$];  // ring copies that left a port, by arrival
  realtime out_left_by[RC_NODES][NUM_GMII][$];  // and the earliest departure from there on
  bit quadbox_host_both = 1'b1;  // a QuadBox's host frames go into both rings
  int unknown_seen;
  int seen_errored;

  // RESULTS
  int checked;  // (frame, destination) pairs that had to arrive once
  int arrived;
  int lost;
  int duplicated;  // at an untouched destination or port
  int stray;  // arrived where the rules send it nowhere
  int loose;  // destinations that may take the frame, left open by a change
  int loose_here;  // of those, open because their own node was touched or in a mixed network
  int loose_source;  // because the source was touched
  int touched_twice;  // more than one copy at a touched destination
  int frames_checked;  // frames with at least one destination that had to arrive
  string failures[$];

  // CONFIGURATION TIMELINE
  function void set_config(int node, int pair, rc_pair_cfg_t cfg, realtime at);
    cfg_list[node][pair].push_back(cfg);
    cfg_from[node][pair].push_back(at);
  endfunction

  function void touch(int node, int pair, realtime from, realtime to, bit new_epoch,
                      bit takes_out = 1'b1);
    touch_from[node][pair].push_back(from);
    touch_to[node][pair].push_back(to);
    touch_epoch[node][pair].push_back(new_epoch);
    touch_out[node][pair].push_back(takes_out);
  endfunction

  // A QuadBox joins the rings from the first COMMIT write that gives it, since its ports take the
  // new set at their own frame boundaries, until the change that takes it apart is done.
  function void rings_joined(int node, realtime at);
    joined_from[node].push_back(at);
    joined_to[node].push_back(1.0e18);
  endfunction

  function void rings_parted(int node, realtime at);
    joined_to[node][$] = at;
  endfunction

  function rc_pair_cfg_t cfg_at(int node, int pair, realtime at);
    rc_pair_cfg_t cfg = cfg_list[node][pair][0];
    foreach (cfg_from[node][pair][i]) begin
      if (cfg_from[node][pair][i] <= at) cfg = cfg_list[node][pair][i];
    end
    return cfg;
  endfunction

  function bit changed(int node, int pair, realtime from, realtime to, bit epoch_only,
                       bit out_only = 1'b0);
    foreach (touch_from[node][pair][i]) begin
      if ((touch_epoch[node][pair][i] || !epoch_only) && (touch_out[node][pair][i] || !out_only)
          && touch_from[node][pair][i] <= to && touch_to[node][pair][i] >= from)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A QuadBox stands over a window when its rings are joined for the whole window and neither
  // pair of its node is changed within it. Both pairs of a QuadBox that joins or parts within
  // the window count as touched.
  function bit standing(int node, realtime from, realtime to);
    if (changed(node, 0, from, to, 1'b0) || changed(node, 1, from, to, 1'b0)) return 1'b0;
    foreach (joined_from[node][i]) begin
      if (joined_from[node][i] <= from && joined_to[node][i] >= to) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A node decides a frame within [from, to], and copies it has queued can be flushed until
  // `held` by a change that takes a port out. Other changes leave queued copies as they are.
  function bit touched(int node, int pair, realtime from, realtime to, realtime held = 0.0);
    if (changed(node, pair, from, to, 1'b0)) return 1'b1;
    if (held > to && changed(node, pair, from, held, 1'b0, 1'b1)) return 1'b1;
    return joined(node, from, to) && !standing(node, from, to);
  endfunction

  // Only a change of mode, node address or QuadBox membership starts a new epoch, after which
  // the duplicate table may let a frame through once more. A port taken out or put back does not.
  function bit renumbered(int node, int pair, realtime from, realtime to);
    if (changed(node, pair, from, to, 1'b1)) return 1'b1;
    return joined(node, from, to) && !standing(node, from, to);
  endfunction

  function bit joined(int node, realtime from, realtime to);
    foreach (joined_from[node][i]) begin
      if (joined_from[node][i] <= to && joined_to[node][i] >= from) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A frame between an HSR node and a PRP node of a network of two carries no tag or trailer
  // that the other can use, so it may be delivered once from each LAN or port. The modes are
  // taken at both ends of the source's span and of the destination's. A change of the source
  // open while it decided the frame may have sent it in the new mode, and its copies can reach
  // the destination long after.
  function bit mixed(rc_frame_rec frame, int node, int pair, realtime from, realtime to);
    mode_e sent[$];
    mode_e taken[2] = '{cfg_at(node, pair, from).mode, cfg_at(node, pair, to).mode};
    if (pair != 1 || frame.pair != 1 || node == frame.node) return 1'b0;
    sent.push_back(cfg_at(frame.node, frame.pair, span_from[frame.node]).mode);
    sent.push_back(cfg_at(frame.node, frame.pair, source_to).mode);
    foreach (touch_from[frame.node][frame.pair][i]) begin
      if (touch_from[frame.node][frame.pair][i] <= source_to &&
          touch_to[frame.node][frame.pair][i] >= span_from[frame.node])
        sent.push_back(cfg_at(frame.node, frame.pair, touch_to[frame.node][frame.pair][i]).mode);
    end
    foreach (sent[i]) foreach (taken[j]) if (!same_kind(sent[i], taken[j])) return 1'b1;
    return 1'b0;
  endfunction

  // Network of a node's pair: the ring of four is 0, and the networks of two are 1 and 2.
  static function int network_of(int node, int pair);
    return (pair == 0) ? 0 : 1 + node / 2;
  endfunction

  // Networks that a frame of `network` can reach through QuadBoxes joined within the window. A
  // QuadBox joins both pairs of its node, so frames may show up on the other pair.
  function bit [2:0] reachable_networks(int network, realtime from, realtime to);
    bit [2:0] nets = 3'(1 << network);
    repeat (2) begin
      for (int node = 0; node < RC_NODES; node++) begin
        int other = network_of(node, 1);
        if (joined(node, from, to) && (nets[0] || nets[other])) begin
          nets[0] = 1'b1;
          nets[other] = 1'b1;
        end
      end
    end
    return nets;
  endfunction

  // A QuadBox joined or parted within the window
  function bit quadbox_changing(realtime from, realtime to);
    for (int node = 0; node < RC_NODES; node++) begin
      if (joined(node, from, to) && !standing(node, from, to)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // FRAMES
  function void sent(int id, int node, int pair, bit from_link, bit [47:0] dst, bit [47:0] src,
                     realtime at);
    rc_frame_rec frame = new();
    frame.id = id;
    frame.node = node;
    frame.pair = pair;
    frame.from_link = from_link;
    frame.dst = dst;
    frame.src = src;
    frame.sent_at = at;
    frame.last_seen = at;
    frames[id] = frame;
  endfunction

  function void seen_host(int id, int node, int port, realtime at);
    if (!frames.exists(id)) begin
      unknown_seen++;
      return;
    end
    if (frames[id].host_count[node][pair_of(port)] == 0 || at > frames[id].host_last[node][pair_of(
            port
        )])
      frames[id].host_last[node][pair_of(port)] = at;
    frames[id].host_count[node][pair_of(port)]++;
    if (at > frames[id].last_seen) frames[id].last_seen = at;
  endfunction

  function void taken(int id, realtime from, realtime to);
    if (!frames.exists(id)) return;
    frames[id].taken = 1'b1;
    frames[id].taken_from = from;
    frames[id].taken_to = to;
  endfunction

  function void seen_wire(int id, int node, int port, realtime at, int bytes = 1500);
    rc_frame_rec frame;
    if (!frames.exists(id)) begin
      unknown_seen++;
      return;
    end
    frame = frames[id];
    if (frame.wire_count[node][port] == 0 || at < frame.wire_first[node][port])
      frame.wire_first[node][port] = at;
    if (frame.wire_count[node][port] == 0 || at > frame.wire_last[node][port])
      frame.wire_last[node][port] = at;
    frame.wire_count[node][port]++;
    if ((bytes + 24) * 8ns > frame.line_time) frame.line_time = (bytes + 24) * 8ns;
    if (at > frame.last_seen) frame.last_seen = at;
  endfunction

  static function int pair_of(int port);
    return (port == 4) ? 0 : (port == 5) ? 1 : port / 2;
  endfunction

  static function int link_port(int pair);
    return 4 + pair;
  endfunction

  static function bit is_redbox(mode_e mode);
    return mode == MODE_HSR_SAN || mode == MODE_HSR_PRP;
  endfunction

  static function bit is_group(bit [47:0] addr);
    return addr[40];
  endfunction

  // RULES
  // Whether a destination of a node takes the frame at all, by the node's own configuration
  function bit takes(rc_frame_rec frame, int node, int kind, rc_pair_cfg_t cfg);
    if (kind == HOST) return is_group(frame.dst) || frame.dst == cfg.addr;
    return is_redbox(cfg.mode) && cfg.enable[2] && frame.dst != cfg.addr;
  endfunction

  static function bit same_kind(mode_e one, mode_e other);
    if (one == MODE_PRP || other == MODE_PRP) return one == other;
    return 1'b1;
  endfunction

  // SPANS
  // The span of a node is the time within which it may decide anything about the current frame.
  // It runs from the frame's first copy on a receive line of the node, or from the time the
  // source took it in, to SETTLE after the frame's last copy into the node or at its host. The
  // held span goes on while a port of the node may still hold a queued copy, to the copy's
  // departure or the time by which it would have left. A node that saw no copy takes the spans
  // of the node before it on a path, or the frame's window when no path reaches it.
  realtime span_from[RC_NODES];
  realtime span_to[RC_NODES];
  realtime span_held[RC_NODES];
  realtime source_to;  // the source's spans without the copies that come back to it
  realtime source_held;
  bit span_seen[RC_NODES];
  bit walk_seen[RC_NODES];
  realtime walk_from[RC_NODES];
  realtime walk_to[RC_NODES];
  realtime walk_held[RC_NODES];

  // Port of another node whose transmit lines are the receive lines of a ring port
  static function void feeder(int node, int port, output int peer, output int peer_port);
    if (port == 0) begin
      peer = (node + RC_NODES - 1) % RC_NODES;
      peer_port = 1;
    end else if (port == 1) begin
      peer = (node + 1) % RC_NODES;
      peer_port = 0;
    end else begin
      peer = node ^ 1;
      peer_port = port;
    end
  endfunction

  function void node_span(rc_frame_rec frame, int node);
    realtime from = (node == frame.node) ? (frame.taken ? frame.taken_from : frame.sent_at) : 1.0e18;
    realtime to = frame.sent_at;
    realtime held;
    realtime owed_until[4];
    bit arrived[4];
    span_seen[node] = node == frame.node;
    walk_seen[node] = 1'b0;
    for (int port = 0; port < 4; port++) begin
      int peer;
      int peer_port;
      feeder(node, port, peer, peer_port);
      arrived[port] = frame.wire_count[peer][peer_port] > 0;
      if (!arrived[port]) continue;
      span_seen[node] = 1'b1;
      if (frame.wire_first[peer][peer_port] < from) from = frame.wire_first[peer][peer_port];
      if (frame.wire_last[peer][peer_port] + frame.line_time > to)
        to = frame.wire_last[peer][peer_port] + frame.line_time;
    end
    if (!span_seen[node]) return;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (frame.host_count[node][pair] > 0 && frame.host_last[node][pair] > to)
        to = frame.host_last[node][pair];
    end
    to += SETTLE;
    for (int port = 0; port < 4; port++) owed_until[port] = owed(frame, node, port, from, arrived);

    // The source decides a local frame within RACE of its last beat or end. Without that time
    // it may decide it until its first copy leaves.
    if (node == frame.node) begin
      source_to = frame.taken ? frame.taken_to + RACE : frame.sent_at;
      source_held = source_to;
      for (int port = 0; port < NUM_GMII; port++) begin
        realtime first_out = frame.wire_first[node][port] + frame.line_time;
        if (frame.wire_count[node][port] == 0) continue;
        if (!frame.taken && first_out > source_to) source_to = first_out;
        if (first_out > source_held) source_held = first_out;
      end
      foreach (owed_until[port]) if (owed_until[port] > source_held) source_held = owed_until[port];
      if (source_to > to) to = source_to;
    end

    held = to;
    for (int port = 0; port < NUM_GMII; port++) begin
      if (frame.wire_count[node][port] > 0 && frame.wire_last[node][port] + frame.line_time > held)
        held = frame.wire_last[node][port] + frame.line_time;
    end
    foreach (owed_until[port]) if (owed_until[port] > held) held = owed_until[port];
    span_from[node] = from;
    span_to[node]   = to;
    span_held[node] = held;
  endfunction

  // Until when a ring port may have held a copy of the frame that it never sent. At the source a
  // copy waits until a later frame of the same stream left the port. Elsewhere a copy is owed by
  // the port opposite the one it came in on, unless a copy came in on the port itself, the frame
  // was for this node alone or the pair is a PRP node, and ring copies leave a port in about the
  // order they came in.
  function realtime owed(rc_frame_rec frame, int node, int port, realtime from, bit arrived[4]);
    int pair = pair_of(port);
    rc_pair_cfg_t cfg = cfg_at(node, pair, from);
    if (frame.wire_count[node][port] > 0 || !cfg.enable[port%2]) return 0.0;
    if (node == frame.node) begin
      if (pair != frame.pair && !joined(node, from, from)) return 0.0;
      return frame.leave_by[port];
    end
    if (cfg.mode == MODE_PRP || arrived[port] || !arrived[port^1] || frame.dst == cfg.addr)
      return 0.0;
    return egress_wait(frame, node, port);
  endfunction

  // Spans of a node reached on a walk, from the node before it when it saw no copy
  function void hop_span(int node, realtime before_from, realtime before_to, realtime before_held,
                         output realtime from, output realtime to, output realtime held);
    if (span_seen[node]) begin
      from = span_from[node];
      to   = span_to[node];
      held = span_held[node];
      return;
    end
    from = before_from;
    to   = before_held;
    held = before_held;
    if (!walk_seen[node] || from < walk_from[node]) walk_from[node] = from;
    if (!walk_seen[node] || to > walk_to[node]) walk_to[node] = to;
    if (!walk_seen[node] || held > walk_held[node]) walk_held[node] = held;
    walk_seen[node] = 1'b1;
  endfunction

  // The nodes and pairs that a frame reaches on a clean path: every node on the way, the ends
  // included, is untouched over its span and passes the frame on under its configuration then.
  // A standing QuadBox sends a frame that reaches it on one ring into the other, and a QuadBox's
  // own host frame goes into both rings.
  function void reach_all(rc_frame_rec frame, output bit reach[RC_NODES][NUM_PAIRS]);
    bit entered[RC_NODES][NUM_PAIRS];
    int todo_node[$];
    int todo_pair[$];
    realtime todo_from[$];
    realtime todo_to[$];
    realtime todo_held[$];
    foreach (reach[node, pair]) begin
      reach[node][pair]   = 1'b0;
      entered[node][pair] = 1'b0;
    end
    entered[frame.node][frame.pair] = 1'b1;
    if (!enters(frame)) return;
    todo_node.push_back(frame.node);
    todo_pair.push_back(frame.pair);
    todo_from.push_back(span_from[frame.node]);
    todo_to.push_back(source_to);
    todo_held.push_back(source_held);
    if (quadbox_host_both && !frame.from_link && standing(
            frame.node, span_from[frame.node], source_to
        )) begin
      entered[frame.node][1-frame.pair] = 1'b1;
      todo_node.push_back(frame.node);
      todo_pair.push_back(1 - frame.pair);
      todo_from.push_back(span_from[frame.node]);
      todo_to.push_back(source_to);
      todo_held.push_back(source_held);
    end

    while (todo_node.size() > 0) begin
      int start = todo_node.pop_front();
      int pair = todo_pair.pop_front();
      realtime start_from = todo_from.pop_front();
      realtime start_to = todo_to.pop_front();
      realtime start_held = todo_held.pop_front();
      rc_pair_cfg_t first = cfg_at(start, pair, start_from);

      // Ring of four, both ways round from the node that sends
      if (pair == 0) begin
        for (int step = -1; step <= 1; step += 2) begin
          int at = start;
          int out_port = (step > 0) ? 1 : 0;
          realtime before_from = start_from;
          realtime before_to = start_to;
          realtime before_held = start_held;
          if (!first.enable[out_port]) continue;
          if (start == frame.node && !left_source(frame, 0, out_port)) continue;
          for (int hop = 1; hop < RC_NODES; hop++) begin
            rc_pair_cfg_t cfg;
            realtime from;
            realtime to;
            realtime held;
            at = (at + step + RC_NODES) % RC_NODES;
            hop_span(at, before_from, before_to, before_held, from, to, held);
            cfg = cfg_at(at, 0, from);
            if (touched(at, 0, from, to, held) || !cfg.enable[out_port^1]) break;
            if (cfg.addr == frame.src) break;
            reach[at][0] = 1'b1;
            if (cfg.mode == MODE_PRP || frame.dst == cfg.addr) break;
            if (standing(at, from, to) && !entered[at][1]) begin
              entered[at][1] = 1'b1;
              todo_node.push_back(at);
              todo_pair.push_back(1);
              todo_from.push_back(from);
              todo_to.push_back(to);
              todo_held.push_back(held);
            end
            if (!cfg.enable[out_port]) break;
            before_from = from;
            before_to   = to;
            before_held = held;
          end
        end
      end else begin
        // Network of two: the other node, over either cable
        int peer = start ^ 1;
        realtime from;
        realtime to;
        realtime held;
        rc_pair_cfg_t cfg;
        bit cable_ok = 1'b0;
        hop_span(peer, start_from, start_to, start_held, from, to, held);
        cfg = cfg_at(peer, 1, from);
        if (touched(peer, 1, from, to, held) || !same_kind(first.mode, cfg.mode)) continue;
        for (int role = 0; role < 2; role++) begin
          if (first.enable[role] && cfg.enable[role] &&
              (start != frame.node || left_source(frame, 1, role)))
            cable_ok = 1'b1;
        end
        if (!cable_ok) continue;
        if (cfg.addr == frame.src) continue;
        reach[peer][1] = 1'b1;
        if (cfg.mode != MODE_PRP && frame.dst != cfg.addr && standing(peer, from, to) &&
            !entered[peer][0]) begin
          entered[peer][0] = 1'b1;
          todo_node.push_back(peer);
          todo_pair.push_back(0);
          todo_from.push_back(from);
          todo_to.push_back(to);
          todo_held.push_back(held);
        end
      end
    end
  endfunction

  // A SAN frame enters only through the interlink of a RedBox that has it in service.
  function bit enters(rc_frame_rec frame);
    rc_pair_cfg_t cfg = cfg_at(frame.node, frame.pair, span_from[frame.node]);
    return !frame.from_link || (is_redbox(cfg.mode) && cfg.enable[2]);
  endfunction

  function int expect_at(rc_frame_rec frame, int node, int pair, int kind, realtime from,
                         realtime to, bit reach[RC_NODES][NUM_PAIRS]);
    rc_pair_cfg_t cfg = cfg_at(node, pair, span_from[node]);
    bit source_clean = !touched(frame.node, frame.pair, span_from[frame.node], source_to, source_held);
    bit box = standing(node, span_from[node], span_to[node]);
    bit reached = reach[node][pair];
    if (!takes(frame, node, kind, cfg) || (!enters(frame) && source_clean)) return EXPECT_NONE;

    // The host of a standing QuadBox takes a frame once from either ring.
    if (kind == HOST && box) reached = reach[node][0] || reach[node][1];
    if (node == frame.node && (pair == frame.pair || box)) begin
      // A host frame never comes back to its own host, and an interlink frame never goes back
      // out of its interlink. The other local copy needs no path. The test takes a new source
      // address only when its change is done, so a host frame sent in between is not the node's
      // own when it comes back.
      if ((kind == HOST) != frame.from_link) return frame.src == cfg_at(
          frame.node, frame.pair, frame.sent_at
      ).addr ? EXPECT_NONE : EXPECT_ANY;
      return EXPECT_ONE;
    end
    if (source_clean && reached) return EXPECT_ONE;
    if (!reachable_networks(network_of(frame.node, frame.pair), from, to) [network_of(node, pair)])
      return EXPECT_NONE;
    return EXPECT_ANY;
  endfunction

  // A frame is in the network from its send time until a little after its last sighting on any
  // wire or host port. A frame seen nowhere gets a long window, because it may have waited in a
  // queue of its source node.
  function realtime window_end(rc_frame_rec frame);
    if (frame.last_seen == frame.sent_at) return frame.sent_at + UNSEEN_WINDOW;
    if (frame.last_seen + AFTER_SEEN < frame.sent_at + MIN_WINDOW)
      return frame.sent_at + MIN_WINDOW;
    return frame.last_seen + AFTER_SEEN;
  endfunction

  // Copies of host and interlink frames are local traffic, which waits behind every ring copy
  // and leaves each port in the order it was queued. A copy that never left a port of its source
  // may still have been queued there until a later frame of the same stream left that port, and
  // a change of the source's pair up to then may have flushed it.
  function void bound_departures();
    realtime next_out[RC_NODES][2][NUM_GMII];
    int id;
    foreach (next_out[node, link, port]) next_out[node][link][port] = 1.0e18;
    if (!frames.last(id)) return;
    do begin
      rc_frame_rec frame = frames[id];
      for (int port = 0; port < NUM_GMII; port++) begin
        frame.leave_by[port] = next_out[frame.node][frame.from_link][port];
        if (frame.wire_count[frame.node][port] > 0 &&
            frame.wire_first[frame.node][port] < next_out[frame.node][frame.from_link][port])
          next_out[frame.node][frame.from_link][port] = frame.wire_first[frame.node][port];
      end
    end while (frames.prev(id));
  endfunction

  // First copy on the receive lines of any ring port of a node, from the fixed cabling
  function realtime arrival(rc_frame_rec frame, int node);
    realtime first = 1.0e18;
    for (int port = 0; port < 4; port++) begin
      int peer;
      int peer_port;
      feeder(node, port, peer, peer_port);
      if (frame.wire_count[peer][peer_port] > 0 && frame.wire_first[peer][peer_port] < first)
        first = frame.wire_first[peer][peer_port];
    end
    return first;
  endfunction

  // Ring copies to a port are decided at their header or end and leave in about that order. An
  // interlink gets every frame of its ring and runs near its line rate, so a copy can wait there
  // long after its last sighting elsewhere.
  function void bound_egress();
    for (int node = 0; node < RC_NODES; node++) begin
      for (int port = 0; port < NUM_GMII; port++) begin
        realtime arrived[$];
        realtime left[$];
        int order[$];
        realtime earliest = 1.0e18;
        foreach (frames[id]) begin
          rc_frame_rec frame = frames[id];
          realtime at;
          if (frame.node == node || frame.wire_count[node][port] == 0) continue;
          at = arrival(frame, node);
          if (at >= 1.0e18) continue;
          arrived.push_back(at);
          left.push_back(frame.wire_first[node][port]);
        end
        foreach (arrived[i]) order.push_back(i);
        order.sort(i) with (arrived[i]);
        out_arrived[node][port].delete();
        out_left_by[node][port].delete();
        foreach (order[i]) begin
          out_arrived[node][port].push_back(arrived[order[i]]);
          out_left_by[node][port].push_back(0.0);
        end
        for (int i = order.size() - 1; i >= 0; i--) begin
          if (left[order[i]] < earliest) earliest = left[order[i]];
          out_left_by[node][port][i] = earliest;
        end
      end
    end
  endfunction

  // Until when a ring copy that never left a port of another node may have waited there: until
  // a ring copy that reached the node more than one longest frame later left that port
  function realtime egress_wait(rc_frame_rec frame, int node, int port);
    realtime after = arrival(frame, node) + LONGEST_FRAME;
    int low = 0;
    int high = out_arrived[node][port].size();
    if (after >= 1.0e18) return 0.0;
    while (low < high) begin
      int middle = (low + high) / 2;
      if (out_arrived[node][port][middle] > after) high = middle;
      else low = middle + 1;
    end
    if (low == out_arrived[node][port].size()) return 1.0e18;
    return out_left_by[node][port][low];
  endfunction

  // Until when a copy that never left an interlink may have waited there
  function realtime link_wait(rc_frame_rec frame, int node, int pair, bit own_link, realtime to);
    realtime limit = to;
    if (own_link) begin
      if (frame.sent_at + UNSEEN_WINDOW > limit) limit = frame.sent_at + UNSEEN_WINDOW;
      if (frame.leave_by[link_port(pair)] > limit) limit = frame.leave_by[link_port(pair)];
    end else if (node != frame.node) begin
      realtime held = egress_wait(frame, node, link_port(pair));
      if (held > limit) limit = held;
    end
    return limit;
  endfunction

  // Whether the copy into a ring port of the source left it, or the source stayed untouched for
  // as long as the copy may have waited there, which its span covers
  function bit left_source(rc_frame_rec frame, int pair, int role);
    int port = 2 * pair + role;
    if (frame.wire_count[frame.node][port] > 0) return 1'b1;
    return !touched(frame.node, pair, span_from[frame.node], source_to, source_held);
  endfunction

  function void fail(string message, int max_report);
    if (failures.size() < max_report) failures.push_back(message);
  endfunction

  function void check(int max_report = 40);
    bound_departures();
    bound_egress();
    foreach (frames[id]) begin
      rc_frame_rec frame = frames[id];
      realtime from = frame.sent_at;
      realtime to = window_end(frame);
      bit any_checked = 1'b0;
      bit [2:0] nets = reachable_networks(network_of(frame.node, frame.pair), from, to);
      bit changing = quadbox_changing(from, to);
      bit reach[RC_NODES][NUM_PAIRS];

      // Spans of the nodes, then the paths, which give the spans of nodes that saw no copy
      for (int node = 0; node < RC_NODES; node++) node_span(frame, node);
      reach_all(frame, reach);
      for (int node = 0; node < RC_NODES; node++) begin
        if (span_seen[node]) continue;
        span_from[node] = walk_seen[node] ? walk_from[node] : from;
        span_to[node]   = walk_seen[node] ? walk_to[node] : to;
        span_held[node] = walk_seen[node] ? walk_held[node] : to;
      end

      for (int node = 0; node < RC_NODES; node++) begin
        realtime node_from = span_from[node];
        realtime node_to = span_to[node];
        bit box = standing(node, node_from, node_to);
        for (int pair = 0; pair < NUM_PAIRS; pair++) begin
          for (int kind = HOST; kind <= LINK; kind++) begin
            int count = (kind == HOST) ? frame.host_count[node][pair] :
                frame.wire_count[node][link_port(
                pair
            )];
            // A host frame's copy to its own interlink is a local copy queued behind every ring
            // copy of that interlink, so it can still wait there after its ring copies have left.
            bit own_link = kind == LINK && node == frame.node && pair == frame.pair
                && !frame.from_link;
            bit owed_link = kind == LINK && count == 0 && takes(
                frame, node, LINK, cfg_at(node, pair, node_from)
            );
            realtime to_dest = owed_link ? link_wait(
                frame, node, pair, own_link, span_held[node]
            ) : span_held[node];
            bit split = mixed(frame, node, pair, node_from, node_to);
            bit pair_touched = split || touched(node, pair, node_from, node_to, to_dest);
            string where = $sformatf(
                "frame %0d (n%0d pair %0d %s to %012x, sent at %0.1f ns): %s of n%0d pair %0d",
                id,
                frame.node,
                frame.pair,
                frame.from_link ? "interlink" : "host",
                frame.dst,
                frame.sent_at,
                kind == HOST ? "host" : "interlink",
                node,
                pair
            );
            int expected;

            // The host of a standing QuadBox is one destination for both rings.
            if (box && kind == HOST) begin
              if (pair == 1) continue;
              count += frame.host_count[node][1];
              where = {where, " (QuadBox)"};
            end
            if (!nets[network_of(node, pair)]) begin
              if (count != 0) begin
                stray++;
                fail($sformatf("%s got %0d copies of a frame of the other pair", where, count),
                     max_report);
              end
              continue;
            end
            if (pair_touched) begin
              if (count > 1 && (split || renumbered(node, pair, node_from, node_to)))
                touched_twice++;
              else if (count > 1) begin
                duplicated++;
                fail($sformatf("%s got %0d copies while only a port of it was changed", where, count
                     ), max_report);
              end
              if (takes(
                      frame, node, kind, cfg_at(node, pair, node_from)
                  ) || takes(
                      frame, node, kind, cfg_at(node, pair, to_dest)
                  )) begin
                loose++;
                loose_here++;
              end
              continue;
            end
            if (count > 1) begin
              duplicated++;
              fail($sformatf("%s got %0d copies (span %0.1f to %0.1f ns)", where, count, node_from,
                             node_to), max_report);
              continue;
            end
            expected = expect_at(frame, node, pair, kind, from, to, reach);
            if (expected == EXPECT_NONE && count != 0) begin
              stray++;
              fail($sformatf("%s got a copy it must not get (span %0.1f to %0.1f ns)", where,
                             node_from, node_to), max_report);
            end else if (expected == EXPECT_ONE) begin
              checked++;
              any_checked = 1'b1;
              if (count == 0) begin
                lost++;
                fail($sformatf("%s got no copy (span %0.1f to %0.1f ns)", where, node_from, to_dest
                     ), max_report);
              end else arrived++;
            end else if (expected == EXPECT_ANY) begin
              loose++;
              if (touched(frame.node, frame.pair, span_from[frame.node], source_to, source_held))
                loose_source++;
            end
          end
        end
      end

      // Never twice out of one GMII port of an untouched pair
      for (int node = 0; node < RC_NODES; node++) begin
        for (int port = 0; port < NUM_GMII; port++) begin
          int count = frame.wire_count[node][port];
          if (count <= 1 || renumbered(node, pair_of(port), span_from[node], span_to[node]))
            continue;
          if (pair_of(port) != frame.pair && changing) continue;
          if (port < 4) begin
            duplicated++;
            fail($sformatf(
                 "frame %0d (n%0d pair %0d, sent at %0.1f ns) left n%0d port %0d %0d times",
                 id,
                 frame.node,
                 frame.pair,
                 frame.sent_at,
                 node,
                 port,
                 count
                 ), max_report);
          end
        end
      end
      if (any_checked) frames_checked++;
    end
  endfunction
endclass
