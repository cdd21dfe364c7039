// STEP CONVERTER

localparam realtime HOLD_TICK = 4096 * 2.5ns;
localparam bit [47:0] STEP_GM = RING_FOREIGN_BASE + 48'h60;  // grandmaster outside the network

task automatic step_hold_time(int node, int ticks);
  rsp_tb_env::apb(node).write_ok(REG_HOLD_TIME, 32'(ticks));
  model_board.nodes[node].stepconv.set_hold_time($realtime, ticks);
endtask

// The core clock off its nominal rate, with FREQ_ADJ correcting the time counters for it, so that
// a coarse rate resolution of the residence counter shows in a Sync held for a long time.
task automatic step_core_offset(int node, real ppm);
  longint  freq_adj = longint'((1.0 / (1.0 + ppm * 1.0e-6) - 1.0) * 1099511627776.0);
  rsp_node sw = rsp_tb_env::node(node);
  sw.clk_ppm = ppm;
  rsp_tb_env::apb(node).write_ok(REG_FREQ_ADJ, 32'(freq_adj));
endtask

// Timestamps around a seconds rollover, with the upper seconds bits in use.
function automatic bit [79:0] step_origin(int index);
  bit [47:0] seconds = 48'h0000_FFFF_FFFF + 48'(index / 2);
  bit [31:0] offset = $urandom_range(50);
  bit [31:0] nanoseconds = (index % 2 == 0) ? 32'd999_999_999 - offset : offset;
  return {seconds, nanoseconds};
endfunction

// Large correctionFields whose low halves sit next to a carry, of either sign.
function automatic longint step_correction(bit negative);
  longint high = longint'($urandom_range(32'h7FFF));
  longint low = longint'($urandom_range(16'hFFFF));
  longint value = (high << 32) | 64'hFFFF_0000 | low;
  return negative ? -value : value;
endfunction

