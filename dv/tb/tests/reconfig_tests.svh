// RECONFIGURATION UNDER LOAD

localparam bit [15:0] RC_MAGIC = 16'h5243;
localparam realtime RC_GUARD = 1us;  // after a commit is done, before the next change of the pair
localparam realtime RC_RACE = 400ns;  // from an SFD to its first word at the classifier, at most
localparam int RC_GROUP_PCT = 85;
localparam int RC_SAN_PCT = 80;  // share of a RedBox's traffic that comes from its interlink
localparam int RC_TO_REDBOX_PCT = 50;  // ring frames sent to another node's RedBox, if there is one
localparam int RC_MID_FRAME_PCT = 35;  // commits placed inside a frame on purpose
localparam realtime RC_BRIDGE_SETTLE = 5us;

rsp_model_pkg::rsp_model_reconfig rc_model;
rsp_model_pkg::rc_pair_cfg_t rc_now[4][NUM_PAIRS];
bit rc_busy[4][NUM_PAIRS];
semaphore rc_apb_lock[4];
bit rc_stop;
bit rc_quadbox;
bit rc_xg;  // port 4 of every node on its XGMII
bit rc_bridge[4];  // rings joined at the node, or about to be
int rc_target;
realtime rc_last_start;  // no change starts after this time, with +reconfig_stop_us
int rc_started;
int rc_done;
int rc_mid_frame;
int rc_next_id;
bit rc_ring_ended;
int rc_ring_out_node;  // node with a ring port of pair 0 out of service, or -1
int rc_pair_out_node[2];  // the same per network of pair 1
int rc_kinds[string];
realtime rc_offered[NUM_PAIRS];  // line time of the frames sent on each pair

function automatic bit [47:0] rc_addr(int node, int pair, bit alternate);
  return 48'h0015_4E00_0010 + 48'(pair * 16 + node) + (alternate ? 48'h80 : 48'h0);
endfunction

function automatic bit [47:0] rc_proxy_addr(int node, int index);
  return 48'h0200_5A00_0000 + 48'(node * 16 + index);
endfunction

function automatic int rc_port(int pair, int role);
  return (role == 2) ? 4 + pair : 2 * pair + role;
endfunction

