// Delivery model of the reconfiguration run: every frame against the configuration timeline.
// API
//   rc = new()
//   rc.set_config(node, pair, cfg, at)     configuration of a node's pair from `at` on
//   rc.touch(node, pair, from, to, new_epoch)  the node's pair was being changed within
//                                          [from, to], with a new mode or node address
//   rc.rings_joined(node, at)              the rings of the node are joined from `at` on
//   rc.rings_parted(node, at)              and apart again from `at` on
//   rc.sent(id, node, pair, from_link, dst, at)
//   rc.seen_host(id, node, port, at)       frame on m_axis of node, received on port
//   rc.seen_wire(id, node, port, at)       good copy on the transmit lines of a GMII port
//   rc.check(max_report)                   fills checked, lost, duplicated and the other counts
// Pair 0 of the four nodes is a ring (port 1 of node k to port 0 of node k + 1). Pair 1 forms
// two networks of two nodes, {0, 1} and {2, 3}, cabled port 2 to port 2 and port 3 to port 3,
// which run as an HSR ring of two or as a PRP pair. A node's pair is touched while it is being
// changed. The rules for what each frame must do are in the verification document, section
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
  realtime        sent_at;
  realtime        last_seen;
  int             host_count[RC_NODES][NUM_PAIRS];
  int             wire_count[RC_NODES][ NUM_GMII];
endclass