// Sync and Follow_Up of one two-step grandmaster message, tagged as a ring node sends them.
function automatic void step_pair(
    bit [47:0] gm, bit [15:0] seq_id, bit [15:0] hsr_seq, bit [3:0] path, bit vlan,
    output rsp_model_pkg::rsp_model_frame sync, output rsp_model_pkg::rsp_model_frame follow_up,
    input bit [7:0] domain = 8'd0);
  sync = rsp_model_pkg::model_make_two_step_sync(gm, seq_id, step_correction(1'b0), vlan, 16'hE00A,
                                                 domain);
  follow_up = rsp_model_pkg::model_make_follow_up(gm, seq_id, step_correction(seq_id[0]),
                                                  step_origin(seq_id), vlan, 16'hE00A, domain);
  sync.insert_hsr_tag(path, hsr_seq);
  follow_up.insert_hsr_tag(path, hsr_seq + 16'd1);
endfunction

// Every converted copy must leave after the last byte of the Follow_Up that released it.
function automatic void step_check_release_order();
  rsp_model_pkg::rsp_model_seen by_match[rsp_model_pkg::rsp_model_expect];
  int checked = 0;
  foreach (model_board.seen[i]) begin
    if (model_board.seen[i].match != null)
      by_match[model_board.seen[i].match] = model_board.seen[i];
  end
  foreach (model_board.nodes[n]) begin
    rsp_model_pkg::rsp_model_stepconv conv = model_board.nodes[n].stepconv;
    foreach (conv.releases[i]) begin
      rsp_model_pkg::rsp_model_release item = conv.releases[i];
      rsp_model_pkg::rsp_model_frame fu = item.follow_up.frame;
      realtime fu_last = fu.sfd_time + (fu.length() + FCS_BYTES) * 8ns;
      if (!by_match.exists(item.exp)) continue;
      checked++;
      rsp_tb_env::check(by_match[item.exp].frame.sfd_time > fu_last, $sformatf(
                        "n%0d port %0d: converted Sync left at %0.1f ns, before its Follow_Up ended at %0.1f ns",
                        n,
                        item.exp.port,
                        by_match[item.exp].frame.sfd_time / 1ns,
                        fu_last / 1ns
                        ));
    end
  end
  rsp_tb_env::note($sformatf(
                   "step converter: %0d released copies checked against their Follow_Up", checked));
endfunction

// The three counters of every GMII port against the ranges the model predicts.
task automatic step_check_counts(int node);
  rsp_model_pkg::rsp_model_stepconv conv = model_board.nodes[node].stepconv;
  conv.finish_run();
  for (int port = 0; port < NUM_GMII; port++) begin
    longint timeouts;
    longint orphans;
    longint noslots;
    ring_counter(node, port, CNT_STEP_TIMEOUT, timeouts);
    ring_counter(node, port, CNT_STEP_ORPHAN, orphans);
    ring_counter(node, port, CNT_STEP_NOSLOT, noslots);
    rsp_tb_env::check(conv.timeouts[port].holds(timeouts), $sformatf(
                      "n%0d port %0d: STEP_TIMEOUT is %0d, expected %s",
                      node,
                      port,
                      timeouts,
                      conv.timeouts[port].describe()
                      ));
    rsp_tb_env::check(conv.orphans[port].holds(orphans), $sformatf(
                      "n%0d port %0d: STEP_ORPHAN is %0d, expected %s",
                      node,
                      port,
                      orphans,
                      conv.orphans[port].describe()
                      ));
    rsp_tb_env::check(conv.noslots[port].holds(noslots), $sformatf(
                      "n%0d port %0d: STEP_NOSLOT is %0d, expected %s",
                      node,
                      port,
                      noslots,
                      conv.noslots[port].describe()
                      ));
  end
endtask

task automatic step_finish(int nodes, int converted_at_least);
  int converted = 0;
  ring_check();
  step_check_release_order();
  for (int node = 0; node < nodes; node++) begin
    converted += model_board.nodes[node].stepconv.converted;
    step_check_counts(node);
  end
  rsp_tb_env::check(
      converted >= converted_at_least, $sformatf(
      "the model released %0d Syncs, the test needs at least %0d", converted, converted_at_least));
  foreach (model_board.residence_error[kind]) begin
    $display("MEASURE step tc error %s %0.3f ns worst over %0d copies", kind,
             model_board.residence_error[kind].worst / 1ns,
             model_board.residence_error[kind].count);
  end
endtask

// RING OF FOUR
// Every node is a two-step grandmaster on both pairs, so each node converts on all four ring
// ports, and the converted Syncs travel on round the ring as one-step Syncs.
task automatic test_step_ring();
  int index = 0;
  if (!ring_four_ready()) return;
  ring_cable(4);
  ring_start(4, 1'b1, 1'b1);
  for (int node = 0; node < 4; node++) begin
    for (int port = 0; port < NUM_RING; port++) begin
      ring_set_link_delay(node, port, longint'(20 + 9 * node + 3 * port) << 16 | 16'h8000);
    end
  end
  ring_host_frames(3, 80);
  for (int round = 0; round < 6; round++) begin
    for (int node = 0; node < 4; node++) begin
      bit [47:0] addr = ring_node_addr(node);
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        bit [15:0] seq_id = 16'(index);
        bit vlan = index % 3 == 1;
        rsp_model_pkg::rsp_model_frame sync = rsp_model_pkg::model_make_two_step_sync(
            addr, seq_id, step_correction(1'b0), vlan, 16'hE00A
        );
        rsp_model_pkg::rsp_model_frame follow_up = rsp_model_pkg::model_make_follow_up(
            addr, seq_id, step_correction(index % 2 == 1), step_origin(index), vlan, 16'hE00A
        );
        model_probe.host_send(node, sync, pair);
        model_probe.host_send(node, follow_up, pair);
        index++;
      end
    end
    #($urandom_range(8000, 3000) * 1ns);
  end
  ring_drain();
  step_finish(4, 2 * index);
endtask

// ONE SWITCH

// Both copies of every Sync arrive, one on each ring port of both pairs, each with its Follow_Up,
// in random order and overlap. Every copy is converted on its own port.
task automatic test_step_both_copies();
  ring_start(1, 1'b1, 1'b1);
  for (int port = 0; port < NUM_RING; port++)
    ring_set_link_delay(0, port, longint'(11 + port) << 16);
  for (int i = 0; i < 24; i++) begin
    int pair = i % 2;
    rsp_model_pkg::rsp_model_frame sync[2];
    rsp_model_pkg::rsp_model_frame follow_up[2];
    for (int side = 0; side < 2; side++) begin
      step_pair(STEP_GM + 48'(pair), 16'(100 + i), 16'(2 * i), {3'd0, 1'b1 ^ 1'(side)}, i % 4 == 3,
                sync[side], follow_up[side]);
    end
    for (int side = 0; side < 2; side++) begin
      automatic int port = 2 * pair + side;
      automatic rsp_model_pkg::rsp_model_frame sync_copy = sync[side];
      automatic rsp_model_pkg::rsp_model_frame fu_copy = follow_up[side];
      automatic int delay = $urandom_range(3000, 100);
      fork
        begin
          ring_phy_send(0, port, sync_copy, $urandom_range(200, 12));
          #(delay * 1ns);
          ring_phy_send(0, port, fu_copy, 12);
        end
      join_none
    end
    #($urandom_range(6000, 1500) * 1ns);
  end

  // Follow_Ups with nothing held, one per ring port, reach the converter of their own port
  for (int port = 0; port < NUM_RING; port++) begin
    rsp_model_pkg::rsp_model_frame sync;
    rsp_model_pkg::rsp_model_frame follow_up;
    step_pair(STEP_GM, 16'(900 + port), 16'(900 + 2 * port), {3'd0, 1'(port)}, 1'b0, sync,
              follow_up);
    ring_phy_send(0, port, follow_up, 12);
  end
  ring_drain();
  step_finish(1, 48);
endtask

// A grandmaster's Sync comes in on both ports, but its Follow_Up only on port B. The copy from B
// is converted and forwarded, the copy held on A times out, is counted and reaches nobody.
task automatic test_step_lost_follow_up();
  ring_start(1, 1'b1, 1'b1);
  step_hold_time(0, 6);
  for (int port = 0; port < NUM_RING; port++) ring_set_link_delay(0, port, longint'(30) << 16);
  for (int i = 0; i < 10; i++) begin
    int pair = i % 2;
    int port_a = 2 * pair;
    int port_b = 2 * pair + 1;
    rsp_model_pkg::rsp_model_frame sync_a;
    rsp_model_pkg::rsp_model_frame sync_b;
    rsp_model_pkg::rsp_model_frame fu_a;
    rsp_model_pkg::rsp_model_frame fu_b;
    step_pair(STEP_GM, 16'(i), 16'(10 * i), 4'h1, 1'b0, sync_a, fu_a);
    step_pair(STEP_GM, 16'(i), 16'(10 * i), 4'h0, 1'b0, sync_b, fu_b);

    // The Sync on A arrives first, on some rounds well before the one on B
    ring_phy_send(0, port_a, sync_a, 12);
    #($urandom_range(i % 3 == 0 ? 40000 : 2000, 100) * 1ns);
    ring_phy_send(0, port_b, sync_b, 12);
    #($urandom_range(5000, 200) * 1ns);
    ring_phy_send(0, port_b, fu_b, 12);
    #($urandom_range(30000, 5000) * 1ns);
  end
  #(8 * HOLD_TICK);
  ring_drain();
  step_finish(1, 10);
endtask

// Timeouts at a programmed hold time, Follow_Ups that release nothing, and the four holds of a
// port all taken. The hold time is then raised so that a Sync held 1 ms is still converted.
task automatic test_step_timeouts();
  rsp_model_pkg::rsp_model_frame sync;
  rsp_model_pkg::rsp_model_frame follow_up;
  rsp_model_pkg::rsp_model_frame other;
  bit [31:0] value;
  ring_start(1, 1'b1, 1'b1);
  rsp_tb_env::apb(0).read_ok(REG_HOLD_TIME, value);
  rsp_tb_env::check(value == 32'h3D1, $sformatf(
                    "HOLD_TIME reads 0x%0h after reset, expected 0x3D1", value));
  step_hold_time(0, 8);

  // Released well inside the hold time, and a Follow_Up that comes after it
  step_pair(STEP_GM, 16'd1, 16'h0100, 4'h0, 1'b0, sync, follow_up);
  ring_phy_send(0, 0, sync);
  #(2 * HOLD_TICK);
  ring_phy_send(0, 0, follow_up);
  step_pair(STEP_GM, 16'd2, 16'h0102, 4'h0, 1'b1, sync, follow_up);
  ring_phy_send(0, 0, sync);
  #(12 * HOLD_TICK);
  ring_phy_send(0, 0, follow_up);

  // Follow_Ups that match nothing: none held, wrong sequenceId, wrong domain, wrong port identity
  step_pair(STEP_GM, 16'd3, 16'h0104, 4'h0, 1'b0, sync, follow_up);
  ring_phy_send(0, 2, follow_up);
  step_pair(STEP_GM, 16'd4, 16'h0106, 4'h0, 1'b0, sync, follow_up);
  step_pair(STEP_GM, 16'd5, 16'h0108, 4'h0, 1'b0, other, follow_up);
  ring_phy_send(0, 2, sync);
  ring_phy_send(0, 2, follow_up, 200);
  step_pair(STEP_GM, 16'd6, 16'h010A, 4'h0, 1'b0, sync, follow_up);
  step_pair(STEP_GM, 16'd6, 16'h010C, 4'h0, 1'b0, other, follow_up, 8'd1);
  ring_phy_send(0, 3, sync);
  ring_phy_send(0, 3, follow_up, 200);
  step_pair(STEP_GM, 16'd7, 16'h010E, 4'h0, 1'b0, sync, follow_up);
  step_pair(STEP_GM + 48'h1, 16'd7, 16'h0110, 4'h0, 1'b0, other, follow_up);
  ring_phy_send(0, 1, sync);
  ring_phy_send(0, 1, follow_up, 200);
  #(12 * HOLD_TICK);

  // Five grandmasters at once on port 2: four are held, the fifth finds no hold
  begin
    rsp_model_pkg::rsp_model_frame fus[5];
    for (int gm = 0; gm < 5; gm++) begin
      step_pair(STEP_GM + 48'(16 + gm), 16'(20 + gm), 16'(16'h0200 + 2 * gm), 4'h0, gm == 2, sync,
                fus[gm]);
      ring_phy_send(0, 2, sync, 40);
    end
    #(3 * HOLD_TICK);
    for (int gm = 0; gm < 5; gm++) ring_phy_send(0, 2, fus[gm], 40);
  end
  #(12 * HOLD_TICK);

  // About 1 ms: held to just short of a hold time of 100 ticks, and past one of 90
  ring_drain(5us);
  step_core_offset(0, 37.3);
  step_hold_time(0, 100);
  #(2 * HOLD_TICK);
  step_pair(STEP_GM, 16'd40, 16'h0300, 4'h0, 1'b0, sync, follow_up);
  ring_phy_send(0, 0, sync);
  #(1ms - 2 * HOLD_TICK);
  ring_phy_send(0, 0, follow_up);
  ring_drain(5us);
  step_hold_time(0, 90);
  #(2 * HOLD_TICK);
  step_pair(STEP_GM, 16'd41, 16'h0302, 4'h0, 1'b0, sync, follow_up);
  ring_phy_send(0, 1, sync);
  #(1ms - 2 * HOLD_TICK);
  ring_phy_send(0, 1, follow_up);
  ring_drain();
  step_finish(1, 6);
endtask

// A Sync held while the port it would leave by is taken out is released to the host alone, and
// one held while its own port is taken out never gets its Follow_Up and times out. The commit
// that puts the ingress port back stays pending until the held Sync is gone.
task automatic test_step_port_out();
  localparam int HoldTicks = 10;
  rsp_model_pkg::rsp_model_frame sync;
  rsp_model_pkg::rsp_model_frame follow_up;
  rsp_axis_sink host = rsp_tb_env::host_rx(0);
  rsp_gmii_phy out_b = rsp_tb_env::phy(0, 1);
  bit [31:0] ctrl = port_ctrl(MODE_HSR) | CTRL_PTP_TO_HOST;
  bit [31:0] pending;
  longint count;
  realtime held_at;
  realtime cleared_at;
  int host_syncs = 0;
  ring_start(1, 1'b1, 1'b1);
  step_hold_time(0, HoldTicks);

  // Egress port 1 out while the Sync from port 0 waits
  step_pair(STEP_GM, 16'd1, 16'h0400, 4'h0, 1'b0, sync, follow_up);
  ring_phy_send(0, 0, sync);
  rsp_tb_env::phy(0, 0).wait_idle(10us);
  rsp_tb_env::apb(0).write_ok(port_reg(1, REG_PORT_CTRL), ctrl & ~CTRL_ENABLE);
  commit_ports(0, 7'h02);
  ring_phy_send(0, 0, follow_up);
  wait_quiet(0, 4us, 100us);
  rsp_tb_env::check(out_b.received.size() == 0, $sformatf(
                    "port 1 sent %0d frames while out of service", out_b.received.size()));
  foreach (host.packets[i]) begin
    rsp_model_pkg::rsp_model_frame frame = new();
    frame.data = host.packets[i].data;
    host_syncs += frame.ptp_msg() == PTP_SYNC && frame.ptp_two_step() && frame.ptp_seq_id() == 1;
  end
  rsp_tb_env::check(
      host_syncs == 1, $sformatf(
      "the host got the Sync held while port 1 was out %0d times, expected once", host_syncs));
  rsp_tb_env::apb(0).write_ok(port_reg(1, REG_PORT_CTRL), ctrl);
  commit_ports(0, 7'h02);

  // Ingress port 0 out while its Sync waits, then put back at once
  step_pair(STEP_GM, 16'd2, 16'h0402, 4'h0, 1'b0, sync, follow_up);
  ring_phy_send(0, 0, sync);
  rsp_tb_env::phy(0, 0).wait_idle(10us);
  held_at = $realtime;
  rsp_tb_env::apb(0).write_ok(port_reg(0, REG_PORT_CTRL), ctrl & ~CTRL_ENABLE);
  commit_ports(0, 7'h01);
  ring_phy_send(0, 0, follow_up);
  rsp_tb_env::phy(0, 0).wait_idle(10us);
  rsp_tb_env::apb(0).write_ok(port_reg(0, REG_PORT_CTRL), ctrl);
  rsp_tb_env::apb(0).write_ok(REG_COMMIT, 32'h01);
  rsp_tb_env::apb(0).read_ok(REG_COMMIT, pending);
  rsp_tb_env::check(pending[0],
                    "the commit that puts port 0 back was not pending while its Sync was held");
  do begin
    #1us;
    rsp_tb_env::apb(0).read_ok(REG_COMMIT, pending);
  end while (pending[0] && $realtime - held_at < (HoldTicks + 4) * HOLD_TICK);
  cleared_at = $realtime;
  rsp_tb_env::check(!pending[0], "the commit of port 0 is still pending after the hold time");
  rsp_tb_env::check(cleared_at - held_at > HoldTicks * HOLD_TICK - 2us, $sformatf(
                    "the commit of port 0 went through %0.1f us after its Sync was held, before the hold time",
                    (cleared_at - held_at) / 1us
                    ));
  ring_drain(5us);
  rsp_tb_env::check(out_b.received.size() == 0, $sformatf(
                    "port 1 sent %0d frames, expected none", out_b.received.size()));
  ring_counter(0, 0, CNT_STEP_TIMEOUT, count);
  rsp_tb_env::check(count == 1, $sformatf("port 0 STEP_TIMEOUT is %0d, expected 1", count));
  ring_counter(0, 0, CNT_STEP_ORPHAN, count);
  rsp_tb_env::check(count == 0, $sformatf("port 0 STEP_ORPHAN is %0d, expected 0", count));
  host_syncs = 0;
  foreach (host.packets[i]) begin
    rsp_model_pkg::rsp_model_frame frame = new();
    frame.data = host.packets[i].data;
    host_syncs += frame.ptp_msg() == PTP_SYNC && frame.ptp_seq_id() == 2;
  end
  rsp_tb_env::check(host_syncs == 0, "the Sync that timed out reached the host");
endtask
