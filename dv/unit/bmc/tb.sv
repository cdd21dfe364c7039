// Unit testbench of the best-master unit.
`timescale 1ns / 1ps

module tb;
  import rsp_pkg::*;

  localparam int TickCycles = 100;
  localparam int QualTicks = 20;
  localparam int TimeoutTicks = 12;
  localparam int HoldoffTicks = 16;
  localparam int BucketSize = 4;
  localparam int BucketTicks = 1;
  localparam int IntervalTicks = 4;
  localparam int MaxSources = 16;
  localparam logic [63:0] OwnId = 64'h00AA_BBFF_FECC_DD00;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  rsp_ptp_if ptp[NUM_GMII] ();

  bmc_cfg_t                       cfg;
  ptp_port_state_e                state      [NUM_GMII];
  logic            [NUM_GMII-1:0] slave_ports;
  logic            [        63:0] gm_id;
  logic                           grandmaster;
  bmc_evt_t                       evt;

  rsp_bmc u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .clock_id   (OwnId),
      .ptp_i      (ptp),
      .state      (state),
      .slave_ports(slave_ports),
      .gm_id      (gm_id),
      .grandmaster(grandmaster),
      .evt        (evt)
  );

  rsp_unit_watchdog #(.CYCLES(3_000_000)) u_watchdog (.clk(clk));

  // ANNOUNCE SOURCES
  typedef struct {
    bit          active;
    int          ports;     // bit mask
    int          interval;  // ticks
    logic [7:0]  priority1;
    logic [7:0]  clock_class;
    logic [63:0] gm;
    logic [15:0] steps;
    logic [79:0] sender;
    bit          churn;     // new identity and priority1 per Announce
    int          serial;
  } source_t;

  source_t source[MaxSources];
  int      queued[MaxSources];  // Announces queued, one per port

  logic     [NUM_GMII-1:0] drv_valid;
  ptp_rec_t                drv_rec  [NUM_GMII];
  ptp_rec_t                port_queue[NUM_GMII][$];

  for (genvar port = 0; port < NUM_GMII; port++) begin : g_drv
    assign ptp[port].valid = drv_valid[port];
    assign ptp[port].rec   = drv_rec[port];
    assign ptp[port].ready = 1'b1;
  end

  function automatic ptp_rec_t announce(int index, int port);
    ptp_rec_t rec;
    rec = '0;
    rec.port = port_t'(port);
    rec.msg_type = PTP_ANNOUNCE;
    rec.domain = 8'd0;
    rec.src_port_id = source[index].sender;
    rec.announce.priority1 = source[index].priority1;
    rec.announce.clock_class = source[index].clock_class;
    rec.announce.clock_accuracy = 8'h21;
    rec.announce.clock_variance = 16'h4E5D;
    rec.announce.priority2 = 8'd128;
    rec.announce.gm_identity = source[index].gm;
    rec.announce.steps_removed = source[index].steps;
    return rec;
  endfunction

  longint cycle = 0;
  longint now_tick = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      if ((cycle + 1) % TickCycles == 0) now_tick <= now_tick + 1;
    end
  end

  // Every tick, each source whose interval has come queues one Announce per port.
  always @(posedge clk) begin
    if (rst_n && ((cycle + 1) % TickCycles == 0)) begin
      for (int index = 0; index < MaxSources; index++) begin
        if (source[index].active && ((now_tick + index) % source[index].interval == 0)) begin
          if (source[index].churn) begin
            source[index].serial++;
            source[index].priority1 = 8'(50 + (source[index].serial * 7 + index) % 100);
            source[index].gm = {source[index].gm[63:16], 16'(source[index].serial)};
            source[index].sender = {source[index].gm, 16'd1};
          end
          for (int port = 0; port < NUM_GMII; port++) begin
            if (source[index].ports[port]) begin
              port_queue[port].push_back(announce(index, port));
              queued[index]++;
            end
          end
        end
      end
    end
  end

  // The model takes a record once the unit's event shows whether the rate limit dropped it.
  bit modelled = 1;

  bit     sent_valid[NUM_GMII];
  longint sent_tick [NUM_GMII];

  always @(negedge clk) begin
    for (int port = 0; port < NUM_GMII; port++) begin
      if (sent_valid[port] && modelled) begin
        model_result(port, drv_rec[port], sent_tick[port], evt.rate_drop[port]);
      end
      sent_valid[port] = 1'b0;
      if (port_queue[port].size() != 0) begin
        drv_rec[port] = port_queue[port].pop_front();
        drv_valid[port] = 1'b1;
        sent_valid[port] = cfg.enable && cfg.ports[port];
        sent_tick[port] = now_tick;
      end else begin
        drv_valid[port] = 1'b0;
      end
    end
  end

  // NEW-SENDER FEED
  // While feeding is set, port 0 gets an Announce of a sender never heard before in every cycle.
  bit feeding = 0;
  int fed = 0;

  function automatic ptp_rec_t rate_announce(logic [63:0] id, int priority1);
    ptp_rec_t rec;
    rec = '0;
    rec.msg_type = PTP_ANNOUNCE;
    rec.src_port_id = {id, 16'd1};
    rec.announce.priority1 = 8'(priority1);
    rec.announce.clock_class = 8'd6;
    rec.announce.clock_accuracy = 8'h21;
    rec.announce.clock_variance = 16'h4E5D;
    rec.announce.priority2 = 8'd128;
    rec.announce.gm_identity = id;
    rec.announce.steps_removed = 16'd1;
    return rec;
  endfunction

  always @(negedge clk) begin
    while (feeding && port_queue[0].size() < 2) begin
      port_queue[0].push_back(rate_announce({32'hDDDD_DDFF, 32'(fed)}, 200));
      fed++;
    end
  end

  // REFERENCE MODEL
  typedef logic [210:0] key_t;

  typedef struct {
    bit         valid;
    key_t       key;
    logic [79:0] sender;
    int         count;
    longint     heard;
  } entry_t;

  entry_t table_model[NUM_GMII][2];
  int passed = 0;
  int failed = 0;
  int rate_drops = 0;
  int changes[NUM_GMII];
  longint last_change[NUM_GMII];
  bit holdoff_kept = 1;

  function automatic key_t key_of(ptp_rec_t rec);
    return {rec.announce.priority1, rec.announce.clock_class, rec.announce.clock_accuracy,
            rec.announce.clock_variance, rec.announce.priority2, rec.announce.gm_identity,
            rec.announce.steps_removed, rec.src_port_id, rec.port};
  endfunction

  // RATE LIMIT MODEL
  // A record from a sender in the port's table, or one that ranks above every entry, must never
  // be dropped. The margins of a tick keep entries near their timeout out of either rule.
  int exempt_seen = 0;
  int exempt_dropped = 0;
  int metered_taken[NUM_GMII];
  int drops_port[NUM_GMII];

  function automatic void model_result(int port, ptp_rec_t rec, longint heard, bit dropped);
    key_t key;
    bit known;
    bit leads;
    if (rec.src_port_id[79:16] == OwnId) return;
    key = key_of(rec);
    known = 0;
    leads = 1;
    for (int slot = 0; slot < 2; slot++) begin
      entry_t entry;
      entry = table_model[port][slot];
      if (entry.valid && heard - entry.heard < TimeoutTicks
          && entry.sender == rec.src_port_id) begin
        known = 1;
      end
      if (entry.valid && heard - entry.heard <= TimeoutTicks + 2 && !(key < entry.key)) leads = 0;
    end
    if (known || leads) exempt_seen++;
    if (dropped) begin
      drops_port[port]++;
      if (known || leads) begin
        exempt_dropped++;
        $display("dropped %s Announce of %h on port %0d (tick %0d)",
                 known ? "a known" : "a leading", rec.src_port_id, port, heard);
      end
      return;
    end
    if (!known && !leads) metered_taken[port]++;
    model_take(port, rec, heard);
  endfunction

  function automatic void model_take(int port, ptp_rec_t rec, longint heard);
    key_t key;
    int target;
    key = key_of(rec);
    for (int slot = 0; slot < 2; slot++) begin
      if (heard - table_model[port][slot].heard > TimeoutTicks) table_model[port][slot].valid = 0;
    end
    target = -1;
    for (int slot = 0; slot < 2; slot++) begin
      if (target < 0 && table_model[port][slot].valid
          && table_model[port][slot].sender == rec.src_port_id) begin
        target = slot;
      end
    end
    if (target >= 0) begin
      if (heard - table_model[port][target].heard <= QualTicks) begin
        table_model[port][target].count = (table_model[port][target].count == 3)
            ? 3 : table_model[port][target].count + 1;
      end else begin
        table_model[port][target].count = 1;
      end
    end else begin
      if (!table_model[port][0].valid) target = 0;
      else if (!table_model[port][1].valid) target = 1;
      else if (table_model[port][1].key < table_model[port][0].key) begin
        if (key < table_model[port][0].key) target = 0;
      end else if (key < table_model[port][1].key) target = 1;
      if (target < 0) return;
      table_model[port][target].count = 1;
    end
    table_model[port][target].valid = 1;
    table_model[port][target].key = key;
    table_model[port][target].sender = rec.src_port_id;
    table_model[port][target].heard = heard;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s (tick %0d)", what, now_tick);
    end
  endtask

  // The state every port must settle in, from the model's table.
  task automatic check_settled(string what, bit slave_only = 0);
    bit found;
    key_t best;
    logic [111:0] own;
    ptp_port_state_e want[NUM_GMII];
    int best_port;
    logic [NUM_GMII-1:0] marked;
    found = 0;
    for (int port = 0; port < NUM_GMII; port++) begin
      for (int slot = 0; slot < 2; slot++) begin
        entry_t entry;
        entry = table_model[port][slot];
        if (entry.valid && now_tick - entry.heard > TimeoutTicks) table_model[port][slot].valid = 0;
        if (entry.valid && entry.count >= 2 && now_tick - entry.heard <= TimeoutTicks
            && (!found || entry.key < best)) begin
          best = entry.key;
          found = 1;
        end
      end
    end
    marked = '0;
    for (int port = 0; port < NUM_GMII; port++) begin
      for (int slot = 0; slot < 2; slot++) begin
        entry_t entry;
        entry = table_model[port][slot];
        if (found && entry.valid && entry.count >= 2 && now_tick - entry.heard <= TimeoutTicks
            && entry.key[162:99] == best[162:99]) begin
          marked[port] = 1;
        end
      end
    end
    own = {cfg.priority1, cfg.clock_class, cfg.clock_accuracy, cfg.variance, cfg.priority2,
           OwnId};
    if (found && own < best[210:99]) found = 0;
    best_port = int'(best[2:0]);
    for (int port = 0; port < NUM_GMII; port++) begin
      if (!cfg.ports[port]) want[port] = PS_DISABLED;
      else if (found && (port == best_port || (port < NUM_RING && (port ^ 1) == best_port
                                                && marked[port]))) want[port] = PS_SLAVE;
      else if (found) want[port] = PS_PASSIVE;
      else if (slave_only) want[port] = PS_LISTENING;
      else want[port] = PS_MASTER;
      check(state[port] == want[port], $sformatf("%s: port %0d is %s, expected %s", what, port,
                                                 state[port].name(), want[port].name()));
    end
    check(gm_id == (found ? best[162:99] : (slave_only ? 64'd0 : OwnId)),
          $sformatf("%s: grandmaster %h", what, gm_id));
    check(grandmaster == (!found && !slave_only && cfg.ports != '0),
          $sformatf("%s: grandmaster flag %0d", what, grandmaster));
  endtask

  // Wait for the decision to settle: timeout, claim holdoff and a held-off port change.
  task automatic settle();
    repeat ((TimeoutTicks + 2 * HoldoffTicks + 6) * TickCycles) @(negedge clk);
  endtask

  // STATE CHANGE MONITOR
  always @(posedge clk) begin
    if (rst_n) begin
      if (|evt.rate_drop) rate_drops += $countones(evt.rate_drop);
      for (int port = 0; port < NUM_GMII; port++) begin
        if (evt.changed[port]) begin
          if (changes[port] > 0 && state[port] != PS_DISABLED
              && now_tick - last_change[port] < HoldoffTicks - 1) begin
            holdoff_kept = 0;
            $display("port %0d changed twice within %0d ticks", port, now_tick - last_change[port]);
          end
          changes[port]++;
          last_change[port] = now_tick;
        end
      end
    end
  end

  // Clear the table and buckets with a pause longer than the holdoff, then run again.
  task automatic restart(int size, int ticks);
    cfg.enable = 1'b0;
    cfg.bucket_size = 8'(size);
    cfg.bucket_ticks = BMC_TICK_W'(ticks);
    repeat ((HoldoffTicks + 2) * TickCycles) @(negedge clk);
    for (int port = 0; port < NUM_GMII; port++) begin
      for (int slot = 0; slot < 2; slot++) table_model[port][slot].valid = 0;
    end
    cfg.enable = 1'b1;
  endtask

  function automatic void clear_counts();
    exempt_seen = 0;
    exempt_dropped = 0;
    for (int port = 0; port < NUM_GMII; port++) begin
      metered_taken[port] = 0;
      drops_port[port] = 0;
    end
  endfunction

  function automatic void add_source(int index, int ports, int priority1, logic [63:0] gm,
                                     int steps = 1, int interval = IntervalTicks);
    source[index].active = 1;
    source[index].ports = ports;
    source[index].interval = interval;
    source[index].priority1 = 8'(priority1);
    source[index].clock_class = 8'd6;
    source[index].gm = gm;
    source[index].steps = 16'(steps);
    source[index].sender = {gm, 16'd1};
    source[index].churn = 0;
  endfunction

  task automatic measure_refill(int tick_cycles, int ticks, int intervals);
    longint period;
    longint first;
    longint last;
    int off;
    period = longint'(ticks == 0 ? 1 : ticks) * tick_cycles;
    cfg.tick = BMC_TICK_W'(tick_cycles - 1);
    cfg.bucket_ticks = BMC_TICK_W'(ticks);
    feeding = 1;
    @(posedge clk iff evt.rate_drop[0]);
    repeat (2) @(posedge clk iff evt.taken[0]);
    first = cycle;
    last  = cycle;
    off   = 0;
    repeat (intervals) begin
      @(posedge clk iff evt.taken[0]);
      if (cycle - last != period) off++;
      last = cycle;
    end
    feeding = 0;
    check(off == 0 && last - first == intervals * period, $sformatf(
          "BMC_TICK %0d, TICKS %0d: %0d tokens in %0d cycles, %0d gaps other than %0d cycles",
          tick_cycles - 1, ticks, intervals, last - first, off, period));
    wait (port_queue[0].size() == 0);
  endtask

  // TESTS
  initial begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.ports = 6'b11_1111;
    cfg.priority1 = 8'd200;
    cfg.clock_class = 8'd248;
    cfg.clock_accuracy = 8'hFE;
    cfg.variance = 16'hFFFF;
    cfg.priority2 = 8'd128;
    cfg.tick = BMC_TICK_W'(TickCycles - 1);
    cfg.qual_ticks = BMC_TICK_W'(QualTicks);
    cfg.timeout_ticks = BMC_TICK_W'(TimeoutTicks);
    cfg.holdoff_ticks = BMC_TICK_W'(HoldoffTicks);
    cfg.sweep = 8'd0;
    cfg.bucket_size = 8'(BucketSize);
    cfg.bucket_ticks = BMC_TICK_W'(BucketTicks);
    drv_valid = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // No master heard: this node claims master after the timeout and the holdoff.
    settle();
    check_settled("alone");

    // A grandmaster on both ports of pair 0.
    add_source(0, 6'b00_0011, 100, 64'h1111_11FF_FE11_1111, 2);
    settle();
    check_settled("grandmaster on pair 0");
    check(slave_ports == 6'b00_0011, "both ports of pair 0 are slaves");

    // A better grandmaster on pair 1, the first still heard on pair 0.
    add_source(1, 6'b00_1100, 50, 64'h2222_22FF_FE22_2222, 3);
    settle();
    check_settled("better grandmaster on pair 1");
    check(slave_ports == 6'b00_1100, "pair 1 took over");

    // The better one fails and the first is taken again.
    source[1].active = 0;
    settle();
    check_settled("better grandmaster failed");

    // A grandmaster behind interlink 4 is a slave port alone.
    add_source(2, 6'b01_0000, 20, 64'h3333_33FF_FE33_3333, 1);
    settle();
    check_settled("grandmaster behind an interlink");
    check(slave_ports == 6'b01_0000, "interlink alone is the slave");

    // Every grandmaster fails: the node claims master, not before timeout plus holdoff.
    begin
      longint failed_at;
      source[0].active = 0;
      source[2].active = 0;
      failed_at = now_tick;
      wait (grandmaster);
      check(now_tick - failed_at >= TimeoutTicks + HoldoffTicks,
            $sformatf("master claimed %0d ticks after the last Announce", now_tick - failed_at));
      settle();
      check_settled("all grandmasters failed");
    end

    // Storm: backup masters on every port at far above the bucket rate.
    rate_drops = 0;
    for (int index = 4; index < 12; index++) begin
      add_source(index, 6'b11_1111, 150 + index, {48'h4444_44FF_FE44, 16'(index)}, 1, 1);
    end
    repeat (40 * TickCycles) @(negedge clk);
    check(rate_drops > 0, $sformatf("storm limited, %0d Announces dropped", rate_drops));
    for (int index = 4; index < 12; index++) begin
      source[index].interval = IntervalTicks;
      source[index].active = (index < 6);
    end
    settle();
    settle();
    check_settled("after the storm");

    // A slave-only node never claims master.
    for (int index = 0; index < MaxSources; index++) source[index].active = 0;
    cfg.slave_only = 1'b1;
    settle();
    check_settled("slave only", 1);

    // Ports out of service are disabled at once.
    cfg.slave_only = 1'b0;
    settle();
    cfg.ports = 6'b00_1111;
    repeat (3) @(negedge clk);
    check(state[4] == PS_DISABLED && state[5] == PS_DISABLED, "interlinks disabled at once");
    settle();
    check_settled("ring ports only");

    // A live better master keeps pair 0 through a storm of worse senders of changing identity,
    // with a bucket of two tokens and one more per Announce interval.
    cfg.ports = 6'b11_1111;
    restart(2, IntervalTicks);
    add_source(8, 6'b00_0011, 5, 64'h5555_55FF_FE55_5555, 1);
    settle();
    check_settled("better master before the storm");
    check(slave_ports == 6'b00_0011, "pair 0 follows the better master");
    clear_counts();
    for (int index = 4; index < 8; index++) begin
      add_source(index, 6'b00_0011, 50, {48'h6666_66FF_FE66, 16'(index)}, 1, 1);
      source[index].churn = 1;
    end
    begin
      int lost;
      lost = 0;
      repeat (60) begin
        repeat (TickCycles) @(negedge clk);
        if (slave_ports != 6'b00_0011 || gm_id != source[8].gm) lost++;
      end
      check(lost == 0, $sformatf("pair 0 left the better master in %0d of 60 ticks", lost));
    end
    for (int port = 0; port < 2; port++) begin
      check(drops_port[port] > 0, $sformatf("storm limited on port %0d, %0d dropped", port,
                                            drops_port[port]));
      check(metered_taken[port] <= 2 + 60 / IntervalTicks + 1,
            $sformatf("port %0d took %0d new senders within its bucket", port,
                      metered_taken[port]));
    end

    // A better master first heard in the storm, with the bucket empty, is taken at once.
    add_source(9, 6'b00_0011, 3, 64'h7777_77FF_FE77_7777, 1);
    repeat ((2 * IntervalTicks + 2) * TickCycles) @(negedge clk);
    check(gm_id == source[9].gm && slave_ports == 6'b00_0011,
          $sformatf("better master heard in the storm is followed, grandmaster %h", gm_id));

    // Its priority drops below the first master, and its entry follows at once.
    source[9].priority1 = 8'd60;
    repeat ((IntervalTicks + 2) * TickCycles) @(negedge clk);
    check(gm_id == source[8].gm && slave_ports == 6'b00_0011,
          $sformatf("master of lowered priority left, grandmaster %h", gm_id));

    // Relays of the same dataset rank by sender, the lower one above the first master.
    add_source(10, 6'b00_0011, 5, source[8].gm, 1);
    source[10].sender = {64'h1000_00FF_FE00_0001, 16'd1};
    add_source(11, 6'b00_0011, 5, source[8].gm, 1);
    source[11].sender = {64'h9000_00FF_FE00_0001, 16'd1};
    repeat (5 * IntervalTicks * TickCycles) @(negedge clk);
    check(gm_id == source[8].gm && slave_ports == 6'b00_0011, "relays of the same dataset");
    check(exempt_seen > 0 && exempt_dropped == 0,
          $sformatf("%0d of %0d Announces of known or leading senders dropped in the storm",
                    exempt_dropped, exempt_seen));
    for (int index = 4; index < 8; index++) source[index].active = 0;
    settle();
    check_settled("storm of new senders over");

    // With no tokens at all, the first sender fills the empty table and only better ones follow.
    for (int index = 0; index < MaxSources; index++) source[index].active = 0;
    restart(0, IntervalTicks);
    clear_counts();
    add_source(12, 6'b10_0000, 100, 64'h8888_88FF_FE88_8888, 1);
    repeat (3 * IntervalTicks * TickCycles) @(negedge clk);
    add_source(13, 6'b10_0000, 120, 64'h9999_99FF_FE99_9999, 1);
    add_source(14, 6'b10_0000, 90, 64'hAAAA_AAFF_FEAA_AAAA, 1);
    queued[13] = 0;
    repeat (10 * IntervalTicks * TickCycles) @(negedge clk);
    source[13].active = 0;
    repeat (TickCycles) @(negedge clk);
    check(drops_port[5] == queued[13] && queued[13] > 0,
          $sformatf("%0d of %0d Announces of the worse newcomer dropped", drops_port[5],
                    queued[13]));
    check(exempt_seen > 0 && exempt_dropped == 0,
          $sformatf("%0d of %0d Announces of known or leading senders dropped without tokens",
                    exempt_dropped, exempt_seen));
    settle();
    check_settled("no tokens");
    check(slave_ports == 6'b10_0000 && gm_id == source[14].gm,
          "better newcomer taken without tokens");

    // A smaller bucket size holds every bucket from the cycle after it arrives, here together
    // with an Announce of a new sender while the buckets are full.
    for (int index = 0; index < MaxSources; index++) source[index].active = 0;
    restart(8, 1);
    add_source(0, 6'b11_1111, 60, 64'hBBBB_BBFF_FEBB_0000, 1);
    add_source(1, 6'b11_1111, 61, 64'hBBBB_BBFF_FEBB_0001, 1);
    add_source(15, 6'b11_1111, 150, 64'hCCCC_CCFF_FECC_CCCC, 1);
    source[15].active = 0;
    repeat (20 * TickCycles) @(negedge clk);
    while (port_queue[0].size() != 0) @(negedge clk);
    @(posedge clk);
    for (int port = 0; port < NUM_GMII; port++) port_queue[port].push_back(announce(15, port));
    @(negedge clk);
    cfg.bucket_size = 8'd1;
    begin
      int over;
      over = 0;
      repeat (2 * TickCycles) begin
        @(negedge clk);
        for (int port = 0; port < NUM_GMII; port++) begin
          if (u_dut.tokens[port] > cfg.bucket_size) over++;
        end
      end
      check(over == 0, $sformatf("a bucket held more than its new size %0d times", over));
    end

    // Refill rate. Two better entries that never time out sit in port 0's table, so each
    // Announce of the feed needs a token. Once the bucket is empty every refill is taken in the
    // cycle after it, and two takes must lie exactly max(TICKS, 1) ticks of BMC_TICK + 1 cycles
    // apart. The reset values of BMC_TICK and TICKS are measured one at a time. The model keeps
    // time in the testbench's own ticks, so it is left out here.
    for (int index = 0; index < MaxSources; index++) source[index].active = 0;
    wait (port_queue[0].size() == 0);
    modelled = 0;
    cfg.timeout_ticks = '1;
    restart(4, 1);
    port_queue[0].push_back(rate_announce(64'h1212_12FF_FE12_1212, 20));
    port_queue[0].push_back(rate_announce(64'h1313_13FF_FE13_1313, 10));
    repeat (4) @(negedge clk);
    measure_refill(100, 1, 20);
    measure_refill(100, 4, 20);
    measure_refill(100, 7, 10);
    measure_refill(20, 20, 10);
    measure_refill(4, 0, 20);
    measure_refill(2, 1, 20);
    measure_refill(1, 2500, 8);
    measure_refill(40_000, 1, 4);

    check(holdoff_kept, "no port changed state twice within the holdoff");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
