// LSDU_CUT_THROUGH
// Tagged frames whose LSDU size is 1 to 20 off, with a good FCS, enter port 0 among frames whose
// size is right. The switch runs one phase in each of HSR node mode with and without cut-through,
// HSR-SAN RedBox mode and QuadBox mode. A cut-through copy of a bad frame must end with the
// complement of its correct FCS, and no other copy of it may leave. Each bad frame is then
// followed by its good copy on port 1, which must go everywhere as if the bad one had not come.

localparam bit [47:0] LSDU_SOURCE = RING_FOREIGN_BASE + 48'h60;
localparam bit [47:0] LSDU_UNICAST = RING_FOREIGN_BASE + 48'h70;

bit [15:0] lsdu_next_seq = 16'h5000;

// Frame as an upstream node sends it, with `offset` added to its LSDU size
function automatic rsp_model_pkg::rsp_model_frame lsdu_frame(bit [47:0] dst, int length, bit vlan,
                                                             int offset);
  rsp_model_pkg::rsp_model_frame frame = ring_tagged_frame(dst, LSDU_SOURCE, lsdu_next_seq, length,
                                                           vlan);
  int at = frame.tag_offset() + 2;
  lsdu_next_seq++;
  frame.put16(at, {frame.hsr_path(), 12'(int'(frame.hsr_lsdu()) + offset)});
  return frame;
endfunction

function automatic bit [47:0] lsdu_pick_dst();
  int pick = $urandom_range(9);
  if (pick < 5) return RING_GROUP;
  if (pick < 9) return LSDU_UNICAST + 48'($urandom_range(7));
  return ring_node_addr(0);
endfunction

// Bytes of a bad frame as the host or an interlink would get it, tag removed and padded
function automatic bytes_t lsdu_untagged(rsp_model_pkg::rsp_model_frame frame);
  rsp_model_pkg::rsp_model_frame view = frame.copy();
  view.strip_hsr_tag();
  view.pad();
  return view.data;
endfunction

