// CUT-THROUGH LATENCY

localparam realtime LATENCY_LIMIT = 1000ns;

// Wire time of a maximum-size local frame (1,518 bytes from the host, HSR tag, FCS, preamble, gap).
localparam realtime LATENCY_LOCAL_FRAME = (1518 + 6 + 4 + 8 + 12) * 8ns;

function automatic void latency_report(string title, realtime limit, int expected[string],
                                       rsp_model_pkg::rsp_model_stat stats[string]);
  foreach (expected[kind]) begin
    rsp_model_pkg::rsp_model_stat stat;
    if (!stats.exists(kind)) begin
      rsp_tb_log::error($sformatf("%s: no %s frame was measured", title, kind));
      continue;
    end
    stat = stats[kind];
    $display("WORST %s %s %0.3f ns at %0d bytes, best %0.3f ns, %0d frames, limit %0.0f ns", title,
             kind, stat.worst / 1ns, stat.worst_bytes, stat.best / 1ns, stat.count, limit / 1ns);
    rsp_tb_env::check(stat.count == expected[kind], $sformatf(
                      "%s %s: %0d of %0d frames measured", title, kind, stat.count, expected[kind]
                      ));
    rsp_tb_env::check(
        stat.worst < limit, $sformatf(
        "%s %s: worst %0.3f ns is over %0.0f ns", title, kind, stat.worst / 1ns, limit / 1ns));
  end
endfunction

// Tagged frames of every size in [smallest, largest] with FCS, ring port to ring port on an idle
// switch. Plain frames go from port 0 to 1, VLAN frames from 2 to 3, one-step Syncs the other way.
task automatic latency_sweep(int smallest, int largest, int step, int syncs);
  int expected[string];
  ring_start(1);
  expected["data"] = 0;
  expected["data_vlan"] = 0;
  expected["sync"] = 0;
  expected["sync_vlan"] = 0;
  for (int bytes = smallest; bytes <= largest; bytes += step) begin
    bit [15:0] seq = 16'(expected["data"]);
    ring_phy_send(0, 0, ring_tagged_frame(
                  RING_FOREIGN_BASE, RING_FOREIGN_BASE + 48'h40, seq, bytes - 4), 64);
    ring_phy_send(0, 2, ring_tagged_frame(
                  RING_FOREIGN_BASE, RING_FOREIGN_BASE + 48'h41, seq, bytes - 4, 1'b1), 64);
    expected["data"]++;
    expected["data_vlan"]++;
  end
  for (int i = 0; i < syncs; i++) begin
    rsp_model_pkg::rsp_model_frame sync = rsp_model_pkg::model_make_sync(
        RING_FOREIGN_BASE + 48'h42, 16'(i), longint'(i) << 16, i % 2 == 1, 16'hE00A
    );
    sync.insert_hsr_tag(4'h0, 16'h0800 + 16'(i));
    ring_phy_send(0, i % 2 == 1 ? 3 : 1, sync, 2000);
    expected[i%2==1?"sync_vlan" : "sync"]++;
  end
  ring_drain(20us);
  model_board.check_latency = 1'b1;
  ring_check();
  latency_report("latency", LATENCY_LIMIT, expected, model_board.latency);
endtask

task automatic test_latency_idle();
  latency_sweep(64, 1522, 1, 400);
endtask

task automatic test_latency_idle_quick();
  latency_sweep(64, 1522, 97, 8);
endtask

// Ring frames cross a port that the host keeps busy with maximum-size frames. Each may wait for
// the local frame already on the wire, and no longer. A ring frame is sent only after the one
// before it has left, so that no ring frame waits behind another.
task automatic latency_load_run(int ring_frames);
  localparam bit [47:0] Source = RING_FOREIGN_BASE + 48'h43;
  int expected[string];
  int local_sent;
  rsp_gmii_phy egress = rsp_tb_env::phy(0, 1);
  ring_start(1);
  ring_host_gap(0, 0);
  for (int i = 0; i < ring_frames * 2; i++) begin
    model_probe.host_send(0, ring_data_frame(RING_GROUP, ring_node_addr(0), 1518), 0);
  end
  #5us;
  expected["data"] = 0;
  expected["data_vlan"] = 0;
  for (int i = 0; i < ring_frames; i++) begin
    bit vlan = i % 2 == 1;
    int left = 0;
    realtime give_up;
    ring_phy_send(0, 0, ring_tagged_frame(
                  RING_FOREIGN_BASE, Source, 16'(i), $urandom_range(1518, 60), vlan), 12);
    expected[vlan?"data_vlan" : "data"]++;
    give_up = $realtime + 100us;
    while (left <= i && $realtime < give_up) begin
      #100ns;
      left = 0;
      foreach (egress.received[j]) left += egress.received[j].src() == Source;
    end
    #($urandom_range(13_000) * 1ns);
  end
  local_sent = 0;
  foreach (egress.received[i]) local_sent += egress.received[i].src() == ring_node_addr(0);
  rsp_tb_env::check(local_sent >= ring_frames / 2, $sformatf(
                    "only %0d local frames left port 1 under the flood", local_sent));
  ring_drain();
  model_board.check_latency = 1'b0;
  ring_check();
  latency_report("latency_load", LATENCY_LIMIT + LATENCY_LOCAL_FRAME, expected,
                 model_board.latency);
endtask

task automatic test_latency_load();
  latency_load_run(200);
endtask

task automatic test_latency_load_quick();
  latency_load_run(12);
endtask

