// Unit testbench of the ingress classifier.
`timescale 1ns / 1ps

module tb;
  import rsp_pkg::*;

  localparam int NumFrames = 3000;
  localparam int Port = 6;

  typedef byte unsigned bytes_t[$];

  class frame_c;
    bytes_t data;
    bit err;
    ts_t ts;
    bit ts_valid;
    logic [3:0] dest;
    bit cfg;
    handle_t handle;
    bit admitted;
    string kind;
  endclass

  logic clk = 0;
  logic rst_n = 0;
  logic [3:0] in_dest;
  logic cfg_idx = 0;
  logic busy;
  always #1.25 clk = ~clk;

  rsp_stream_if in_s ();
  rsp_stream_if out_s ();
  rsp_ts_if ts_s ();
  rsp_admit_if adm_s ();
  rsp_hdr_if hdr_s ();
  rsp_end_if end_s ();
  rsp_ptp_if ptp_s ();

  rsp_classifier #(.PORT(Port)) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_i(in_s),
      .in_ts_i(ts_s),
      .in_dest(in_dest),
      .in_gen(1'b0),
      .cfg_idx(cfg_idx),
      .busy(busy),
      .out_o(out_s),
      .admit_i(adm_s),
      .hdr_o(hdr_s),
      .end_o(end_s),
      .ptp_o(ptp_s)
  );

  frame_c out_q[$], hdr_q[$], end_q[$], ptp_q[$], adm_q[$];
  int passed = 0, failed = 0;
  int n_prp = 0, n_ptp = 0, n_sup = 0, n_hsr_bad = 0, n_short = 0, n_lookalike = 0;
  int n_lsdu_err = 0;

  function automatic bytes_t rnd(int n);
    bytes_t r;
    repeat (n) r.push_back(8'($urandom));
    return r;
  endfunction

  function automatic int fbyte(bytes_t d, int k);
    return (k < d.size()) ? int'(d[k]) : 0;
  endfunction

  function automatic int be(bytes_t d, int k, int n);
    int v = 0;
    for (int i = 0; i < n; i++) v = (v << 8) | fbyte(d, k + i);
    return v;
  endfunction

  function automatic logic [79:0] be80(bytes_t d, int k);
    logic [79:0] v = '0;
    for (int i = 0; i < 10; i++) v = {v[71:0], 8'(fbyte(d, k + i))};
    return v;
  endfunction

  function automatic logic [63:0] be64(bytes_t d, int k);
    logic [63:0] v = '0;
    for (int i = 0; i < 8; i++) v = {v[55:0], 8'(fbyte(d, k + i))};
    return v;
  endfunction

  // FRAME GENERATION
  function automatic frame_c make_frame();
    frame_c f = new();
    bit vlan, hsr;
    int kind, lsdu, body;
    vlan = $urandom_range(0, 2) == 0;
    hsr = $urandom_range(0, 1);
    kind = $urandom_range(0, 9);
    f.data = rnd(12);
    if (vlan) f.data = {f.data, 8'h81, 8'h00, rnd(2)};
    if (hsr) f.data = {f.data, 8'h89, 8'h2F, rnd(4)};
    case (kind)
      0, 1, 2: begin  // PTP
        bytes_t msg;
        logic [3:0] types[7] = '{PTP_SYNC, PTP_FOLLOW_UP, PTP_ANNOUNCE, PTP_PDELAY_REQ,
                                  PTP_PDELAY_RESP, PTP_PDELAY_RESP_FU, PTP_DELAY_REQ};
        f.kind = "ptp";
        msg = rnd(64);
        msg[0] = {4'h1, types[$urandom_range(0, 6)]};
        f.data = {f.data, 8'h88, 8'hF7, msg[0:$urandom_range(10, 63)]};
      end
      3: begin  // supervision
        f.kind = "supervision";
        f.data[0:4] = '{8'h01, 8'h15, 8'h4E, 8'h00, 8'h01};
        f.data = {f.data, 8'h88, 8'hFB, rnd($urandom_range(30, 60))};
      end
      4, 5: begin  // PRP trailer, valid or a look-alike
        f.kind = "prp";
        if (!hsr) begin
          f.data = {f.data, 8'h08, 8'h00, rnd($urandom_range(20, 300))};
          while (f.data.size() < 54) f.data.push_back(0);
          lsdu = f.data.size() + 6 - 14 - (vlan ? 4 : 0);
          begin
            byte unsigned lan_size;
            lan_size = {($urandom_range(0, 1) ? 4'hA : 4'hB), 4'(lsdu >> 8)};
            f.data = {f.data, rnd(2), lan_size, 8'(lsdu), 8'h88, 8'hFB};
          end
          if (kind == 5) begin
            f.kind = "lookalike";
            case ($urandom_range(0, 2))
              0: f.data[$-3] = f.data[$-3] ^ 8'h01;
              1: f.data[$-3][7:4] = 4'h5;
              default: f.data[$-1] = 8'hFA;
            endcase
          end
        end else begin
          f.data = {f.data, 8'h08, 8'h00, rnd($urandom_range(20, 300))};
        end
      end
      6: begin  // short or runt
        f.kind = "short";
        f.data = f.data[0:$urandom_range(0, f.data.size() - 1)];
        if ($urandom_range(0, 1)) f.data = {f.data, rnd($urandom_range(0, 12))};
      end
      default: begin
        f.kind = "data";
        f.data = {f.data, rnd($urandom_range(2, 1400))};
      end
    endcase
    while (f.kind != "short" && f.data.size() < 60) f.data.push_back(0);

    // Correct the HSR LSDU size on most tagged frames, leave it random on some
    // and put it off by 1 to 20 bytes either way on others.
    if (hsr && f.data.size() >= (vlan ? 20 : 16) && $urandom_range(0, 5) != 0) begin
      int t = vlan ? 16 : 12;
      lsdu = f.data.size() - 14 - (vlan ? 4 : 0);
      if ($urandom_range(0, 4) == 0) begin
        lsdu += $urandom_range(0, 1) ? $urandom_range(1, 20) : -$urandom_range(1, 20);
        f.kind = {f.kind, " lsdu"};
      end
      f.data[t+2][3:0] = 4'(lsdu >> 8);
      f.data[t+3] = 8'(lsdu);
    end
    f.err = $urandom_range(0, 19) == 0;
    f.ts = {$urandom, $urandom, $urandom, $urandom, $urandom};
    f.ts_valid = $urandom_range(0, 9) != 0;
    f.dest = 4'($urandom);
    f.cfg = $urandom_range(0, 1);
    return f;
  endfunction

  // EXPECTED RECORDS
  // A parsed HSR tag whose LSDU size is wrong makes the frame errored.
  function automatic bit lsdu_bad(frame_c f);
    int len = f.data.size();
    bit vlan, hsr;
    int t;
    vlan = len >= 14 && be(f.data, 12, 2) == 16'h8100;
    t = vlan ? 16 : 12;
    hsr = len >= t + 2 && be(f.data, t, 2) == 16'h892F;
    return hsr && len >= t + 8 && (be(f.data, t + 2, 2) & 12'hFFF) != len - 14 - (vlan ? 4 : 0);
  endfunction

  task automatic check_hdr(frame_c f, hdr_rec_t r);
    int len = f.data.size();
    bit vlan, hsr, known, ptp, complete;
    int t, et_off, et;
    hdr_rec_t w;
    vlan = len >= 14 && be(f.data, 12, 2) == 16'h8100;
    t = vlan ? 16 : 12;
    hsr = len >= t + 2 && be(f.data, t, 2) == 16'h892F;
    et_off = t + (hsr ? 6 : 0);
    known = len >= et_off + 2;
    et = be(f.data, et_off, 2);
    ptp = known && et == 16'h88F7;
    complete = known && (!ptp || len >= et_off + 10);
    w = '0;
    w.port = Port;
    w.handle = f.handle;
    w.admitted = f.admitted;
    w.cfg_set = f.cfg;
    w.complete = complete;
    w.host_dest = f.dest;
    if (complete) begin
      w.dst = {8'(fbyte(f.data, 0)), 8'(fbyte(f.data, 1)), 8'(fbyte(f.data, 2)),
               8'(fbyte(f.data, 3)), 8'(fbyte(f.data, 4)), 8'(fbyte(f.data, 5))};
      w.src = {8'(fbyte(f.data, 6)), 8'(fbyte(f.data, 7)), 8'(fbyte(f.data, 8)),
               8'(fbyte(f.data, 9)), 8'(fbyte(f.data, 10)), 8'(fbyte(f.data, 11))};
      w.vlan = vlan;
      w.pcp = 3'(fbyte(f.data, 14) >> 5);
      w.vid = 12'(be(f.data, 14, 2));
      w.hsr = hsr;
      w.hsr_path = 4'(fbyte(f.data, t + 2) >> 4);
      w.hsr_lsdu = 12'(be(f.data, t + 2, 2));
      w.hsr_seq = 16'(be(f.data, t + 4, 2));
      w.ethertype = 16'(et);
      w.ptp = ptp;
      w.ptp_msg = ptp ? 4'(fbyte(f.data, et_off + 2)) : 4'h0;
      w.ptp_two_step = ptp ? fbyte(f.data, et_off + 8) >> 1 & 1 : 1'b0;
      w.supervision = et == 16'h88FB && be(f.data, 0, 4) == 32'h01154E00 && fbyte(f.data, 4) == 1;
      // Fields that do not apply are compared as the design leaves them.
      if (!vlan) begin
        w.pcp = r.pcp;
        w.vid = r.vid;
      end
      if (!hsr) begin
        w.hsr_path = r.hsr_path;
        w.hsr_lsdu = r.hsr_lsdu;
        w.hsr_seq = r.hsr_seq;
      end
    end else begin
      w = r;
      w.port = Port;
      w.handle = f.handle;
      w.admitted = f.admitted;
      w.cfg_set = f.cfg;
      w.complete = 1'b0;
      w.host_dest = f.dest;
    end
    if (r !== w) begin
      failed++;
      $display("FAIL hdr %s len %0d:\n got  %p\n want %p", f.kind, len, r, w);
    end else passed++;
  endtask

  task automatic check_end(frame_c f, end_rec_t r);
    int len = f.data.size();
    bit vlan, hsr, prp;
    int t, lsdu_ok;
    end_rec_t w;
    vlan = len >= 14 && be(f.data, 12, 2) == 16'h8100;
    t = vlan ? 16 : 12;
    hsr = len >= t + 2 && be(f.data, t, 2) == 16'h892F;
    w = '0;
    w.port = Port;
    w.handle = f.handle;
    w.admitted = f.admitted;
    w.cfg_set = f.cfg;
    w.err = f.err;
    w.len = flen_t'(len);
    w.hsr_lsdu_ok = !hsr || (len >= t + 8 && (be(f.data, t + 2, 2) & 12'hFFF) == len - 14 - (vlan ? 4 : 0));
    prp = len >= 20 + (vlan ? 4 : 0) && be(f.data, len - 2, 2) == 16'h88FB &&
        (fbyte(f.data, len - 4) >> 4 == 4'hA || fbyte(f.data, len - 4) >> 4 == 4'hB) &&
        (be(f.data, len - 4, 2) & 12'hFFF) == len - 14 - (vlan ? 4 : 0);
    w.prp = prp;
    w.prp_seq = r.prp_seq;
    w.prp_path = r.prp_path;
    if (prp) begin
      w.prp_seq = 16'(be(f.data, len - 6, 2));
      w.prp_path = 4'(fbyte(f.data, len - 4) >> 4);
      n_prp++;
    end
    if (f.kind == "lookalike" && !prp) n_lookalike++;
    if (hsr && !w.hsr_lsdu_ok) n_hsr_bad++;
    begin
      int et_off = t + (hsr ? 6 : 0);
      w.supervision = len >= et_off + 2 && be(f.data, et_off, 2) == 16'h88FB &&
          be(f.data, 0, 4) == 32'h01154E00 && fbyte(f.data, 4) == 1;
      if (w.supervision) n_sup++;
    end
    if (r !== w) begin
      failed++;
      $display("FAIL end %s len %0d:\n got  %p\n want %p", f.kind, len, r, w);
    end else passed++;
  endtask

  function automatic bit ptp_expected(frame_c f, output ptp_rec_t w);
    int len = f.data.size();
    bit vlan, hsr;
    int t, p, need;
    logic [3:0] msg;
    vlan = len >= 14 && be(f.data, 12, 2) == 16'h8100;
    t = vlan ? 16 : 12;
    hsr = len >= t + 2 && be(f.data, t, 2) == 16'h892F;
    p = t + (hsr ? 6 : 0) + 2;
    w = '0;
    if (f.err || lsdu_bad(f) || len < p + 8 || be(f.data, p - 2, 2) != 16'h88F7) return 0;
    msg = 4'(fbyte(f.data, p));
    case (msg)
      PTP_SYNC, PTP_FOLLOW_UP, PTP_PDELAY_REQ: need = 44;
      PTP_PDELAY_RESP, PTP_PDELAY_RESP_FU: need = 54;
      PTP_ANNOUNCE: need = 64;
      default: return 0;
    endcase
    if (len < p + need) return 0;
    w.port = Port;
    w.handle = f.handle;
    w.msg_type = msg;
    w.two_step = fbyte(f.data, p + 6) >> 1 & 1;
    w.domain = 8'(fbyte(f.data, p + 4));
    w.flags = 16'(be(f.data, p + 6, 2));
    w.log_interval = 8'(fbyte(f.data, p + 33));
    w.seq_id = 16'(be(f.data, p + 30, 2));
    w.src_port_id = be80(f.data, p + 20);
    w.correction = be64(f.data, p + 8);
    w.timestamp = be80(f.data, p + 34);
    if (msg == PTP_PDELAY_RESP || msg == PTP_PDELAY_RESP_FU) w.req_port_id = be80(f.data, p + 44);
    if (msg == PTP_ANNOUNCE) begin
      w.announce.utc_offset = 16'(be(f.data, p + 44, 2));
      w.announce.priority1 = 8'(fbyte(f.data, p + 47));
      w.announce.clock_class = 8'(fbyte(f.data, p + 48));
      w.announce.clock_accuracy = 8'(fbyte(f.data, p + 49));
      w.announce.clock_variance = 16'(be(f.data, p + 50, 2));
      w.announce.priority2 = 8'(fbyte(f.data, p + 52));
      w.announce.gm_identity = be64(f.data, p + 53);
      w.announce.steps_removed = 16'(be(f.data, p + 61, 2));
      w.announce.time_source = 8'(fbyte(f.data, p + 63));
    end
    w.rx_ts = f.ts_valid ? f.ts : '0;
    return 1;
  endfunction

  // DRIVER
  int max_stall = 0;
  bit stall_free = 0;

  task automatic send(frame_c f, int cut_after = -1);
    int words = (f.data.size() + 7) / 8;
    for (int i = 0; i < words; i++) begin
      word_t w;
      int stall;
      if (i == cut_after) return;
      stall = 0;
      w = '0;
      for (int b = 0; b < 8; b++) if (8 * i + b < f.data.size()) w.data[8*b+:8] = f.data[8*i+b];
      w.sof = i == 0;
      w.eof = i == words - 1;
      if (w.eof) begin
        w.last_bytes = 3'(f.data.size() % 8);
        w.err = f.err;
      end
      in_s.valid = 1;
      in_s.word = w;
      ts_s.valid = w.sof && f.ts_valid;
      ts_s.ts = f.ts;
      in_dest = f.dest;
      cfg_idx = f.cfg;
      forever begin
        #1;
        if (in_s.ready) break;
        stall++;
        @(negedge clk);
      end
      if (stall_free && stall > max_stall) max_stall = stall;
      @(negedge clk);
      in_s.valid = 0;
      ts_s.valid = 0;
      if (!stall_free) while ($urandom_range(0, 2) == 0) @(negedge clk);
    end
  endtask

  // SINKS
  bit sink_stall = 1;
  int meta_seen = 0;
  frame_c cur_out;
  int out_bytes;

  initial begin
    bit trunc_due = 0;
    bit cur_admitted = 0;
    adm_s.valid = 0;
    adm_s.trunc_valid = 0;
    adm_s.truncated = 0;
    forever begin
      @(negedge clk);
      adm_s.valid = 0;
      // The buffer reports the end of an admitted frame one cycle after its eof word
      adm_s.trunc_valid = trunc_due;
      trunc_due = 0;
      out_s.ready = sink_stall ? $urandom_range(0, 3) == 0 : 1;
      hdr_s.ready = sink_stall ? $urandom_range(0, 1) : 1;
      end_s.ready = sink_stall ? $urandom_range(0, 1) : 1;
      ptp_s.ready = sink_stall ? $urandom_range(0, 1) : 1;
      if (out_s.ready && out_s.valid && out_s.word.sof) begin
        frame_c f;
        f = adm_q.pop_front();
        f.handle = handle_t'($urandom);
        f.admitted = $urandom_range(0, 7) != 0;
        adm_s.valid = 1;
        adm_s.handle = f.handle;
        adm_s.admitted = f.admitted;
        cur_admitted = f.admitted;
      end
      if (out_s.ready && out_s.valid && out_s.word.eof && cur_admitted) trunc_due = 1;
      #1;
      if (!rst_n) continue;
      if (out_s.valid && out_s.ready) begin
        if (out_s.word.sof) begin
          meta0_t m;
          cur_out = out_q.pop_front();
          out_bytes = 0;
          m = meta0_t'(out_s.word.data);
          if (!out_s.word.meta || m.rx_valid != cur_out.ts_valid ||
              (cur_out.ts_valid && m.rx_res != cur_out.ts.res[47:0]) || m.port != Port ||
              m.host_dest != cur_out.dest || m.cfg_set != cur_out.cfg || m.ptp || m.hsr ||
              m.prp || m.vlan) begin
            failed++;
            $display("FAIL metadata word %p", m);
          end
        end else begin
          for (int b = 0; b < 8; b++) begin
            if (out_bytes < cur_out.data.size() && out_s.word.data[8*b+:8] != cur_out.data[out_bytes]) begin
              failed++;
              $display("FAIL data byte %0d", out_bytes);
            end
            out_bytes++;
          end
          if (out_s.word.meta || out_s.word.eof != (out_bytes >= cur_out.data.size()) ||
              (out_s.word.eof && out_s.word.err != (cur_out.err || lsdu_bad(cur_out)))) begin
            failed++;
            $display("FAIL output framing of %s frame at byte %0d, err %0b", cur_out.kind,
                     out_bytes, out_s.word.err);
          end
          if (out_s.word.eof && !cur_out.err && lsdu_bad(cur_out) && out_s.word.err) n_lsdu_err++;
        end
      end
      if (hdr_s.valid && hdr_s.ready) check_hdr(hdr_q.pop_front(), hdr_s.rec);
      if (end_s.valid && end_s.ready) begin
        frame_c f;
        ptp_rec_t w;
        f = end_q.pop_front();
        check_end(f, end_s.rec);
      end
      if (ptp_s.valid && ptp_s.ready) begin
        ptp_rec_t w;
        if (ptp_q.size() == 0) begin
          failed++;
          $display("FAIL unexpected PTP record");
        end else begin
          void'(ptp_expected(ptp_q.pop_front(), w));
          if (ptp_s.rec !== w) begin
            failed++;
            $display("FAIL ptp record\n got  %p\n want %p", ptp_s.rec, w);
          end else begin
            passed++;
            n_ptp++;
          end
        end
      end
    end
  end

  initial begin
    frame_c f;
    in_s.valid = 0;
    ts_s.valid = 0;
    repeat (5) @(negedge clk);
    rst_n = 1;
    for (int i = 0; i < NumFrames; i++) begin
      if (i == NumFrames - 200) begin
        stall_free = 1;
        sink_stall = 0;
      end
      f = make_frame();
      if (i == NumFrames / 2) begin
        // Reset in mid-frame, then the next frame in the first cycle after it. The cut frame's
        // header record can leave before the reset, so it is expected as well.
        while (f.data.size() < 40) f = make_frame();
        out_q.push_back(f);
        hdr_q.push_back(f);
        adm_q.push_back(f);
        send(f, 3);
        rst_n = 0;
        repeat (4) @(negedge clk);
        out_q = {};
        hdr_q = {};
        end_q = {};
        ptp_q = {};
        adm_q = {};
        rst_n = 1;
        f = make_frame();
      end
      if (f.kind == "short") n_short++;
      out_q.push_back(f);
      hdr_q.push_back(f);
      end_q.push_back(f);
      adm_q.push_back(f);
      begin
        ptp_rec_t w;
        if (ptp_expected(f, w)) ptp_q.push_back(f);
      end
      send(f);
    end
    repeat (2000) @(negedge clk);
    if (end_q.size() != 0 || hdr_q.size() != 0 || ptp_q.size() != 0 || out_q.size() != 0) begin
      failed++;
      $display("FAIL records missing: hdr %0d end %0d ptp %0d out %0d", hdr_q.size(), end_q.size(),
               ptp_q.size(), out_q.size());
    end
    if (busy) begin
      failed++;
      $display("FAIL busy after traffic");
    end
    if (n_lsdu_err < 50) begin
      failed++;
      $display("FAIL only %0d good frames with a wrong LSDU size ended errored", n_lsdu_err);
    end
    $display("classifier: prp %0d lookalike %0d ptp %0d supervision %0d bad lsdu %0d short %0d max stall %0d",
             n_prp, n_lookalike, n_ptp, n_sup, n_hsr_bad, n_short, max_stall);
    $display("classifier: %0d eof words errored for their LSDU size alone", n_lsdu_err);
    $display("classifier: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("classifier test failed");
    $finish;
  end

  // CYCLE WATCHDOG
  rsp_unit_watchdog #(
      .CYCLES(4_000_000)
  ) u_watchdog (
      .clk(clk)
  );

endmodule
