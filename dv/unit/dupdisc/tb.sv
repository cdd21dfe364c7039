// Unit testbench of the duplicate table against its reference.

module tb;
  import rsp_pkg::*;
  import dupdisc_ref_pkg::*;

  localparam int SET_W = 10;
  localparam int AGE_SHIFT = 0;  // one age unit per cycle, so the stamp wraps within a run
  localparam int STAMP_W = AGE_W + 1;
  localparam int INIT_CYCLES = 1024;
  localparam int ACCEPT_WAIT_MAX = 8;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int MAX_FRAME_CYCLES = 4960;  // 1,532 bytes plus FCS, preamble and gap at 1 Gb/s

  // CLOCK AND DUT
  logic clk;
  logic rst_n;
  logic [AGE_W-1:0] forget_time;
  logic [1:0] sweep_req;
  logic [1:0][1:0] sweep_epoch;
  logic [1:0] sweep_done;
  logic init_done;
  logic evict;

  // Every figure here is in cycles, so the period is one time unit each way.
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  rsp_dup_if dup ();

  rsp_dupdisc #(
      .SET_W    (SET_W),
      .AGE_SHIFT(AGE_SHIFT)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .dup_i      (dup.server),
      .forget_time(forget_time),
      .sweep_req  (sweep_req),
      .sweep_epoch(sweep_epoch),
      .sweep_done (sweep_done),
      .init_done  (init_done),
      .evict      (evict)
  );

  // A second table with the default age unit, for one ageing check.
  rsp_dup_if dup_slow ();
  logic [1:0] slow_sweep_done;
  logic slow_init_done;
  logic slow_evict;

  rsp_dupdisc dut_slow (
      .clk        (clk),
      .rst_n      (rst_n),
      .dup_i      (dup_slow.server),
      .forget_time(16'd1),
      .sweep_req  (2'b00),
      .sweep_epoch(4'b0000),
      .sweep_done (slow_sweep_done),
      .init_done  (slow_init_done),
      .evict      (slow_evict)
  );

  // BOOKKEEPING
  dup_table_ref table_ref;
  longint edges;  // rising edges with rst_n high since the last reset
  longint cycle;
  int errors;
  int errors_at_start;
  int errors_in_tests;
  int tests_passed;
  int tests_failed;
  string test_name;

  typedef struct {
    dup_req_t req;
    int       gap;  // idle cycles before the request is presented
  } tx_item_t;

  typedef struct {
    dup_req_t    req;
    dup_rsp_t    rsp;
    ref_result_t expected;
    bit          evict;
    longint      accept_cycle;
    longint      rsp_cycle;
    longint      offer_cycle;
  } rx_item_t;

  tx_item_t tx_queue                                                            [$];
  dup_req_t inflight                                                            [$];
  longint   inflight_offer                                                      [$];
  longint   inflight_accept                                                     [$];
  rx_item_t results                                                             [int];
  int       sent_count;
  int       got_count;
  int       worst_accept_wait;
  longint   offer_cycle;
  bit       wait_check;  // off while a request is offered through reset or init

  always @(posedge clk) begin
    cycle <= cycle + 1;
    edges <= rst_n ? edges + 1 : 0;
  end

  initial begin
    cycle = 0;
    edges = 0;
  end

  function automatic void check(bit ok, string what);
    if (!ok) begin
      errors++;
      $display("ERROR %s cycle %0d: %s", test_name, cycle, what);
    end
  endfunction

  // RANDOM NUMBERS
  // Own generator, so both simulators draw the same sequence from a seed.
  longint unsigned rng_state;

  function automatic void rng_seed(longint unsigned seed);
    rng_state = seed * 64'h9E37_79B9_7F4A_7C15 + 1;
  endfunction

  function automatic int unsigned rng();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic int rng_below(int limit);
    return int'(rng() % limit);
  endfunction

  // DRIVER
  int tx_gap;
  bit accepted;

  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        dup.req_valid = 1'b0;
        tx_gap = 0;
        accepted = 1'b0;
      end else begin
        if (dup.req_valid && accepted) begin
          void'(tx_queue.pop_front());
          dup.req_valid = 1'b0;
          accepted = 1'b0;
        end
        if (!dup.req_valid && tx_queue.size() != 0) begin
          if (tx_gap < tx_queue[0].gap) begin
            tx_gap++;
          end else begin
            dup.req = tx_queue[0].req;
            dup.req_valid = 1'b1;
            offer_cycle = cycle;
            tx_gap = 0;
          end
        end
      end
    end

  // MONITOR
  initial
    forever begin
      @(posedge clk);
      if ((!rst_n && cycle > 1) || (rst_n && !init_done)) begin
        check(dup.rsp_valid === 1'b0, "response during reset or init");
      end
      if (rst_n) begin
        if (dup.req_valid && dup.req_ready) begin
          inflight.push_back(dup.req);
          inflight_offer.push_back(offer_cycle);
          inflight_accept.push_back(cycle);
          if (wait_check && int'(cycle - offer_cycle) > worst_accept_wait) begin
            worst_accept_wait = int'(cycle - offer_cycle);
          end
          check(!wait_check || int'(cycle - offer_cycle) <= ACCEPT_WAIT_MAX, $sformatf(
                "request waited %0d cycles for acceptance", cycle - offer_cycle));
          accepted = 1'b1;
          for (int w = 0; w < REF_WAYS; w++) begin
            check(int'(dut.req_index[w]) == set_index(2'(w), dup.req.key), $sformatf(
                  "way %0d index %0d for key %h, expected %0d", w, dut.req_index[w], dup.req.key,
                  set_index(2'(w), dup.req.key)));
          end
        end

        check(!(evict && !dup.rsp_valid), "evict without a response");

        if (dup.rsp_valid) begin
          rx_item_t item;
          longint   now;
          check(inflight.size() != 0, "response without a request");
          if (inflight.size() != 0) begin
            item.req = inflight.pop_front();
            item.offer_cycle = inflight_offer.pop_front();
            item.accept_cycle = inflight_accept.pop_front();
            item.rsp = dup.rsp;
            item.evict = evict;
            item.rsp_cycle = cycle;
            now = (edges - 3) >>> AGE_SHIFT;
            table_ref.forget = int'(forget_time);
            item.expected = table_ref.process(item.req, now);
            check(item.rsp.tag == item.expected.rsp.tag, $sformatf(
                  "tag %0d, expected %0d", item.rsp.tag, item.expected.rsp.tag));
            check(item.rsp.hit == item.expected.rsp.hit, $sformatf(
                  "request %0d key %h: hit %0b, expected %0b",
                  got_count,
                  item.req.key,
                  item.rsp.hit,
                  item.expected.rsp.hit
                  ));
            check(item.rsp.grant == item.expected.rsp.grant, $sformatf(
                  "request %0d key %h: grant %b, expected %b",
                  got_count,
                  item.req.key,
                  item.rsp.grant,
                  item.expected.rsp.grant
                  ));
            check(item.rsp.defer == item.expected.rsp.defer, $sformatf(
                  "request %0d key %h: defer %b, expected %b",
                  got_count,
                  item.req.key,
                  item.rsp.defer,
                  item.expected.rsp.defer
                  ));
            check(item.evict == item.expected.evicted, $sformatf(
                  "request %0d key %h: evict %0b, expected %0b",
                  got_count,
                  item.req.key,
                  item.evict,
                  item.expected.evicted
                  ));
            results[got_count] = item;
            got_count++;
          end
        end
      end
    end

  // REQUEST HELPERS
  logic [DUP_TAG_W-1:0] next_tag;

  function automatic dup_key_t make_key(logic [47:0] src, logic [15:0] seq, logic ptp = 1'b0,
                                        logic [3:0] path = 4'd0);
    dup_key_t key;
    key.src  = src;
    key.seq  = seq;
    key.ptp  = ptp;
    key.path = path;
    return key;
  endfunction

  function automatic port_mask_t bit_of(int port);
    return port_mask_t'(1) << port;
  endfunction

  function automatic dup_req_t make_req(dup_kind_e kind, dup_key_t key, port_mask_t cand = '0,
                                        port_mask_t confirm = '0, int arrival = -1, bit domain = 0,
                                        bit [1:0] epoch = 2'd0);
    dup_req_t req;
    req = '0;
    req.kind = kind;
    req.key = key;
    req.cand = cand;
    req.confirm = confirm;
    req.arrival_set = arrival >= 0;
    req.arrival = port_t'(arrival < 0 ? 0 : arrival);
    req.domain = domain;
    req.epoch = epoch;
    return req;
  endfunction

  // Queues a request and returns its number.
  function automatic int post(dup_req_t req, int gap = 0);
    tx_item_t item;
    req.tag = next_tag;
    next_tag++;
    item.req = req;
    item.gap = gap;
    tx_queue.push_back(item);
    sent_count++;
    return sent_count - 1;
  endfunction

  task automatic wait_for(int id);
    while (got_count <= id) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic wait_idle();
    while (got_count < sent_count) @(posedge clk);
    @(negedge clk);
  endtask

  task automatic run(dup_req_t req, output rx_item_t item);
    int id;
    id = post(req);
    wait_for(id);
    item = results[id];
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // RESET
  task automatic reset_dut();
    rst_n = 1'b0;
    tx_queue.delete();
    repeat (4) @(negedge clk);
    inflight.delete();
    inflight_offer.delete();
    inflight_accept.delete();
    got_count = sent_count;
    table_ref.clear();
    rst_n = 1'b1;
    while (!init_done) @(negedge clk);
  endtask

  function automatic void start_test(string name);
    test_name = name;
    errors_at_start = errors;
  endfunction

  task automatic end_test();
    wait_idle();
    errors_in_tests += errors - errors_at_start;
    if (errors == errors_at_start) begin
      tests_passed++;
      $display("PASS %s", test_name);
    end else begin
      tests_failed++;
      $display("FAIL %s (%0d errors)", test_name, errors - errors_at_start);
    end
    test_name = "between tests";
  endtask

  `include "tb_tests.svh"

  // MAIN
  initial begin
    table_ref = new();
    rst_n = 1'b0;
    dup.req_valid = 1'b0;
    dup.req = '0;
    dup_slow.req_valid = 1'b0;
    dup_slow.req = '0;
    forget_time = 16'd400;
    sweep_req = '0;
    sweep_epoch = '0;
    next_tag = '0;
    sent_count = 0;
    got_count = 0;
    worst_accept_wait = 0;
    wait_check = 1'b1;
    tests_passed = 0;
    tests_failed = 0;
    errors = 0;
    errors_in_tests = 0;
    test_name = "startup";
    repeat (4) @(negedge clk);

    test_init();
    test_kinds();
    test_index_meet();
    test_copies_one_set();
    test_undo_against_good();
    test_deferred_end();
    test_header_mark();
    test_overflow();
    test_ageing();
    test_age_wrap();
    test_default_unit();
    test_epochs();
    test_throughput();
    test_line_rate();
    test_walk_under_load();
    test_hash_spread();
    for (int seed = 1; seed <= 3; seed++) begin
      test_random(seed);
    end
    test_reset_mid_traffic();

    if (errors != errors_in_tests) begin
      tests_failed++;
      $display("FAIL %0d errors outside the tests", errors - errors_in_tests);
    end
    $display("worst wait from offer to acceptance: %0d cycles", worst_accept_wait);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    if (tests_failed != 0) begin
      $fatal(1, "duplicate table unit tests failed");
    end
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 2);
    $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
    $fatal(1, "watchdog: test %s did not finish", test_name);
  end

endmodule
