// QUADBOX LATENCY
// A QuadBox sends every tagged ring frame on to the other port of its ring and into both ports
// of the other ring, all by cut-through. The frames are unicasts to a node elsewhere, so the host
// takes none of them.
localparam bit [47:0] LATENCY_QB_DST = 48'h0200_5100_0002;
localparam bit [47:0] LATENCY_QB_SRC = 48'h0200_5100_0001;

// Kind of a copy from ring port `from` to ring port `to`
function automatic string latency_qb_kind(int from, int to, bit sync);
  string kind = (from / 2 == to / 2) ? "same_ring" : "other_ring";
  return sync ? {"sync_", kind} : kind;
endfunction

// Sends one frame into `from` and waits until its copy has left the three other ring ports, or
// 100 us have passed. Each copy must carry the frame unchanged but for a Sync's correctionField,
// and its SFD-to-SFD time goes into the figures of its kind.
task automatic latency_qb_frame(int from, rsp_frame frame, bit sync, inout int next[NUM_RING],
                                inout rsp_model_pkg::rsp_model_stat stats[string],
                                inout int expected[string]);
  rsp_gmii_phy in_phy = rsp_tb_env::phy(0, from);
  int          first_in = in_phy.delivered.size();
  realtime     give_up = $realtime + 100us;
  realtime     out_sfd                            [NUM_RING];
  bit          found                              [NUM_RING];
  int          missing = NUM_RING - 1;
  in_phy.send(frame);
  foreach (found[port]) found[port] = port == from;
  while (missing > 0 && $realtime < give_up) begin
    #100ns;
    for (int port = 0; port < NUM_RING; port++) begin
      rsp_gmii_phy out_phy = rsp_tb_env::phy(0, port);
      while (!found[port] && next[port] < out_phy.received.size()) begin
        rsp_frame copy = out_phy.received[next[port]];
        bytes_t   masked = copy.data;
        next[port]++;
        if (copy.src() != frame.src()) continue;
        if (sync && masked.size() == frame.data.size()) begin
          for (int b = 0; b < 8; b++) masked[QUADBOX_PTP_AT+8+b] = frame.data[QUADBOX_PTP_AT+8+b];
        end
        rsp_tb_env::check(
            copy.fcs_ok && masked == frame.data, $sformatf(
            "port %0d to port %0d: copy differs: %s", from, port, diff_text(masked, frame.data)));
        found[port]   = 1'b1;
        out_sfd[port] = copy.sfd_time;
        missing--;
      end
    end
  end

  // The input monitor records the frame at its end, which a cut-through copy can precede.
  while (in_phy.settled_delivered() <= first_in && $realtime < give_up) #100ns;
  for (int port = 0; port < NUM_RING; port++) begin
    string kind = latency_qb_kind(from, port, sync);
    if (port == from) continue;
    rsp_tb_env::check(
        found[port], $sformatf(
        "port %0d to port %0d: no copy of a %0d-byte frame", from, port, frame.len() + FCS_BYTES));
    expected[kind]++;
    if (!found[port] || in_phy.delivered.size() <= first_in) continue;
    if (!stats.exists(kind)) stats[kind] = new();
    stats[kind].add(out_sfd[port] - in_phy.delivered[first_in].sfd_time, frame.len() + FCS_BYTES);
  end
endtask

// Sizes from 64 to 1,522 bytes with FCS into both rings on an idle QuadBox, VLAN-tagged into
// ring 2, then one-step Syncs into each ring.
task automatic latency_quadbox_sweep(int step, int syncs);
  rsp_model_pkg::rsp_model_stat stats   [string];
  int                           expected[string];
  int                           next    [NUM_RING] = '{0, 0, 0, 0};
  int                           seq = 0;
  bring_up(0);
  set_quadbox(0);
  commit_ports(0, 7'h7F);
  expected["same_ring"] = 0;
  expected["other_ring"] = 0;
  expected["sync_same_ring"] = 0;
  expected["sync_other_ring"] = 0;
  for (int bytes = 64; bytes <= 1522; bytes += step) begin
    for (int ring = 0; ring < 2; ring++) begin
      int from = 2 * ring + (bytes / step) % 2;
      rsp_frame frame = rsp_frame::build(
          LATENCY_QB_DST, LATENCY_QB_SRC, TEST_TYPE, bytes - FCS_BYTES - HSR_TAG_BYTES - 4 * ring
      );
      if (ring == 1) frame.insert16(12, 16'h8100);
      if (ring == 1) frame.insert16(14, 16'h6005);
      frame.add_hsr_tag(4'(from % 2), 16'(seq++));
      latency_qb_frame(from, frame, 1'b0, next, stats, expected);
    end
  end
  for (int i = 0; i < syncs; i++) begin
    int from = (i % 4);
    rsp_frame sync = quadbox_ptp(
        4'h0, 1'b0, 16'(i), 64'h0000_0001_0000_0000, 80'(i) << 32, 4'(from % 2)
    );
    latency_qb_frame(from, sync, 1'b1, next, stats, expected);
  end
  latency_report("latency_quadbox", LATENCY_LIMIT, expected, stats);
endtask

task automatic test_latency_quadbox_idle();
  latency_quadbox_sweep(7, 40);
endtask

// Ring frames of both rings cross a QuadBox whose host floods both pairs with maximum-size
// frames. Each copy may wait for the local frame already on the wire, and no longer.
task automatic latency_quadbox_load_run(int ring_frames);
  rsp_model_pkg::rsp_model_stat stats                           [string];
  int                           expected                        [string];
  int                           next                            [NUM_RING] = '{0, 0, 0, 0};
  int                           local_sent = 0;
  rsp_axis_source               source = rsp_tb_env::host_tx(0);
  bring_up(0);
  set_quadbox(0);
  commit_ports(0, 7'h7F);
  source.gap_pct = 0;
  for (int i = 0; i < ring_frames * 2; i++) begin
    source.send(data_frame(PEER_ADDR, NODE_ADDR, 1518).data, 4'(i % 2));
  end
  #5us;
  expected["same_ring"]  = 0;
  expected["other_ring"] = 0;
  for (int i = 0; i < ring_frames; i++) begin
    int from = $urandom_range(NUM_RING - 1);
    rsp_frame frame = tagged_frame(
        LATENCY_QB_DST, LATENCY_QB_SRC, $urandom_range(1518, 60), 16'(i), 4'(from % 2)
    );
    latency_qb_frame(from, frame, 1'b0, next, stats, expected);
    #($urandom_range(13_000) * 1ns);
  end
  for (int port = 0; port < NUM_RING; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    foreach (phy.received[i]) local_sent += phy.received[i].src() == NODE_ADDR;
  end
  rsp_tb_env::check(local_sent >= ring_frames, $sformatf(
                    "only %0d local frames left the ring ports under the flood", local_sent));
  latency_report("latency_quadbox_load", LATENCY_LIMIT + LATENCY_LOCAL_FRAME, expected, stats);
endtask

task automatic test_latency_quadbox_load();
  latency_quadbox_load_run(100);
endtask
