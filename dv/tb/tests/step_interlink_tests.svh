// TWO-STEP SYNCS FROM A REDBOX INTERLINK

localparam bit [47:0] STEP_SAN_GM = SAN_BASE + 48'h61;  // two-step master behind an HSR-SAN RedBox
localparam bit [47:0] STEP_PRP_GM = DANP_BASE + 48'h62;  // two-step master on a PRP LAN

// Sync and Follow_Up of a two-step master behind an interlink, untagged, without a trailer and
// padded to the minimum frame.
function automatic void step_interlink_pair(bit [47:0] gm, bit [15:0] seq_id, bit vlan,
                                            output rsp_model_pkg::rsp_model_frame sync,
                                            output rsp_model_pkg::rsp_model_frame follow_up);
  sync = rsp_model_pkg::model_make_two_step_sync(gm, seq_id, step_correction(1'b0), vlan, 16'hE00A);
  follow_up = rsp_model_pkg::model_make_follow_up(gm, seq_id, step_correction(seq_id[0]),
                                                  step_origin(seq_id), vlan, 16'hE00A);
  sync.pad();
  follow_up.pad();
endfunction

// A data frame of the network behind an interlink, which takes the RedBox's next sequence number
function automatic rsp_model_pkg::rsp_model_frame step_interlink_data(bit [47:0] src, int length);
  return redbox_ipv4(RING_GROUP, src, length);
endfunction

// Sends `count` Syncs of `gm` into an interlink, each followed by its Follow_Up after 0.5 to
// 20 us. A data frame from the same network goes in between on some rounds, so the Sync's
// number is taken at its release and not at its arrival.
task automatic step_interlink_master(int node, int port, bit [47:0] gm, bit [47:0] neighbour,
                                     int first_id, int count);
  for (int i = 0; i < count; i++) begin
    rsp_model_pkg::rsp_model_frame sync;
    rsp_model_pkg::rsp_model_frame follow_up;
    bit [15:0] seq_id = 16'(first_id + i);
    step_interlink_pair(gm, seq_id, i % 3 == 2, sync, follow_up);
    ring_phy_send(node, port, sync, 12);
    if (i % 2 == 1) begin
      #($urandom_range(3000, 1500) * 1ns);
      ring_phy_send(node, port, step_interlink_data(neighbour, $urandom_range(400, 40)), 12);
      #($urandom_range(20000, 2000) * 1ns);
    end else begin
      #($urandom_range(20000, 500) * 1ns);
    end
    ring_phy_send(node, port, follow_up, 12);
    #($urandom_range(9000, 3000) * 1ns);
  end
endtask

// STEP_INTERLINK
// A ring of four on both pairs. Pair 0 of node 0 is an HSR-SAN RedBox with a two-step master on
// its interlink, and pair 1 of node 2 an HSR-PRP RedBox with a two-step master on its PRP LAN.
// Each RedBox holds every Sync until its Follow_Up on the interlink and sends it into its ring as
// a one-step Sync, tagged with the number it takes at the release. Every port of every node is
// checked against the model, with the exact correctionField of every converted copy.
task automatic test_step_interlink();
  int syncs = test_count("syncs", 10);
  if (!ring_four_ready()) return;
  ring_cable(4);
  ring_start(4, 1'b1, 1'b1);
  redbox_set(0, 0, MODE_HSR_SAN);
  redbox_set(2, 1, MODE_HSR_PRP);
  for (int node = 0; node < 4; node++) begin
    for (int port = 0; port < NUM_GMII; port++) begin
      ring_set_link_delay(node, port, longint'(14 + 7 * node + 3 * port) << 16 | 16'h4000);
    end
  end
  fork
    step_interlink_master(0, NUM_RING, STEP_SAN_GM, SAN_BASE + 48'h5, 0, syncs);
    step_interlink_master(2, NUM_RING + 1, STEP_PRP_GM, DANP_BASE + 48'h5, 100, syncs);
  join
  ring_drain();
  step_finish(4, 2 * syncs);
endtask

// STEP_INTERLINK_LOST
// One switch with pair 0 as an HSR-SAN RedBox and pair 1 as an HSR-PRP RedBox. On each interlink
// a Sync loses its Follow_Up, while a data frame goes into the ring behind it. The Sync must reach
// nobody, count STEP_TIMEOUT at the interlink, take no sequence number and leave no state, so
// the same Sync sent again with its Follow_Up and the next Sync are converted. A Follow_Up that
// comes after the hold time and one that arrives on a ring port are orphans of their own port.
// Then ring Syncs whose Follow_Up is lost on one side reach the interlink from the other side.
task automatic step_interlink_lost_run(int pair, bit [47:0] gm, bit [47:0] neighbour);
  int interlink = NUM_RING + pair;
  rsp_model_pkg::rsp_model_frame sync;
  rsp_model_pkg::rsp_model_frame follow_up;
  rsp_model_pkg::rsp_model_frame late_sync;
  rsp_model_pkg::rsp_model_frame late_fu;

  // Lost, and the same message again with its Follow_Up
  step_interlink_pair(gm, 16'd10, 1'b0, sync, follow_up);
  ring_phy_send(0, interlink, sync, 12);
  #2us;
  ring_phy_send(0, interlink, step_interlink_data(neighbour, 100), 12);
  #(8 * HOLD_TICK);
  ring_phy_send(0, interlink, sync, 12);
  #3us;
  ring_phy_send(0, interlink, follow_up, 12);
  #5us;

  // The next Sync converts, with a data frame before its Follow_Up
  step_interlink_pair(gm, 16'd11, 1'b1, sync, follow_up);
  ring_phy_send(0, interlink, sync, 12);
  #2us;
  ring_phy_send(0, interlink, step_interlink_data(neighbour, 60), 12);
  #4us;
  ring_phy_send(0, interlink, follow_up, 12);
  #5us;

  // Follow_Up on a ring port of the pair: an orphan there, and the Sync expires
  step_interlink_pair(gm, 16'd12, 1'b0, sync, follow_up);
  ring_phy_send(0, interlink, sync, 12);
  #3us;
  follow_up.insert_hsr_tag({3'd0, 1'b0}, 16'h0700);
  ring_phy_send(0, 2 * pair, follow_up, 12);

  // Follow_Up after the hold time: the Sync has expired and the Follow_Up is an orphan
  step_interlink_pair(gm, 16'd13, 1'b0, late_sync, late_fu);
  #3us;
  ring_phy_send(0, interlink, late_sync, 12);
  #(8 * HOLD_TICK);
  ring_phy_send(0, interlink, late_fu, 12);
  #5us;

  // And the next pair still converts
  step_interlink_pair(gm, 16'd14, 1'b0, sync, follow_up);
  ring_phy_send(0, interlink, sync, 12);
  #3us;
  ring_phy_send(0, interlink, follow_up, 12);
endtask

// A ring Sync arrives on both ring ports of a RedBox, the copy on A first, and its Follow_Up on B
// alone. The copy from B is converted and reaches port A and the interlink once, and the copy
// held on A expires and reaches nobody.
task automatic step_interlink_ring_side(int rounds);
  for (int i = 0; i < rounds; i++) begin
    rsp_model_pkg::rsp_model_frame sync_a;
    rsp_model_pkg::rsp_model_frame sync_b;
    rsp_model_pkg::rsp_model_frame fu_a;
    rsp_model_pkg::rsp_model_frame fu_b;
    step_pair(STEP_GM, 16'(40 + i), 16'(16'h0500 + 4 * i), 4'h1, i % 2 == 1, sync_a, fu_a);
    step_pair(STEP_GM, 16'(40 + i), 16'(16'h0500 + 4 * i), 4'h0, i % 2 == 1, sync_b, fu_b);
    ring_phy_send(0, 0, sync_a, 12);
    #($urandom_range(i % 2 == 0 ? 20000 : 2000, 100) * 1ns);
    ring_phy_send(0, 1, sync_b, 12);
    #($urandom_range(5000, 200) * 1ns);
    ring_phy_send(0, 1, fu_b, 12);
    #($urandom_range(12000, 5000) * 1ns);
  end
endtask

task automatic test_step_interlink_lost();
  ring_start(1, 1'b1, 1'b1);
  redbox_set(0, 0, MODE_HSR_SAN);
  redbox_set(0, 1, MODE_HSR_PRP);
  step_hold_time(0, 6);
  for (int port = 0; port < NUM_GMII; port++)
    ring_set_link_delay(0, port, longint'(21 + 5 * port) << 16 | 16'h2000);
  fork
    step_interlink_lost_run(0, STEP_SAN_GM, SAN_BASE + 48'h5);
    begin
      #2500ns;
      step_interlink_lost_run(1, STEP_PRP_GM, DANP_BASE + 48'h5);
    end
  join
  #(8 * HOLD_TICK);
  step_interlink_ring_side(4);
  #(8 * HOLD_TICK);
  ring_drain();
  step_finish(1, 10);
endtask
