// Unit test of the proxy node table: learning, lookup at the record rate, clearing, ageing and access.
`timescale 1ns / 1ps

module tb;
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;

  localparam int TickW = 6;  // short ticks, so ageing runs in a few thousand cycles
  localparam int Entries = 128;
  localparam int Sets = 32;
  localparam int Ways = 4;
  localparam int RandomCycles = 30000;
  localparam int FullRateCycles = 3000;
  localparam int Slots = 4;  // one record and one learn every four cycles
  localparam int LearnDepth = 4;
  localparam int PoolSize = 96;
  localparam int HotSets = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1.25 clk = ~clk;

  // DUT
  logic        in_valid;
  logic        in_ready;
  rec_t        in_rec;
  logic        out_valid;
  logic        out_ready;
  rec_t        out_rec;
  logic        learn_valid;
  logic        learn_pair;
  logic [47:0] learn_addr;
  mode_e       mode        [NUM_GMII];
  logic        busy;

  rsp_proxy_if acc ();

  rsp_fwd_proxy #(
      .TICK_W(TickW)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_rec     (in_rec),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_rec    (out_rec),
      .learn_valid(learn_valid),
      .learn_pair (learn_pair),
      .learn_addr (learn_addr),
      .mode       (mode),
      .acc        (acc),
      .busy       (busy)
  );

  rsp_unit_watchdog #(
      .CYCLES(400_000)
  ) u_watchdog (
      .clk(clk)
  );

  int passed = 0;
  int failed = 0;

  function automatic void fail(string what);
    failed++;
    if (failed <= 20) $display("FAIL %s", what);
  endfunction

  // REFERENCE TABLE
  // Written from the rules of the proxy node table in the interface specification.
  typedef struct {
    bit          valid;
    bit          pair;
    logic [47:0] addr;
    int          stamp;      // tick of the last learn
  } entry_t;

  entry_t      table_ref       [Entries];
  int          edges = 0;      // clock edges with reset released
  int          ref_miss = 0;
  int          ref_overflow = 0;
  int          got_miss = 0;
  int          got_overflow = 0;

  // Learns wait in order, one read in every learn slot (cycle 0 mod 4 after
  // reset) and written at the end of the next cycle. A learn whose pair or the
  // whole table is cleared while it waits is lost.
  typedef struct {
    bit          pair;
    logic [47:0] addr;
    bit          lost;
  } learn_t;

  learn_t      learn_queue[$];
  learn_t      learn_read;
  bit          learn_pend = 0;
  mode_e       mode_prev       [NUM_GMII];
  int          view_now;       // tick seen by the view register at the last edge

  // The scrubber reads set n mod 32 in the scrub slot of round n, compares the ages in the
  // next learn slot against the tick of the cycle after, and removes in the slot after that.
  int          scrub_set = 0;
  int          scrub_stamp     [Ways];
  bit          scrub_expired   [Ways];

  function automatic int set_of(logic [47:0] addr);
    int result;
    result = 0;
    for (int i = 0; i < 5; i++) begin
      bit folded;
      folded = 0;
      for (int j = i; j < 48; j += 5) folded ^= addr[j];
      if (folded) result |= 1 << i;
    end
    return result;
  endfunction

  function automatic int now_tick();
    return (edges >> TickW) % (1 << PROXY_AGE_W);
  endfunction

  // STIMULUS HELPERS
  logic [47:0] pool[PoolSize];

  function automatic logic [47:0] in_set(logic [47:0] addr, int set);
    int diff;
    diff = set_of(addr) ^ set;
    return addr ^ 48'(diff);  // bits 4:0 feed hash bits 4:0 directly
  endfunction

  function automatic rec_t random_rec();
    rec_t rec;
    logic [$bits(rec_t)+31:0] bits;
    for (int i = 0; i < $bits(rec_t); i += 32) bits[i+:32] = $urandom;
    rec = rec_t'(bits[$bits(rec_t)-1:0]);
    rec.hdr.port = port_t'($urandom_range(0, NUM_PORTS - 1));
    rec.fin.port = rec.hdr.port;
    rec.last = $urandom_range(0, 4) == 0;
    rec.hdr.src = ($urandom_range(0, 3) != 0) ? pool[$urandom_range(0, PoolSize-1)] :
        {$urandom, 16'($urandom)};
    rec.hdr.dst = ($urandom_range(0, 3) != 0) ? pool[$urandom_range(0, PoolSize-1)] :
        {$urandom, 16'($urandom)};
    return rec;
  endfunction

  // IN-FLIGHT RECORDS
  typedef struct {
    rec_t rec;
    bit   src_hit_seen;
    bit   src_miss_seen;
    bit   dst_hit_seen;
    bit   dst_miss_seen;
  } flight_t;

  flight_t flight[$];
  int exact_checks = 0;
  int loose_checks = 0;
  int definite_hits = 0;
  int definite_misses = 0;

  function automatic bit look(input logic [47:0] addr, input bit pair);
    int set;
    set = set_of(addr);
    for (int w = 0; w < Ways; w++) begin
      int e;
      e = w * Sets + set;
      if (table_ref[e].valid && table_ref[e].pair == pair && table_ref[e].addr == addr) return 1;
    end
    return 0;
  endfunction

  function automatic flight_t observed(flight_t item);
    bit pair;
    pair = pair_of(item.rec.last ? item.rec.fin.port : item.rec.hdr.port);
    if (look(item.rec.hdr.src, pair)) item.src_hit_seen = 1;
    else item.src_miss_seen = 1;
    if (look(item.rec.hdr.dst, pair)) item.dst_hit_seen = 1;
    else item.dst_miss_seen = 1;
    return item;
  endfunction

  function automatic void check_bit(string name, bit got, bit hit_seen, bit miss_seen, bit last);
    if (last) begin
      if (got !== 1'b0) fail($sformatf("%s set on an end record", name));
      else passed++;
      return;
    end
    if (hit_seen && miss_seen) begin
      loose_checks++;
      passed++;
    end else if (got !== hit_seen) begin
      fail($sformatf("%s got %0b want %0b", name, got, hit_seen));
    end else begin
      exact_checks++;
      passed++;
      if (hit_seen) definite_hits++;
      else definite_misses++;
    end
  endfunction

  function automatic void check_out(rec_t got);
    flight_t want;
    rec_t got_plain;
    rec_t want_plain;
    if (flight.size() == 0) begin
      fail("record out of an empty pipeline");
      return;
    end
    want = flight.pop_front();
    got_plain = got;
    want_plain = want.rec;
    got_plain.proxy_src = 1'b0;
    got_plain.proxy_dst = 1'b0;
    want_plain.proxy_src = 1'b0;
    want_plain.proxy_dst = 1'b0;
    if (got_plain !== want_plain) fail("record changed or out of order");
    check_bit("proxy_src", got.proxy_src, want.src_hit_seen, want.src_miss_seen, want.rec.last);
    check_bit("proxy_dst", got.proxy_dst, want.dst_hit_seen, want.dst_miss_seen, want.rec.last);
  endfunction

  // REFERENCE UPDATE AT EVERY EDGE
  always @(posedge clk) begin
    if (rst_n) begin
      bit [NUM_PAIRS-1:0] pair_clear;
      bit write;
      int target;
      int now;

      now = now_tick();
      view_now = now;

      // Outputs leave first; they saw the states before this edge.
      if (out_valid && out_ready) check_out(out_rec);
      if (acc.learn_miss) got_miss++;
      if (acc.overflow) got_overflow++;

      // Clears of this cycle
      pair_clear = acc.clear_pair;
      for (int p = 0; p < NUM_GMII; p++) begin
        if (mode[p] != mode_prev[p]) pair_clear[pair_of(port_t'(p))] = 1;
        mode_prev[p] = mode[p];
      end

      // Learn read in the learn slot, decided on the states before this edge
      write = 0;
      target = -1;
      if (learn_pend && edges % Slots == 1) begin
        int set;
        int free;
        set  = set_of(learn_read.addr);
        free = -1;
        for (int w = Ways - 1; w >= 0; w--) begin
          int e;
          e = w * Sets + set;
          if (table_ref[e].valid && table_ref[e].pair == learn_read.pair &&
              table_ref[e].addr == learn_read.addr) begin
            target = e;
          end
          if (!table_ref[e].valid) free = e;
        end
        if (target < 0) begin
          ref_miss++;
          if (free < 0) ref_overflow++;
          else target = free;
        end
        write = target >= 0;
      end

      for (int e = 0; e < Entries; e++) begin
        if (acc.clear_all || (acc.clear_entry && acc.index == 7'(e))) begin
          table_ref[e].valid = 0;
        end else if (write && e == target) begin
          table_ref[e].valid = !learn_read.lost && !pair_clear[learn_read.pair];
          table_ref[e].pair = learn_read.pair;
          table_ref[e].addr = learn_read.addr;
          table_ref[e].stamp = now;
        end else if (table_ref[e].valid && pair_clear[table_ref[e].pair]) begin
          table_ref[e].valid = 0;
        end else if (edges % Slots == 1 && e % Sets == scrub_set && scrub_expired[e / Sets]) begin
          table_ref[e].valid = 0;
        end
      end

      // Scrubber: read, decide, remove
      if (edges % Slots == 3) begin
        scrub_set = (edges / Slots) % Sets;
        for (int w = 0; w < Ways; w++) scrub_stamp[w] = table_ref[w * Sets + scrub_set].stamp;
      end
      if (edges % Slots == 0) begin
        for (int w = 0; w < Ways; w++) begin
          int age;
          age = (((edges + 1) >> TickW) - scrub_stamp[w]) % (1 << PROXY_AGE_W);
          if (age < 0) age += 1 << PROXY_AGE_W;
          scrub_expired[w] = acc.forget != 0 && age >= int'(acc.forget);
        end
      end

      if (edges % Slots == 1) learn_pend = 0;
      foreach (learn_queue[i]) begin
        if (acc.clear_all || pair_clear[learn_queue[i].pair]) learn_queue[i].lost = 1;
      end
      if (edges % Slots == 0 && learn_queue.size() != 0) begin
        learn_read = learn_queue.pop_front();
        learn_pend = 1;
      end
      if (learn_valid) begin
        learn_t item;
        item.pair = learn_pair;
        item.addr = learn_addr;
        item.lost = acc.clear_all || pair_clear[learn_pair];
        learn_queue.push_back(item);
      end
      edges++;

      if (in_valid && in_ready) begin
        flight_t item;
        item.rec = in_rec;
        item.src_hit_seen = 0;
        item.src_miss_seen = 0;
        item.dst_hit_seen = 0;
        item.dst_miss_seen = 0;
        flight.push_back(item);
      end
      for (int i = 0; i < flight.size(); i++) flight[i] = observed(flight[i]);
    end
  end

  // DRIVERS
  task automatic idle_inputs();
    in_valid = 0;
    in_rec = '0;
    out_ready = 1;
    learn_valid = 0;
    learn_pair = 0;
    learn_addr = '0;
    acc.clear_all = 0;
    acc.clear_pair = '0;
    acc.clear_entry = 0;
    acc.walk_index = '0;
  endtask

  task automatic drive_random(int learn_pct, int clear_per_mille, bit full_rate);
    in_valid = full_rate || $urandom_range(0, 9) != 0;
    in_rec = random_rec();
    out_ready = full_rate || $urandom_range(0, 3) != 0;
    learn_valid = $urandom_range(0, 99) < learn_pct && learn_room();
    learn_pair = $urandom_range(0, 1);
    learn_addr = pool[$urandom_range(0, PoolSize-1)];
    acc.clear_all = $urandom_range(0, 9999) < clear_per_mille;
    acc.clear_pair[0] = $urandom_range(0, 999) < clear_per_mille;
    acc.clear_pair[1] = $urandom_range(0, 999) < clear_per_mille;
    acc.clear_entry = $urandom_range(0, 999) < clear_per_mille;
    acc.index = 7'($urandom);
    if ($urandom_range(0, 999) < clear_per_mille) begin
      mode[$urandom_range(0, NUM_GMII - 1)] = mode_e'($urandom_range(0, 4));
    end
  endtask

  // The forwarding unit never gives a learn while the queue is full.
  function automatic bit learn_room();
    return learn_queue.size() < LearnDepth - 1;
  endfunction

  task automatic drain();
    in_valid = 0;
    out_ready = 1;
    learn_valid = 0;
    acc.clear_all = 0;
    acc.clear_pair = '0;
    acc.clear_entry = 0;
    repeat (LearnDepth * Slots + 2 * Slots) @(negedge clk);
  endtask

  // Every entry through the register view, against the reference.
  task automatic walk_view(string phase);
    int mismatches;
    mismatches = 0;
    for (int e = 0; e < Entries; e++) begin
      proxy_view_t want;
      acc.index = 7'(e);
      repeat (2) @(negedge clk);
      want = '0;
      if (table_ref[e].valid) begin
        want.valid = 1;
        want.pair = table_ref[e].pair;
        want.addr = table_ref[e].addr;
        want.age = PROXY_AGE_W'(view_now - table_ref[e].stamp);
      end
      if (acc.view !== want) begin
        mismatches++;
        fail($sformatf("%s: entry %0d view %h want %h", phase, e, acc.view, want));
      end else begin
        passed++;
      end
    end
    $display("%s: %0d entries viewed, %0d wrong", phase, Entries, mismatches);
  endtask

  // Every entry through the supervision walk port, one index per cycle. The
  // entry presented before an edge shows after it.
  task automatic walk_port(string phase);
    int mismatches;
    mismatches = 0;
    for (int e = 0; e < Entries; e++) begin
      bit want_valid;
      acc.walk_index = 7'(e);
      @(negedge clk);
      want_valid = table_ref[e].valid;
      if (acc.walk_valid !== want_valid ||
          (want_valid && (acc.walk_pair !== table_ref[e].pair ||
                          acc.walk_addr !== table_ref[e].addr))) begin
        mismatches++;
        fail($sformatf("%s: walk of entry %0d shows %0b %0b %h", phase, e, acc.walk_valid,
                       acc.walk_pair, acc.walk_addr));
      end else begin
        passed++;
      end
    end
    $display("%s: %0d entries walked, %0d wrong", phase, Entries, mismatches);
  endtask

  // One header record through the pipeline with the sink always ready
  task automatic lookup_one(input rec_t rec, output rec_t got);
    bit taken;
    in_rec = rec;
    in_valid = 1;
    out_ready = 1;
    do begin
      #0.5;
      taken = in_ready;
      @(negedge clk);
    end while (!taken);
    in_valid = 0;
    while (!out_valid) @(negedge clk);
    got = out_rec;
    @(negedge clk);
  endtask

  // Interlink records look up the pair of their interlink, port 4 for pair 0 and 5 for pair 1
  task automatic directed_interlink();
    logic [47:0] node_a;
    logic [47:0] node_b;
    node_a = 48'h0015_4E00_0A21;
    node_b = 48'h0015_4E00_0A22;
    for (int i = 0; i < 2; i++) begin
      while (!learn_room()) @(negedge clk);
      learn_valid = 1;
      learn_pair = 0;
      learn_addr = i == 0 ? node_a : node_b;
      @(negedge clk);
      learn_valid = 0;
    end
    drain();
    for (int step = 0; step < 3; step++) begin
      rec_t rec;
      rec_t got;
      bit want;
      if (step == 2) begin
        acc.clear_pair = 2'b01;
        @(negedge clk);
        acc.clear_pair = '0;
        @(negedge clk);
      end
      rec = random_rec();
      rec.last = 0;
      rec.hdr.port = port_t'(step == 1 ? 5 : 4);
      rec.hdr.src = node_a;
      rec.hdr.dst = node_b;
      want = step == 0;
      lookup_one(rec, got);
      if (got.proxy_src !== want || got.proxy_dst !== want) begin
        fail($sformatf("interlink record on port %0d step %0d: hits %0b %0b, want %0b", rec.hdr.port,
                       step, got.proxy_src, got.proxy_dst, want));
      end else begin
        passed++;
      end
    end
    $display("interlink lookups: 3 directed records checked");
  endtask

  function automatic int live_count();
    int count;
    count = 0;
    for (int e = 0; e < Entries; e++) if (table_ref[e].valid) count++;
    return count;
  endfunction

  // TEST
  initial begin
    int takes;
    for (int e = 0; e < Entries; e++) begin
      table_ref[e].valid = 0;
      table_ref[e].pair = 0;
      table_ref[e].addr = '0;
      table_ref[e].stamp = 0;
    end
    for (int p = 0; p < NUM_GMII; p++) begin
      mode[p] = MODE_HSR;
      mode_prev[p] = MODE_HSR;
    end

    // Most of the pool falls into a few sets, so those sets overflow.
    for (int i = 0; i < PoolSize; i++) begin
      pool[i] = {$urandom, 16'($urandom)};
      if (i < PoolSize * 2 / 3) pool[i] = in_set(pool[i], i % HotSets);
    end

    idle_inputs();
    acc.forget = '0;
    acc.index = '0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    for (int p = 0; p < NUM_GMII; p++) mode[p] = MODE_HSR_SAN;

    // Learning, lookups, clears and mode changes at random
    for (int i = 0; i < RandomCycles; i++) begin
      drive_random(25, (i % 5000 < 4000) ? 0 : 3, 0);
      @(negedge clk);
    end
    drain();
    $display("random: %0d lookups exact, %0d open, %0d live entries, %0d learn misses",
             exact_checks, loose_checks, live_count(), ref_miss);
    walk_view("after random traffic");
    walk_port("after random traffic");

    // Record rate: one record taken every four cycles while the sink is ready
    takes = 0;
    for (int i = 0; i < FullRateCycles; i++) begin
      drive_random(10, 0, 1);
      #0.5;
      if (in_ready) takes++;
      @(negedge clk);
    end
    drain();
    if (takes != FullRateCycles / Slots) begin
      fail($sformatf("record rate: %0d records taken in %0d cycles", takes, FullRateCycles));
    end else begin
      passed++;
    end
    $display("record rate: %0d records in %0d cycles", takes, FullRateCycles);

    // Register clears
    for (int i = 0; i < 8; i++) begin
      acc.index = 7'($urandom);
      acc.clear_entry = 1;
      @(negedge clk);
      acc.clear_entry = 0;
      @(negedge clk);
    end
    walk_view("after entry clears");
    walk_port("after entry clears");
    acc.clear_pair = 2'b01;
    @(negedge clk);
    acc.clear_pair = '0;
    @(negedge clk);
    walk_view("after clearing pair 0");
    walk_port("after clearing pair 0");
    for (int e = 0; e < Entries; e++) begin
      if (table_ref[e].valid && !table_ref[e].pair) fail("pair 0 entry left in the reference");
    end

    // Refill, then a commit that changes the mode of port 5 clears pair 1
    for (int i = 0; i < 2000; i++) begin
      drive_random(30, 0, 0);
      @(negedge clk);
    end
    drain();
    mode[5] = MODE_HSR;
    @(negedge clk);
    drain();
    walk_view("after a mode change of port 5");
    walk_port("after a mode change of port 5");
    acc.clear_all = 1;
    @(negedge clk);
    acc.clear_all = 0;
    walk_view("after clearing all");
    walk_port("after clearing all");
    if (live_count() != 0) fail("entries left after clearing all");

    // Ageing: a forget time of 3 ticks, some addresses refreshed all along
    for (int p = 0; p < NUM_GMII; p++) mode[p] = MODE_HSR_PRP;
    drain();
    acc.forget = 16'd3;
    for (int i = 0; i < 40; i++) begin
      learn_valid = 0;
      while (!learn_room()) @(negedge clk);
      learn_valid = 1;
      learn_pair = i[0];
      learn_addr = pool[PoolSize - 1 - i];
      @(negedge clk);
    end
    learn_valid = 0;
    exact_checks = 0;
    definite_hits = 0;
    definite_misses = 0;
    for (int i = 0; i < 12 * (1 << TickW); i++) begin
      in_valid = 1;
      out_ready = $urandom_range(0, 3) != 0;
      in_rec = random_rec();
      in_rec.last = 0;
      in_rec.hdr.src = pool[PoolSize - 1 - $urandom_range(0, 39)];
      in_rec.hdr.port = port_t'($urandom_range(0, 1) ? 0 : 2);
      learn_valid = i % 50 == 0;
      learn_pair = 0;
      learn_addr = pool[PoolSize - 2];  // refreshed, never ages out
      @(negedge clk);
    end
    drain();
    acc.forget = '0;  // the refreshed entry stays while the view is walked
    $display("ageing: %0d hits and %0d misses checked exactly", definite_hits, definite_misses);
    if (definite_hits == 0 || definite_misses == 0) fail("ageing saw no hit or no miss");
    walk_view("after ageing");
    walk_port("after ageing");
    if (live_count() != 1) fail($sformatf("%0d entries outlived ageing, want 1", live_count()));

    // Unicast between two proxy nodes of pair 0 seen on the interlinks, then after a pair clear
    directed_interlink();

    // Counters
    if (got_miss != ref_miss || got_overflow != ref_overflow) begin
      fail($sformatf("learn misses %0d overflows %0d, want %0d and %0d", got_miss, got_overflow,
                     ref_miss, ref_overflow));
    end else begin
      passed++;
    end
    if (ref_overflow == 0) fail("no overflow was provoked");
    if (flight.size() != 0) fail("records left in the pipeline");
    $display("learn misses %0d, overflows %0d", ref_miss, ref_overflow);
    $display("proxy: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "proxy unit test failed");
    $finish;
  end

endmodule
