// Unit test of the egress tagger's format actions.
`timescale 1ns / 1ps

module tb;
  import rsp_pkg::*;

  localparam int NumFrames = 3000;
  localparam int LatencyFrames = 20;
  localparam int ResetFrame = 1500;
  localparam int MaxAsisLatency = 2;
  localparam int DrainCycles = 20000;
  localparam int TaggedFrames = 40;

  typedef byte unsigned bytes_t[$];

  class frame_c;
    bytes_t         data;
    logic    [63:0] meta    [$];
    action_t        act;
    bit             err;
    bit             measure;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  rsp_stream_if in_s ();
  rsp_stream_if out_s ();

  rsp_tagger #(
      .PORT(0)
  ) u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .in_i (in_s),
      .out_o(out_s)
  );

  // FRAME RULES
  function automatic bit has_vlan(bytes_t frame);
    return frame.size() >= 14 && frame[12] == 8'h81 && frame[13] == 8'h00;
  endfunction

  function automatic void pad(ref bytes_t frame, input int size);
    while (frame.size() < size) frame.push_back(8'h00);
  endfunction

  function automatic int lsdu_of(int frame_len, bit vlan);
    return frame_len - 14 - (vlan ? 4 : 0);
  endfunction

  function automatic bytes_t hsr_tag(logic [3:0] path, int lsdu, logic [15:0] seq);
    bytes_t tag;
    byte unsigned path_size;
    path_size = {path, 4'(lsdu >> 8)};
    tag = {8'h89, 8'h2F, path_size, 8'(lsdu), seq[15:8], seq[7:0]};
    return tag;
  endfunction

  function automatic bytes_t prp_trailer(bit lan_b, int lsdu, logic [15:0] seq);
    bytes_t rct;
    byte unsigned lan_size;
    lan_size = {lan_b ? 4'hB : 4'hA, 4'(lsdu >> 8)};
    rct = {seq[15:8], seq[7:0], lan_size, 8'(lsdu), 8'h88, 8'hFB};
    return rct;
  endfunction

  // The frame is padded to the minimum size before the tag goes in after
  // the source address or the VLAN tag. The LSDU size counts the frame as it
  // leaves, padding included.
  function automatic bytes_t insert_tag(bytes_t frame, action_t act);
    bytes_t result;
    bytes_t padded;
    int head;
    bit vlan;
    vlan   = has_vlan(frame);
    head   = vlan ? 16 : 12;
    padded = frame;
    pad(padded, MIN_FRAME_BYTES);
    result = padded[0:head-1];
    result = {result, hsr_tag(act.path, 0, act.seq), padded[head:$]};
    result[head+2] = {act.path, 4'(lsdu_of(result.size(), vlan) >> 8)};
    result[head+3] = 8'(lsdu_of(result.size(), vlan));
    return result;
  endfunction

  function automatic bytes_t remove_tag(bytes_t frame);
    int head;
    head = has_vlan(frame) ? 16 : 12;
    return {frame[0:head-1], frame[head+6:$]};
  endfunction

  function automatic bytes_t append_trailer(bytes_t frame, action_t act);
    bytes_t result;
    result = frame;
    pad(result, MIN_FRAME_BYTES);
    result = {
      result, prp_trailer(act.path[0], lsdu_of(result.size() + 6, has_vlan(frame)), act.seq)
    };
    return result;
  endfunction

  function automatic bytes_t expected(frame_c frame);
    bytes_t result;
    case (frame.act.fmt)
      FMT_ASIS: begin
        result = frame.data;
        if (frame.act.len != 0) pad(result, MIN_FRAME_BYTES);
      end
      FMT_TAG_ADD: result = insert_tag(frame.data, frame.act);
      FMT_TAG_DEL: begin
        result = remove_tag(frame.data);
        pad(result, MIN_FRAME_BYTES);
      end
      FMT_RCT_ADD: result = append_trailer(frame.data, frame.act);
      FMT_RCT_DEL: begin
        result = frame.data[0:$-6];
        pad(result, MIN_FRAME_BYTES);
      end
      FMT_TAG2RCT: result = append_trailer(remove_tag(frame.data), frame.act);
      FMT_RCT2TAG: result = insert_tag(frame.data[0:$-6], frame.act);
      default: result = {};
    endcase
    return result;
  endfunction

  // FRAME GENERATION
  function automatic bytes_t random_bytes(int count);
    bytes_t result;
    repeat (count) result.push_back(8'($urandom));
    return result;
  endfunction

  function automatic frame_c random_frame(bit latency_phase);
    frame_c frame;
    bit vlan;
    int payload;
    bytes_t head;
    int pick;
    frame = new();
    frame.act = '0;
    pick = $urandom_range(0, 99);
    if (latency_phase) begin
      frame.act.fmt = FMT_ASIS;
    end else if (pick < 4) begin
      frame.act.fmt = FMT_DISCARD;
    end else begin
      frame.act.fmt = fmt_e'($urandom_range(0, 6));
    end
    frame.act.seq = 16'($urandom);
    frame.act.path = 4'($urandom);
    frame.act.ingress = port_t'($urandom_range(0, NUM_PORTS - 1));
    frame.act.ptp_convert = $urandom_range(0, 3) == 0;
    frame.err = $urandom_range(0, 19) == 0;
    frame.act.err = $urandom_range(0, 49) == 0;
    frame.measure = latency_phase;
    vlan = $urandom_range(0, 2) == 0;
    head = random_bytes(12);
    if (vlan) head = {head, 8'h81, 8'h00, random_bytes(2)};

    // Short payloads exercise the padding rules of host frames.
    payload = ($urandom_range(0, 3) == 0) ? $urandom_range(2, 60) : $urandom_range(2, 1480);
    case (frame.act.fmt)
      FMT_TAG_DEL, FMT_TAG2RCT: begin
        // Senders pad either before or after the tag, so both kinds arrive.
        frame.data = {head, hsr_tag(4'($urandom), 0, 16'($urandom)), random_bytes(payload)};
        pad(frame.data, MIN_FRAME_BYTES + (($urandom_range(0, 1) == 0) ? HSR_TAG_BYTES : 0));
        frame.data[head.size()+2][3:0] = 4'(lsdu_of(frame.data.size(), vlan) >> 8);
        frame.data[head.size()+3] = 8'(lsdu_of(frame.data.size(), vlan));
      end
      FMT_RCT_DEL, FMT_RCT2TAG: begin
        frame.data = {head, random_bytes(payload)};
        pad(frame.data, MIN_FRAME_BYTES - (($urandom_range(0, 1) == 0) ? PRP_RCT_BYTES : 0));
        frame.data = {
          frame.data,
          prp_trailer(
              $urandom_range(0, 1) == 1, lsdu_of(frame.data.size() + 6, vlan), 16'($urandom)
          )
        };
      end
      FMT_ASIS, FMT_DISCARD: begin
        frame.data = {head, random_bytes(payload)};
        if ($urandom_range(0, 1) == 0) pad(frame.data, MIN_FRAME_BYTES);
      end
      default: frame.data = {head, random_bytes(payload)};
    endcase

    // A stored runt of one word still leaves padded to the minimum size.
    if (frame.act.fmt == FMT_ASIS && !latency_phase && $urandom_range(0, 99) == 0) begin
      frame.data = random_bytes($urandom_range(1, 8));
    end

    // Cut-through copies are sent as stored and carry no length.
    if (frame.act.fmt == FMT_ASIS && (latency_phase || $urandom_range(0, 1) == 0)) begin
      pad(frame.data, MIN_FRAME_BYTES);
      frame.act.len = '0;
      frame.act.cut_through = 1'b1;
    end else begin
      frame.act.len = flen_t'(frame.data.size());
    end
    frame.meta.push_back(64'({$urandom, $urandom}));
    if (frame.act.ptp_convert) begin
      repeat (3) frame.meta.push_back(64'({$urandom, $urandom}));
    end
    return frame;
  endfunction

  // A ring-to-ring copy of a tagged frame, which must leave with its own tag whatever
  // sequence number and path the action carries.
  function automatic frame_c tagged_asis_frame(bit cut_through);
    frame_c frame;
    bit vlan;
    bytes_t head;
    logic [15:0] tag_seq;
    logic [3:0] tag_path;
    frame = new();
    frame.act = '0;
    frame.act.fmt = FMT_ASIS;
    frame.act.ingress = port_t'($urandom_range(0, NUM_RING - 1));
    vlan = $urandom_range(0, 1) == 1;
    head = random_bytes(12);
    if (vlan) head = {head, 8'h81, 8'h00, random_bytes(2)};
    tag_seq = 16'($urandom);
    tag_path = 4'($urandom);
    frame.data = {head, hsr_tag(tag_path, 0, tag_seq), random_bytes($urandom_range(48, 1400))};
    frame.data[head.size()+2][3:0] = 4'(lsdu_of(frame.data.size(), vlan) >> 8);
    frame.data[head.size()+3] = 8'(lsdu_of(frame.data.size(), vlan));
    frame.act.seq = ~tag_seq;
    frame.act.path = ~tag_path;
    frame.act.cut_through = cut_through;
    frame.act.len = cut_through ? '0 : flen_t'(frame.data.size());
    frame.meta.push_back(64'({$urandom, $urandom}));
    return frame;
  endfunction

  // SCOREBOARD
  frame_c expect_q[$];
  int unsigned accept_time[$];
  int passed = 0;
  int failed = 0;
  bit flush = 1'b0;

  // INPUT DRIVER
  bit in_gaps = 1'b0;

  task automatic drive_word(word_t word, action_t act, bit measure);
    if (in_gaps) begin
      while ($urandom_range(0, 3) == 0) @(negedge clk);
    end
    in_s.valid = 1'b1;
    in_s.word  = word;
    in_s.act   = act;
    forever begin
      #1;
      if (in_s.ready) begin
        if (measure && !word.meta) accept_time.push_back(cycle);
        @(negedge clk);
        break;
      end
      @(negedge clk);
    end
    in_s.valid = 1'b0;
  endtask

  task automatic send_frame(frame_c frame, int cut_after);
    word_t word;
    int words;
    int sent;
    sent = 0;
    foreach (frame.meta[i]) begin
      word = '0;
      word.data = frame.meta[i];
      word.meta = 1'b1;
      word.sof = i == 0;
      drive_word(word, frame.act, frame.measure);
    end
    words = (frame.data.size() + 7) / 8;
    for (int w = 0; w < words; w++) begin
      if (cut_after >= 0 && sent == cut_after) return;
      word = '0;
      for (int b = 0; b < 8; b++) begin
        if (8 * w + b < frame.data.size()) word.data[8*b+:8] = frame.data[8*w+b];
      end
      if (w == words - 1) begin
        word.eof = 1'b1;
        word.last_bytes = LAST_W'(frame.data.size() % 8);
        word.err = frame.err;
      end
      drive_word(word, frame.act, frame.measure);
      sent++;
    end
  endtask

  // OUTPUT MONITOR
  bit out_backpressure = 1'b0;
  bytes_t got_data;
  logic [63:0] got_meta[$];
  action_t got_act;
  bit got_open = 1'b0;

  function automatic void check_frame(bit got_err);
    frame_c want;
    bytes_t want_data;
    bit ok;
    if (expect_q.size() == 0) begin
      $display("FAIL unexpected output frame of %0d bytes", got_data.size());
      failed++;
      return;
    end
    want = expect_q.pop_front();
    want_data = expected(want);
    ok = (got_data == want_data) && (got_meta == want.meta) && (got_act == want.act) &&
        (got_err == (want.err || want.act.err));
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL fmt %s len %0d: got %0d bytes err %0d, want %0d bytes err %0d",
               want.act.fmt.name(), want.act.len, got_data.size(), got_err, want_data.size(),
               want.err || want.act.err);
      for (int i = 0; i < got_data.size() && i < want_data.size(); i++) begin
        if (got_data[i] != want_data[i]) begin
          $display("  first difference at byte %0d: got %02x want %02x", i, got_data[i],
                   want_data[i]);
          break;
        end
      end
    end
  endfunction

  initial begin
    out_s.ready = 1'b1;
    forever begin
      @(negedge clk);
      out_s.ready = out_backpressure ? ($urandom_range(0, 2) != 0) : 1'b1;
      #1;
      if (!rst_n || flush) begin
        got_open = 1'b0;
      end else if (out_s.valid && out_s.ready) begin
        if (out_s.word.sof) begin
          if (got_open) begin
            $display("FAIL sof inside an output frame");
            failed++;
          end
          if (!out_s.word.meta) begin
            $display("FAIL output frame does not start with a metadata word");
            failed++;
          end
          got_open = 1'b1;
          got_data = {};
          got_meta = {};
          got_act  = out_s.act;
        end
        if (!got_open) begin
          $display("FAIL output word outside a frame");
          failed++;
        end else if (out_s.word.meta) begin
          got_meta.push_back(out_s.word.data);
        end else begin
          int count;
          if (expect_q.size() != 0 && expect_q[0].measure) begin
            int unsigned taken;
            taken = accept_time.pop_front();
            if (cycle - taken > MaxAsisLatency) begin
              $display("FAIL cut-through word took %0d cycles", cycle - taken);
              failed++;
            end
          end
          count = (out_s.word.eof && out_s.word.last_bytes != 0) ? int'(out_s.word.last_bytes) : 8;
          for (int b = 0; b < count; b++) got_data.push_back(out_s.word.data[8*b+:8]);
          if (out_s.word.eof) begin
            got_open = 1'b0;
            check_frame(out_s.word.err);
          end
        end
      end
    end
  end

  // SEQUENCE
  initial begin
    frame_c frame;
    int sent_frames;
    void'($urandom(32'd7));
    in_s.valid = 1'b0;
    in_s.word  = '0;
    in_s.act   = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Cut-through frames back to back, latency measured
    for (int i = 0; i < LatencyFrames; i++) begin
      frame = random_frame(1'b1);
      expect_q.push_back(frame);
      send_frame(frame, -1);
    end
    repeat (20) @(negedge clk);

    // Every format with gaps and backpressure
    in_gaps = 1'b1;
    out_backpressure = 1'b1;
    sent_frames = 0;
    while (sent_frames < NumFrames) begin
      frame = random_frame(1'b0);
      if (sent_frames == ResetFrame) begin
        // Reset in mid-frame, then a frame offered in the first cycle after it.
        send_frame(frame, 3);
        rst_n = 1'b0;
        flush = 1'b1;
        repeat (4) @(negedge clk);
        expect_q = {};
        accept_time = {};
        in_s.valid = 1'b0;
        rst_n = 1'b1;
        flush = 1'b0;
        in_gaps = 1'b0;
        frame = random_frame(1'b0);
        if (frame.act.fmt != FMT_DISCARD) expect_q.push_back(frame);
        send_frame(frame, -1);
        in_gaps = 1'b1;
      end else begin
        if (frame.act.fmt != FMT_DISCARD) expect_q.push_back(frame);
        send_frame(frame, -1);
      end
      sent_frames++;
    end

    for (int i = 0; i < DrainCycles && expect_q.size() != 0; i++) @(negedge clk);

    // Tagged ring-to-ring copies, cut through and stored, keep their tag
    for (int i = 0; i < TaggedFrames; i++) begin
      frame = tagged_asis_frame(i % 2 == 0);
      expect_q.push_back(frame);
      send_frame(frame, -1);
    end

    for (int i = 0; i < DrainCycles && expect_q.size() != 0; i++) @(negedge clk);
    if (expect_q.size() != 0) begin
      $display("FAIL %0d frames never left the tagger", expect_q.size());
      failed += expect_q.size();
    end
    $display("tagger: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tagger unit test failed");
    $finish;
  end

  // CYCLE WATCHDOG
  rsp_unit_watchdog #(
      .CYCLES(4_000_000)
  ) u_watchdog (
      .clk(clk)
  );

endmodule
