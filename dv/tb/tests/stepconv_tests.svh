// STEP CONVERTER

// Two-step Sync as a master on the ring would send it: the model's Sync with the twoStep flag.
function automatic rsp_model_pkg::rsp_model_frame two_step_sync(bit [47:0] src, bit [15:0] seq_id,
                                                                longint correction, bit vlan);
  rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::model_make_sync(
      src, seq_id, correction, vlan, 16'hE00A, '0);
  frame.data[frame.ptp_offset()+6] |= 8'h02;
  return frame;
endfunction

// The Follow_Up of a Sync: same header, messageType 8, its own correction and the
// preciseOriginTimestamp.
function automatic rsp_model_pkg::rsp_model_frame follow_up_of(
    rsp_model_pkg::rsp_model_frame sync, longint correction, bit [79:0] origin);
  rsp_model_pkg::rsp_model_frame frame = sync.copy();
  int at = frame.ptp_offset();
  frame.data[at] = (frame.data[at] & 8'hF0) | 8'h08;
  frame.data[at+6] &= 8'hFD;
  frame.data[at+32] = 8'h02;  // controlField of a Follow_Up
  frame.set_ptp_correction(correction);
  for (int i = 0; i < 10; i++) frame.data[at+34+i] = origin[79-8*i-:8];
  return frame;
endfunction

function automatic bit [79:0] ptp_origin(rsp_model_pkg::rsp_model_frame frame);
  bit [79:0] origin;
  for (int i = 0; i < 10; i++) origin[79-8*i-:8] = frame.data[frame.ptp_offset()+34+i];
  return origin;
endfunction

// PTP frames of one message type and sequenceId that a switch sent on one port.
function automatic void sent_ptp(int node, int port, bit [3:0] msg, bit [15:0] seq_id,
                                 ref rsp_model_pkg::rsp_model_frame found[$]);
  rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
  found.delete();
  foreach (phy.received[i]) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(phy.received[i]);
    if (frame.is_ptp() && frame.ptp_msg() == msg && frame.ptp_seq_id() == seq_id) begin
      found.push_back(frame);
    end
  end
endfunction

// Node 0's host sends two-step Syncs and their Follow_Ups on pair 0 of a ring of four. The
// first node in each direction converts them, so nodes 1 and 3 send one-step Syncs whose
// originTimestamp is the preciseOriginTimestamp and whose correctionField holds both
// corrections, the ingress link delay and a residence time. No Follow_Up leaves nodes 1 to 3.
task automatic test_ring_two_step();
  localparam int Syncs = 6;
  localparam longint MaxResidence = longint'(20_000) << 16;  // ns x 2^16, store-and-forward
  longint sync_corr[Syncs];
  longint follow_corr[Syncs];
  bit [79:0] origin[Syncs];
  longint link_delay[4][NUM_RING];
  virtual rsp_node_tb_if node_vif;
  if (!ring_four_ready()) return;
  ring_cable(4);
  ring_start(4);
  for (int node = 0; node < 4; node++) begin
    for (int port = 0; port < NUM_RING; port++) begin
      link_delay[node][port] = longint'(40 + 11 * node + 3 * port) << 16;
      ring_set_link_delay(node, port, link_delay[node][port]);
    end
  end

  node_vif = rsp_tb_env::node(0).vif;
  for (int i = 0; i < Syncs; i++) begin
    rsp_model_pkg::rsp_model_frame sync;
    rsp_model_pkg::rsp_model_frame follow;
    sync_corr[i] = longint'($urandom_range(5000)) << 16;
    follow_corr[i] = (i == 2) ? -(longint'(123_456_789) << 16) : longint'($urandom()) << 8;
    origin[i] = {48'h0000_6000_0000 + 48'(i % 2), 32'(i == 1 ? 0 : 999_999_990 + i)};
    sync = two_step_sync(ring_node_addr(0), 16'h0700 + 16'(i), sync_corr[i], i % 2 == 1);
    follow = follow_up_of(sync, follow_corr[i], origin[i]);
    @(negedge node_vif.clk);
    rsp_tb_env::host_tx(0).send(sync.data, 4'd0);
    #($urandom_range(4000, 1500) * 1ns);
    @(negedge node_vif.clk);
    rsp_tb_env::host_tx(0).send(follow.data, 4'd0);
    #($urandom_range(6000, 3000) * 1ns);
  end
  ring_drain();

  for (int i = 0; i < Syncs; i++) begin
    bit [15:0] seq_id = 16'h0700 + 16'(i);
    // Node 1 converts the copy from its port A and sends it on B, node 3 the copy from
    // its port B and sends it on A.
    for (int side = 0; side < 2; side++) begin
      int node = side == 0 ? 1 : 3;
      int in_port = side == 0 ? 0 : 1;
      int out_port = side == 0 ? 1 : 0;
      rsp_model_pkg::rsp_model_frame found[$];
      sent_ptp(node, out_port, 4'h0, seq_id, found);
      rsp_tb_env::check(found.size() == 1, $sformatf(
                        "Sync %0d: node %0d port %0d sent %0d copies, expected 1", i, node,
                        out_port, found.size()));
      if (found.size() == 1) begin
        longint floor = sync_corr[i] + follow_corr[i] + link_delay[node][in_port];
        longint got = found[0].ptp_correction();
        rsp_tb_env::check(!found[0].ptp_two_step(), $sformatf(
                          "Sync %0d from node %0d still has its twoStep flag", i, node));
        rsp_tb_env::check(ptp_origin(found[0]) == origin[i], $sformatf(
                          "Sync %0d from node %0d: originTimestamp %h, expected %h", i, node,
                          ptp_origin(found[0]), origin[i]));
        rsp_tb_env::check(got > floor && got < floor + MaxResidence, $sformatf(
                          "Sync %0d from node %0d: correctionField %0d, expected %0d plus a residence",
                          i, node, got, floor));
      end
    end
    // Node 2 passes the converted Sync on as a one-step Sync
    begin
      rsp_model_pkg::rsp_model_frame found[$];
      sent_ptp(2, 1, 4'h0, seq_id, found);
      rsp_tb_env::check(found.size() == 1 && !found[0].ptp_two_step()
                        && ptp_origin(found[0]) == origin[i], $sformatf(
                        "Sync %0d: node 2 did not pass on one converted copy", i));
    end
    for (int node = 1; node < 4; node++) begin
      for (int port = 0; port < NUM_RING; port++) begin
        rsp_model_pkg::rsp_model_frame found[$];
        sent_ptp(node, port, 4'h8, seq_id, found);
        rsp_tb_env::check(found.size() == 0, $sformatf(
                          "Follow_Up %0d left node %0d on port %0d", i, node, port));
      end
    end
  end

  for (int node = 1; node < 4; node++) begin
    for (int port = 0; port < 2; port++) begin
      longint timeouts;
      longint orphans;
      longint refused;
      ring_counter(node, port, CNT_STEP_TIMEOUT, timeouts);
      ring_counter(node, port, CNT_STEP_ORPHAN, orphans);
      ring_counter(node, port, CNT_STEP_NOSLOT, refused);
      rsp_tb_env::check(timeouts == 0 && orphans == 0 && refused == 0, $sformatf(
                        "node %0d port %0d: STEP_TIMEOUT %0d, STEP_ORPHAN %0d, STEP_NOSLOT %0d",
                        node, port, timeouts, orphans, refused));
    end
  end
endtask
