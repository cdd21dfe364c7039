// BEST MASTER UNDER THE RATE LIMIT

// Ticks of 100 ns, so that a receipt timeout and several holdoffs fit into a short run
localparam int BMC_FAST_TICK_CYCLES = 40;
localparam int BMC_FAST_QUAL_TICKS = 100;
localparam int BMC_FAST_TIMEOUT_TICKS = 60;
localparam int BMC_FAST_HOLDOFF_TICKS = 20;
localparam int BMC_FAST_SWEEP_TICKS = 5;
localparam realtime BMC_FAST_TICK = 100ns;
localparam bit [47:0] BMC_WORSE_MAC = 48'h0015_4E00_2001;

// Timing and bucket of the best-master unit in ticks of 100 ns, then a restart of the unit on
// `ports` so that it starts LISTENING under these settings.
task automatic bmc_fast_settings(int node, bit [5:0] ports, int bucket_size, int bucket_ticks);
  bmc_write(node, REG_BMC_CTRL, 32'h0);
  bmc_write(node, REG_BMC_TICK, BMC_FAST_TICK_CYCLES - 1);
  bmc_write(node, REG_BMC_QUAL, BMC_FAST_QUAL_TICKS);
  bmc_write(node, REG_BMC_TIMEOUT, BMC_FAST_TIMEOUT_TICKS);
  bmc_write(node, REG_BMC_HOLDOFF, BMC_FAST_HOLDOFF_TICKS);
  bmc_write(node, REG_BMC_SWEEP, BMC_FAST_SWEEP_TICKS - 1);
  bmc_write(node, REG_BMC_BUCKET, 32'(bucket_size) | (32'(bucket_ticks) << 16));
  bmc_write(node, REG_BMC_CTRL, BMC_ENABLE | (32'(ports) << BMC_PORTS_LSB));
endtask

function automatic string bmc_state_name(bit [2:0] state);
  return state < 5 ? PORT_STATE_NAMES[state] : $sformatf("state %0d", state);
endfunction

// One Announce of `sender` on both ring ports of pair 0, with one HSR sequence number
function automatic void bmc_announce_pair0(rsp_model_pkg::rsp_model_gm sender);
  rsp_model_pkg::rsp_model_frame frame = sender.announce($realtime);
  for (int port = 0; port < 2; port++) begin
    rsp_model_pkg::rsp_model_frame copy = frame.copy();
    copy.insert_hsr_tag({3'd0, 1'(port)}, sender.hsr_seq);
    ring_phy_send(0, port, copy, 12);
  end
  sender.hsr_seq++;
endfunction

// Announces of `sender` that the PHY models of ports 0 and 1 put on the line from `from` on
function automatic int bmc_announces_from(bit [47:0] mac, realtime from, realtime to);
  int count = 0;
  for (int port = 0; port < 2; port++) begin
    rsp_gmii_phy phy = rsp_tb_env::phy(0, port);
    foreach (phy.delivered[i]) begin
      rsp_model_pkg::rsp_model_frame frame;
      if (phy.delivered[i].sfd_time < from || phy.delivered[i].sfd_time >= to) continue;
      frame = rsp_model_pkg::rsp_model_probe::from_tb(phy.delivered[i]);
      if (frame.is_ptp() && frame.ptp_msg() == 4'hB && frame.src() == mac) count++;
    end
  end
  return count;
endfunction

// BMC_STORM_LIVE_GM
// A better master (priority1 5) sends an Announce every 2.5 us on both ring ports of pair 0,
// under a bucket of 2 tokens refilled every 2 us, which its own rate of 0.4 per us stays under.
// Pair 0 must become SLAVE. Then four worse senders (priority1 50 to 149, a new identity from a
// pool of 32 on every Announce) add one Announce every 8 us each on the same ports while the
// better master goes on. A storm of worse senders never pushes the best one out (Best master
// design note, section Foreign masters), so at every read of BMC_STATE both ports of pair 0
// must stay SLAVE, the other four PASSIVE, and BMC_GM must name the better master. The buckets
// must drop part of the storm, the unit must take at least as many Announces as the better
// master sent, and once the storm ends nothing more may be dropped.
task automatic test_bmc_storm_live_gm();
  localparam int Senders = 4;
  localparam int Pool = 32;
  localparam int BucketSize = 2;
  localparam int BucketTicks = 20;
  localparam realtime BetterInterval = 2500ns;
  localparam realtime WorseInterval = 6us;  // four senders, a third above the refill rate
  localparam realtime Poll = 500ns;
  localparam bit [17:0] BmcPair0Slave = 18'o444433;
  realtime storm_time = 1us * test_count("storm_us", 60);
  rsp_model_pkg::rsp_model_gm better = new(CLOCK_GM_MAC, CLOCK_EPOCH_NS, 8'd5);
  rsp_model_pkg::rsp_model_gm worse[Pool];
  rsp_model_pkg::rsp_model_bmc model = new();
  rsp_model_pkg::model_gen_t gen = bmc_gen_settings(0, 8'd128);
  bit better_running;
  realtime better_at;
  bit storm_running;
  bit [31:0] taken[3];
  bit [31:0] drops[3];
  realtime storm_from;
  realtime storm_until;
  int samples = 0;
  int left_slave = 0;
  int wrong_gm = 0;
  int better_sent;
  int worse_sent = 0;

  ring_start(1);
  for (int k = 0; k < Pool; k++)
    worse[k] = new(BMC_WORSE_MAC + 48'(k << 8), CLOCK_EPOCH_NS, 8'($urandom_range(50, 149)));
  model.own   = gen.dataset;
  model.ports = 6'h3F;
  bmc_configure(0, 6'h3F, gen);
  bmc_fast_settings(0, 6'h3F, BucketSize, BucketTicks);

  // BETTER MASTER ALONE
  better_running = 1'b1;
  fork
    while (better_running) begin
      better_at = $realtime;
      bmc_announce_pair0(better);
      #(BetterInterval);
    end
  join_none
  #((BMC_FAST_TIMEOUT_TICKS + 4 * BMC_FAST_HOLDOFF_TICKS) * BMC_FAST_TICK);
  model.hear(0, better.dataset, {better.clock_id, 16'd1});
  model.hear(1, better.dataset, {better.clock_id, 16'd1});
  bmc_check_states("better master alone", 0, model);
  rsp_tb_env::check(model.state[0] == STATE_SLAVE && model.state[1] == STATE_SLAVE,
                    "the model does not make pair 0 SLAVE");

  // Counters read halfway between two Announces of the better master
  #(BetterInterval / 2);
  bmc_read(0, REG_BMC_TAKEN, taken[0]);
  bmc_read(0, REG_BMC_RATE_DROPS, drops[0]);
  rsp_tb_env::check(drops[0] == 0, $sformatf(
                    "BMC_RATE_DROPS is %0d with the better master alone at 0.4 Announces per us",
                    drops[0]));

  // STORM
  storm_from = $realtime;
  storm_until = storm_from + storm_time;
  storm_running = 1'b1;
  for (int sender = 0; sender < Senders; sender++) begin
    automatic realtime phase = 1ns * $urandom_range(0, 7999);
    fork
      begin
        #(phase);
        while (storm_running) begin
          bmc_announce_pair0(worse[$urandom_range(Pool - 1)]);
          worse_sent++;
          #(WorseInterval);
        end
      end
    join_none
  end
  while ($realtime < storm_until) begin
    bit [31:0] state;
    bit [31:0] high;
    bit [31:0] low;
    bit good;
    bmc_read(0, REG_BMC_STATE, state);
    bmc_read(0, REG_BMC_GM_HI, high);
    bmc_read(0, REG_BMC_GM_LO, low);
    samples++;
    good = state[24:0] == 25'(BmcPair0Slave) && {high, low} == better.clock_id;
    if (!good) begin
      string text = "";
      for (int port = 0; port < 6; port++)
        text = {text, port == 0 ? "" : "/", bmc_state_name(state[3*port+:3])};
      if (state[2:0] != STATE_SLAVE || state[5:3] != STATE_SLAVE) left_slave++;
      if ({high, low} != better.clock_id) wrong_gm++;
      rsp_tb_log::error($sformatf(
                        "storm: %0.1f us in, ports %s naming %016h, expected SLAVE/SLAVE/PASSIVE/PASSIVE/PASSIVE/PASSIVE naming the better master %016h",
                        ($realtime - storm_from) / 1us,
                        text,
                        {high, low},
                        better.clock_id
                        ));
    end
    #(Poll);
  end
  storm_running = 1'b0;

  // Counters once the last Announce of the storm has been taken, again between two Announces
  // of the better master. Only copies whose SFD came before the last of them count as sent,
  // since that one may still be on the line.
  #2us;
  begin
    realtime last = better_at;
    wait (better_at != last);
  end
  #(BetterInterval / 2);
  bmc_read(0, REG_BMC_TAKEN, taken[1]);
  bmc_read(0, REG_BMC_RATE_DROPS, drops[1]);
  better_sent = bmc_announces_from(better.mac, storm_from, better_at);
  rsp_tb_env::check(
      drops[1] != drops[0], "storm: BMC_RATE_DROPS did not move, the storm was not limited");
  rsp_tb_env::check(taken[1] - taken[0] >= better_sent, $sformatf(
                    "storm: %0d Announces taken, fewer than the better master's %0d",
                    taken[1] - taken[0],
                    better_sent
                    ));

  // BETTER MASTER ALONE AGAIN
  #(10 * BetterInterval);
  bmc_read(0, REG_BMC_TAKEN, taken[2]);
  bmc_read(0, REG_BMC_RATE_DROPS, drops[2]);
  rsp_tb_env::check(drops[2] == drops[1], $sformatf(
                    "after the storm: %0d more Announces of the better master alone were dropped",
                    drops[2] - drops[1]));
  bmc_check_states("after the storm", 0, model);
  better_running = 1'b0;

  $display(
      "MEASURE bmc_storm_live_gm %0d worse and %0d better Announces in %0.0f us, %0d taken, %0d dropped, pair 0 left SLAVE in %0d of %0d samples, BMC_GM wrong in %0d",
      worse_sent, better_sent, storm_time / 1us, taken[1] - taken[0], drops[1] - drops[0],
      left_slave, samples, wrong_gm);
  rsp_tb_env::check(left_slave == 0, $sformatf(
                    "storm: pair 0 left SLAVE in %0d of %0d samples", left_slave, samples));
endtask

// BMC_BUCKET_RESIZE
// The unit runs on all six ports in ticks of 100 ns with buckets of 8 tokens refilled every
// tick, while four senders put one Announce every 2 us on each ring port, which the buckets never
// drop. After 5 us BMC_BUCKET is written to 1 token while those Announces go on. A write to a
// setting applies from the next cycle, so the unit must go on with no bound assertion of the
// design failing. The refill then slows to one token every 20 us, and after 50 us of quiet,
// in which port 0's bucket fills to its one token, a burst of 6 Announces comes back to back on
// port 0 within 6 us. The bucket gives its one token and at most one refill, so 4 or 5 of the
// burst must be dropped, where a bucket of 8 would drop none.
task automatic test_bmc_bucket_resize();
  localparam int Senders = 4;
  localparam int Burst = 6;
  localparam int NewSize = 1;
  localparam int SlowTicks = 200;
  rsp_model_pkg::rsp_model_gm sender[Senders];
  rsp_model_pkg::rsp_model_gm newcomer[Burst];
  rsp_model_pkg::model_gen_t gen = bmc_gen_settings(0, 8'd128);
  rsp_gmii_phy phy = rsp_tb_env::phy(0, 0);
  bit running;
  bit [31:0] drops[3];
  int from;
  realtime first_at;
  realtime last_at;
  int count = 0;
  int low;
  int high;

  ring_start(1);
  for (int k = 0; k < Senders; k++)
    sender[k] = new(CLOCK_BACKUP_MAC + 48'(k << 8), CLOCK_EPOCH_NS, 8'(60 + k));
  bmc_configure(0, 6'h3F, gen);
  bmc_fast_settings(0, 6'h3F, 8, 1);

  // SLOW ANNOUNCES UNDER 8 TOKENS
  running = 1'b1;
  for (int k = 0; k < Senders; k++) begin
    automatic int index = k;
    fork
      begin
        #(500ns * index);
        while (running) begin
          rsp_model_pkg::rsp_model_frame frame = sender[index].announce($realtime);
          for (int port = 0; port < 4; port++) begin
            rsp_model_pkg::rsp_model_frame copy = frame.copy();
            copy.insert_hsr_tag({3'd0, 1'(port)}, sender[index].hsr_seq);
            ring_phy_send(0, port, copy, 12);
          end
          sender[index].hsr_seq++;
          #2us;
        end
      end
    join_none
  end
  #5us;
  bmc_read(0, REG_BMC_RATE_DROPS, drops[0]);
  rsp_tb_env::check(drops[0] == 0, $sformatf(
                    "BMC_RATE_DROPS is %0d with one Announce every 2 us per port under 8 tokens",
                    drops[0]));

  // DOWN TO ONE TOKEN
  bmc_write(0, REG_BMC_BUCKET, 32'(NewSize) | (32'd1 << 16));
  #5us;
  running = 1'b0;
  bmc_write(0, REG_BMC_BUCKET, 32'(NewSize) | (32'(SlowTicks) << 16));
  #50us;
  bmc_read(0, REG_BMC_RATE_DROPS, drops[1]);

  // BURST ON PORT 0
  // A sender in the table or one that would lead it passes without a token, so
  // the best sender is heard first and every Announce of the burst comes from
  // a new, worse sender.
  for (int i = 0; i < Burst; i++)
    newcomer[i] = new(CLOCK_BACKUP_MAC + 48'((16 + i) << 8), CLOCK_EPOCH_NS, 8'(200 + i));
  from = phy.delivered.size();
  begin
    rsp_model_pkg::rsp_model_frame frame = sender[0].announce($realtime);
    frame.insert_hsr_tag(4'h0, sender[0].hsr_seq++);
    ring_phy_send(0, 0, frame, 12);
  end
  for (int i = 0; i < Burst; i++) begin
    rsp_model_pkg::rsp_model_frame frame = newcomer[i].announce($realtime);
    frame.insert_hsr_tag(4'h0, newcomer[i].hsr_seq++);
    ring_phy_send(0, 0, frame, 12);
  end
  phy.wait_idle(50us);
  #3us;
  bmc_read(0, REG_BMC_RATE_DROPS, drops[2]);

  for (int i = from; i < phy.delivered.size(); i++) begin
    if (count == 0) first_at = phy.delivered[i].sfd_time;
    last_at = phy.delivered[i].sfd_time;
    count++;
  end
  rsp_tb_env::check(count == Burst + 1, $sformatf("%0d of %0d Announces of the burst went in",
                                                  count, Burst + 1));
  rsp_tb_env::check(last_at - first_at < SlowTicks * BMC_FAST_TICK / 2,
                    "the burst took longer than half a refill");
  high = Burst - NewSize;
  low = high - 1;
  $display(
      "MEASURE bmc_bucket_resize %0d Announces in %0.3f us after the resize to %0d token, %0d dropped, %0d to %0d expected",
      count, (last_at - first_at) / 1us, NewSize, drops[2] - drops[1], low, high);
  rsp_tb_env::check(
      int'(drops[2] - drops[1]) >= low && int'(drops[2] - drops[1]) <= high, $sformatf(
      "after BMC_BUCKET fell to %0d token, %0d of a burst of %0d Announces were dropped, %0d to %0d expected",
      NewSize, drops[2] - drops[1], Burst, low, high));
endtask

// BMC_BUCKET_RATE
// Port 0 gets a steady stream of Announces back to back, each from a sender never heard before,
// behind two better senders that sit in its table and never time out, so every Announce of the
// stream needs a token. The bucket starts full and the stream outruns the refill, so no refill
// meets a full bucket. The unit must then drop exactly the stream less the bucket size less the
// refills between the first and the last Announce. The refills are counted from BMC_BUCKET's rule
// of one token every max(TICKS, 1) ticks of BMC_TICK + 1 cycles, and the phase of the first
// refill leaves one token of slack. This runs at 1 us ticks with TICKS 1, 4 and 0, at 100 ns
// ticks with TICKS 20, and at ticks of one cycle with the reset value of TICKS.
task automatic test_bmc_bucket_rate();
  localparam int Size = 8;
  localparam int Phases = 5;
  localparam int TickCycles[Phases] = '{400, 400, 40, 400, 1};
  localparam int Ticks[Phases] = '{1, 4, 20, 0, 'h9C4};
  localparam int Count = 400;
  localparam realtime Margin = 10ns;
  real cycle_ns = 2.5 / (1.0 + rsp_tb_env::node(0).clk_ppm * 1.0e-6);
  rsp_model_pkg::model_gen_t gen = bmc_gen_settings(0, 8'd128);
  rsp_model_pkg::rsp_model_gm resident[2];
  rsp_gmii_phy phy = rsp_tb_env::phy(0, 0);

  ring_start(1);
  resident[0] = new(CLOCK_GM_MAC, CLOCK_EPOCH_NS, 8'd20);
  resident[1] = new(CLOCK_BACKUP_MAC, CLOCK_EPOCH_NS, 8'd10);
  bmc_configure(0, 6'h3F, gen);

  for (int phase = 0; phase < Phases; phase++) begin
    bit [31:0] drops[3];
    bit [31:0] taken[2];
    realtime first_at;
    realtime last_at;
    realtime widest = 0;
    realtime period;
    int from;
    int sent = 0;
    int refills_low;
    int refills_high;
    int low;
    int high;
    int dropped;

    // RESTART UNDER THE PHASE'S SETTINGS
    // The change to DISABLED starts a port's holdoff, so the unit is enabled again a holdoff
    // later. It then stays LISTENING, and the node sends no Announce of its own.
    bmc_write(0, REG_BMC_CTRL, 32'h0);
    bmc_write(0, REG_BMC_TICK, TickCycles[phase] - 1);
    bmc_write(0, REG_BMC_TIMEOUT, 32'hFFFF);
    bmc_write(0, REG_BMC_BUCKET, 32'(Size) | (32'(Ticks[phase]) << 16));
    #(1ns * cycle_ns * TickCycles[phase] * (BMC_HOLDOFF_TICKS + 2));
    bmc_write(0, REG_BMC_CTRL, BMC_ENABLE | (32'h3F << BMC_PORTS_LSB));
    bmc_read(0, REG_BMC_RATE_DROPS, drops[0]);
    bmc_read(0, REG_BMC_TAKEN, taken[0]);

    // TWO RESIDENTS, EACH LEADING THE TABLE WHEN IT ARRIVES
    for (int k = 0; k < 2; k++) begin
      rsp_model_pkg::rsp_model_frame frame = resident[k].announce($realtime);
      frame.insert_hsr_tag(4'h0, resident[k].hsr_seq++);
      ring_phy_send(0, 0, frame, 12);
      phy.wait_idle(20us);
      #2us;
    end
    bmc_read(0, REG_BMC_TAKEN, taken[1]);
    bmc_read(0, REG_BMC_RATE_DROPS, drops[1]);
    rsp_tb_env::check(taken[1] - taken[0] == 2 && drops[1] == drops[0], $sformatf(
                      "phase %0d: %0d of the 2 residents' Announces taken, %0d dropped", phase,
                      taken[1] - taken[0], drops[1] - drops[0]));

    // STREAM OF NEW SENDERS
    from = phy.delivered.size();
    for (int i = 0; i < Count; i++) begin
      rsp_model_pkg::rsp_model_gm sender = new(
          48'h0015_4E10_0000 + 48'(phase << 16) + 48'(i), CLOCK_EPOCH_NS, 8'd200);
      rsp_model_pkg::rsp_model_frame frame = sender.announce($realtime);
      frame.insert_hsr_tag(4'h0, sender.hsr_seq++);
      ring_phy_send(0, 0, frame, 12);
    end
    phy.wait_idle(2ms);
    #5us;
    bmc_read(0, REG_BMC_RATE_DROPS, drops[2]);

    for (int i = from; i < phy.delivered.size(); i++) begin
      realtime at = phy.delivered[i].sfd_time;
      if (sent > 0 && at - last_at > widest) widest = at - last_at;
      if (sent == 0) first_at = at;
      last_at = at;
      sent++;
    end

    // EXPECTED DROPS FROM THE RULE
    period = 1ns * cycle_ns * TickCycles[phase] * (Ticks[phase] == 0 ? 1 : Ticks[phase]);
    refills_low = int'($floor((last_at - first_at - Margin) / period));
    refills_high = int'($floor((last_at - first_at + Margin) / period)) + 1;
    low = Count - Size - refills_high;
    high = Count - Size - refills_low;
    dropped = int'(drops[2] - drops[1]);
    $display(
        "MEASURE bmc_bucket_rate BMC_TICK %0d TICKS %0d: %0d Announces in %0.3f us, a token every %0.3f us, %0d dropped, %0d to %0d expected",
        TickCycles[phase] - 1, Ticks[phase], sent, (last_at - first_at) / 1us, period / 1us,
        dropped, low, high);
    rsp_tb_env::check(sent == Count, $sformatf("phase %0d: %0d of %0d Announces went in", phase,
                                               sent, Count));
    rsp_tb_env::check(widest < period - Margin && low >= 1, $sformatf(
                      "phase %0d: a stream with gaps up to %0.3f us does not empty a bucket refilled every %0.3f us",
                      phase, widest / 1us, period / 1us));
    rsp_tb_env::check(dropped >= low && dropped <= high, $sformatf(
                      "BMC_TICK %0d, TICKS %0d: %0d of %0d Announces of new senders dropped, %0d to %0d expected",
                      TickCycles[phase] - 1, Ticks[phase], dropped, Count, low, high));
  end
endtask

// A restart of the unit within a holdoff. Clearing ENABLE puts every port in DISABLED at once,
// and setting it again brings the ports back at the next sweep, whenever the last change was
// (Best master design note, section Port states). The node hears no Announce, so every port
// in service must read LISTENING once that sweep has passed, after each of several restarts
// spaced well inside one holdoff.
task automatic test_bmc_reenable();
  localparam int Restarts = 4;
  rsp_model_pkg::model_gen_t gen = bmc_gen_settings(0, 8'd128);
  realtime sweep = BMC_FAST_SWEEP_TICKS * BMC_FAST_TICK;
  realtime spacing = sweep + 500ns;

  ring_start(1);
  bmc_configure(0, 6'h3F, gen);
  bmc_fast_settings(0, 6'h3F, 2, 20);
  #(2 * spacing);
  for (int restart = 0; restart < Restarts; restart++) begin
    bit [31:0] state;
    bmc_write(0, REG_BMC_CTRL, 32'h0);
    bmc_write(0, REG_BMC_CTRL, BMC_ENABLE | (32'h3F << BMC_PORTS_LSB));
    #(spacing);
    bmc_read(0, REG_BMC_STATE, state);
    for (int port = 0; port < 6; port++)
      rsp_tb_env::check(state[3*port+:3] == STATE_LISTENING, $sformatf(
                        "restart %0d: port %0d reads %s, LISTENING expected after the sweep",
                        restart, port, bmc_state_name(state[3*port+:3])));
  end
  rsp_tb_env::check(spacing < BMC_FAST_HOLDOFF_TICKS * BMC_FAST_TICK,
                    "the restarts are not spaced inside one holdoff");
  $display("MEASURE bmc_reenable %0d restarts %0.1f us apart, holdoff %0.1f us", Restarts,
           spacing / 1us, BMC_FAST_HOLDOFF_TICKS * BMC_FAST_TICK / 1us);
endtask
