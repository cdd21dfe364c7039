// GRANDMASTER IDENTITY AND CLOCK IDENTITY COMMITS

localparam realtime BMC_ID_SETTLE = 3us;  // generator frames of the old identity still leaving
localparam realtime BMC_ID_SWEEPS = 3 * BMC_SWEEP_TICKS * BMC_TICK;
localparam realtime BMC_ID_WINDOW = 60us;

// The identity in use that the model gives, and the count of its changes, against BMC_STATE,
// BMC_GM and BMC_GM_CHANGES of node 0
task automatic bmc_id_check(string label, rsp_model_pkg::rsp_model_bmc model,
                            inout bit [63:0] in_use, inout int changes);
  bit [31:0] high;
  bit [31:0] low;
  bit [31:0] count;
  bit [63:0] now;

  bmc_check_states(label, 0, model);
  now = model.in_use();
  if (now != in_use) changes++;
  in_use = now;
  bmc_read(0, REG_BMC_GM_HI, high);
  bmc_read(0, REG_BMC_GM_LO, low);
  bmc_read(0, REG_BMC_GM_CHANGES, count);
  rsp_tb_env::check({high, low} == in_use, $sformatf(
                    "%s: BMC_GM %016h, expected %016h", label, {high, low}, in_use));
  rsp_tb_env::check(count == changes, $sformatf(
                    "%s: BMC_GM_CHANGES %0d, expected %0d", label, count, changes));
  rsp_tb_env::note($sformatf("%s: BMC_GM %016h, BMC_GM_CHANGES %0d", label, {high, low}, count));
endtask

// A commit at a random point of the sweep period
task automatic bmc_id_commit(bit [63:0] identity);
  #($urandom_range(BMC_SWEEP_TICKS * 1000 - 1) * 1ns);
  ptp_commit_clock_id(0, identity);
endtask

function automatic void bmc_id_mark(ref int from[NUM_GMII]);
  for (int port = 0; port < NUM_GMII; port++) from[port] = rsp_tb_env::phy(0, port).received.size();
endfunction

// Every generator frame of node 0 since `from` carries `identity` as sourcePortIdentity and, in
// an Announce, as grandmasterIdentity, and every port got enough of them
task automatic bmc_id_check_wire(string label, int from[NUM_GMII], bit [63:0] identity,
                                 rsp_model_pkg::model_gen_t gen, ref string lines[NUM_GMII][$]);
  gen.clock_id = identity;
  for (int port = 0; port < NUM_GMII; port++) begin
    int ids[2][4][$];
    int own = port < NUM_RING ? port / 2 : port - 2;
    gm_check_gen_frames(0, port, from[port], gen, ids, lines[port]);
    rsp_tb_env::check(ids[0][own].size() >= 4 && ids[1][own].size() >= 2, $sformatf(
                      "%s: n0 p%0d sent %0d Syncs and %0d Announces of identity %016h", label,
                      port, ids[0][own].size(), ids[1][own].size(), identity));
  end
endtask

localparam bit [31:0] BMC_ID_STATE_BITS = 32'h0103_FFFF;  // PORTS and GRANDMASTER

function automatic bit [31:0] bmc_id_state_word(rsp_model_pkg::rsp_model_bmc model);
  bit [31:0] word = 32'(model.grandmaster) << BMC_GRANDMASTER;
  for (int port = 0; port < NUM_GMII; port++) word[3*port+:3] = 3'(model.state[port]);
  return word;
endfunction

