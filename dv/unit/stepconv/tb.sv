// Unit test of the step converter's holds, releases, timeouts and patch writes.
`timescale 1ns / 1ps

module tb;
  import rsp_pkg::*;

  localparam int Slots = 4;  // holds per port, from the step converter design note
  localparam int TickCycles = 4096;  // one unit of HOLD_TIME
  localparam int ReleaseSlack = 64;  // cycles from expiry to the release being seen
  localparam int DrainCycles = 200_000;

  typedef struct packed {
    logic [79:0] src_port_id;
    logic [7:0]  domain;
    logic [15:0] seq_id;
  } key_t;

  // What the specification predicts for one frame handed over.
  typedef struct {
    int          port;
    key_t        key;
    end_rec_t    fin;
    logic [HOLD_CTX_W-1:0] ctx;
    bit          held;       // took a hold, else refused at once
    bit          matched;    // its Follow_Up arrived
    bit          convert;    // expected release kind
    longint      handed_at;  // cycle the hand-over was taken
    logic [63:0] correction;
    logic [47:0] sec;
    logic [31:0] ns;
  } frame_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  rsp_ptp_if ptp_s[NUM_PORTS] ();
  rsp_hold_if hold_s ();
  rsp_patch_if patch_s ();

  logic [HOLD_TIME_W-1:0] hold_time = 12'd977;
  step_evt_t evt[NUM_PORTS];

  rsp_stepconv #(
      .SLOTS(Slots)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .ptp_i    (ptp_s),
      .hold_i   (hold_s),
      .patch_o  (patch_s),
      .hold_time(hold_time),
      .evt      (evt)
  );

  // RECORD DRIVERS
  logic     [NUM_PORTS-1:0] rec_valid = '0;
  ptp_rec_t                 rec_data   [NUM_PORTS];
  logic     [NUM_PORTS-1:0] rec_ready;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign ptp_s[p].valid = rec_valid[p];
    assign ptp_s[p].rec = rec_data[p];
    assign rec_ready[p] = ptp_s[p].ready;
  end

  // HAND-OVER DRIVER AND SINKS
  logic                  hold_valid = 1'b0;
  end_rec_t              hold_fin = '0;
  logic [HOLD_CTX_W-1:0] hold_ctx = '0;
  logic                  rel_ready = 1'b1;
  logic                  patch_ready = 1'b1;
  int                    rel_ready_pct = 100;
  int                    patch_ready_pct = 100;

  assign hold_s.hold_valid = hold_valid;
  assign hold_s.hold_fin = hold_fin;
  assign hold_s.hold_ctx = hold_ctx;
  assign hold_s.rel_ready = rel_ready;
  assign patch_s.ready = patch_ready;

  always @(posedge clk) begin
    #0.2;
    rel_ready   = $urandom_range(99) < rel_ready_pct;
    patch_ready = $urandom_range(99) < patch_ready_pct;
  end

  // BOOKKEEPING
  int passed = 0;
  int failed = 0;
  frame_t frames[handle_t];  // frames handed over and not yet released
  logic [63:0] buffer[handle_t][4];
  int exp_timeout[NUM_PORTS];
  int exp_orphan[NUM_PORTS];
  int exp_noslot[NUM_PORTS];
  int got_timeout[NUM_PORTS];
  int got_orphan[NUM_PORTS];
  int got_noslot[NUM_PORTS];
  int released = 0;
  handle_t next_handle = '0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0d: %s", cycle, what);
    end
  endfunction

  // Held Syncs of a port by the rules of the specification: handed over,
  // not refused, not released yet.
  function automatic int held_on(input int port);
    int count = 0;
    foreach (frames[h]) if (frames[h].port == port && frames[h].held) count++;
    return count;
  endfunction

  // PATCH SINK
  always @(posedge clk) begin
    if (rst_n && patch_s.valid && patch_ready) begin
      handle_t handle;
      int word;
      handle = patch_s.addr[BUF_ADDR_W-1:CELL_WORD_W];
      word = int'(patch_s.addr[CELL_WORD_W-1:0]);
      check(frames.exists(handle) && frames[handle].matched && word >= 1 && word <= 3,
            $sformatf("patch write to handle %0d word %0d of a frame without a Follow_Up",
                      handle, word));
      if (word >= 1 && word <= 3) buffer[handle][word] = patch_s.data;
    end
  end

  // RELEASE SINK
  always @(posedge clk) begin
    if (rst_n && hold_s.rel_valid && rel_ready) begin
      handle_t handle;
      frame_t  frame;
      handle = hold_s.rel_fin.handle;
      released++;
      if (!frames.exists(handle)) begin
        check(0, $sformatf("release of handle %0d that is not held", handle));
      end else begin
        frame = frames[handle];
        frames.delete(handle);
        check(hold_s.rel_fin == frame.fin && hold_s.rel_ctx == frame.ctx,
              $sformatf("release of handle %0d returns its end record and context", handle));
        check(hold_s.rel_convert == frame.convert,
              $sformatf("release of handle %0d port %0d: convert %0d, expected %0d", handle,
                        frame.port, hold_s.rel_convert, frame.convert));
        if (frame.convert) begin
          check(buffer[handle][1] == frame.correction,
                $sformatf("word 1 of handle %0d = %h, expected %h", handle, buffer[handle][1],
                          frame.correction));
          check(buffer[handle][2] == {16'h0, frame.sec},
                $sformatf("word 2 of handle %0d = %h, expected %h", handle, buffer[handle][2],
                          {16'h0, frame.sec}));
          check(buffer[handle][3] == {32'h0, frame.ns},
                $sformatf("word 3 of handle %0d = %h, expected %h", handle, buffer[handle][3],
                          {32'h0, frame.ns}));
        end else if (frame.held) begin
          // Expired: between HOLD_TIME and HOLD_TIME + 1 ticks after the hold
          longint age;
          exp_timeout[frame.port]++;
          age = cycle - frame.handed_at;
          check(age >= longint'(hold_time) * TickCycles &&
                age <= (longint'(hold_time) + 1) * TickCycles + ReleaseSlack,
                $sformatf("handle %0d expired after %0d cycles, HOLD_TIME %0d", handle, age,
                          hold_time));
        end
      end
    end
  end

  // EVENT COUNTS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        got_timeout[p] += int'(evt[p].timeout);
        got_orphan[p]  += int'(evt[p].orphan);
        got_noslot[p]  += int'(evt[p].noslot);
      end
    end
  end

  // STIMULUS
  function automatic key_t random_key();
    key_t key;
    key.src_port_id = {$urandom(), $urandom(), 16'($urandom())};
    key.domain = 8'($urandom_range(0, 3));
    key.seq_id = 16'($urandom());
    return key;
  endfunction

  function automatic ptp_rec_t make_rec(input int port, input logic [3:0] msg, input bit two_step,
                                        input key_t key, input handle_t handle);
    ptp_rec_t rec;
    rec = '0;
    rec.port = port_t'(port);
    rec.handle = handle;
    rec.msg_type = msg;
    rec.two_step = two_step;
    rec.domain = key.domain;
    rec.seq_id = key.seq_id;
    rec.src_port_id = key.src_port_id;
    rec.correction = {$urandom(), $urandom()};
    rec.timestamp = {$urandom(), $urandom(), 16'($urandom())};
    return rec;
  endfunction

  int forked_done;  // processes of a phase that have finished
  semaphore port_lock[NUM_PORTS];
  semaphore hold_lock;

  initial begin
    for (int p = 0; p < NUM_PORTS; p++) port_lock[p] = new(1);
    hold_lock = new(1);
  end

  task automatic send_rec(input int port, input ptp_rec_t rec);
    bit taken;
    port_lock[port].get();
    rec_data[port]  = rec;
    rec_valid[port] = 1'b1;
    do begin
      @(posedge clk);
      taken = rec_valid[port] && rec_ready[port];
      #0.2;
    end while (!taken);
    rec_valid[port] = 1'b0;
    port_lock[port].put();
  endtask

  // Hand over a Sync as forwarding would, with the outcome the specification
  // gives: a hold while the port has fewer than Slots held Syncs and its record
  // was seen, a refusal otherwise.
  task automatic hand_over(input int port, input key_t key, input handle_t handle,
                           input bit record_sent = 1'b1);
    bit taken;
    frame_t frame;
    logic [63:0] fin_bits;
    hold_lock.get();
    frame.port = port;
    frame.key = key;
    fin_bits = {$urandom(), $urandom()};
    frame.fin = fin_bits[$bits(end_rec_t)-1:0];
    frame.fin.port = port_t'(port);
    frame.fin.handle = handle;
    frame.ctx = {$urandom(), $urandom(), $urandom(), $urandom()};
    frame.matched = 1'b0;
    frame.held = record_sent && held_on(port) < Slots;
    frame.convert = 1'b0;
    frame.correction = '0;
    frame.sec = '0;
    frame.ns = '0;
    hold_fin = frame.fin;
    hold_ctx = frame.ctx;
    hold_valid = 1'b1;
    do begin
      @(posedge clk);
      taken = hold_valid && hold_s.hold_ready;
      if (taken) begin
        frame.handed_at = cycle;
        frames[handle] = frame;
        for (int w = 0; w < 4; w++) buffer[handle][w] = 64'hDEAD_0000_0000_0000 | 64'(w);
        if (!frame.held) exp_noslot[port]++;
      end
      #0.2;
    end while (!taken);
    hold_valid = 1'b0;
    hold_lock.put();
  endtask

  task automatic sync_rec(input int port, input key_t key, input handle_t handle);
    send_rec(port, make_rec(port, PTP_SYNC, 1'b1, key, handle));
  endtask

  // A Follow_Up, and the release it causes by the rules of the specification.
  task automatic follow_up(input int port, input key_t key, input logic [63:0] correction = 'x,
                           input logic [79:0] origin = 'x);
    ptp_rec_t rec;
    handle_t  hit;
    bit       found;
    rec = make_rec(port, PTP_FOLLOW_UP, 1'b0, key, handle_t'($urandom()));
    if (!$isunknown(correction)) rec.correction = correction;
    if (!$isunknown(origin)) rec.timestamp = origin;
    send_rec(port, rec);
    found = 1'b0;
    foreach (frames[h]) begin
      if (!found && frames[h].port == port && frames[h].held && !frames[h].matched
          && frames[h].key == key) begin
        found = 1'b1;
        hit = h;
      end
    end
    if (found) begin
      frames[hit].matched = 1'b1;
      frames[hit].convert = 1'b1;
      frames[hit].correction = rec.correction;
      frames[hit].sec = rec.timestamp[79:32];
      frames[hit].ns = rec.timestamp[31:0];
    end else begin
      exp_orphan[port]++;
    end
  endtask

  function automatic handle_t new_handle();
    do next_handle++; while (frames.exists(next_handle));
    return next_handle;
  endfunction

  // Expired Syncs are expected as drops; the sink checks their timing.
  task automatic wait_released(input int limit = DrainCycles);
    int waited = 0;
    while (frames.size() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (8) @(posedge clk);
    #0.2;
    foreach (frames[h]) begin
      check(0, $sformatf("handle %0d on port %0d never released", h, frames[h].port));
    end
    frames.delete();
  endtask

  // A Follow_Up close to its Sync's expiry could go either way, so the
  // random phase drops it instead (a lost Follow_Up).
  function automatic bit near_expiry(input int port, input key_t key);
    foreach (frames[h]) begin
      if (frames[h].port == port && frames[h].held && !frames[h].matched && frames[h].key == key
          && cycle - frames[h].handed_at > longint'(hold_time) * TickCycles - 200) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_counts(input string phase);
    repeat (4) @(posedge clk);
    #0.2;
    for (int p = 0; p < NUM_PORTS; p++) begin
      check(got_timeout[p] == exp_timeout[p],
            $sformatf("%s: port %0d timeouts %0d, expected %0d", phase, p, got_timeout[p],
                      exp_timeout[p]));
      check(got_orphan[p] == exp_orphan[p],
            $sformatf("%s: port %0d orphan Follow_Ups %0d, expected %0d", phase, p,
                      got_orphan[p], exp_orphan[p]));
      check(got_noslot[p] == exp_noslot[p],
            $sformatf("%s: port %0d refused Syncs %0d, expected %0d", phase, p, got_noslot[p],
                      exp_noslot[p]));
    end
  endtask

  // PHASES
  // Every GMII port holds a Sync, its records offered in one cycle so that
  // the hand-overs of the higher ports wait for their records.
  task automatic phase_basic();
    key_t keys[NUM_GMII];
    handle_t handles[NUM_GMII];
    for (int round = 0; round < 20; round++) begin
      forked_done = 0;
      for (int p = 0; p < NUM_GMII; p++) begin
        keys[p] = random_key();
        handles[p] = new_handle();
      end
      for (int p = 0; p < NUM_GMII; p++) begin
        automatic int port = p;
        fork
          begin
            sync_rec(port, keys[port], handles[port]);
            forked_done++;
          end
        join_none
      end
      for (int p = NUM_GMII - 1; p >= 0; p--) hand_over(p, keys[p], handles[p]);
      wait (forked_done == NUM_GMII);
      repeat ($urandom_range(1, 200)) @(posedge clk);
      #0.2;
      for (int p = 0; p < NUM_GMII; p++) follow_up(p, keys[p]);
      wait_released();
    end
    check_counts("basic");
  endtask

  // A Follow_Up from the other port of the pair never releases, then the
  // corner case of the requirements: the Sync arrives on A and B, the
  // Follow_Up only on B. B converts, A times out.
  task automatic phase_other_port();
    key_t key;
    handle_t on_a;
    handle_t on_b;
    hold_time = 12'd2;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      int a = 2 * pair;
      int b = 2 * pair + 1;
      key = random_key();
      on_a = new_handle();
      sync_rec(a, key, on_a);
      hand_over(a, key, on_a);
      repeat (20) @(posedge clk);
      #0.2;
      follow_up(b, key);
      repeat (100) @(posedge clk);
      #0.2;
      check(frames.exists(on_a), "Follow_Up of the other port left the Sync held");
      follow_up(a, key);
      wait_released();

      key = random_key();
      on_a = new_handle();
      on_b = new_handle();
      sync_rec(a, key, on_a);
      hand_over(a, key, on_a);
      sync_rec(b, key, on_b);
      hand_over(b, key, on_b);
      repeat (300) @(posedge clk);
      #0.2;
      follow_up(b, key);
      wait_released();
    end
    // Interlinks hold and release alike
    key = random_key();
    on_a = new_handle();
    sync_rec(4, key, on_a);
    hand_over(4, key, on_a);
    follow_up(5, key);
    follow_up(4, key);
    wait_released();
    check_counts("other_port");
  endtask

  logic [HOLD_TIME_W-1:0] hold_time_list[4] = '{12'd0, 12'd1, 12'd3, 12'd5};

  // Timeouts at several settings, Follow_Ups after the timeout are orphans.
  task automatic phase_timeout();
    key_t keys[8];
    handle_t handles[8];
    int ports[8];
    foreach (hold_time_list[i]) begin
      hold_time = hold_time_list[i];
      for (int k = 0; k < 8; k++) begin
        keys[k] = random_key();
        handles[k] = new_handle();
        ports[k] = $urandom_range(0, NUM_GMII - 1);
        while (held_on(ports[k]) >= Slots) ports[k] = (ports[k] + 1) % NUM_GMII;
        sync_rec(ports[k], keys[k], handles[k]);
        hand_over(ports[k], keys[k], handles[k]);
        repeat ($urandom_range(0, 3000)) @(posedge clk);
        #0.2;
      end
      wait_released();
      for (int k = 0; k < 8; k++) follow_up(ports[k], keys[k]);
    end
    check_counts("timeout");
  endtask

  // Every hold of a port taken: the fifth Sync is refused, its Follow_Up is
  // an orphan, and a slot freed by a release takes the next Sync. A Sync
  // whose record was never seen is refused as well.
  task automatic phase_slots();
    key_t keys[Slots + 2];
    handle_t handles[Slots + 2];
    hold_time = 12'd977;
    for (int port = 0; port < NUM_GMII; port++) begin
      for (int k = 0; k < Slots + 1; k++) begin
        keys[k] = random_key();
        handles[k] = new_handle();
        sync_rec(port, keys[k], handles[k]);
        hand_over(port, keys[k], handles[k]);
      end
      repeat (50) @(posedge clk);
      #0.2;
      check(held_on(port) == Slots, "model holds a full port");
      follow_up(port, keys[Slots]);
      follow_up(port, keys[0]);
      repeat (200) @(posedge clk);
      #0.2;
      keys[Slots+1] = random_key();
      handles[Slots+1] = new_handle();
      sync_rec(port, keys[Slots+1], handles[Slots+1]);
      hand_over(port, keys[Slots+1], handles[Slots+1]);
      for (int k = 1; k < Slots; k++) follow_up(port, keys[k]);
      follow_up(port, keys[Slots+1]);
      wait_released();

      keys[0] = random_key();
      handles[0] = new_handle();
      hand_over(port, keys[0], handles[0], 1'b0);
      wait_released();
    end
    check_counts("slots");
  endtask

  // Follow_Ups with nothing held, twice for one Sync, and with one field off.
  task automatic phase_orphan();
    key_t key;
    key_t other;
    handle_t handle;
    for (int port = 0; port < NUM_GMII; port++) begin
      follow_up(port, random_key());
    end
    for (int i = 0; i < 12; i++) begin
      int port = $urandom_range(0, NUM_GMII - 1);
      key = random_key();
      handle = new_handle();
      sync_rec(port, key, handle);
      hand_over(port, key, handle);
      other = key;
      unique case (i % 3)
        0: other.seq_id = key.seq_id + 1'b1;
        1: other.domain = key.domain ^ 8'h01;
        default: begin
          // The index is drawn first, because a compound assignment can evaluate it twice.
          int flip = $urandom_range(0, 79);
          other.src_port_id[flip] ^= 1'b1;
        end
      endcase
      follow_up(port, other);
      follow_up(port, key);
      follow_up(port, key);
      wait_released();
    end
    // A one-step Sync and a Sync from the host port take no hold
    key = random_key();
    send_rec(0, make_rec(0, PTP_SYNC, 1'b0, key, new_handle()));
    send_rec(HOST_PORT, make_rec(HOST_PORT, PTP_SYNC, 1'b1, key, new_handle()));
    follow_up(0, key);
    follow_up(HOST_PORT, key);
    exp_orphan[HOST_PORT]--;  // port 6 records are ignored, not counted
    check_counts("orphan");
  endtask

  // A port whose Follow_Ups stop (taken out, or its receive side in reset)
  // while its neighbours carry on: its held Syncs expire, the others convert.
  task automatic phase_port_silent();
    key_t keys[NUM_GMII][3];
    handle_t handles[NUM_GMII][3];
    int silent = 3;
    hold_time = 12'd2;
    for (int p = 0; p < NUM_GMII; p++) begin
      for (int k = 0; k < 3; k++) begin
        keys[p][k] = random_key();
        handles[p][k] = new_handle();
        sync_rec(p, keys[p][k], handles[p][k]);
        hand_over(p, keys[p][k], handles[p][k]);
      end
    end
    for (int p = 0; p < NUM_GMII; p++) begin
      if (p != silent) for (int k = 0; k < 3; k++) follow_up(p, keys[p][k]);
    end
    wait_released();
    check_counts("port_silent");
  endtask

  // Patch contents: large corrections of both signs and preciseOriginTimestamps
  // around a seconds rollover and at the ends of both fields.
  task automatic phase_patch();
    logic [63:0] corrections[6] = '{
        64'h7FFF_FFFF_FFFF_FFFF,
        64'h8000_0000_0000_0001,
        64'hFFFF_FFFF_FFFF_0000,
        64'h0000_00E8_D4A5_1000,
        64'h0000_0000_0000_0000,
        64'hFFFF_FF17_2B5A_F000
    };
    logic [79:0] origins[6] = '{
        {48'h0000_6000_0000, 32'd999_999_999},
        {48'h0000_6000_0001, 32'd0},
        {48'hFFFF_FFFF_FFFF, 32'd999_999_999},
        {48'h0000_0000_0000, 32'd1},
        {48'h0000_FFFF_FFFF, 32'd999_999_998},
        {48'h0001_0000_0000, 32'd3}
    };
    hold_time = 12'd977;
    patch_ready_pct = 20;
    for (int i = 0; i < 6; i++) begin
      key_t key = random_key();
      handle_t handle = new_handle();
      sync_rec(i, key, handle);
      hand_over(i, key, handle);
      follow_up(i, key, corrections[i], origins[i]);
    end
    wait_released();
    patch_ready_pct = 100;
    check_counts("patch");
  endtask

  // Random traffic on every port with backpressure on releases and patches.
  // At most Slots - 1 Syncs are outstanding per port, so no Sync is refused.
  task automatic phase_random();
    forked_done = 0;
    hold_time = 12'd4;
    rel_ready_pct = 60;
    patch_ready_pct = 40;
    for (int p = 0; p < NUM_GMII; p++) begin
      automatic int port = p;
      fork
        begin
          key_t pending[$];
            for (int n = 0; n < 60; n++) begin
              key_t key = random_key();
              handle_t handle;
              while (outstanding(port) >= Slots - 1) begin
                @(posedge clk);
                #0.2;
              end
              handle = new_handle();
              sync_rec(port, key, handle);
              repeat ($urandom_range(0, 3)) @(posedge clk);
              #0.2;
              hand_over(port, key, handle);
              if ($urandom_range(99) < 80) pending.push_back(key);
              repeat ($urandom_range(40, 400)) @(posedge clk);
              #0.2;
              if (pending.size() != 0 && $urandom_range(99) < 70) begin
                key_t next = pending.pop_front();
                if (!near_expiry(port, next)) follow_up(port, next);
              end
              if ($urandom_range(99) < 5) follow_up(port, random_key());
            end
            while (pending.size() != 0) begin
              key_t next = pending.pop_front();
              if (!near_expiry(port, next)) follow_up(port, next);
            end
            forked_done++;
        end
      join_none
    end
    wait (forked_done == NUM_GMII);
    wait_released();
    rel_ready_pct = 100;
    patch_ready_pct = 100;
    check_counts("random");
  endtask

  // TICK SWEEP
  // The prescaler is zero in the first cycle after reset, so the ticks fall in the cycles
  // 4,095 + k x 4,096 after it. A record is matched in the cycle after the one it is taken
  // in, so a Follow_Up taken up to the cycle before the tick that expires its Sync converts
  // it, and one taken in the tick's cycle or later finds it expired.
  longint reset_end = -1;  // index of the first clock edge with reset released

  always @(posedge clk) begin
    if (rst_n && reset_end < 0) reset_end = cycle;
  end

  // Edge index of the tick that expires a Sync handed over at edge `held`.
  function automatic longint expiry_edge(input longint held, input int ticks);
    longint after;
    longint first;
    after = held - reset_end + 1;
    first = after + (4095 - after % 4096);
    return reset_end + first + longint'(ticks - 1) * TickCycles;
  endfunction

  task automatic phase_tick_sweep();
    logic [HOLD_TIME_W-1:0] sweep_times[2] = '{12'd0, 12'd1};
    int trials = 0;
    foreach (sweep_times[i]) begin
      hold_time = sweep_times[i];
      for (int offset = -6; offset <= 6; offset++) begin
        key_t key;
        handle_t handle;
        ptp_rec_t rec;
        int port;
        longint expiry;
        longint take_at;
        bit taken;
        key = random_key();
        handle = new_handle();
        port = (offset + 6) % NUM_GMII;

        // Keep the hand-over clear of a tick, so the slot ages from the edge it was handed at.
        while ((cycle - reset_end) % TickCycles > TickCycles - 64 ||
               (cycle - reset_end) % TickCycles < 32) begin
          @(posedge clk);
          #0.2;
        end
        sync_rec(port, key, handle);
        hand_over(port, key, handle);
        expiry = expiry_edge(frames[handle].handed_at, int'(hold_time) + 1);
        take_at = expiry + offset - 1;

        // The record is offered after the edge before take_at and must be taken at take_at.
        rec = make_rec(port, PTP_FOLLOW_UP, 1'b0, key, handle_t'($urandom()));
        port_lock[port].get();
        forever begin
          @(posedge clk);
          if (cycle >= take_at - 1) break;
        end
        #0.2;
        rec_data[port]  = rec;
        rec_valid[port] = 1'b1;
        @(posedge clk);
        taken = rec_ready[port];
        check(taken && cycle == take_at, $sformatf(
              "tick sweep: Follow_Up meant for edge %0d taken at %0d (ready %0d)", take_at,
              cycle, taken));
        #0.2;
        rec_valid[port] = 1'b0;
        port_lock[port].put();

        if (offset <= 0) begin
          frames[handle].matched = 1'b1;
          frames[handle].convert = 1'b1;
          frames[handle].correction = rec.correction;
          frames[handle].sec = rec.timestamp[79:32];
          frames[handle].ns = rec.timestamp[31:0];
        end else begin
          exp_orphan[port]++;
        end
        wait_released();
        trials++;
      end
    end
    check(trials == 26, "tick sweep ran every offset");
    check_counts("tick sweep");
  endtask

  function automatic int outstanding(input int port);
    int count = 0;
    foreach (frames[h]) if (frames[h].port == port) count++;
    return count;
  endfunction

  // MAIN
  string only;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    if (!$value$plusargs("phase=%s", only)) only = "";
    for (int p = 0; p < NUM_PORTS; p++) rec_data[p] = '0;
    repeat (8) @(posedge clk);
    #0.2;
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    #0.2;
    if (only == "" || only == "basic") phase_basic();
    if (only == "" || only == "other_port") phase_other_port();
    if (only == "" || only == "timeout") phase_timeout();
    if (only == "" || only == "slots") phase_slots();
    if (only == "" || only == "orphan") phase_orphan();
    if (only == "" || only == "port_silent") phase_port_silent();
    if (only == "" || only == "patch") phase_patch();
    if (only == "" || only == "random") phase_random();
    if (only == "" || only == "tick_sweep") phase_tick_sweep();
    check(released > 0, "releases were seen");
    $display("stepconv: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("stepconv unit test failed");
    $finish;
  end

  rsp_unit_watchdog #(
      .CYCLES(3_000_000)
  ) u_watchdog (
      .clk(clk)
  );

endmodule
