// Directed testbench of parked end-time decisions in forwarding, against a scripted table.

module tb;
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;

  localparam bit [47:0] NODE = 48'h0015_4E00_0010;
  localparam bit [47:0] SOURCE = 48'h0015_4E00_0160;
  localparam bit [47:0] GROUP = 48'h0115_4E00_0001;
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
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_drive
    initial begin
      hdr[p].valid = 1'b0;
      hdr[p].rec   = '0;
      fin[p].valid = 1'b0;
      fin[p].rec   = '0;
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

  task automatic put_header(int port, handle_t handle, bit [15:0] seq);
    hdr_rec_t rec;
    rec = '0;
    rec.port = port_t'(port);
    rec.handle = handle;
    rec.admitted = 1'b1;
    rec.complete = 1'b1;
    rec.dst = GROUP;
    rec.src = SOURCE;
    rec.hsr = 1'b1;
    rec.hsr_path = 4'(port % 2);
    rec.hsr_seq = seq;
    rec.ethertype = 16'h88B5;
    @(negedge clk);
    case (port)
      0: begin hdr[0].rec = rec; hdr[0].valid = 1'b1; end
      1: begin hdr[1].rec = rec; hdr[1].valid = 1'b1; end
      2: begin hdr[2].rec = rec; hdr[2].valid = 1'b1; end
      default: begin hdr[3].rec = rec; hdr[3].valid = 1'b1; end
    endcase
    do @(posedge clk); while (!header_taken(port));
    @(negedge clk);
    case (port)
      0: hdr[0].valid = 1'b0;
      1: hdr[1].valid = 1'b0;
      2: hdr[2].valid = 1'b0;
      default: hdr[3].valid = 1'b0;
    endcase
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
    case (port)
      0: begin fin[0].rec = rec; fin[0].valid = 1'b1; end
      1: begin fin[1].rec = rec; fin[1].valid = 1'b1; end
      2: begin fin[2].rec = rec; fin[2].valid = 1'b1; end
      default: begin fin[3].rec = rec; fin[3].valid = 1'b1; end
    endcase
    do @(posedge clk); while (!end_taken(port));
    @(negedge clk);
    case (port)
      0: fin[0].valid = 1'b0;
      1: fin[1].valid = 1'b0;
      2: fin[2].valid = 1'b0;
      default: fin[3].valid = 1'b0;
    endcase
  endtask

  function automatic bit header_taken(int port);
    case (port)
      0: return hdr[0].valid && hdr[0].ready;
      1: return hdr[1].valid && hdr[1].ready;
      2: return hdr[2].valid && hdr[2].ready;
      default: return hdr[3].valid && hdr[3].ready;
    endcase
  endfunction

  function automatic bit end_taken(int port);
    case (port)
      0: return fin[0].valid && fin[0].ready;
      1: return fin[1].valid && fin[1].ready;
      2: return fin[2].valid && fin[2].ready;
      default: return fin[3].valid && fin[3].ready;
    endcase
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

  // Five decisions wait at once, one more than there are slots. Every end wakes those already
  // parked, and their retries wait again. One of the five finds no free slot, returns its port
  // and closes; the other four are served after the undo that frees their port.
  task automatic test_slots_full();
    int start;
    int refused;
    int served;
    start_test("slots_full", start);

    // The frame whose undo frees the ports is open while the five wait, as a holding copy is.
    expect_request(DUP_HDR, key_of(16'h0500), bit_of(1), '0, 1'b0, bit_of(1), '0);
    put_header(0, 11'd50, 16'h0500);
    settle();

    for (int f = 0; f < 5; f++) begin
      dup_key_t key = key_of(16'h0400 + 16'(f));
      int port = (f % 2 == 0) ? 1 : 3;
      retry_cand[key] = bit_of(port - 1);
      expect_request(DUP_HDR, key, bit_of(port - 1), '0, 1'b0, '0, bit_of(port - 1));
      put_header(port, handle_t'(40 + f), 16'h0400 + 16'(f));
      expect_request(DUP_END, key, bit_of(port - 1) | bit_of(HOST_PORT), '0, 1'b1,
                     bit_of(HOST_PORT), bit_of(port - 1));
      put_end(port, handle_t'(40 + f), 1'b0, 120);
      settle();
    end
    refused = 0;
    for (int f = 0; f < 5; f++) refused += done_count(handle_t'(40 + f));
    check(refused == 1, $sformatf("%0d of five waiting decisions closed, expected one", refused));

    // One undo wakes the parked four, and their retries are granted
    for (int f = 0; f < 5; f++) begin
      int port = (f % 2 == 0) ? 1 : 3;
      retry_policy[key_of(16'h0400 + 16'(f))] = '{bit_of(port - 1), '0};
    end
    expect_request(DUP_UNDO, key_of(16'h0500), '0, bit_of(1), 1'b0, '0, '0);
    put_end(0, 11'd50, 1'b1, 120);
    settle();
    for (int f = 0; f < 5; f++) begin
      int port = (f % 2 == 0) ? 1 : 3;
      check(done_count(handle_t'(40 + f)) == 1, $sformatf("decision %0d closed %0d times", f,
                                                          done_count(handle_t'(40 + f))));
      check(copies_to(handle_t'(40 + f), port - 1) + int'(port_returned(port - 1)) >= 1,
            $sformatf("waiting port of decision %0d neither queued nor returned", f));
    end
    served = 0;
    for (int f = 0; f < 5; f++) begin
      int port = (f % 2 == 0) ? 1 : 3;
      served += copies_to(handle_t'(40 + f), port - 1);
    end
    check(served == 4, $sformatf("%0d waiting decisions served, expected four", served));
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
