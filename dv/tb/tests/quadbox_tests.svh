// QUADBOX NETWORKS

typedef enum int {
  QB_ONE_BOX,   // rings of four joined by node 0
  QB_TWO_BOXES  // the same two rings joined by nodes 0 and 1
} qb_topology_e;

typedef struct {
  int node;
  int port_a;
} qb_member_t;

// One sent frame and the hosts that must get it once
typedef struct {
  int     sender;
  int     pair;
  bytes_t bytes;
  bit     hosts[int];
  bit     checked;     // an untouched frame, counted end to end
} qb_sent_t;

qb_topology_e qb_topology;
qb_member_t qb_rings[2][$];
int qb_boxes[$];
qb_sent_t qb_sent[$];

// Ring 1 runs through pair 0 of each box, ring 2 through pair 1. The other nodes use pair 0.
function automatic void qb_layout(qb_topology_e topology);
  qb_topology = topology;
  qb_rings[0].delete();
  qb_rings[1].delete();
  qb_boxes.delete();
  if (topology == QB_ONE_BOX) begin
    qb_boxes = '{0};
    qb_rings[0] = '{'{0, 0}, '{1, 0}, '{2, 0}, '{3, 0}};
    qb_rings[1] = '{'{0, 2}, '{4, 0}, '{5, 0}, '{6, 0}};
  end else begin
    qb_boxes = '{0, 1};
    qb_rings[0] = '{'{0, 0}, '{2, 0}, '{1, 0}, '{3, 0}};
    qb_rings[1] = '{'{0, 2}, '{4, 0}, '{1, 2}, '{5, 0}};
  end
endfunction

function automatic int qb_node_count();
  return qb_topology == QB_ONE_BOX ? 7 : 6;
endfunction

function automatic bit qb_is_box(int node);
  foreach (qb_boxes[i]) if (qb_boxes[i] == node) return 1'b1;
  return 1'b0;
endfunction

// Ring of a node that is not a box
function automatic int qb_ring_of(int node);
  foreach (qb_rings[r]) foreach (qb_rings[r][i]) if (qb_rings[r][i].node == node) return r;
  return -1;
endfunction

function automatic bit qb_ready();
  int nodes;
  qb_layout(qb_topology);
  nodes = qb_node_count();
  if (rsp_tb_env::num_nodes >= nodes) return 1'b1;
  rsp_tb_log::error($sformatf(
                    "%s needs tb_top with NUM_NODES=%0d, this build has %0d",
                    rsp_tb_log::test_name,
                    nodes,
                    rsp_tb_env::num_nodes
                    ));
  return 1'b0;
endfunction