// Polls node 0 until its ports follow the model's next decision, which must come between
// `earliest` and `latest` after `since`. Until then the ports hold the last decision's states,
// BMC_GM its identity and the count stays. A poll is used only when the count read before and
// after it agrees, so that a change between two reads gives no false pair.
task automatic bmc_id_follow(string label, rsp_model_pkg::rsp_model_bmc model, realtime since,
                             realtime earliest, realtime latest, inout bit [63:0] in_use,
                             inout int changes, output realtime followed_at);
  bit [31:0] held_word = bmc_id_state_word(model);
  bit [31:0] next_word;
  bit [63:0] next_id;
  int next_count;
  bit followed = 1'b0;
  int strays = 0;
  bit [127:0] seen = '1;

  model.decide();
  next_word = bmc_id_state_word(model);
  next_id = model.in_use();
  next_count = changes + int'(next_id != in_use);
  followed_at = 0;

  while (!followed && $realtime - since < latest + 2 * BMC_POLL) begin
    bit [31:0] earlier;
    bit [31:0] word;
    bit [31:0] high;
    bit [31:0] low;
    bit [31:0] count;
    #(BMC_POLL);
    bmc_read(0, REG_BMC_GM_CHANGES, earlier);
    bmc_read(0, REG_BMC_STATE, word);
    bmc_read(0, REG_BMC_GM_HI, high);
    bmc_read(0, REG_BMC_GM_LO, low);
    bmc_read(0, REG_BMC_GM_CHANGES, count);
    if (earlier != count) continue;
    word &= BMC_ID_STATE_BITS;
    if ({word, high, low, count} != seen) begin
      seen = {word, high, low, count};
      rsp_tb_env::note($sformatf("%s: %0.1f us on, BMC_STATE 0x%08h, BMC_GM %016h, BMC_GM_CHANGES %0d",
                                 label, ($realtime - since) / 1us, word, {high, low}, count));
    end

    if (word == next_word) begin
      followed = 1'b1;
      followed_at = $realtime;
      rsp_tb_env::check({high, low} == next_id && count == next_count, $sformatf(
                        "%s: BMC_GM %016h with BMC_GM_CHANGES %0d, %016h with %0d expected",
                        label, {high, low}, count, next_id, next_count));
      rsp_tb_env::check($realtime - since >= earliest && $realtime - since <= latest, $sformatf(
                        "%s: ports followed %0.1f us on, expected from %0.1f to %0.1f us", label,
                        ($realtime - since) / 1us, earliest / 1us, latest / 1us));
    end else if (word != held_word || {high, low} != in_use || count != changes) begin
      strays++;
    end
  end

  rsp_tb_env::check(followed, $sformatf("%s: ports never took the states 0x%08h", label, next_word));
  rsp_tb_env::check(strays == 0, $sformatf(
                    "%s: %0d polls read states, BMC_GM or a count of neither decision", label, strays));
  in_use = next_id;
  changes = next_count;
endtask