function automatic bit [31:0] rc_port_ctrl(int node, int pair, int role,
                                           rsp_model_pkg::rc_pair_cfg_t cfg);
  bit [31:0] ctrl = port_ctrl(cfg.mode, 1'b1, role == 1, (role == 2) ? 3'(node + 1) : 3'd0);
  if (!cfg.enable[role]) ctrl &= ~CTRL_ENABLE;
  return ctrl;
endfunction

// APB
task automatic rc_write(int node, bit [15:0] addr, bit [31:0] data);
  rc_apb_lock[node].get();
  rsp_tb_env::apb(node).write_ok(addr, data);
  rc_apb_lock[node].put();
endtask

task automatic rc_read(int node, bit [15:0] addr, output bit [31:0] data);
  rc_apb_lock[node].get();
  rsp_tb_env::apb(node).read_ok(addr, data);
  rc_apb_lock[node].put();
endtask

// Some commits wait for a frame to start on a ring port of the pair and land 100 to 500 ns
// into it, which is inside every frame of the run.
task automatic rc_land_in_frame(int node, int pair);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, rc_port(pair, $urandom_range(1)));
  realtime limit = $realtime + 20us;
  while (phy.vif.line_dv === 1'b1 && $realtime < limit) #8ns;
  while (phy.vif.line_dv !== 1'b1 && $realtime < limit) #8ns;
  #($urandom_range(500, 100) * 1ns);
endtask

// Time by which every port of `mask` has taken its new set. A port takes it at its first ingress
// frame boundary after the COMMIT write, so a frame on its receive lines that starts before the
// write has ended, or up to RC_RACE after, may hold the old set to the frame's end. The lines
// are left to go idle first, since the monitor records a frame at its end.
task automatic rc_adopted(int node, bit [6:0] mask, realtime written, realtime written_end,
                          output realtime adopted);
  realtime limit = written_end + RC_RACE;
  if ($realtime < limit) #(limit - $realtime);
  adopted = limit;
  for (int port = 0; port < NUM_GMII; port++) begin
    rsp_gmii_phy gmii = rsp_tb_env::phy(node, port);
    rsp_phy phy = rsp_tb_env::port(node, port);
    realtime give_up = $realtime + 15us;
    if (!mask[port]) continue;
    if (phy == gmii) while (gmii.vif.line_dv === 1'b1 && $realtime < give_up) #8ns;
    else while (phy.sending && $realtime < give_up) #1ns;
    for (int i = phy.delivered.size() - 1; i >= 0; i--) begin
      rsp_frame frame = phy.delivered[i];
      realtime ends = frame.sfd_time + (frame.data.size() + FCS_BYTES) * phy.byte_time * 1ns;
      if (ends <= written) break;
      if (frame.sfd_time <= limit && ends + RC_RACE > adopted) adopted = ends + RC_RACE;
    end
  end
endtask

// Shadow writes of the pairs in `pairs`, one COMMIT write for all their ports, then COMMIT and
// the domains' rounds polled until all are done
task automatic rc_commit_pairs(int node, bit [1:0] pairs, rsp_model_pkg::rc_pair_cfg_t cfgs[2],
                               bit mid_frame, output realtime written, output realtime adopted);
  bit [6:0] mask = 0;
  bit [31:0] pending;
  bit [31:0] domain;
  bit [1:0] rounds;
  realtime written_end;
  longint start = rsp_tb_env::node(node).cycle_count;
  bit in_frame = 1'b0;
  int first = pairs[0] ? 0 : 1;
  for (int pair = 0; pair < NUM_PAIRS; pair++) begin
    if (!pairs[pair]) continue;
    for (int role = 0; role < 3; role++) begin
      int port = rc_port(pair, role);
      mask[port] = 1'b1;
      rc_write(node, port_reg(port, REG_PORT_CTRL), rc_port_ctrl(node, pair, role, cfgs[pair]));
      rc_write(node, port_reg(port, REG_NODE_ADDR_HI), {16'h0, cfgs[pair].addr[47:32]});
      rc_write(node, port_reg(port, REG_NODE_ADDR_LO), cfgs[pair].addr[31:0]);
    end
  end
  if (mid_frame) rc_land_in_frame(node, first);
  written = $realtime;
  rc_write(node, REG_COMMIT, {25'h0, mask});
  written_end = $realtime;
  for (int pair = 0; pair < NUM_PAIRS; pair++) begin
    if (!pairs[pair]) continue;
    in_frame |= rsp_tb_env::phy(
        node, rc_port(pair, 0)
    ).vif.line_dv === 1'b1 || rsp_tb_env::phy(
        node, rc_port(pair, 1)
    ).vif.line_dv === 1'b1;
  end
  if (mid_frame && in_frame) rc_mid_frame++;
  do begin
    rc_read(node, REG_COMMIT, pending);
    rc_read(node, REG_DOMAIN, domain);
    rounds = domain[17:16] & pairs;
  end while (((pending[6:0] & mask) != 0 || rounds != 0) && rsp_tb_env::node(
      node
  ).cycle_count - start < 200_000);
  rsp_tb_env::check((pending[6:0] & mask) == 0 && rounds == 0, $sformatf(
                    "n%0d: commit of 0x%02x not done after 200,000 cycles (COMMIT 0x%02x, DOMAIN 0x%05x)",
                    node,
                    mask,
                    pending[6:0],
                    domain
                    ));
  rc_adopted(node, mask, written, written_end, adopted);
endtask

task automatic rc_commit(int node, int pair, rsp_model_pkg::rc_pair_cfg_t cfg, bit mid_frame,
                         output realtime written, output realtime adopted);
  rsp_model_pkg::rc_pair_cfg_t cfgs[2];
  cfgs[pair] = cfg;
  rc_commit_pairs(node, 2'(1 << pair), cfgs, mid_frame, written, adopted);
endtask

// One change of one or two nodes of a pair. The nodes count as touched from the start of the
// first COMMIT write until every port named has taken its new set, so a network of two stays
// touched while its nodes are in different modes. Both nodes commit at once to keep that time
// short, and only the first waits for a frame to land in. Shadow writes change nothing that
// forwarding sees.
task automatic rc_apply(int nodes[$], int pair, rsp_model_pkg::rc_pair_cfg_t cfgs[$], string kind);
  realtime from = 1.0e18;
  realtime to = 0.0;
  realtime written[2];
  realtime adopted[2];
  bit mid_frame = $urandom_range(99) < RC_MID_FRAME_PCT;
  foreach (nodes[i]) rc_busy[nodes[i]][pair] = 1'b1;
  fork
    begin : commit_all
      for (int i = 0; i < nodes.size(); i++) begin
        automatic int index = i;
        fork
          rc_commit(nodes[index], pair, cfgs[index], mid_frame && index == 0, written[index],
                    adopted[index]);
        join_none
      end
      wait fork;
    end
  join
  foreach (nodes[i]) begin
    if (written[i] < from) from = written[i];
    if (adopted[i] > to) to = adopted[i];
  end
  foreach (nodes[i]) begin
    rc_model.touch(
        nodes[i], pair, from, to,
        cfgs[i].mode != rc_now[nodes[i]][pair].mode || cfgs[i].addr != rc_now[nodes[i]][pair].addr,
        (rc_now[nodes[i]][pair].enable & ~cfgs[i].enable) != 0);
    rc_model.set_config(nodes[i], pair, cfgs[i], to);
    rc_now[nodes[i]][pair] = cfgs[i];
  end
  #(RC_GUARD);
  foreach (nodes[i]) rc_busy[nodes[i]][pair] = 1'b0;
  rc_done++;
  if (!rc_kinds.exists(kind)) rc_kinds[kind] = 0;
  rc_kinds[kind]++;
  rsp_tb_env::note($sformatf(
                   "change %0d: %s, pair %0d of node %p, %0.1f to %0.1f ns%s",
                   rc_done,
                   kind,
                   pair,
                   nodes,
                   from,
                   to,
                   mid_frame ? ", commit inside a frame" : ""
                   ));
endtask

function automatic bit rc_take_turn();
  if (rc_started >= rc_target || $realtime > rc_last_start) return 1'b0;
  rc_started++;
  return 1'b1;
endfunction

// CHANGES ON THE RING OF FOUR (PAIR 0)
// A port taken out is put back by the next change of the loop, so the ring is seldom broken.
task automatic rc_ring_change();
  int node = (rc_ring_out_node >= 0) ? rc_ring_out_node : $urandom_range(3);
  rsp_model_pkg::rc_pair_cfg_t cfg = rc_now[node][0];
  int pick = (rc_ring_out_node >= 0) ? 99 : $urandom_range(99);
  string kind;
  if (cfg.mode == MODE_QUADBOX || (rc_quadbox && rc_ring_out_node < 0 && $urandom_range(
          99
      ) < 40)) begin
    rc_quadbox_change(node);
    return;
  end
  if (pick < 45) begin
    if (cfg.mode == MODE_HSR) begin
      cfg.mode = $urandom_range(1) ? MODE_HSR_SAN : MODE_HSR_PRP;
      kind = (cfg.mode == MODE_HSR_SAN) ? "HSR-SAN RedBox given" : "HSR-PRP RedBox given";
    end else if ($urandom_range(2) == 0) begin
      cfg.mode = (cfg.mode == MODE_HSR_SAN) ? MODE_HSR_PRP : MODE_HSR_SAN;
      kind = "RedBox kind swapped";
    end else begin
      cfg.mode = MODE_HSR;
      kind = "RedBox taken";
    end
  end else if (pick < 70) begin
    cfg.addr = rc_addr(node, 0, cfg.addr == rc_addr(node, 0, 1'b0));
    kind = "node address changed";
  end else begin
    if (rc_ring_out_node == node) begin
      cfg.enable = 3'b111;
      rc_ring_out_node = -1;
      kind = "port put back";
    end else begin
      cfg.enable[$urandom_range(2)] = 1'b0;
      rc_ring_out_node = node;
      kind = "port taken out";
    end
  end
  rc_apply('{node}, 0, '{cfg}, kind);
endtask

// CHANGES ON A NETWORK OF TWO (PAIR 1)
task automatic rc_pair_change(int network);
  int out = rc_pair_out_node[network];
  int node = (out >= 0) ? out : 2 * network + $urandom_range(1);
  rsp_model_pkg::rc_pair_cfg_t cfg = rc_now[node][1];
  int pick = (out >= 0) ? 99 : $urandom_range(99);
  if (pick < 45) begin
    rsp_model_pkg::rc_pair_cfg_t one = rc_now[node][1];
    rsp_model_pkg::rc_pair_cfg_t other = rc_now[node^1][1];
    mode_e mode = (one.mode == MODE_HSR) ? MODE_PRP : MODE_HSR;
    one.mode   = mode;
    other.mode = mode;
    rc_apply('{node, node ^ 1}, 1, '{one, other},
             mode == MODE_PRP ? "ring of two turned into a PRP pair" :
                                "PRP pair turned into a ring of two");
  end else if (pick < 70) begin
    cfg.addr = rc_addr(node, 1, cfg.addr == rc_addr(node, 1, 1'b0));
    rc_apply('{node}, 1, '{cfg}, "node address changed");
  end else if (rc_pair_out_node[network] == node) begin
    cfg.enable = 3'b111;
    rc_pair_out_node[network] = -1;
    rc_apply('{node}, 1, '{cfg}, "port put back");
  end else begin
    cfg.enable[$urandom_range(1)] = 1'b0;
    rc_pair_out_node[network] = node;
    rc_apply('{node}, 1, '{cfg}, "port taken out");
  end
endtask

// QUADBOX
// Only with +reconfig_quadbox=1. Both pairs of a node that is an HSR node on a ring of two
// become a QuadBox in one commit, or a QuadBox goes back to HSR on both pairs. The change holds
// the lock of the node's network of two, so nothing else changes the node meanwhile.
semaphore rc_network_lock[3];

task automatic rc_quadbox_change(int node);
  int network = 1 + node / 2;
  rsp_model_pkg::rc_pair_cfg_t ring;
  rsp_model_pkg::rc_pair_cfg_t pair;
  bit give;

  // Read pair 1 only under the lock, because a change of the network of two may be under way.
  rc_network_lock[network].get();
  ring = rc_now[node][0];
  pair = rc_now[node][1];
  give = ring.mode != MODE_QUADBOX;
  if (give && (ring.mode != MODE_HSR || pair.mode != MODE_HSR || rc_now[node^1][1].mode != MODE_HSR
               || ring.enable != 3'b111 || pair.enable != 3'b111)) begin
    rc_network_lock[network].put();
    ring.addr = rc_addr(node, 0, ring.addr == rc_addr(node, 0, 1'b0));
    rc_apply('{node}, 0, '{ring}, "node address changed");
    return;
  end
  ring.mode = give ? MODE_QUADBOX : MODE_HSR;
  pair.mode = ring.mode;
  pair.addr = ring.addr;
  begin
    realtime from;
    realtime to;
    rsp_model_pkg::rc_pair_cfg_t cfgs[2] = '{ring, pair};

    // Lower the offered load before the rings join, so that the frames queued at the old rate
    // have left when each ring starts to carry the other's.
    if (give) begin
      rc_bridge[node] = 1'b1;
      #(RC_BRIDGE_SETTLE);
    end
    rc_busy[node][0] = 1'b1;
    rc_busy[node][1] = 1'b1;
    rc_commit_pairs(node, 2'b11, cfgs, $urandom_range(99) < RC_MID_FRAME_PCT, from, to);
    if (give) rc_model.rings_joined(node, from);
    else rc_model.rings_parted(node, to);
    for (int p = 0; p < NUM_PAIRS; p++) begin
      rc_model.touch(node, p, from, to, 1'b1, 1'b0);
      rc_model.set_config(node, p, p == 0 ? ring : pair, to);
    end
    rc_now[node][0] = ring;
    rc_now[node][1] = pair;
    #(RC_GUARD);
    rc_busy[node][0] = 1'b0;
    rc_busy[node][1] = 1'b0;
    if (!give) rc_bridge[node] = 1'b0;
    rc_done++;
    if (!rc_kinds.exists("QuadBox")) rc_kinds["QuadBox"] = 0;
    rc_kinds["QuadBox"]++;
    rsp_tb_env::note($sformatf(
                     "change %0d: QuadBox %s at node %0d, %0.1f to %0.1f ns",
                     rc_done,
                     give ? "given" : "taken",
                     node,
                     from,
                     to
                     ));
  end
  rc_network_lock[network].put();
endtask

task automatic rc_change_loop(int network);
  while (rc_take_turn()) begin
    #($urandom_range(24, 6) * 1us);
    if ($realtime > rc_last_start) begin
      rc_started--;
      break;
    end
    if (network == 0) rc_ring_change();
    else begin
      int quadbox_node = -1;
      rc_network_lock[network].get();
      for (int node = 2 * network - 2; node < 2 * network; node++) begin
        if (rc_now[node][1].mode == MODE_QUADBOX) quadbox_node = node;
      end

      // A network with a QuadBox changes only through the ring loop, so the turn goes back. Once
      // the ring loop has ended, this loop takes the QuadBox apart itself, or it would wait forever.
      if (quadbox_node >= 0) begin
        rc_network_lock[network].put();
        if (rc_ring_ended) rc_quadbox_change(quadbox_node);
        else rc_started--;
        continue;
      end
      rc_pair_change(network - 1);
      rc_network_lock[network].put();
    end
  end
  if (network == 0) rc_ring_ended = 1'b1;
endtask

// TRAFFIC
function automatic rsp_frame rc_frame(bit [47:0] dst, bit [47:0] src, int length, int id);
  rsp_frame frame = rsp_frame::build(dst, src, TEST_TYPE, length);
  frame.put16(14, RC_MAGIC);
  frame.put16(16, id[31:16]);
  frame.put16(18, id[15:0]);
  return frame;
endfunction

function automatic int rc_frame_id(bytes_t data);
  int at = 12;
  if (data.size() < 26) return -1;
  if ({data[12], data[13]} == ETH_HSR) at = 18;
  if ({data[at], data[at+1]} != TEST_TYPE || {data[at+2], data[at+3]} != RC_MAGIC) return -1;
  return int'({data[at+4], data[at+5], data[at+6], data[at+7]});
endfunction

// Share of the line time that a node offers on a pair, counting tag, FCS, preamble and gap. On
// the ring of four every node's group frames pass every link, and on a ring of two both nodes'
// do. A PRP pair sends each frame once per LAN.
localparam real RC_RING_SHARE = 0.35;
localparam real RC_PAIR_SHARE = 0.52;
localparam real RC_PRP_SHARE = 0.93;
localparam real RC_BROKEN_BOOST = 4.0 / 3.0;
localparam real RC_JOINED_SHARE = 0.95;  // of the joined networks' even split

// Networks joined into the network of a node's pair: the ring of four is network 0, and the
// networks of two are 1 and 2.
function automatic int rc_joined_networks(int node, int pair);
  int count = 1;
  int network = (pair == 0) ? 0 : 1 + node / 2;
  bit with_ring = network == 0;
  for (int other = 0; other < 4; other++) begin
    if (rc_bridge[other] && 1 + other / 2 == network) with_ring = 1'b1;
  end
  if (!with_ring) return 1;
  for (int other = 0; other < 4; other++) begin
    if (rc_bridge[other] && (network == 0 || 1 + other / 2 != network)) count++;
  end
  return count + (network == 0 ? 0 : 1);
endfunction

// A ring of four broken by a port out carries on average less than half its whole load, and its
// busiest link carries three nodes' frames. Its nodes offer a third more, unless a RedBox is on
// the ring, because a RedBox interlink gets every node's frames whether the ring is broken or not.
function automatic bit rc_ring_broken_alone();
  bit broken = 1'b0;
  for (int node = 0; node < 4; node++) begin
    if (rc_now[node][0].enable[1:0] != 2'b11) broken = 1'b1;
    if (rsp_model_pkg::rsp_model_reconfig::is_redbox(rc_now[node][0].mode)) return 1'b0;
  end
  return broken;
endfunction

function automatic real rc_rate(int node, int pair);
  int networks = rc_joined_networks(node, pair);
  real share = (pair == 0) ? RC_RING_SHARE : (rc_now[node][1].mode == MODE_PRP) ? RC_PRP_SHARE :
      RC_PAIR_SHARE;
  if (networks > 1) return share * RC_JOINED_SHARE / networks;
  if (pair == 0 && rc_ring_broken_alone()) return share * RC_BROKEN_BOOST;
  return share;
endfunction

// A RedBox of the ring of four other than `node`, or -1
function automatic int rc_other_redbox(int node);
  int boxes[$];
  for (int other = 0; other < 4; other++) begin
    if (other != node && rsp_model_pkg::rsp_model_reconfig::is_redbox(rc_now[other][0].mode))
      boxes.push_back(other);
  end
  return boxes.size() == 0 ? -1 : boxes[$urandom_range(boxes.size() - 1)];
endfunction

// A stable RedBox with its interlink in service sends part of its share from the network behind
// the interlink. Half the frames of the ring of four go to the node address of another RedBox,
// which keeps them off its interlink, so that its interlink is not the first link to fill.
task automatic rc_traffic(int node, int pair);
  while (!rc_stop) begin
    rsp_model_pkg::rc_pair_cfg_t cfg = rc_now[node][pair];
    bit from_link = pair == 0 && rsp_model_pkg::rsp_model_reconfig::is_redbox(
        cfg.mode
    ) && !rc_busy[node][0] && cfg.enable[2] && $urandom_range(
        99
    ) < RC_SAN_PCT;
    bit [47:0] dst;
    bit [47:0] src = from_link ? rc_proxy_addr(node, $urandom_range(3)) : cfg.addr;
    int length;
    int id = rc_next_id++;
    int redbox = (pair == 0) ? rc_other_redbox(node) : -1;
    rsp_frame frame;
    realtime line_time;
    if (redbox >= 0 && $urandom_range(99) < RC_TO_REDBOX_PCT) begin
      dst = rc_now[redbox][0].addr;
    end else if ($urandom_range(99) < RC_GROUP_PCT) begin
      dst = ($urandom_range(7) == 0) ? 48'hFFFF_FFFF_FFFF : RING_GROUP;
    end else if (pair == 0) begin
      dst = rc_now[(node+1+$urandom_range(2))%4][0].addr;
    end else begin
      dst = rc_now[node^1][1].addr;
    end
    length = ($urandom_range(19) == 0) ? $urandom_range(1500, 1000) : $urandom_range(600, 40);

    // A SAN's MAC pads its frames, and a shorter one would be a runt.
    if (from_link && length < MIN_FRAME_BYTES) length = MIN_FRAME_BYTES;
    frame = rc_frame(dst, src, length, id);
    rc_model.sent(id, node, pair, from_link, dst, src, $realtime);
    if (from_link) rsp_tb_env::port(node, 4).send(frame);
    else rsp_tb_env::host_tx(node).send(frame.data, 4'(pair));
    line_time = 8ns * ((length < 60 ? 60 : length) + HSR_TAG_BYTES + 4 + 8 + 12);
    rc_offered[pair] += line_time;
    #(line_time / rc_rate(node, pair) * (0.5 + $urandom_range(1000) / 1000.0));
  end
endtask

// RESULTS
// Time within [from, to) that pair 0 of a node was recorded as a RedBox
function automatic realtime rc_redbox_time(int node, realtime from, realtime to);
  realtime total = 0.0;
  int count = rc_model.cfg_from[node][0].size();
  for (int i = 0; i < count; i++) begin
    realtime start = rc_model.cfg_from[node][0][i];
    realtime stop = (i + 1 < count) ? rc_model.cfg_from[node][0][i+1] : to;
    if (start < from) start = from;
    if (stop > to) stop = to;
    if (stop > start && rsp_model_pkg::rsp_model_reconfig::is_redbox(
            rc_model.cfg_list[node][0][i].mode
        ))
      total += stop - start;
  end
  return total;
endfunction

// Busy share of each directed ring link and interlink, from the transmit monitors. An interlink
// is also measured over the time its pair was a RedBox, as it carries nothing otherwise.
task automatic rc_collect(realtime from, realtime to, output real load[NUM_PAIRS][3],
                          output real link[4][NUM_PAIRS], output real redbox_busy[4],
                          output realtime redbox_time[4]);
  for (int pair = 0; pair < NUM_PAIRS; pair++) load[pair] = '{1.0, 0.0, 0.0};

  // When each source took its frames in: the host frames' first and last beats, and the SAN
  // frames on the receive lines of the interlink
  for (int node = 0; node < 4; node++) begin
    rsp_axis_source source = rsp_tb_env::host_tx(node);
    rsp_phy phy = rsp_tb_env::port(node, 4);
    foreach (source.accepted[i]) begin
      int id = rc_frame_id(source.accepted[i]);
      if (id >= 0) rc_model.taken(id, source.first_times[i], source.accept_times[i]);
    end
    foreach (phy.delivered[i]) begin
      rsp_frame frame = phy.delivered[i];
      int id = rc_frame_id(frame.data);
      if (id >= 0)
        rc_model.taken(id, frame.sfd_time,
                       frame.sfd_time + (frame.data.size() + FCS_BYTES) * phy.byte_time * 1ns);
    end
  end
  for (int node = 0; node < 4; node++) begin
    rsp_axis_sink sink = rsp_tb_env::host_rx(node);
    foreach (sink.packets[i]) begin
      int id = rc_frame_id(sink.packets[i].data);
      if (id >= 0)
        rc_model.seen_host(id, node, sink.packets[i].status[51:49], sink.packets[i].last_time);
    end
    redbox_busy[node] = 0.0;
    redbox_time[node] = rc_redbox_time(node, from, to);
    for (int port = 0; port < NUM_GMII; port++) begin
      rsp_phy phy = rsp_tb_env::port(node, port);
      real busy = 0.0;
      real share;
      foreach (phy.received[i]) begin
        rsp_frame frame = phy.received[i];
        int id = rc_frame_id(frame.data);
        if (frame.sfd_time >= from && frame.sfd_time < to) begin
          busy += phy.byte_time * (frame.data.size() + 24);
          if (port == 4 && rsp_model_pkg::rsp_model_reconfig::is_redbox(
                  rc_model.cfg_at(node, 0, frame.sfd_time).mode
              ))
            redbox_busy[node] += phy.byte_time * (frame.data.size() + 24);
        end
        if (id < 0) continue;
        if (frame.fcs_ok && frame.sfd_seen && !frame.er_seen)
          rc_model.seen_wire(id, node, port, frame.sfd_time, frame.data.size());
        else rc_model.seen_errored++;
      end
      share = busy / ((to - from) / 1ns);
      if (port < 4) begin
        int pair = port / 2;
        if (share < load[pair][0]) load[pair][0] = share;
        load[pair][1] += share / 8.0;
        if (share > load[pair][2]) load[pair][2] = share;
      end else link[node][port-4] = share;
    end
  end
endtask

localparam int RC_DROP_COUNTERS[7] = '{
    CNT_DROP_CREDIT,
    CNT_DROP_NOCELL,
    CNT_DROP_QUOTA,
    CNT_DROP_FULL,
    CNT_TRUNCATED,
    CNT_RX_OVERFLOW,
    CNT_TX_UNDERRUN
};

task automatic rc_drops(output longint drops, output longint flushed);
  drops   = 0;
  flushed = 0;
  for (int node = 0; node < 4; node++) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      longint count;
      foreach (RC_DROP_COUNTERS[i]) begin
        ring_counter(node, port, RC_DROP_COUNTERS[i], count);
        if (count != 0)
          rsp_tb_log::error(
              $sformatf(
              "n%0d port %0d: %s is %0d", node, port, COUNTER_NAMES[RC_DROP_COUNTERS[i]], count));
        drops += count;
      end
      ring_counter(node, port, CNT_DROP_FLUSH, count);
      flushed += count;
    end
  end
endtask

// THE RUN
task automatic rc_run(int changes);
  realtime traffic_from;
  realtime traffic_to;
  real load[NUM_PAIRS][3];
  real link[4][NUM_PAIRS];
  real redbox_busy[4];
  realtime redbox_time[4];
  real link_low = 1.0;
  real link_high = 0.0;
  real link_idle = 0.0;
  real redbox_busy_all = 0.0;
  realtime redbox_time_all = 0.0;
  string link_words = "";
  string redbox_words = "";
  longint drops;
  longint flushed;
  string kinds = "";
  int stop_us = 0;
  if (!ring_four_ready()) return;
  if (!$value$plusargs("changes=%d", rc_target)) rc_target = changes;
  if (!$value$plusargs("reconfig_quadbox=%d", rc_quadbox)) rc_quadbox = 1'b0;
  if (!$value$plusargs("reconfig_xg=%d", rc_xg)) rc_xg = 1'b0;
  rc_model = new();
  rc_ring_out_node = -1;
  rc_ring_ended = 1'b0;
  rc_pair_out_node = '{-1, -1};
  for (int node = 0; node < 4; node++) rc_apb_lock[node] = new(1);
  foreach (rc_network_lock[i]) rc_network_lock[i] = new(1);

  // Pair 0 a ring of four, pair 1 two networks of two, port to like port
  ring_cable(4, 6'b00_0011);
  for (int node = 0; node < 4; node++) begin
    rsp_tb_env::phy(node, 2).set_link(1'b1, node ^ 1, 2);
    rsp_tb_env::phy(node, 3).set_link(1'b1, node ^ 1, 3);
  end
  fork
    begin : power_up_all
      for (int node = 0; node < 4; node++) begin
        automatic int index = node;
        fork
          rsp_tb_env::node(index).power_up();
        join_none
      end
      wait fork;
    end
  join
  for (int node = 0; node < 4; node++) begin
    longint last_busy;
    longint first_done;
    wait_init_done(node, last_busy, first_done);
    if (rc_xg) xgmii_attach(node, 1'b1);
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      rsp_model_pkg::rc_pair_cfg_t cfg;
      cfg.mode = MODE_HSR;
      cfg.enable = 3'b111;
      cfg.addr = rc_addr(node, pair, 1'b0);
      rc_now[node][pair] = cfg;
      rc_model.set_config(node, pair, cfg, 0.0);
      for (int role = 0; role < 3; role++) begin
        set_port(node, rc_port(pair, role), rc_port_ctrl(node, pair, role, cfg), cfg.addr);
      end
    end
    set_port(node, 6, port_ctrl(MODE_HSR), rc_addr(node, 0, 1'b0));
    commit_ports(node, 7'h7F);
  end

  // Traffic first, then the changes, then a settled tail
  traffic_from = $realtime;
  for (int node = 0; node < 4; node++) begin
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      automatic int n = node;
      automatic int p = pair;
      fork
        rc_traffic(n, p);
      join_none
    end
  end
  #5us;
  if ($value$plusargs("reconfig_stop_us=%d", stop_us)) rc_last_start = $realtime + stop_us * 1us;
  else rc_last_start = 1.0e18;
  fork
    rc_change_loop(0);
    rc_change_loop(1);
    rc_change_loop(2);
  join
  #10us;
  rc_stop = 1'b1;
  traffic_to = $realtime;
  ring_drain();

  rc_collect(traffic_from, traffic_to, load, link, redbox_busy, redbox_time);
  rc_model.check();
  rc_drops(drops, flushed);
  foreach (rc_model.failures[i]) rsp_tb_log::error(rc_model.failures[i]);
  foreach (rc_kinds[kind]) kinds = {kinds, $sformatf(" %s: %0d,", kind, rc_kinds[kind])};
  rsp_tb_env::note($sformatf("changes:%s", kinds));
  rsp_tb_env::note($sformatf(
                   "open destinations: %0d at a touched node or in a mixed network, %0d of a touched source, %0d without a clean path",
                   rc_model.loose_here,
                   rc_model.loose_source,
                   rc_model.loose - rc_model.loose_here - rc_model.loose_source
                   ));
  $display(
      "MEASURE reconfig changes=%0d frames=%0d frames_held=%0d checked=%0d lost=%0d duplicated=%0d stray=%0d open=%0d touched_twice=%0d mid_frame=%0d drops=%0d flushed=%0d",
      rc_done, rc_model.frames.size(), rc_model.frames_checked, rc_model.checked, rc_model.lost,
      rc_model.duplicated, rc_model.stray, rc_model.loose, rc_model.touched_twice, rc_mid_frame,
      drops, flushed);

  // Interlinks of pair 0 over the whole time with traffic and over their RedBox time. The
  // interlinks of pair 1 are never in a RedBox mode, so only their highest share is printed.
  for (int node = 0; node < 4; node++) begin
    if (link[node][0] < link_low) link_low = link[node][0];
    if (link[node][0] > link_high) link_high = link[node][0];
    if (link[node][1] > link_idle) link_idle = link[node][1];
    link_words = {link_words, $sformatf(" link_n%0d=%0.3f", node, link[node][0])};
    redbox_words = {
      redbox_words,
      $sformatf(
          " redbox_n%0d=%0.3f redbox_us_n%0d=%0.1f",
          node,
          redbox_time[node] > 0.0 ? redbox_busy[node] / (redbox_time[node] / 1ns) : 0.0,
          node,
          redbox_time[node] / 1us
      )
    };
    redbox_busy_all += redbox_busy[node];
    redbox_time_all += redbox_time[node];
  end
  $display(
      "MEASURE reconfig_load pair0 min=%0.3f mean=%0.3f max=%0.3f pair1 min=%0.3f mean=%0.3f max=%0.3f all_mean=%0.3f time_us=%0.1f offered_pair0=%0.3f offered_pair1=%0.3f link min=%0.3f mean=%0.3f max=%0.3f%s link_pair1_max=%0.3f redbox=%0.3f redbox_us=%0.1f%s",
      load[0][0], load[0][1], load[0][2], load[1][0], load[1][1], load[1][2],
      (load[0][1] + load[1][1]) / 2.0, (traffic_to - traffic_from) / 1us,
      rc_offered[0] / (4 * (traffic_to - traffic_from)),
      rc_offered[1] / (4 * (traffic_to - traffic_from)), link_low,
      (link[0][0] + link[1][0] + link[2][0] + link[3][0]) / 4.0, link_high, link_words, link_idle,
      redbox_time_all > 0.0 ? redbox_busy_all / (redbox_time_all / 1ns) : 0.0,
      redbox_time_all / 1us, redbox_words);

  // A run cut short by +reconfig_stop_us reports the changes it ran.
  rsp_tb_env::check(rc_done == rc_target || stop_us > 0, $sformatf(
                    "%0d changes run of %0d", rc_done, rc_target));
  rsp_tb_env::check(rc_model.unknown_seen == 0, $sformatf(
                    "%0d frames seen that were never sent", rc_model.unknown_seen));
  rsp_tb_env::check(rc_model.seen_errored == 0, $sformatf(
                    "%0d copies left a port with a bad FCS", rc_model.seen_errored));
  rsp_tb_env::check(
      rc_model.lost == 0 && rc_model.duplicated == 0 && rc_model.stray == 0, $sformatf(
      "%0d lost, %0d duplicated, %0d stray", rc_model.lost, rc_model.duplicated, rc_model.stray));
  // The run must hold a fair share of the frames to the rule, and place commits inside frames.
  rsp_tb_env::check(rc_model.checked * 4 > rc_model.checked + rc_model.loose, $sformatf(
                    "only %0d of %0d destinations were held to the rule",
                    rc_model.checked,
                    rc_model.checked + rc_model.loose
                    ));
  rsp_tb_env::check(rc_target < 10 || rc_mid_frame > 0, "no commit landed inside a frame");
endtask

task automatic test_reconfig_short();
  rc_run(10);
endtask

task automatic test_reconfig_run();
  rc_run(125);
endtask