class rsp_model_reconfig;
  localparam realtime AFTER_SEEN = 2us;  // window end after the last sighting of a frame
  localparam realtime MIN_WINDOW = 5us;
  localparam realtime UNSEEN_WINDOW = 30us;  // window of a frame seen nowhere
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
  realtime joined_from[RC_NODES][$];
  realtime joined_to[RC_NODES][$];
  rc_frame_rec frames[int];
  int unknown_seen;
  int seen_errored;

  // RESULTS
  int checked;  // (frame, destination) pairs that had to arrive once
  int arrived;
  int lost;
  int duplicated;  // at an untouched destination or port
  int stray;  // arrived where the rules send it nowhere
  int loose;  // destinations that may take the frame, left open by a change
  int touched_twice;  // more than one copy at a touched destination
  int frames_checked;  // frames with at least one destination that had to arrive
  string failures[$];

  // CONFIGURATION TIMELINE
  function void set_config(int node, int pair, rc_pair_cfg_t cfg, realtime at);
    cfg_list[node][pair].push_back(cfg);
    cfg_from[node][pair].push_back(at);
  endfunction

  function void touch(int node, int pair, realtime from, realtime to, bit new_epoch);
    touch_from[node][pair].push_back(from);
    touch_to[node][pair].push_back(to);
    touch_epoch[node][pair].push_back(new_epoch);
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

  // Both pairs of a QuadBox count as touched while its rings are joined.
  function bit touched(int node, int pair, realtime from, realtime to);
    foreach (touch_from[node][pair][i]) begin
      if (touch_from[node][pair][i] <= to && touch_to[node][pair][i] >= from) return 1'b1;
    end
    return joined(node, from, to);
  endfunction

  // Only a change of mode, node address or QuadBox membership starts a new epoch, after which
  // the duplicate table may let a frame through once more. A port taken out or put back does not.
  function bit renumbered(int node, int pair, realtime from, realtime to);
    foreach (touch_from[node][pair][i]) begin
      if (touch_epoch[node][pair][i] && touch_from[node][pair][i] <= to &&
          touch_to[node][pair][i] >= from)
        return 1'b1;
    end
    return joined(node, from, to);
  endfunction

  function bit joined(int node, realtime from, realtime to);
    foreach (joined_from[node][i]) begin
      if (joined_from[node][i] <= to && joined_to[node][i] >= from) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A QuadBox joins both pairs of its node, so its frames may show up on the other pair.
  function bit quadbox_within(realtime from, realtime to);
    for (int node = 0; node < RC_NODES; node++) begin
      if (joined(node, from, to)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // FRAMES
  function void sent(int id, int node, int pair, bit from_link, bit [47:0] dst, realtime at);
    rc_frame_rec frame = new();
    frame.id = id;
    frame.node = node;
    frame.pair = pair;
    frame.from_link = from_link;
    frame.dst = dst;
    frame.sent_at = at;
    frame.last_seen = at;
    frames[id] = frame;
  endfunction

  function void seen_host(int id, int node, int port, realtime at);
    if (!frames.exists(id)) begin
      unknown_seen++;
      return;
    end
    frames[id].host_count[node][pair_of(port)]++;
    if (at > frames[id].last_seen) frames[id].last_seen = at;
  endfunction

  function void seen_wire(int id, int node, int port, realtime at);
    if (!frames.exists(id)) begin
      unknown_seen++;
      return;
    end
    frames[id].wire_count[node][port]++;
    if (at > frames[id].last_seen) frames[id].last_seen = at;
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

  // A path from the source to `node` whose every node, the ends included, stays untouched and
  // passes the frame on under its configuration at the send time.
  function bit clean_path(rc_frame_rec frame, int node, realtime from, realtime to);
    rc_pair_cfg_t source = cfg_at(frame.node, frame.pair, frame.sent_at);
    if (frame.pair == 1) begin
      rc_pair_cfg_t peer = cfg_at(node, 1, frame.sent_at);
      if (node != (frame.node ^ 1) || peer.mode != source.mode) return 1'b0;
      return (source.enable[0] && peer.enable[0]) || (source.enable[1] && peer.enable[1]);
    end
    for (int step = -1; step <= 1; step += 2) begin
      int at = frame.node;
      int out_port = (step > 0) ? 1 : 0;
      rc_pair_cfg_t cfg = source;
      if (!cfg.enable[out_port]) continue;
      for (int hop = 1; hop < RC_NODES; hop++) begin
        at  = (at + step + RC_NODES) % RC_NODES;
        cfg = cfg_at(at, 0, frame.sent_at);
        if (touched(at, 0, from, to)) break;
        if (!cfg.enable[out_port^1]) break;
        if (at == node) return 1'b1;
        if (cfg.mode == MODE_PRP || frame.dst == cfg.addr || !cfg.enable[out_port]) break;
      end
    end
    return 1'b0;
  endfunction

  function int expect_at(rc_frame_rec frame, int node, int kind, realtime from, realtime to);
    rc_pair_cfg_t cfg = cfg_at(node, frame.pair, frame.sent_at);
    bit source_clean = !touched(frame.node, frame.pair, from, to);
    if (!takes(frame, node, kind, cfg)) return EXPECT_NONE;
    if (node == frame.node) begin
      // A host frame never comes back to its own host, and an interlink frame never goes back
      // out of its interlink. The other local copy needs no path.
      if ((kind == HOST) != frame.from_link) return EXPECT_NONE;
      return EXPECT_ONE;
    end
    if (!source_clean) return EXPECT_ANY;
    return clean_path(frame, node, from, to) ? EXPECT_ONE : EXPECT_ANY;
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

  function void fail(string message, int max_report);
    if (failures.size() < max_report) failures.push_back(message);
  endfunction

  function void check(int max_report = 40);
    foreach (frames[id]) begin
      rc_frame_rec frame = frames[id];
      realtime from = frame.sent_at;
      realtime to = window_end(frame);
      bit any_checked = 1'b0;
      bit bridged = quadbox_within(from, to);
      for (int node = 0; node < RC_NODES; node++) begin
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
            realtime to_dest = (own_link && count == 0 && frame.sent_at + UNSEEN_WINDOW > to) ?
                frame.sent_at + UNSEEN_WINDOW : to;
            bit pair_touched = touched(node, pair, from, to_dest);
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
            if (pair != frame.pair) begin
              if (count != 0 && !bridged) begin
                stray++;
                fail($sformatf("%s got %0d copies of a frame of the other pair", where, count),
                     max_report);
              end else if (count > 1 && !pair_touched) begin
                duplicated++;
                fail($sformatf("%s got %0d copies through a QuadBox", where, count), max_report);
              end
              continue;
            end
            if (pair_touched) begin
              if (count > 1 && renumbered(node, pair, from, to)) touched_twice++;
              else if (count > 1) begin
                duplicated++;
                fail($sformatf("%s got %0d copies while only a port of it was changed", where, count
                     ), max_report);
              end
              if (takes(
                      frame, node, kind, cfg_at(node, pair, from)
                  ) || takes(
                      frame, node, kind, cfg_at(node, pair, to)
                  ))
                loose++;
              continue;
            end
            if (count > 1) begin
              duplicated++;
              fail($sformatf("%s got %0d copies", where, count), max_report);
              continue;
            end
            expected = expect_at(frame, node, kind, from, to);
            if (expected == EXPECT_NONE && count != 0) begin
              stray++;
              fail($sformatf("%s got a copy it must not get", where), max_report);
            end else if (expected == EXPECT_ONE) begin
              checked++;
              any_checked = 1'b1;
              if (count == 0) begin
                lost++;
                fail($sformatf("%s got no copy (window to %0.1f ns)", where, to), max_report);
              end else arrived++;
            end else if (expected == EXPECT_ANY) loose++;
          end
        end
      end

      // Never twice out of one GMII port of an untouched pair
      for (int node = 0; node < RC_NODES; node++) begin
        for (int port = 0; port < NUM_GMII; port++) begin
          int count = frame.wire_count[node][port];
          if (count <= 1 || renumbered(node, pair_of(port), from, to)) continue;
          if (pair_of(port) != frame.pair && bridged) continue;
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