// BMC_GM_ID_COMMIT
// One node claims grandmaster on all six ports with a zero clock identity pair, so the EUI-64
// of port 0's node address is in use. Commits of that identity and of zero change nothing, a
// commit of A counts once and a commit of A again not at all, and a commit of zero counts once
// more. A grandmaster model on pair 0 then makes the node a slave, and a commit of B counts
// nothing. With SLAVE_ONLY set the model stops, the ports turn LISTENING at the timeout and the
// change to zero counts once, and the model's return counts once more. With SLAVE_ONLY clear
// the model stops again, the ports stay SLAVE through the timeout and holdoff, and the node's
// claim with B counts once. The node's Syncs and Announces carry the identity of their time.
task automatic test_bmc_gm_id_commit();
  rsp_model_pkg::rsp_model_gm gm = new(CLOCK_GM_MAC, CLOCK_EPOCH_NS, 8'd50);
  rsp_model_pkg::rsp_model_bmc model = new();
  rsp_model_pkg::model_gen_t gen = bmc_gen_settings(0, 8'd128);
  bit [63:0] eui = bmc_node_id(0);
  bit [63:0] in_use = '0;
  int changes = 0;
  int from[NUM_GMII];
  string lines[NUM_GMII][$];
  bit [31:0] count;
  realtime listening_at;
  realtime slave_at;
  realtime claimed_at;

  ring_start(1);
  bmc_read(0, REG_BMC_GM_CHANGES, count);
  rsp_tb_env::check(count == 0, $sformatf("BMC_GM_CHANGES %0d after reset", count));
  gen.clock_id = '0;
  bmc_configure(0, 6'h3F, gen);
  model.own   = gen.dataset;
  model.ports = 6'h3F;

  // GRANDMASTER ON THE EUI-64 IDENTITY
  #((BMC_TIMEOUT_TICKS + 2 * BMC_HOLDOFF_TICKS + 2 * BMC_SWEEP_TICKS) * BMC_TICK);
  bmc_id_check("grandmaster", model, in_use, changes);
  bmc_id_mark(from);

  // SAME IDENTITY, COMMITTED AS ITSELF AND AS ZERO
  bmc_id_commit(eui);
  ptp_check_active_id(0, eui);
  #(BMC_ID_SWEEPS);
  bmc_id_check("EUI-64 identity committed", model, in_use, changes);
  bmc_id_commit('0);
  ptp_check_active_id(0, '0);
  #(BMC_ID_SWEEPS);
  bmc_id_check("zero committed over the EUI-64 identity", model, in_use, changes);
  #(BMC_ID_WINDOW - 2 * BMC_ID_SWEEPS);
  bmc_id_check_wire("EUI-64 identity", from, eui, gen, lines);

  // NEW IDENTITY A, THEN A AGAIN
  bmc_id_commit(PTP_ID_A);
  model.own.gm_identity = PTP_ID_A;
  #(BMC_ID_SETTLE);
  bmc_id_mark(from);
  #(BMC_ID_SWEEPS);
  bmc_id_check("identity A committed", model, in_use, changes);
  bmc_id_commit(PTP_ID_A);
  #(BMC_ID_SWEEPS);
  bmc_id_check("identity A committed again", model, in_use, changes);
  #(BMC_ID_WINDOW - 2 * BMC_ID_SWEEPS);
  bmc_id_check_wire("identity A", from, PTP_ID_A, gen, lines);

  // ZERO WHILE A IS IN USE
  bmc_id_commit('0);
  model.own.gm_identity = eui;
  #(BMC_ID_SETTLE);
  bmc_id_mark(from);
  #(BMC_ID_SWEEPS);
  bmc_id_check("zero committed over identity A", model, in_use, changes);
  #(BMC_ID_WINDOW - BMC_ID_SWEEPS);
  bmc_id_check_wire("EUI-64 identity again", from, eui, gen, lines);

  // SLAVE OF THE GRANDMASTER MODEL, THEN B COMMITTED
  bmc_gm_running = 1'b1;
  fork
    bmc_gm_run(gm, 0, '{0, 1}, 4'h0);
  join_none
  #((BMC_TIMEOUT_TICKS + 3 * BMC_HOLDOFF_TICKS) * BMC_TICK);
  model.hear(0, gm.dataset, {gm.clock_id, 16'd1});
  model.hear(1, gm.dataset, {gm.clock_id, 16'd1});
  bmc_id_check("slave of the grandmaster model", model, in_use, changes);
  bmc_id_commit(PTP_ID_B);
  ptp_check_active_id(0, PTP_ID_B);
  model.own.gm_identity = PTP_ID_B;
  #(BMC_ID_SWEEPS);
  bmc_id_check("identity B committed as a slave", model, in_use, changes);

  // SLAVE ONLY, GRANDMASTER LOST AND BACK
  model.slave_only = 1'b1;
  bmc_write(0, REG_BMC_CTRL, BMC_ENABLE | BMC_SLAVE_ONLY | (32'h3F << BMC_PORTS_LSB));
  #(BMC_ID_SWEEPS);
  bmc_id_check("SLAVE_ONLY set as a slave", model, in_use, changes);
  // LISTENING waits for no claim holdoff, only for the port's own holdoff since its last
  // change, which has long passed.
  bmc_gm_running = 1'b0;
  model.clear();
  bmc_id_follow("grandmaster lost, slave only", model, bmc_gm_last_announce,
                (BMC_TIMEOUT_TICKS - 1) * BMC_TICK,
                (BMC_TIMEOUT_TICKS + 2 * BMC_SWEEP_TICKS + 2) * BMC_TICK,
                in_use, changes, listening_at);
  bmc_gm_running = 1'b1;
  fork
    bmc_gm_run(gm, 0, '{0, 1}, 4'h0);
  join_none
  model.hear(0, gm.dataset, {gm.clock_id, 16'd1});
  model.hear(1, gm.dataset, {gm.clock_id, 16'd1});
  bmc_id_follow("grandmaster back, slave only", model, listening_at,
                (BMC_HOLDOFF_TICKS - 2) * BMC_TICK,
                (BMC_HOLDOFF_TICKS + 2 * BMC_SWEEP_TICKS + 2) * BMC_TICK,
                in_use, changes, slave_at);

  // GRANDMASTER LOST, THEN THE NODE CLAIMS WITH B
  model.slave_only = 1'b0;
  bmc_write(0, REG_BMC_CTRL, BMC_ENABLE | (32'h3F << BMC_PORTS_LSB));
  #(BMC_ID_SWEEPS);
  bmc_id_check("SLAVE_ONLY clear as a slave", model, in_use, changes);
  bmc_gm_running = 1'b0;
  model.clear();
  bmc_id_follow("grandmaster lost", model, bmc_gm_last_announce,
                (BMC_TIMEOUT_TICKS + BMC_HOLDOFF_TICKS - 1) * BMC_TICK,
                (BMC_TIMEOUT_TICKS + BMC_HOLDOFF_TICKS + 2 * BMC_SWEEP_TICKS + 2) * BMC_TICK,
                in_use, changes, claimed_at);
  #(BMC_ID_SETTLE);
  bmc_id_mark(from);
  bmc_id_check("grandmaster with identity B", model, in_use, changes);
  #(BMC_ID_WINDOW);
  bmc_id_check_wire("identity B", from, PTP_ID_B, gen, lines);

  for (int port = 0; port < NUM_GMII; port++) bmc_write_expect(0, port, lines[port]);
  check_pcaps();
endtask
