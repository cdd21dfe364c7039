// Unit testbench of the PTP generator.
`timescale 1ns / 1ps

module tb;
  import rsp_pkg::*;

  localparam int SyncPeriod = 1000;
  localparam int AnnouncePeriod = 3000;
  localparam logic [63:0] ClockId = 64'h0200_5EFF_FE10_2030;
  localparam int IdChanges = 30;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  rsp_time_if time_bus ();
  rsp_stream_if gen ();

  ptpgen_cfg_t                cfg;
  logic        [NUM_GMII-1:0] master;
  logic        [         3:0] gen_dest;
  ptpgen_evt_t                evt;
  logic        [        63:0] clock_id = ClockId;

  rsp_ptpgen u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg),
      .clock_id(clock_id),
      .master  (master),
      .time_i  (time_bus),
      .gen_o   (gen),
      .gen_dest(gen_dest),
      .evt     (evt)
  );

  rsp_unit_watchdog #(.CYCLES(2_000_000)) u_watchdog (.clk(clk));

  // TIME
  logic [47:0] sec = 48'h0000_6543_2100;
  logic [31:0] ns = 32'd999_000_000;

  always @(posedge clk) begin
    if (ns + 3 >= 1_000_000_000) begin
      ns  <= ns + 3 - 1_000_000_000;
      sec <= sec + 1;
    end else begin
      ns <= ns + 3;
    end
  end

  assign time_bus.ptp.sec = sec;
  assign time_bus.ptp.ns = ns;
  assign time_bus.res = '0;

  // RECEIVER
  typedef byte unsigned bytes_t[$];

  int passed = 0;
  int failed = 0;
  int ready_percent = 100;
  bytes_t got;
  logic [3:0] got_dest;
  logic [79:0] got_origin;
  int frames = 0;
  int syncs = 0;
  int follow_ups = 0;
  int two_step_syncs = 0;
  int announces = 0;
  int late = 0;
  int sync_events = 0;
  int follow_up_events = 0;
  int sync_seq_seen[$];
  int announce_seq_seen[$];
  logic [NUM_GMII-1:0] master_seen;
  bit two_step_now = 1'b0;  // accepted modes of a Sync, as for the groups in run()
  bit two_step_before = 1'b0;
  bit mode_of_seq[int];
  logic [63:0] clock_before = ClockId;  // accepted identities of a message, like the modes
  logic [63:0] id_of_sync[int];
  logic [63:0] id_of_announce[int];
  logic [63:0] last_sync_id = ClockId;
  int straddled = 0;  // Follow_Ups taken after the identity of their Sync had changed

  // The Sync whose Follow_Up must come next, if any
  bit owed = 1'b0;
  int owed_seq;
  int owed_group;
  logic [79:0] owed_origin;
  logic [63:0] owed_id;

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL %s (time %0t)", what, $time);
    end
  endtask

  function automatic void put(ref bytes_t frame, input int at, input logic [79:0] value,
                              input int count);
    for (int index = 0; index < count; index++) frame[at+index] = value[(count-1-index)*8+:8];
  endfunction

  typedef enum {
    KIND_SYNC,
    KIND_FOLLOW_UP,
    KIND_ANNOUNCE
  } kind_e;

  // The frame the layout of the specification gives. The origin is the originTimestamp of a Sync
  // or Announce and the preciseOriginTimestamp of a Follow_Up.
  function automatic bytes_t expected(kind_e kind, bit two_step, int seq, int group,
                                      logic [79:0] origin, logic [63:0] id);
    bytes_t frame;
    bit announce;
    int length;
    announce = kind == KIND_ANNOUNCE;
    length = announce ? 78 : 58;
    for (int index = 0; index < length; index++) frame.push_back(0);
    put(frame, 0, 80'(cfg.dst_mac), 6);
    put(frame, 6, 80'(cfg.src_mac), 6);
    put(frame, 12, 80'h88F7, 2);
    case (kind)
      KIND_SYNC: frame[14] = {cfg.transport_specific, 4'h0};
      KIND_FOLLOW_UP: frame[14] = {cfg.transport_specific, 4'h8};
      default: frame[14] = {cfg.transport_specific, 4'hB};
    endcase
    frame[15] = 8'h02;
    put(frame, 16, announce ? 80'd64 : 80'd44, 2);
    frame[18] = cfg.domain;
    if (announce) put(frame, 20, 80'(cfg.announce_flags), 2);
    else if (kind == KIND_SYNC && two_step) put(frame, 20, 80'h0200, 2);
    put(frame, 34, 80'(id), 8);
    put(frame, 42, 80'(group + 1), 2);
    put(frame, 44, 80'(seq), 2);
    case (kind)
      KIND_SYNC: frame[46] = 8'h00;
      KIND_FOLLOW_UP: frame[46] = 8'h02;
      default: frame[46] = 8'h05;
    endcase
    frame[47] = announce ? cfg.announce_log_interval : cfg.sync_log_interval;
    put(frame, 48, origin, 10);
    if (announce) begin
      put(frame, 58, 80'(cfg.utc_offset), 2);
      frame[61] = cfg.priority1;
      frame[62] = cfg.clock_class;
      frame[63] = cfg.clock_accuracy;
      put(frame, 64, 80'(cfg.variance), 2);
      frame[66] = cfg.priority2;
      put(frame, 67, 80'(id), 8);
      frame[77] = cfg.time_source;
    end
    return frame;
  endfunction

  function automatic int dest_group(logic [3:0] dest);
    case (dest)
      4'd0: return 0;
      4'd1: return 1;
      4'd12: return 2;
      4'd13: return 3;
      default: return -1;
    endcase
  endfunction

  function automatic bit group_master(int group, logic [NUM_GMII-1:0] ports);
    case (group)
      0: return ports[0] || ports[1];
      1: return ports[2] || ports[3];
      2: return ports[4];
      default: return ports[5];
    endcase
  endfunction

  always @(negedge clk) gen.ready = ($urandom_range(1, 100) <= ready_percent);

  always @(posedge clk) begin
    if (rst_n && gen.valid && gen.ready) begin
      if (gen.word.sof) begin
        got.delete();
        got_dest = gen_dest;
        got_origin = {time_bus.ptp.sec, time_bus.ptp.ns};
      end
      for (int lane = 0; lane < 8; lane++) begin
        if (!gen.word.eof || gen.word.last_bytes == 0 || lane < gen.word.last_bytes) begin
          got.push_back(gen.word.data[lane*8+:8]);
        end
      end
      check(gen_dest == got_dest, "destination steady through the frame");
      if (gen.word.eof) judge();
    end
    if (rst_n && evt.late) late++;
    if (rst_n && evt.sync_sent) sync_events++;
    if (rst_n && evt.follow_up_sent) follow_up_events++;
  end

  task automatic judge();
    kind_e kind;
    bit announce;
    bit two_step;
    int seq;
    int group;
    bytes_t want;
    logic [79:0] origin;
    logic [63:0] id;
    frames++;
    case (got.size() > 14 ? got[14][3:0] : 4'hF)
      4'h0: kind = KIND_SYNC;
      4'h8: kind = KIND_FOLLOW_UP;
      4'hB: kind = KIND_ANNOUNCE;
      default: begin
        check(0, $sformatf("messageType of %p", got));
        return;
      end
    endcase
    announce = kind == KIND_ANNOUNCE;
    seq = got.size() > 45 ? {got[44], got[45]} : -1;
    group = dest_group(got_dest);
    id = got.size() > 41 ? {got[34], got[35], got[36], got[37], got[38], got[39], got[40], got[41]}
        : '0;
    check(id == clock_id || id == clock_before, $sformatf(
          "clockIdentity %016h, the input is %016h and was %016h", id, clock_id, clock_before));
    check(group >= 0, $sformatf("destination %0d names a group", got_dest));
    check(group_master(group, master_seen), $sformatf("group %0d has a MASTER port", group));

    // A two-step Sync is followed at once by its Follow_Up, which has the Sync's group,
    // sequenceId and origin.
    origin = got_origin;
    two_step = 1'b0;
    if (owed) begin
      check(kind == KIND_FOLLOW_UP && group == owed_group && seq == owed_seq, $sformatf(
            "frame after the two-step Sync seq %0d group %0d is type %0d seq %0d group %0d",
            owed_seq, owed_group, kind, seq, group));
      origin = owed_origin;
      check(id == owed_id, $sformatf("Follow_Up seq %0d carries %016h, its Sync %016h", seq, id,
                                     owed_id));
      if (owed_id != clock_id) straddled++;
      owed = 1'b0;
    end else begin
      check(kind != KIND_FOLLOW_UP, $sformatf("Follow_Up seq %0d group %0d after no Sync", seq,
                                              group));
    end
    if (kind == KIND_SYNC) begin
      two_step = got.size() > 20 && got[20] == 8'h02;
      check(two_step == two_step_now || two_step == two_step_before, $sformatf(
            "Sync seq %0d twoStep %0d, setting %0d", seq, two_step, two_step_now));
      if (mode_of_seq.exists(seq)) begin
        check(mode_of_seq[seq] == two_step, $sformatf(
              "copies of Sync seq %0d differ in twoStep", seq));
      end
      mode_of_seq[seq] = two_step;
      if (id_of_sync.exists(seq)) begin
        check(id_of_sync[seq] == id, $sformatf("copies of Sync seq %0d differ in identity", seq));
      end
      id_of_sync[seq] = id;
      last_sync_id = id;
      if (two_step) begin
        owed = 1'b1;
        owed_id = id;
        owed_seq = seq;
        owed_group = group;
        owed_origin = got_origin;
        two_step_syncs++;
      end
    end

    if (announce) begin
      if (id_of_announce.exists(seq)) begin
        check(id_of_announce[seq] == id, $sformatf(
              "copies of Announce seq %0d differ in identity", seq));
      end
      id_of_announce[seq] = id;
    end
    want = expected(kind, two_step, seq, group, origin, id);
    check(got == want, $sformatf("%s seq %0d group %0d bytes\n got  %p\n want %p", kind.name(),
                                 seq, group, got, want));
    if (kind == KIND_FOLLOW_UP) begin
      follow_ups++;
    end else if (announce) begin
      announces++;
      if (announce_seq_seen.size() == 0 || announce_seq_seen[$] != seq) begin
        announce_seq_seen.push_back(seq);
      end
    end else begin
      syncs++;
      if (sync_seq_seen.size() == 0 || sync_seq_seen[$] != seq) sync_seq_seen.push_back(seq);
    end
  endtask

  // Copies of one event share a sequenceId, and events count up by one.
  task automatic check_seq(string kind, int seen[$]);
    foreach (seen[index]) begin
      if (index > 0) begin
        check(seen[index] == seen[index-1] + 1, $sformatf("%s seq %0d after %0d", kind,
                                                         seen[index], seen[index-1]));
      end
    end
  endtask

  // A message started count_start a change keeps the groups it started with, so the ports of
  // both settings are accepted until the next change.
  task automatic run(int cycles, logic [NUM_GMII-1:0] ports);
    master_seen = master | ports;
    master = ports;
    repeat (cycles) @(negedge clk);
  endtask

  // The setting of a Sync already started may be either until the next change.
  task automatic set_mode(bit two_step);
    two_step_before = two_step_now;
    two_step_now = two_step;
    cfg.two_step = two_step;
  endtask

  // Stops the generator until the message under way has left and the timers have run out, so
  // that a period written now applies from the first message after the restart.
  task automatic quiet();
    cfg.enable = 1'b0;
    repeat (SyncPeriod + 400) @(negedge clk);
  endtask

  initial begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.sync_period = SyncPeriod;
    cfg.announce_period = AnnouncePeriod;
    cfg.domain = 8'd0;
    cfg.transport_specific = 4'h1;
    cfg.sync_log_interval = 8'd0;
    cfg.announce_log_interval = 8'd0;
    cfg.dst_mac = 48'h011B_1900_0000;
    cfg.src_mac = 48'h0015_4E12_3456;
    cfg.announce_flags = 16'h0008;
    cfg.utc_offset = 16'd37;
    cfg.time_source = 8'h20;
    cfg.priority1 = 8'd128;
    cfg.clock_class = 8'd6;
    cfg.clock_accuracy = 8'h21;
    cfg.variance = 16'h4E5D;
    cfg.priority2 = 8'd128;
    master = '0;
    master_seen = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Nothing is sent while no port is MASTER.
    run(5 * SyncPeriod, 6'b00_0000);
    check(frames == 0, "no frame without a MASTER port");

    // Every group combination, with backpressure, one-step and two-step in turn.
    ready_percent = 70;
    for (int combo = 1; combo < 16; combo++) begin
      int count_start;
      int follow_up_start;
      logic [NUM_GMII-1:0] ports;
      ports = {combo[3], combo[2], 1'b0, combo[1], combo[0], 1'b0};
      set_mode(combo[0] ^ combo[2]);
      count_start = syncs;
      follow_up_start = follow_ups;
      run(6 * SyncPeriod, ports);
      check(syncs - count_start >= 5 * $countones(combo) && syncs - count_start <= 7 * $countones(combo),
            $sformatf("%0d Syncs for groups %b in six periods", syncs - count_start, combo));
      if (two_step_now == two_step_before) begin
        check(two_step_now ? (follow_ups - follow_up_start >= 5 * $countones(combo))
              : (follow_ups == follow_up_start), $sformatf(
              "%0d Follow_Ups for groups %b in six periods, two-step %0d",
              follow_ups - follow_up_start, combo, two_step_now));
      end
    end

    // A stalled mux skips messages instead of queueing them, also in the middle of a pair.
    set_mode(1'b1);
    ready_percent = 0;
    run(3 * SyncPeriod + 10, 6'b11_1111);
    check(late >= 2, $sformatf("%0d late messages counted", late));
    ready_percent = 100;
    run(4 * SyncPeriod, 6'b11_1111);
    ready_percent = 60;
    run(6 * SyncPeriod, 6'b11_1111);

    // Four groups take 36 cycles one-step and 72 two-step, so a period of 60 makes every second
    // two-step Sync late and no one-step Sync.
    quiet();
    cfg.announce_period = 0;
    cfg.sync_period = 60;
    set_mode(1'b0);
    ready_percent = 100;
    cfg.enable = 1'b1;
    begin
      int late_start;
      int sync_start;
      late_start = late;
      sync_start = syncs;
      run(60 * 20, 6'b11_1111);
      check(late == late_start, $sformatf("%0d late one-step Syncs at a period of 60",
                                          late - late_start));
      check(syncs - sync_start >= 4 * 19, $sformatf("%0d one-step Syncs in 20 periods of 60",
                                                    syncs - sync_start));
      quiet();
      set_mode(1'b1);
      cfg.enable = 1'b1;
      late_start = late;
      sync_start = syncs;
      run(60 * 20, 6'b11_1111);
      check(late - late_start >= 8 && late - late_start <= 11, $sformatf(
            "%0d late two-step Syncs in 20 periods of 60", late - late_start));
      check(syncs - sync_start >= 4 * 9 && syncs - sync_start <= 4 * 11, $sformatf(
            "%0d two-step Syncs in 20 periods of 60", syncs - sync_start));
    end
    quiet();

    // New identities a few cycles into a message, so that some fall between a two-step Sync
    // and its Follow_Up. Every frame of one message must keep the identity it started with.
    cfg.sync_period = SyncPeriod;
    cfg.announce_period = AnnouncePeriod;
    set_mode(1'b1);
    set_mode(1'b1);
    ready_percent = 70;
    master_seen = 6'b11_1111;
    master = 6'b11_1111;
    cfg.enable = 1'b1;
    for (int change = 0; change < IdChanges; change++) begin
      do @(negedge clk); while (!(gen.valid && gen.word.sof));
      repeat ($urandom_range(1, 60)) @(negedge clk);
      clock_before = clock_id;
      clock_id = {$urandom, $urandom};
      repeat (SyncPeriod / 2) @(negedge clk);
    end
    run(3 * SyncPeriod, 6'b11_1111);
    check(last_sync_id == clock_id, $sformatf("last Sync carries %016h, the identity is %016h",
                                              last_sync_id, clock_id));
    check(straddled >= 3, $sformatf("%0d Follow_Ups after a change of their Sync's identity",
                                    straddled));
    quiet();

    check(!owed, "the last two-step Sync got its Follow_Up");
    check(syncs == sync_events, $sformatf("%0d Syncs taken, %0d sync_sent events", syncs,
                                          sync_events));
    check(follow_ups == follow_up_events, $sformatf(
          "%0d Follow_Ups taken, %0d follow_up_sent events", follow_ups, follow_up_events));
    check(follow_ups == two_step_syncs, $sformatf("%0d Follow_Ups for %0d two-step Syncs",
                                                  follow_ups, two_step_syncs));
    check(two_step_syncs > 100 && syncs - two_step_syncs > 100, $sformatf(
          "%0d two-step and %0d one-step Syncs", two_step_syncs, syncs - two_step_syncs));
    check_seq("Sync", sync_seq_seen);
    check_seq("Announce", announce_seq_seen);
    check(sync_seq_seen.size() > 50, $sformatf("%0d Sync events", sync_seq_seen.size()));
    check(announces > 0, $sformatf("%0d Announces sent", announces));
    $display("%0d frames, %0d Syncs (%0d two-step), %0d Follow_Ups, %0d Announces, %0d late",
             frames, syncs, two_step_syncs, follow_ups, announces, late);
    $display("%0d identity changes, %0d Follow_Ups taken after their Sync's identity changed",
             IdChanges, straddled);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
