// Testbench of forwarding with the duplicate table of the design, mostly its QuadBox rules.

module tb;
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;

  localparam bit [47:0] NODE = 48'h0015_4E00_0010;
  localparam bit [47:0] SOURCE = 48'h0015_4E00_0160;
  localparam bit [47:0] PEER = 48'h0015_4E00_0270;  // unicast to another node
  localparam bit [47:0] GROUP = 48'h0115_4E00_0001;
  localparam bit [47:0] PTP_GROUP = 48'h011B_1900_0000;
  localparam bit [47:0] SUP_GROUP = 48'h0115_4E00_0100;
  localparam int STEP_CYCLES = 60;
  localparam int FRAME_LEN = 300;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  rsp_unit_watchdog #(.CYCLES(400_000)) u_watchdog (.clk(clk));

  // DUT AND TABLE
  rsp_hdr_if                                  hdr     [NUM_PORTS] ();
  rsp_end_if                                  fin     [NUM_PORTS] ();
  rsp_dup_if                                  dup ();
  rsp_enq_if                                  enq ();
  rsp_copy_if                                 copy ();
  rsp_cfg_if                                  cfg ();
  rsp_proxy_if                                proxy ();
  rsp_hold_if                                 hold ();
  logic       [NUM_PORTS-1:0][1:0]            inflight;
  fwd_evt_t                                   evt     [NUM_PORTS];
  logic                                       table_ready;

  rsp_fwd dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .hdr_i   (hdr),
      .end_i   (fin),
      .dup_o   (dup),
      .enq_o   (enq),
      .copy_o  (copy),
      .cfg     (cfg),
      .inflight(inflight),
      .proxy   (proxy),
      .hold_o  (hold),
      .evt     (evt)
  );

  rsp_dupdisc u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .dup_i      (dup),
      .forget_time(16'd1000),
      .sweep_req  ('0),
      .sweep_epoch('0),
      .sweep_done (),
      .init_done  (table_ready),
      .evict      ()
  );

  // Proxy registers idle
  assign proxy.forget      = '0;
  assign proxy.index       = '0;
  assign proxy.clear_all   = 1'b0;
  assign proxy.clear_pair  = '0;
  assign proxy.clear_entry = 1'b0;

  // BOOKKEEPING
  int errors = 0;
  int checks = 0;
  int tests_passed = 0;
  int tests_failed = 0;
  string test_name = "startup";

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %s at %0t: %s", test_name, $time, what);
    end
  endfunction

  function automatic port_mask_t bit_of(int port);
    return port_mask_t'(1) << port;
  endfunction

  // CONFIGURATION AND QUEUES
  logic [NUM_PORTS-1:0] credit_ring;  // ring class credit per egress port

  task automatic set_port(int port, bit enable, mode_e mode, bit cut_through);
    cfg.set[port][0].enable = enable;
    cfg.set[port][0].mode = mode;
    cfg.set[port][0].cut_through = cut_through;
  endtask

  task automatic quadbox_config(bit cut_through);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < 2; s++) begin
        cfg.set[p][s] = '0;
        cfg.set[p][s].enable = 1'b1;
        cfg.set[p][s].mode = MODE_QUADBOX;
        cfg.set[p][s].node_addr = NODE;
        cfg.set[p][s].cut_through = cut_through;
      end
      cfg.idx[p] = 1'b0;
    end
    cfg.glb = '0;
    cfg.sup_to_host = '1;
    for (int p = 0; p < NUM_GMII; p++) cfg.tport[p] = '0;
    credit_ring = '1;
  endtask

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      enq.credit[p] = '1;
      enq.credit[p][QC_RING] = credit_ring[p];
    end
  end

  bit enq_half = 1'b0;  // the queue takes one enqueue every other cycle

  initial begin
    quadbox_config(1'b1);
    enq.ready = 1'b1;
  end

  always @(negedge clk) begin
    enq.ready <= enq_half ? !enq.ready : 1'b1;
  end

  // STEP CONVERTER STAND-IN
  // Every two-step Sync is taken and kept until a test releases it.
  end_rec_t                  held_fin[$];
  logic     [HOLD_CTX_W-1:0] held_ctx[$];

  assign hold.hold_ready = 1'b1;

  always @(posedge clk) begin
    if (rst_n && hold.hold_valid && hold.hold_ready) begin
      held_fin.push_back(hold.hold_fin);
      held_ctx.push_back(hold.hold_ctx);
    end
  end

  initial begin
    hold.rel_valid   = 1'b0;
    hold.rel_fin     = '0;
    hold.rel_ctx     = '0;
    hold.rel_convert = 1'b0;
  end

  task automatic release_held(bit convert);
    @(negedge clk);
    hold.rel_valid   = 1'b1;
    hold.rel_fin     = held_fin.pop_front();
    hold.rel_ctx     = held_ctx.pop_front();
    hold.rel_convert = convert;
    do @(posedge clk); while (!hold.rel_ready);
    @(negedge clk);
    hold.rel_valid = 1'b0;
  endtask

  // LOGS
  enq_t enqueued[$];
  typedef struct {
    handle_t           handle;
    logic [PORT_W-1:0] add;
    logic              done;
  } copy_event_t;
  copy_event_t copies[$];
  int unique_count[NUM_PORTS];
  int dup_count[NUM_PORTS];
  int own_count[NUM_PORTS];
  int err_count[NUM_PORTS];
  int credit_count[NUM_PORTS];
  int sup_count[NUM_PORTS];
  int link_tagged_count[NUM_PORTS];
  int learn_miss_count;

  int   cycle = 0;
  int   enq_cycles[$];  // cycle of each entry of enqueued
  int   end_cycle[NUM_PORTS];  // last end record taken

  always @(negedge clk) cycle++;

  always @(posedge clk) begin
    if (rst_n) begin
      if (enq.valid && enq.ready) begin
        enqueued.push_back(enq.entry);
        enq_cycles.push_back(cycle);
      end
      if (copy.valid) copies.push_back('{copy.handle, copy.add, copy.done});
      for (int p = 0; p < NUM_PORTS; p++) begin
        unique_count[p] += int'(evt[p].unique_rx);
        dup_count[p] += int'(evt[p].dup_rx);
        own_count[p] += int'(evt[p].own_rx);
        err_count[p] += int'(evt[p].err_rx);
        credit_count[p] += int'(evt[p].drop_credit);
        sup_count[p] += int'(evt[p].sup_rx);
        link_tagged_count[p] += int'(evt[p].link_tagged);
      end
      learn_miss_count += int'(proxy.learn_miss);
    end
  end

  function automatic void clear_logs();
    enqueued.delete();
    enq_cycles.delete();
    copies.delete();
    learn_miss_count = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      unique_count[p] = 0;
      dup_count[p] = 0;
      own_count[p] = 0;
      err_count[p] = 0;
      credit_count[p] = 0;
      sup_count[p] = 0;
      link_tagged_count[p] = 0;
    end
  endfunction

  function automatic port_mask_t sent_to(handle_t handle);
    port_mask_t mask = '0;
    foreach (enqueued[i]) if (enqueued[i].handle == handle) mask[enqueued[i].egress] = 1'b1;
    return mask;
  endfunction

  function automatic int copies_of(handle_t handle);
    int count = 0;
    foreach (enqueued[i]) count += int'(enqueued[i].handle == handle);
    return count;
  endfunction

  function automatic int done_count(handle_t handle);
    int count = 0;
    foreach (copies[i]) count += int'(copies[i].handle == handle && copies[i].done);
    return count;
  endfunction

  function automatic int added(handle_t handle);
    int count = 0;
    foreach (copies[i]) if (copies[i].handle == handle) count += int'(copies[i].add);
    return count;
  endfunction

  function automatic enq_t entry_of(handle_t handle, int port);
    foreach (enqueued[i]) begin
      if (enqueued[i].handle == handle && enqueued[i].egress == port_t'(port)) return enqueued[i];
    end
    return '0;
  endfunction

  // RECORD DRIVERS
  typedef struct {
    int          port;
    handle_t     handle;
    bit [47:0]   dst;
    bit [47:0]   src;
    bit          hsr;
    bit [3:0]    path;
    bit [15:0]   seq;
    bit          ptp;
    bit [3:0]    ptp_msg;
    bit          two_step;
    bit          sup;
    bit [3:0]    host_dest;
  } frame_d;

  logic     [NUM_PORTS-1:0] hdr_valid_r;
  hdr_rec_t                 hdr_rec_r   [NUM_PORTS];
  logic     [NUM_PORTS-1:0] hdr_ready_w;
  logic     [NUM_PORTS-1:0] end_valid_r;
  end_rec_t                 end_rec_r   [NUM_PORTS];
  logic     [NUM_PORTS-1:0] end_ready_w;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_drive
    assign hdr[p].valid = hdr_valid_r[p];
    assign hdr[p].rec = hdr_rec_r[p];
    assign hdr_ready_w[p] = hdr[p].ready;
    assign fin[p].valid = end_valid_r[p];
    assign fin[p].rec = end_rec_r[p];
    assign end_ready_w[p] = fin[p].ready;
  end

  always @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rst_n && end_valid_r[p] && end_ready_w[p]) end_cycle[p] = cycle;
    end
  end

  initial begin
    hdr_valid_r = '0;
    end_valid_r = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      hdr_rec_r[p] = '0;
      end_rec_r[p] = '0;
    end
  end

  function automatic frame_d ring_frame(int port, int handle, bit [47:0] dst, bit [15:0] seq);
    frame_d f;
    f = '{default: '0};
    f.port = port;
    f.handle = handle_t'(handle);
    f.dst = dst;
    f.src = SOURCE;
    f.hsr = 1'b1;
    f.path = 4'(port % 2);
    f.seq = seq;
    return f;
  endfunction

  task automatic put_header(frame_d f);
    hdr_rec_t rec;
    rec = '0;
    rec.port = port_t'(f.port);
    rec.handle = f.handle;
    rec.admitted = 1'b1;
    rec.complete = 1'b1;
    rec.dst = f.dst;
    rec.src = f.src;
    rec.hsr = f.hsr;
    rec.hsr_path = f.path;
    rec.hsr_seq = f.seq;
    rec.ethertype = f.ptp ? 16'h88F7 : (f.sup ? 16'h88FB : 16'h88B5);
    rec.ptp = f.ptp;
    rec.ptp_msg = f.ptp_msg;
    rec.ptp_two_step = f.two_step;
    rec.supervision = f.sup;
    rec.host_dest = f.host_dest;
    @(negedge clk);
    hdr_rec_r[f.port] = rec;
    hdr_valid_r[f.port] = 1'b1;
    do @(posedge clk); while (!hdr_ready_w[f.port]);
    @(negedge clk);
    hdr_valid_r[f.port] = 1'b0;
  endtask

  task automatic put_end(frame_d f, bit errored);
    end_rec_t rec;
    rec = '0;
    rec.port = port_t'(f.port);
    rec.handle = f.handle;
    rec.admitted = 1'b1;
    rec.err = errored;
    rec.len = flen_t'(FRAME_LEN);
    rec.hsr_lsdu_ok = 1'b1;
    rec.supervision = f.sup;
    @(negedge clk);
    end_rec_r[f.port] = rec;
    end_valid_r[f.port] = 1'b1;
    do @(posedge clk); while (!end_ready_w[f.port]);
    @(negedge clk);
    end_valid_r[f.port] = 1'b0;
  endtask

  task automatic settle();
    repeat (STEP_CYCLES) @(posedge clk);
  endtask

  task automatic send(frame_d f, bit errored);
    put_header(f);
    settle();
    put_end(f, errored);
    settle();
  endtask

  // EXPECTATION FROM THE RULES
  // Destinations of the first copy of a key received on a QuadBox port, every port with credit,
  // read off the table of the section "Forwarding in QuadBox mode".
  function automatic bit quad_port(int port);
    return cfg.set[port][cfg.idx[port]].enable && cfg.set[port][cfg.idx[port]].mode == MODE_QUADBOX;
  endfunction

  function automatic port_mask_t expect_first(frame_d f);
    port_mask_t mask = '0;
    int         same;
    int         other_a;
    bit         ring;
    bit         host;
    same = f.port ^ 1;
    other_a = (f.port < 2) ? 2 : 0;
    host = (f.dst == NODE || f.dst[40]) && (!f.ptp || cfg.set[f.port][0].ptp_to_host)
        && (!f.sup || cfg.sup_to_host[f.port]);
    if (!f.hsr) return host ? bit_of(HOST_PORT) : '0;
    if (f.src == NODE) return '0;
    ring = f.dst != NODE && (!f.ptp || f.ptp_msg == PTP_SYNC || f.ptp_msg == PTP_ANNOUNCE);
    if (ring) begin
      if (cfg.set[same][cfg.idx[same]].enable) mask |= bit_of(same);
      if (quad_port(other_a)) mask |= bit_of(other_a);
      if (quad_port(other_a + 1)) mask |= bit_of(other_a + 1);
    end
    if (host) mask |= bit_of(HOST_PORT);
    return mask & credit_ring;
  endfunction

  // Copies of a cut-through frame to ring ports leave as stored, behind the writer.
  function automatic void check_ring_copies(frame_d f, bit cut_through, bit event_copy);
    foreach (enqueued[i]) begin
      if (enqueued[i].handle == f.handle && enqueued[i].egress != port_t'(HOST_PORT)) begin
        check(enqueued[i].action.fmt == FMT_ASIS && enqueued[i].qclass == QC_RING &&
              enqueued[i].action.cut_through == cut_through &&
              enqueued[i].action.len == (cut_through ? flen_t'(0) : flen_t'(FRAME_LEN)) &&
              enqueued[i].action.ingress == port_t'(f.port) &&
              enqueued[i].action.ptp_event == event_copy, $sformatf(
              "copy of handle %0d to port %0d: fmt %s class %s cut %0b len %0d event %0b",
              f.handle, enqueued[i].egress, enqueued[i].action.fmt.name(),
              enqueued[i].qclass.name(), enqueued[i].action.cut_through,
              enqueued[i].action.len, enqueued[i].action.ptp_event));
      end
    end
  endfunction

  // TEST FRAME
  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    held_fin.delete();
    held_ctx.delete();
    rst_n = 1'b1;
    wait (table_ready);
    repeat (2) @(negedge clk);
    clear_logs();
  endtask

  task automatic start_test(string name, output int errors_at_start);
    test_name = name;
    errors_at_start = errors;
    quadbox_config(1'b1);
    reset_dut();
  endtask

  task automatic end_test(int errors_at_start);
    settle();
    check(dut.idle, "forwarding not idle at the end");
    check(inflight == '0, "frames still in flight at the end");
    if (errors == errors_at_start) begin
      tests_passed++;
      $display("PASS %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", test_name, errors - errors_at_start);
    end
  endtask

  // TESTS
  // Every frame kind from every ring port, each a new key: destinations, copies at the header,
  // actions and counters.
  task automatic test_candidates();
    int     start;
    int     handle = 1;
    frame_d f;
    frame_d kinds[$];
    start_test("candidates", start);
    cfg.set[1][0].ptp_to_host = 1'b1;
    cfg.set[2][0].ptp_to_host = 1'b1;
    cfg.sup_to_host = 6'b110111;

    for (int port = 0; port < 4; port++) begin
      kinds.delete();
      f = ring_frame(port, 0, GROUP, 16'h0);
      kinds.push_back(f);
      f = ring_frame(port, 0, PEER, 16'h0);
      kinds.push_back(f);
      f = ring_frame(port, 0, NODE, 16'h0);
      kinds.push_back(f);
      f = ring_frame(port, 0, GROUP, 16'h0);
      f.src = NODE;
      kinds.push_back(f);
      f = ring_frame(port, 0, GROUP, 16'h0);
      f.hsr = 1'b0;
      kinds.push_back(f);
      f = ring_frame(port, 0, PEER, 16'h0);
      f.hsr = 1'b0;
      kinds.push_back(f);
      f = ring_frame(port, 0, PTP_GROUP, 16'h0);
      f.ptp = 1'b1;
      f.ptp_msg = PTP_SYNC;
      kinds.push_back(f);
      f.ptp_msg = PTP_ANNOUNCE;
      kinds.push_back(f);
      f.ptp_msg = PTP_FOLLOW_UP;
      kinds.push_back(f);
      f.ptp_msg = PTP_PDELAY_REQ;
      kinds.push_back(f);
      f = ring_frame(port, 0, SUP_GROUP, 16'h0);
      f.sup = 1'b1;
      kinds.push_back(f);

      foreach (kinds[k]) begin
        port_mask_t want;
        port_mask_t ring_want;
        int unique_before;
        int dup_before;
        int own_before;
        f = kinds[k];
        f.handle = handle_t'(handle);
        f.seq = 16'(handle);
        handle++;
        want = expect_first(f);
        ring_want = want & ~bit_of(HOST_PORT);
        unique_before = unique_count[port];
        dup_before = dup_count[port];
        own_before = own_count[port];

        put_header(f);
        settle();
        check(sent_to(f.handle) == ring_want, $sformatf(
              "port %0d kind %0d: %b at the header, expected %b", port, k, sent_to(f.handle),
              ring_want));
        put_end(f, 1'b0);
        settle();
        check(sent_to(f.handle) == want, $sformatf("port %0d kind %0d: sent to %b, expected %b",
                                                   port, k, sent_to(f.handle), want));
        check(copies_of(f.handle) == $countones(want), "a port got two copies");
        check(done_count(f.handle) == 1 && added(f.handle) == $countones(want), $sformatf(
              "port %0d kind %0d: %0d done, %0d copies reported", port, k, done_count(f.handle),
              added(f.handle)));
        check_ring_copies(f, 1'b1, f.ptp && f.ptp_msg == PTP_SYNC);
        if (want[HOST_PORT]) begin
          check(entry_of(f.handle, HOST_PORT).action.fmt == (f.hsr ? FMT_TAG_DEL : FMT_ASIS),
                "host copy format");
        end

        // UNIQUE for a copy to the host or the other ring, OWN for the node's own frames
        if (f.hsr && f.src == NODE) begin
          check(own_count[port] == own_before + 1, $sformatf("port %0d kind %0d: OWN not counted",
                                                             port, k));
        end else begin
          check(unique_count[port] == unique_before + int'(
                (want & (bit_of(HOST_PORT) | (port < 2 ? 7'b0001100 : 7'b0000011))) != '0),
                $sformatf("port %0d kind %0d: UNIQUE %0d, was %0d", port, k, unique_count[port],
                          unique_before));
        end
        check(dup_count[port] == dup_before, $sformatf("port %0d kind %0d: DUPLICATE counted",
                                                       port, k));
      end
    end
    for (int p = 0; p < 4; p++) begin
      check(sup_count[p] == 1, $sformatf("SUPERVISION_RX of port %0d is %0d", p, sup_count[p]));
      check(err_count[p] == 0 && credit_count[p] == 0, "errors or credit drops counted");
    end
    end_test(start);
  endtask

  // Ports of the other ring take frames only while enabled and in QuadBox mode. A frame received
  // under an HSR node set follows HSR node mode.
  task automatic test_other_ring_mode();
    int     start;
    frame_d f;
    start_test("other_ring_mode", start);

    set_port(2, 1'b1, MODE_HSR, 1'b1);
    set_port(3, 1'b1, MODE_HSR, 1'b1);
    f = ring_frame(0, 1, GROUP, 16'h10);
    send(f, 1'b0);
    check(sent_to(f.handle) == (bit_of(1) | bit_of(HOST_PORT)), $sformatf(
          "QuadBox frame with ring 2 in HSR node mode went to %b", sent_to(f.handle)));
    check(expect_first(f) == (bit_of(1) | bit_of(HOST_PORT)), "expectation of HSR ring 2");
    f = ring_frame(2, 2, GROUP, 16'h11);
    send(f, 1'b0);
    check(sent_to(f.handle) == (bit_of(3) | bit_of(HOST_PORT)), $sformatf(
          "HSR node frame on port 2 went to %b", sent_to(f.handle)));

    set_port(2, 1'b1, MODE_QUADBOX, 1'b1);
    set_port(3, 1'b0, MODE_QUADBOX, 1'b1);
    f = ring_frame(1, 3, PEER, 16'h12);
    send(f, 1'b0);
    check(sent_to(f.handle) == (bit_of(0) | bit_of(2)), $sformatf(
          "unicast with port 3 disabled went to %b", sent_to(f.handle)));
    check(sent_to(f.handle) == expect_first(f), "expectation with port 3 disabled");

    // Same ring port disabled: only the other ring
    set_port(3, 1'b1, MODE_QUADBOX, 1'b1);
    set_port(0, 1'b0, MODE_QUADBOX, 1'b1);
    f = ring_frame(1, 4, PEER, 16'h13);
    send(f, 1'b0);
    check(sent_to(f.handle) == (bit_of(2) | bit_of(3)), $sformatf(
          "unicast with port 0 disabled went to %b", sent_to(f.handle)));
    check_ring_copies(f, 1'b1, 1'b0);
    check(unique_count[1] == 2, $sformatf("UNIQUE of port 1 is %0d", unique_count[1]));
    end_test(start);
  endtask

  // Without cut-through every copy is decided at the good end.
  task automatic test_store_forward();
    int     start;
    frame_d f;
    start_test("store_forward", start);
    for (int p = 0; p < 4; p++) cfg.set[p][0].cut_through = 1'b0;

    f = ring_frame(2, 5, GROUP, 16'h20);
    put_header(f);
    settle();
    check(sent_to(f.handle) == '0, "copies queued at the header without cut-through");
    put_end(f, 1'b0);
    settle();
    check(sent_to(f.handle) == expect_first(f), $sformatf("sent to %b, expected %b",
                                                          sent_to(f.handle), expect_first(f)));
    check(expect_first(f) == 7'b1001011, "expectation of a group frame from port 2");
    check_ring_copies(f, 1'b0, 1'b0);

    // A frame coming back round ring 1 is discarded
    f = ring_frame(1, 6, GROUP, 16'h20);
    send(f, 1'b0);
    f = ring_frame(0, 7, GROUP, 16'h20);
    send(f, 1'b0);
    check(sent_to(6) == '0 && sent_to(7) == '0, "returning copies were sent on");
    check(unique_count[2] == 1 && dup_count[0] == 1 && dup_count[1] == 1, $sformatf(
          "UNIQUE %0d, DUPLICATE %0d and %0d", unique_count[2], dup_count[0], dup_count[1]));
    end_test(start);
  endtask

  // R3: a corrupt first copy from port 0 was cut through to ports 2 and 3 and marked port 0.
  // The good copy from port 1 is held for all three at its header and sent to them at its good
  // end.
  task automatic test_corrupt_first();
    int     start;
    frame_d a;
    frame_d b;
    enq_t   entry;
    start_test("corrupt_first", start);

    a = ring_frame(0, 10, GROUP, 16'h30);
    b = ring_frame(1, 11, GROUP, 16'h30);
    put_header(a);
    settle();
    check(sent_to(a.handle) == 7'b0001110, $sformatf("first copy cut through to %b",
                                                     sent_to(a.handle)));
    put_header(b);
    settle();
    check(sent_to(b.handle) == '0, $sformatf("good copy cut through to %b, expected nowhere",
                                              sent_to(b.handle)));
    put_end(a, 1'b1);
    settle();
    put_end(b, 1'b0);
    settle();
    check(sent_to(a.handle) == 7'b0001110, "corrupt copy got more copies at its end");
    check(sent_to(b.handle) == 7'b1001101, $sformatf("good copy sent to %b, expected 2, 3, 0 and host",
                                                      sent_to(b.handle)));
    for (int p = 0; p < 4; p++) begin
      if (p == 1) continue;
      entry = entry_of(b.handle, p);
      check(entry.action.fmt == FMT_ASIS && !entry.action.cut_through &&
            entry.action.len == flen_t'(FRAME_LEN) && entry.qclass == QC_RING,
            $sformatf("held copy to port %0d is not a stored ring copy", p));
    end
    check(done_count(a.handle) == 1 && done_count(b.handle) == 1, "frames not closed once");
    check(err_count[0] == 1 && unique_count[0] == 0 && dup_count[0] == 0, "counters of port 0");
    check(unique_count[1] == 1 && dup_count[1] == 0, "counters of port 1");
    end_test(start);
  endtask

  // Copies cut through at the header carry the frame's own sequence number. It runs first, so
  // the context of port 0 is still unwritten for the first frame.
  function automatic void check_header_seq(frame_d f);
    check(copies_of(f.handle) != 0, $sformatf("handle %0d cut through nowhere", f.handle));
    foreach (enqueued[i]) begin
      if (enqueued[i].handle == f.handle) begin
        check(enqueued[i].action.seq === f.seq, $sformatf(
              "copy of handle %0d to port %0d carries sequence %h, expected %h", f.handle,
              enqueued[i].egress, enqueued[i].action.seq, f.seq));
      end
    end
  endfunction

  task automatic test_header_seq();
    int     start;
    frame_d a;
    frame_d b;
    start_test("header_seq", start);

    a = ring_frame(0, 8, GROUP, 16'h1234);
    put_header(a);
    settle();
    check_header_seq(a);
    put_end(a, 1'b0);
    settle();

    b = ring_frame(0, 9, GROUP, 16'h0042);
    put_header(b);
    settle();
    check_header_seq(b);
    put_end(b, 1'b0);
    settle();
    end_test(start);
  endtask

  // Two good copies from both ring 1 ports meet. The later one finds port 0 marked by the first
  // copy's header, is held for it, and gets nothing once the first copy ends good.
  task automatic test_copies_meet();
    int     start;
    frame_d a;
    frame_d b;
    start_test("copies_meet", start);

    a = ring_frame(0, 12, PEER, 16'h40);
    b = ring_frame(1, 13, PEER, 16'h40);
    put_header(a);
    settle();
    put_header(b);
    settle();
    put_end(a, 1'b0);
    settle();
    put_end(b, 1'b0);
    settle();
    check(sent_to(a.handle) == 7'b0001110, $sformatf("first copy sent to %b", sent_to(a.handle)));
    check(sent_to(b.handle) == '0, $sformatf("second copy sent to %b", sent_to(b.handle)));
    check(unique_count[0] == 1 && dup_count[0] == 0, "counters of port 0");
    check(unique_count[1] == 0 && dup_count[1] == 1, "counters of port 1");

    // The second copy after the first one's end: nothing
    a = ring_frame(1, 14, GROUP, 16'h41);
    b = ring_frame(0, 15, GROUP, 16'h41);
    send(a, 1'b0);
    send(b, 1'b0);
    check(sent_to(a.handle) == 7'b1001101, $sformatf("first copy sent to %b", sent_to(a.handle)));
    check(sent_to(b.handle) == '0, $sformatf("late second copy sent to %b", sent_to(b.handle)));
    check(unique_count[1] == 1 && dup_count[0] == 1 && dup_count[1] == 1,
          "counters after the late copy");
    end_test(start);
  endtask

  // A frame from ring 1 comes back round ring 2 on both ports and is discarded, also when it
  // comes back before its first copy ended. A return that ends first waits for the ports the
  // first copy holds, port 0 included, and is sent there only when the first copy ends errored.
  task automatic test_return();
    int     start;
    frame_d a;
    frame_d b;
    frame_d c;
    enq_t   entry;
    start_test("return", start);

    a = ring_frame(0, 20, GROUP, 16'h50);
    b = ring_frame(3, 21, GROUP, 16'h50);
    c = ring_frame(2, 22, GROUP, 16'h50);
    send(a, 1'b0);
    send(b, 1'b0);
    send(c, 1'b0);
    check(sent_to(a.handle) == 7'b1001110, $sformatf("first copy sent to %b", sent_to(a.handle)));
    check(sent_to(b.handle) == '0 && sent_to(c.handle) == '0, "returned copies sent on");
    check(unique_count[0] == 1 && dup_count[3] == 1 && dup_count[2] == 1, $sformatf(
          "UNIQUE %0d, DUPLICATE %0d and %0d", unique_count[0], dup_count[3], dup_count[2]));

    a = ring_frame(0, 23, PEER, 16'h51);
    b = ring_frame(3, 24, PEER, 16'h51);
    c = ring_frame(2, 25, PEER, 16'h51);
    put_header(a);
    settle();
    put_header(b);
    settle();
    put_header(c);
    settle();
    put_end(a, 1'b0);
    settle();
    put_end(b, 1'b0);
    settle();
    put_end(c, 1'b0);
    settle();
    check(sent_to(a.handle) == 7'b0001110, $sformatf("first copy sent to %b", sent_to(a.handle)));
    check(sent_to(b.handle) == '0, $sformatf("early return on port 3 sent to %b",
                                              sent_to(b.handle)));
    check(sent_to(c.handle) == '0, $sformatf("early return on port 2 sent to %b",
                                              sent_to(c.handle)));
    check(unique_count[3] == 0 && dup_count[3] == 2 && dup_count[2] == 2, $sformatf(
          "port 3 UNIQUE %0d DUPLICATE %0d, port 2 DUPLICATE %0d", unique_count[3], dup_count[3],
          dup_count[2]));

    // The return ends before the first copy, which then ends errored or good
    for (int round = 0; round < 2; round++) begin
      a = ring_frame(0, 26 + 2 * round, PEER, 16'h52 + 16'(round));
      b = ring_frame(3, 27 + 2 * round, PEER, 16'h52 + 16'(round));
      put_header(a);
      settle();
      put_header(b);
      settle();
      check(sent_to(b.handle) == '0, $sformatf("round %0d: return cut through to %b", round,
                                                sent_to(b.handle)));
      put_end(b, 1'b0);
      settle();
      check(done_count(b.handle) == 0, "return closed while the first copy holds port 0");
      put_end(a, round == 0);
      settle();
      check(done_count(b.handle) == 1, "return not closed");
      check(sent_to(b.handle) == (round == 0 ? 7'b0000111 : '0), $sformatf(
            "round %0d: return sent to %b after the first copy ended %s", round,
            sent_to(b.handle), round == 0 ? "errored" : "good"));
      if (round == 0) begin
        entry = entry_of(b.handle, 0);
        check(!entry.action.cut_through && entry.action.len == flen_t'(FRAME_LEN),
              "copy to port 0 not stored");
      end
    end
    end_test(start);
  endtask

  // A Sync or Announce from ring 1 that comes back round ring 2, before or after its first copy
  // ended, is never sent back into ring 1.
  task automatic test_return_sync();
    int     start;
    frame_d a;
    frame_d b;
    frame_d c;
    start_test("return_sync", start);

    for (int round = 0; round < 4; round++) begin
      a = ring_frame(round[0], 60 + 3 * round, PTP_GROUP, 16'h58 + 16'(round));
      a.ptp = 1'b1;
      a.ptp_msg = round < 2 ? PTP_SYNC : PTP_ANNOUNCE;
      b = a;
      b.port = 2;
      b.handle = handle_t'(61 + 3 * round);
      c = a;
      c.port = 3;
      c.handle = handle_t'(62 + 3 * round);
      put_header(a);
      settle();
      if (round[1]) begin
        put_end(a, 1'b0);
        settle();
      end
      put_header(b);
      settle();
      put_header(c);
      settle();
      put_end(b, 1'b0);
      settle();
      put_end(c, 1'b0);
      settle();
      if (!round[1]) begin
        put_end(a, 1'b0);
        settle();
      end
      check(sent_to(a.handle) == (bit_of(round[0] ^ 1) | 7'b0001100), $sformatf(
            "round %0d: first copy sent to %b", round, sent_to(a.handle)));
      check(sent_to(b.handle) == '0 && sent_to(c.handle) == '0, $sformatf(
            "round %0d: returns sent to %b and %b", round, sent_to(b.handle), sent_to(c.handle)));
      check(done_count(a.handle) == 1 && done_count(b.handle) == 1 && done_count(c.handle) == 1,
            "copies not closed once");
    end
    end_test(start);
  endtask

  // The later copy ends first and waits for ports 0, 2 and 3. The first copy then ends errored
  // and the waiting copy is sent there, or ends good and the waiting copy is dropped.
  task automatic test_wait();
    int     start;
    frame_d a;
    frame_d b;
    start_test("wait", start);

    for (int round = 0; round < 2; round++) begin
      a = ring_frame(0, 30 + 2 * round, PEER, 16'h60 + 16'(round));
      b = ring_frame(1, 31 + 2 * round, PEER, 16'h60 + 16'(round));
      put_header(a);
      settle();
      put_header(b);
      settle();
      put_end(b, 1'b0);
      settle();
      check(sent_to(b.handle) == '0, $sformatf("waiting copy sent to %b", sent_to(b.handle)));
      check(done_count(b.handle) == 0 && inflight[1][0], "waiting copy closed before the wait ended");
      check(unique_count[1] == round && dup_count[1] == 0, "waiting copy counted before the wait ended");
      put_end(a, round == 0);
      settle();
      check(done_count(b.handle) == 1, "waiting copy not closed");
      if (round == 0) begin
        check(sent_to(b.handle) == 7'b0001101, $sformatf(
              "copy after an errored first copy sent to %b", sent_to(b.handle)));
        check(unique_count[1] == 1 && dup_count[1] == 0 && err_count[0] == 1, "counters of round 0");
      end else begin
        check(sent_to(b.handle) == '0, $sformatf("copy after a good first copy sent to %b",
                                                 sent_to(b.handle)));
        check(unique_count[1] == 1 && dup_count[1] == 1 && unique_count[0] == 1,
              "counters of round 1");
      end
    end
    end_test(start);
  endtask

  // A two-step Sync is handed to the step converter and released to the QuadBox destinations.
  task automatic test_held_sync();
    int     start;
    frame_d f;
    start_test("held_sync", start);

    f = ring_frame(3, 40, PTP_GROUP, 16'h70);
    f.ptp = 1'b1;
    f.ptp_msg = PTP_SYNC;
    f.two_step = 1'b1;
    put_header(f);
    settle();
    check(sent_to(f.handle) == '0, "two-step Sync cut through");
    put_end(f, 1'b0);
    settle();
    check(held_fin.size() == 1, "two-step Sync not handed over");
    check(sent_to(f.handle) == '0, "two-step Sync sent before its release");
    if (held_fin.size() == 1) release_held(1'b1);
    settle();
    check(sent_to(f.handle) == 7'b0000111, $sformatf("released Sync sent to %b",
                                                     sent_to(f.handle)));
    foreach (enqueued[i]) begin
      check(enqueued[i].action.ptp_convert && enqueued[i].action.ptp_event &&
            !enqueued[i].action.cut_through && enqueued[i].action.fmt == FMT_ASIS,
            "released copy not converted store-and-forward");
    end
    check(unique_count[3] == 1, "released Sync not counted UNIQUE");
    end_test(start);
  endtask

  // Host frames for either pair go into both rings with one number of the node, and come back
  // as own. A port of the other ring that is not a QuadBox port gets none.
  task automatic test_host_pair();
    int     start;
    frame_d f;
    enq_t   entry;
    start_test("host_pair", start);

    for (int pair = 0; pair < 2; pair++) begin
      f = '{default: '0};
      f.port = HOST_PORT;
      f.handle = handle_t'(50 + pair);
      f.dst = GROUP;
      f.src = NODE;
      f.host_dest = 4'(pair);
      send(f, 1'b0);
      check(sent_to(f.handle) == 7'b0001111, $sformatf("host frame to pair %0d sent to %b", pair,
                                                        sent_to(f.handle)));
      check(copies_of(f.handle) == 4 && done_count(f.handle) == 1, "host frame copies");
      for (int port = 0; port < 4; port++) begin
        entry = entry_of(f.handle, port);
        check(entry.action.fmt == FMT_TAG_ADD && entry.action.seq == 16'(pair) &&
              entry.action.path == {cfg.set[port][0].net_id, port[0]} && entry.qclass == QC_LOCAL,
              $sformatf("host copy to port %0d: fmt %s seq %0d path %0d", port,
                        entry.action.fmt.name(), entry.action.seq, entry.action.path));
      end
    end

    // Port 3 taken out of the QuadBox
    set_port(3, 1'b1, MODE_HSR, 1'b1);
    f = '{default: '0};
    f.port = HOST_PORT;
    f.handle = handle_t'(54);
    f.dst = GROUP;
    f.src = NODE;
    f.host_dest = 4'd0;
    send(f, 1'b0);
    check(sent_to(f.handle) == 7'b0000111, $sformatf(
          "host frame with port 3 out of the QuadBox sent to %b", sent_to(f.handle)));
    check(entry_of(f.handle, 2).action.seq == 16'd2, "third host frame did not take number 2");
    set_port(3, 1'b1, MODE_QUADBOX, 1'b1);

    // The pair 1 frame comes back round ring 2, and round ring 1 through another QuadBox
    f = ring_frame(2, 52, GROUP, 16'd1);
    f.src = NODE;
    send(f, 1'b0);
    f = ring_frame(1, 53, GROUP, 16'd1);
    f.src = NODE;
    send(f, 1'b0);
    check(sent_to(52) == '0 && sent_to(53) == '0, "own frames sent on");
    check(own_count[2] == 1 && own_count[1] == 1, "OWN not counted");
    end_test(start);
  endtask

  // A port of the other ring without credit loses its copy and counts DROP_CREDIT once.
  task automatic test_credit();
    int     start;
    frame_d f;
    start_test("credit", start);

    credit_ring[2] = 1'b0;
    f = ring_frame(0, 60, PEER, 16'h80);
    send(f, 1'b0);
    check(sent_to(f.handle) == (bit_of(1) | bit_of(3)), $sformatf("sent to %b",
                                                                   sent_to(f.handle)));
    check(sent_to(f.handle) == expect_first(f), "expectation without credit on port 2");
    check(credit_count[0] == 1, $sformatf("DROP_CREDIT %0d", credit_count[0]));
    check(unique_count[0] == 1, "UNIQUE not counted");

    // Only the other ring counts: no credit there and no host copy gives neither count
    credit_ring[3] = 1'b0;
    f = ring_frame(0, 61, PEER, 16'h81);
    send(f, 1'b0);
    check(sent_to(f.handle) == bit_of(1), $sformatf("sent to %b", sent_to(f.handle)));
    check(unique_count[0] == 1 && dup_count[0] == 0, "counted without credit to counted ports");
    end_test(start);
  endtask


  // RANDOM COPIES AGAINST A MODEL OF THE RULES
  // One key at a time: one to four copies on distinct ring ports, headers and ends in random
  // order, some copies errored, some ports without credit, cut-through on or off. The model keeps
  // the port states of the key as the section "Forwarding in QuadBox mode" gives them and
  // predicts every copy and count. Two waiting decisions that want the same port when they are
  // woken together may take it in either order, so such a key is checked for its totals only.
  localparam int ST_CLEAR = 0;
  localparam int ST_PROV = 1;
  localparam int ST_FIRM = 2;
  localparam int ST_ERR = 3;

  typedef struct {
    frame_d     f;
    bit         errored;
    bit         use_hdr;
    port_mask_t hdr_mark;  // ingress port made provisional at the header
    port_mask_t hdr_grant;
    port_mask_t hdr_defer;
    bit         hdr_counted_grant;
    bit         hdr_counted_credit;
    port_mask_t waiting;
    bit         count_waits;  // unique or duplicate decided by a later retry
    bit         parked;
    port_mask_t sent;
  } copy_m;

  int         st[NUM_PORTS];
  copy_m      cm[4];
  int         m_unique[NUM_PORTS];
  int         m_dup[NUM_PORTS];
  int         m_err[NUM_PORTS];
  int         m_credit[NUM_PORTS];
  bit         ambiguous;

  function automatic port_mask_t ring_dests(int port);
    port_mask_t mask;
    int         other_a = (port < 2) ? 2 : 0;
    mask = bit_of(port ^ 1) | bit_of(other_a) | bit_of(other_a + 1);
    return mask;
  endfunction

  function automatic port_mask_t counted_of(int port);
    return bit_of(HOST_PORT) | ((port < 2) ? 7'b0001100 : 7'b0000011);
  endfunction

  function automatic bit ring_kind(frame_d f);
    return f.dst != NODE;
  endfunction

  function automatic bit host_kind(frame_d f);
    return !f.ptp && (f.dst == NODE || f.dst[40]);
  endfunction

  // Candidates asked for at the end, granted if clear or sent-errored
  function automatic port_mask_t ask(int c, port_mask_t cand);
    port_mask_t granted = '0;
    cm[c].waiting = '0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (cand[q]) begin
        if (st[q] == ST_CLEAR || st[q] == ST_ERR) begin
          st[q] = ST_FIRM;
          granted[q] = 1'b1;
        end else if (st[q] == ST_PROV) begin
          cm[c].waiting[q] = 1'b1;
        end
      end
    end
    cm[c].sent |= granted;
    return granted;
  endfunction

  function automatic void model_header(int c);
    port_mask_t dests;
    int         port = cm[c].f.port;
    if (ring_kind(cm[c].f) && st[port] == ST_CLEAR) begin
      st[port] = ST_PROV;
      cm[c].hdr_mark = bit_of(port);
    end
    cm[c].use_hdr = cfg.set[0][0].cut_through && ring_kind(cm[c].f);
    if (!cm[c].use_hdr) return;
    dests = ring_dests(cm[c].f.port);
    m_credit[cm[c].f.port] += $countones(dests & ~credit_ring);
    dests &= credit_ring;
    cm[c].hdr_counted_credit = (dests & counted_of(cm[c].f.port)) != '0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (dests[q]) begin
        if (st[q] == ST_CLEAR) begin
          st[q] = ST_PROV;
          cm[c].hdr_grant[q] = 1'b1;
        end else if (st[q] == ST_PROV || st[q] == ST_ERR) begin
          cm[c].hdr_defer[q] = 1'b1;
        end
      end
    end
    cm[c].sent |= cm[c].hdr_grant;
    cm[c].hdr_counted_grant = (cm[c].hdr_grant & counted_of(cm[c].f.port)) != '0;
  endfunction

  function automatic void model_end(int c);
    int         port = cm[c].f.port;
    port_mask_t cand;
    port_mask_t granted;
    port_mask_t counted = counted_of(port);
    bit         credit;
    int         woken[$];
    foreach (cm[i]) if (cm[i].parked) woken.push_back(i);

    if (cm[c].errored) begin
      m_err[port]++;
      for (int q = 0; q < NUM_PORTS; q++) begin
        if ((cm[c].hdr_grant[q] || cm[c].hdr_mark[q]) && st[q] == ST_PROV) st[q] = ST_ERR;
      end
    end else begin
      for (int q = 0; q < NUM_PORTS; q++) begin
        if ((cm[c].hdr_grant[q] || cm[c].hdr_mark[q]) && st[q] == ST_PROV) st[q] = ST_FIRM;
      end
      st[port] = ST_FIRM;
      cand = cm[c].hdr_defer;
      if (host_kind(cm[c].f)) cand |= bit_of(HOST_PORT);
      if (!cm[c].use_hdr && ring_kind(cm[c].f)) cand |= ring_dests(port);
      m_credit[port] += $countones(cand & ~credit_ring);
      cand &= credit_ring;
      credit = cm[c].hdr_counted_credit || (cand & counted) != '0;
      granted = ask(c, cand);
      if (cm[c].hdr_counted_grant || (granted & counted) != '0) begin
        m_unique[port]++;
      end else if ((cm[c].waiting & counted) != '0) begin
        cm[c].count_waits = 1'b1;
      end else if (credit) begin
        m_dup[port]++;
      end
      cm[c].parked = cm[c].waiting != '0;
    end

    // Decisions parked before this end ask again, in any order
    foreach (woken[i]) begin
      foreach (woken[j]) begin
        if (j > i && (cm[woken[i]].waiting & cm[woken[j]].waiting) != '0) ambiguous = 1'b1;
      end
    end
    foreach (woken[i]) begin
      int w = woken[i];
      port_mask_t waited = cm[w].waiting;
      granted = ask(w, waited);
      if (cm[w].count_waits) begin
        if ((granted & counted_of(cm[w].f.port)) != '0) begin
          m_unique[cm[w].f.port]++;
          cm[w].count_waits = 1'b0;
        end else if ((cm[w].waiting & counted_of(cm[w].f.port)) == '0) begin
          m_dup[cm[w].f.port]++;
          cm[w].count_waits = 1'b0;
        end
      end
      cm[w].parked = cm[w].waiting != '0;
    end
  endfunction

  task automatic test_random(int keys);
    int     start;
    int     checked_keys = 0;
    int     ambiguous_keys = 0;
    int     parked_keys = 0;
    start_test("random", start);

    for (int k = 0; k < keys; k++) begin
      int         copies = $urandom_range(1, 4);
      int         ports[$] = '{0, 1, 2, 3};
      int         order[$];
      bit         header_done[4];
      bit         end_done[4];
      int         kind = $urandom_range(0, 3);
      bit         cut_through = $urandom_range(0, 3) != 0;
      bit [3:0]   path = 4'($urandom);
      bit         any_parked = 1'b0;
      int         seen_unique[NUM_PORTS];
      int         seen_dup[NUM_PORTS];
      int         seen_err[NUM_PORTS];
      int         seen_credit[NUM_PORTS];

      ports.shuffle();
      for (int q = 0; q < 4; q++) cfg.set[q][0].cut_through = cut_through;
      credit_ring = '1;
      for (int q = 0; q < 4; q++) if ($urandom_range(0, 7) == 0) credit_ring[q] = 1'b0;
      if ($urandom_range(0, 7) == 0) credit_ring[HOST_PORT] = 1'b0;
      for (int q = 0; q < NUM_PORTS; q++) begin
        st[q] = ST_CLEAR;
        m_unique[q] = unique_count[q];
        m_dup[q] = dup_count[q];
        m_err[q] = err_count[q];
        m_credit[q] = credit_count[q];
      end
      ambiguous = 1'b0;
      for (int c = 0; c < 4; c++) begin
        cm[c] = '{default: '0};
        cm[c].f = ring_frame(c < copies ? ports[c] : 0, 100 + 4 * (k % 400) + c,
                             kind == 0 ? GROUP : kind == 1 ? PEER : kind == 2 ? NODE : PTP_GROUP,
                             16'h8000 + 16'(k));
        cm[c].f.path = path;
        if (kind == 3) begin
          cm[c].f.ptp = 1'b1;
          cm[c].f.ptp_msg = PTP_SYNC;
        end
        cm[c].errored = $urandom_range(0, 4) == 0;
        header_done[c] = 1'b0;
        end_done[c] = 1'b0;
      end

      // A random order of records in which every copy's header comes before its end
      for (int n = 0; n < 2 * copies; n++) begin
        int pick[$];
        for (int c = 0; c < copies; c++) begin
          if (!header_done[c] || !end_done[c]) pick.push_back(c);
        end
        pick.shuffle();
        if (!header_done[pick[0]]) begin
          header_done[pick[0]] = 1'b1;
          order.push_back(pick[0]);
        end else begin
          end_done[pick[0]] = 1'b1;
          order.push_back(4 + pick[0]);
        end
      end

      foreach (order[i]) begin
        int c = order[i] % 4;
        if (order[i] < 4) begin
          model_header(c);
          put_header(cm[c].f);
        end else begin
          model_end(c);
          any_parked |= cm[c].parked;
          put_end(cm[c].f, cm[c].errored);
        end
        settle();
      end

      // Every decision is closed, no port has two copies of the key, and each copy went where
      // the model sent it
      for (int c = 0; c < copies; c++) begin
        check(done_count(cm[c].f.handle) == 1 && !cm[c].parked && !cm[c].count_waits,
              $sformatf("key %0d copy %0d: %0d done, model parked %0b", k, c,
                        done_count(cm[c].f.handle), cm[c].parked));
      end
      for (int q = 0; q < NUM_PORTS; q++) begin
        int got = 0;
        int want = 0;
        int good = 0;
        for (int c = 0; c < copies; c++) begin
          got += int'(sent_to(cm[c].f.handle)[q]);
          want += int'(cm[c].sent[q]);
          good += int'(sent_to(cm[c].f.handle)[q] && !cm[c].errored);
          check(copies_of(cm[c].f.handle) == $countones(sent_to(cm[c].f.handle)),
                $sformatf("key %0d copy %0d: two copies to one port", k, c));
        end
        // Copies of an errored frame leave with a bad FCS and do not count as sent
        check(got == want && good <= 1, $sformatf(
              "key %0d: %0d copies to port %0d, %0d of them good, model %0d", k, got, q, good,
              want));
      end
      if (ambiguous) begin
        ambiguous_keys++;
      end else begin
        checked_keys++;
        for (int c = 0; c < copies; c++) begin
          check(sent_to(cm[c].f.handle) == cm[c].sent, $sformatf(
                "key %0d kind %0d copy %0d on port %0d errored %0b: sent to %b, model %b", k, kind,
                c, cm[c].f.port, cm[c].errored, sent_to(cm[c].f.handle), cm[c].sent));
        end
        for (int q = 0; q < 4; q++) begin
          check(unique_count[q] == m_unique[q] && dup_count[q] == m_dup[q] &&
                err_count[q] == m_err[q] && credit_count[q] == m_credit[q], $sformatf(
                "key %0d port %0d: UNIQUE %0d DUPLICATE %0d ERRORED %0d DROP_CREDIT %0d, model %0d %0d %0d %0d",
                k, q, unique_count[q], dup_count[q], err_count[q], credit_count[q], m_unique[q],
                m_dup[q], m_err[q], m_credit[q]));
        end
      end
      parked_keys += int'(any_parked);
      check(dut.idle && inflight == '0, $sformatf("key %0d: forwarding not idle", k));
      clear_logs();
    end
    $display("random: %0d keys checked in full, %0d for totals only, %0d with a waiting decision",
             checked_keys, ambiguous_keys, parked_keys);
    check(parked_keys > 0, "no key made a decision wait");
    end_test(start);
  endtask

  // Pair 0 as an HSR-SAN RedBox with its interlink on port 4
  task automatic redbox_config();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < 2; s++) begin
        cfg.set[p][s].mode = (p == 0 || p == 1 || p == 4) ? MODE_HSR_SAN : MODE_HSR;
      end
    end
  endtask

  // Two tagged group frames of different keys on both ring ports of an HSR-SAN RedBox, with
  // headers in one cycle and ends up to three cycles apart in either order. Each goes to the
  // other ring port at its header, and to the host and the interlink at its own end, without any
  // later record. The queue takes an enqueue in every cycle or in every other cycle.
  localparam int END_BOUND = 32;  // cycles from an end record taken to its last copy queued

  task automatic test_ends_together();
    int     start;
    int     round = 0;
    int     worst = 0;
    frame_d f[2];
    start_test("ends_together", start);
    redbox_config();

    for (int half = 0; half < 2; half++) begin
      enq_half = half[0];
      for (int gap = -3; gap <= 3; gap++) begin
        int unique_before[2];
        for (int side = 0; side < 2; side++) begin
          f[side] = ring_frame(side, 100 + 2 * round + side, GROUP, 16'h100 + 16'(2 * round + side));
          unique_before[side] = unique_count[side];
        end
        fork
          put_header(f[0]);
          put_header(f[1]);
        join
        settle();
        fork
          begin
            repeat (gap < 0 ? -gap : 0) @(negedge clk);
            put_end(f[0], 1'b0);
          end
          begin
            repeat (gap > 0 ? gap : 0) @(negedge clk);
            put_end(f[1], 1'b0);
          end
        join
        repeat (4 * END_BOUND) @(posedge clk);

        for (int side = 0; side < 2; side++) begin
          handle_t handle = f[side].handle;
          enq_t    link_copy = entry_of(handle, 4);
          int      last = -1;
          check(sent_to(handle) == (bit_of(side ^ 1) | bit_of(4) | bit_of(HOST_PORT)), $sformatf(
                "gap %0d, half rate %0b: frame from port %0d sent to %b", gap, enq_half, side,
                sent_to(handle)));
          check(copies_of(handle) == $countones(sent_to(handle)), "a port got two copies");
          check(done_count(handle) == 1 && added(handle) == 3, $sformatf(
                "frame from port %0d: %0d done, %0d copies reported", side, done_count(handle),
                added(handle)));
          check(link_copy.action.fmt == FMT_TAG_DEL && link_copy.qclass == QC_RING &&
                !link_copy.action.cut_through && link_copy.action.len == flen_t'(FRAME_LEN),
                $sformatf("interlink copy of port %0d: fmt %s class %s", side,
                          link_copy.action.fmt.name(), link_copy.qclass.name()));
          check(entry_of(handle, side ^ 1).action.cut_through, "ring copy not cut through");
          check(unique_count[side] == unique_before[side] + 1, $sformatf(
                "UNIQUE of port %0d moved by %0d", side, unique_count[side] - unique_before[side]));
          foreach (enqueued[i]) begin
            if (enqueued[i].handle == handle && !enqueued[i].action.cut_through) begin
              last = enq_cycles[i] > last ? enq_cycles[i] : last;
            end
          end
          check(last >= 0 && last - end_cycle[side] <= END_BOUND, $sformatf(
                "gap %0d, half rate %0b: last end-time copy of port %0d queued %0d cycles after its end",
                gap, enq_half, side, last - end_cycle[side]));
          if (last - end_cycle[side] > worst) worst = last - end_cycle[side];
        end
        check(dut.idle && inflight == '0, $sformatf("gap %0d: forwarding not idle", gap));
        check(dup_count[0] == 0 && dup_count[1] == 0 && credit_count[0] == 0 && credit_count[1] == 0,
              "DUPLICATE or DROP_CREDIT counted");
        round++;
      end
    end
    enq_half = 1'b0;
    $display("ends_together: %0d pairs, last end-time copy at most %0d cycles after its end",
             round, worst);
    end_test(start);
  endtask

  // An HSR-tagged frame on the interlink of a RedBox pair is dropped and counts LINK_TAGGED
  // when it ends good. An errored one counts ERRORED only, and under a node set it counts neither.
  task automatic test_link_tagged();
    int     start;
    frame_d f;
    start_test("link_tagged", start);
    redbox_config();

    f = ring_frame(4, 120, GROUP, 16'h120);
    send(f, 1'b0);
    check(sent_to(f.handle) == '0 && done_count(f.handle) == 1, $sformatf(
          "tagged interlink frame sent to %b, %0d done", sent_to(f.handle), done_count(f.handle)));
    check(link_tagged_count[4] == 1 && err_count[4] == 0, $sformatf(
          "good tagged frame: LINK_TAGGED %0d ERRORED %0d", link_tagged_count[4], err_count[4]));

    f = ring_frame(4, 121, PEER, 16'h121);
    send(f, 1'b1);
    check(link_tagged_count[4] == 1 && err_count[4] == 1, $sformatf(
          "errored tagged frame: LINK_TAGGED %0d ERRORED %0d", link_tagged_count[4], err_count[4]));

    f = ring_frame(4, 122, GROUP, 16'h122);
    f.hsr = 1'b0;
    send(f, 1'b0);
    check(link_tagged_count[4] == 1 && sent_to(f.handle) != '0, "untagged interlink frame");

    // Port 5 under an HSR node set drops every frame without counting it here
    f = ring_frame(5, 123, GROUP, 16'h123);
    send(f, 1'b0);
    check(sent_to(f.handle) == '0 && link_tagged_count[5] == 0, "tagged frame on a node interlink");
    check(link_tagged_count[0] == 0 && link_tagged_count[1] == 0 && link_tagged_count[HOST_PORT] == 0,
          "LINK_TAGGED on another port");
    end_test(start);
  endtask

  // An untagged frame on the interlink of an HSR-SAN RedBox is learned. One whose interlink
  // commits to a node set between its header and its end is not, because the interlink's active
  // set must be in a RedBox mode too.
  localparam int LEARN_WAIT = 40;  // cycles from an end record to its learn counted

  task automatic test_learn_sets();
    int     start;
    int     learned;
    frame_d f;
    start_test("learn_sets", start);
    redbox_config();
    cfg.set[4][1].mode = MODE_HSR;
    repeat (LEARN_WAIT) @(posedge clk);
    clear_logs();

    f = ring_frame(4, 130, GROUP, 16'h130);
    f.hsr = 1'b0;
    f.src = SOURCE + 48'h1;
    send(f, 1'b0);
    repeat (LEARN_WAIT) @(posedge clk);
    check(learn_miss_count == 1, $sformatf("RedBox interlink frame: %0d learn misses, expected 1",
                                           learn_miss_count));
    learned = learn_miss_count;

    f = ring_frame(4, 131, GROUP, 16'h131);
    f.hsr = 1'b0;
    f.src = SOURCE + 48'h2;
    put_header(f);
    settle();
    @(negedge clk);
    cfg.idx[4] = 1'b1;
    settle();
    put_end(f, 1'b0);
    repeat (LEARN_WAIT) @(posedge clk);
    check(learn_miss_count == learned, $sformatf(
          "interlink committed to a node set before the end: %0d learn misses, expected %0d",
          learn_miss_count, learned));
    end_test(start);
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    test_header_seq();
    test_candidates();
    test_other_ring_mode();
    test_store_forward();
    test_corrupt_first();
    test_copies_meet();
    test_return();
    test_return_sync();
    test_wait();
    test_held_sync();
    test_host_pair();
    test_credit();
    test_ends_together();
    test_link_tagged();
    test_learn_sets();
    void'($urandom(32'd11));
    test_random(400);
    $display("%0d checks", checks);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "forwarding QuadBox tests failed");
    $finish;
  end

endmodule
