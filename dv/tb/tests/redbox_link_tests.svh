// REDBOX_LINK_OTHER_COMMIT
// Pair 0 is a RedBox, first HSR-SAN and then HSR-PRP, while pair 1 is committed back and forth
// between an HSR ring of two and a PRP pair with a new node address each time. Every host frame to
// pair 0 must leave both ring ports tagged with one sequence number and the interlink exactly once,
// untagged in HSR-SAN mode and with that number in a trailer of the interlink's LAN in HSR-PRP mode.
localparam bit [15:0] LINK_MAGIC = 16'h4C4B;
localparam bit [6:0] LINK_PAIR1_PORTS = 7'b010_1100;
localparam int LINK_DROP_COUNTERS[7] = '{
    CNT_DROP_CREDIT,
    CNT_DROP_NOCELL,
    CNT_DROP_QUOTA,
    CNT_DROP_FULL,
    CNT_TRUNCATED,
    CNT_RX_OVERFLOW,
    CNT_TX_UNDERRUN
};

function automatic rsp_frame link_host_frame(int id, int len);
  rsp_frame frame = data_frame(GROUP_ADDR, NODE_ADDR, len);
  frame.put16(14, LINK_MAGIC);
  frame.put16(16, 16'(id));
  return frame;
endfunction

// Index of the frame a copy carries, or -1
function automatic int link_frame_id(bytes_t data);
  int at = 12;
  if (data.size() < 20) return -1;
  if ({data[12], data[13]} == 16'h892F) at = 18;
  if ({data[at], data[at+1]} != TEST_TYPE || {data[at+2], data[at+3]} != LINK_MAGIC) return -1;
  return int'({data[at+4], data[at+5]});
endfunction

// Pair 1 alternates between a ring of two and a PRP pair, with the node address toggled
task automatic link_pair1_change(int step);
  mode_e       mode = (step % 2) ? MODE_PRP : MODE_HSR;
  bit   [47:0] addr = NODE_ADDR_B ^ (48'(step % 2) << 7);
  set_port(0, 2, port_ctrl(mode, 1'b1, 1'b0), addr);
  set_port(0, 3, port_ctrl(mode, 1'b1, 1'b1), addr);
  set_port(0, 5, port_ctrl(mode, 1'b1, 1'b0), addr);
  commit_ports(0, LINK_PAIR1_PORTS);
endtask

task automatic link_run(string label, mode_e mode, int first_id, int frames, int changes);
  rsp_axis_source source = rsp_tb_env::host_tx(0);
  rsp_frame       sent   [$];
  counters_t      earlier[NUM_PORTS];
  counters_t      later  [NUM_PORTS];
  bit             done;
  realtime        start;
  int             link_ports[3] = '{0, 1, 4};

  // Pair 0 as the RedBox, pair 1 as an HSR node on its own address
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit in_pair0 = port == 0 || port == 1 || port == 4;
    set_port(0, port, port_ctrl(in_pair0 ? mode : MODE_HSR, 1'b1, port == 1 || port == 3),
             in_pair0 ? NODE_ADDR : NODE_ADDR_B);
  end
  commit_ports(0, 7'h7F);
  wait_quiet(0);
  clear_all_ports(0);
  for (int port = 0; port < NUM_PORTS; port++) read_counters(0, port, earlier[port]);

  // Host frames to pair 0 while pair 1 commits
  done = 1'b0;
  start = $realtime;
  fork
    begin
      for (int i = 0; i < frames; i++) begin
        int       len = (i % 7 == 3) ? $urandom_range(1400, 1000) : $urandom_range(600, 40);
        rsp_frame frame = link_host_frame(first_id + i, len);
        source.send(frame.data, 4'd0);
        sent.push_back(frame);
        #(8ns * (len + 40) * (0.5 + $urandom_range(1000) / 1000.0));
      end
    end
    begin
      for (int step = 1; step <= changes; step++) begin
        #($urandom_range(15_000, 5_000) * 1ns);
        link_pair1_change(step);
      end
      done = 1'b1;
    end
  join
  rsp_tb_env::check(done, $sformatf("%s: pair 1 changes did not finish", label));
  rsp_tb_env::note($sformatf("%s: %0d host frames and %0d commits of pair 1 from %0.1f to %0.1f ns",
                             label, frames, changes, start, $realtime));
  wait_quiet(0, 10us);

  // Exactly once on every port of pair 0, with one sequence number
  foreach (sent[i]) begin
    int id = first_id + i;
    int seq = -1;
    int found[NUM_GMII];
    for (int port = 0; port < NUM_GMII; port++) begin
      rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
      found[port] = 0;
      foreach (phy.received[j]) begin
        if (link_frame_id(phy.received[j].data) != id) continue;
        found[port]++;
        if (port == 0) seq = phy.received[j].get16(16);
      end
    end
    rsp_tb_env::check(found[0] == 1 && found[1] == 1 && found[4] == 1, $sformatf(
                      "%s: frame %0d left port 0 %0d, port 1 %0d and the interlink %0d times",
                      label, id, found[0], found[1], found[4]));
    rsp_tb_env::check(found[2] == 0 && found[3] == 0 && found[5] == 0, $sformatf(
                      "%s: frame %0d left a port of pair 1", label, id));

    // Tags on the ring ports, untagged or a trailer with the same number on the interlink
    foreach (link_ports[k]) begin
      int          port = link_ports[k];
      rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
      bytes_t      expected;
      if (port == 4) begin
        expected = (mode == MODE_HSR_PRP) ? trailer_bytes(sent[i].data, 4'hA, 16'(seq)) :
            padded(sent[i].data);
      end else begin
        expected = tag_bytes(sent[i], 4'(port), 16'(seq));
      end
      foreach (phy.received[j]) begin
        if (link_frame_id(phy.received[j].data) != id) continue;
        rsp_tb_env::check(phy.received[j].fcs_ok && phy.received[j].data == expected, $sformatf(
                          "%s: frame %0d on port %0d: %s", label, id, port,
                          diff_text(phy.received[j].data, expected)));
      end
    end
  end

  // Nothing dropped on the way
  for (int port = 0; port < NUM_PORTS; port++) read_counters(0, port, later[port]);
  foreach (LINK_DROP_COUNTERS[c]) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      check_delta(label, port, earlier[port], later[port], LINK_DROP_COUNTERS[c], 0);
    end
  end
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (port != 2 && port != 3 && port != 5)
      check_delta(label, port, earlier[port], later[port], CNT_DROP_FLUSH, 0);
  end
endtask

task automatic test_redbox_link_other_commit();
  bring_up(0);
  link_run("HSR-SAN", MODE_HSR_SAN, 0, 80, 10);
  link_run("HSR-PRP", MODE_HSR_PRP, 1000, 80, 10);
endtask
