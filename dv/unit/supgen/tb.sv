// Unit testbench of the supervision frame generator.
`timescale 1ns / 1ps

module tb;
  import rsp_pkg::*;

  localparam int CyclesPerUs = 400;
  localparam int Entries = 128;
  localparam int FrameLength = 60;
  localparam int TlvHsr = 23;
  localparam int TlvPrp = 20;
  localparam int TlvRedBox = 30;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = ~clk;

  // DUT
  rsp_proxy_if proxy ();
  rsp_stream_if gen ();

  sup_cfg_t              cfg;
  mode_e                 pair_mode[NUM_PAIRS];
  logic     [      47:0] pair_addr[NUM_PAIRS];
  logic     [       3:0] gen_dest;
  sup_evt_t              evt;

  rsp_supgen u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .pair_mode(pair_mode),
      .pair_addr(pair_addr),
      .proxy    (proxy),
      .gen_o    (gen),
      .gen_dest (gen_dest),
      .evt      (evt)
  );

  rsp_unit_watchdog #(.CYCLES(2_000_000)) u_watchdog (.clk(clk));

  // PROXY TABLE MODEL
  // The walk port shows the entry presented before the edge.
  bit          table_valid[Entries];
  bit          table_pair [Entries];
  logic [47:0] table_addr [Entries];

  always @(posedge clk) begin
    proxy.walk_valid <= rst_n && table_valid[proxy.walk_index];
    proxy.walk_pair  <= table_pair[proxy.walk_index];
    proxy.walk_addr  <= table_addr[proxy.walk_index];
  end

  // CHECKING
  typedef byte unsigned bytes_t[$];

  typedef struct {
    bytes_t bytes;
    int     pair;
    int     entry;     // proxy entry, -1 for the own frame
    longint tick;      // cycle of the tick that started the round
    bit     first;     // first frame of its round
    bit     idle;      // the generator had nothing left to do at the tick
  } expect_t;

  int      passed = 0;
  int      failed = 0;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL %s (time %0t)", what, $time);
    end
  endtask

  // Frame bytes, written out from the layout table of the specification.
  function automatic void put_addr(ref bytes_t frame, input logic [47:0] addr);
    for (int b = 5; b >= 0; b--) frame.push_back(addr[b*8+:8]);
  endfunction

  function automatic bytes_t expected_bytes(input bit is_proxy, input mode_e mode,
                                            input logic [47:0] node, input logic [47:0] member,
                                            input logic [7:0] dst_low, input int seq);
    bytes_t frame;
    frame = {8'h01, 8'h15, 8'h4E, 8'h00, 8'h01, dst_low};
    put_addr(frame, node);
    frame.push_back(8'h88);
    frame.push_back(8'hFB);
    frame.push_back(8'h00);
    frame.push_back(8'h01);
    frame.push_back(8'((seq >> 8) & 255));
    frame.push_back(8'(seq & 255));
    if (is_proxy) begin
      frame.push_back(8'(TlvHsr));
      frame.push_back(8'd6);
      put_addr(frame, member);
      frame.push_back(8'(TlvRedBox));
      frame.push_back(8'd6);
      put_addr(frame, node);
      frame.push_back(8'd0);
      frame.push_back(8'd0);
    end else begin
      frame.push_back(mode == MODE_PRP ? 8'(TlvPrp) : 8'(TlvHsr));
      frame.push_back(8'd6);
      put_addr(frame, node);
      frame.push_back(8'd0);
      frame.push_back(8'd0);
    end
    while (frame.size() < FrameLength) frame.push_back(8'd0);
    return frame;
  endfunction

  // SCHEDULE MODEL
  // The timer runs while any enable bit is set and ticks every interval.
  longint  cycle = 0;
  longint  run_cycles = 0;
  int      interval_us = 1;
  int      seq_model = 0;
  expect_t expected[$];
  int      ticks[NUM_PAIRS];
  int      rounds[NUM_PAIRS];
  int      lates[NUM_PAIRS];
  int      sent[NUM_PAIRS];
  int      frames_got[NUM_PAIRS];
  longint  pending_tick = -1;
  bit      pending_pairs[NUM_PAIRS];
  bit      strict_start = 1'b1;  // check the round start time against its tick
  int      max_start_delay = 0;
  int      max_gap_excess = -100;
  int      ready_percent = 100;
  longint  last_end = -1;

  function automatic bit supported(input mode_e mode);
    return mode == MODE_HSR || mode == MODE_PRP || mode == MODE_HSR_SAN || mode == MODE_HSR_PRP
        || mode == MODE_QUADBOX;
  endfunction

  function automatic bit redbox(input mode_e mode);
    return mode == MODE_HSR_SAN || mode == MODE_HSR_PRP;
  endfunction

  // A round's frames in the order the specification gives, numbered later.
  task automatic add_round(input int p, input longint tick);
    expect_t item;
    // A walk of the previous round ends at most about 140 cycles after its last frame.
    item.idle  = expected.size() == 0 && (last_end < 0 || tick - last_end > 200);
    item.pair  = p;
    item.entry = -1;
    item.tick  = tick;
    item.first = 1'b1;
    item.bytes = {};
    expected.push_back(item);
    if (redbox(pair_mode[p])) begin
      for (int e = 0; e < Entries; e++) begin
        if (table_valid[e] && table_pair[e] == 1'(p)) begin
          item.entry = e;
          item.first = 1'b0;
          item.idle  = 1'b0;
          expected.push_back(item);
        end
      end
    end
    rounds[p]++;
  endtask

  always @(posedge clk) begin
    cycle++;
    // The late decision of a tick shows one cycle after it.
    if (pending_tick >= 0) begin
      for (int p = 0; p < NUM_PAIRS; p++) begin
        if (pending_pairs[p]) begin
          if (evt.late[p]) lates[p]++;
          else add_round(p, pending_tick);
        end else begin
          check(!evt.late[p], $sformatf("late event of pair %0d without a tick", p));
        end
      end
      pending_tick = -1;
    end else if (rst_n && evt.late != '0) begin
      check(0, "late event without a tick");
    end
    for (int p = 0; p < NUM_PAIRS; p++) if (evt.sent[p]) sent[p]++;

    if (rst_n && cfg.enable != '0) begin
      run_cycles++;
      if (run_cycles % (longint'(CyclesPerUs) * (interval_us == 0 ? 1 : interval_us)) == 0) begin
        for (int p = 0; p < NUM_PAIRS; p++) begin
          pending_pairs[p] = cfg.enable[p] && supported(pair_mode[p]);
          if (pending_pairs[p]) ticks[p]++;
        end
        pending_tick = cycle;
      end
    end else begin
      run_cycles = 0;
    end
  end

  // RECEIVER
  bytes_t got;
  longint frame_start = -1;
  int     last_entry = -1;
  int     last_pair = -1;
  bit     in_frame = 1'b0;

  always @(posedge clk) begin
    if (rst_n && gen.valid && !in_frame && frame_start < 0) frame_start = cycle;
    if (rst_n && gen.valid && gen.ready) begin
      check(gen.word.sof == (got.size() == 0), "sof on the first word only");
      for (int lane = 0; lane < WORD_BYTES; lane++) got.push_back(gen.word.data[lane*8+:8]);
      in_frame = !gen.word.eof;
      if (gen.word.eof) begin
        expect_t want;
        check(got.size() == 64 && gen.word.last_bytes == LAST_W'(FrameLength % WORD_BYTES),
              $sformatf("frame of %0d words, last_bytes %0d", got.size() / 8,
                        gen.word.last_bytes));
        got = got[0:FrameLength-1];
        if (expected.size() == 0) begin
          check(0, "frame with no round due");
        end else begin
          want = expected.pop_front();
          want.bytes = expected_bytes(want.entry >= 0, pair_mode[want.pair],
                                      pair_addr[want.pair], want.entry >= 0 ?
                                      table_addr[want.entry] : 48'h0, cfg.dst_low, seq_model);
          seq_model = (seq_model + 1) % 65536;
          check(got == want.bytes, $sformatf("frame of pair %0d entry %0d: got %p want %p",
                                             want.pair, want.entry, got, want.bytes));
          check(gen_dest == 4'(want.pair), $sformatf("gen_dest %0d for pair %0d", gen_dest,
                                                     want.pair));
          frames_got[want.pair]++;
          if (want.first && want.idle && strict_start) begin
            int delay;
            delay = int'(frame_start - want.tick);
            if (delay > max_start_delay) max_start_delay = delay;
            check(delay >= 1 && delay <= 4, $sformatf("round offered %0d cycles after its tick",
                                                      delay));
          end
          // One entry per cycle: the next proxy frame follows within its index distance.
          if (!want.first && gen.ready === 1'b1 && ready_percent == 100 && last_pair == want.pair) begin
            int excess;
            excess = int'(frame_start - last_end) - (want.entry - last_entry);
            if (excess > max_gap_excess) max_gap_excess = excess;
            check(excess <= 4, $sformatf("entry %0d offered %0d cycles after entry %0d",
                                         want.entry, frame_start - last_end, last_entry));
          end
          last_entry = want.entry;
          last_pair  = want.pair;
        end
        last_end = cycle;
        frame_start = -1;
        got = {};
      end
    end
  end

  // STREAM SINK
  always @(negedge clk) begin
    gen.ready <= $urandom_range(99) < ready_percent;
  end

  // SCENARIO HELPERS
  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic set_interval(input int us);
    interval_us = us;
    cfg.interval_us = SUP_INTERVAL_W'(us);
    wait_cycles(2);
  endtask

  task automatic clear_table();
    for (int e = 0; e < Entries; e++) begin
      table_valid[e] = 1'b0;
      table_pair[e]  = 1'b0;
      table_addr[e]  = 48'h0;
    end
  endtask

  task automatic put_entry(input int e, input bit valid, input bit pair, input logic [47:0] addr);
    table_valid[e] = valid;
    table_pair[e]  = pair;
    table_addr[e]  = addr;
  endtask

  task automatic reset_counts();
    for (int p = 0; p < NUM_PAIRS; p++) begin
      ticks[p] = 0;
      rounds[p] = 0;
      lates[p] = 0;
      sent[p] = 0;
      frames_got[p] = 0;
    end
  endtask

  // Stop, let the last round drain and check that every expected frame came.
  task automatic finish_phase(input string name, input int late_expected[NUM_PAIRS]);
    cfg.enable = '0;
    ready_percent = 100;
    wait_cycles(600);
    check(expected.size() == 0, $sformatf("%s: %0d expected frames never came", name,
                                          expected.size()));
    expected = {};
    for (int p = 0; p < NUM_PAIRS; p++) begin
      check(ticks[p] == rounds[p] + lates[p], $sformatf("%s: pair %0d ticks %0d rounds %0d late %0d",
                                                        name, p, ticks[p], rounds[p], lates[p]));
      check(lates[p] == late_expected[p], $sformatf("%s: pair %0d late %0d, expected %0d", name, p,
                                                    lates[p], late_expected[p]));
      check(sent[p] == frames_got[p], $sformatf("%s: pair %0d sent events %0d, frames %0d", name,
                                                p, sent[p], frames_got[p]));
    end
    $display("%s: ticks %0d/%0d, frames %0d/%0d, late %0d/%0d", name, ticks[0], ticks[1],
             frames_got[0], frames_got[1], lates[0], lates[1]);
    reset_counts();
  endtask

  // SCENARIOS
  int no_late[NUM_PAIRS] = '{0, 0};

  initial begin
    int late_count[NUM_PAIRS];
    bit in_progress;
    int after_disable;
    int seq_start;

    cfg = '0;
    cfg.interval_us = 24'd2_000_000;
    pair_mode[0] = MODE_HSR;
    pair_mode[1] = MODE_HSR;
    pair_addr[0] = 48'h0015_4EA0_0001;
    pair_addr[1] = 48'h0015_4EB0_0002;
    proxy.walk_valid = 1'b0;
    clear_table();
    reset_counts();
    wait_cycles(5);
    rst_n = 1'b1;

    // Off after reset: nothing at all, even with a short interval.
    set_interval(1);
    wait_cycles(3000);
    check(frames_got[0] + frames_got[1] == 0 && !gen.valid, "no frame while disabled");
    finish_phase("off", no_late);

    // HSR node, own frames of pair 0 under backpressure
    cfg.dst_low = 8'h00;
    set_interval(3);
    ready_percent = 60;
    strict_start = 1'b0;
    cfg.enable = 2'b01;
    wait_cycles(4 * 3 * CyclesPerUs + 50);
    check(frames_got[0] == 4, $sformatf("HSR pair 0: %0d frames in 4 intervals", frames_got[0]));
    finish_phase("hsr own", no_late);

    // PRP node, pair 1, another destination byte, start time of each round
    strict_start = 1'b1;
    pair_mode[1] = MODE_PRP;
    cfg.dst_low = 8'h5A;
    set_interval(2);
    cfg.enable = 2'b10;
    wait_cycles(5 * 2 * CyclesPerUs + 50);
    check(frames_got[1] == 5, $sformatf("PRP pair 1: %0d frames in 5 intervals", frames_got[1]));
    finish_phase("prp own", no_late);

    // Both pairs, pair 0 an HSR-SAN RedBox with proxy nodes of both pairs in the table
    pair_mode[0] = MODE_HSR_SAN;
    pair_mode[1] = MODE_PRP;
    cfg.dst_low = 8'h01;
    put_entry(0, 1, 0, 48'h0200_0000_0000);
    put_entry(1, 1, 0, 48'h0200_0000_0001);
    put_entry(2, 1, 1, 48'h0200_0000_0102);
    put_entry(5, 0, 0, 48'h0200_0000_0005);
    put_entry(40, 1, 0, 48'h0200_0000_0040);
    put_entry(41, 1, 0, 48'h0200_0000_0041);
    put_entry(42, 1, 0, 48'h0200_0000_0042);
    put_entry(100, 1, 1, 48'h0200_0000_0100);
    put_entry(126, 0, 1, 48'h0200_0000_0126);
    put_entry(127, 1, 0, 48'h0200_0000_0127);
    set_interval(10);
    cfg.enable = 2'b11;
    wait_cycles(3 * 10 * CyclesPerUs + 600);
    check(frames_got[0] == 3 * 7 && frames_got[1] == 3,
          $sformatf("RedBox and PRP pairs: %0d and %0d frames", frames_got[0], frames_got[1]));
    finish_phase("redbox both pairs", no_late);
    $display("largest start delay %0d cycles, largest walk gap excess %0d cycles", max_start_delay,
             max_gap_excess);

    // HSR-PRP RedBox on pair 1, a new table between rounds, random backpressure
    strict_start = 1'b0;
    pair_mode[0] = MODE_HSR;
    pair_mode[1] = MODE_HSR_PRP;
    cfg.dst_low = 8'hFF;
    ready_percent = 50;
    set_interval(8);
    cfg.enable = 2'b10;
    wait_cycles(4 * CyclesPerUs);
    for (int round = 0; round < 4; round++) begin
      // Half an interval after a tick, the round is over and the table may change.
      wait_cycles(8 * CyclesPerUs);
      clear_table();
      for (int e = 0; e < Entries; e++) begin
        if ($urandom_range(99) < 15) begin
          put_entry(e, $urandom_range(99) < 80, 1'($urandom_range(1)), {16'h0300, 32'($urandom)});
        end
      end
    end
    wait_cycles(8 * CyclesPerUs);
    check(rounds[1] == 5 && frames_got[1] > 5, $sformatf("HSR-PRP: %0d rounds, %0d frames",
                                                         rounds[1], frames_got[1]));
    finish_phase("hsr-prp random tables", no_late);

    // A stalled mux: ticks during the stall are late, one round is sent after it.
    clear_table();
    pair_mode[0] = MODE_HSR;
    ready_percent = 0;
    wait_cycles(2);
    set_interval(0);  // acts as 1
    cfg.enable = 2'b01;
    wait_cycles(5 * CyclesPerUs + 100);
    check(frames_got[0] == 0, "no frame while the mux stalls");
    ready_percent = 100;
    wait_cycles(CyclesPerUs / 2);
    check(frames_got[0] == 1, $sformatf("%0d frames right after the stall", frames_got[0]));
    wait_cycles(CyclesPerUs);
    late_count = '{4, 0};
    finish_phase("stall", late_count);

    // A long round with a one-microsecond interval: some ticks find it running.
    pair_mode[0] = MODE_HSR_SAN;
    for (int e = 0; e < Entries; e += 2) put_entry(e, 1, 0, {16'h0400, 32'(e)});
    ready_percent = 100;
    set_interval(1);
    cfg.enable = 2'b01;
    wait_cycles(20 * CyclesPerUs);
    in_progress = gen.valid || in_frame;
    after_disable = frames_got[0];
    cfg.enable = '0;
    wait_cycles(1200);
    after_disable = frames_got[0] - after_disable;
    check(after_disable == int'(in_progress),
          $sformatf("long rounds: %0d frames after the disable, %0d in progress", after_disable,
                    in_progress));
    expected = {};
    check(lates[0] > 0 && ticks[0] == rounds[0] + lates[0],
          $sformatf("long rounds: %0d ticks, %0d rounds, %0d late", ticks[0], rounds[0], lates[0]));
    late_count = '{lates[0], 0};
    finish_phase("long rounds", late_count);

    // Clearing the enable bit in the middle of a walk ends the round after the frame in progress.
    clear_table();
    for (int e = 0; e < Entries; e += 5) put_entry(e, 1, 0, {16'h0500, 32'(e)});
    ready_percent = 70;
    set_interval(4);
    cfg.enable = 2'b01;
    wait_cycles(4 * CyclesPerUs + 120);
    in_progress = gen.valid || in_frame;
    after_disable = frames_got[0];
    cfg.enable = '0;
    wait_cycles(3 * 4 * CyclesPerUs);
    after_disable = frames_got[0] - after_disable;
    check(after_disable == int'(in_progress),
          $sformatf("%0d frames after the disable, %0d in progress", after_disable, in_progress));
    check(frames_got[0] > 1 && frames_got[0] < 27, $sformatf("%0d frames before the disable",
                                                            frames_got[0]));
    expected = {};
    finish_phase("disable in the walk", no_late);

    // QuadBox pairs send their own frame on their own ring at every tick, with no proxy frame
    // even when the table holds entries of the pair.
    pair_mode[0] = MODE_QUADBOX;
    pair_mode[1] = MODE_QUADBOX;
    put_entry(3, 1, 0, 48'h0015_4EC0_0003);
    put_entry(70, 1, 1, 48'h0015_4EC0_0046);
    set_interval(2);
    cfg.enable = 2'b11;
    wait_cycles(5 * 2 * CyclesPerUs + 50);
    check(ticks[0] == 5 && ticks[1] == 5, $sformatf("QuadBox ticks %0d/%0d, expected 5", ticks[0],
                                                     ticks[1]));
    check(frames_got[0] == 5 && frames_got[1] == 5, $sformatf("QuadBox frames %0d/%0d, expected 5",
                                                              frames_got[0], frames_got[1]));
    finish_phase("quadbox", no_late);
    clear_table();

    // The supervision count wraps after 0xFFFF: 513 rounds of 128 frames.
    pair_mode[0] = MODE_HSR_SAN;
    clear_table();
    for (int e = 0; e < Entries - 1; e++) put_entry(e + 1, 1, 0, {16'h0600, 32'(e * 7919)});
    seq_start = seq_model;
    set_interval(4);
    cfg.enable = 2'b01;
    wait_cycles(513 * 4 * CyclesPerUs + 1500);
    check(frames_got[0] == 513 * 128 && seq_model == (seq_start + 513 * 128) % 65536,
          $sformatf("wrap: %0d frames, count now %0d from %0d", frames_got[0], seq_model,
                    seq_start));
    finish_phase("count wrap", no_late);

    $display("supgen: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("supgen unit test failed");
    $finish;
  end

endmodule
