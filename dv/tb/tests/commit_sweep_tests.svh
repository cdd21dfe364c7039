// COMMIT SWEEP SETTINGS
localparam realtime SWEEP_CORE_PERIOD = 2.5ns;
localparam realtime SWEEP_BYTE_TIME = 8ns;
localparam int SWEEP_LEAD_EDGES = 8;  // receive edges from the reference edge to the preamble
localparam int SWEEP_RX_BEFORE = 36;  // first cycle, counted from the SFD
localparam int SWEEP_RX_LENGTH = 64;  // frame length with FCS
localparam int SWEEP_RX_AFTER = 20;  // cycles swept past the last byte
localparam int SWEEP_BOUNDARY_MAX = 60;  // latest switch to the old set, 150 ns after the SFD
localparam int SWEEP_OTHER_COPY_CYCLES = 120;  // second copy of the other-copy run, 300 ns late

typedef enum int {
  SWEEP_OUT_NEW  = 0,
  SWEEP_OUT_OLD  = 1,
  SWEEP_OUT_NONE = 2
} sweep_outcome_e;

// Receive sweep variants: which ports are committed, their sets before and after, the frame
typedef enum int {
  RX_HSR_ADDR,    // HSR node, node address of both ring ports, unicast to the new address
  RX_HSR_TO_SAN,  // HSR node to HSR-SAN RedBox, group frame
  RX_SAN_ADDR,    // HSR-SAN RedBox, node address of the pair, unicast to the new address
  RX_OTHER_COPY   // HSR node, node address of port 0, group frame with its copy on port 1
} rx_variant_e;

// Copies counted in a receive trial
typedef struct packed {
  int trial_ring;  // trial frame on port 1
  int trial_link;  // trial frame on the interlink
  int trial_host;  // trial frame at the host from port 0
  int copy_host;   // copy from port 1 at the host
  int copy_ring;   // copy from port 1 on port 0
  int copy_link;   // copy from port 1 on the interlink
  int next_ring;   // next frame on port 1
  int next_link;   // next frame on the interlink
  int next_host;   // next frame at the host
} rx_counts_t;

// SETTINGS OF A VARIANT
function automatic bit [6:0] rx_commit_mask(rx_variant_e variant);
  case (variant)
    RX_HSR_ADDR: return 7'h03;
    RX_OTHER_COPY: return 7'h01;
    default: return PAIR0_PORTS;
  endcase
endfunction

