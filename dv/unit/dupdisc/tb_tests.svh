// TESTS

// Differences that keep a key's set, found by elimination over GF(2) on the columns of the
// reference hashes. Only key bits lo to hi may differ, and only the ways in way_mask count.
function automatic logic [68:0] null_difference(int lo, int hi, bit [3:0] way_mask, int n);
  logic [4*REF_SET_W-1:0] pivot_vec [4*REF_SET_W];
  logic [           68:0] pivot_comb[4*REF_SET_W];
  bit                     pivot_set [4*REF_SET_W];
  logic [           68:0] kernel    [$];
  logic [           68:0] result;
  foreach (pivot_set[k]) pivot_set[k] = 0;
  for (int c = lo; c <= hi; c++) begin
    logic [4*REF_SET_W-1:0] column = '0;
    logic [68:0] comb = 69'(1) << c;
    for (int w = 0; w < REF_WAYS; w++) begin
      if (way_mask[w]) begin
        column[w*REF_SET_W+:REF_SET_W] = REF_SET_W'(set_index(2'(w), dup_key_t'(comb)));
      end
    end
    for (int k = 4 * REF_SET_W - 1; k >= 0 && column != 0; k--) begin
      if (column[k]) begin
        if (pivot_set[k]) begin
          column ^= pivot_vec[k];
          comb ^= pivot_comb[k];
        end else begin
          pivot_set[k] = 1;
          pivot_vec[k] = column;
          pivot_comb[k] = comb;
          column = '0;
          comb = '0;
        end
      end
    end
    if (comb != 0) kernel.push_back(comb);
  end
  result = '0;
  for (int i = 0; i < kernel.size() && i < 31; i++) begin
    if (n[i]) result ^= kernel[i];
  end
  return result;
endfunction

