// Unit testbench of the transparent clock rewriter.
`timescale 1ns / 1ps

module tb;
  import rsp_pkg::*;

  localparam int NumFrames = 2000;
  localparam int LostEventFrame = 700;
  localparam int ResetFrames = 4000;
  // The MAC starts with the preamble and two words in hand, about 77 cycles of
  // line time, so a started frame must never wait that long for a word.
  localparam int UnderrunGap = 48;
  localparam int StallBound = 500;  // cycles from sof to eof on the output, dropped frames too
  localparam int MinCases = 10;  // hits of every transmit reset case

  typedef enum int {
    RESET_RANDOM,
    RESET_WITH_EVENT,  // rises in the cycle of an egress event
    RESET_AFTER_SOF,   // rises in the cycle after a sof was taken
    RESET_WHILE_HELD   // rises while correctionField words are held
  } reset_kind_e;

  typedef byte unsigned bytes_t[$];

  class frame_c;
    bytes_t data;
    logic [63:0] meta[$];
    action_t act;
    bit err;
    bit rx_valid;
    logic [47:0] rx_res;
    logic [47:0] tx_res;
    bit lose_event;
    bit dropped;  // dropped by the MAC at a transmit reset
    int sof_cycle;
    int ptp_pos;
    bit is_ptp;
    logic [3:0] msg;
    logic [63:0] fu_corr;
    logic [79:0] pot;
  endclass

  logic clk = 0;
  logic rst_n = 0;
  logic tx_in_reset = 0;
  always #1.25 clk = ~clk;

  rsp_stream_if in_s ();
  rsp_stream_if out_s ();
  rsp_ts_if ts_s ();
  rsp_cfg_if cfg_s ();
  rsp_ts_if req_ts_s ();

  rsp_tc #(.PORT(2)) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .tx_in_reset(tx_in_reset),
      .in_i(in_s),
      .out_o(out_s),
      .tx_ts_i(ts_s),
      .cfg(cfg_s),
      .req_ts_o(req_ts_s)
  );

  frame_c expect_q[$];
  frame_c event_q[$];  // frames started on the wire, waiting for their event
  int passed = 0, failed = 0;
  int checked_corr = 0, checked_convert = 0, checked_err = 0;
  int dropped = 0, first_after_reset = 0, underruns = 0, stalls = 0;
  int reset_hits[4] = '{default: 0};  // by reset_kind_e
  int resets_ending_on_sof = 0;

  function automatic bytes_t rnd(int n);
    bytes_t r;
    repeat (n) r.push_back(8'($urandom));
    return r;
  endfunction

  function automatic frame_c make_frame(int index);
    frame_c f = new();
    bit vlan, hsr;
    bytes_t hdr;
    int pick;
    bit carry_chain;
    vlan = $urandom_range(0, 1);
    hsr = $urandom_range(0, 1);
    f.data = rnd(12);
    if (vlan) f.data = {f.data, 8'h81, 8'h00, rnd(2)};
    if (hsr) f.data = {f.data, 8'h89, 8'h2F, rnd(4)};
    pick = $urandom_range(0, 9);
    f.is_ptp = pick != 0;
    f.data = {f.data, f.is_ptp ? 8'h88 : 8'h08, f.is_ptp ? 8'hF7 : 8'h00};
    f.ptp_pos = f.data.size();
    f.msg = (pick < 6) ? PTP_SYNC : ((pick < 8) ? PTP_PDELAY_RESP : PTP_FOLLOW_UP);
    hdr = rnd(44);
    hdr[0] = {4'h1, f.msg};
    // Bits 47:0 of the correctionField all ones, so the carry of the
    // residence runs through both split points of the add.
    carry_chain = $urandom_range(0, 3) == 0;
    if (carry_chain) for (int j = 10; j < 16; j++) hdr[j] = 8'hFF;
    f.data = {f.data, hdr};
    if ($urandom_range(0, 3) == 0) f.data = {f.data, rnd($urandom_range(0, 200))};
    while (f.data.size() < 60) f.data.push_back(0);
    f.act = '0;
    f.act.ingress = port_t'($urandom_range(0, 6));
    f.act.ptp_event = f.is_ptp ? ($urandom_range(0, 5) != 0) : ($urandom_range(0, 5) == 0);
    f.act.ptp_convert = f.act.ptp_event && (f.msg == PTP_SYNC) && $urandom_range(0, 2) == 0;
    f.err = $urandom_range(0, 19) == 0;
    f.rx_valid = $urandom_range(0, 29) != 0;
    f.rx_res = 48'({$urandom, $urandom});
    if ($urandom_range(0, 3) == 0) f.rx_res = 48'hFFFF_FFFF_FFFF - 48'($urandom_range(0, 1 << 20));
    f.tx_res = f.rx_res + 48'($urandom_range(10000, 1 << 28));
    f.lose_event = index == LostEventFrame;
    f.fu_corr = carry_chain ? 64'(16'($urandom)) << 48 : {$urandom, $urandom};
    f.pot = {16'($urandom), $urandom, $urandom};
    begin
      meta0_t m;
      m = '0;
      m.rx_res = f.rx_res;
      m.rx_valid = f.rx_valid;
      m.port = f.act.ingress;
      f.meta.push_back(m);
    end
    if (f.act.ptp_convert) begin
      f.meta.push_back(f.fu_corr);
      f.meta.push_back(64'(f.pot[79:32]));
      f.meta.push_back(64'(f.pot[31:0]));
    end
    return f;
  endfunction

  // Independent expectation from the IEEE 1588 field layout.
  function automatic bytes_t expected(frame_c f, output bit err);
    bytes_t r = f.data;
    logic [63:0] corr;
    int p = f.ptp_pos;
    err = f.err;
    if (!f.act.ptp_event) return r;
    if (!f.rx_valid || f.lose_event) begin
      err = 1;
      return r;
    end
    if (!f.is_ptp) return r;
    for (int j = 0; j < 8; j++) corr[63-8*j-:8] = r[p+8+j];
    begin
      logic [47:0] residence;
      residence = f.tx_res - f.rx_res;
      corr = corr + {16'h0, residence};
    end
    if (f.msg == PTP_SYNC && f.act.ingress < 6)
      corr = corr + {{32{cfg_s.tport[f.act.ingress].link_delay[31]}}, cfg_s.tport[f.act.ingress].link_delay};
    if (f.act.ptp_convert) begin
      corr = corr + f.fu_corr;
      r[p+6][1] = 1'b0;
      for (int j = 0; j < 10; j++) r[p+34+j] = f.pot[79-8*j-:8];
    end
    for (int j = 0; j < 8; j++) r[p+8+j] = corr[63-8*j-:8];
    return r;
  endfunction

  task automatic drive_word(word_t w, action_t a);
    while ($urandom_range(0, 4) == 0) @(negedge clk);
    in_s.valid = 1;
    in_s.word = w;
    in_s.act = a;
    forever begin
      #1;
      if (in_s.ready) begin
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    in_s.valid = 0;
  endtask

  task automatic send(frame_c f, int cut_after = -1);
    word_t w;
    int words = (f.data.size() + 7) / 8;
    foreach (f.meta[i]) begin
      w = '0;
      w.data = f.meta[i];
      w.meta = 1;
      w.sof = i == 0;
      drive_word(w, f.act);
    end
    for (int i = 0; i < words; i++) begin
      if (i == cut_after) return;
      w = '0;
      for (int b = 0; b < 8; b++) if (8 * i + b < f.data.size()) w.data[8*b+:8] = f.data[8*i+b];
      if (i == words - 1) begin
        w.eof = 1;
        w.last_bytes = 3'(f.data.size() % 8);
        w.err = f.err;
      end
      drive_word(w, f.act);
    end
  endtask

  // MAC MODEL
  // Starts a frame after two words and raises its event 4 to 40 cycles later.
  // A transmit reset drops every frame open on the output or waiting for its
  // event, and a sof taken in a reset cycle if the reset is still seen in the
  // next cycle, as the MAC's input register does. Events of frames taken after
  // the reset wait until the flush of the port FIFO has ended.
  bytes_t got;
  int got_words;
  frame_c cur;
  bit cur_open = 0;
  bit cur_started = 0;  // event of the open frame given
  int last_word_cycle = 0;
  int pending_delay[$];
  int cycle = 0;
  bit resets_on = 0;
  bit after_reset = 0;  // no event frame checked since the last reset
  int flush_end = 0;

  task automatic drop_all(frame_c emitted);
    foreach (event_q[i]) event_q[i].dropped = 1;
    event_q = {};
    pending_delay = {};
    if (cur_open) cur.dropped = 1;
    if (emitted != null) emitted.dropped = 1;
  endtask

  initial begin
    reset_kind_e kind;
    int reset_left;
    int wait_left;
    int quiet_left;
    bit end_on_sof;
    bit sof_taken;
    bit sof_in_reset;
    frame_c emitted;
    ts_s.valid = 0;
    ts_s.ts = '0;
    out_s.ready = 1;
    kind = RESET_RANDOM;
    reset_left = 0;
    wait_left = 2000;
    quiet_left = 0;
    end_on_sof = 0;
    sof_taken = 0;
    sof_in_reset = 0;
    forever begin
      @(negedge clk);
      cycle++;
      ts_s.valid = 0;
      emitted = null;
      if (pending_delay.size() != 0) begin
        if (pending_delay[0] == 0) begin
          if (cycle >= flush_end) begin
            emitted = event_q.pop_front();
            void'(pending_delay.pop_front());
            if (cur_open && emitted == cur) begin
              cur_started = 1;
              last_word_cycle = cycle;
            end
            if (!emitted.lose_event) begin
              ts_s.valid = 1;
              ts_s.ts.res = {16'($urandom), emitted.tx_res};
            end
          end
        end else begin
          pending_delay[0]--;
        end
      end

      // TRANSMIT RESET
      if (tx_in_reset) begin
        reset_left--;
        if ((end_on_sof && sof_in_reset) || reset_left == 0) begin
          if (end_on_sof && sof_in_reset) resets_ending_on_sof++;
          tx_in_reset = 0;
          flush_end = cycle + $urandom_range(4, 12);
          kind = reset_kind_e'($urandom_range(0, 3));
          wait_left = 2000;
          quiet_left = $urandom_range(20, 1500);
        end
      end else if (quiet_left != 0) begin
        quiet_left--;
      end else if (resets_on) begin
        bit start;
        wait_left--;
        unique case (kind)
          RESET_WITH_EVENT: start = ts_s.valid;
          RESET_AFTER_SOF: start = sof_taken;
          RESET_WHILE_HELD: start = int'(u_dut.state) == 1;  // TC_WAIT
          default: start = $urandom_range(0, 99) == 0;
        endcase
        if (start || wait_left == 0) begin
          if (start) reset_hits[int'(kind)]++;
          tx_in_reset = 1;
          reset_left = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 4) : $urandom_range(5, 300);
          end_on_sof = $urandom_range(0, 2) == 0;
          sof_in_reset = 0;
          after_reset = 1;
        end
      end
      if (tx_in_reset) drop_all(emitted);
      sof_taken = 0;

      // UNDERRUN
      if (cur_open && cur_started && !cur.dropped && !cur.lose_event &&
          cycle - last_word_cycle == UnderrunGap) begin
        failed++;
        underruns++;
        $display("FAIL underrun: no word of a started frame for %0d cycles", UnderrunGap);
      end

      out_s.ready = $urandom_range(0, 3) != 0;
      #1;
      if (rst_n && out_s.valid && out_s.ready) begin
        if (out_s.word.meta) begin
          $display("FAIL meta word on output");
          failed++;
        end
        if (out_s.word.sof) begin
          got = {};
          got_words = 0;
          cur = expect_q.pop_front();
          cur.sof_cycle = cycle;
          cur_open = 1;
          cur_started = 0;
          sof_taken = 1;
          sof_in_reset = tx_in_reset;
        end
        for (int b = 0; b < ((out_s.word.eof && out_s.word.last_bytes != 0) ? int'(out_s.word.last_bytes) : 8); b++)
          got.push_back(out_s.word.data[8*b+:8]);
        got_words++;
        last_word_cycle = cycle;
        if (got_words == 2 && !cur.dropped) begin
          event_q.push_back(cur);
          pending_delay.push_back($urandom_range(4, 40));
        end
        if (out_s.word.eof) begin
          bytes_t want;
          bit want_err;
          cur_open = 0;
          want = expected(cur, want_err);
          if (!cur.lose_event && cycle - cur.sof_cycle > StallBound) begin
            failed++;
            stalls++;
            $display("FAIL frame held %0d cycles from sof to eof", cycle - cur.sof_cycle);
          end
          if (cur.dropped) begin
            dropped++;
          end else if (out_s.word.err != want_err || (!want_err && got != want)) begin
            failed++;
            $display("FAIL ptp %0d msg %0d event %0d convert %0d pos %0d: err %0d/%0d", cur.is_ptp, cur.msg,
                     cur.act.ptp_event, cur.act.ptp_convert, cur.ptp_pos, out_s.word.err, want_err);
            for (int i = 0; i < got.size(); i++)
              if (got[i] != want[i]) begin
                $display("  byte %0d got %02x want %02x", i, got[i], want[i]);
                break;
              end
          end else begin
            passed++;
            if (want_err) checked_err++;
            else if (cur.act.ptp_convert && cur.is_ptp) checked_convert++;
            else if (cur.act.ptp_event && cur.is_ptp) checked_corr++;
            if (after_reset && !want_err && cur.act.ptp_event && cur.is_ptp) begin
              first_after_reset++;
              after_reset = 0;
            end
          end
        end
      end
    end
  end

  initial begin
    frame_c f;
    in_s.valid = 0;
    for (int p = 0; p < NUM_GMII; p++) begin
      cfg_s.tport[p] = '0;
      cfg_s.tport[p].link_delay = 32'($signed($urandom_range(0, 1 << 24)) - (1 << 23));
    end
    repeat (5) @(negedge clk);
    rst_n = 1;
    for (int i = 0; i < NumFrames; i++) begin
      f = make_frame(i);
      while (i == LostEventFrame && !(f.is_ptp && f.act.ptp_event && f.rx_valid)) f = make_frame(i);
      if (i == NumFrames / 2) begin
        // Reset while a frame is half sent, then the next one at once. The half frame is
        // expected too, because its first words can leave before the reset.
        expect_q.push_back(f);
        send(f, 4);
        rst_n = 0;
        repeat (4) @(negedge clk);
        expect_q = {};
        event_q = {};
        pending_delay = {};
        cur_open = 0;
        rst_n = 1;
        f = make_frame(i);
      end
      expect_q.push_back(f);
      send(f);
    end
    repeat (20000) @(negedge clk);

    // TRANSMIT RESETS
    // Whole frames around the resets must keep exact corrections and leave
    // without a stall, so every event stays paired with its own frame.
    $display("tc: %0d passed before the transmit resets", passed);
    resets_on = 1;
    for (int i = 0; i < ResetFrames; i++) begin
      f = make_frame(-1);
      expect_q.push_back(f);
      send(f);
    end
    repeat (2000) @(negedge clk);
    resets_on = 0;
    repeat (20000) @(negedge clk);
    $display("tc: %0d resets ended after a sof in their last cycle, %0d frames dropped", resets_ending_on_sof,
             dropped);
    $display("tc: %0d event frames first after a reset", first_after_reset);
    $display("tc: %0d underruns, %0d stalls", underruns, stalls);
    foreach (reset_hits[k]) begin
      reset_kind_e kind;
      kind = reset_kind_e'(k);
      $display("tc: %0d resets %s", reset_hits[k], kind.name());
      if (reset_hits[k] < MinCases) begin
        failed++;
        $display("FAIL too few resets %s", kind.name());
      end
    end
    if (resets_ending_on_sof < MinCases || first_after_reset < MinCases) begin
      failed++;
      $display("FAIL too few resets ending on a sof or event frames after a reset");
    end
    if (expect_q.size() != 0) begin
      failed += expect_q.size();
      $display("FAIL %0d frames missing", expect_q.size());
    end
    $display("tc: corrected %0d, converted %0d, errored %0d", checked_corr, checked_convert, checked_err);
    $display("tc: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tc test failed");
    $finish;
  end

  // CYCLE WATCHDOG
  rsp_unit_watchdog #(
      .CYCLES(4_000_000)
  ) u_watchdog (
      .clk(clk)
  );

endmodule
