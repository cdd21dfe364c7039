// LINK FAULT AND DRAIN ON THE 10 GB/S INTERLINK

localparam realtime XG_COLUMN = 3.2ns;
localparam realtime XG_FAULT_CLEAR = 128 * XG_COLUMN;  // without a fault sequence, back to OK
localparam realtime XG_FAULT_SETTLE = 2us;  // crossings and register reads around a change
localparam bit [47:0] XG_PEER_ADDR = 48'h0015_4E00_0CA0;
localparam realtime XG_PEER_CABLE = 43.7ns;
localparam int XG_PD_INTERVAL_US = 50;

typedef struct {
  longint local_faults;
  longint remote_faults;
  longint drained;
  longint tx_frames;
  longint rx_errors;
  longint req_sent;
  longint resp_sent;
} xg_fault_counts_t;

rsp_model_pkg::rsp_ptp_peer xg_peer;
int xg_syncs_sent;  // ring Syncs, each bound for port 4 once
int xg_host_sent;  // host frames to port 4 alone
bit xg_traffic_on;

task automatic xg_fault_counts(int node, output xg_fault_counts_t counts);
  bit [31:0] value;
  rsp_apb_master apb = rsp_tb_env::apb(node);
  apb.read_ok(REG_XG_LOCAL_FAULTS, value);
  counts.local_faults = value;
  apb.read_ok(REG_XG_REMOTE_FAULTS, value);
  counts.remote_faults = value;
  apb.read_ok(REG_XG_TX_DRAINED, value);
  counts.drained = value;
  ring_counter(node, XGMII_PORT, CNT_TX_FRAMES, counts.tx_frames);
  ring_counter(node, XGMII_PORT, CNT_RX_GMII_ERR, counts.rx_errors);
  pd_read(node, XGMII_PORT, REG_PD_REQ_SENT, counts.req_sent);
  pd_read(node, XGMII_PORT, REG_PD_RESP_SENT, counts.resp_sent);
endtask

task automatic xg_status(int node, output bit [31:0] status);
  rsp_tb_env::apb(node).read_ok(REG_XG_STATUS, status);
endtask

// IRQ_STATUS.LINK_FAULT must be set, and the irq pin high with only that bit enabled. The bit is
// cleared again for the next change.
task automatic xg_expect_irq(int node, string label);
  bit [31:0] value;
  rsp_tb_env::apb(node).read_ok(REG_IRQ_STATUS, value);
  rsp_tb_env::check(value[IRQ_LINK_FAULT], $sformatf(
                    "%s: IRQ_STATUS.LINK_FAULT clear (0x%02x)", label, value));
  rsp_tb_env::check(rsp_tb_env::node(node).vif.irq === 1'b1, $sformatf(
                    "%s: irq low with LINK_FAULT set and enabled", label));
  rsp_tb_env::apb(node).write_ok(REG_IRQ_STATUS, 32'(1) << IRQ_LINK_FAULT);
  rsp_tb_env::apb(node).read_ok(REG_IRQ_STATUS, value);
  rsp_tb_env::check(!value[IRQ_LINK_FAULT], $sformatf(
                    "%s: IRQ_STATUS.LINK_FAULT still set after its W1C write", label));
  rsp_tb_env::node(node).cycles(4);
  rsp_tb_env::check(rsp_tb_env::node(node).vif.irq === 1'b0, $sformatf(
                    "%s: irq still high after LINK_FAULT was cleared", label));
endtask

task automatic xg_expect_no_irq(int node, string label);
  bit [31:0] value;
  rsp_tb_env::apb(node).read_ok(REG_IRQ_STATUS, value);
  rsp_tb_env::check(!value[IRQ_LINK_FAULT], $sformatf(
                    "%s: IRQ_STATUS.LINK_FAULT set with no change of the link-fault state", label));
endtask

