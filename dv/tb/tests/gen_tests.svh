// GENERATOR SYNC MODES

// Origin plus corrections of a generator Sync against the PTP time of its SFD. The transmit
// timestamp lies within +-1.25 ns of the edge, and the origin leaves out the fraction of a
// nanosecond below it.
localparam real GEN_SFD_LOW_NS = -2.25;
localparam real GEN_SFD_HIGH_NS = 1.25;

// Follow_Up of a Sync copy as the generator description gives it, before the port's format
function automatic rsp_model_pkg::rsp_model_frame gen_follow_up(int group, bit [15:0] seq_id,
                                                                rsp_model_pkg::model_gen_t gen,
                                                                bit [79:0] origin);
  rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::model_make_gen(1'b0, group, seq_id, gen);
  int at = rsp_model_pkg::ETH_HDR_BYTES;
  frame.data[at] = {gen.transport, 4'h8};
  frame.data[at+32] = 8'h02;
  for (int i = 0; i < 10; i++) frame.data[at+34+i] = origin[79-8*i-:8];
  return frame;
endfunction

function automatic bit [79:0] gen_origin(rsp_model_pkg::rsp_model_frame frame);
  bit [79:0] origin;
  int at = frame.ptp_offset();
  for (int i = 0; i < 10; i++) origin[79-8*i-:8] = frame.data[at+34+i];
  return origin;
endfunction

// The port's format: tagged with the node's number on a ring port, padded only on an interlink
function automatic void gen_format(rsp_model_pkg::rsp_model_frame expected, int port,
                                   rsp_model_pkg::rsp_model_frame seen);
  expected.pad();
  if (port < 4) expected.insert_hsr_tag({3'd0, 1'(port)}, seen.hsr_seq());
endfunction

// Error of origin plus corrections against the PTP time at the SFD. The counters read k x 2.5 ns
// after the k-th edge since the core reset, and nothing sets, slews or tunes them in this test,
// so the PTP time at an edge is its distance from that reset.
function automatic real gen_sfd_error(bit [79:0] origin, longint correction, realtime sfd);
  real origin_ns = real'(longint'(origin[79:32])) * 1.0e9 + real'(longint'(origin[31:0]));
  real sfd_ns = (sfd - rsp_tb_env::node(0).released_at) / 1ns;
  return origin_ns + real'(correction) / 65536.0 - sfd_ns;
endfunction

