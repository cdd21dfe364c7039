// QUADBOX_SMOKE
// Ring 1 is ports 0 and 1, ring 2 ports 2 and 3. Every GMII port is a QuadBox port.
localparam realtime QUADBOX_CUT_BOUND = 1000ns;
localparam realtime QUADBOX_TC_LIMIT = 5ns;
localparam bit [31:0] QUADBOX_LINK_DELAY = 32'h0032_8000;  // 50.5 ns on port 0
localparam bit [47:0] QUADBOX_PTP_ADDR = 48'h011B_1900_0000;
localparam int QUADBOX_PTP_AT = 20;  // PTP header behind the HSR tag

task automatic set_quadbox(int node);
  for (int port = 0; port < NUM_PORTS; port++) begin
    mode_e mode = port < NUM_GMII ? MODE_QUADBOX : MODE_HSR;
    set_port(node, port, port_ctrl(mode, 1'b1, port == 1 || port == 3), NODE_ADDR);
  end
endtask

// SFD to SFD of the first frame into `from` and the first frame out of `to`
function automatic void check_cut_latency(string label, int from, int to);
  rsp_gmii_phy in_phy = rsp_tb_env::phy(0, from);
  rsp_gmii_phy out_phy = rsp_tb_env::phy(0, to);
  realtime     latency;
  if (in_phy.delivered.size() == 0 || out_phy.received.size() == 0) begin
    rsp_tb_env::check(0, $sformatf("%s: no frame to time from port %0d to port %0d", label, from,
                                   to));
    return;
  end
  latency = out_phy.received[0].sfd_time - in_phy.delivered[0].sfd_time;
  $display("%s: port %0d to port %0d, SFD to SFD %0.1f ns", label, from, to, latency);
  rsp_tb_env::check(latency > 0 && latency < QUADBOX_CUT_BOUND, $sformatf(
                    "%s: port %0d to port %0d took %0.1f ns", label, from, to, latency));
endfunction

// A Sync or Follow_Up of 44 bytes from a grandmaster behind ring 1, HSR-tagged
function automatic rsp_frame quadbox_ptp(bit [3:0] msg, bit two_step, bit [15:0] seq_id,
                                         bit [63:0] correction, bit [79:0] timestamp,
                                         bit [3:0] path);
  rsp_frame  frame = rsp_frame::build(QUADBOX_PTP_ADDR, PEER_ADDR, 16'h88F7, 14);
  bit [63:0] clock = {PEER_ADDR[47:24], 16'hFFFE, PEER_ADDR[23:0]};
  bytes_t    ptp;
  ptp = {8'(msg), 8'h02, 8'h00, 8'd44, 8'h00, 8'h00, two_step ? 8'h02 : 8'h00, 8'h00};
  for (int b = 7; b >= 0; b--) ptp.push_back(correction[b*8+:8]);
  repeat (4) ptp.push_back(8'h00);
  for (int b = 7; b >= 0; b--) ptp.push_back(clock[b*8+:8]);
  ptp = {ptp, 8'h00, 8'h01, seq_id[15:8], seq_id[7:0], msg == 4'h8 ? 8'h02 : 8'h00, 8'h00};
  for (int b = 9; b >= 0; b--) ptp.push_back(timestamp[b*8+:8]);
  frame.data = {frame.data, ptp};
  frame.add_hsr_tag(path, 16'h3000 + {msg, 12'h0} + seq_id);
  return frame;
endfunction

function automatic bit [63:0] quadbox_correction(bytes_t bytes);
  bit [63:0] value = '0;
  for (int b = 0; b < 8; b++) value = {value[55:0], bytes[QUADBOX_PTP_AT+8+b]};
  return value;
endfunction

// A forwarded one-step Sync differs from the received one in its correctionField alone, which
// grew by the SFD-to-SFD time and the ingress link delay.
function automatic void check_sync_copy(string label, rsp_frame sent, bit [63:0] base, int from,
                                        int to);
  rsp_gmii_phy in_phy = rsp_tb_env::phy(0, from);
  rsp_gmii_phy out_phy = rsp_tb_env::phy(0, to);
  bytes_t      got;
  bytes_t      masked;
  real         added_ns;
  real         want_ns;
  if (in_phy.delivered.size() == 0 || out_phy.received.size() != 1) begin
    rsp_tb_env::check(0, $sformatf("%s: port %0d sent %0d frames, expected 1", label, to,
                                   out_phy.received.size()));
    return;
  end
  got = out_phy.received[0].data;
  masked = got;
  for (int b = 0; b < 8 && QUADBOX_PTP_AT + 8 + b < masked.size(); b++) begin
    masked[QUADBOX_PTP_AT+8+b] = sent.data[QUADBOX_PTP_AT+8+b];
  end
  rsp_tb_env::check(out_phy.received[0].fcs_ok && masked == sent.data, $sformatf(
                    "%s: port %0d copy differs outside the correctionField: %s", label, to,
                    diff_text(masked, sent.data)));
  if (got.size() != sent.data.size()) return;
  added_ns = real'(longint'(quadbox_correction(got) - base)) / 65536.0;
  want_ns = (out_phy.received[0].sfd_time - in_phy.delivered[0].sfd_time) / 1ns
      + real'(QUADBOX_LINK_DELAY) / 65536.0;
  $display("%s: port %0d correctionField grew by %0.3f ns, SFD to SFD plus link delay %0.3f ns",
           label, to, added_ns, want_ns);
  rsp_tb_env::check(added_ns - want_ns <= QUADBOX_TC_LIMIT / 1ns &&
                    want_ns - added_ns <= QUADBOX_TC_LIMIT / 1ns, $sformatf(
                    "%s: port %0d correctionField grew by %0.3f ns, expected %0.3f ns", label, to,
                    added_ns, want_ns));
endfunction

task automatic test_quadbox_smoke();
  rsp_axis_sink          host = rsp_tb_env::host_rx(0);
  rsp_axis_source        source = rsp_tb_env::host_tx(0);
  counters_t             earlier   [NUM_PORTS];
  counters_t             later     [NUM_PORTS];
  rsp_frame              frame;
  rsp_frame              copy_b;
  rsp_frame              host_frame;
  rsp_frame              follow_up;
  rsp_apb_master         apb = rsp_tb_env::apb(0);
  rsp_node               sw = rsp_tb_env::node(0);
  bit             [63:0] base;
  bytes_t                own;
  bit             [31:0] value;

  bring_up(0);
  set_quadbox(0);
  commit_ports(0, 7'h7F);
  for (int port = 0; port < NUM_PORTS; port++) read_counters(0, port, earlier[port]);

  // Ring 1 group frame: the other ring 1 port and both ring 2 ports with the tag unchanged,
  // cut through, and the host once
  clear_all_ports(0);
  ring_copies(data_frame(GROUP_ADDR, PEER_ADDR, 1480), 16'h1234, frame, copy_b);
  rsp_tb_env::phy(0, 0).send(frame);
  wait_quiet(0);
  check_sent("ring 1 group", 1, '{frame.data});
  check_sent("ring 1 group", 2, '{frame.data});
  check_sent("ring 1 group", 3, '{frame.data});
  check_sent("ring 1 group", 4, '{});
  check_sent("ring 1 group", 5, '{});
  check_cut_latency("ring 1 group", 0, 1);
  check_cut_latency("ring 1 group", 0, 2);
  check_cut_latency("ring 1 group", 0, 3);
  rsp_tb_env::check(host.packets.size() == 1 && host.packets[0].data == untagged(frame),
                    "ring 1 group frame did not reach the host once, untagged");

  // Its copy from the other ring 1 port goes nowhere
  clear_all_ports(0);
  rsp_tb_env::phy(0, 1).send(copy_b);
  wait_quiet(0);
  for (int port = 0; port < NUM_GMII; port++) check_sent("ring 1 second copy", port, '{});
  rsp_tb_env::check(host.packets.size() == 0, "second copy reached the host");

  // Ring 1 unicast from port 1: port 0 and ring 2, not the host
  clear_all_ports(0);
  frame = tagged_frame(PEER_ADDR, HOST_ADDR, 200, 16'h2000, 4'h1);
  rsp_tb_env::phy(0, 1).send(frame);
  wait_quiet(0);
  check_sent("ring 1 unicast", 0, '{frame.data});
  check_sent("ring 1 unicast", 2, '{frame.data});
  check_sent("ring 1 unicast", 3, '{frame.data});
  rsp_tb_env::check(host.packets.size() == 0, "ring 1 unicast reached the host");

  // The same frame back round ring 2 is discarded
  clear_all_ports(0);
  rsp_tb_env::phy(0, 2).send(frame);
  wait_quiet(0);
  for (int port = 0; port < NUM_GMII; port++) check_sent("back round ring 2", port, '{});

  // Ring 2 frame for the node: the host alone
  clear_all_ports(0);
  frame = tagged_frame(NODE_ADDR, PEER_ADDR, 120, 16'h2100, 4'h0);
  rsp_tb_env::phy(0, 3).send(frame);
  wait_quiet(0);
  for (int port = 0; port < NUM_GMII; port++) check_sent("ring 2 to node", port, '{});
  rsp_tb_env::check(host.packets.size() == 1 && host.packets[0].data == untagged(frame),
                    "ring 2 frame for the node did not reach the host once");

  // Untagged group frame on ring 2: the host, never ring 1
  clear_all_ports(0);
  frame = data_frame(GROUP_ADDR, PEER_ADDR, 90);
  rsp_tb_env::phy(0, 2).send(frame);
  wait_quiet(0);
  for (int port = 0; port < NUM_GMII; port++) check_sent("untagged group", port, '{});
  rsp_tb_env::check(host.packets.size() == 1 && host.packets[0].data == frame.data,
                    "untagged group frame did not reach the host once");

  // The node's own frame is removed
  clear_all_ports(0);
  frame = tagged_frame(GROUP_ADDR, NODE_ADDR, 100, 16'h0040, 4'h1);
  rsp_tb_env::phy(0, 3).send(frame);
  wait_quiet(0);
  for (int port = 0; port < NUM_GMII; port++) check_sent("own frame", port, '{});
  rsp_tb_env::check(host.packets.size() == 0, "own frame reached the host");

  // Host frame for pair 1: both rings, every copy with the node's first number and the path of
  // its own port
  clear_all_ports(0);
  host_frame = data_frame(PEER_ADDR, NODE_ADDR, 100);
  source.send(host_frame.data, 4'd1);
  wait_quiet(0);
  check_sent("host to pair 1", 2, '{tag_bytes(host_frame, 4'h0, 16'd0)});
  check_sent("host to pair 1", 3, '{tag_bytes(host_frame, 4'h1, 16'd0)});
  check_sent("host to pair 1", 0, '{tag_bytes(host_frame, 4'h0, 16'd0)});
  check_sent("host to pair 1", 1, '{tag_bytes(host_frame, 4'h1, 16'd0)});

  // Interlinks drop every frame in QuadBox mode
  clear_all_ports(0);
  rsp_tb_env::phy(0, 4).send(data_frame(GROUP_ADDR, PEER_ADDR, 80));
  rsp_tb_env::phy(0, 5).send(data_frame(GROUP_ADDR, PEER_ADDR, 80));
  wait_quiet(0);
  for (int port = 0; port < NUM_GMII; port++) check_sent("interlink", port, '{});
  rsp_tb_env::check(host.packets.size() == 0, "interlink frame reached the host");

  // One-step Sync from ring 1: the other ring 1 port and both ring 2 ports with the transparent
  // clock, not the host
  apb.write_ok(port_reg(0, REG_LINK_DELAY), QUADBOX_LINK_DELAY);
  clear_all_ports(0);
  base = 64'h0000_0123_4567_0000;
  frame = quadbox_ptp(4'h0, 1'b0, 16'h0010, base, 80'h0000_6000_0000_1000_0000, 4'h0);
  rsp_tb_env::phy(0, 0).send(frame);
  wait_quiet(0);
  for (int port = 1; port < NUM_RING; port++) check_sync_copy("one-step Sync", frame, base, 0, port);
  check_sent("one-step Sync", 4, '{});
  rsp_tb_env::check(host.packets.size() == 0, "Sync reached the host without PTP_TO_HOST");

  // Two-step Sync and its Follow_Up on port 1: one one-step Sync to port 0 and ring 2, with the
  // Follow_Up's time and both corrections, and the Follow_Up nowhere
  clear_all_ports(0);
  frame = quadbox_ptp(4'h0, 1'b1, 16'h0011, 64'h0000_0000_0100_0000, '0, 4'h1);
  follow_up = quadbox_ptp(4'h8, 1'b0, 16'h0011, 64'h0000_0000_0200_0000,
                          80'h0000_6000_0001_2000_0000, 4'h1);
  rsp_tb_env::phy(0, 1).send(frame);
  rsp_tb_env::phy(0, 1).send(follow_up);
  wait_quiet(0);
  for (int port = 0; port < NUM_RING; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    if (port == 1) begin
      check_sent("two-step Sync", port, '{});
    end else if (phy.received.size() != 1) begin
      rsp_tb_env::check(0, $sformatf("two-step Sync: port %0d sent %0d frames, expected 1", port,
                                     phy.received.size()));
    end else begin
      bytes_t got = phy.received[0].data;
      bytes_t want = frame.data;
      want[QUADBOX_PTP_AT+6] = 8'h00;
      for (int b = 0; b < 10; b++) want[QUADBOX_PTP_AT+34+b] = follow_up.data[QUADBOX_PTP_AT+34+b];
      for (int b = 0; b < 8; b++) want[QUADBOX_PTP_AT+8+b] = got[QUADBOX_PTP_AT+8+b];
      rsp_tb_env::check(phy.received[0].fcs_ok && got == want, $sformatf(
                        "two-step Sync: port %0d copy: %s", port, diff_text(got, want)));
      rsp_tb_env::check(quadbox_correction(got) > 64'h0000_0000_0300_0000 &&
                        quadbox_correction(got) < 64'h0000_0000_0300_0000 + 64'(20_000) * 65536,
                        $sformatf("two-step Sync: port %0d correctionField 0x%016x", port,
                                  quadbox_correction(got)));
    end
  end

  // Supervision: each pair sends its own frame on its own ring, pair 0 first, and the node's
  // sequence numbers 1 and 2 follow the host frame's 0
  clear_all_ports(0);
  apb.write_ok(REG_SUP_DST, 32'h00);
  apb.write_ok(REG_SUP_INTERVAL, 32'd20);
  apb.write_ok(REG_SUP_CTRL, 32'h3);
  sw.cycles(20 * 400 + 2000);
  apb.write_ok(REG_SUP_CTRL, 32'h0);
  wait_quiet(0);
  own = sup_bytes(8'h00, NODE_ADDR, 16'd0, 8'd23, NODE_ADDR, 1'b0);
  check_sent("supervision", 0, '{sup_tagged(own, 4'h0, 16'd1).data});
  check_sent("supervision", 1, '{sup_tagged(own, 4'h1, 16'd1).data});
  own = sup_bytes(8'h00, NODE_ADDR, 16'd1, 8'd23, NODE_ADDR, 1'b0);
  check_sent("supervision", 2, '{sup_tagged(own, 4'h0, 16'd2).data});
  check_sent("supervision", 3, '{sup_tagged(own, 4'h1, 16'd2).data});
  check_sent("supervision", 4, '{});
  check_sent("supervision", 5, '{});
  apb.read_ok(REG_SUP_SENT0, value);
  rsp_tb_env::check(value == 1, $sformatf("SUP_SENT0 %0d, expected 1", value));
  apb.read_ok(REG_SUP_SENT1, value);
  rsp_tb_env::check(value == 1, $sformatf("SUP_SENT1 %0d, expected 1", value));

  // Counters of ingress ports
  for (int port = 0; port < NUM_PORTS; port++) read_counters(0, port, later[port]);
  check_delta("quadbox", 0, earlier[0], later[0], CNT_UNIQUE, 2);
  check_delta("quadbox", 0, earlier[0], later[0], CNT_DUPLICATE, 0);
  check_delta("quadbox", 1, earlier[1], later[1], CNT_UNIQUE, 2);
  check_delta("quadbox", 1, earlier[1], later[1], CNT_DUPLICATE, 1);
  check_delta("quadbox", 2, earlier[2], later[2], CNT_UNIQUE, 1);
  check_delta("quadbox", 2, earlier[2], later[2], CNT_DUPLICATE, 1);
  check_delta("quadbox", 3, earlier[3], later[3], CNT_UNIQUE, 1);
  check_delta("quadbox", 3, earlier[3], later[3], CNT_OWN, 1);
  for (int port = 0; port < NUM_RING; port++) begin
    check_delta("quadbox", port, earlier[port], later[port], CNT_DROP_CREDIT, 0);
    check_delta("quadbox", port, earlier[port], later[port], CNT_ERRORED, 0);
  end
endtask
