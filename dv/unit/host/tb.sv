`timescale 1ns / 1ps

// Host port test: store-and-forward receive, local frame mux and status beats.
module tb;
  import rsp_pkg::*;

  localparam int NumGen = 2;

  typedef byte unsigned bytes_t[$];

  typedef struct {
    bytes_t     data;
    logic [3:0] dest;
    bit         user;
    res_t       res;
    bit         own_ts;  // the generator supplies the frame's time
  } frame_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = !clk;

  // PORTS
  logic        s_axis_tvalid = 1'b0;
  logic        s_axis_tready;
  logic [63:0] s_axis_tdata = '0;
  logic [ 7:0] s_axis_tkeep = '0;
  logic        s_axis_tlast = 1'b0;
  logic [ 3:0] s_axis_tdest = '0;
  logic        s_axis_tuser = 1'b0;
  logic        m_axis_tvalid;
  logic        m_axis_tready = 1'b0;
  logic [63:0] m_axis_tdata;
  logic [ 7:0] m_axis_tkeep;
  logic        m_axis_tlast;
  logic        m_axis_tuser;
  logic        init_done = 1'b0;
  logic        host_room = 1'b1;
  logic [ 3:0] rx_dest;
  logic [NumGen-1:0][3:0] gen_dest;
  mac_rx_evt_t rx_evt;
  mac_tx_evt_t tx_evt;

  rsp_time_if time_if ();
  rsp_stream_if rx_o ();
  rsp_ts_if rx_ts_o ();
  rsp_stream_if gen_i[NumGen] ();
  rsp_ts_if gen_ts_i[NumGen] ();
  logic rx_gen;
  rsp_stream_if tx_i ();

  logic  [NumGen-1:0] gen_valid = '0;
  logic  [NumGen-1:0] gen_own_ts = '0;
  res_t  [NumGen-1:0] gen_own_res = '0;
  logic  [NumGen-1:0] gen_ready;
  word_t [NumGen-1:0] gen_word = '0;

  for (genvar g = 0; g < NumGen; g++) begin : g_gen
    assign gen_i[g].valid = gen_valid[g];
    assign gen_i[g].word  = gen_word[g];
    assign gen_i[g].act   = '0;
    assign gen_ts_i[g].valid = gen_own_ts[g];
    assign gen_ts_i[g].ts = '{res: gen_own_res[g], ptp: '0};
    assign gen_ready[g]   = gen_i[g].ready;
  end

  rsp_host #(
      .NUM_GEN(NumGen)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tkeep (s_axis_tkeep),
      .s_axis_tlast (s_axis_tlast),
      .s_axis_tdest (s_axis_tdest),
      .s_axis_tuser (s_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tkeep (m_axis_tkeep),
      .m_axis_tlast (m_axis_tlast),
      .m_axis_tuser (m_axis_tuser),
      .time_i       (time_if),
      .init_done    (init_done),
      .host_room    (host_room),
      .rx_o         (rx_o),
      .rx_ts_o      (rx_ts_o),
      .rx_dest      (rx_dest),
      .rx_gen       (rx_gen),
      .gen_i        (gen_i),
      .gen_dest     (gen_dest),
      .gen_ts_i     (gen_ts_i),
      .tx_i         (tx_i),
      .rx_evt       (rx_evt),
      .tx_evt       (tx_evt)
  );

  // CHECKING
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // SETTINGS PER PHASE
  int valid_percent = 100;  // source activity
  int ready_percent = 100;  // sink acceptance
  int room_percent = 100;
  int cycle = 0;

  // QUEUES
  frame_t host_send[$];
  frame_t gen_send[NumGen][$];
  frame_t expect_host[$];
  frame_t expect_gen[NumGen][$];
  bytes_t tx_send[$];
  bytes_t expect_tx[$];
  logic [63:0] tx_meta[$];
  int expect_good = 0;
  int expect_runt = 0;
  int expect_oversize = 0;
  int expect_user = 0;
  int seen_good = 0;
  int seen_runt = 0;
  int seen_oversize = 0;
  int seen_user = 0;
  int seen_tx_frames = 0;
  int seen_tx_errored = 0;
  bit order_log_on = 0;
  string order_log[$];

  function automatic bytes_t random_bytes(input int length, input byte unsigned tag);
    bytes_t data;
    for (int i = 0; i < length; i++) data.push_back(8'($urandom()));
    if (length > 0) data[0] = tag;
    return data;
  endfunction

  function automatic bit valid_dest(input logic [3:0] dest);
    return dest == 0 || dest == 1 || (dest >= 8 && dest <= 13);
  endfunction

  // S_AXIS SOURCE STATE
  int     host_offset = 0;
  bit     host_active = 0;
  frame_t host_current;

  // GENERATOR SOURCE STATE
  int     gen_offset[NumGen];
  bit     gen_active[NumGen];
  frame_t gen_current[NumGen];

  // TX SOURCE STATE
  int     tx_offset = -1;
  bytes_t tx_current;
  bit     tx_active = 0;

  // SINK STATE
  bytes_t rx_bytes;
  logic [3:0] rx_frame_dest;
  logic rx_frame_gen;
  res_t rx_frame_res;
  bit rx_frame_err;
  bytes_t m_bytes;
  bit m_expect_status = 1;
  logic [63:0] m_status;

  function automatic logic [63:0] pack_word(input bytes_t data, input int offset,
                                            output int count);
    logic [63:0] word = '0;
    count = 0;
    for (int b = 0; b < 8; b++) begin
      if (offset + b < data.size()) begin
        word[8*b+:8] = data[offset+b];
        count++;
      end
    end
    return word;
  endfunction

  // Compare a received host or generator frame with the heads of the queues.
  task automatic match_rx_frame();
    bit found = 0;
    for (int g = 0; g < NumGen && !found; g++) begin
      if (expect_gen[g].size() != 0 && expect_gen[g][0].data == rx_bytes) begin
        found = 1;
        check(rx_frame_dest == expect_gen[g][0].dest, "generator TDEST");
        check(rx_frame_res == expect_gen[g][0].res,
              expect_gen[g][0].own_ts ? "generator frame time is the supplied time" :
                                        "generator frame time is its take time");
        check(rx_frame_gen, "generator frame marked");
        check(!rx_frame_err, "generator frame not errored");
        void'(expect_gen[g].pop_front());
        if (order_log_on) order_log.push_back($sformatf("g%0d", g));
      end
    end
    if (!found && expect_host.size() != 0 && expect_host[0].data == rx_bytes) begin
      found = 1;
      check(rx_frame_dest == expect_host[0].dest, "host TDEST");
      check(rx_frame_res == expect_host[0].res, "host frame time is the first beat's");
      check(!rx_frame_gen, "host frame not marked as generated");
      check(rx_frame_err == !valid_dest(expect_host[0].dest), "unknown TDEST marks the frame errored");
      void'(expect_host.pop_front());
      if (order_log_on) order_log.push_back("h");
    end
    check(found, $sformatf("frame of %0d bytes out of order or unexpected", rx_bytes.size()));
  endtask

  // ONE CYCLE
  // Inputs change at the falling edge and handshakes are sampled shortly
  // before the rising edge, once combinational outputs have settled.
  task automatic step();
    int count;
    @(negedge clk);
    cycle++;
    time_if.res = res_t'(cycle) * 64'd163840;
    time_if.ptp = '{sec: 48'(cycle), ns: 32'(cycle)};
    host_room = ($urandom_range(99) < room_percent);

    // s_axis
    if (!host_active && host_send.size() != 0) begin
      host_current = host_send.pop_front();
      host_active = 1;
      host_offset = 0;
    end
    s_axis_tvalid = host_active && ($urandom_range(99) < valid_percent);
    if (host_active) begin
      s_axis_tdata = pack_word(host_current.data, host_offset, count);
      s_axis_tlast = host_offset + 8 >= host_current.data.size();
      s_axis_tkeep = s_axis_tlast ? 8'((1 << count) - 1) : 8'hFF;
      s_axis_tdest = host_current.dest;
      s_axis_tuser = s_axis_tlast && host_current.user;
    end

    // generators
    for (int g = 0; g < NumGen; g++) begin
      if (!gen_active[g] && gen_send[g].size() != 0) begin
        gen_current[g] = gen_send[g].pop_front();
        gen_active[g] = 1;
        gen_offset[g] = 0;
      end
      gen_valid[g] = gen_active[g] && ($urandom_range(99) < valid_percent);
      gen_word[g] = '0;
      gen_dest[g] = gen_active[g] ? gen_current[g].dest : '0;
      gen_own_ts[g] = gen_active[g] && gen_current[g].own_ts;
      gen_own_res[g] = gen_active[g] ? gen_current[g].res : '0;
      if (gen_active[g]) begin
        gen_word[g].data = pack_word(gen_current[g].data, gen_offset[g], count);
        gen_word[g].sof = gen_offset[g] == 0;
        gen_word[g].eof = gen_offset[g] + 8 >= gen_current[g].data.size();
        gen_word[g].last_bytes = LAST_W'(count);
      end
    end

    // tx_i: metadata word, then the frame
    if (!tx_active && tx_send.size() != 0) begin
      tx_current = tx_send.pop_front();
      tx_active = 1;
      tx_offset = -1;
    end
    tx_i.valid = tx_active && ($urandom_range(99) < valid_percent);
    tx_i.word = '0;
    tx_i.act = '0;
    if (tx_active) begin
      if (tx_offset < 0) begin
        tx_i.word.data = tx_meta[0];
        tx_i.word.sof = 1'b1;
        tx_i.word.meta = 1'b1;
      end else begin
        tx_i.word.data = pack_word(tx_current, tx_offset, count);
        tx_i.word.eof = tx_offset + 8 >= tx_current.size();
        tx_i.word.last_bytes = LAST_W'(count);
      end
    end

    rx_o.ready = ($urandom_range(99) < ready_percent);
    m_axis_tready = ($urandom_range(99) < ready_percent);

    #0.75;

    // s_axis handshake
    if (s_axis_tvalid && s_axis_tready) begin
      if (host_offset == 0) begin
        host_current.res = time_if.res;
        if (host_current.user) expect_user++;
        else if (host_current.data.size() < 14) expect_runt++;
        else if (host_current.data.size() > 1518) expect_oversize++;
        else begin
          expect_host.push_back(host_current);
          if (valid_dest(host_current.dest)) expect_good++;
        end
      end
      host_offset += 8;
      if (s_axis_tlast) host_active = 0;
    end

    // generator handshakes
    for (int g = 0; g < NumGen; g++) begin
      if (gen_valid[g] && gen_ready[g]) begin
        if (gen_offset[g] == 0) begin
          if (!gen_current[g].own_ts) gen_current[g].res = time_if.res;
          expect_gen[g].push_back(gen_current[g]);
        end
        gen_offset[g] += 8;
        if (gen_word[g].eof) gen_active[g] = 0;
      end
    end

    // tx_i handshake
    if (tx_i.valid && tx_i.ready) begin
      if (tx_offset < 0) begin
        tx_offset = 0;
      end else begin
        tx_offset += 8;
        if (tx_i.word.eof) begin
          tx_active = 0;
          expect_tx.push_back(tx_current);
        end
      end
    end

    // rx_o sink
    if (rx_o.valid && rx_o.ready) begin
      int n;
      if (rx_o.word.sof) begin
        rx_bytes.delete();
        rx_frame_dest = rx_dest;
        rx_frame_gen = rx_gen;
        rx_frame_res = rx_ts_o.ts.res;
        check(rx_ts_o.valid, "rx_ts valid with sof");
      end
      n = rx_o.word.eof ? ((rx_o.word.last_bytes == 0) ? 8 : int'(rx_o.word.last_bytes)) : 8;
      for (int b = 0; b < n; b++) rx_bytes.push_back(rx_o.word.data[8*b+:8]);
      if (rx_o.word.eof) begin
        rx_frame_err = rx_o.word.err;
        match_rx_frame();
      end
    end

    // m_axis sink
    if (m_axis_tvalid && m_axis_tready) begin
      if (m_expect_status) begin
        check(m_axis_tuser && m_axis_tkeep == 8'hFF && !m_axis_tlast, "status beat format");
        check(tx_meta.size() != 0 && m_axis_tdata == tx_meta[0], "status beat is metadata word 0");
        if (tx_meta.size() != 0) void'(tx_meta.pop_front());
        m_expect_status = 0;
        m_bytes.delete();
      end else begin
        check(!m_axis_tuser, "TUSER low on frame beats");
        for (int b = 0; b < 8; b++) begin
          if (m_axis_tkeep[b]) m_bytes.push_back(m_axis_tdata[8*b+:8]);
        end
        if (m_axis_tlast) begin
          check(expect_tx.size() != 0 && expect_tx[0] == m_bytes, "m_axis frame bytes");
          if (expect_tx.size() != 0) void'(expect_tx.pop_front());
          m_expect_status = 1;
        end
      end
    end

    // events of the previous cycle
    if (rx_evt.good) seen_good++;
    if (rx_evt.runt) seen_runt++;
    if (rx_evt.oversize) seen_oversize++;
    if (rx_evt.gmii_err) seen_user++;
    if (tx_evt.frame) seen_tx_frames++;
    if (tx_evt.errored) seen_tx_errored++;
  endtask

  // STIMULUS
  task automatic queue_host(input int frames, input int min_len, input int max_len);
    repeat (frames) begin
      frame_t f;
      int length;
      int kind = $urandom_range(99);
      length = $urandom_range(max_len, min_len);
      if (kind < 4) length = $urandom_range(13, 1);
      else if (kind < 8) length = $urandom_range(1600, 1519);
      f.data = random_bytes(length, 8'hA0);
      f.dest = ($urandom_range(9) == 0) ? 4'($urandom()) :
          (($urandom_range(1) == 0) ? 4'($urandom_range(1)) : 4'(8 + $urandom_range(5)));
      f.user = ($urandom_range(19) == 0);
      host_send.push_back(f);
    end
  endtask

  task automatic queue_gen(input int frames);
    repeat (frames) begin
      for (int g = 0; g < NumGen; g++) begin
        frame_t f;
        f.data = random_bytes($urandom_range(120, 60), 8'(8'hB0 + g));
        f.dest = 4'(8 + $urandom_range(5));
        f.own_ts = $urandom_range(1);
        f.res = {$urandom, $urandom};
        gen_send[g].push_back(f);
      end
    end
  endtask

  task automatic queue_tx(input int frames);
    repeat (frames) begin
      tx_send.push_back(random_bytes($urandom_range(1518, 14), 8'hC0));
      tx_meta.push_back({$urandom(), $urandom()});
    end
  endtask

  function automatic bit all_done();
    bit done = host_send.size() == 0 && !host_active && expect_host.size() == 0 &&
        tx_send.size() == 0 && !tx_active && expect_tx.size() == 0;
    for (int g = 0; g < NumGen; g++) begin
      done &= gen_send[g].size() == 0 && !gen_active[g] && expect_gen[g].size() == 0;
    end
    return done;
  endfunction

  task automatic run_until_done(input int limit, input string phase);
    int cycles = 0;
    while (!all_done() && cycles < limit) begin
      step();
      cycles++;
    end
    repeat (4) step();
    check(all_done(), $sformatf("%s: traffic drained (host %0d, tx %0d left)", phase,
                                expect_host.size(), expect_tx.size()));
  endtask

  task automatic check_events(input string phase);
    check(seen_good == expect_good, $sformatf("%s: RX_GOOD events %0d, expected %0d", phase,
                                              seen_good, expect_good));
    check(seen_runt == expect_runt, $sformatf("%s: runt events %0d, expected %0d", phase,
                                              seen_runt, expect_runt));
    check(seen_oversize == expect_oversize, $sformatf("%s: oversize events %0d, expected %0d",
                                                      phase, seen_oversize, expect_oversize));
    check(seen_user == expect_user, $sformatf("%s: TUSER discards %0d, expected %0d", phase,
                                              seen_user, expect_user));

    // Errored frames never reach the host
    check(seen_tx_errored == 0, $sformatf("%s: tx errored events %0d, expected 0", phase,
                                          seen_tx_errored));
  endtask

  task automatic clear_counts();
    expect_good = 0;
    expect_runt = 0;
    expect_oversize = 0;
    expect_user = 0;
    seen_good = 0;
    seen_runt = 0;
    seen_oversize = 0;
    seen_user = 0;
    seen_tx_errored = 0;
  endtask

  initial begin
    for (int g = 0; g < NumGen; g++) begin
      gen_active[g] = 0;
    end
    tx_i.valid = 1'b0;
    tx_i.word = '0;
    tx_i.act = '0;
    rx_o.ready = 1'b0;
    time_if.res = '0;
    time_if.ptp = '0;

    // Reset, then the init phase holds s_axis_tready low.
    repeat (4) step();
    rst_n = 1'b1;
    queue_host(1, 60, 60);
    host_send[0].user = 0;
    host_send[0].dest = 4'd8;
    host_send[0].data = random_bytes(60, 8'hA0);
    repeat (20) begin
      step();
      check(!s_axis_tready, "tready low during init");
    end
    init_done = 1'b1;
    run_until_done(2000, "first frame after init");

    // Full rate, no backpressure: the frame must be taken without a stall.
    queue_host(60, 14, 1518);
    queue_gen(20);
    queue_tx(40);
    run_until_done(200000, "full rate");
    check_events("full rate");

    // Random gaps and backpressure on every side, host_room toggling.
    clear_counts();
    valid_percent = 70;
    ready_percent = 40;
    room_percent = 60;
    queue_host(150, 14, 400);
    queue_gen(40);
    queue_tx(60);
    run_until_done(400000, "backpressure");
    check_events("backpressure");
    check(seen_tx_frames == 100, $sformatf("tx frame events %0d, expected 100", seen_tx_frames));

    // Priority: with the output stalled, a locked host frame finishes, then the
    // waiting generator frames go ahead of the second host frame.
    clear_counts();
    valid_percent = 100;
    room_percent = 100;
    ready_percent = 0;
    order_log_on = 1;
    queue_host(2, 100, 100);
    foreach (host_send[i]) begin
      host_send[i].user = 0;
      host_send[i].dest = 4'd0;
      host_send[i].data = random_bytes(100, 8'(8'hA1 + i));
    end
    repeat (200) step();
    for (int g = NumGen - 1; g >= 0; g--) begin
      frame_t f;
      f.data = random_bytes(64, 8'(8'hB0 + g));
      f.dest = 4'd9;
      gen_send[g].push_back(f);
    end
    repeat (20) step();
    ready_percent = 100;
    run_until_done(5000, "priority");
    check(order_log.size() == 4 && order_log[0] == "h" && order_log[1] == "g0" &&
              order_log[2] == "g1" && order_log[3] == "h",
          $sformatf("generator frames go first at the boundary, lower index first (%p)",
                    order_log));
    order_log_on = 0;

    // Core reset in mid-traffic: queues restart empty.
    clear_counts();
    queue_host(30, 200, 1518);
    queue_tx(10);
    valid_percent = 100;
    ready_percent = 50;
    repeat (300) step();
    rst_n = 1'b0;
    init_done = 1'b0;
    repeat (3) begin
      step();
      check(!s_axis_tready, "tready low in reset");
    end
    host_send.delete();
    expect_host.delete();
    host_active = 0;
    for (int g = 0; g < NumGen; g++) begin
      gen_send[g].delete();
      expect_gen[g].delete();
      gen_active[g] = 0;
    end
    tx_send.delete();
    expect_tx.delete();
    tx_meta.delete();
    tx_active = 0;
    m_expect_status = 1;
    s_axis_tvalid = 1'b0;
    gen_valid = '0;
    tx_i.valid = 1'b0;
    rst_n = 1'b1;
    clear_counts();
    init_done = 1'b1;
    queue_host(20, 14, 1518);
    queue_gen(5);
    queue_tx(10);
    run_until_done(100000, "after reset");
    check_events("after reset");

    $display("host: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("host test failed");
    $finish;
  end

  initial begin
    #5ms;
    $display("host: timeout");
    $error("host test timed out");
    $finish;
  end

endmodule