function automatic bit [31:0] rx_ctrl(rx_variant_e variant, int port, bit after);
  mode_e mode = MODE_HSR;
  if (variant == RX_SAN_ADDR || (variant == RX_HSR_TO_SAN && after)) mode = MODE_HSR_SAN;
  return port_ctrl(mode, 1'b1, port == 1 || port == 3);
endfunction

function automatic bit [47:0] rx_addr(rx_variant_e variant, bit after);
  return (after && variant != RX_HSR_TO_SAN) ? NODE_ADDR_B : NODE_ADDR;
endfunction

function automatic string rx_variant_name(rx_variant_e variant);
  case (variant)
    RX_HSR_ADDR: return "HSR node, new node address";
    RX_HSR_TO_SAN: return "HSR node to HSR-SAN RedBox";
    RX_SAN_ADDR: return "HSR-SAN RedBox, new node address";
    default: return "HSR node, new node address, other copy in flight";
  endcase
endfunction

// Copies the forwarding tables give for a trial handled wholly under one set. A forward commit
// goes from the first set of the variant to the second, and the next trial commits back. The
// copy from port 1 carries the trial frame's key and comes after the commit: it is a first frame
// of the new epoch when the trial frame was handled under the old set, and a duplicate otherwise.
function automatic rx_counts_t rx_expected(rx_variant_e variant, sweep_outcome_e outcome,
                                           bit forward);
  rx_counts_t counts = '{default: 0};
  bit         old = outcome == SWEEP_OUT_OLD;
  case (variant)
    RX_HSR_ADDR: begin
      counts.trial_ring = old;
      counts.trial_host = !old;
      counts.copy_host  = old;
      counts.next_host  = 1;
    end
    RX_HSR_TO_SAN: begin
      counts.trial_ring = 1;
      counts.trial_link = old ? !forward : forward;
      counts.trial_host = 1;
      counts.copy_host  = old;
      counts.copy_ring  = old;
      counts.copy_link  = old && forward;
      counts.next_ring  = 1;
      counts.next_link  = forward;
      counts.next_host  = 1;
    end
    RX_SAN_ADDR: begin
      counts.trial_ring = old;
      counts.trial_link = old;
      counts.trial_host = !old;
      counts.copy_host  = old;
      counts.next_host  = 1;
    end
    default: ;
  endcase
  return counts;
endfunction

function automatic string rx_counts_text(rx_counts_t counts);
  return $sformatf(
      "trial p1 %0d p4 %0d host %0d, copy host %0d p0 %0d p4 %0d, next p1 %0d p4 %0d host %0d",
      counts.trial_ring,
      counts.trial_link,
      counts.trial_host,
      counts.copy_host,
      counts.copy_ring,
      counts.copy_link,
      counts.next_ring,
      counts.next_link,
      counts.next_host
  );
endfunction

// FRAME MATCHING
function automatic int sweep_good_copies(rsp_gmii_phy phy, int first, int last, bytes_t expected,
                                         ref int errored);
  int count = 0;
  for (int i = first; i < last; i++) begin
    if (phy.received[i].data == expected) begin
      if (phy.received[i].fcs_ok) count++;
      else errored++;
    end
  end
  return count;
endfunction

// Frames on a port since `first` that match none of the expected byte strings
function automatic int sweep_stray_frames(rsp_gmii_phy phy, int first, bytes_t known[$]);
  int count = 0;
  for (int i = first; i < phy.received.size(); i++) begin
    bit found = 1'b0;
    foreach (known[j]) found |= phy.received[i].data == known[j];
    if (!found || !phy.received[i].fcs_ok) count++;
  end
  return count;
endfunction

function automatic int sweep_host_copies(rsp_axis_sink host, int first, int last, bytes_t expected,
                                         int port, ref int sets[$]);
  int count = 0;
  for (int i = first; i < last; i++) begin
    if (host_match(
            host.packets[i].data, expected
        ) && host.packets[i].status[51:49] == 3'(port)) begin
      count++;
      sets.push_back(host.packets[i].status[60]);
    end
  end
  return count;
endfunction

// COMMIT PLACEMENT
// Waits on core edges until a write started now completes at or after `target`, then writes
// COMMIT. The APB master completes a write two edges after the edge it was called on.
task automatic sweep_commit_at(int node, realtime target, bit [6:0] mask);
  rsp_node       sw = rsp_tb_env::node(node);
  rsp_apb_master apb = rsp_tb_env::apb(node);
  sw.cycles(1);
  while ($realtime + 2 * SWEEP_CORE_PERIOD < target - 1ps) sw.cycles(1);
  apb.write_ok(REG_COMMIT, {25'h0, mask});
endtask

// Core cycle of a completed write counted from a clock edge: cycle k completes in
// [origin + k periods, origin + k + 1 periods)
function automatic int sweep_cycle(realtime origin, realtime at);
  return int'($floor((at - origin) / SWEEP_CORE_PERIOD + 1.0e-6));
endfunction

task automatic sweep_write_sets(int node, bit [6:0] mask, rx_variant_e variant, bit after);
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (mask[port]) set_port(node, port, rx_ctrl(variant, port, after), rx_addr(variant, after));
  end
endtask

task automatic sweep_settle(int node, realtime ns);
  rsp_tb_env::node(node).cycles(int'(ns / SWEEP_CORE_PERIOD));
endtask

// RECEIVE SWEEP
// One trial: the trial frame enters port 0 while COMMIT lands in cycle k of its reception. The
// copy with the same key enters port 1 and a next frame enters port 0 once the commit is done.
// Returns the outcome the copies fit, or SWEEP_OUT_NONE.
task automatic rx_trial(rx_variant_e variant, int k, int trial, bit forward,
                        output sweep_outcome_e outcome);
  rsp_node sw = rsp_tb_env::node(0);
  rsp_apb_master apb = rsp_tb_env::apb(0);
  rsp_axis_sink host = rsp_tb_env::host_rx(0);
  rsp_gmii_phy ring_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy ring_b = rsp_tb_env::phy(0, 1);
  rsp_gmii_phy link = rsp_tb_env::phy(0, 4);
  bit [6:0] mask = rx_commit_mask(variant);
  bit [47:0] dst = variant == RX_HSR_TO_SAN || variant == RX_OTHER_COPY ? GROUP_ADDR : rx_addr(
      variant, forward
  );
  bit [15:0] seq = 16'h1000 + 16'(trial * 2);
  rsp_frame frame = tagged_frame(dst, PEER_ADDR, SWEEP_RX_LENGTH - FCS_BYTES, seq, 4'h0);
  rsp_frame copy = frame.copy();
  rsp_frame next = tagged_frame(dst, PEER_ADDR, SWEEP_RX_LENGTH - FCS_BYTES, seq + 1, 4'h0);
  int first_a = ring_a.received.size();
  int first_b = ring_b.received.size();
  int first_link = link.received.size();
  int first_host = host.packets.size();
  int first_in = ring_a.delivered.size();
  int mid_b;
  int mid_link;
  int mid_host;
  int end_a;
  int end_b;
  int end_link;
  int end_host;
  int errored = 0;
  int sets[$];
  int copy_sets[$];
  int next_sets[$];
  bit old_set;
  realtime reference;
  realtime sfd;
  int landed;
  rx_counts_t seen;
  rx_counts_t expect_old;
  rx_counts_t expect_new;
  bytes_t known_a[$];
  bytes_t known_b[$];
  bytes_t known_link[$];
  int strays;
  int host_total;
  string host_set;
  string text;

  copy.put16(14, {4'h1, frame.get16(14) & 16'h0FFF});
  sweep_write_sets(0, mask, variant, forward);
  read_set_indices(0);
  old_set = active_set(0);

  // Trial frame and COMMIT, placed from one receive edge
  @(posedge ring_a.vif.rx_clk);
  reference = $realtime;
  sfd = reference + (SWEEP_LEAD_EDGES + frame.preamble + 1) * SWEEP_BYTE_TIME;
  fork
    begin
      repeat (SWEEP_LEAD_EDGES) @(posedge ring_a.vif.rx_clk);
      ring_a.send(frame);
      if (variant == RX_OTHER_COPY) begin
        repeat (SWEEP_OTHER_COPY_CYCLES * 5 / 16) @(posedge ring_b.vif.rx_clk);
        ring_b.send(copy);
      end
    end
    sweep_commit_at(0, sfd + k * SWEEP_CORE_PERIOD, mask);
  join
  ring_a.wait_idle(20_000);
  ring_b.wait_idle(20_000);
  rsp_tb_env::check(
      ring_a.delivered.size() == first_in + 1 && ring_a.delivered[first_in].sfd_time == sfd,
      $sformatf("k %0d: trial frame not on port 0 at %0.1f ns", k, sfd));
  landed = sweep_cycle(sfd, apb.last_done);
  rsp_tb_env::check(landed == k, $sformatf(
                    "COMMIT meant for cycle %0d landed in cycle %0d", k, landed));
  wait_commit_done(0, mask);
  sweep_settle(0, 1200);
  mid_b = ring_b.received.size();
  mid_link = link.received.size();
  mid_host = host.packets.size();

  // Copy of the same key on port 1, next frame on port 0
  // The next frame follows the copy by a microsecond, because two ring frames that end together
  // and both go to the interlink are checked on their own (redbox_ends_together).
  if (variant != RX_OTHER_COPY) begin
    ring_b.send(copy);
    sweep_settle(0, 1000);
  end
  ring_a.send(next);
  ring_a.wait_idle(20_000);
  ring_b.wait_idle(20_000);
  sweep_settle(0, 1200);

  // Count every copy
  end_a = ring_a.received.size();
  end_b = ring_b.received.size();
  end_link = link.received.size();
  end_host = host.packets.size();
  if (variant == RX_OTHER_COPY) mid_host = end_host;
  seen.trial_ring = sweep_good_copies(ring_b, first_b, mid_b, frame.data, errored);
  seen.trial_link = sweep_good_copies(link, first_link, mid_link, padded(untagged(frame)), errored);
  seen.trial_host = sweep_host_copies(host, first_host, mid_host, untagged(frame), 0, sets);
  seen.copy_host = sweep_host_copies(host, first_host, end_host, untagged(copy), 1, copy_sets);
  seen.copy_ring = sweep_good_copies(ring_a, first_a, end_a, copy.data, errored);
  seen.copy_link = sweep_good_copies(link, mid_link, end_link, padded(untagged(copy)), errored);
  seen.next_ring = sweep_good_copies(ring_b, first_b, end_b, next.data, errored);
  seen.next_link = sweep_good_copies(link, mid_link, end_link, padded(untagged(next)), errored);
  seen.next_host = sweep_host_copies(host, first_host, end_host, untagged(next), 0, next_sets);
  known_a = '{copy.data};
  known_b = '{frame.data, next.data};
  known_link = '{padded(untagged(frame)), padded(untagged(next))};
  strays = sweep_stray_frames(ring_a, first_a, known_a) + sweep_stray_frames(
      ring_b, first_b, known_b) + sweep_stray_frames(link, first_link, known_link);
  host_total = seen.trial_host + seen.copy_host + seen.next_host;
  rsp_tb_env::check(errored == 0 && strays == 0 && host.packets.size() == first_host + host_total,
                    $sformatf(
                    "k %0d: %0d errored and %0d unknown frames, host got %0d frames",
                    k,
                    errored,
                    strays,
                    host.packets.size() - first_host
                    ));

  // The next frame is handled under the new set
  foreach (next_sets[i]) begin
    rsp_tb_env::check(
        next_sets[i] == !old_set, $sformatf(
        "k %0d: next frame reached the host under set %0d, the old one", k, next_sets[i]));
  end

  // Fit the copies to one set
  outcome = SWEEP_OUT_NONE;
  if (variant == RX_OTHER_COPY) begin
    // Both copies of the group frame reach the host once between them, and each ring port
    // carries at most one. The set of a port 0 delivery tells old from new.
    int total = seen.trial_host + seen.copy_host;
    rsp_tb_env::check(
        total == 1 && seen.trial_ring <= 1 && seen.copy_ring <= 1 &&
                      seen.next_host == 1 && seen.next_ring == 1,
        $sformatf("k %0d: other copy in flight: %s", k, rx_counts_text(seen)));
    if (total == 1 && seen.trial_host == 1)
      outcome = sets[0] == old_set ? SWEEP_OUT_OLD : SWEEP_OUT_NEW;
    return;
  end
  expect_old = rx_expected(variant, SWEEP_OUT_OLD, forward);
  expect_new = rx_expected(variant, SWEEP_OUT_NEW, forward);
  if (seen == expect_old && (sets.size() == 0 || sets[0] == old_set)) outcome = SWEEP_OUT_OLD;
  if (seen == expect_new && (sets.size() == 0 || sets[0] == !old_set)) outcome = SWEEP_OUT_NEW;
  host_set = sets.size() ? $sformatf("%0d", sets[0]) : "-";
  text = $sformatf("%s (host set %s, old set %0d)", rx_counts_text(seen), host_set, old_set);
  rsp_tb_env::check(outcome != SWEEP_OUT_NONE, $sformatf(
                    "k %0d: copies fit neither set: %s; old set gives %s; new set gives %s",
                    k,
                    text,
                    rx_counts_text(
                        expect_old
                    ),
                    rx_counts_text(
                        expect_new
                    )
                    ));
endtask

// Sweeps one variant over every cycle and checks that the outcome switches once, from new to old
task automatic rx_sweep(rx_variant_e variant, ref int trials);
  bit             [ 6:0] mask = rx_commit_mask(variant);
  int                    stride = test_count("stride", 1);
  int                    last_cycle = SWEEP_RX_LENGTH * 16 / 5 + SWEEP_RX_AFTER;
  sweep_outcome_e        outcome;
  sweep_outcome_e        previous = SWEEP_OUT_NEW;
  int                    switches = 0;
  int                    switch_at = 0;
  int                    count_old = 0;
  int                    count_new = 0;
  int                    count_none = 0;
  bit             [31:0] domain_before;
  bit             [31:0] domain;
  string                 map = "";  // outcome per cycle: n new, o old, x neither
  string                 name;

  // Start from the first set on every port of the pair. Each trial commits the other set, so
  // the set of one trial is restored by the commit of the next.
  set_pair0(0, MODE_HSR);
  sweep_write_sets(0, PAIR0_PORTS, variant, 1'b0);
  commit_ports(0, 7'h7F);
  for (int k = -SWEEP_RX_BEFORE; k <= last_cycle; k += stride) begin
    rsp_tb_env::apb(0).read_ok(REG_DOMAIN, domain_before);
    rx_trial(variant, k, trials, (k + SWEEP_RX_BEFORE) / stride % 2 == 0, outcome);
    trials++;
    rsp_tb_env::apb(0).read_ok(REG_DOMAIN, domain);
    rsp_tb_env::check(
        domain[1:0] == domain_before[1:0] + 2'd1 && domain[16] == 1'b0, $sformatf(
        "k %0d: DOMAIN 0x%08x after the commit, 0x%08x before", k, domain, domain_before));
    case (outcome)
      SWEEP_OUT_OLD: count_old++;
      SWEEP_OUT_NEW: count_new++;
      default: count_none++;
    endcase
    map = {map, outcome == SWEEP_OUT_OLD ? "o" : outcome == SWEEP_OUT_NEW ? "n" : "x"};
    if (outcome != SWEEP_OUT_NONE && outcome != previous) begin
      switches++;
      switch_at = k;
      previous  = outcome;
    end
  end

  // Back to the first set while idle
  sweep_write_sets(0, mask, variant, 1'b0);
  commit_ports(0, mask);
  name = rx_variant_name(variant);
  rsp_tb_env::note($sformatf(
                   "%s: cycles %0d to %0d from the SFD, %0d old, %0d new, %0d neither, old from %0d",
                   name,
                   -SWEEP_RX_BEFORE,
                   last_cycle,
                   count_old,
                   count_new,
                   count_none,
                   switch_at
                   ));
  rsp_tb_env::note($sformatf("outcome from cycle %0d: %s", -SWEEP_RX_BEFORE, map));
  rsp_tb_env::check(switches == 1 && switch_at >= 1 && switch_at <= SWEEP_BOUNDARY_MAX, $sformatf(
                    "%s: outcome switched %0d times, last at cycle %0d, expected once in 1 to %0d",
                    name,
                    switches,
                    switch_at,
                    SWEEP_BOUNDARY_MAX
                    ));
endtask

// COMMIT_EVERY_RX_CYCLE
task automatic test_commit_every_rx_cycle();
  int trials = 0;
  bring_up(0);
  setup_hsr(0);
  rx_sweep(RX_HSR_ADDR, trials);
  rx_sweep(RX_HSR_TO_SAN, trials);
  rsp_tb_env::note($sformatf("%0d trials", trials));
endtask

// COMMIT_RX_OTHER_COPY
task automatic test_commit_rx_other_copy();
  int trials = 0;
  bring_up(0);
  setup_hsr(0);
  rx_sweep(RX_OTHER_COPY, trials);
  rx_sweep(RX_SAN_ADDR, trials);
  rsp_tb_env::note($sformatf("%0d trials", trials));
endtask

// REDBOX_ENDS_TOGETHER
// Pairs of group frames with different keys start on both ring ports of an HSR-SAN RedBox on
// the same receive edge, so their ends are decided together. Each must reach the interlink, the
// host and the other ring port once.
task automatic test_redbox_ends_together();
  localparam int Pairs = 16;
  rsp_axis_sink host = rsp_tb_env::host_rx(0);
  rsp_gmii_phy  ring_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy  ring_b = rsp_tb_env::phy(0, 1);
  rsp_gmii_phy  link = rsp_tb_env::phy(0, 4);
  int           missing = 0;
  counters_t    earlier                        [3];
  counters_t    later                          [3];
  int           ports                          [3] = '{0, 1, 4};
  bytes_t       late                           [$];  // interlink copies of the frames from port 1
  int           errored = 0;

  bring_up(0);
  setup_hsr(0);
  set_pair0(0, MODE_HSR);
  sweep_write_sets(0, PAIR0_PORTS, RX_SAN_ADDR, 1'b0);
  commit_ports(0, 7'h7F);
  foreach (ports[i]) read_counters(0, ports[i], earlier[i]);
  for (int i = 0; i < Pairs; i++) begin
    int       length = i % 2 == 0 ? 60 : 200;
    rsp_frame from_a = tagged_frame(GROUP_ADDR, PEER_ADDR, length, 16'h2000 + 16'(2 * i), 4'h0);
    rsp_frame from_b = tagged_frame(GROUP_ADDR, PEER_ADDR, length, 16'h2001 + 16'(2 * i), 4'h1);
    int       first_a = ring_a.received.size();
    int       first_b = ring_b.received.size();
    int       first_link = link.received.size();
    int       first_host = host.packets.size();
    int       sets                                                                              [$];
    int       counts                                                                            [6];
    @(posedge ring_a.vif.rx_clk);
    ring_a.send(from_a);
    ring_b.send(from_b);
    ring_a.wait_idle(20_000);
    ring_b.wait_idle(20_000);
    sweep_settle(0, 5000);
    counts[0] = sweep_good_copies(ring_b, first_b, ring_b.received.size(), from_a.data, errored);
    counts[1] = sweep_good_copies(ring_a, first_a, ring_a.received.size(), from_b.data, errored);
    counts[2] = sweep_good_copies(link, first_link, link.received.size(), padded(untagged(from_a)),
                                  errored);
    counts[3] = sweep_good_copies(link, first_link, link.received.size(), padded(untagged(from_b)),
                                  errored);
    counts[4] = sweep_host_copies(host, first_host, host.packets.size(), untagged(from_a), 0, sets);
    counts[5] = sweep_host_copies(host, first_host, host.packets.size(), untagged(from_b), 1, sets);
    foreach (counts[c]) if (counts[c] != 1) missing++;
    late.push_back(padded(untagged(from_b)));
    rsp_tb_env::check(counts == '{1, 1, 1, 1, 1, 1} && errored == 0, $sformatf(
                      "pair %0d, %0d bytes: port 1 %0d, port 0 %0d, interlink %0d and %0d, host %0d and %0d, %0d errored",
                      i,
                      length,
                      counts[0],
                      counts[1],
                      counts[2],
                      counts[3],
                      counts[4],
                      counts[5],
                      errored
                      ));
  end
  rsp_tb_env::note($sformatf("%0d pairs, %0d copies missing or repeated", Pairs, missing));

  // Copies that came late, after the end of a later pair
  begin
    int found = 0;
    foreach (late[i])
    found += sweep_good_copies(link, 0, link.received.size(), late[i], errored) > 0;
    rsp_tb_env::note(
        $sformatf("%0d of %0d interlink copies of the frames from port 1 left at all", found, Pairs
        ));
  end
  foreach (ports[i]) begin
    read_counters(0, ports[i], later[i]);
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      if (later[i][counter] != earlier[i][counter])
        rsp_tb_env::note($sformatf(
                         "port %0d %s moved by %0d",
                         ports[i],
                         COUNTER_NAMES[counter],
                         later[i][counter] - earlier[i][counter]
                         ));
    end
  end
endtask

// TRANSMIT SWEEP
localparam realtime SWEEP_PHASE_PERIOD = 40ns;  // every clock of the switch repeats its phase
localparam int SWEEP_TX_BEFORE = 30;  // first cycle, counted from the transmit SFD
localparam int SWEEP_TX_AFTER = 8;  // cycles swept past the last byte
localparam int SWEEP_HOST_DELAY = 120;  // queued host frame of the cut-through case
localparam int SWEEP_PREAMBLE_CYCLES = 22;  // seven preamble bytes ahead of the SFD
localparam realtime SWEEP_TAIL_NS = 1500ns;  // past the first frame's FCS until a trial is over

typedef enum int {
  TX_FORMAT,  // redundant host frame on ports 0 and 1, pair 0 from HSR node to PRP node
  TX_DISABLE_STORED,  // two host frames for port 1 alone, port 1 taken out
  TX_DISABLE_CUT  // ring frame cut through to port 1 and a host frame behind it, port 1 taken out
} tx_variant_e;

realtime sweep_phase_origin;

function automatic string tx_variant_name(tx_variant_e variant);
  case (variant)
    TX_FORMAT: return "host frame, HSR node to PRP node";
    TX_DISABLE_STORED: return "host frames for port 1, port 1 taken out";
    default: return "cut-through ring frame and a host frame for port 1, port 1 taken out";
  endcase
endfunction

function automatic bit [6:0] tx_commit_mask(tx_variant_e variant);
  return variant == TX_FORMAT ? PAIR0_PORTS : 7'h02;
endfunction

task automatic tx_write_sets(tx_variant_e variant, bit after);
  if (variant == TX_FORMAT) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (PAIR0_PORTS[port])
        set_port(0, port, port_ctrl(after ? MODE_PRP : MODE_HSR, 1'b1, port == 1), NODE_ADDR);
    end
  end else begin
    set_port(0, 1, after ? port_ctrl(MODE_HSR, 1'b1, 1'b1) & ~CTRL_ENABLE : port_ctrl(
             MODE_HSR, 1'b1, 1'b1), NODE_ADDR);
  end
endtask

// Waits for a core edge in the same phase of every clock as the first such edge of the test
task automatic sweep_align();
  rsp_node sw = rsp_tb_env::node(0);
  realtime offset;
  do begin
    sw.cycles(1);
    offset = $realtime - sweep_phase_origin;
    offset = offset - SWEEP_PHASE_PERIOD * $floor(offset / SWEEP_PHASE_PERIOD + 1.0e-6);
  end while (offset > 1ps);
endtask

// A redundant host frame as it must leave a port of pair 0 in HSR or PRP node mode
function automatic bytes_t sweep_host_form(bytes_t bytes, bit prp, int port, bit [15:0] seq);
  rsp_frame frame = new();
  frame.data = bytes;
  frame.pad(MIN_FRAME_BYTES);
  if (prp) frame.add_prp_trailer(port == 0 ? 4'hA : 4'hB, seq);
  else frame.add_hsr_tag(4'(port), seq);
  return frame.data;
endfunction

// Format of a frame seen on port 0 or 1 for a host frame: 0 HSR, 1 PRP, -1 neither. The
// sequence number is taken from the frame and checked in full by the caller.
function automatic int sweep_host_format(rsp_frame seen, bytes_t bytes, int port,
                                         output bit [15:0] seq);
  seq = seen.get16(16);
  if (seen.fcs_ok && seen.data == sweep_host_form(bytes, 1'b0, port, seq)) return 0;
  if (seen.len() >= 6) seq = seen.get16(seen.len() - 6);
  if (seen.fcs_ok && seen.data == sweep_host_form(bytes, 1'b1, port, seq)) return 1;
  return -1;
endfunction

// One trial. Returns the outcome and, for the cases that take port 1 out, the frames sent whole
// and the DROP_FLUSH count of port 1.
task automatic tx_trial(tx_variant_e variant, int length, int k, realtime lead, bit forward,
                        output sweep_outcome_e outcome, output realtime sfd_offset, output int sent,
                        output int flushed);
  rsp_node               sw = rsp_tb_env::node(0);
  rsp_apb_master         apb = rsp_tb_env::apb(0);
  rsp_axis_source        source = rsp_tb_env::host_tx(0);
  rsp_axis_sink          host = rsp_tb_env::host_rx(0);
  rsp_gmii_phy           ring_a = rsp_tb_env::phy(0, 0);
  rsp_gmii_phy           ring_b = rsp_tb_env::phy(0, 1);
  bit             [ 6:0] mask = tx_commit_mask(variant);
  rsp_gmii_phy           anchor = variant == TX_FORMAT ? ring_a : ring_b;
  bytes_t                first_bytes = data_frame(PEER_ADDR, HOST_ADDR, length).data;
  bytes_t                second_bytes = data_frame(PEER_ADDR, HOST_ADDR, MIN_FRAME_BYTES).data;
  rsp_frame              ring_frame = tagged_frame(GROUP_ADDR, PEER_ADDR, length, 16'h3000, 4'h0);
  int                    first_a = ring_a.received.size();
  int                    first_b = ring_b.received.size();
  int                    first_host = host.packets.size();
  bit             [31:0] flush_before;
  bit             [31:0] flush_after;
  realtime               start;
  realtime               commit_done;
  int                    anchor_first;
  int                    landed;
  int                    errored = 0;

  outcome = SWEEP_OUT_NONE;
  sent = 0;
  flushed = 0;
  sfd_offset = 0;
  ring_frame.put16(16, 16'(k + 1000));
  tx_write_sets(variant, forward);
  apb.read_ok(counter_reg(1, CNT_DROP_FLUSH), flush_before);
  sweep_align();
  start = $realtime;
  fork
    begin
      case (variant)
        TX_FORMAT: source.send(first_bytes, 4'd0);
        TX_DISABLE_STORED: begin
          source.send(first_bytes, 4'd9);
          source.send(second_bytes, 4'd9);
        end
        default: begin
          ring_a.send(ring_frame);
          sw.cycles(SWEEP_HOST_DELAY);
          source.send(second_bytes, 4'd9);
        end
      endcase
    end
    begin
      sweep_commit_at(0, start + lead + k * SWEEP_CORE_PERIOD, mask);
      commit_done = apb.last_done;
    end
  join
  ring_a.wait_idle(20_000);
  source.wait_idle(20_000);

  // Until both frames could have left: the first, a gap and a short second one
  while ($realtime < start + (lead > 0 ? lead : 2000ns) + SWEEP_TAIL_NS +
         (length + HSR_TAG_BYTES + FCS_BYTES) * SWEEP_BYTE_TIME)
    sw.cycles(16);
  wait_commit_done(0, mask);
  apb.read_ok(counter_reg(1, CNT_DROP_FLUSH), flush_after);
  flushed = flush_after - flush_before;
  anchor_first = variant == TX_FORMAT ? first_a : first_b;
  if (anchor.received.size() > anchor_first)
    sfd_offset = anchor.received[anchor_first].sfd_time - start;
  landed = sweep_cycle(start + (sfd_offset != 0 ? sfd_offset : lead), commit_done);
  rsp_tb_env::check(
      lead == 0 || landed == k, $sformatf(
      "%s: COMMIT meant for cycle %0d landed in cycle %0d", tx_variant_name(variant), k, landed));

  if (variant == TX_FORMAT) begin
    // Both copies whole, in one format, with one sequence number, and the next frame in the
    // format of the new set (0 HSR, 1 PRP)
    int            formats                                                    [2];
    bit     [15:0] seqs                                                       [2];
    int            next_formats                                               [2];
    bit     [15:0] next_seqs                                                  [2];
    bytes_t        next_bytes = data_frame(PEER_ADDR, HOST_ADDR, length).data;
    int            mid_a = ring_a.received.size();
    int            mid_b = ring_b.received.size();
    rsp_tb_env::check(mid_a == first_a + 1 && mid_b == first_b + 1, $sformatf(
                      "k %0d: host frame left port 0 %0d times and port 1 %0d times",
                      k,
                      mid_a - first_a,
                      mid_b - first_b
                      ));
    source.send(next_bytes, 4'd0);
    source.wait_idle(20_000);
    sweep_settle(0, length * SWEEP_BYTE_TIME + 2000);
    for (int side = 0; side < 2; side++) begin
      rsp_gmii_phy phy = side == 0 ? ring_a : ring_b;
      int          first = side == 0 ? first_a : first_b;
      int          mid = side == 0 ? mid_a : mid_b;
      formats[side] = -1;
      next_formats[side] = -1;
      if (mid > first)
        formats[side] = sweep_host_format(phy.received[first], first_bytes, side, seqs[side]);
      if (phy.received.size() == mid + 1)
        next_formats[side] = sweep_host_format(
            phy.received[mid], next_bytes, side, next_seqs[side]
        );
    end
    rsp_tb_env::check(formats[0] >= 0 && formats[0] == formats[1] && seqs[0] == seqs[1], $sformatf(
                      "k %0d: host frame left as %0d on port 0 and %0d on port 1 (formats 0 HSR, 1 PRP, -1 neither), sequence numbers 0x%04x and 0x%04x",
                      k,
                      formats[0],
                      formats[1],
                      seqs[0],
                      seqs[1]
                      ));
    rsp_tb_env::check(
        next_formats[0] == forward && next_formats[1] == forward &&
                      next_seqs[0] == next_seqs[1] && next_seqs[0] == seqs[0] + 16'd1,
        $sformatf(
        "k %0d: next host frame left as %0d and %0d with 0x%04x and 0x%04x, expected %0d with 0x%04x",
        k,
        next_formats[0],
        next_formats[1],
        next_seqs[0],
        next_seqs[1],
        forward,
        seqs[0] + 16'd1
        ));
    if (formats[0] >= 0 && formats[0] == formats[1])
      outcome = formats[0] == !forward ? SWEEP_OUT_OLD : SWEEP_OUT_NEW;
    return;
  end

  // Port 1 taken out: every frame on it whole, the others dropped and counted
  begin
    bytes_t expected     [$];
    int     at = first_b;
    if (variant == TX_DISABLE_STORED) expected = '{padded(first_bytes), padded(second_bytes)};
    else expected = '{ring_frame.data, padded(second_bytes)};
    for (int i = first_b; i < ring_b.received.size(); i++) begin
      if (!ring_b.received[i].fcs_ok) errored++;
    end
    foreach (expected[i]) begin
      if (at < ring_b.received.size() && ring_b.received[at].data == expected[i] &&
          ring_b.received[at].fcs_ok) begin
        sent++;
        at++;
      end else if (sent == i) begin
        break;
      end
    end
    rsp_tb_env::check(errored == 0 && at == ring_b.received.size() && sent + flushed == 2,
                      $sformatf(
                      "k %0d: port 1 sent %0d of %0d frames whole in order (%0d errored), DROP_FLUSH moved by %0d",
                      k,
                      sent,
                      ring_b.received.size() - first_b,
                      errored,
                      flushed
                      ));
    if (variant == TX_DISABLE_CUT) begin
      int sets[$];
      int count = sweep_host_copies(
          host, first_host, host.packets.size(), untagged(ring_frame), 0, sets
      );
      rsp_tb_env::check(count == 1 && host.packets.size() == first_host + 1, $sformatf(
                        "k %0d: ring frame reached the host %0d times", k, count));
    end
    outcome = sent == 0 ? SWEEP_OUT_NEW : SWEEP_OUT_OLD;
  end
endtask

task automatic tx_sweep(tx_variant_e variant, int length, ref int trials);
  bit             [6:0] mask = tx_commit_mask(variant);
  int                   stride = test_count("stride", 1);
  int                   swept = 0;
  int                   wire_bytes = variant == TX_FORMAT ? length + HSR_TAG_BYTES : length;
  int                   last_cycle;
  realtime              lead;
  realtime              lead_back;  // a format trial that commits back from PRP to HSR
  realtime              offset;
  sweep_outcome_e       outcome;
  sweep_outcome_e       previous = SWEEP_OUT_NEW;
  int                   switches = 0;
  int                   switch_at = 0;
  int                   count_old = 0;
  int                   count_new = 0;
  int                   both_sent = 0;
  int                   first_both = 0;
  int                   sent;
  int                   flushed;
  int                   previous_sent = 0;
  string                map = "";  // per cycle: format o old or n new, or the frames sent

  // Old set, then one trial with the commit long after the frame to find its transmit SFD
  tx_write_sets(variant, 1'b0);
  commit_ports(0, mask);
  if (wire_bytes < MIN_FRAME_BYTES) wire_bytes = MIN_FRAME_BYTES;
  last_cycle = (wire_bytes + FCS_BYTES) * 16 / 5 + SWEEP_TX_AFTER;
  tx_trial(variant, length, 20_000, 0, 1'b1, outcome, lead, sent, flushed);
  rsp_tb_env::check(lead > 0, $sformatf("%s: no transmit SFD found", tx_variant_name(variant)));
  lead_back = lead;
  if (variant == TX_FORMAT) begin
    tx_trial(variant, length, 20_000, 0, 1'b0, outcome, lead_back, sent, flushed);
    rsp_tb_env::check(lead_back > 0, $sformatf(
                      "%s: no transmit SFD found in PRP format", tx_variant_name(variant)));
  end

  // A long ring copy must leave before the frame has been received whole
  if (variant == TX_DISABLE_CUT && length >= 200)
    rsp_tb_env::check(lead < (length + FCS_BYTES + 8) * SWEEP_BYTE_TIME, $sformatf(
                      "ring frame of %0d bytes left port 1 %0.1f ns after it was sent, not cut through",
                      length,
                      lead
                      ));
  tx_write_sets(variant, 1'b0);
  commit_ports(0, mask);

  for (int k = -SWEEP_TX_BEFORE; k <= last_cycle; k += stride) begin
    bit forward = variant != TX_FORMAT || (k + SWEEP_TX_BEFORE) / stride % 2 == 0;
    tx_trial(variant, length, k, forward ? lead : lead_back, forward, outcome, offset, sent,
             flushed);
    trials++;
    swept++;
    rsp_tb_env::check(offset == 0 || offset == (forward ? lead : lead_back), $sformatf(
                      "k %0d: transmit SFD %0.1f ns after the start, %0.1f ns before",
                      k,
                      offset,
                      forward ? lead : lead_back
                      ));
    if (outcome == SWEEP_OUT_OLD) count_old++;
    if (outcome == SWEEP_OUT_NEW) count_new++;
    if (outcome != SWEEP_OUT_NONE && outcome != previous) begin
      switches++;
      switch_at = k;
      previous  = outcome;
    end
    if (sent == 2 && both_sent == 0) first_both = k;
    if (sent == 2) both_sent++;
    rsp_tb_env::check(sent >= previous_sent, $sformatf(
                      "k %0d: %0d frames sent, %0d at the cycle before", k, sent, previous_sent));
    previous_sent = sent;
    if (variant == TX_FORMAT)
      map = {map, outcome == SWEEP_OUT_OLD ? "o" : outcome == SWEEP_OUT_NEW ? "n" : "x"};
    else map = {map, $sformatf("%0d", sent)};

    // A frame whose preamble is on the wire when the commit lands finishes whole
    if (variant != TX_FORMAT && k >= -SWEEP_PREAMBLE_CYCLES)
      rsp_tb_env::check(sent >= 1, $sformatf("k %0d: the frame on the wire was not finished", k));

    // Port 1 back in service while idle. The format case commits HSR and PRP in turn.
    if (variant != TX_FORMAT) begin
      tx_write_sets(variant, 1'b0);
      commit_ports(0, mask);
    end
  end
  tx_write_sets(variant, 1'b0);
  commit_ports(0, mask);
  rsp_tb_env::note($sformatf(
                   "%s, %0d bytes, transmit SFD %0.1f ns after the start: cycles %0d to %0d from it, %0d old, %0d new, old from cycle %0d, second frame sent from cycle %0d (%0d trials)",
                   tx_variant_name(
                       variant
                   ),
                   length,
                   lead,
                   -SWEEP_TX_BEFORE,
                   last_cycle,
                   count_old,
                   count_new,
                   switch_at,
                   both_sent ? first_both : -1,
                   both_sent
                   ));
  rsp_tb_env::note($sformatf("outcome from cycle %0d: %s", -SWEEP_TX_BEFORE, map));
  rsp_tb_env::check(switches <= 1 && count_old + count_new == swept, $sformatf(
                    "%s: outcome switched %0d times, %0d trials fit neither set",
                    tx_variant_name(
                        variant
                    ),
                    switches,
                    swept - count_old - count_new
                    ));
endtask

// COMMIT_EVERY_TX_CYCLE
task automatic test_commit_every_tx_cycle();
  int trials = 0;
  bring_up(0);
  setup_hsr(0);
  rsp_tb_env::node(0).cycles(1);
  sweep_phase_origin = $realtime;
  tx_sweep(TX_DISABLE_STORED, 60, trials);
  tx_sweep(TX_DISABLE_CUT, 60, trials);
  tx_sweep(TX_FORMAT, 60, trials);
  rsp_tb_env::note($sformatf("%0d trials", trials));
endtask

// COMMIT_EVERY_TX_CYCLE_256
task automatic test_commit_every_tx_cycle_256();
  int trials = 0;
  bring_up(0);
  setup_hsr(0);
  rsp_tb_env::node(0).cycles(1);
  sweep_phase_origin = $realtime;
  tx_sweep(TX_DISABLE_STORED, 252, trials);
  rsp_tb_env::note($sformatf("%0d trials", trials));
endtask

// COMMIT_TX_CUT_256
task automatic test_commit_tx_cut_256();
  int trials = 0;
  bring_up(0);
  setup_hsr(0);
  rsp_tb_env::node(0).cycles(1);
  sweep_phase_origin = $realtime;
  tx_sweep(TX_DISABLE_CUT, 252, trials);
  rsp_tb_env::note($sformatf("%0d trials", trials));
endtask

// COMMIT_TX_WINDOW
// The second host frame for port 1 is queued long before the first leaves, so the window of the
// port-disable rule applies as written. The window edges are measured back from the end of the
// last FCS byte of the frame on the wire.
localparam realtime TX_WINDOW_SENT = 270ns;  // a later commit never drops the frame behind
localparam realtime TX_WINDOW_DROPPED = 430ns;  // an earlier one always does
localparam realtime TX_WINDOW_MARGIN = 60ns;  // swept on either side of the window
localparam int TX_WINDOW_STEP = 2;  // core cycles between trials

task automatic tx_window(int length, ref int trials);
  int wire_bytes = length < MIN_FRAME_BYTES ? MIN_FRAME_BYTES : length;
  realtime frame_end = (wire_bytes + FCS_BYTES) * SWEEP_BYTE_TIME;
  int first_k = int'($ceil((frame_end - TX_WINDOW_DROPPED - TX_WINDOW_MARGIN) / SWEEP_CORE_PERIOD));
  int last_k = int'($floor((frame_end - TX_WINDOW_SENT + TX_WINDOW_MARGIN) / SWEEP_CORE_PERIOD));
  realtime lead;
  realtime offset;
  realtime latest_drop = -1.0;
  realtime earliest_send = -1.0;
  sweep_outcome_e outcome;
  int sent;
  int flushed;
  int previous_sent = 1;
  string map = "";

  // One trial with the commit long after the frame, to find its transmit SFD
  tx_write_sets(TX_DISABLE_STORED, 1'b0);
  commit_ports(0, 7'h02);
  tx_trial(TX_DISABLE_STORED, length, 20_000, 0, 1'b1, outcome, lead, sent, flushed);
  rsp_tb_env::check(lead > 0, $sformatf("%0d bytes: no transmit SFD found", length));
  if (lead <= 0) return;
  tx_write_sets(TX_DISABLE_STORED, 1'b0);
  commit_ports(0, 7'h02);

  for (int k = first_k; k <= last_k; k += TX_WINDOW_STEP) begin
    realtime before_end = frame_end - k * SWEEP_CORE_PERIOD;
    tx_trial(TX_DISABLE_STORED, length, k, lead, 1'b1, outcome, offset, sent, flushed);
    trials++;
    rsp_tb_env::check(offset == lead, $sformatf(
                      "%0d bytes, k %0d: transmit SFD %0.1f ns after the start, %0.1f ns before",
                      length,
                      k,
                      offset,
                      lead
                      ));

    // Outside the window the outcome is fixed, inside it either one, never both
    if (before_end > TX_WINDOW_DROPPED)
      rsp_tb_env::check(sent == 1 && flushed == 1, $sformatf(
                        "%0d bytes: commit %0.1f ns before the last byte sent %0d frames, DROP_FLUSH %0d, the frame behind must be dropped",
                        length,
                        before_end,
                        sent,
                        flushed
                        ));
    else if (before_end < TX_WINDOW_SENT)
      rsp_tb_env::check(sent == 2 && flushed == 0, $sformatf(
                        "%0d bytes: commit %0.1f ns before the last byte sent %0d frames, DROP_FLUSH %0d, the frame behind must be sent",
                        length,
                        before_end,
                        sent,
                        flushed
                        ));
    rsp_tb_env::check(sent >= previous_sent, $sformatf(
                      "%0d bytes: %0d frames sent at %0.1f ns before the last byte, %0d at %0.1f ns",
                      length,
                      sent,
                      before_end,
                      previous_sent,
                      before_end + TX_WINDOW_STEP * SWEEP_CORE_PERIOD
                      ));
    previous_sent = sent;
    if (sent == 1) latest_drop = before_end;
    if (sent == 2 && earliest_send < 0.0) earliest_send = before_end;
    map = {map, $sformatf("%0d", sent)};

    tx_write_sets(TX_DISABLE_STORED, 1'b0);
    commit_ports(0, 7'h02);
  end
  rsp_tb_env::check(latest_drop > 0.0 && earliest_send > 0.0, $sformatf(
                    "%0d bytes: the sweep found no change of outcome", length));
  $display("MEASURE commit_tx_window length=%0d drop_until_ns=%0.1f send_from_ns=%0.1f", length,
           latest_drop, earliest_send);
  rsp_tb_env::note($sformatf(
                   "%0d bytes, frames sent per trial from %0.1f ns before the last byte: %s",
                   length,
                   frame_end - first_k * SWEEP_CORE_PERIOD,
                   map
                   ));
endtask

task automatic test_commit_tx_window();
  int trials = 0;
  bring_up(0);
  setup_hsr(0);
  rsp_tb_env::node(0).cycles(1);
  sweep_phase_origin = $realtime;
  tx_window(60, trials);
  tx_window(500, trials);
  tx_window(1514, trials);
  rsp_tb_env::note($sformatf("%0d trials", trials));
endtask
