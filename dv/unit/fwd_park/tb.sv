// Directed testbench of parked end-time decisions in forwarding, against a scripted table.

module tb;
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;

  localparam bit [47:0] NODE = 48'h0015_4E00_0010;
  localparam bit [47:0] SOURCE = 48'h0015_4E00_0160;
  localparam bit [47:0] GROUP = 48'h0115_4E00_0001;
  localparam bit [47:0] LINK_SOURCE = 48'h0015_4E00_0480;  // a node behind an interlink
  localparam int TABLE_DELAY = 4;  // cycles from a request to its response
  localparam int STEP_CYCLES = 40;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  rsp_unit_watchdog #(.CYCLES(200_000)) u_watchdog (.clk(clk));

  // DUT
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

  // No two-step Sync is sent, so nothing is held or released.
  assign hold.hold_ready  = 1'b1;
  assign hold.rel_valid   = 1'b0;
  assign hold.rel_fin     = '0;
  assign hold.rel_ctx     = '0;
  assign hold.rel_convert = 1'b0;

  // The proxy table stays empty, so its lookups never match.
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

  // CONFIGURATION AND QUEUES
  initial begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int s = 0; s < 2; s++) begin
        cfg.set[p][s] = '0;
        cfg.set[p][s].enable = 1'b1;
        cfg.set[p][s].mode = MODE_HSR;
        cfg.set[p][s].node_addr = NODE;
        cfg.set[p][s].cut_through = 1'b1;
      end
      cfg.idx[p] = 1'b0;
    end
    cfg.glb = '0;
    cfg.sup_to_host = '1;
    for (int p = 0; p < NUM_GMII; p++) cfg.tport[p] = '0;
    enq.credit = '1;
    enq.ready = 1'b1;
  end

  // Everything forwarding puts out, in order
  enq_t       enqueued[$];
  port_mask_t returned[$];
  port_mask_t reserved[$];
  typedef struct {
    handle_t           handle;
    logic [PORT_W-1:0] add;
    logic              done;
  } copy_event_t;
  copy_event_t copies[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (enq.valid && enq.ready) enqueued.push_back(enq.entry);
      if (enq.unrsv_valid) returned.push_back(enq.unrsv_mask);
      if (enq.rsv_valid) reserved.push_back(enq.rsv_mask);
      if (copy.valid) copies.push_back('{copy.handle, copy.add, copy.done});
    end
  end

  // SCRIPTED TABLE
  // Each request of a record is checked against the next expected one and answered with its
  // scripted grant and defer. Retries (END without an arrival port) are answered by the policy of
  // their key, which by default defers every candidate again, and counted per key. Answers come
  // TABLE_DELAY cycles later and in order. The table takes a request every other cycle.
  typedef struct {
    dup_kind_e  kind;
    port_mask_t cand;
    port_mask_t confirm;
    bit         arrival_set;
    dup_key_t   key;
    port_mask_t grant;
    port_mask_t defer;
  } step_t;

  typedef struct {
    port_mask_t grant;
    port_mask_t defer;
  } policy_t;

  step_t      script[$];
  policy_t    retry_policy[dup_key_t];
  int         retries[dup_key_t];
  port_mask_t retry_cand[dup_key_t];
  dup_rsp_t answers[$];
  longint   answer_at[$];
  longint   cycle = 0;
  int       requests = 0;

  always @(posedge clk) cycle <= cycle + 1;

  assign dup.req_ready = rst_n && cycle[0];

  always @(posedge clk) begin
    if (!rst_n) begin
      dup.rsp_valid <= 1'b0;
    end else begin
      dup.rsp_valid <= 1'b0;
      if (answers.size() != 0 && answer_at[0] <= cycle) begin
        dup.rsp <= answers.pop_front();
        void'(answer_at.pop_front());
        dup.rsp_valid <= 1'b1;
      end
      if (dup.req_valid && dup.req_ready) begin
        step_t    step;
        dup_rsp_t rsp;
        requests++;
        if (dup.req.kind == DUP_END && !dup.req.arrival_set) begin
          automatic policy_t policy = '{'0, dup.req.cand};
          if (retry_policy.exists(dup.req.key)) policy = retry_policy[dup.req.key];
          retries[dup.req.key] = retries.exists(dup.req.key) ? retries[dup.req.key] + 1 : 1;
          check(dup.req.confirm == '0 && (!retry_cand.exists(dup.req.key) ||
                dup.req.cand == retry_cand[dup.req.key]), $sformatf(
                "retry of key %h with cand %b confirm %b", dup.req.key, dup.req.cand,
                dup.req.confirm));
          step = '{DUP_END, dup.req.cand, '0, 1'b0, dup.req.key, policy.grant & dup.req.cand,
                   policy.defer & dup.req.cand};
        end else if (script.size() == 0) begin
          check(0, $sformatf("unexpected request kind %s cand %b", dup.req.kind.name(),
                             dup.req.cand));
          step = '{DUP_UNDO, '0, '0, 1'b0, '0, '0, '0};
        end else begin
          step = script.pop_front();
          check(dup.req.kind == step.kind && dup.req.cand == step.cand &&
                dup.req.confirm == step.confirm && dup.req.arrival_set == step.arrival_set &&
                dup.req.key == step.key, $sformatf(
                "request %s cand %b confirm %b arrival %0b key %h, expected %s cand %b confirm %b arrival %0b key %h",
                dup.req.kind.name(), dup.req.cand, dup.req.confirm, dup.req.arrival_set,
                dup.req.key, step.kind.name(), step.cand, step.confirm, step.arrival_set,
                step.key));
        end
        rsp.tag = dup.req.tag;
        rsp.hit = 1'b1;
        rsp.grant = step.grant;
        rsp.defer = step.defer;
        answers.push_back(rsp);
        answer_at.push_back(cycle + TABLE_DELAY);
      end
    end
  end

  function automatic void expect_request(dup_kind_e kind, dup_key_t key, port_mask_t cand,
                                         port_mask_t confirm, bit arrival_set, port_mask_t grant,
                                         port_mask_t defer);
    script.push_back('{kind, cand, confirm, arrival_set, key, grant, defer});
  endfunction

  // RECORD DRIVERS
  logic     [NUM_PORTS-1:0] hdr_valid_r = '0;
  hdr_rec_t                 hdr_rec_r   [NUM_PORTS];
  logic     [NUM_PORTS-1:0] hdr_ready_w;
  logic     [NUM_PORTS-1:0] end_valid_r = '0;
  end_rec_t                 end_rec_r   [NUM_PORTS];
  logic     [NUM_PORTS-1:0] end_ready_w;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_drive
    assign hdr[p].valid   = hdr_valid_r[p];
    assign hdr[p].rec     = hdr_rec_r[p];
    assign hdr_ready_w[p] = hdr[p].ready;
    assign fin[p].valid   = end_valid_r[p];
    assign fin[p].rec     = end_rec_r[p];
    assign end_ready_w[p] = fin[p].ready;
    initial begin
      hdr_rec_r[p] = '0;
      end_rec_r[p] = '0;
    end
  end

  function automatic port_mask_t bit_of(int port);
    return port_mask_t'(1) << port;
  endfunction

  function automatic dup_key_t key_of(bit [15:0] seq);
    dup_key_t key;
    key.src  = SOURCE;
    key.seq  = seq;
    key.ptp  = 1'b0;
    key.path = '0;
    return key;
  endfunction

  // Ring ports carry tagged frames from SOURCE, interlinks untagged ones from LINK_SOURCE.
  task automatic put_header(int port, handle_t handle, bit [15:0] seq);
    hdr_rec_t rec;
    rec = '0;
    rec.port = port_t'(port);
    rec.handle = handle;
    rec.admitted = 1'b1;
    rec.complete = 1'b1;
    rec.dst = GROUP;
    rec.src = port < NUM_RING ? SOURCE : LINK_SOURCE;
    rec.hsr = port < NUM_RING;
    rec.hsr_path = 4'(port % 2);
    rec.hsr_seq = seq;
    rec.ethertype = 16'h88B5;
    @(negedge clk);
    hdr_rec_r[port] = rec;
    hdr_valid_r[port] = 1'b1;
    do @(posedge clk); while (!header_taken(port));
    @(negedge clk);
    hdr_valid_r[port] = 1'b0;
  endtask

  task automatic put_end(int port, handle_t handle, bit errored, int length);
    end_rec_t rec;
    rec = '0;
    rec.port = port_t'(port);
    rec.handle = handle;
    rec.admitted = 1'b1;
    rec.err = errored;
    rec.len = flen_t'(length);
    rec.hsr_lsdu_ok = 1'b1;
    @(negedge clk);
    end_rec_r[port] = rec;
    end_valid_r[port] = 1'b1;
    do @(posedge clk); while (!end_taken(port));
    @(negedge clk);
    end_valid_r[port] = 1'b0;
  endtask

  function automatic bit header_taken(int port);
    return hdr_valid_r[port] && hdr_ready_w[port];
  endfunction

  function automatic bit end_taken(int port);
    return end_valid_r[port] && end_ready_w[port];
  endfunction

  task automatic settle();
    repeat (STEP_CYCLES) @(posedge clk);
  endtask

  function automatic void clear_logs();
    enqueued.delete();
    returned.delete();
    reserved.delete();
    copies.delete();
  endfunction

  function automatic int retries_of(dup_key_t key);
    return retries.exists(key) ? retries[key] : 0;
  endfunction

  function automatic int copies_to(handle_t handle, int port);
    int count = 0;
    foreach (enqueued[i]) count += enqueued[i].handle == handle && enqueued[i].egress == port_t'(port);
    return count;
  endfunction

  function automatic int done_count(handle_t handle);
    int count = 0;
    foreach (copies[i]) count += copies[i].handle == handle && copies[i].done;
    return count;
  endfunction

  function automatic int added(handle_t handle);
    int count = 0;
    foreach (copies[i]) if (copies[i].handle == handle) count += copies[i].add;
    return count;
  endfunction

  function automatic bit port_returned(int port);
    foreach (returned[i]) if (returned[i][port]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    script.delete();
    retry_policy.delete();
    retries.delete();
    retry_cand.delete();
    answers.delete();
    answer_at.delete();
    clear_logs();
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic start_test(string name, output int errors_at_start);
    test_name = name;
    errors_at_start = errors;
    reset_dut();
  endtask

  task automatic end_test(int errors_at_start);
    settle();
    check(script.size() == 0, $sformatf("%0d scripted requests never came", script.size()));
    check(dut.idle, "forwarding not idle at the end");
    if (errors == errors_at_start) begin
      tests_passed++;
      $display("PASS %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", test_name, errors - errors_at_start);
    end
  endtask

  // TESTS
  // Copy Y on port 1 finds port 0 provisional for copy X on port 0 at its header and again at
  // its good end. The undo of X wakes Y's decision, and its retry gets port 0.
  task automatic test_undo_wakes();
    int       start;
    dup_key_t key = key_of(16'h0100);
    start_test("undo_wakes", start);
    retry_cand[key] = bit_of(0);

    expect_request(DUP_HDR, key, bit_of(0), '0, 1'b0, '0, bit_of(0));
    put_header(1, 11'd10, 16'h0100);
    expect_request(DUP_HDR, key, bit_of(1), '0, 1'b0, bit_of(1), '0);
    put_header(0, 11'd20, 16'h0100);
    settle();
    check(copies_to(11'd20, 1) == 1, "cut-through copy of X not queued");
    check(port_returned(0), "refused cut-through reservation of Y not returned");

    clear_logs();
    expect_request(DUP_END, key, bit_of(0) | bit_of(HOST_PORT), '0, 1'b1, bit_of(HOST_PORT),
                   bit_of(0));
    put_end(1, 11'd10, 1'b0, 300);
    settle();
    check(copies_to(11'd10, HOST_PORT) == 1, "host copy of Y not queued");
    check(copies_to(11'd10, 0) == 0, "Y queued to port 0 while X held it");
    check(done_count(11'd10) == 0, "Y closed while a port waits");
    check(!port_returned(0), "reservation of the waiting port returned");
    check(inflight[1][0], "Y no longer in flight while it waits");
    check(retries_of(key) == 0, "Y retried before any end");

    retry_policy[key] = '{bit_of(0), '0};
    expect_request(DUP_UNDO, key, '0, bit_of(1), 1'b0, '0, '0);
    put_end(0, 11'd20, 1'b1, 300);
    settle();
    check(retries_of(key) == 1, $sformatf("Y retried %0d times after the undo", retries_of(key)));
    check(copies_to(11'd10, 0) == 1, "retry of Y did not queue port 0");
    check(done_count(11'd10) == 1 && added(11'd10) == 2, $sformatf(
          "Y closed %0d times with %0d copies", done_count(11'd10), added(11'd10)));
    check(done_count(11'd20) == 1, "X not closed");
    foreach (enqueued[i]) begin
      if (enqueued[i].handle == 11'd10 && enqueued[i].egress == 0) begin
        check(enqueued[i].action.fmt == FMT_ASIS && !enqueued[i].action.cut_through &&
              enqueued[i].action.len == 11'd300 && enqueued[i].action.ingress == 1,
              "retried copy has the wrong action");
      end
    end
    check(reserved.size() == 1, $sformatf("%0d reservations after the end of Y, expected 1",
                                          reserved.size()));
    check(returned.size() == 0, "a reservation was returned after the end of Y");
    check(!inflight[1][0] && !inflight[0][0], "frames still in flight");
    end_test(start);
  endtask

  // A retry woken by another frame's end still finds the port provisional and waits again. The
  // good end of X then makes the port firm, so the next retry returns the reservation.
  task automatic test_wait_again();
    int       start;
    dup_key_t key = key_of(16'h0101);
    dup_key_t other = key_of(16'h0300);
    start_test("wait_again", start);
    retry_cand[key] = bit_of(0);

    expect_request(DUP_HDR, key, bit_of(0), '0, 1'b0, '0, bit_of(0));
    put_header(1, 11'd11, 16'h0101);
    expect_request(DUP_HDR, key, bit_of(1), '0, 1'b0, bit_of(1), '0);
    put_header(0, 11'd21, 16'h0101);
    expect_request(DUP_END, key, bit_of(0) | bit_of(HOST_PORT), '0, 1'b1, bit_of(HOST_PORT),
                   bit_of(0));
    put_end(1, 11'd11, 1'b0, 200);
    settle();
    clear_logs();

    // An unrelated frame on port 2 ends and wakes Y, whose retry is deferred again
    expect_request(DUP_HDR, other, bit_of(3), '0, 1'b0, bit_of(3), '0);
    put_header(2, 11'd30, 16'h0300);
    expect_request(DUP_END, other, bit_of(HOST_PORT), bit_of(3), 1'b1, bit_of(HOST_PORT), '0);
    put_end(2, 11'd30, 1'b0, 100);
    settle();
    check(retries_of(key) == 1, $sformatf("Y retried %0d times after one wake", retries_of(key)));
    check(done_count(11'd11) == 0, "Y closed on a deferred retry");
    check(!port_returned(0), "reservation returned on a deferred retry");
    check(done_count(11'd30) == 1, "unrelated frame not closed");

    // X ends good and holds port 0 firm: the retry gets nothing and returns the reservation
    retry_policy[key] = '{'0, '0};
    expect_request(DUP_END, key, bit_of(HOST_PORT), bit_of(1), 1'b1, '0, '0);
    put_end(0, 11'd21, 1'b0, 200);
    settle();
    check(retries_of(key) == 2, $sformatf("Y retried %0d times in all", retries_of(key)));
    check(copies_to(11'd11, 0) == 0, "Y queued to a port X was sent to");
    check(port_returned(0), "reservation of port 0 not returned");
    check(done_count(11'd11) == 1 && added(11'd11) == 0, $sformatf(
          "Y closed %0d times with %0d more copies", done_count(11'd11), added(11'd11)));
    check(!inflight[1][0], "Y still in flight");
    end_test(start);
  endtask

  // Both pairs as HSR-SAN RedBoxes, so that the interlinks make end-time requests too
  task automatic redbox_config(bit on);
    for (int p = 0; p < NUM_GMII; p++) begin
      for (int s = 0; s < 2; s++) cfg.set[p][s].mode = on ? MODE_HSR_SAN : MODE_HSR;
    end
  endtask

  int max_parked = 0;

  always @(posedge clk) begin
    if (rst_n && $countones(dut.u_park.valid) > max_parked) max_parked = $countones(dut.u_park.valid);
  end

  // Every GMII port's slot is taken at once: ports 1 to 5 wait for frame X of port 0, and X's
  // own end waits for frame F, the next one of port 1. The end of F, and that of G, the next
  // frame of port 4, are held back while their ports' first decisions wait, and X's end is still
  // taken. It wakes the five, whose retries get their ports, which lets F and G in. The end of F
  // wakes X, and nothing waiting is ever returned.
  task automatic test_slots_full();
    int         start;
    dup_key_t   key_x = key_of(16'h0500);
    dup_key_t   key_f = key_of(16'h0501);
    dup_key_t   key_wait[6];
    port_mask_t wait_port[6];
    port_mask_t links[6] = '{'0, bit_of(4), bit_of(5), bit_of(5), '0, '0};
    int         returns_before;
    start_test("slots_full", start);
    redbox_config(1'b1);
    max_parked = 0;

    // Frame X of port 0 is open while the others wait, as a holding copy is.
    expect_request(DUP_HDR, key_x, bit_of(1), '0, 1'b0, bit_of(1), '0);
    put_header(0, 11'd50, 16'h0500);
    settle();

    // Ring ports 1 to 3 each wait for the other port of their ring
    for (int port = 1; port < NUM_RING; port++) begin
      key_wait[port] = key_of(16'h0400 + 16'(port));
      wait_port[port] = bit_of(port ^ 1);
      retry_cand[key_wait[port]] = wait_port[port];
      expect_request(DUP_HDR, key_wait[port], wait_port[port], '0, 1'b0, '0, wait_port[port]);
      put_header(port, handle_t'(40 + port), 16'h0400 + 16'(port));
      expect_request(DUP_END, key_wait[port], wait_port[port] | bit_of(HOST_PORT) | links[port],
                     '0, 1'b1, bit_of(HOST_PORT) | links[port], wait_port[port]);
      put_end(port, handle_t'(40 + port), 1'b0, 120);
      settle();
    end

    // The interlinks take the node's numbers 0 and 1 and wait for ring port A of their pair
    for (int port = 4; port < NUM_GMII; port++) begin
      port_mask_t ring = (port == 4) ? 7'b0000011 : 7'b0001100;
      key_wait[port] = key_of(16'(port - 4));
      key_wait[port].src = LINK_SOURCE;
      wait_port[port] = (port == 4) ? bit_of(0) : bit_of(2);
      retry_cand[key_wait[port]] = wait_port[port];
      put_header(port, handle_t'(40 + port), 16'h0);
      expect_request(DUP_END, key_wait[port], ring | bit_of(HOST_PORT), '0, 1'b1,
                     (ring & ~wait_port[port]) | bit_of(HOST_PORT), wait_port[port]);
      put_end(port, handle_t'(40 + port), 1'b0, 120);
      settle();
    end
    for (int port = 1; port < NUM_GMII; port++) begin
      check(done_count(handle_t'(40 + port)) == 0, $sformatf("decision of port %0d closed", port));
    end
    check(dut.u_park.valid == 6'b111110, $sformatf("slots %b taken", dut.u_park.valid));
    returns_before = returned.size();

    // F and G come next on ports 1 and 4. Their ends are held back.
    expect_request(DUP_HDR, key_f, bit_of(0), '0, 1'b0, '0, bit_of(0));
    put_header(1, 11'd60, 16'h0501);
    put_header(4, 11'd61, 16'h0);
    fork
      put_end(1, 11'd60, 1'b0, 120);
      put_end(4, 11'd61, 1'b0, 120);
    join_none
    repeat (200) @(posedge clk);
    check(end_valid_r[1] && end_valid_r[4] && done_count(11'd60) == 0 && done_count(11'd61) == 0,
          "end of F or G taken while its port's decision waits");
    check(dut.end_hold[1] && dut.end_hold[4], "ports 1 and 4 not held");

    // X's end is taken and waits for F. Its response wakes the five, which are now granted.
    for (int port = 1; port < NUM_GMII; port++) begin
      retry_policy[key_wait[port]] = '{wait_port[port], '0};
    end
    retry_cand[key_x] = bit_of(HOST_PORT);
    retry_policy[key_x] = '{bit_of(HOST_PORT), '0};
    expect_request(DUP_END, key_x, bit_of(HOST_PORT) | bit_of(4), bit_of(1), 1'b1, bit_of(4),
                   bit_of(HOST_PORT));
    expect_request(DUP_END, key_f, bit_of(0) | bit_of(HOST_PORT) | bit_of(4), '0, 1'b1,
                   bit_of(HOST_PORT) | bit_of(4), '0);
    begin
      dup_key_t key_g = key_of(16'd2);
      key_g.src = LINK_SOURCE;
      expect_request(DUP_END, key_g, 7'b1000011, '0, 1'b1, 7'b1000011, '0);
    end
    put_end(0, 11'd50, 1'b0, 120);
    wait fork;
    settle();

    check(max_parked == NUM_GMII, $sformatf("at most %0d slots taken at once", max_parked));
    for (int port = 1; port < NUM_GMII; port++) begin
      int waited = 0;
      for (int q = 0; q < NUM_PORTS; q++) if (wait_port[port][q]) waited = q;
      check(done_count(handle_t'(40 + port)) == 1, $sformatf("decision of port %0d closed %0d times",
                                                             port, done_count(handle_t'(40 + port))));
      check(copies_to(handle_t'(40 + port), waited) == 1, $sformatf(
            "waiting port %0d of the decision of port %0d not queued", waited, port));
    end
    check(done_count(11'd50) == 1 && copies_to(11'd50, HOST_PORT) == 1, "X not closed with its host copy");
    check(done_count(11'd60) == 1 && done_count(11'd61) == 1, "F or G not closed");
    // Port 0 of F is returned at its header and at its end, and nothing else
    check(returned.size() == returns_before + 2 && returned[returns_before] == bit_of(0) &&
          returned[$] == bit_of(0), $sformatf(
          "returns %p, of them the last ones after the five waited, expected port 0 of F only",
          returned));
    redbox_config(1'b0);
    end_test(start);
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    test_undo_wakes();
    test_wait_again();
    test_slots_full();
    $display("%0d checks", checks);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) $fatal(1, "forwarding park tests failed");
    $finish;
  end

endmodule