// Waits until port 4 has sent data words without a break for `into`, which only a long frame
// does, so that a fault started now cuts it.
task automatic xg_wait_tx_frame(int node, realtime into, realtime limit = 200us);
  rsp_xgmii_phy phy = xg_phy(node);
  realtime give_up = $realtime + limit;
  realtime data_since = -1.0;
  while ($realtime < give_up && (data_since < 0 || $realtime - data_since < into)) begin
    phy.tx_cycles(1);
    if (phy.vif.txc !== 8'h00) data_since = -1.0;
    else if (data_since < 0) data_since = $realtime;
  end
  rsp_tb_env::check($realtime < give_up, "no long frame on the XGMII transmit lines to cut");
endtask

// A host frame to port 4 alone, counted as handed to it
function automatic void xg_host_to_port4(int node, int length);
  rsp_model_pkg::rsp_model_frame frame = ring_data_frame(
      XG_PROXY_BASE + 48'h10, ring_node_addr(node), length
  );
  rsp_tb_env::host_tx(node).send(frame.data, 4'd12);
  xg_host_sent++;
endfunction

// BACKGROUND TRAFFIC FOR PORT 4
// Ring Syncs arrive on ports 0 and 1 and go to port 4 once each, and the host sends to port 4
// alone. Peer delay runs on port 4 against the peer model behind the XGMII.
task automatic xg_fault_traffic(int node);
  int index = 0;
  while (xg_traffic_on) begin
    int port = index % 2;
    if (rsp_tb_env::phy(node, port).settled_queued() < 2) begin
      ring_phy_send(node, port, tc_sync(index, index % 3 == 1), 12);
      xg_syncs_sent++;
    end
    if (index % 2 == 0 && rsp_tb_env::host_tx(node).settled_queued() < 2) begin
      xg_host_to_port4(node, index % 6 == 0 ? 1514 : $urandom_range(600, 60));
    end
    index++;
    #($urandom_range(2500, 800) * 1ns);
  end
endtask

// Transmit lines over [from, to): sequences of each kind, starts, idle and all words.
typedef struct {
  int local_sequences;
  int remote_sequences;
  int starts;
  longint idle_words;
  longint words;
} xg_tx_view_t;

function automatic xg_tx_view_t xg_tx_now(int node);
  rsp_xgmii_phy phy = xg_phy(node);
  xg_tx_view_t  view;
  view.local_sequences = phy.sequences[1][0];
  view.remote_sequences = phy.sequences[1][1];
  view.starts = phy.starts[1][0] + phy.starts[1][1];
  view.idle_words = phy.idle_words[1];
  view.words = phy.words[1];
  return view;
endfunction

// ONE FAULT
// kind is the fault received, where puts its start between frames, into a frame being received,
// or into a frame being sent. The transmit lines are checked over the fault less the time the
// state takes to follow the line.
task automatic xg_fault_case(int node, byte unsigned kind, string where, realtime duration);
  rsp_xgmii_phy phy = xg_phy(node);
  string label = $sformatf(
      "%s fault of %0.1f us %s",
      kind == rsp_xgmii_phy::LocalFault ? "local" : "remote",
      duration / 1us,
      where
  );
  int columns = int'($ceil(duration / XG_COLUMN));
  bit is_local = kind == rsp_xgmii_phy::LocalFault;
  xg_fault_counts_t earlier;
  xg_fault_counts_t later;
  xg_tx_view_t view_from;
  xg_tx_view_t view_to;
  bit [31:0] status;
  realtime began;
  realtime ended;
  rsp_tb_env::note(label);
  xg_fault_counts(node, earlier);
  xg_expect_no_irq(node, {label, ", before"});

  if (where == "into a received frame") begin
    rsp_frame victim = rsp_model_pkg::rsp_model_probe::to_tb(
        ring_data_frame(ring_node_addr(node), XG_PROXY_BASE + 48'h20, 1500)
    );
    phy.send(victim);
    while (phy.current != victim) #1.1ns;
    #400ns;
    phy.fault_now(kind, columns);
  end else if (where == "into a sent frame") begin
    xg_host_to_port4(node, 1514);
    xg_wait_tx_frame(node, 200ns);
    phy.fault_now(kind, columns);
  end else begin
    phy.fault(kind, columns);
  end
  while (phy.settled_queued() != 0 && !phy.fault_running()) #(XG_COLUMN);
  began = $realtime;

  // Inside the fault
  if (duration >= 4 * XG_FAULT_SETTLE) begin
    #(XG_FAULT_SETTLE);
    view_from = xg_tx_now(node);
    xg_status(node, status);
    rsp_tb_env::check(status[XG_LOCAL_FAULT] == is_local && status[XG_REMOTE_FAULT] == !is_local,
                      $sformatf("%s: XG_STATUS 0x%03x inside the fault", label, status));
    xg_expect_irq(node, {label, ", entry"});
    #(duration - 2 * XG_FAULT_SETTLE);
    view_to = xg_tx_now(node);
    if (is_local) begin
      rsp_tb_env::check(
          view_to.remote_sequences - view_from.remote_sequences >=
                        2 * (view_to.words - view_from.words) - 2,
          $sformatf(
          "%s: %0d remote fault sequences in %0d transmit words",
          label,
          view_to.remote_sequences - view_from.remote_sequences,
          view_to.words - view_from.words
          ));
    end else begin
      rsp_tb_env::check(
          view_to.idle_words - view_from.idle_words == view_to.words - view_from.words, $sformatf(
          "%s: %0d of %0d transmit words idle",
          label,
          view_to.idle_words - view_from.idle_words,
          view_to.words - view_from.words
          ));
    end
    rsp_tb_env::check(
        view_to.starts == view_from.starts && (is_local || view_to.remote_sequences ==
                      view_from.remote_sequences) && view_to.local_sequences ==
                      view_from.local_sequences,
        $sformatf(
        "%s: %0d frames started and %0d sequences sent inside the fault",
        label,
        view_to.starts - view_from.starts,
        view_to.remote_sequences +
                      view_to.local_sequences - view_from.remote_sequences -
                      view_from.local_sequences
        ));
  end else begin
    #150ns;
    xg_status(node, status);
    rsp_tb_env::check(status[XG_LOCAL_FAULT] == is_local && status[XG_REMOTE_FAULT] == !is_local,
                      $sformatf("%s: XG_STATUS 0x%03x inside the fault", label, status));
  end
  while (phy.fault_running()) #(XG_COLUMN);
  ended = $realtime;

  // Back to OK
  #(XG_FAULT_CLEAR + XG_FAULT_SETTLE);
  xg_status(node, status);
  rsp_tb_env::check(
      !status[XG_LOCAL_FAULT] && !status[XG_REMOTE_FAULT], $sformatf(
      "%s: XG_STATUS 0x%03x %0.1f us after the fault", label, status, ($realtime - ended) / 1us));
  if (duration >= 4 * XG_FAULT_SETTLE) xg_expect_irq(node, {label, ", exit"});
  else begin
    // Entry and exit both fell between the reads, and one W1C clears what both set
    xg_expect_irq(node, {label, ", entry and exit"});
  end
  xg_fault_counts(node, later);
  rsp_tb_env::check(
      later.local_faults - earlier.local_faults == is_local &&
                    later.remote_faults - earlier.remote_faults == !is_local,
      $sformatf(
      "%s: XG_LOCAL_FAULTS +%0d, XG_REMOTE_FAULTS +%0d",
      label,
      later.local_faults - earlier.local_faults,
      later.remote_faults - earlier.remote_faults
      ));
  if (where == "into a received frame")
    rsp_tb_env::check(later.rx_errors - earlier.rx_errors == 1, $sformatf(
                      "%s: RX_GMII_ERR of port 4 +%0d for the frame cut by the fault",
                      label,
                      later.rx_errors - earlier.rx_errors
                      ));
  xg_check_resume(node, label);
endtask

// A frame queued after the fault must leave port 4 behind no more than the frames ahead of it.
task automatic xg_check_resume(int node, string label);
  rsp_xgmii_phy phy = xg_phy(node);
  rsp_tb_pkg::rsp_frame marker = rsp_frame::build(
      XG_PROXY_BASE + 48'h11, ring_node_addr(node), TEST_TYPE, 100
  );
  realtime give_up;
  bit seen = 1'b0;
  int from = phy.settled_received();
  rsp_tb_env::host_tx(node).send(marker.data, 4'd12);
  xg_host_sent++;
  give_up = $realtime + 30us;
  while (!seen && $realtime < give_up) begin
    #100ns;
    for (int i = from; i < phy.received.size(); i++) seen |= phy.received[i].same(marker);
  end
  rsp_tb_env::check(
      seen, $sformatf(
      "%s: a host frame queued after the fault did not leave port 4 within 30 us", label));
endtask

// Two faults back to back of different kinds: the state changes directly and each counts.
task automatic xg_fault_swap(int node);
  rsp_xgmii_phy phy = xg_phy(node);
  xg_fault_counts_t earlier;
  xg_fault_counts_t later;
  bit [31:0] status;
  xg_fault_counts(node, earlier);
  rsp_tb_env::note("local fault then remote fault");
  phy.fault(rsp_xgmii_phy::LocalFault, int'(20us / XG_COLUMN));
  phy.fault(rsp_xgmii_phy::RemoteFault, int'(20us / XG_COLUMN));
  #10us;
  xg_status(node, status);
  rsp_tb_env::check(status[XG_LOCAL_FAULT] && !status[XG_REMOTE_FAULT], $sformatf(
                    "swap: XG_STATUS 0x%03x in the local fault", status));
  xg_expect_irq(node, "swap, entry");
  #20us;
  xg_status(node, status);
  rsp_tb_env::check(!status[XG_LOCAL_FAULT] && status[XG_REMOTE_FAULT], $sformatf(
                    "swap: XG_STATUS 0x%03x in the remote fault", status));
  xg_expect_irq(node, "swap, change of kind");
  while (phy.fault_running() || phy.settled_queued() != 0) #(XG_COLUMN);
  #(XG_FAULT_CLEAR + XG_FAULT_SETTLE);
  xg_status(node, status);
  rsp_tb_env::check(status[1:0] == 2'b00, $sformatf("swap: XG_STATUS 0x%03x after", status));
  xg_expect_irq(node, "swap, exit");
  xg_fault_counts(node, later);
  rsp_tb_env::check(
      later.local_faults - earlier.local_faults == 1 &&
                    later.remote_faults - earlier.remote_faults == 1,
      $sformatf(
      "swap: XG_LOCAL_FAULTS +%0d, XG_REMOTE_FAULTS +%0d",
      later.local_faults - earlier.local_faults,
      later.remote_faults - earlier.remote_faults
      ));
  xg_check_resume(node, "swap");
endtask

// Three sequences are one short of a fault, and a run of sequences with 40 idle columns
// between them is still a fault.
task automatic xg_fault_threshold(int node);
  rsp_xgmii_phy phy = xg_phy(node);
  xg_fault_counts_t earlier;
  xg_fault_counts_t later;
  bit [31:0] status;
  xg_fault_counts(node, earlier);
  phy.fault(rsp_xgmii_phy::LocalFault, 3, 1);
  phy.wait_idle(10us);
  #(XG_FAULT_SETTLE);
  xg_expect_no_irq(node, "three sequences");
  xg_fault_counts(node, later);
  rsp_tb_env::check(
      later.local_faults == earlier.local_faults, $sformatf(
      "three local fault sequences made %0d faults", later.local_faults - earlier.local_faults));
  phy.fault(rsp_xgmii_phy::RemoteFault, 12, 40);
  #(4 * 41 * XG_COLUMN + 200ns);
  xg_status(node, status);
  rsp_tb_env::check(status[XG_REMOTE_FAULT], $sformatf(
                    "sequences 40 columns apart: XG_STATUS 0x%03x", status));
  phy.wait_idle(10us);
  #(XG_FAULT_CLEAR + XG_FAULT_SETTLE);
  xg_expect_irq(node, "sequences 40 columns apart");
  xg_fault_counts(node, later);
  rsp_tb_env::check(later.remote_faults - earlier.remote_faults == 1, $sformatf(
                    "sequences 40 columns apart made %0d remote faults",
                    later.remote_faults - earlier.remote_faults
                    ));
endtask

// Every Sync that left port 4 against its ring arrival: correctionField within the bound of the
// residence time plus the ingress port's LINK_DELAY, computed here from the wire times.
function automatic int xg_check_syncs(int node);
  realtime in_time[int];
  longint in_corr[int];
  int in_port[int];
  int checked = 0;
  realtime worst = 0;
  rsp_xgmii_phy xphy = xg_phy(node);
  for (int port = 0; port < 2; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
    foreach (phy.delivered[i]) begin
      rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
          phy.delivered[i]
      );
      if (!frame.fcs_ok || !frame.is_ptp_event() || frame.ptp_msg() != PTP_SYNC) continue;
      in_time[frame.ptp_seq_id()] = frame.sfd_time;
      in_corr[frame.ptp_seq_id()] = frame.ptp_correction();
      in_port[frame.ptp_seq_id()] = port;
    end
  end
  foreach (xphy.received[i]) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(
        xphy.received[i]
    );
    int id;
    real error;
    if (!frame.fcs_ok || !frame.is_ptp_event() || frame.ptp_msg() != PTP_SYNC) continue;
    id = frame.ptp_seq_id();
    if (!in_time.exists(id)) begin
      rsp_tb_log::error($sformatf("Sync %0d left port 4 and never arrived", id));
      continue;
    end
    error = real'(frame.ptp_correction() - in_corr[id] -
                  model_board.nodes[node].link_delay[in_port[id]]) / 65536.0 -
        (frame.sfd_time - in_time[id]) / 1ns;
    if (error < 0) error = -error;
    if (error * 1ns > worst) worst = error * 1ns;
    rsp_tb_env::check(error * 1ns <= TC_LIMIT, $sformatf(
                      "Sync %0d on port 4: correctionField off by %0.3f ns", id, error));
    checked++;
  end
  $display("WORST tc error ring_to_xg across faults %0.3f ns over %0d Syncs, limit %0.1f ns",
           worst / 1ns, checked, TC_LIMIT / 1ns);
  return checked;
endfunction

// DR17
// One node with pair 0 as an HSR-SAN RedBox and port 4 on the XGMII, facing a one-step peer
// with peer delay running. Ring Syncs, host frames and peer delay frames are queued for port 4
// throughout, while faults of both kinds, short and long, start between frames, into a frame
// being received and into one being sent. Every frame handed to port 4 is sent or drained.
task automatic xg_fault_run(int long_us);
  xg_fault_counts_t first;
  xg_fault_counts_t last;
  realtime long_fault = long_us * 1us;
  longint handed;
  longint entries;
  int sent_good = 0;
  int cut = 0;
  int syncs_checked;
  bit valid;
  longint delay;
  rsp_xgmii_phy xphy = xg_phy(0);
  xphy.rx_ppm = 100.0;
  xphy.tx_ppm = -100.0;
  xg_start(1);
  redbox_set(0, 0, MODE_HSR_SAN);
  ring_set_link_delay(0, 0, TC_LINK_DELAY_A);
  ring_set_link_delay(0, 1, TC_LINK_DELAY_B);
  rsp_tb_env::apb(0).write_ok(REG_IRQ_STATUS, 32'h3F);
  rsp_tb_env::apb(0).write_ok(REG_IRQ_MASK, 32'(1) << IRQ_LINK_FAULT);
  xg_peer = new(0, XGMII_PORT, XG_PEER_ADDR);
  xg_peer.cable = XG_PEER_CABLE;
  xg_peer.start();
  pd_configure(0, XG_PD_INTERVAL_US, 2, 3);
  xg_fault_counts(0, first);
  rsp_tb_env::apb(0).write_ok(REG_PD_CTRL, 32'(1) << XGMII_PORT);
  #(4 * XG_PD_INTERVAL_US * 1us);

  xg_traffic_on = 1'b1;
  fork
    xg_fault_traffic(0);
  join_none
  #20us;
  xg_fault_threshold(0);
  xg_fault_case(0, rsp_xgmii_phy::LocalFault, "between frames", 20ns);
  xg_fault_case(0, rsp_xgmii_phy::RemoteFault, "between frames", 20ns);
  xg_fault_case(0, rsp_xgmii_phy::LocalFault, "into a sent frame", long_fault);
  xg_fault_case(0, rsp_xgmii_phy::RemoteFault, "into a sent frame", long_fault);
  xg_fault_case(0, rsp_xgmii_phy::LocalFault, "into a received frame", 12us);
  xg_fault_case(0, rsp_xgmii_phy::RemoteFault, "into a received frame", 12us);
  xg_fault_case(0, rsp_xgmii_phy::LocalFault, "between frames", long_fault);
  xg_fault_swap(0);
  #(4 * XG_PD_INTERVAL_US * 1us);
  pd_valid(0, XGMII_PORT, valid);
  rsp_tb_env::check(valid, "link delay of port 4 not valid again after the faults");
  pd_check_delay(0, XGMII_PORT, XG_PEER_CABLE, PD_BOUND, 2, delay);
  xg_traffic_on = 1'b0;
  pd_wind_down(0);
  #(2 * XG_PD_INTERVAL_US * 1us);
  ring_drain(20us);
  rsp_tb_env::apb(0).write_ok(REG_PD_CTRL, 32'h0);
  #(2 * XG_PD_INTERVAL_US * 1us);
  xg_fault_counts(0, last);

  // Every frame handed to port 4 was sent whole or drained, never both
  foreach (xphy.received[i]) begin
    if (xphy.received[i].fcs_ok) sent_good++;
    else cut++;
  end
  entries = last.local_faults - first.local_faults + last.remote_faults - first.remote_faults;
  handed = xg_syncs_sent + xg_host_sent + (last.req_sent - first.req_sent) +
      (last.resp_sent - first.resp_sent);
  $display("MEASURE xg_fault handed=%0d sent=%0d drained=%0d cut=%0d tx_frames=%0d", handed,
           sent_good, last.drained - first.drained, cut, last.tx_frames - first.tx_frames);
  rsp_tb_env::check(last.tx_frames - first.tx_frames == sent_good, $sformatf(
                    "TX_FRAMES of port 4 +%0d, %0d frames left it good",
                    last.tx_frames - first.tx_frames,
                    sent_good
                    ));
  rsp_tb_env::check(last.drained - first.drained == handed - sent_good, $sformatf(
                    "XG_TX_DRAINED +%0d, %0d frames handed to port 4 and %0d sent",
                    last.drained - first.drained,
                    handed,
                    sent_good
                    ));

  // Each entry into a fault state may cut the frame then on the wire, and the two faults started
  // into a sent frame must
  rsp_tb_env::check(cut >= 2 && cut <= entries, $sformatf(
                    "%0d frames cut on the wire, at least 2 and at most %0d expected", cut, entries
                    ));
  rsp_tb_env::check(last.drained - first.drained >= 2, "the long faults drained no frame");

  // PTP after the faults
  syncs_checked = xg_check_syncs(0);
  rsp_tb_env::check(syncs_checked >= sent_good / 4, $sformatf(
                    "only %0d Syncs checked on port 4", syncs_checked));
  pd_valid(0, XGMII_PORT, valid);
  rsp_tb_env::check(!valid, "link delay of port 4 still valid with peer delay off");
  rsp_tb_env::check(xg_peer.errors == 0, $sformatf("the peer model found %0d errors", xg_peer.errors
                    ));
  xg_ptp_check_clean(0, 1'b0);
endtask

task automatic test_xg_fault();
  xg_fault_run(test_count("long_us", 300));
endtask

// PEER DELAY ON THE 10 GB/S LINK
// Port 4 on the XGMII faces a peer model behind a cable, with the XGMII clocks 100 ppm off in
// opposite senses. The peer answers one-step or two-step and sends requests of its own, and
// every response of the switch is checked against the wire times of the request it answers.
task automatic pdelay_xg_run(bit two_step);
  localparam int IntervalUs = 20;
  localparam int Shift = 2;
  localparam int Intervals = 14;
  realtime cable = real'($urandom_range(200_000, 5_000)) * 1ps;
  realtime bound = two_step ? PD_BOUND_TWO_STEP : PD_BOUND;
  rsp_xgmii_phy phy = xg_phy(0);
  pd_counts_t start_counts;
  longint measured;
  bit valid;
  int requests = 0;
  int responses = 0;
  phy.rx_ppm   = 100.0;
  phy.tx_ppm   = -100.0;
  phy.rx_phase = real'($urandom_range(6399)) / 1000.0;
  xg_start(1);
  pd_configure(0, IntervalUs, Shift, 3);
  xg_peer = new(0, XGMII_PORT, XG_PEER_ADDR);
  xg_peer.cable = cable;
  xg_peer.two_step = two_step;
  xg_peer.request_every = 9us;
  xg_peer.start();
  pd_read_counts(0, XGMII_PORT, start_counts);
  rsp_tb_env::apb(0).write_ok(REG_PD_CTRL, 32'(1) << XGMII_PORT);
  #(Intervals * IntervalUs * 1us);
  pd_valid(0, XGMII_PORT, valid);
  rsp_tb_env::check(valid, "port 4: link delay not valid");
  pd_check_delay(0, XGMII_PORT, cable, bound, Shift, measured);

  // Wind down, then switch off: the link delay is invalid at once
  xg_peer.request_every = 0;
  pd_wind_down(0);
  #(3 * IntervalUs * 1us);
  rsp_tb_env::apb(0).write_ok(REG_PD_CTRL, 32'h0);
  pd_valid(0, XGMII_PORT, valid);
  rsp_tb_env::check(!valid, "port 4: link delay still valid after ENABLE fell");

  // Requests and responses on the transmit lines, each response against its request
  foreach (phy.received[i]) begin
    rsp_model_pkg::rsp_model_frame frame = rsp_model_pkg::rsp_model_probe::from_tb(phy.received[i]);
    int match = -1;
    if (frame.dst() != rsp_model_pkg::MAC_PTP_PDELAY) continue;
    rsp_tb_env::check(frame.fcs_ok && !frame.has_hsr() && frame.src() == ring_node_addr(0),
                      $sformatf("port 4 frame %0d: %s", i, frame.describe()));
    if (frame.ptp_msg() == PTP_PDELAY_REQ) begin
      requests++;
      continue;
    end
    if (frame.ptp_msg() != PTP_PDELAY_RESP) continue;
    responses++;
    for (int j = phy.delivered.size() - 1; j >= 0; j--) begin
      rsp_model_pkg::rsp_model_frame request = rsp_model_pkg::rsp_model_probe::from_tb(
          phy.delivered[j]
      );
      if (request.sfd_time < frame.sfd_time && request.is_ptp() &&
          request.ptp_msg() == PTP_PDELAY_REQ && request.ptp_seq_id() == frame.ptp_seq_id()) begin
        match = j;
        break;
      end
    end
    if (match < 0) begin
      rsp_tb_log::error($sformatf("port 4: response %0d answers no request", frame.ptp_seq_id()));
      continue;
    end
    begin
      rsp_model_pkg::rsp_model_frame request = rsp_model_pkg::rsp_model_probe::from_tb(
          phy.delivered[match]
      );
      realtime turnaround = frame.sfd_time - request.sfd_time;
      real written = real'(frame.ptp_correction() - request.ptp_correction()) / 65536.0;
      real error = written - turnaround / 1ns;
      rsp_tb_env::check(
          error <= PD_TURNAROUND_LIMIT / 1ns && -error <= PD_TURNAROUND_LIMIT / 1ns, $sformatf(
          "port 4: turnaround written %0.3f ns, true %0.3f ns", written, turnaround / 1ns));
    end
  end
  rsp_tb_env::check(requests >= Intervals - 1, $sformatf(
                    "port 4: %0d requests in %0d intervals", requests, Intervals));
  rsp_tb_env::check(xg_peer.requests_seen == requests && xg_peer.answered == requests, $sformatf(
                    "port 4: the peer saw %0d requests and answered %0d of %0d",
                    xg_peer.requests_seen,
                    xg_peer.answered,
                    requests
                    ));
  rsp_tb_env::check(
      responses == xg_peer.requests_sent, $sformatf(
      "port 4: %0d responses to %0d requests of the peer", responses, xg_peer.requests_sent));
  pd_check_counts(0, XGMII_PORT, start_counts, requests, responses, xg_peer.answered,
                  two_step ? xg_peer.answered : 0, 0);
endtask

task automatic test_pdelay_xg();
  pdelay_xg_run(1'b0);
endtask

task automatic test_pdelay_xg_two_step();
  pdelay_xg_run(1'b1);
endtask
