// DUP_SEQ_WRAP
// Pair 0 runs round four switches and one node played by the testbench, which sits on the link
// from node 3 to node 0. Its host frames carry sequence numbers across 0xFFFF to 0 and leave on
// both of its ports. Every switch must deliver each of them once.
task automatic test_dup_seq_wrap();
  localparam bit [47:0] OtherNode = 48'h0015_4E00_0150;
  localparam int Frames = 12;
  bytes_t sent[Frames];

  if (!ring_four_ready()) return;
  review_ring_bridged(4, 8'b0000_0111);
  review_drop_source[review_link(0, 0)] = OtherNode;
  review_drop_armed[review_link(0, 0)] = 1'b1;
  review_drop_source[review_link(3, 1)] = OtherNode;
  review_drop_armed[review_link(3, 1)] = 1'b1;
  ring_start(4);

  for (int i = 0; i < Frames; i++) begin
    bit [15:0] seq = 16'hFFFA + 16'(i);
    rsp_model_pkg::rsp_model_frame frame = ring_data_frame(i % 3 == 2 ? ring_node_addr(i % 4) : RING_GROUP,
                                                           OtherNode, $urandom_range(300, 60), i % 4 == 1);
    rsp_model_pkg::rsp_model_frame side_a = frame.copy();
    rsp_model_pkg::rsp_model_frame side_b = frame.copy();
    side_a.insert_hsr_tag(4'h0, seq);
    side_b.insert_hsr_tag(4'h1, seq);
    ring_phy_send(3, 1, side_a, 12);
    ring_phy_send(0, 0, side_b, 12);
    sent[i] = frame.data;

    // Switch hosts keep their own counters running meanwhile
    if (i % 2 == 0)
      model_probe.host_send(i % 4, ring_data_frame(RING_GROUP, ring_node_addr(i % 4), $urandom_range(200, 60)), 0);
    #($urandom_range(2000, 300) * 1ns);
  end
  ring_drain(20us);

  for (int i = 0; i < Frames; i++) begin
    bit [47:0] dst = {sent[i][0], sent[i][1], sent[i][2], sent[i][3], sent[i][4], sent[i][5]};
    for (int node = 0; node < 4; node++) begin
      int count = review_count_host(node, sent[i]);
      int want = (dst == RING_GROUP || dst == ring_node_addr(node)) ? 1 : 0;
      rsp_tb_env::check(count == want, $sformatf(
                        "frame with sequence number 0x%04x reached the host of n%0d %0d times, expected %0d",
                        16'hFFFA + 16'(i), node, count, want));
    end
  end
  review_check_once(4);
  review_check_bridges();
  review_model_check();
endtask

// DUP_FORGET_TIME
// With a forget time of two units (32,768 core cycles), a copy repeated after a quarter of it is
// discarded everywhere, and one repeated after three times as long is a new frame again.
task automatic test_dup_forget_time();
  localparam int Units = 2;
  localparam realtime Forget = Units * 16384 * 2.5ns;
  rsp_apb_master apb = rsp_tb_env::apb(0);
  rsp_frame      frames[3];
  bytes_t        host_bytes[3];
  counters_t     start_counts[NUM_RING];
  counters_t     end_counts;
  int unsigned   duplicates;
  int            expected[3];
  realtime       start;

  ring_start(1);
  apb.write_ok(REG_FORGET_TIME, Units);
  for (int i = 0; i < 3; i++) begin
    frames[i] = tagged_frame(GROUP_ADDR, RING_FOREIGN_BASE + 48'h70 + 48'(i), $urandom_range(300, 60),
                             16'h1000 + 16'(i));
    host_bytes[i] = untagged(frames[i]);
  end

  // First copies
  start = $realtime;
  rsp_tb_env::phy(0, 0).send(frames[0]);
  rsp_tb_env::phy(0, 1).send(frames[1]);
  rsp_tb_env::phy(0, 2).send(frames[2]);
  #5us;
  rsp_tb_env::node(0).cycles(1);
  for (int port = 0; port < NUM_RING; port++) read_counters(0, port, start_counts[port]);

  // Repeats inside the forget time, on both ring ports
  #(Forget / 4 - ($realtime - start));
  rsp_tb_env::phy(0, 0).send(frames[0].copy());
  rsp_tb_env::phy(0, 1).send(frames[0].copy());
  rsp_tb_env::phy(0, 0).send(frames[1].copy());
  rsp_tb_env::phy(0, 3).send(frames[2].copy());
  #10us;
  rsp_tb_env::node(0).cycles(1);
  for (int i = 0; i < 3; i++) begin
    int count = review_count_host(0, host_bytes[i]);
    rsp_tb_env::check(count == 1, $sformatf("frame %0d reached the host %0d times inside the forget time",
                                            i, count));
  end
  rsp_tb_env::check(review_count_tx(0, 1, RING_FOREIGN_BASE + 48'h70, 16'h1000) == 1,
                    "frame 0 repeated inside the forget time left port 1 again");
  rsp_tb_env::check(review_count_tx(0, 0, RING_FOREIGN_BASE + 48'h70, 16'h1000) == 0,
                    "frame 0 left port 0, on which it arrived");
  rsp_tb_env::check(review_count_tx(0, 0, RING_FOREIGN_BASE + 48'h71, 16'h1001) == 1,
                    "frame 1 repeated inside the forget time did not stop at port 0 once");
  rsp_tb_env::check(review_count_tx(0, 2, RING_FOREIGN_BASE + 48'h72, 16'h1002) == 0,
                    "frame 2 went back out of port 2, on which it arrived");
  // Where a discard is counted is left open, so only its total over the ring ports is checked.
  duplicates = 0;
  for (int port = 0; port < NUM_RING; port++) begin
    read_counters(0, port, end_counts);
    duplicates += delta(start_counts[port], end_counts, CNT_DUPLICATE);
  end
  rsp_tb_env::check(duplicates >= 4, $sformatf(
                    "DUPLICATE of the ring ports moved by %0d for four discarded copies", duplicates));

  // Repeats well after the forget time are new frames
  #(3 * Forget - ($realtime - start));
  rsp_tb_env::phy(0, 0).send(frames[0].copy());
  rsp_tb_env::phy(0, 3).send(frames[2].copy());
  #10us;
  expected = '{2, 1, 2};
  for (int i = 0; i < 3; i++) begin
    int count = review_count_host(0, host_bytes[i]);
    rsp_tb_env::check(count == expected[i], $sformatf(
                      "frame %0d reached the host %0d times after the forget time, expected %0d", i, count,
                      expected[i]));
  end
  rsp_tb_env::check(review_count_tx(0, 1, RING_FOREIGN_BASE + 48'h70, 16'h1000) == 2,
                    "frame 0 repeated after the forget time did not leave port 1 again");
  rsp_tb_env::check(review_count_tx(0, 2, RING_FOREIGN_BASE + 48'h72, 16'h1002) == 1,
                    "frame 2 repeated on port 3 after the forget time did not leave port 2");
endtask

// DUP_CLOSE_COPIES
// Node 1 gets the two copies of a frame from a node outside the ring within a few nanoseconds,
// one on each ring port, and the copy that starts first ends with a bad FCS. The testbench puts
// both on the links into node 1. Every switch must deliver the good copy once, node 1 must send
// it on out of the other port, and no link may carry it twice.
task automatic test_dup_close_copies();
  localparam bit [47:0] OtherNode = RING_FOREIGN_BASE + 48'h60;
  int        frames = test_count("frames", 8);
  bytes_t    sent[];
  bit [15:0] seqs[];
  int        good_port[];

  if (!ring_four_ready()) return;
  sent = new[frames];
  seqs = new[frames];
  good_port = new[frames];
  review_ring_bridged(4);
  ring_start(4);

  for (int i = 0; i < frames; i++) begin
    rsp_model_pkg::rsp_model_frame frame = ring_data_frame(RING_GROUP, OtherNode,
                                                           $urandom_range(800, 300));
    rsp_model_pkg::rsp_model_frame copies[2];
    int errored = i % 2;  // port of node 1 that gets the errored copy, which starts first
    seqs[i] = 16'h2000 + 16'(i);
    sent[i] = frame.data;
    good_port[i] = 1 - errored;
    for (int side = 0; side < 2; side++) begin
      copies[side] = frame.copy();
      copies[side].insert_hsr_tag({3'd0, 1'(1 - side)}, seqs[i]);
    end
    copies[errored].fcs_ok = 1'b0;
    ring_phy_send(1, errored, copies[errored], 12);
    #((i / 2) * 2ns);
    ring_phy_send(1, 1 - errored, copies[1 - errored], 12);
    #60us;
  end
  ring_drain(20us);

  for (int i = 0; i < frames; i++) begin
    int      onward = review_count_tx(1, 1 - good_port[i], OtherNode, seqs[i]);
    realtime start[2] = '{-1.0, -1.0};
    for (int port = 0; port < 2; port++) begin
      rsp_gmii_phy phy = rsp_tb_env::phy(1, port);
      foreach (phy.delivered[j]) begin
        rsp_frame frame = phy.delivered[j];
        if (frame.data.size() < 20 || frame.src() != OtherNode) continue;
        if (frame.get16(frame.type_offset() + 4) == seqs[i] && start[port] < 0)
          start[port] = frame.sfd_time;
      end
    end
    rsp_tb_env::check(start[0] >= 0 && start[1] >= 0 && start[1 - good_port[i]] <= start[good_port[i]]
                      && start[good_port[i]] - start[1 - good_port[i]] < 20ns, $sformatf(
                      "setup: copies of frame 0x%04x reached n1 at %0.3f and %0.3f ns", seqs[i],
                      start[0], start[1]));
    for (int node = 0; node < 4; node++) begin
      int count = review_count_host(node, sent[i]);
      rsp_tb_env::check(count == 1, $sformatf(
                        "frame 0x%04x reached the host of n%0d %0d times, expected once", seqs[i],
                        node, count));
    end
    rsp_tb_env::check(onward == 1, $sformatf(
                      "n1 sent the good copy of frame 0x%04x out of port %0d %0d times, expected once",
                      seqs[i], 1 - good_port[i], onward));
  end
  review_check_once(4);
  review_check_bridges();
  review_model_check();
endtask