// GEN_TWO_STEP_SMOKE
// One node as grandmaster on all six ports, pair 0 an HSR-SAN RedBox and pair 1 an HSR-PRP
// RedBox. It sends one-step Syncs first and two-step Syncs after GEN_CTRL.TWO_STEP is set. On
// every port each frame must match the generator description in the port's format byte for byte,
// a two-step Sync must be followed by its Follow_Up before the next Sync, and the origin plus the
// corrections of Sync and Follow_Up must give the PTP time of the Sync's SFD on that port.
task automatic test_gen_two_step_smoke();
  localparam realtime OneStepRun = 60us;
  localparam realtime TwoStepRun = 120us;
  localparam realtime SyncInterval = 10us;
  rsp_model_pkg::model_gen_t gen = bmc_gen_settings(0, 8'd128);
  bit [31:0] control;
  bit [31:0] word;
  bit [31:0] sent_before[2];
  bit [31:0] sent_after[2];
  bit [31:0] late;
  realtime switched_at;
  int from[6];
  int one_step_total = 0;
  int two_step_total = 0;
  real worst = 0.0;

  ring_start(1);
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit in_pair1 = port == 2 || port == 3 || port == 5;
    set_port(0, port, port_ctrl(in_pair1 ? MODE_HSR_PRP : MODE_HSR_SAN, 1'b1,
                                port == 1 || port == 3 || port == 5, port == 5 ? 3'd3 : 3'd0),
             ring_node_addr(0));
  end
  commit_ports(0, 7'h7F);
  bmc_configure(0, 6'h3F, gen);
  #((BMC_TIMEOUT_TICKS + 2 * BMC_HOLDOFF_TICKS + 2 * BMC_SWEEP_TICKS) * BMC_TICK);
  bmc_read(0, REG_BMC_STATE, word);
  rsp_tb_env::check(word == ((32'h1 << BMC_GRANDMASTER) | 32'o222222), $sformatf(
                    "BMC_STATE 0x%08h with no Announce heard, every port MASTER expected", word));

  // One-step, then two-step
  for (int port = 0; port < 6; port++) from[port] = rsp_tb_env::phy(0, port).received.size();
  #(OneStepRun);
  bmc_read(0, REG_GEN_CTRL, control);
  bmc_read(0, REG_GEN_SYNC_SENT, sent_before[0]);
  bmc_read(0, REG_GEN_FOLLOW_UP_SENT, sent_before[1]);
  bmc_write(0, REG_GEN_CTRL, control | GEN_TWO_STEP);
  switched_at = $realtime;
  #(TwoStepRun);
  bmc_write(0, REG_GEN_CTRL, control & ~GEN_ENABLE);
  #(SyncInterval);
  bmc_read(0, REG_GEN_SYNC_SENT, sent_after[0]);
  bmc_read(0, REG_GEN_FOLLOW_UP_SENT, sent_after[1]);
  bmc_read(0, REG_GEN_LATE, late);

  for (int port = 0; port < 6; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    int group = port < 4 ? port / 2 : port - 2;
    int one_step = 0;
    int two_step = 0;
    bit owed = 1'b0;
    rsp_model_pkg::rsp_model_frame sync;
    realtime sync_sfd;
    for (int i = from[port]; i < phy.received.size(); i++) begin
      rsp_model_pkg::rsp_model_frame seen = rsp_model_pkg::rsp_model_probe::from_tb(
          phy.received[i]
      );
      rsp_model_pkg::rsp_model_frame expected;
      bit [15:0] seq;
      real error_ns;
      if (!seen.is_ptp() || seen.src() != gen.src_mac || seen.ptp_msg() == 4'hB) continue;
      seq = seen.ptp_seq_id();
      rsp_tb_env::check(seen.fcs_ok, $sformatf("p%0d frame %0d: bad FCS", port, i + 1));

      if (seen.ptp_msg() == 4'h0) begin
        rsp_tb_env::check(!owed, $sformatf("p%0d: Sync seq %0d before the Follow_Up of seq %0d",
                                           port, seq, owed ? sync.ptp_seq_id() : 0));
        if (phy.received[i].sfd_time < switched_at)
          rsp_tb_env::check(!seen.ptp_two_step(), $sformatf(
                            "p%0d: Sync seq %0d is two-step before TWO_STEP was set", port, seq));
        if (phy.received[i].sfd_time > switched_at + SyncInterval)
          rsp_tb_env::check(seen.ptp_two_step(), $sformatf(
                            "p%0d: Sync seq %0d is one-step after TWO_STEP was set", port, seq));
        expected = rsp_model_pkg::model_make_gen(1'b0, group, seq, gen);
        if (seen.ptp_two_step()) expected.data[rsp_model_pkg::ETH_HDR_BYTES+6] = 8'h02;
        for (int b = 34; b < 44; b++)
          expected.data[rsp_model_pkg::ETH_HDR_BYTES+b] = seen.data[seen.ptp_offset()+b];
        expected.set_ptp_correction(seen.ptp_correction());
        gen_format(expected, port, seen);
        rsp_tb_env::check(seen.data == expected.data, $sformatf(
                          "p%0d frame %0d: Sync seq %0d differs: %s", port, i + 1, seq,
                          diff_text(seen.data, expected.data)));
        if (seen.ptp_two_step()) begin
          owed = 1'b1;
          sync = seen;
          sync_sfd = phy.received[i].sfd_time;
        end else begin
          error_ns = gen_sfd_error(gen_origin(seen), seen.ptp_correction(),
                                   phy.received[i].sfd_time);
          if (error_ns * error_ns > worst * worst) worst = error_ns;
          rsp_tb_env::check(error_ns >= GEN_SFD_LOW_NS && error_ns <= GEN_SFD_HIGH_NS, $sformatf(
                            "p%0d: one-step Sync seq %0d origin plus correction %0.3f ns off its SFD",
                            port, seq, error_ns));
          one_step++;
        end

      end else if (seen.ptp_msg() == 4'h8) begin
        rsp_tb_env::check(owed && seq == sync.ptp_seq_id(), $sformatf(
                          "p%0d frame %0d: Follow_Up seq %0d without its two-step Sync", port,
                          i + 1, seq));
        if (!owed) continue;
        expected = gen_follow_up(group, seq, gen, gen_origin(sync));
        gen_format(expected, port, seen);
        rsp_tb_env::check(seen.data == expected.data, $sformatf(
                          "p%0d frame %0d: Follow_Up seq %0d differs: %s", port, i + 1, seq,
                          diff_text(seen.data, expected.data)));
        if (port < 4)
          rsp_tb_env::check(seen.hsr_seq() == 16'(sync.hsr_seq() + 1), $sformatf(
                            "p%0d: Follow_Up seq %0d has HSR number %0d after %0d of its Sync",
                            port, seq, seen.hsr_seq(), sync.hsr_seq()));
        error_ns = gen_sfd_error(gen_origin(seen), sync.ptp_correction() + seen.ptp_correction(),
                                 sync_sfd);
        if (error_ns * error_ns > worst * worst) worst = error_ns;
        rsp_tb_env::check(error_ns >= GEN_SFD_LOW_NS && error_ns <= GEN_SFD_HIGH_NS, $sformatf(
                          "p%0d: two-step Sync seq %0d origin plus corrections %0.3f ns off its SFD",
                          port, seq, error_ns));
        owed = 1'b0;
        two_step++;

      end else begin
        rsp_tb_log::error($sformatf("p%0d frame %0d: generator frame of messageType %0d", port,
                                    i + 1, seen.ptp_msg()));
      end
    end
    rsp_tb_env::check(!owed, $sformatf("p%0d: the last two-step Sync has no Follow_Up", port));
    rsp_tb_env::check(one_step >= 4 && two_step >= 10, $sformatf(
                      "p%0d: %0d one-step Syncs and %0d two-step pairs", port, one_step,
                      two_step));
    one_step_total += one_step;
    two_step_total += two_step;
  end

  // One frame per group, and a Follow_Up for every two-step Sync
  rsp_tb_env::check(sent_before[1] == 0, $sformatf(
                    "GEN_FOLLOW_UP_SENT is %0d before two-step", sent_before[1]));
  rsp_tb_env::check(sent_after[1] > 0 && sent_after[1] - sent_before[1] <=
                    sent_after[0] - sent_before[0] + 4 && sent_after[1] - sent_before[1] + 4 >=
                    sent_after[0] - sent_before[0], $sformatf(
                    "GEN_SYNC_SENT moved by %0d and GEN_FOLLOW_UP_SENT by %0d in two-step",
                    sent_after[0] - sent_before[0], sent_after[1] - sent_before[1]));
  rsp_tb_env::check(late == 0, $sformatf("GEN_LATE is %0d", late));
  $display(
      "MEASURE gen_two_step_smoke %0d one-step Syncs and %0d two-step pairs on six ports, worst origin plus correction against the SFD %0.3f ns",
      one_step_total, two_step_total, worst);
endtask

// Offset of a slave's PTP time against the master's, from one snapshot on each. Both counters run
// at the nominal rate, so the master's time at the slave's snapshot edge follows from its own.
task automatic gen_time_offset(int master, int slave, output real offset_ns);
  longint ptp_ns[2];
  realtime at[2];
  int nodes[2] = '{master, slave};
  for (int i = 0; i < 2; i++) begin
    rsp_apb_master apb = rsp_tb_env::apb(nodes[i]);
    bit [31:0] value[3];
    bmc_apb_key[nodes[i]].get(1);
    apb.write_ok(REG_TIME_SNAP, 32'h1);
    at[i] = apb.last_done - 2.5ns;
    apb.read_ok(REG_SNAP_SEC_HI, value[0]);
    apb.read_ok(REG_SNAP_SEC_LO, value[1]);
    apb.read_ok(REG_SNAP_NS, value[2]);
    bmc_apb_key[nodes[i]].put(1);
    ptp_ns[i] = longint'({value[0][15:0], value[1]}) * 64'd1_000_000_000 + longint'(value[2]);
  end
  offset_ns = real'(ptp_ns[1] - ptp_ns[0]) - (at[1] - at[0]) / 1ns;
endtask

// GEN_TWO_STEP_SLAVE
// Four nodes with both pairs cabled as rings. Node 0 is the best clock, sends two-step Syncs and
// has its PTP time set far from the others. Every other node must take its Syncs as a slave: the
// neighbours of node 0 get the two-step Sync and its Follow_Up, node 2 only Syncs converted on the
// way. Peer delay runs on every ring port, because a link of the harness delays the SFD by one
// port clock. Each slave's servo must step once, lose no Follow_Up and then hold its PTP time
// within 10 ns of node 0's. With nominal clocks the error is that of the link delays (2.5 ns per
// link), the time stamps on the path (two per hop), the origin's lost fraction and the snapshots.
task automatic test_gen_two_step_slave();
  localparam int Nodes = 4;
  localparam longint MasterSec = 64'd1_000;
  localparam longint MasterNs = 64'd123_456_789;
  localparam real LimitNs = 10.0;
  int settle_us = test_count("settle_us", 150);
  int reads = test_count("reads", 4);
  rsp_model_pkg::model_gen_t gen[Nodes];
  bit [31:0] control;
  bit [31:0] word;

  if (!ring_four_ready()) return;
  ring_cable(Nodes);
  ring_start(Nodes);

  rsp_tb_env::apb(0).write_ok(REG_SET_SEC_HI, 32'(MasterSec >> 32));
  rsp_tb_env::apb(0).write_ok(REG_SET_SEC_LO, 32'(MasterSec));
  rsp_tb_env::apb(0).write_ok(REG_SET_NS, 32'(MasterNs));
  rsp_tb_env::apb(0).write_ok(REG_TIME_SET, 32'h1);
  for (int node = 0; node < Nodes; node++) begin
    pd_configure(node, 25, 2, 3);
    rsp_tb_env::apb(node).write_ok(REG_PD_CTRL, 32'h0F);
  end

  for (int node = 0; node < Nodes; node++) begin
    gen[node] = bmc_gen_settings(node, node == 0 ? 8'd90 : 8'd128);
    bmc_configure(node, 6'h0F, gen[node]);
    if (node == 0) begin
      bmc_read(0, REG_GEN_CTRL, control);
      bmc_write(0, REG_GEN_CTRL, control | GEN_TWO_STEP);
      continue;
    end
    bmc_write(node, REG_SLEW_RATE, 32'h1000);
    bmc_write(node, REG_SERVO_WINDOW, 32'd3_200);
    bmc_write(node, REG_SERVO_KP, 32'd256);
    bmc_write(node, REG_SERVO_KI, 32'd0);
    bmc_write(node, REG_SERVO_CTRL, SERVO_ENABLE | SERVO_STEP | SERVO_FROM_BMC);
  end
  #((BMC_TIMEOUT_TICKS + 2 * BMC_HOLDOFF_TICKS + 2 * BMC_SWEEP_TICKS) * BMC_TICK + settle_us * 1us);

  bmc_read(0, REG_BMC_STATE, word);
  rsp_tb_env::check(word[BMC_GRANDMASTER], $sformatf("n0 is not grandmaster, BMC_STATE 0x%08h",
                                                     word));
  bmc_read(0, REG_GEN_FOLLOW_UP_SENT, word);
  rsp_tb_env::check(word > 0, "n0 sent no Follow_Up");
  for (int node = 1; node < Nodes; node++) begin
    bit [31:0] samples[2];
    bit [31:0] steps;
    bit [31:0] lost;
    bit [31:0] pairs;
    real offset_ns;
    int slaves = 0;
    bmc_read(node, REG_BMC_STATE, word);
    for (int port = 0; port < 4; port++) slaves += int'(word[3*port+:3] == STATE_SLAVE);
    rsp_tb_env::check(slaves == 2, $sformatf("n%0d has %0d slave ports, BMC_STATE 0x%08h", node,
                                             slaves, word));
    bmc_read(node, REG_SERVO_SAMPLES, samples[0]);
    #50us;
    bmc_read(node, REG_SERVO_SAMPLES, samples[1]);
    bmc_read(node, REG_SERVO_STEPS, steps);
    bmc_read(node, REG_SERVO_FU_LOST, lost);
    bmc_read(node, REG_SERVO_PAIRS, pairs);
    rsp_tb_env::check(steps == 1, $sformatf("n%0d servo stepped %0d times", node, steps));
    rsp_tb_env::check(lost == 0, $sformatf("n%0d servo lost %0d Follow_Ups", node, lost));
    rsp_tb_env::check(samples[1] - samples[0] >= 6, $sformatf(
                      "n%0d servo took %0d samples in 50 us", node, samples[1] - samples[0]));
    rsp_tb_env::check(pairs > 0, $sformatf("n%0d servo combined no pair", node));
    for (int i = 0; i < reads; i++) begin
      gen_time_offset(0, node, offset_ns);
      rsp_tb_env::check(offset_ns >= -LimitNs && offset_ns <= LimitNs, $sformatf(
                        "n%0d PTP time %0.2f ns off node 0", node, offset_ns));
      $display("MEASURE gen_two_step_slave n%0d offset %0.2f ns, %0d samples in 50 us", node,
               offset_ns, samples[1] - samples[0]);
      #7us;
    end
  end
endtask