// Key n of a family that shares its set with the base key in every way; key 0 is the base.
function automatic dup_key_t colliding_key(dup_key_t base, int n);
  return dup_key_t'(69'(base) ^ null_difference(0, 68, 4'b1111, n));
endfunction

function automatic bit same_set_everywhere(dup_key_t a, dup_key_t b);
  for (int w = 0; w < REF_WAYS; w++) begin
    if (set_index(2'(w), a) != set_index(2'(w), b)) return 0;
  end
  return 1;
endfunction

function automatic bit clash_anywhere(dup_key_t a, dup_key_t b);
  for (int w = 0; w < REF_WAYS; w++) begin
    if (set_index(2'(w), a) == set_index(2'(w), b)) return 1;
  end
  return 0;
endfunction

// INIT PHASE
task automatic test_init();
  int id;
  longint rise_edges;
  start_test("init");
  rst_n = 1'b0;
  wait_check = 1'b0;
  repeat (4) @(negedge clk);
  table_ref.clear();
  got_count = sent_count;
  id = post(make_req(DUP_HDR, make_key(48'h0A00_0000_0001, 16'd1), bit_of(1)));
  rst_n = 1'b1;
  rise_edges = -1;
  while (rise_edges < 0) begin
    @(posedge clk);
    if (init_done) begin
      rise_edges = edges;
      check(dup.req_ready, "request not taken in the first cycle after init");
    end else begin
      check(!dup.req_ready, "ready during init");
    end
  end
  check(rise_edges == longint'(INIT_CYCLES), $sformatf("init lasted %0d cycles", rise_edges));
  wait_for(id);
  wait_check = 1'b1;
  check(!results[id].rsp.hit && results[id].rsp.grant == bit_of(1), "first request after init");
  end_test();
endtask

// REQUEST KINDS
task automatic test_kinds();
  rx_item_t r;
  dup_key_t k1 = make_key(48'h0200_0000_0001, 16'd100);
  dup_key_t k2 = make_key(48'h0200_0000_0002, 16'd7);
  dup_key_t k3 = make_key(48'h0200_0000_0003, 16'd9);
  dup_key_t k4 = make_key(48'h0200_0000_0004, 16'd11);
  dup_key_t k5 = make_key(48'h0200_0000_0005, 16'd13);
  start_test("kinds");
  reset_dut();
  forget_time = 16'd5000;

  run(make_req(DUP_HDR, k1, bit_of(1)), r);
  check(!r.rsp.hit && r.rsp.grant == bit_of(1) && r.rsp.defer == 0, "HDR on a new key");
  run(make_req(DUP_HDR, k1, bit_of(1)), r);
  check(r.rsp.hit && r.rsp.grant == 0 && r.rsp.defer == bit_of(1), "HDR on a provisional port");
  run(make_req(DUP_END, k1, bit_of(HOST_PORT), bit_of(1), 0), r);
  check(r.rsp.hit && r.rsp.grant == bit_of(HOST_PORT), "END grants the host");
  run(make_req(DUP_HDR, k1, bit_of(1) | bit_of(0)), r);
  check(r.rsp.grant == 0 && r.rsp.defer == 0, "HDR on firm ports");
  run(make_req(DUP_END, k1, bit_of(HOST_PORT), '0, 1), r);
  check(r.rsp.hit && r.rsp.grant == 0, "second copy to the host");

  run(make_req(DUP_REG, k2, bit_of(0) | bit_of(1)), r);
  check(!r.rsp.hit && r.rsp.grant == (bit_of(0) | bit_of(1)), "REG on a new key");
  run(make_req(DUP_REG, k2, bit_of(0) | bit_of(1)), r);
  check(r.rsp.hit && r.rsp.grant == 0, "REG again");

  run(make_req(DUP_UNDO, k3, '0, bit_of(2)), r);
  check(!r.rsp.hit && r.rsp.grant == 0, "UNDO on a missing key");
  run(make_req(DUP_HDR, k3, bit_of(2)), r);
  check(!r.rsp.hit && r.rsp.grant == bit_of(2), "UNDO left no entry");

  run(make_req(DUP_HDR, k4, bit_of(2)), r);
  run(make_req(DUP_UNDO, k4, '0, bit_of(2)), r);
  check(r.rsp.hit, "UNDO finds its entry");
  run(make_req(DUP_HDR, k4, bit_of(2)), r);
  check(r.rsp.grant == 0 && r.rsp.defer == bit_of(2), "HDR on a sent-errored port waits");
  run(make_req(DUP_END, k4, bit_of(2) | bit_of(HOST_PORT), '0, 3), r);
  check(r.rsp.grant == (bit_of(2) | bit_of(HOST_PORT)), "END grants a sent-errored port");

  run(make_req(DUP_END, k5, bit_of(3) | bit_of(HOST_PORT), '0, 3), r);
  check(!r.rsp.hit && r.rsp.grant == bit_of(HOST_PORT), "END on a new key skips its arrival port");

  // Keys that differ only in source bits and share every set.
  k5 = dup_key_t'(69'(k1) ^ null_difference(21, 68, 4'b1111, 1));
  check(same_set_everywhere(k5, k1), "keys do not share a set");
  run(make_req(DUP_HDR, k5, bit_of(1)), r);
  check(!r.rsp.hit && r.rsp.grant == bit_of(1), "key compared in part");
  k5 = dup_key_t'(69'(k1) ^ null_difference(48, 68, 4'b0001, 1));
  check(set_index(0, k5) == set_index(0, k1), "keys do not share their way 0 set");
  run(make_req(DUP_HDR, k5, bit_of(1)), r);
  check(!r.rsp.hit && r.rsp.grant == bit_of(1), "top source bits left out of the compare");

  run(make_req(DUP_HDR, k1, bit_of(1), '0, -1, 1'b1), r);
  check(!r.rsp.hit && r.rsp.grant == bit_of(1), "other domain");
  run(make_req(DUP_HDR, k1, bit_of(1), '0, -1, 1'b0, 2'd1), r);
  check(!r.rsp.hit && r.rsp.grant == bit_of(1), "other epoch");
  end_test();
endtask

// Two requests meeting on one way index, back to back (pipeline model counterexample).
task automatic test_index_meet();
  dup_key_t a = make_key(48'h0300_0000_0001, 16'd1);
  dup_key_t b;
  int ids[4];
  int found = 0;
  start_test("index_meet");
  reset_dut();
  forget_time = 16'd5000;

  for (int seq = 2; seq < 65536 && found == 0; seq++) begin
    b = make_key(48'h0300_0000_0001, 16'(seq));
    if (set_index(
            0, b
        ) == set_index(
            0, a
        ) && set_index(
            1, b
        ) != set_index(
            1, a
        ) && set_index(
            2, b
        ) != set_index(
            2, a
        ) && set_index(
            3, b
        ) != set_index(
            3, a
        )) begin
      found = 1;
    end
  end
  check(found != 0, "no key meets the first on way 0 only");

  ids[0] = post(make_req(DUP_HDR, b, bit_of(1)));
  ids[1] = post(make_req(DUP_HDR, a, bit_of(1)));
  wait_idle();
  check(results[ids[1]].rsp_cycle - results[ids[0]].rsp_cycle == 4, $sformatf(
        "meeting request answered %0d cycles after the first",
        results[ids[1]].rsp_cycle - results[ids[0]].rsp_cycle
        ));
  ids[2] = post(make_req(DUP_HDR, b, bit_of(1)));
  ids[3] = post(make_req(DUP_HDR, a, bit_of(1)));
  wait_idle();
  check(results[ids[2]].rsp.defer == bit_of(1) && results[ids[3]].rsp.defer == bit_of(1),
        "an update was lost between meeting requests");

  // Requests on different indices follow each other every two cycles.
  ids[0] = post(make_req(DUP_HDR, make_key(48'h0300_0000_0002, 16'd5), bit_of(1)));
  ids[1] = post(make_req(DUP_HDR, make_key(48'h0300_0000_0003, 16'd77), bit_of(1)));
  wait_idle();
  check(!clash_anywhere(results[ids[0]].req.key, results[ids[1]].req.key), "keys clash");
  check(results[ids[1]].rsp_cycle - results[ids[0]].rsp_cycle <= 3, $sformatf(
        "independent request answered %0d cycles after the first",
        results[ids[1]].rsp_cycle - results[ids[0]].rsp_cycle
        ));
  end_test();
endtask

// Copies of frames whose keys share a set, arriving on both ring ports at once.
task automatic test_copies_one_set();
  dup_key_t base = make_key(48'h0400_0000_0010, 16'd300);
  dup_key_t keys[4];
  int host_grants[4];
  int hdr_ids[4][2];
  int end_ids[4][2];
  start_test("copies_one_set");
  reset_dut();
  forget_time = 16'd5000;
  for (int f = 0; f < 4; f++) begin
    keys[f] = colliding_key(base, f);
    check(same_set_everywhere(keys[f], base), "keys do not share a set");
    host_grants[f] = 0;
  end

  for (int f = 0; f < 4; f++) begin
    hdr_ids[f][0] = post(make_req(DUP_HDR, keys[f], bit_of(1)));
    hdr_ids[f][1] = post(make_req(DUP_HDR, keys[f], bit_of(0)));
  end
  for (int f = 0; f < 4; f++) begin
    end_ids[f][0] = post(make_req(DUP_END, keys[f], bit_of(HOST_PORT), bit_of(1), 0));
    end_ids[f][1] = post(make_req(DUP_END, keys[f], bit_of(HOST_PORT), bit_of(0), 1));
  end
  wait_idle();
  for (int f = 0; f < 4; f++) begin
    for (int c = 0; c < 2; c++) begin
      host_grants[f] += results[end_ids[f][c]].rsp.grant[HOST_PORT];
    end
    check(host_grants[f] == 1, $sformatf("frame %0d reached the host %0d times", f, host_grants[f]
          ));
    check(results[hdr_ids[f][0]].rsp.grant == bit_of(1
          ) && results[hdr_ids[f][1]].rsp.grant == bit_of(0), "overlapping copies both forwarded");
  end
  end_test();
endtask

// A corrupt copy against a concurrent good copy (message model counterexample first).
task automatic test_undo_against_good();
  rx_item_t r;
  dup_key_t k1 = make_key(48'h0500_0000_0001, 16'd40);
  dup_key_t k2 = make_key(48'h0500_0000_0002, 16'd41);
  dup_key_t k3 = make_key(48'h0500_0000_0003, 16'd42);
  int ids[3];
  start_test("undo_against_good");
  reset_dut();
  forget_time = 16'd5000;

  // The good copy's arrival makes the port firm before the corrupt copy's undo.
  run(make_req(DUP_HDR, k1, bit_of(1)), r);
  check(r.rsp.grant == bit_of(1), "corrupt copy cut through");
  run(make_req(DUP_HDR, k1, bit_of(0)), r);
  check(r.rsp.grant == bit_of(0), "good copy cut through");
  run(make_req(DUP_END, k1, bit_of(HOST_PORT), bit_of(0), 1), r);
  check(r.rsp.grant == bit_of(HOST_PORT), "good copy delivered");
  run(make_req(DUP_UNDO, k1, '0, bit_of(1)), r);
  check(r.rsp.hit, "undo finds the entry");
  run(make_req(DUP_HDR, k1, bit_of(1)), r);
  check(r.rsp.grant == 0 && r.rsp.defer == 0, "undo turned a firm port into sent-errored");

  // A corrupt first copy does not block the good one.
  run(make_req(DUP_HDR, k2, bit_of(1)), r);
  run(make_req(DUP_HDR, k2, bit_of(1)), r);
  check(r.rsp.defer == bit_of(1), "second copy waits for its end");
  run(make_req(DUP_UNDO, k2, '0, bit_of(1)), r);
  run(make_req(DUP_END, k2, bit_of(1) | bit_of(HOST_PORT), '0, 2), r);
  check(r.rsp.grant == (bit_of(1) | bit_of(HOST_PORT)), "good copy sent after the corrupt one");

  // Undo and the good end back to back, and a good end that still finds the port provisional.
  ids[0] = post(make_req(DUP_HDR, k3, bit_of(1)));
  ids[1] = post(make_req(DUP_HDR, k3, bit_of(1)));
  ids[2] = post(make_req(DUP_END, k3, bit_of(1) | bit_of(HOST_PORT), '0, 2));
  void'(post(make_req(DUP_UNDO, k3, '0, bit_of(1))));
  wait_idle();
  check(results[ids[2]].rsp.grant == bit_of(HOST_PORT), "provisional port granted at a good end");
  run(make_req(DUP_HDR, k3, bit_of(1)), r);
  check(r.rsp.defer == bit_of(1), "port left sent-errored");
  end_test();
endtask

// A full set: free and expired ways first, then the oldest is evicted and counted.
task automatic test_overflow();
  rx_item_t r;
  dup_key_t base = make_key(48'h0600_0000_0020, 16'd500);
  dup_key_t keys[6];
  int evictions;
  start_test("overflow");
  reset_dut();
  forget_time = 16'd20000;
  for (int k = 0; k < 6; k++) begin
    keys[k] = colliding_key(base, k);
    check(same_set_everywhere(keys[k], base), "keys do not share a set");
  end

  for (int k = 0; k < 4; k++) begin
    run(make_req(DUP_REG, keys[k], bit_of(0)), r);
    check(!r.evict, "eviction while the set had room");
    idle(3);
  end
  run(make_req(DUP_REG, keys[4], bit_of(0)), r);
  check(r.evict && r.rsp.grant == bit_of(0), "fifth key evicts");
  run(make_req(DUP_UNDO, keys[0], '0, '0), r);
  check(!r.rsp.hit, "the oldest key was evicted");
  run(make_req(DUP_UNDO, keys[1], '0, '0), r);
  check(r.rsp.hit, "a younger key was evicted");
  run(make_req(DUP_REG, keys[0], bit_of(0)), r);
  check(r.evict && r.rsp.grant == bit_of(0), "evicted key counts as new");

  // An expired way is taken before the oldest live one.
  idle(40);
  run(make_req(DUP_REG, keys[5], bit_of(0), '0, -1, 1'b0, 2'd0), r);
  evictions   = table_ref.evictions;
  forget_time = 16'd30;
  run(make_req(DUP_HDR, keys[1], bit_of(3)), r);
  check(!r.rsp.hit && !r.evict, "expired way reused without eviction");
  forget_time = 16'd20000;

  // Entries of another domain hold their ways.
  reset_dut();
  forget_time = 16'd20000;
  for (int k = 0; k < 4; k++) begin
    run(make_req(DUP_REG, keys[k], bit_of(0), '0, -1, 1'b1), r);
  end
  run(make_req(DUP_REG, keys[4], bit_of(0), '0, -1, 1'b0), r);
  check(r.evict, "an entry of the other domain was taken as free");

  // An entry of an earlier epoch of the domain is free.
  run(make_req(DUP_REG, keys[5], bit_of(0), '0, -1, 1'b1, 2'd1), r);
  check(!r.evict, "an entry of an earlier epoch was evicted instead of reused");
  check(table_ref.evictions >= 1 && evictions >= 1, "evictions counted");
  end_test();
endtask

// Liveness at the forget time, probed with undo requests that change nothing.
task automatic test_ageing();
  int live_seen;
  int dead_seen;
  dup_key_t keys[8];
  int ids[$];
  start_test("ageing");
  reset_dut();
  forget_time = 16'd60;
  live_seen   = 0;
  dead_seen   = 0;

  for (int k = 0; k < 8; k++) begin
    keys[k] = make_key(48'h0700_0000_0000 + 48'(k), 16'(k * 97));
    void'(post(make_req(DUP_HDR, keys[k], bit_of(1)), 1 + k % 3));
  end
  wait_idle();
  idle(40);
  for (int step = 0; step < 20; step++) begin
    for (int k = 0; k < 8; k++) begin
      ids.push_back(post(make_req(DUP_UNDO, keys[k], '0, '0), 0));
    end
  end
  wait_idle();
  foreach (ids[i]) begin
    if (results[ids[i]].rsp.hit) live_seen++;
    else dead_seen++;
  end
  check(live_seen > 0 && dead_seen > 0, $sformatf(
        "probes did not cross the forget time (%0d live, %0d gone)", live_seen, dead_seen));
  end_test();
endtask

// Across the wrap of the age stamp, and an entry left alone for a whole wrap.
task automatic test_age_wrap();
  rx_item_t r;
  longint   wrap = longint'(1) << STAMP_W;
  dup_key_t k1 = make_key(48'h0800_0000_0001, 16'd1);
  dup_key_t k2 = make_key(48'h0800_0000_0002, 16'd2);
  longint   k2_edges;
  start_test("age_wrap");
  reset_dut();
  forget_time = 16'd100;

  run(make_req(DUP_HDR, k2, bit_of(1)), r);
  k2_edges = edges;
  while (edges < wrap - 50) @(negedge clk);
  run(make_req(DUP_HDR, k1, bit_of(1)), r);
  check(!r.rsp.hit, "new key before the wrap");
  while (edges < wrap + 20) @(negedge clk);
  run(make_req(DUP_UNDO, k1, '0, '0), r);
  check(r.rsp.hit, "entry lost at the wrap");
  while (edges < wrap + 80) @(negedge clk);
  run(make_req(DUP_UNDO, k1, '0, '0), r);
  check(!r.rsp.hit, "entry outlived its forget time across the wrap");
  while (edges < k2_edges + wrap + 30) @(negedge clk);
  run(make_req(DUP_UNDO, k2, '0, '0), r);
  check(!r.rsp.hit, "entry came back after a whole wrap");
  end_test();
endtask

// The default age unit of 2^14 cycles.
task automatic test_default_unit();
  bit hit;
  port_mask_t grant;
  port_mask_t defer;
  dup_key_t key = make_key(48'h0900_0000_0001, 16'd3);
  start_test("default_unit");
  while (!slow_init_done) @(negedge clk);
  slow_request(make_req(DUP_HDR, key, bit_of(1)), hit, grant, defer);
  check(!hit && grant == bit_of(1), "first request");
  idle(16000);
  slow_request(make_req(DUP_HDR, key, bit_of(1)), hit, grant, defer);
  check(hit && defer == bit_of(1), "entry gone within one unit");
  idle(3 * 16384);
  slow_request(make_req(DUP_HDR, key, bit_of(1)), hit, grant, defer);
  check(!hit && grant == bit_of(1), "entry kept past two units with a forget time of one");
  end_test();
endtask

task automatic slow_request(dup_req_t req, output bit hit, output port_mask_t grant,
                            output port_mask_t defer);
  req.tag = next_tag;
  next_tag++;
  dup_slow.req = req;
  dup_slow.req_valid = 1'b1;
  @(posedge clk);
  while (!dup_slow.req_ready) @(posedge clk);
  @(negedge clk);
  dup_slow.req_valid = 1'b0;
  while (!dup_slow.rsp_valid) @(posedge clk);
  check(dup_slow.rsp.tag == req.tag, "response with another tag");
  check(!slow_evict && slow_sweep_done == '0, "eviction or sweep in a table of one entry");
  hit   = dup_slow.rsp.hit;
  grant = dup_slow.rsp.grant;
  defer = dup_slow.rsp.defer;
  @(negedge clk);
endtask

// Commits back to back with a maximum-size frame in flight at each.
task automatic do_sweep(bit domain, bit [1:0] keep);
  int timeout;
  sweep_epoch[domain] = keep;
  sweep_req[domain] = 1'b1;
  timeout = 0;
  while (!sweep_done[domain] && timeout < 100000) begin
    @(negedge clk);
    timeout++;
  end
  check(sweep_done[domain], "sweep did not finish");
  table_ref.sweep(domain, keep);
  idle(5);
  check(sweep_done[domain], "sweep_done fell while requested");
  sweep_req[domain] = 1'b0;
  #0;
  check(!sweep_done[domain], "sweep_done stayed high without a request");
  @(negedge clk);
  @(negedge clk);
  check(!sweep_done[domain], "sweep_done rose again without a request");
endtask

task automatic test_epochs();
  rx_item_t r;
  dup_key_t long_key;
  dup_key_t new_key;
  dup_key_t other = make_key(48'h0A00_0000_00FF, 16'd9);
  dup_key_t first_key = make_key(48'h0A00_0000_0000, 16'd0);
  dup_key_t ancient_key = make_key(48'h0A00_0000_0001, 16'd1);
  bit [1:0] epoch;
  int hdr_id;
  start_test("epochs");
  reset_dut();
  forget_time = 16'hFFFF;
  epoch = 2'd0;

  run(make_req(DUP_REG, other, bit_of(0), '0, -1, 1'b1, 2'd0), r);
  run(make_req(DUP_HDR, first_key, bit_of(1), '0, -1, 1'b0, epoch), r);
  run(make_req(DUP_HDR, ancient_key, bit_of(1), '0, -1, 1'b0, epoch), r);

  for (int round = 0; round < 4; round++) begin
    long_key = make_key(48'h0A00_0000_0100 + 48'(round), 16'(1000 + round));
    hdr_id   = post(make_req(DUP_HDR, long_key, bit_of(1), '0, -1, 1'b0, epoch));
    wait_for(hdr_id);
    check(results[hdr_id].rsp.grant == bit_of(1), "long frame cut through");

    // The commit: new frames take the next epoch while the long frame runs on.
    epoch++;
    new_key = make_key(48'h0A00_0000_0200 + 48'(round), 16'(2000 + round));
    run(make_req(DUP_HDR, new_key, bit_of(1), '0, -1, 1'b0, epoch), r);
    check(!r.rsp.hit && r.rsp.grant == bit_of(1), "new frame after the commit");
    run(make_req(DUP_HDR, first_key, bit_of(1), '0, -1, 1'b0, epoch), r);
    check(!r.rsp.hit && r.rsp.grant == bit_of(1), "an old epoch entry discarded a new frame");
    idle(MAX_FRAME_CYCLES);
    run(make_req(DUP_END, long_key, bit_of(HOST_PORT), bit_of(1), 0, 1'b0, epoch - 2'd1), r);
    check(r.rsp.hit && r.rsp.grant == bit_of(HOST_PORT), "long frame lost its entry");

    do_sweep(1'b0, epoch);
    run(make_req(DUP_UNDO, long_key, '0, '0, -1, 1'b0, epoch - 2'd1), r);
    check(!r.rsp.hit, "old epoch entry left after the sweep");
    run(make_req(DUP_UNDO, new_key, '0, '0, -1, 1'b0, epoch), r);
    check(r.rsp.hit, "new epoch entry swept");
    run(make_req(DUP_UNDO, other, '0, '0, -1, 1'b1, 2'd0), r);
    check(r.rsp.hit, "sweep of domain 0 removed an entry of domain 1");
  end

  // Copies of one frame on both sides of a commit: the later copy is new to its epoch.
  long_key = make_key(48'h0A00_0000_0300, 16'd77);
  run(make_req(DUP_HDR, long_key, bit_of(1), '0, -1, 1'b0, epoch), r);
  run(make_req(DUP_END, long_key, bit_of(HOST_PORT), bit_of(1), 0, 1'b0, epoch), r);
  check(r.rsp.grant == bit_of(HOST_PORT), "first copy before the commit");
  run(make_req(DUP_END, long_key, bit_of(HOST_PORT), '0, 1, 1'b0, epoch + 2'd1), r);
  check(!r.rsp.hit && r.rsp.grant == bit_of(HOST_PORT), "second copy after the commit");

  check(epoch == 2'd0, "epoch did not wrap");
  run(make_req(DUP_HDR, ancient_key, bit_of(1), '0, -1, 1'b0, epoch), r);
  check(!r.rsp.hit && r.rsp.grant == bit_of(1), "entry of the wrapped epoch came back");
  end_test();
endtask

// Back-to-back requests on independent keys.
task automatic test_throughput();
  dup_key_t previous;
  dup_key_t key;
  int first_id;
  int last_id;
  int count;
  longint span;
  start_test("throughput");
  reset_dut();
  forget_time = 16'd1000;
  previous = make_key(48'h0B00_0000_0000, 16'd0);
  count = 0;
  for (int seq = 1; count < 400; seq++) begin
    key = make_key(48'h0B00_0000_0000, 16'(seq));
    if (!clash_anywhere(key, previous)) begin
      last_id = post(make_req(DUP_HDR, key, bit_of(1)));
      if (count == 0) first_id = last_id;
      previous = key;
      count++;
    end
  end
  wait_idle();
  span = results[last_id].rsp_cycle - results[first_id].rsp_cycle;
  $display("throughput: %0d requests in %0d cycles", count - 1, span);
  check(span <= (longint'(count) - 64'd1) * 64'd17 / 64'd8 + 64'd4,
        "slower than one request every two cycles");
  end_test();
endtask

// 64-byte frames on all seven ports: a header and an end request per frame and port.
task automatic test_line_rate();
  localparam int FRAME_CYCLES = 269;  // 84 bytes on the wire at 1 Gb/s
  localparam int FRAMES = 40;
  localparam int LATENCY_MAX = 40;
  longint posted_at[int];
  int phase_of[NUM_PORTS];
  int worst;
  int id;
  start_test("line_rate");
  reset_dut();
  forget_time = 16'd2000;
  rng_seed(77);
  for (int p = 0; p < NUM_PORTS; p++) phase_of[p] = rng_below(FRAME_CYCLES);
  worst = 0;

  for (int t = 0; t < FRAMES * FRAME_CYCLES; t++) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit [15:0] frame = 16'((t - phase_of[p]) / FRAME_CYCLES);
      int offset = (t - phase_of[p]) % FRAME_CYCLES;
      dup_key_t key = make_key(48'h0C00_0000_0000 + 48'(p / 2), frame);
      if (t >= phase_of[p] && offset == 30) begin
        id = post(make_req(DUP_HDR, key, bit_of(p ^ 1)));
        posted_at[id] = cycle;
      end
      if (t >= phase_of[p] && offset == 230) begin
        id = post(make_req(DUP_END, key, bit_of(HOST_PORT), bit_of(p ^ 1), p));
        posted_at[id] = cycle;
      end
    end
    @(negedge clk);
  end
  wait_idle();
  foreach (posted_at[i]) begin
    if (int'(results[i].rsp_cycle - posted_at[i]) > worst) begin
      worst = int'(results[i].rsp_cycle - posted_at[i]);
    end
  end
  $display("line rate: worst request latency %0d cycles", worst);
  check(worst <= LATENCY_MAX, $sformatf("a request took %0d cycles", worst));
  end_test();
endtask

// A sweep finishes while the client offers a request in every cycle.
task automatic test_walk_under_load();
  localparam int WALK_BOUND = 2 * 1024 * 2 * 17 + 16;  // the walk under way, then the sweep
  longint start;
  longint finish;
  int count;
  start_test("walk_under_load");
  reset_dut();
  forget_time = 16'd100;
  for (int i = 0; i < 40000; i++) begin
    void'(post(make_req(DUP_HDR, make_key(48'h0F00_0000_0000, 16'(i)), bit_of(1))));
  end
  idle(200);
  sweep_epoch[1] = 2'd1;
  sweep_req[1] = 1'b1;
  start = cycle;
  count = 0;
  while (!sweep_done[1] && count < 2 * WALK_BOUND) begin
    @(negedge clk);
    count++;
  end
  check(tx_queue.size() != 0, "client ran out of requests during the sweep");
  finish = cycle;
  sweep_req[1] = 1'b0;
  $display("walk under load: sweep done after %0d cycles", finish - start);
  check(sweep_done[1] && finish - start <= longint'(WALK_BOUND),
        "sweep starved by client requests");
  end_test();
endtask

// Random requests on a small key pool, checked against the reference.
task automatic test_random(int seed);
  dup_key_t pool[48];
  dup_key_t base = make_key(48'h0D00_0000_0030, 16'd700);
  int hits;
  int misses;
  int evicts;
  int first_id;
  int last_id;
  start_test($sformatf("random_seed%0d", seed));
  reset_dut();
  rng_seed(longint'(seed));
  forget_time = 16'(200 + rng_below(1800));
  for (int k = 0; k < 48; k++) begin
    if (k < 6) pool[k] = colliding_key(base, k);
    else
      pool[k] = make_key(
          {
            32'h0D00_0000, 16'(rng_below(8))
          },
          16'(rng_below(
              64
          )),
          1'(rng_below(
              8
          ) == 0),
          4'(rng_below(
              2))
      );
  end

  first_id = sent_count;
  for (int i = 0; i < 3000; i++) begin
    dup_req_t req;
    req = make_req(
        dup_kind_e'(rng_below(
            4
        )),
        pool[rng_below(
            48
        )],
        port_mask_t'(rng()),
        port_mask_t'(rng()),
        rng_below(
            4
        ) == 0 ? -1 : rng_below(
            NUM_PORTS
        ),
        1'(rng_below(
            2
        )),
        2'(rng_below(
            4) == 0)
    );
    last_id = post(req, rng_below(3) == 0 ? rng_below(12) : 0);
  end
  wait_idle();

  hits   = 0;
  misses = 0;
  evicts = 0;
  for (int i = first_id; i <= last_id; i++) begin
    if (results[i].rsp.hit) hits++;
    else misses++;
    if (results[i].evict) evicts++;
  end
  $display("random seed %0d: forget %0d, %0d hits, %0d misses, %0d evictions", seed, forget_time,
           hits, misses, evicts);
  check(hits > 100 && misses > 100 && evicts > 0, "random run did not reach every outcome");
  end_test();
endtask

// Core reset under traffic, then a request in the first cycle after init.
task automatic test_reset_mid_traffic();
  rx_item_t r;
  dup_key_t key = make_key(48'h0E00_0000_0001, 16'd5);
  int id;
  start_test("reset_mid_traffic");
  reset_dut();
  forget_time = 16'd3000;
  run(make_req(DUP_REG, key, bit_of(0)), r);
  check(!r.rsp.hit, "key present before it was sent");
  for (int i = 0; i < 100; i++) begin
    void'(post(make_req(DUP_HDR, make_key(48'h0E00_0000_0100, 16'(i)), bit_of(1))));
  end
  idle(37);

  rst_n = 1'b0;
  wait_check = 1'b0;
  tx_queue.delete();
  repeat (3) @(negedge clk);
  inflight.delete();
  inflight_offer.delete();
  inflight_accept.delete();
  got_count = sent_count;
  table_ref.clear();
  id = post(make_req(DUP_REG, key, bit_of(0)));
  rst_n = 1'b1;
  wait_for(id);
  wait_check = 1'b1;
  check(results[id].accept_cycle - results[id].offer_cycle <= longint'(INIT_CYCLES) + 64'd4,
        "first request after reset not taken at the end of init");
  check(!results[id].rsp.hit && results[id].rsp.grant == bit_of(0), "entry survived the reset");
  end_test();
endtask

// Keys that differ by all ones in two 16-bit or 10-bit chunks, or in one bit, against one base.
function automatic logic [68:0] chunk_ones(int chunk, int width);
  logic [68:0] ones = '0;
  for (int i = chunk * width; i < (chunk + 1) * width && i < 69; i++) begin
    ones[i] = 1'b1;
  end
  return ones;
endfunction

task automatic test_hash_spread();
  dup_key_t base = make_key(48'h0F00_0000_0040, 16'd900);
  dup_key_t keys[$];
  int ids[$];
  int shared;
  int widths[2] = '{16, 10};
  start_test("hash_spread");
  reset_dut();
  forget_time = 16'd30000;

  keys.push_back(base);
  foreach (widths[i]) begin
    int chunks = (69 + widths[i] - 1) / widths[i];
    for (int first = 0; first < chunks; first++) begin
      for (int second = first + 1; second < chunks; second++) begin
        keys.push_back(dup_key_t'(69'(base) ^ chunk_ones(first, widths[i])
                                  ^ chunk_ones(second, widths[i])));
      end
    end
  end
  for (int b = 0; b < 69; b++) begin
    keys.push_back(dup_key_t'(69'(base) ^ (69'(1) << b)));
  end

  // Spread, from the specified hash
  for (int k = 1; k < keys.size(); k++) begin
    for (int w = 0; w < REF_WAYS; w++) begin
      check(set_index(2'(w), keys[k]) != set_index(2'(w), base), $sformatf(
            "key %0d keeps the base set in way %0d", k, w));
    end
  end
  shared = 0;
  for (int a = 0; a < keys.size(); a++) begin
    for (int b = a + 1; b < keys.size(); b++) begin
      if (same_set_everywhere(keys[a], keys[b])) shared++;
    end
  end
  check(shared == 0, $sformatf("%0d key pairs share their set in every way", shared));
  for (int w = 0; w < REF_WAYS; w++) begin
    int sets[int];
    foreach (keys[k]) sets[set_index(2'(w), keys[k])] = 1;
    check(sets.size() >= keys.size() - 12, $sformatf(
          "way %0d puts %0d keys in %0d sets", w, keys.size(), sets.size()));
  end

  // In the table every first copy is granted, nothing is evicted and every key is kept
  foreach (keys[k]) ids.push_back(post(make_req(DUP_HDR, keys[k], bit_of(1))));
  wait_idle();
  foreach (ids[i]) begin
    check(!results[ids[i]].rsp.hit && results[ids[i]].rsp.grant == bit_of(1), $sformatf(
          "first copy of key %0d refused", i));
    check(!results[ids[i]].evict, $sformatf("key %0d evicted an entry", i));
  end
  ids.delete();
  foreach (keys[k]) ids.push_back(post(make_req(DUP_HDR, keys[k], bit_of(1))));
  wait_idle();
  foreach (ids[i]) begin
    check(results[ids[i]].rsp.hit && results[ids[i]].rsp.defer == bit_of(1), $sformatf(
          "key %0d was not kept", i));
  end
  end_test();
endtask

// Copy X on port 0 and copy Y on port 1 of a four-port ring domain start within nanoseconds,
// and X ends errored after the good end of Y (message model counterexample).
task automatic test_deferred_end();
  rx_item_t r;
  port_mask_t other_ring = bit_of(2) | bit_of(3);
  dup_key_t k1 = make_key(48'h1000_0000_0001, 16'd60);
  dup_key_t k2 = make_key(48'h1000_0000_0002, 16'd61);
  dup_key_t k3 = make_key(48'h1000_0000_0003, 16'd62);
  start_test("deferred_end");
  reset_dut();
  forget_time = 16'd5000;

  // Undo after the good end: the retry of the good copy gets the waiting ports
  run(make_req(DUP_HDR, k1, bit_of(1) | other_ring), r);
  check(r.rsp.grant == (bit_of(1) | other_ring), "first copy cut through");
  run(make_req(DUP_HDR, k1, bit_of(0) | other_ring), r);
  check(r.rsp.grant == bit_of(0) && r.rsp.defer == other_ring, "second copy deferred");
  run(make_req(DUP_END, k1, other_ring | bit_of(HOST_PORT), bit_of(0), 1), r);
  check(r.rsp.grant == bit_of(HOST_PORT) && r.rsp.defer == other_ring,
        "good end does not report the ports still provisional");
  run(make_req(DUP_UNDO, k1, '0, bit_of(1) | other_ring), r);
  check(r.rsp.hit, "undo finds the entry");
  run(make_req(DUP_END, k1, other_ring), r);
  check(r.rsp.grant == other_ring && r.rsp.defer == 0, "retry after the undo refused");
  run(make_req(DUP_HDR, k1, other_ring), r);
  check(r.rsp.grant == 0 && r.rsp.defer == 0, "ports not firm after the retry");

  // The first copy ends good instead: the retry gets nothing
  run(make_req(DUP_HDR, k2, bit_of(1) | other_ring), r);
  run(make_req(DUP_HDR, k2, bit_of(0) | other_ring), r);
  run(make_req(DUP_END, k2, other_ring | bit_of(HOST_PORT), bit_of(0), 1), r);
  check(r.rsp.defer == other_ring, "good end does not defer");
  run(make_req(DUP_END, k2, bit_of(HOST_PORT), bit_of(1) | other_ring, 0), r);
  check(r.rsp.grant == 0 && r.rsp.defer == 0, "second good end granted a port");
  run(make_req(DUP_END, k2, other_ring), r);
  check(r.rsp.grant == 0 && r.rsp.defer == 0, "retry granted ports the first copy holds");

  // A retry before the undo defers again, the next one after it is granted
  void'(post(make_req(DUP_HDR, k3, bit_of(1) | other_ring)));
  void'(post(make_req(DUP_HDR, k3, bit_of(0) | other_ring)));
  void'(post(make_req(DUP_END, k3, other_ring | bit_of(HOST_PORT), bit_of(0), 1)));
  run(make_req(DUP_END, k3, other_ring), r);
  check(r.rsp.grant == 0 && r.rsp.defer == other_ring, "early retry not deferred");
  void'(post(make_req(DUP_UNDO, k3, '0, bit_of(1) | other_ring)));
  run(make_req(DUP_END, k3, other_ring), r);
  check(r.rsp.grant == other_ring && r.rsp.defer == 0, "retry after the undo refused");
  end_test();
endtask

// A header request that names its arrival port marks that port provisional when it is clear.
// The mark is reported in the grant, confirmed by the good end and undone by an errored end.
task automatic test_header_mark();
  rx_item_t r;
  port_mask_t other_ring = bit_of(2) | bit_of(3);
  dup_key_t k1 = make_key(48'h1100_0000_0001, 16'd70);
  dup_key_t k2 = make_key(48'h1100_0000_0002, 16'd71);
  dup_key_t k3 = make_key(48'h1100_0000_0003, 16'd72);
  start_test("header_mark");
  reset_dut();
  forget_time = 16'd5000;

  // First copy on port 0 marks it, a return on port 3 is deferred for it
  run(make_req(DUP_HDR, k1, bit_of(1) | other_ring, '0, 0), r);
  check(!r.rsp.hit && r.rsp.grant == (bit_of(0) | bit_of(1) | other_ring) && r.rsp.defer == 0,
        "first copy's mark not granted");
  run(make_req(DUP_HDR, k1, bit_of(0) | bit_of(1) | bit_of(2), '0, 3), r);
  check(r.rsp.grant == 0 && r.rsp.defer == (bit_of(0) | bit_of(1) | bit_of(2)),
        "return not deferred for the marked port");
  run(make_req(DUP_END, k1, bit_of(HOST_PORT), bit_of(0) | bit_of(1) | other_ring, 0), r);
  check(r.rsp.grant == bit_of(HOST_PORT), "first copy's good end");
  run(make_req(DUP_END, k1, bit_of(0) | bit_of(1) | bit_of(2), '0, 3), r);
  check(r.rsp.grant == 0 && r.rsp.defer == 0, "return granted a port after a good first copy");

  // The first copy ends errored: its mark becomes sent-errored and the good copy is granted
  run(make_req(DUP_HDR, k2, '0, '0, 0), r);
  check(r.rsp.grant == bit_of(0), "mark without candidates not granted");
  run(make_req(DUP_HDR, k2, bit_of(0), '0, 1), r);
  check(r.rsp.grant == bit_of(1) && r.rsp.defer == bit_of(0), "second copy not held for port 0");
  run(make_req(DUP_UNDO, k2, '0, bit_of(0)), r);
  run(make_req(DUP_END, k2, bit_of(0) | bit_of(HOST_PORT), bit_of(1), 1), r);
  check(r.rsp.grant == (bit_of(0) | bit_of(HOST_PORT)), "good copy refused after the errored one");

  // A port that is not clear is left as it is
  run(make_req(DUP_HDR, k3, bit_of(1), '0, 0), r);
  run(make_req(DUP_HDR, k3, '0, '0, 1), r);
  check(r.rsp.grant == 0 && r.rsp.defer == 0, "mark of a provisional port granted");
  run(make_req(DUP_END, k3, bit_of(HOST_PORT), bit_of(0) | bit_of(1), 0), r);
  run(make_req(DUP_HDR, k3, bit_of(1), '0, 2), r);
  check(r.rsp.grant == bit_of(2) && r.rsp.defer == 0, "port 1 not firm after the first good end");
  end_test();
endtask