function automatic bytes_t lsdu_padded(bytes_t bytes);
  while (bytes.size() < MIN_FRAME_BYTES) bytes.push_back(8'h00);
  return bytes;
endfunction

// Right LSDU size of a tagged frame
function automatic int lsdu_right(rsp_model_pkg::rsp_model_frame frame);
  return frame.length() - rsp_model_pkg::ETH_HDR_BYTES - (frame.has_vlan() ? VLAN_TAG_BYTES : 0);
endfunction

// Ring copies of bad frames on `port` from index `first` on. Each must carry the frame's bytes
// with the complement of their FCS. The first two that do not are reported one by one.
function automatic void lsdu_check_ring_copies(string label, int port, int first,
                                               rsp_model_pkg::rsp_model_frame bad[$],
                                               output int copies, output int complemented);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
  int good_fcs = 0;
  copies = 0;
  complemented = 0;
  for (int i = first; i < phy.received.size(); i++) begin
    rsp_frame seen = phy.received[i];
    foreach (bad[j]) begin
      if (seen.data != bad[j].data) continue;
      copies++;
      if (seen.fcs_seen == ~seen.fcs()) begin
        complemented++;
        continue;
      end
      good_fcs += seen.fcs_ok;
      if (copies - complemented <= 2)
        rsp_tb_log::error($sformatf(
                          "%s: port %0d sent the copy of a %0d-byte frame with LSDU size %0d (right: %0d) with %s 0x%08x, not the complement 0x%08x of its correct FCS",
                          label,
                          port,
                          bad[j].length(),
                          bad[j].hsr_lsdu(),
                          lsdu_right(bad[j]),
                          seen.fcs_ok ? "the good FCS" : "the bad FCS",
                          seen.fcs_seen,
                          ~seen.fcs()
                          ));
    end
  end
  rsp_tb_env::check(complemented == copies, $sformatf(
                    "%s: %0d of %0d copies on port %0d of frames with a wrong LSDU size did not end with the complement of their FCS, %0d of them with a good FCS",
                    label,
                    copies - complemented,
                    copies,
                    port,
                    good_fcs
                    ));
endfunction

// No copy of a bad frame at the host or on the interlink, whatever its FCS
function automatic void lsdu_check_local(string label, int host_first, int link_first,
                                         rsp_model_pkg::rsp_model_frame bad[$]);
  rsp_axis_sink host = rsp_tb_env::host_rx(0);
  rsp_gmii_phy  link = rsp_tb_env::phy(0, NUM_RING);
  foreach (bad[j]) begin
    bytes_t plain = lsdu_untagged(bad[j]);
    for (int i = host_first; i < host.packets.size(); i++) begin
      rsp_tb_env::check(lsdu_padded(host.packets[i].data) != plain, $sformatf(
                        "%s: the host got a %0d-byte frame with LSDU size %0d (right: %0d)",
                        label,
                        bad[j].length(),
                        bad[j].hsr_lsdu(),
                        lsdu_right(bad[j])
                        ));
    end
    for (int i = link_first; i < link.received.size(); i++) begin
      rsp_tb_env::check(link.received[i].data != plain, $sformatf(
                        "%s: port 4 sent a %0d-byte frame with LSDU size %0d (right: %0d), FCS %s",
                        label,
                        bad[j].length(),
                        bad[j].hsr_lsdu(),
                        lsdu_right(bad[j]),
                        link.received[i].fcs_ok ? "good" : "bad"
                        ));
    end
  end
endfunction

// One phase under the configuration already committed. `ring_out` names the ports that take
// ring copies of port 0's frames.
task automatic lsdu_phase(string label, int frames, bit [NUM_GMII-1:0] ring_out, bit cut_through);
  rsp_model_pkg::rsp_model_frame bad[$];
  counters_t earlier[NUM_GMII];
  counters_t later[NUM_GMII];
  int first[NUM_GMII];
  int host_first = rsp_tb_env::host_rx(0).packets.size();
  int complemented[NUM_GMII];
  int copies = 0;
  int forwarded = 0;

  for (int port = 0; port < NUM_GMII; port++) begin
    read_counters(0, port, earlier[port]);
    first[port] = rsp_tb_env::phy(0, port).received.size();
    complemented[port] = 0;
  end

  // Two frames in three have a wrong LSDU size
  for (int i = 0; i < frames; i++) begin
    int offset = 0;
    rsp_model_pkg::rsp_model_frame frame;
    if (i % 3 != 0) offset = ($urandom_range(1) ? 1 : -1) * $urandom_range(20, 1);
    frame = lsdu_frame(lsdu_pick_dst(), $urandom_range(460, 60), $urandom_range(1), offset);
    if (offset != 0) bad.push_back(frame);
    if (offset != 0 && frame.dst() != ring_node_addr(0)) forwarded++;
    ring_phy_send(0, 0, frame, $urandom_range(200, 12));
  end
  ring_drain(5us);

  for (int port = 1; port < NUM_GMII; port++) begin
    int sent;
    if (port == NUM_RING) continue;
    lsdu_check_ring_copies(label, port, first[port], bad, sent, complemented[port]);
    copies += sent;
    if (!ring_out[port] || !cut_through)
      rsp_tb_env::check(sent == 0, $sformatf(
                        "%s: port %0d sent %0d copies of frames with a wrong LSDU size, and no copy may leave there",
                        label,
                        port,
                        sent
                        ));

    // Every cut-through copy is granted at the header, so it leaves even when its frame is
    // known to be errored before the copy reaches the wire.
    else
      rsp_tb_env::check(sent == forwarded, $sformatf(
                        "%s: port %0d sent %0d cut-through copies of the %0d frames with a wrong LSDU size that go there",
                        label,
                        port,
                        sent,
                        forwarded
                        ));
  end
  lsdu_check_local(label, host_first, first[NUM_RING], bad);
  if (cut_through)
    rsp_tb_env::check(copies > 0, $sformatf(
                      "%s: no cut-through copy of the %0d bad frames was seen, so nothing was checked",
                      label,
                      bad.size()
                      ));

  // The good copy of each bad frame comes round the other way
  foreach (bad[i]) begin
    rsp_model_pkg::rsp_model_frame good = bad[i].copy();
    good.put16(good.tag_offset() + 2, {4'b0001, 12'(lsdu_right(good))});
    ring_phy_send(0, 1, good, $urandom_range(200, 12));
  end
  ring_drain(5us);

  for (int port = 0; port < NUM_GMII; port++) read_counters(0, port, later[port]);
  rsp_tb_env::note($sformatf("%s: %0d frames, %0d with a wrong LSDU size, %0d ring copies of them",
                             label, frames, bad.size(), copies));
  check_delta(label, 0, earlier[0], later[0], CNT_ERRORED, bad.size());
  check_delta(label, 1, earlier[1], later[1], CNT_ERRORED, 0);
  for (int port = 1; port < NUM_GMII; port++)
    check_delta(label, port, earlier[port], later[port], CNT_TX_ERRORED, complemented[port]);
endtask

// Pair 0's ring ports with or without cut-through, in HSR node mode
task automatic lsdu_set_cut_through(bit cut_through);
  rsp_model_pkg::rsp_model_node model = model_board.nodes[0];
  for (int port = 0; port < 2; port++)
    set_port(0, port, port_ctrl(MODE_HSR, cut_through), ring_node_addr(0));
  commit_ports(0, 7'h03);
  model.cut_through[0] = cut_through;
  model.commit_at($realtime);
endtask

task automatic test_lsdu_cut_through();
  int frames = test_count("frames", 48);
  ring_start(1);
  model_board.nodes[0].commit_at($realtime);

  lsdu_phase("HSR node", frames, 6'b00_0010, 1'b1);
  lsdu_set_cut_through(1'b0);
  lsdu_phase("HSR node without cut-through", frames, 6'b00_0010, 1'b0);
  lsdu_set_cut_through(1'b1);
  redbox_set(0, 0, MODE_HSR_SAN);
  lsdu_phase("HSR-SAN RedBox", frames, 6'b00_0010, 1'b1);
  qb_set_mode(0, MODE_QUADBOX);
  lsdu_phase("QuadBox", frames, 6'b00_1110, 1'b1);
  ring_check();
endtask