// Port B of each member to port A of the next, round each ring, while the resets are low.
task automatic qb_cable(realtime delay = 0ns);
  foreach (qb_rings[r]) begin
    int size = qb_rings[r].size();
    for (int i = 0; i < size; i++) begin
      qb_member_t  here = qb_rings[r][i];
      qb_member_t  next = qb_rings[r][(i+1)%size];
      rsp_gmii_phy into_next = rsp_tb_env::phy(next.node, next.port_a);
      rsp_gmii_phy into_here = rsp_tb_env::phy(here.node, here.port_a + 1);
      into_next.set_link(1'b1, here.node, here.port_a + 1);
      into_here.set_link(1'b1, next.node, next.port_a);
      into_next.set_cable(delay);
      into_here.set_cable(delay);
    end
  end
endtask

// Every GMII port of a box in `mode` with one node address, and the model alike
task automatic qb_set_mode(int node, mode_e mode, bit commit_now = 1'b1);
  rsp_model_pkg::rsp_model_node model = model_board.nodes[node];
  bit [47:0] addr = ring_node_addr(node);
  bit [31:0] extra = model.ptp_to_host ? CTRL_PTP_TO_HOST : 0;
  for (int port = 0; port < NUM_GMII; port++) begin
    set_port(node, port, port_ctrl(mode, model.cut_through[model.pair_of(port)]) | extra, addr);
  end
  for (int pair = 0; pair < NUM_PAIRS; pair++) model.mode[pair] = mode;
  if (!commit_now) return;
  commit_ports(node, 7'h3F);
  model.commit_at($realtime);
endtask

task automatic qb_start(qb_topology_e topology, realtime delay = 0ns, bit ptp_to_host = 1'b0);
  qb_layout(topology);
  qb_cable(delay);
  ring_start(qb_node_count(), 1'b1, ptp_to_host);
  foreach (qb_boxes[i]) qb_set_mode(qb_boxes[i], MODE_QUADBOX);
  qb_sent.delete();
endtask

// TRAFFIC

// Hosts that must get a frame from `sender` to `dst` once, when every box joins the rings.
function automatic void qb_destinations(int sender, bit [47:0] dst, output bit hosts[int]);
  int nodes = qb_node_count();
  hosts.delete();
  for (int node = 0; node < nodes; node++) begin
    if (node == sender) continue;

    // A box sends its host frames into both rings, whichever pair it names.
    if (dst[40] || dst == ring_node_addr(node)) hosts[node] = 1'b1;
  end
endfunction

function automatic bit [47:0] qb_pick_dst(int sender);
  int nodes = qb_node_count();
  int pick = $urandom_range(9);
  if (pick < 3) return pick == 0 ? 48'hFFFF_FFFF_FFFF : RING_GROUP;
  if (pick < 9) begin
    int node = $urandom_range(nodes - 1);
    if (node == sender) node = (node + 1) % nodes;
    return ring_node_addr(node);
  end
  return RING_FOREIGN_BASE + 48'($urandom_range(15));
endfunction

function automatic int qb_pick_length();
  int pick = $urandom_range(15);
  if (pick == 0) return $urandom_range(1518, 1200);
  if (pick == 1) return $urandom_range(59, 20);
  return $urandom_range(400, 60);
endfunction

task automatic qb_send(int sender, bit [47:0] dst, int length, int pair = 0, bit vlan = 1'b0,
                       bit checked = 1'b1);
  rsp_model_pkg::rsp_model_frame frame = ring_data_frame(dst, ring_node_addr(sender), length, vlan);
  qb_sent_t item;
  item.sender  = sender;
  item.pair    = pair;
  item.bytes   = frame.data;
  item.checked = checked;
  qb_destinations(sender, dst, item.hosts);
  qb_sent.push_back(item);
  model_probe.host_send(sender, frame, pair);
endtask

// One random frame from every host per round. Boxes pick a ring at random.
task automatic qb_traffic(int rounds, int gap_pct = 60, realtime pause = 2us);
  int nodes = qb_node_count();
  for (int node = 0; node < nodes; node++) ring_host_gap(node, gap_pct);
  for (int round = 0; round < rounds; round++) begin
    for (int node = 0; node < nodes; node++) begin
      int pair = qb_is_box(node) ? $urandom_range(1) : 0;
      qb_send(node, qb_pick_dst(node), qb_pick_length(), pair, $urandom_range(3) == 0);
    end
    #(pause);
  end
endtask

// CHECKS

// Every checked frame reached each of its hosts once and no other host.
function automatic void qb_check_hosts(string label);
  int nodes = qb_node_count();
  int missing = 0;
  foreach (qb_sent[i]) begin
    if (!qb_sent[i].checked) continue;
    for (int node = 0; node < nodes; node++) begin
      int count;
      int want;
      if (node == qb_sent[i].sender) continue;
      count = review_count_host(node, qb_sent[i].bytes);
      want  = qb_sent[i].hosts.exists(node) ? 1 : 0;
      if (count != want) missing++;
      rsp_tb_env::check(count == want, $sformatf(
                        "%s: frame %0d of n%0d (%s) reached the host of n%0d %0d times, expected %0d",
                        label,
                        i,
                        qb_sent[i].sender,
                        bytes_text(
                            qb_sent[i].bytes
                        ),
                        node,
                        count,
                        want
                        ));
    end
  end
  rsp_tb_env::note(
      $sformatf(
      "%s: %0d frames counted at every host, %0d wrong counts", label, qb_sent.size(), missing));
endfunction

// Copies the model leaves optional at the boxes, because another copy of the key raced them
function automatic void qb_note_open();
  foreach (qb_boxes[i]) begin
    rsp_model_pkg::rsp_model_node model = model_board.nodes[qb_boxes[i]];
    int must = 0;
    foreach (model.expected[e]) must += model.expected[e].must;
    rsp_tb_env::note($sformatf(
                     "box n%0d: %0d copies required, %0d optional",
                     qb_boxes[i],
                     must,
                     model.expected.size() - must
                     ));
  end
endfunction

// OWN, UNIQUE and DUPLICATE of the ring ports of every box against the model.
task automatic qb_check_counters();
  foreach (qb_boxes[i]) begin
    redbox_check_own(qb_boxes[i]);
    redbox_check_unique(qb_boxes[i], 7'h0F);
  end
endtask

// Good copies of a frame that left a port, its tag aside
function automatic int qb_count_tx(int node, int port, bytes_t bytes);
  bit [47:0] src;
  for (int i = 0; i < 6; i++) src = {src[39:0], bytes[6+i]};
  return redbox_count(node, port, src, bytes);
endfunction

// QUADBOX_RING
// Random unicast and group traffic from every host of both rings, the box's own host among them.
task automatic test_quadbox_ring();
  longint own;
  longint unique_count;
  qb_topology = QB_ONE_BOX;
  if (!qb_ready()) return;
  qb_start(QB_ONE_BOX);
  qb_traffic(test_count("rounds", 16));

  // Frames for the box itself, from each ring
  for (int node = 1; node < 7; node++) qb_send(node, ring_node_addr(0), $urandom_range(300, 60));
  ring_drain();
  ring_check();
  qb_note_open();
  qb_check_hosts("quadbox_ring");
  review_check_once(7);
  qb_check_counters();

  // The box's own frames came back on the ring it chose
  ring_counter_sum(0, 7'h0F, CNT_OWN, own);
  rsp_tb_env::check(own > 0, "the box removed none of its own frames");
  ring_counter_sum(0, 7'h0F, CNT_UNIQUE, unique_count);
  rsp_tb_env::check(unique_count > 0, "the box counted no UNIQUE frame");
endtask

// QUADBOX_R3
// Node 1 sends a 1,500-byte group frame on ring 1. Its copy into port 1 of the box is cut short,
// so the box's cut-through copies leave with a bad FCS. The good copy that comes round to port 0
// must still leave ports 2 and 3 once and reach every host of ring 2 once.
task automatic qb_cut_into_box(int after_bytes);
  rsp_gmii_phy receiver = rsp_tb_env::phy(0, 1);
  rsp_gmii_phy sender = rsp_tb_env::phy(1, 0);
  @(posedge sender.vif.tx_en);
  repeat (after_bytes + 8) @(posedge sender.vif.tx_clk);
  receiver.cut_link(1'b1);
  @(negedge sender.vif.tx_en);
  receiver.cut_link(1'b0);
endtask

// The good copy from port 0 meets a provisional or sent-errored state on the other ring, so it
// must leave there only after its own good end.
function automatic void qb_check_held(int port, bytes_t bytes, int cut);
  realtime good_end = -1.0;
  realtime sent = -1.0;
  rsp_gmii_phy into_box = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy out_of_box = rsp_tb_env::phy(0, port);
  foreach (into_box.delivered[i]) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
        into_box.delivered[i]
    );
    frame.strip_hsr_tag();
    if (frame.fcs_ok && frame.data == bytes)
      good_end = frame.sfd_time + (into_box.delivered[i].data.size() + FCS_BYTES) * 8ns;
  end
  foreach (out_of_box.received[i]) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
        out_of_box.received[i]
    );
    frame.strip_hsr_tag();
    if (frame.fcs_ok && frame.data == bytes) sent = frame.sfd_time;
  end
  if (good_end < 0 || sent < 0) begin
    rsp_tb_env::check(1'b0, $sformatf(
                      "cut after %0d bytes: no good copy into port 0 or out of port %0d", cut, port
                      ));
    return;
  end
  rsp_tb_env::check(sent > good_end, $sformatf(
                    "cut after %0d bytes: the good copy left port %0d at %0.1f ns, before its end on port 0 at %0.1f ns",
                    cut,
                    port,
                    sent / 1ns,
                    good_end / 1ns
                    ));
endfunction

task automatic test_quadbox_r3();
  int cuts[$] = '{200, 700, 1300};
  longint errored;
  int count = test_count("cuts", cuts.size());
  qb_topology = QB_ONE_BOX;
  if (!qb_ready()) return;
  while (cuts.size() > count) void'(cuts.pop_back());
  qb_start(QB_ONE_BOX);
  foreach (cuts[i]) begin
    int first = qb_sent.size();
    fork
      qb_cut_into_box(cuts[i]);
    join_none
    qb_send(1, RING_GROUP, 1500);
    ring_drain();
    for (int port = 2; port < 4; port++) begin
      int count = qb_count_tx(0, port, qb_sent[first].bytes);
      rsp_tb_env::check(count == 1, $sformatf(
                        "cut after %0d bytes: the good copy left port %0d of the box %0d times",
                        cuts[i],
                        port,
                        count
                        ));
      qb_check_held(port, qb_sent[first].bytes, cuts[i]);
    end
  end
  ring_counter(0, 1, CNT_RX_FCS_ERR, errored);
  rsp_tb_env::check(errored == cuts.size(), $sformatf(
                    "box port 1: RX_FCS_ERR %0d after %0d cut frames", errored, cuts.size()));
  ring_check();
  qb_note_open();
  qb_check_hosts("quadbox_r3");
  qb_check_counters();
endtask

// QUADBOX_R4
// Nodes 0 and 1 both join the two rings. Traffic crosses both ways, then one link of ring 1 is
// broken during traffic and mended after a drain.
task automatic test_quadbox_r4();
  int rounds = test_count("rounds", 10);
  qb_topology = QB_TWO_BOXES;
  if (!qb_ready()) return;
  qb_start(QB_TWO_BOXES);
  qb_traffic(rounds);
  ring_drain();

  // Each box sends its host frames into both rings, so the node behind the break gets them too.
  fork
    qb_traffic(10, 60, 1us);
    begin
      #7us;
      rsp_tb_env::phy(2, 0).cut_link(1'b1);
      rsp_tb_env::phy(0, 1).cut_link(1'b1);
    end
  join
  ring_drain();
  rsp_tb_env::phy(2, 0).cut_link(1'b0);
  rsp_tb_env::phy(0, 1).cut_link(1'b0);

  qb_traffic((rounds * 6 + 9) / 10);
  ring_drain();
  ring_check();
  qb_note_open();
  qb_check_hosts("quadbox_r4");
  qb_check_counters();
endtask

// QUADBOX_SYNC
// The host of node 1 is the grandmaster of ring 1 and sends one-step Syncs on pair 0, then
// two-step Syncs with their Follow_Ups. Every cable
// is 25 ns long and LINK_DELAY of every ring port says so. Each hop, the box among them, is held
// to the transparent-clock bound, and both ring ports of every node of ring 2 get every Sync.
task automatic test_quadbox_sync();
  localparam realtime Cable = 25ns;
  int syncs = test_count("syncs", 16);
  int two_step = test_count("two_step", 6);
  int nodes;
  qb_topology = QB_ONE_BOX;
  if (!qb_ready()) return;
  qb_start(QB_ONE_BOX, Cable);
  nodes = qb_node_count();
  for (int node = 0; node < nodes; node++) begin
    for (int port = 0; port < NUM_RING; port++) ring_set_link_delay(node, port, longint'(25) << 16);
  end
  qb_traffic(test_count("rounds", 4), 80);
  for (int i = 0; i < syncs; i++) begin
    longint correction = longint'($urandom_range(5000)) << 16;
    model_probe.host_send(1, rsp_model_pkg::model_make_sync(
                          ring_node_addr(1), 16'(i), correction, i % 3 == 2, 16'hE00A), 0);
    #($urandom_range(4000, 1500) * 1ns);
  end

  // Two-step Syncs, which the box takes straight from node 1 on port 1 and converts itself
  for (int i = 0; i < two_step; i++) begin
    bit [15:0] seq_id = 16'(100 + i);
    rsp_model_pkg::rsp_model_frame sync = rsp_model_pkg::model_make_two_step_sync(
        ring_node_addr(1), seq_id, step_correction(1'b0), i % 2 == 1, 16'hE00A
    );
    rsp_model_pkg::rsp_model_frame follow_up = rsp_model_pkg::model_make_follow_up(
        ring_node_addr(1), seq_id, step_correction(i % 2 == 1), step_origin(i), i % 2 == 1, 16'hE00A
    );
    model_probe.host_send(1, sync, 0);
    model_probe.host_send(1, follow_up, 0);
    #($urandom_range(6000, 3000) * 1ns);
  end
  ring_drain();
  ring_check();
  step_check_release_order();
  rsp_tb_env::check(model_board.nodes[0].stepconv.converted == two_step, $sformatf(
                    "the box converted %0d two-step Syncs in the model, %0d were sent",
                    model_board.nodes[0].stepconv.converted,
                    two_step
                    ));
  qb_note_open();
  qb_check_hosts("quadbox_sync");
  rsp_tb_env::check(model_board.residence_error.size() > 0, "no forwarded Sync was checked");
  foreach (model_board.residence_error[kind]) begin
    $display("MEASURE quadbox tc error %s %0.3f ns worst over %0d hops", kind,
             model_board.residence_error[kind].worst / 1ns,
             model_board.residence_error[kind].count);
  end

  // Both ports of every ring-2 node take every Sync in from the ring
  foreach (qb_rings[1][m]) begin
    qb_member_t member = qb_rings[1][m];
    if (qb_is_box(member.node)) continue;
    for (int side = 0; side < 2; side++) begin
      rsp_gmii_phy phy = rsp_tb_env::phy(member.node, member.port_a + side);
      bit got[int];
      foreach (phy.delivered[i]) begin
        rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
            phy.delivered[i]
        );
        if (frame.fcs_ok && frame.is_ptp() && frame.ptp_msg() == PTP_SYNC &&
            frame.src() == ring_node_addr(
                1
            ))
          got[frame.ptp_seq_id()] = 1'b1;
      end
      rsp_tb_env::check(got.size() == syncs + two_step, $sformatf(
                        "n%0d port %0d took %0d of %0d Syncs in from ring 2",
                        member.node,
                        member.port_a + side,
                        got.size(),
                        syncs + two_step
                        ));
    end
  end
endtask

// Hosts outside the sender's ring and the box are not counted while the box changes.
function automatic void qb_check_hosts_in_ring(string label);
  int nodes = qb_node_count();
  int counted = 0;
  foreach (qb_sent[i]) begin
    int ring = qb_ring_of(qb_sent[i].sender);
    if (!qb_sent[i].checked) continue;
    for (int node = 0; node < nodes; node++) begin
      int count;
      int want;
      if (node == qb_sent[i].sender || qb_is_box(node) || qb_ring_of(node) != ring) continue;
      count = review_count_host(node, qb_sent[i].bytes);
      counted++;
      want = qb_sent[i].hosts.exists(node) ? 1 : 0;
      rsp_tb_env::check(count == want, $sformatf(
                        "%s: frame %0d of n%0d (%s) reached the host of n%0d %0d times, expected %0d",
                        label,
                        i,
                        qb_sent[i].sender,
                        bytes_text(
                            qb_sent[i].bytes
                        ),
                        node,
                        count,
                        want
                        ));
    end
  end
  rsp_tb_env::note($sformatf("%s: %0d host counts within the sender's ring", label, counted));
endfunction

// QUADBOX_COMMIT
// The box becomes two HSR nodes, one in each ring, during traffic and then a box again. Frames
// that cross the box while it changes may be lost or doubled at its own ports, so the model leaves
// them open there. Frames between the other nodes of one ring must reach every host of that ring
// once all the same.
task automatic qb_commit_during(mode_e mode);
  rsp_model_pkg::rsp_model_node model = model_board.nodes[0];
  realtime start;
  fork
    qb_traffic(8, 60, 1us);
    begin
      #6us;
      qb_set_mode(0, mode, 1'b0);
      start = $realtime;
      model.commit_at(start);
      commit_ports(0, 7'h3F);
      model.quadbox.add_commit(start, commit_written_at);
    end
  join
  rsp_tb_env::note($sformatf(
                   "box committed to %s in %0.1f us", mode.name(), ($realtime - start) / 1us));
  ring_drain();
endtask

// Latest time at which each ring port of the box may take the set of each commit, and the box's
// host frames that met such a window
function automatic void qb_note_adoption();
  rsp_model_pkg::rsp_model_quadbox rules = model_board.nodes[0].quadbox;
  foreach (rules.commit_from[k]) begin
    string ports = "";
    for (int port = 0; port < NUM_RING; port++)
      ports = {ports, $sformatf(" %0.3f", rules.adopted_by(k, port) / 1us)};
    rsp_tb_env::note($sformatf(
                     "box commit %0d: written at %0.3f us, ports 0 to 3 adopt by%s us",
                     k,
                     rules.commit_written[k] / 1us,
                     ports
                     ));
  end
  rsp_tb_env::note($sformatf(
                   "box n0: %0d host frames left open into the other ring", rules.host_open));
endfunction

task automatic test_quadbox_commit();
  int rounds = test_count("rounds", 4);
  qb_topology = QB_ONE_BOX;
  if (!qb_ready()) return;
  qb_start(QB_ONE_BOX);
  qb_traffic(rounds);
  ring_drain();
  qb_commit_during(MODE_HSR);
  qb_commit_during(MODE_QUADBOX);
  qb_traffic(rounds);
  ring_drain();

  // Only frames that stay in their own ring between untouched nodes are counted end to end.
  foreach (qb_sent[i]) qb_sent[i].checked = !qb_is_box(qb_sent[i].sender);
  ring_check();
  qb_note_open();
  qb_note_adoption();
  qb_check_hosts_in_ring("quadbox_commit");
endtask
