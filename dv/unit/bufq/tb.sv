// Unit testbench of the shared buffer with the egress queues.
/* verilator lint_off BLKSEQ */  // monitors update the reference model in place
module tb;
  import rsp_pkg::*;
  import bufq_ref_pkg::*;

  localparam int DRAIN_QUIET = 3000;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // DUT
  cfg_glb_t                  glb;
  logic      [NUM_PORTS-1:0] port_up;
  logic                      host_room;
  logic                      buf_init_done;
  logic                      que_init_done;
  buf_evt_t                  buf_evt       [NUM_PORTS];
  tx_level_t                 tx_level      [ NUM_GMII];
  que_evt_t                  que_evt       [NUM_PORTS];

  rsp_stream_if wr_if[NUM_PORTS] ();
  rsp_stream_if rd_if[NUM_PORTS] ();
  rsp_admit_if adm_if[NUM_PORTS] ();
  rsp_deq_if deq_if[NUM_PORTS] ();
  rsp_copy_if copy_if ();
  rsp_enq_if enq_if ();

  rsp_patch_if patch_if ();

  rsp_bufmgr u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_i     (wr_if),
      .admit_o  (adm_if),
      .copy_i   (copy_if),
      .patch_i  (patch_if),
      .deq_i    (deq_if),
      .rd_o     (rd_if),
      .glb      (glb),
      .tx_level (tx_level),
      .host_room(host_room),
      .init_done(buf_init_done),
      .evt      (buf_evt)
  );

  rsp_queue u_que (
      .clk      (clk),
      .rst_n    (rst_n),
      .enq_i    (enq_if),
      .deq_o    (deq_if),
      .glb      (glb),
      .port_up  (port_up),
      .init_done(que_init_done),
      .evt      (que_evt)
  );

  // TEST STATE
  bufq_ref   model;
  int        passed;
  int        failed;
  int        epoch;
  int        next_frame_id;
  int        next_copy_id;
  bit        traffic_on      [NUM_PORTS];
  bit        driver_busy     [NUM_PORTS];
  int        word_gap_max    [NUM_PORTS];
  int        ready_pct       [NUM_PORTS];
  int        long_pct;
  bit        one_cell;  // every frame fits its head cell
  int        err_pct;
  int        gen_pct;
  int        ct_pct;
  int        sf_max;
  int        discard_pct;
  int        convert_pct;
  int        unreserved_pct;
  int        return_pct;
  int        tx_busy_pct;
  bit        egress_allowed  [NUM_PORTS];
  bit        ct_allowed      [NUM_PORTS];
  frame_c    last_admitted   [NUM_PORTS];
  int        que_drops       [NUM_PORTS];
  int        que_drops_total;
  longint    now;
  bit        check_rank;
  int        buf_nocell;
  int        buf_quota;
  int        buf_trunc;
  int        trunc_reports;
  int        admitted_count;
  int        gen_admitted;
  int        gen_in_reserve;
  int        rejected_count;
  int        rx_order        [        $];
  bit        record_order;
  int        quiet_cycles;
  bit        fwd_busy;

  // LINE-RATE MODELS
  // A source on its line schedule hands words on in groups of four as the MAC
  // would deliver them. A sink on its line takes words at the MAC's rate.
  localparam real GMII_CYCLES_PER_BYTE = 3.2;
  localparam real XGMII_CYCLES_PER_BYTE = 0.32;
  localparam int LINE_OVERHEAD = 24;  // FCS, preamble and gap bytes a frame
  localparam int MAC_FIFO_WORDS = 16;
  localparam int SRC_GROUP = 4;

  bit        line_src        [NUM_PORTS];
  bit        line_sink       [NUM_PORTS];
  real       cycles_per_byte [NUM_PORTS];
  real       line_next       [NUM_PORTS];
  real       sink_next       [NUM_PORTS];
  int        lag_max         [NUM_PORTS];
  int        overruns        [NUM_PORTS];
  int        short_pct       [NUM_PORTS];
  int        full_pct        [NUM_PORTS];
  bit        back_to_back    [NUM_PORTS];  // no pause between frames off the line
  int        fast_copy_pct;
  bit        fast_mapping;   // one copy a frame, along a fixed map of ports
  bit        host_to_fast;   // the map sends host frames to port 4
  bit        patch_on;
  int        patches;
  bit        hold_decisions;
  decision_c held            [        $];
  bit        quota_model;
  int        source_cells    [3];  // host, port 4, port 5
  int        source_quota    [3];
  int        quota_expected;
  word_t     mac_words       [        $];
  bit        mac_sending;
  real       mac_next;
  int        underruns;
  longint    wire_cycles;
  longint    backlog_idle;
  longint    backlog_cycles;


  decision_c decisions       [        $];

  // Every process draws from its own generator, seeded from +seed and its own
  // number, so a run repeats in any simulator.
  function automatic void seed_thread(input int salt);
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed * 1000 + salt));
  endfunction

  function automatic void check(input bit ok, input string text);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, text);
    end
  endfunction

  handle_t live_handles[NUM_PORTS];
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_live_tap
    assign live_handles[p] = u_buf.g_wr[p].u_wr.live_handle;
  end

  // EVENT COUNTS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (buf_evt[p].drop_nocell) buf_nocell++;
        if (buf_evt[p].drop_quota) buf_quota++;
        if (buf_evt[p].truncated) begin
          buf_trunc++;
          if (last_admitted[p] != null) begin
            last_admitted[p].truncated = 1;
            check(last_admitted[p].handle == int'(live_handles[p]), $sformatf(
                  "port %0d: truncation reported outside frame %0d", p, last_admitted[p].id));
          end
        end
        if (que_evt[p].drop_full) begin
          que_drops[p]++;
          que_drops_total++;
        end
        if (que_evt[p].drop_flush) que_drops[p]++;
      end
    end
  end

  // TRUNCATION REPORTS
  // Each admitted frame gets one report after its eof word, and it names the
  // frame truncated exactly when the truncation event was seen for it.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_trunc_report
    always @(posedge clk) begin
      if (rst_n && adm_if[p].trunc_valid) begin
        trunc_reports++;
        if (last_admitted[p] == null) begin
          check(0, $sformatf("port %0d: truncation report without a frame", p));
        end else begin
          last_admitted[p].reports++;
          check(last_admitted[p].reports == 1, $sformatf(
                "port %0d: frame %0d reported %0d times",
                p,
                last_admitted[p].id,
                last_admitted[p].reports
                ));
          check(adm_if[p].truncated == last_admitted[p].truncated, $sformatf(
                "port %0d: frame %0d reported truncated %0b, event seen %0b",
                p,
                last_admitted[p].id,
                adm_if[p].truncated,
                last_admitted[p].truncated
                ));
        end
      end
    end
  end

  // No transfer is taken before the init phase ends.
  logic [NUM_PORTS-1:0] wr_ready_all;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ready_tap
    assign wr_ready_all[p] = wr_if[p].ready;
  end

  int early_ready;
  int cycle_count;
  int init_cycle;
  int first_admit_cycle;
  logic [NUM_PORTS-1:0] admit_all;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_admit_tap
    assign admit_all[p] = adm_if[p].valid;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle_count       <= 0;
      init_cycle        <= -1;
      first_admit_cycle <= -1;
    end else begin
      cycle_count <= cycle_count + 1;
      if (buf_init_done && init_cycle < 0) init_cycle <= cycle_count;
      if (|admit_all && first_admit_cycle < 0) first_admit_cycle <= cycle_count;
      if (!buf_init_done && |wr_ready_all) early_ready++;
    end
  end

  // Cells of a whole frame: the head cell holds the metadata and 12 data words.
  function automatic int frame_cells(input int len);
    int data_words;
    data_words = (len + 7) / 8;
    if (data_words <= CELL_WORDS - META_WORDS) return 1;
    return 1 + (data_words - (CELL_WORDS - META_WORDS) + CELL_WORDS - 1) / CELL_WORDS;
  endfunction

  // FORWARDING MODEL
  function automatic decision_c plan(input frame_c frame, input bit cut_through);
    decision_c decision;
    int        count;
    decision             = new();
    decision.frame       = frame;
    decision.cut_through = cut_through;
    decision.done        = !cut_through;
    decision.unreserved  = $urandom_range(99) < unreserved_pct;

    // Port 4 to itself and each GMII port to the next keep every egress at the
    // rate of one ingress, which the buffer must sustain.
    if (fast_mapping) begin
      int egress;
      if (cut_through || frame.err) return decision;
      if (frame.port == XGMII_PORT || (frame.port == HOST_PORT && host_to_fast)) begin
        egress = XGMII_PORT;
      end else if (frame.port == HOST_PORT) begin
        egress = HOST_PORT;
      end else begin
        egress = (frame.port + 1) % NUM_GMII;
        if (egress == XGMII_PORT) egress++;
      end
      decision.egress.push_back(egress);
      decision.qclass.push_back(QC_LOCAL);
      decision.prio.push_back($urandom_range(7));
      decision.discard.push_back(1'b0);
      decision.convert.push_back($urandom_range(99) < convert_pct);
      return decision;
    end
    if (cut_through) begin
      count = ($urandom_range(99) < ct_pct) ? $urandom_range(1, 2) : 0;
    end else begin
      count = (frame.err) ? 0 : $urandom_range(0, sf_max);
      if (!frame.err && egress_allowed[XGMII_PORT] && $urandom_range(99) < fast_copy_pct) begin
        decision.egress.push_back(XGMII_PORT);
        decision.qclass.push_back(QC_LOCAL);
        decision.prio.push_back($urandom_range(7));
        decision.discard.push_back(1'b0);
        decision.convert.push_back($urandom_range(99) < convert_pct);
      end
    end
    for (int i = 0; i < count; i++) begin
      int      egress;
      qclass_e qclass;
      bit      taken;
      egress = $urandom_range(NUM_PORTS - 1);
      taken  = cut_through ? !ct_allowed[egress] : !egress_allowed[egress];
      foreach (decision.egress[j]) begin
        if (decision.egress[j] == egress) taken = 1;
      end
      if (taken) continue;
      qclass = cut_through ? QC_RING : qclass_e'($urandom_range(3));
      decision.egress.push_back(egress);
      decision.qclass.push_back(qclass);
      decision.prio.push_back($urandom_range(7));
      decision.discard.push_back($urandom_range(99) < discard_pct);
      decision.convert.push_back(!(cut_through && patch_on) && $urandom_range(99) < convert_pct);
    end
    return decision;
  endfunction

  function automatic int new_copy_id();
    int id;
    do begin
      id           = next_copy_id;
      next_copy_id = (next_copy_id + 1) & 32'hFFFF;
    end while (model.copies.exists(
        id
    ));
    return id;
  endfunction

  // Words 1 to 3 of the head cell, each alone, as the step converter writes
  // them. The neighbouring halves (metadata word 0 and the other patch word of
  // the row) are checked by every later copy.
  task automatic patch_frame(input frame_c frame);
    int my_epoch;
    my_epoch = epoch;
    for (int w = 1; w < META_WORDS; w++) begin
      logic [WORD_W-1:0] value;
      value = {$urandom, $urandom};
      patch_if.valid = 1'b1;
      patch_if.addr = {handle_t'(frame.handle), CELL_WORD_W'(w)};
      patch_if.data = value;
      do @(posedge clk); while (!patch_if.ready && epoch == my_epoch);
      if (epoch != my_epoch) return;
      frame.patch[w] = value;
      patches++;
      @(negedge clk);
      patch_if.valid = 1'b0;
    end
    frame.patched = 1;
  endtask

  task automatic fwd_decide(input decision_c decision);
    int my_epoch;
    int added;
    my_epoch = epoch;
    added    = 0;
    if (patch_on && !decision.cut_through && decision.frame.admitted) begin
      patch_frame(decision.frame);
      patch_if.valid = 1'b0;
      if (epoch != my_epoch) return;
    end
    for (int c = 0; c < NUM_QCLASS; c++) begin
      port_mask_t wanted;
      port_mask_t granted;
      wanted = '0;
      foreach (decision.egress[i]) begin
        if (decision.qclass[i] == qclass_e'(c)) wanted[decision.egress[i]] = 1'b1;
      end
      if (wanted == '0) continue;

      // Reserve where credit is published
      granted = wanted;
      if (!decision.unreserved) begin
        for (int g = 0; g < NUM_PORTS; g++) begin
          if (!enq_if.credit[g][c]) granted[g] = 1'b0;
        end
        if (granted != '0) begin
          enq_if.rsv_valid = 1'b1;
          enq_if.rsv_mask  = granted;
          enq_if.rsv_class = qclass_e'(c);
          @(negedge clk);
          enq_if.rsv_valid = 1'b0;
        end
      end

      foreach (decision.egress[i]) begin
        enq_t  entry;
        copy_c copy;
        if (decision.qclass[i] != qclass_e'(c) || !granted[decision.egress[i]]) continue;
        if (epoch != my_epoch) return;

        // Some reservations are handed back unused
        if (!decision.unreserved && $urandom_range(99) < return_pct) begin
          enq_if.unrsv_valid = 1'b1;
          enq_if.unrsv_mask  = port_mask_t'(1) << decision.egress[i];
          enq_if.unrsv_class = qclass_e'(c);
          @(negedge clk);
          enq_if.unrsv_valid = 1'b0;
          continue;
        end

        copy                 = new();
        copy.id              = new_copy_id();
        copy.frame           = decision.frame;
        copy.egress          = decision.egress[i];
        copy.qclass          = decision.qclass[i];
        copy.prio            = decision.prio[i];
        copy.act             = '0;
        copy.act.fmt         = decision.discard[i] ? FMT_DISCARD : fmt_e'($urandom_range(6));
        copy.act.seq         = 16'(copy.id);
        copy.act.path        = 4'($urandom_range(15));
        copy.act.cut_through = decision.cut_through;
        copy.act.ptp_event   = 1'($urandom_range(1));
        copy.act.ptp_convert = decision.convert[i];
        copy.act.ingress     = port_t'(decision.frame.port);
        copy.act.len         = decision.cut_through ? '0 : flen_t'(decision.frame.len);
        entry.egress         = port_t'(copy.egress);
        entry.qclass         = copy.qclass;
        entry.prio           = 3'(copy.prio);
        entry.handle         = handle_t'(decision.frame.handle);
        entry.action         = copy.act;
        enq_if.valid         = 1'b1;
        enq_if.entry         = entry;
        do @(posedge clk); while (!enq_if.ready && epoch == my_epoch);
        if (epoch != my_epoch) return;
        copy.enqueued_at = now;
        model.add_copy(copy);
        added++;
        @(negedge clk);
        enq_if.valid = 1'b0;
      end
    end

    if (added != 0 || decision.done) begin
      copy_if.valid  = 1'b1;
      copy_if.handle = handle_t'(decision.frame.handle);
      copy_if.add    = 3'(added);
      copy_if.done   = decision.done;
      @(negedge clk);
      copy_if.valid = 1'b0;
    end
  endtask

  initial begin
    seed_thread(100);
    enq_if.valid       = 1'b0;
    enq_if.entry       = '0;
    enq_if.rsv_valid   = 1'b0;
    enq_if.rsv_mask    = '0;
    enq_if.rsv_class   = QC_RING;
    enq_if.unrsv_valid = 1'b0;
    enq_if.unrsv_mask  = '0;
    enq_if.unrsv_class = QC_RING;
    copy_if.valid      = 1'b0;
    copy_if.handle     = '0;
    copy_if.add        = '0;
    copy_if.done       = 1'b0;
    patch_if.valid     = 1'b0;
    patch_if.addr      = '0;
    patch_if.data      = '0;
    fwd_busy           = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && decisions.size() != 0) begin
        decision_c decision;
        decision = decisions.pop_front();
        fwd_busy = 1'b1;
        fwd_decide(decision);
        enq_if.valid       = 1'b0;
        enq_if.rsv_valid   = 1'b0;
        enq_if.unrsv_valid = 1'b0;
        copy_if.valid      = 1'b0;
        patch_if.valid     = 1'b0;
        fwd_busy           = 1'b0;
      end
    end
  end

  // WRITERS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_src
    task automatic send_frame();
      frame_c frame;
      word_t  words    [$];
      int     nwords;
      int     my_epoch;
      meta0_t meta;
      real    start;

      my_epoch = epoch;
      frame    = new();
      frame.id = next_frame_id++;
      frame.port = p;
      if (line_src[p] || short_pct[p] + full_pct[p] != 0) begin
        int pick;
        pick = $urandom_range(99);
        if (pick < short_pct[p]) begin
          frame.len = $urandom_range(MIN_FRAME_BYTES, 65);
        end else if (pick < short_pct[p] + full_pct[p]) begin
          frame.len = 1518;
        end else begin
          frame.len = $urandom_range(MIN_FRAME_BYTES, 1518);
        end
      end else if (one_cell) begin
        frame.len = $urandom_range(MIN_FRAME_BYTES, 65);
      end else if ($urandom_range(99) < long_pct) begin
        frame.len = $urandom_range(MIN_FRAME_BYTES, MAX_FRAME_BYTES);
      end else begin
        frame.len = $urandom_range(MIN_FRAME_BYTES, 200);
      end
      frame.err  = $urandom_range(99) < err_pct;
      frame.gen  = (p == HOST_PORT) && ($urandom_range(99) < gen_pct);
      frame.data = new[frame.len];
      for (int i = 0; i < frame.len; i++) frame.data[i] = 8'($urandom);

      meta          = '0;
      meta.rsvd[0]  = frame.gen;
      meta.port     = port_t'(p);
      meta.rx_valid = 1'b1;
      meta.rx_res   = META_TS_W'(frame.id);
      meta.ptp      = 1'($urandom_range(1));
      frame.meta    = meta;

      // Metadata word, then the data words
      words.push_back('{data: frame.meta, sof: 1'b1, eof: 1'b0, meta: 1'b1, last_bytes: '0,
                      err: 1'b0});
      nwords = (frame.len + 7) / 8;
      for (int i = 0; i < nwords; i++) begin
        word_t word;
        word = '0;
        for (int b = 0; b < 8; b++) begin
          if (8 * i + b < frame.len) word.data[8*b+:8] = frame.data[8*i+b];
        end
        if (i == nwords - 1) begin
          word.eof        = 1'b1;
          word.last_bytes = LAST_W'(frame.len % 8);
          word.err        = frame.err;
        end
        words.push_back(word);
      end

      // The line delivers the frame whether or not the writer keeps up.
      start = line_next[p];
      if (line_src[p]) begin
        line_next[p] += real'(frame.len + LINE_OVERHEAD) * cycles_per_byte[p];
      end

      for (int i = 0; i < words.size(); i++) begin
        if (line_src[p]) begin
          int group_end;
          group_end = (i / SRC_GROUP + 1) * SRC_GROUP;
          if (group_end > words.size()) group_end = words.size();
          while (real'(now) < start + real'(8 * group_end) * cycles_per_byte[p]) begin
            @(negedge clk);
          end
        end
        wr_if[p].valid = 1'b1;
        wr_if[p].word  = words[i];
        do @(posedge clk); while (!wr_if[p].ready && epoch == my_epoch);
        if (epoch != my_epoch) return;
        if (line_src[p]) begin
          int released;
          int lag;
          released = int'($floor((real'(now) - start) / (8.0 * cycles_per_byte[p])));
          released = (released / SRC_GROUP) * SRC_GROUP;
          if (released > words.size()) released = words.size();
          lag = released - i;
          if (lag > lag_max[p]) lag_max[p] = lag;
          if (lag > MAC_FIFO_WORDS) overruns[p]++;
        end
        if (i == 0) begin
          check(adm_if[p].valid, $sformatf("port %0d: no admission result with sof", p));
          frame.admitted = adm_if[p].admitted;
          frame.handle = int'(adm_if[p].handle);
          model.frames[frame.id] = frame;
          if (frame.admitted) begin
            admitted_count++;
            if (frame.gen) gen_admitted++;
            if (frame.gen && int'(u_buf.u_free.free_count) <= int'(glb.gen_reserve))
              gen_in_reserve++;
            last_admitted[p] = frame;
            if (hold_decisions) held.push_back(plan(frame, 1'b1));
            else decisions.push_back(plan(frame, 1'b1));
          end else begin
            rejected_count++;
          end
          if (quota_model && p >= XGMII_PORT) begin
            int source;
            bit expected;
            source   = (p == HOST_PORT) ? 0 : p - XGMII_PORT + 1;
            expected = source_cells[source] < source_quota[source];
            check(frame.admitted == expected, $sformatf(
                  "port %0d: frame admitted %0b with %0d of %0d cells held",
                  p,
                  frame.admitted,
                  source_cells[source],
                  source_quota[source]
                  ));
            if (frame.admitted) source_cells[source] += frame_cells(frame.len);
            else quota_expected++;
          end
        end else if (adm_if[p].valid) begin
          check(0, $sformatf("port %0d: admission result without sof", p));
        end
        if (words[i].eof && frame.admitted) begin
          if (hold_decisions) held.push_back(plan(frame, 1'b0));
          else decisions.push_back(plan(frame, 1'b0));
        end
        @(negedge clk);
        wr_if[p].valid = 1'b0;
        if (word_gap_max[p] != 0 && !line_src[p]) begin
          repeat ($urandom_range(word_gap_max[p])) @(negedge clk);
        end
      end
      if (!line_src[p] && !back_to_back[p]) repeat ($urandom_range(4, 20)) @(negedge clk);
    endtask

    initial begin
      seed_thread(200 + p);
      wr_if[p].valid = 1'b0;
      wr_if[p].word  = '0;
      wr_if[p].act   = '0;
      driver_busy[p] = 1'b0;
      forever begin
        @(negedge clk);
        if (rst_n && traffic_on[p]) begin
          driver_busy[p] = 1'b1;
          send_frame();
          wr_if[p].valid = 1'b0;
          driver_busy[p] = 1'b0;
        end
      end
    end
  end

  // MAC TRANSMIT LEVELS
  // A busy MAC shows more words than the binding level, so the reader of that
  // port waits between frames.
  for (genvar g = 0; g < NUM_GMII; g++) begin : g_tx_level
    initial begin
      seed_thread(400 + g);
      tx_level[g] = '0;
      forever begin
        repeat (16) @(negedge clk);
        if (line_sink[g]) begin
          if (g != XGMII_PORT) tx_level[g] = '0;
        end else if ($urandom_range(99) < tx_busy_pct) begin
          tx_level[g] = tx_level_t'($urandom_range(4, 16));
        end else begin
          tx_level[g] = tx_level_t'($urandom_range(3));
        end
      end
    end
  end

  // READERS
  for (genvar g = 0; g < NUM_PORTS; g++) begin : g_sink
    word_t   words[$];
    action_t act;

    initial begin
      seed_thread(300 + g);
      rd_if[g].ready = 1'b0;
      forever begin
        @(negedge clk);
        if (!line_sink[g]) begin
          rd_if[g].ready = $urandom_range(99) < ready_pct[g];
        end else if (g == XGMII_PORT) begin
          rd_if[g].ready = mac_words.size() < MAC_FIFO_WORDS;
        end else begin
          rd_if[g].ready = real'(now) >= sink_next[g];
        end
      end
    end

    // A GMII sink takes a word per 8 byte times and leaves the gap after a frame.
    always @(posedge clk) begin
      if (rst_n && line_sink[g] && g != XGMII_PORT && rd_if[g].valid && rd_if[g].ready) begin
        if (sink_next[g] < real'(now)) sink_next[g] = real'(now);
        if (!rd_if[g].word.meta) sink_next[g] += 8.0 * cycles_per_byte[g];
        if (rd_if[g].word.eof) sink_next[g] += real'(LINE_OVERHEAD) * cycles_per_byte[g];
      end
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        words.delete();
      end else if (rd_if[g].valid && rd_if[g].ready) begin
        if (rd_if[g].word.sof) begin
          if (words.size() != 0) begin
            model.fail($sformatf("egress %0d: sof inside a frame", g));
          end
          words.delete();
          act = rd_if[g].act;
        end
        words.push_back(rd_if[g].word);
        if (rd_if[g].word.eof) begin
          if (record_order) begin
            rx_order.push_back(list_rank(
                               model.copies.exists(
                                   int'(act.seq)
                               ) ? model.copies[int'(act.seq)].qclass : QC_RING,
                               model.copies.exists(
                                   int'(act.seq)) ? model.copies[int'(act.seq)].prio : 0
                               ));
          end
          model.receive(g, act, words);
          words.delete();
        end
      end
    end
  end

  // 10 GB/S TRANSMIT MODEL
  // Port 4's MAC holds 16 words, sends a data word every 2.56 cycles and the
  // overhead bytes after each frame. Metadata words take no wire time here,
  // since the tagger removes them. An empty FIFO inside a frame is an underrun.
  // A frame queued at least twice its own wire time before the last one left
  // the MAC is back to back with it, and wire time lost before it starts is a
  // gap. A whole frame must be read before it is sent, which takes about its
  // own wire time when the reader gets little more than line rate.
  longint queued_at [$];
  int     queued_len[$];
  longint last_eof;
  longint idle_since_eof;

  always @(posedge clk) begin
    if (!rst_n || !line_sink[XGMII_PORT]) begin
      queued_at.delete();
      queued_len.delete();
    end else if (rd_if[XGMII_PORT].valid && rd_if[XGMII_PORT].ready &&
                 rd_if[XGMII_PORT].word.sof) begin
      int seq;
      seq = int'(rd_if[XGMII_PORT].act.seq);
      queued_at.push_back(model.copies.exists(seq) ? model.copies[seq].enqueued_at : now);
      queued_len.push_back(model.copies.exists(seq) ? model.copies[seq].frame.len : 0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n || !line_sink[XGMII_PORT]) begin
      mac_words.delete();
      mac_sending    = 0;
      last_eof       = now;
      idle_since_eof = 0;
      mac_next    = real'(now);
    end else begin
      if (rd_if[XGMII_PORT].valid && rd_if[XGMII_PORT].ready) begin
        mac_words.push_back(rd_if[XGMII_PORT].word);
      end
      while (mac_words.size() != 0 && mac_words[0].meta) void'(mac_words.pop_front());
      if (real'(now) >= mac_next) begin
        if (mac_words.size() != 0) begin
          word_t word;
          word = mac_words.pop_front();
          if (!mac_sending && queued_at.size() != 0) begin
            if (real'(last_eof - queued_at[0]) >=
                2.0 * real'(queued_len[0] + LINE_OVERHEAD) * XGMII_CYCLES_PER_BYTE) begin
              backlog_idle += idle_since_eof;
            end
            void'(queued_at.pop_front());
            void'(queued_len.pop_front());
          end
          mac_sending = !word.eof;
          mac_next += 8.0 * XGMII_CYCLES_PER_BYTE;
          if (word.eof) begin
            mac_next += real'(LINE_OVERHEAD) * XGMII_CYCLES_PER_BYTE;
            last_eof       = now;
            idle_since_eof = 0;
          end
        end else if (mac_sending) begin
          underruns++;
        end else begin
          mac_next = real'(now);
          idle_since_eof++;
        end
      end
      if (mac_sending || real'(now) < mac_next) wire_cycles++;
      if (deq_if[XGMII_PORT].valid || mac_words.size() != 0 || mac_sending) backlog_cycles++;
      tx_level[XGMII_PORT] = tx_level_t'(mac_words.size());
    end
  end

  // SCHEDULER ORDER
  // An enqueue takes up to four cycles to reach the scheduler's choice.
  localparam int SETTLE = 4;

  initial now = 0;
  always @(posedge clk) now <= now + 1;

  for (genvar g = 0; g < NUM_PORTS; g++) begin : g_take
    always @(posedge clk) begin
      if (rst_n && check_rank && deq_if[g].valid && deq_if[g].ready) begin
        model.take(g, deq_if[g].entry.action, now, SETTLE);
      end
    end
  end

  // QUIET DETECTOR
  logic [NUM_PORTS-1:0] rd_valid_all;
  for (genvar g = 0; g < NUM_PORTS; g++) begin : g_valid_tap
    assign rd_valid_all[g] = rd_if[g].valid;
  end

  always @(posedge clk) begin
    if (|rd_valid_all || fwd_busy || decisions.size() != 0) begin
      quiet_cycles <= 0;
    end else begin
      quiet_cycles <= quiet_cycles + 1;
    end
  end

  // PHASE HELPERS
  task automatic set_traffic(input bit on);
    for (int p = 0; p < NUM_PORTS; p++) traffic_on[p] = on;
  endtask

  task automatic set_ready(input int pct);
    for (int g = 0; g < NUM_PORTS; g++) ready_pct[g] = pct;
  endtask

  task automatic set_gap(input int gmii_gap, input int host_gap);
    for (int p = 0; p < NUM_GMII; p++) word_gap_max[p] = gmii_gap;
    word_gap_max[HOST_PORT] = host_gap;
  endtask

  task automatic defaults();
    glb             = '0;
    glb.host_quota = 12'(NUM_CELLS);
    glb.gen_reserve = 8'd16;
    glb.ring_limit  = 12'd1024;
    glb.local_limit = 12'd512;
    port_up         = '1;
    for (int g = 0; g < NUM_PORTS; g++) begin
      egress_allowed[g] = 1;
      ct_allowed[g]     = 1;
    end
    set_ready(80);
    set_gap(40, 4);
    for (int p = 0; p < NUM_PORTS; p++) begin
      line_src[p]        = 0;
      line_sink[p]       = 0;
      cycles_per_byte[p] = (p == XGMII_PORT) ? XGMII_CYCLES_PER_BYTE : GMII_CYCLES_PER_BYTE;
      short_pct[p]       = 0;
      full_pct[p]        = 0;
      back_to_back[p]    = 0;
      lag_max[p]         = 0;
      overruns[p]        = 0;
    end
    glb.il0_quota  = 12'(NUM_CELLS);
    glb.il1_quota  = 12'(NUM_CELLS);
    fast_copy_pct  = 0;
    fast_mapping   = 0;
    host_to_fast   = 0;
    patch_on       = 0;
    hold_decisions = 0;
    quota_model    = 0;
    long_pct       = 15;
    one_cell       = 0;
    err_pct        = 5;
    gen_pct        = 20;
    ct_pct         = 60;
    sf_max         = 3;
    discard_pct    = 5;
    convert_pct    = 5;
    unreserved_pct = 0;
    return_pct     = 5;
    tx_busy_pct    = 30;
  endtask

  task automatic wait_drivers_idle();
    bit busy;
    do begin
      @(negedge clk);
      busy = 0;
      for (int p = 0; p < NUM_PORTS; p++) busy |= driver_busy[p];
    end while (busy);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    epoch++;
    repeat (5) @(negedge clk);
    decisions.delete();
    model.clear();
    for (int p = 0; p < NUM_PORTS; p++) begin
      last_admitted[p] = null;
      que_drops[p]     = 0;
    end
    buf_nocell = 0;
    buf_quota  = 0;
    buf_trunc  = 0;
    rst_n      = 1'b1;
  endtask

  // Init length in cycles from the first cycle out of reset.
  task automatic check_init(input string name);
    int cycles;
    int buf_cycles;
    $display("%0t: %s", $time, name);
    cycles     = 0;
    buf_cycles = -1;
    while (!que_init_done) begin
      @(posedge clk);
      cycles++;
      if (buf_init_done && buf_cycles < 0) buf_cycles = cycles;
    end
    check(buf_cycles == NUM_CELLS + 1, $sformatf("%s: buffer init took %0d cycles", name, buf_cycles
          ));
    check(cycles == QUEUE_ENTRIES + 1, $sformatf("%s: queue init took %0d cycles", name, cycles));
    check(early_ready == 0, $sformatf("%s: %0d transfers offered before init", name, early_ready));
    check(first_admit_cycle == init_cycle, $sformatf(
          "%s: first frame taken %0d cycles after init", name, first_admit_cycle - init_cycle));
  endtask

  // Every cell back on the free list or held as a writer's spare, each once.
  task automatic check_cells(input string name);
    bit    seen    [NUM_CELLS];
    int    count;
    int    dup;
    cell_t current;
    count = 0;
    dup = 0;
    current = u_buf.u_free.head;
    for (int i = 0; i < int'(u_buf.u_free.free_count); i++) begin
      if (seen[current]) dup++;
      seen[current] = 1;
      count++;
      current = u_buf.u_free.u_link.g_flops.mem[current];
    end
    if (u_buf.g_wr[0].u_wr.spare_valid) begin
      if (seen[u_buf.g_wr[0].u_wr.spare]) dup++;
      seen[u_buf.g_wr[0].u_wr.spare] = 1;
      count++;
    end
    if (u_buf.g_wr[1].u_wr.spare_valid) begin
      if (seen[u_buf.g_wr[1].u_wr.spare]) dup++;
      seen[u_buf.g_wr[1].u_wr.spare] = 1;
      count++;
    end
    if (u_buf.g_wr[2].u_wr.spare_valid) begin
      if (seen[u_buf.g_wr[2].u_wr.spare]) dup++;
      seen[u_buf.g_wr[2].u_wr.spare] = 1;
      count++;
    end
    if (u_buf.g_wr[3].u_wr.spare_valid) begin
      if (seen[u_buf.g_wr[3].u_wr.spare]) dup++;
      seen[u_buf.g_wr[3].u_wr.spare] = 1;
      count++;
    end
    if (u_buf.g_wr[4].u_wr.spare_valid) begin
      if (seen[u_buf.g_wr[4].u_wr.spare]) dup++;
      seen[u_buf.g_wr[4].u_wr.spare] = 1;
      count++;
    end
    if (u_buf.g_wr[5].u_wr.spare_valid) begin
      if (seen[u_buf.g_wr[5].u_wr.spare]) dup++;
      seen[u_buf.g_wr[5].u_wr.spare] = 1;
      count++;
    end
    if (u_buf.g_wr[6].u_wr.spare_valid) begin
      if (seen[u_buf.g_wr[6].u_wr.spare]) dup++;
      seen[u_buf.g_wr[6].u_wr.spare] = 1;
      count++;
    end
    check(count == NUM_CELLS && dup == 0, $sformatf(
          "%s: %0d cells returned, %0d twice", name, count, dup));
    check(u_buf.host_cells == 0 && u_buf.il0_cells == 0 && u_buf.il1_cells == 0, $sformatf(
          "%s: %0d, %0d and %0d cells still counted against the quotas", name, u_buf.host_cells,
          u_buf.il0_cells, u_buf.il1_cells));
    check(int'(u_que.free_count) + int'(u_que.alloc_valid) == QUEUE_ENTRIES && u_que.nonempty == '0,
          $sformatf(
          "%s: queue pool holds %0d free entries",
          name,
          int'(u_que.free_count) + int'(u_que.alloc_valid)
          ));
  endtask

  // Stop traffic, let every copy leave, then account for all of them.
  task automatic drain_and_check(input string name);
    $display("%0t: %s, draining", $time, name);
    set_traffic(0);
    set_ready(100);
    port_up = '1;
    for (int g = 0; g < NUM_GMII; g++) begin
      if (g != XGMII_PORT) line_sink[g] = 0;
    end
    wait_drivers_idle();
    while (quiet_cycles < DRAIN_QUIET) @(negedge clk);
    for (int g = 0; g < NUM_PORTS; g++) begin
      check(model.unsent(g) == que_drops[g], $sformatf(
            "%s: egress %0d: %0d copies not sent, %0d counted dropped",
            name,
            g,
            model.unsent(
                g
            ),
            que_drops[g]
            ));
    end
    check_cells(name);
    check(model.errors == 0, $sformatf(
          "%s: %0d copy errors, last: %s", name, model.errors, model.last_error));
    model.errors = 0;
    model.forget_sent_lists();
    for (int p = 0; p < NUM_PORTS; p++) que_drops[p] = 0;
  endtask

  task automatic dump_state();
    $display("quiet %0d decisions %0d fwd_busy %0b rd_valid %b deq_valid %b free %0d", quiet_cycles,
             decisions.size(), fwd_busy, rd_valid_all, u_buf.deq_valid, u_buf.u_free.free_count);
    for (int p = 0; p < NUM_PORTS; p++) begin
      $display("port %0d: driver %0b traffic %0b ready_pct %0d", p, driver_busy[p], traffic_on[p],
               ready_pct[p]);
    end
    $display("writers in %p", {u_buf.g_wr[0].u_wr.in_state, u_buf.g_wr[1].u_wr.in_state,
                               u_buf.g_wr[2].u_wr.in_state, u_buf.g_wr[3].u_wr.in_state,
                               u_buf.g_wr[4].u_wr.in_state, u_buf.g_wr[5].u_wr.in_state,
                               u_buf.g_wr[6].u_wr.in_state});
    $display("readers %p", {u_buf.g_rd[0].u_rd.state, u_buf.g_rd[1].u_rd.state,
                            u_buf.g_rd[2].u_rd.state, u_buf.g_rd[3].u_rd.state,
                            u_buf.g_rd[4].u_rd.state, u_buf.g_rd[5].u_rd.state,
                            u_buf.g_rd[6].u_rd.state});
    $display("enq valid %0b ready %0b in_valid %0b stall %0b nonempty %0h", enq_if.valid,
             enq_if.ready, u_que.in_valid, u_que.in_stall, u_que.nonempty);
  endtask

  // WATCHDOG
  initial begin
    int limit_us;
    if (!$value$plusargs("watchdog_us=%d", limit_us)) limit_us = 10000;
    /* verilator lint_off ZERODLY */  // the limit comes from a plusarg
    #(limit_us * 1000);
    /* verilator lint_on ZERODLY */
    dump_state();
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "bufq: watchdog expired after %0d us", limit_us);
  end

  // PHASES
  task automatic phase_random();
    defaults();
    check_rank = 1;
    set_traffic(1);
    repeat (60000) @(negedge clk);
    drain_and_check("random");
    check_rank = 0;
    $display("random: %0d frames admitted, %0d refused", admitted_count, rejected_count);
  endtask

  // Bursts from every writer, with unreserved enqueues against short lists
  task automatic phase_burst();
    defaults();
    set_gap(0, 0);
    set_ready(60);
    que_drops_total = 0;
    unreserved_pct  = 10;
    discard_pct     = 0;
    glb.local_limit = 12'd6;
    set_traffic(1);
    repeat (30000) @(negedge clk);
    drain_and_check("burst");
    check(que_drops_total > 0, $sformatf("burst: %0d copies dropped at enqueue", que_drops_total));
  endtask

  // Scheduling order on one egress
  task automatic phase_order();
    int inversions;
    defaults();
    for (int g = 1; g < NUM_PORTS; g++) egress_allowed[g] = 0;
    ready_pct[0]  = 0;
    ct_pct        = 0;
    discard_pct   = 0;
    long_pct      = 0;
    err_pct       = 0;
    sf_max        = 6;
    traffic_on[2] = 1;
    traffic_on[5] = 1;
    check_rank    = 1;
    repeat (20000) @(negedge clk);
    set_traffic(0);
    wait_drivers_idle();
    while (decisions.size() != 0 || fwd_busy) @(negedge clk);
    repeat (200) @(negedge clk);
    rx_order.delete();
    record_order = 1;
    ready_pct[0] = 100;
    while (quiet_cycles < DRAIN_QUIET) @(negedge clk);
    record_order = 0;
    inversions   = 0;
    for (int i = 2; i < rx_order.size(); i++) begin
      if (rx_order[i] < rx_order[i-1]) inversions++;
    end
    check(rx_order.size() > 20 && inversions == 0, $sformatf(
          "order: %0d frames, %0d out of rank order", rx_order.size(), inversions));
    drain_and_check("order");
    check_rank = 0;
  endtask

  // Exhaustion: readers stalled until cells run out
  task automatic phase_exhaustion();
    defaults();
    set_ready(0);
    set_gap(0, 0);
    long_pct        = 60;
    ct_pct          = 100;
    glb.gen_reserve = 8'd0;
    buf_nocell      = 0;
    buf_trunc       = 0;
    set_traffic(1);
    repeat (40000) @(negedge clk);
    check(buf_nocell > 0, $sformatf("exhaustion: %0d frames refused for lack of cells", buf_nocell
          ));
    check(buf_trunc > 0, $sformatf("exhaustion: %0d frames truncated", buf_trunc));
    drain_and_check("exhaustion");
  endtask

  // Truncation behind fast cut-through readers. Store-and-forward copies wait
  // on stalled egress ports until cells run out, while the cut-through copies
  // leave ports that are always ready, so the readers catch up with the
  // writers they follow when those truncate.
  task automatic phase_chase();
    int admitted_before;
    int reports_before;
    defaults();
    set_gap(0, 0);
    long_pct        = 100;
    ct_pct          = 100;
    sf_max          = 6;
    glb.gen_reserve = 8'd0;
    for (int g = 0; g < NUM_PORTS; g++) begin
      ready_pct[g]      = (g < NUM_RING) ? 100 : 0;
      ct_allowed[g]     = g < NUM_RING;
      egress_allowed[g] = g >= NUM_RING;
    end
    buf_trunc       = 0;
    admitted_before = admitted_count;
    reports_before  = trunc_reports;
    for (int p = 0; p < NUM_GMII; p++) traffic_on[p] = 1;
    repeat (160000) @(negedge clk);
    check(buf_trunc > 0, $sformatf("chase: %0d frames truncated", buf_trunc));
    drain_and_check("chase");
    check(trunc_reports - reports_before == admitted_count - admitted_before, $sformatf(
          "chase: %0d truncation reports for %0d frames admitted",
          trunc_reports - reports_before,
          admitted_count - admitted_before
          ));
  endtask

  // Local quota and generator reserve
  task automatic phase_quota();
    defaults();
    set_ready(0);
    set_gap(0, 0);
    long_pct              = 50;
    glb.host_quota       = 12'd200;
    glb.il0_quota        = 12'd200;
    glb.il1_quota        = 12'd200;
    glb.gen_reserve       = 8'd100;
    gen_pct               = 30;
    buf_quota             = 0;
    buf_nocell            = 0;
    gen_admitted          = 0;
    gen_in_reserve        = 0;
    sf_max                = 4;
    traffic_on[4]         = 1;
    traffic_on[5]         = 1;
    traffic_on[HOST_PORT] = 1;
    repeat (20000) @(negedge clk);
    check(buf_quota > 0, $sformatf("quota: %0d local frames refused", buf_quota));
    check(!host_room, "quota: host room shown with the quota used up");
    check(u_buf.host_cells <= 200 + 13 && u_buf.il0_cells <= 200 + 13 &&
          u_buf.il1_cells <= 200 + 13, $sformatf(
          "quota: %0d, %0d and %0d cells held", u_buf.host_cells, u_buf.il0_cells,
          u_buf.il1_cells));
    for (int p = 0; p < NUM_RING; p++) traffic_on[p] = 1;
    repeat (120000) @(negedge clk);
    check(buf_nocell > 0, $sformatf("reserve: %0d frames refused at the reserve", buf_nocell));
    check(gen_in_reserve > 0, $sformatf(
          "reserve: %0d generator frames taken from the reserve", gen_in_reserve));
    drain_and_check("quota");
    check(host_room, "quota: no host room after the drain");
  endtask

  // SLOT USE
  // Counted from the grants, for the bandwidth figures printed by the phases.
  localparam int HOST_WRITE_SLOT = 2 * NUM_GMII;
  localparam int HOST_READ_SLOT = 2 * NUM_GMII + 1;

  longint fast_write_words;
  longint fast_read_words;
  longint fast_borrowed;
  longint gmii_idle_slots;
  longint host_write_words;
  longint host_read_words;
  longint host_own_write_words;
  longint host_own_read_words;
  longint unused_slots;
  int     host_backlog_min;  // host copies queued and not yet sent
  longint slot_cycles;
  int     fast_fifo_max;

  always @(posedge clk) begin
    if (rst_n && buf_init_done) begin
      int owner;
      slot_cycles++;
      owner = int'(u_buf.slot) / 2;
      if (u_buf.wb_gnt[XGMII_PORT]) fast_write_words += 1 + u_buf.wb_pair[XGMII_PORT];
      if (u_buf.rb_gnt[XGMII_PORT]) fast_read_words += 1 + u_buf.rb_pair[XGMII_PORT];
      if (u_buf.wb_gnt[HOST_PORT]) begin
        host_write_words += 1 + u_buf.wb_pair[HOST_PORT];
        if (int'(u_buf.slot) == HOST_WRITE_SLOT) begin
          host_own_write_words += 1 + u_buf.wb_pair[HOST_PORT];
        end
      end
      if (u_buf.rb_gnt[HOST_PORT]) begin
        host_read_words += 1 + u_buf.rb_pair[HOST_PORT];
        if (int'(u_buf.slot) == HOST_READ_SLOT) begin
          host_own_read_words += 1 + u_buf.rb_pair[HOST_PORT];
        end
      end
      if (!u_buf.req_en) unused_slots++;
      if (model.enqueued[HOST_PORT] - model.received[HOST_PORT] < host_backlog_min) begin
        host_backlog_min = model.enqueued[HOST_PORT] - model.received[HOST_PORT];
      end
      if (owner < NUM_GMII && owner != XGMII_PORT) begin
        if (!u_buf.wb_gnt[owner] && !u_buf.rb_gnt[owner]) begin
          gmii_idle_slots++;
          if (u_buf.wb_gnt[XGMII_PORT] || u_buf.rb_gnt[XGMII_PORT]) fast_borrowed++;
        end
      end
      if (int'(u_buf.g_wr[XGMII_PORT].u_wr.fifo_count) > fast_fifo_max) begin
        fast_fifo_max = int'(u_buf.g_wr[XGMII_PORT].u_wr.fifo_count);
      end
    end
  end

  task automatic clear_slot_use();
    fast_write_words     = 0;
    fast_read_words      = 0;
    fast_borrowed        = 0;
    gmii_idle_slots      = 0;
    host_write_words     = 0;
    host_read_words      = 0;
    host_own_write_words = 0;
    host_own_read_words  = 0;
    unused_slots         = 0;
    host_backlog_min     = NUM_CELLS;
    slot_cycles          = 0;
    fast_fifo_max        = 0;
    buf_nocell           = 0;
    que_drops_total      = 0;
    underruns            = 0;
    wire_cycles          = 0;
    backlog_idle         = 0;
    backlog_cycles       = 0;
  endtask

  task automatic report_slot_use(input string name);
    real us;
    real rounds;
    us     = real'(slot_cycles) * 2.5e-3;
    rounds = real'(slot_cycles) / 16.0;
    $display("%s: port 4 wrote %0.1f MB/s and read %0.1f MB/s, %0.2f idle GMII slots a round",
             name, real'(fast_write_words) * 8.0 / us, real'(fast_read_words) * 8.0 / us,
             real'(gmii_idle_slots) / rounds);
    $display("%s: port 4 used %0.2f idle GMII slots a round, writer FIFO up to %0d words", name,
             real'(fast_borrowed) / rounds, fast_fifo_max);
    $display("%s: %0d frames refused for cells, %0d decisions waiting, %0d copies dropped at the queue",
             name, buf_nocell, decisions.size(), que_drops_total);
    $display("%s: ingress lag up to %0d words on port 4, %0p on all ports", name,
             lag_max[XGMII_PORT], lag_max);
    $display("%s: port 4 wire busy %0.1f %% while backlogged, %0d cycles of gaps, %0d underruns",
             name, 100.0 * real'(wire_cycles) / real'(backlog_cycles > 0 ? backlog_cycles : 1),
             backlog_idle, underruns);
    $display("%s: host wrote %0.1f MB/s and read %0.1f MB/s, %0.2f slots a round unused", name,
             real'(host_write_words) * 8.0 / us, real'(host_read_words) * 8.0 / us,
             real'(unused_slots) / rounds);
    $display("%s: host wrote %0.1f MB/s and read %0.1f MB/s in its own slots", name,
             real'(host_own_write_words) * 8.0 / us, real'(host_own_read_words) * 8.0 / us);
  endtask

  task automatic start_line(input int port);
    line_src[port]  = 1;
    line_next[port] = real'(now);
    traffic_on[port] = 1;
  endtask

  // Port 4 at 10 Gb/s beside five GMII ports at line rate. Every source keeps
  // its line schedule, and a word that would wait more than the MAC's FIFO
  // holds counts as an overrun. The GMII frames are long, which leaves the
  // fewest idle slots. Half of port 4's frames are 61 to 65 bytes.
  task automatic phase_fast();
    defaults();
    glb.xgmii_attach = 1'b1;
    ct_allowed[XGMII_PORT] = 0;
    patch_on      = 1;
    convert_pct   = 20;
    fast_mapping  = 1;
    err_pct       = 2;
    set_gap(0, 4);
    for (int g = 0; g < NUM_GMII; g++) begin
      line_sink[g] = 1;
      sink_next[g] = real'(now);
      if (g != XGMII_PORT) full_pct[g] = 80;
    end
    rd_if[HOST_PORT].ready = 1'b1;
    ready_pct[HOST_PORT] = 100;
    short_pct[XGMII_PORT] = 50;
    full_pct[XGMII_PORT] = 20;
    patches = 0;
    clear_slot_use();
    for (int p = 0; p < NUM_GMII; p++) start_line(p);
    traffic_on[HOST_PORT] = 1;
    repeat (100000) @(negedge clk);
    report_slot_use("fast");
    for (int p = 0; p < NUM_GMII; p++) begin
      check(overruns[p] == 0, $sformatf("fast: port %0d fell %0d times more than %0d words behind its line",
            p, overruns[p], MAC_FIFO_WORDS));
    end
    check(underruns == 0, $sformatf("fast: %0d underrun cycles on port 4", underruns));
    check(backlog_idle == 0, $sformatf(
          "fast: %0d cycles lost between back-to-back frames on port 4", backlog_idle));
    check(buf_nocell == 0 && que_drops_total == 0, $sformatf(
          "fast: %0d frames refused and %0d copies dropped at a sustainable load", buf_nocell,
          que_drops_total));
    check(patches > 0, $sformatf("fast: %0d patch writes", patches));
    drain_and_check("fast");
    glb.xgmii_attach = 1'b0;
  endtask

  // Back-to-back frames to port 4 at 10 Gb/s: frames from port 4 and from the
  // host are copied to port 4, which is more than its line takes, under the
  // same GMII load.
  task automatic phase_fast_egress();
    defaults();
    glb.xgmii_attach = 1'b1;
    ct_allowed[XGMII_PORT] = 0;
    fast_mapping  = 1;
    host_to_fast  = 1;
    err_pct       = 0;
    for (int g = 0; g < NUM_GMII; g++) begin
      line_sink[g] = 1;
      sink_next[g] = real'(now);
      if (g != XGMII_PORT) full_pct[g] = 80;
    end
    ready_pct[HOST_PORT] = 100;
    short_pct[XGMII_PORT] = 30;
    full_pct[XGMII_PORT] = 30;
    set_gap(0, 0);
    clear_slot_use();
    for (int p = 0; p < NUM_GMII; p++) start_line(p);
    traffic_on[HOST_PORT] = 1;
    repeat (100000) @(negedge clk);
    report_slot_use("fast egress");
    check(underruns == 0, $sformatf("fast egress: %0d underrun cycles on port 4", underruns));
    check(backlog_idle == 0, $sformatf(
          "fast egress: %0d cycles lost between back-to-back frames on port 4", backlog_idle));
    drain_and_check("fast egress");
    glb.xgmii_attach = 1'b0;
  endtask

  // Host bandwidth under full load. Every GMII port carries full-size frames at
  // line rate and port 4 runs at 10 Gb/s both ways, so few idle slots are left.
  // The host writes full-size frames back to back, and its egress is held at
  // first so that its reader starts with a backlog and never waits for the
  // writer. The host must get 16 bytes a round from each of its own slots,
  // which is checked on those slots alone because the idle slots it also gets
  // would hide a loss there. The margin covers the words that move alone, such
  // as metadata word 0, and the cycles between frames, about 1 % here.
  localparam real HOST_SLOT_MBPS = 400.0;
  localparam real HOST_MARGIN = 0.05;
  localparam int HOST_BACKLOG_CYCLES = 32000;
  localparam int HOST_WINDOW_CYCLES = 40000;  // 2,500 rounds

  task automatic phase_host_rate();
    real   us;
    real   floor_rate;
    real   rate       [4];
    string what       [4];
    defaults();
    glb.xgmii_attach = 1'b1;
    ct_allowed[XGMII_PORT] = 0;
    patch_on     = 1;
    convert_pct  = 20;
    fast_mapping = 1;
    err_pct      = 0;
    set_gap(0, 0);
    for (int g = 0; g < NUM_GMII; g++) begin
      line_sink[g] = 1;
      sink_next[g] = real'(now);
      if (g != XGMII_PORT) full_pct[g] = 100;
    end
    short_pct[XGMII_PORT]    = 50;
    full_pct[XGMII_PORT]     = 20;
    full_pct[HOST_PORT]      = 100;
    back_to_back[HOST_PORT]  = 1;
    ready_pct[HOST_PORT]     = 0;
    patches = 0;
    clear_slot_use();
    for (int p = 0; p < NUM_GMII; p++) start_line(p);
    traffic_on[HOST_PORT] = 1;
    repeat (HOST_BACKLOG_CYCLES) @(negedge clk);

    // Measure with the host egress open
    ready_pct[HOST_PORT] = 100;
    clear_slot_use();
    repeat (HOST_WINDOW_CYCLES) @(negedge clk);
    report_slot_use("host rate");
    $display("host rate: at least %0d host copies waiting to be sent", host_backlog_min);

    us         = real'(slot_cycles) * 2.5e-3;
    floor_rate = HOST_SLOT_MBPS * (1.0 - HOST_MARGIN);
    rate       = '{real'(host_own_write_words) * 8.0 / us, real'(host_own_read_words) * 8.0 / us,
                   real'(host_write_words) * 8.0 / us, real'(host_read_words) * 8.0 / us};
    what       = '{"wrote in its own slot", "read in its own slot", "wrote", "read"};
    check(slot_cycles >= HOST_WINDOW_CYCLES - 1, $sformatf(
          "host rate: measured over %0d cycles", slot_cycles));
    check(host_backlog_min >= 2, $sformatf(
          "host rate: the host reader had only %0d copies left to send", host_backlog_min));
    for (int i = 0; i < 4; i++) begin
      check(rate[i] >= floor_rate, $sformatf(
            "host rate: host %s %0.1f MB/s, at least %0.1f MB/s expected", what[i], rate[i],
            floor_rate));
    end
    for (int p = 0; p < NUM_GMII; p++) begin
      check(overruns[p] == 0, $sformatf(
            "host rate: port %0d fell %0d times more than %0d words behind its line", p,
            overruns[p], MAC_FIFO_WORDS));
    end
    check(underruns == 0, $sformatf("host rate: %0d underrun cycles on port 4", underruns));
    drain_and_check("host rate");
    glb.xgmii_attach = 1'b0;
  endtask

  // One quota per local source. Egress is stalled and no frame is released, so
  // the cells each source holds follow from the frames admitted alone. With frames
  // of one cell each count stops exactly at its quota.
  task automatic phase_quota_source(bit single);
    int free_cells;
    bit expected_room;
    defaults();
    set_ready(0);
    set_gap(0, 0);
    long_pct        = 50;
    gen_pct         = 0;
    err_pct         = 0;
    one_cell        = single;
    glb.host_quota  = 12'd60;
    glb.il0_quota   = 12'd90;
    glb.il1_quota   = 12'd30;
    source_quota[0] = 60;
    source_quota[1] = 90;
    source_quota[2] = 30;
    source_cells    = '{0, 0, 0};
    quota_expected  = 0;
    buf_quota       = 0;
    quota_model     = 1;
    hold_decisions  = 1;
    traffic_on[4]   = 1;
    traffic_on[5]   = 1;
    traffic_on[HOST_PORT] = 1;
    repeat (20000) @(negedge clk);
    set_traffic(0);
    wait_drivers_idle();
    repeat (20) @(negedge clk);
    check(quota_expected > 0 && buf_quota == quota_expected, $sformatf(
          "quota per source: %0d frames refused, %0d expected", buf_quota, quota_expected));
    for (int i = 0; i < 3; i++) begin
      check(source_cells[i] >= source_quota[i] && source_cells[i] < source_quota[i] + 13,
            $sformatf("quota per source: source %0d holds %0d cells against %0d", i,
                      source_cells[i], source_quota[i]));
      if (single) begin
        check(source_cells[i] == source_quota[i], $sformatf(
              "quota per source: source %0d stopped at %0d one-cell frames against %0d", i,
              source_cells[i], source_quota[i]));
      end
    end
    free_cells = NUM_CELLS - NUM_PORTS - source_cells[0] - source_cells[1] - source_cells[2];
    expected_room = source_cells[0] + 13 <= source_quota[0] &&
        free_cells >= int'(glb.gen_reserve) + 13;
    check(host_room == expected_room, $sformatf("quota per source: host room %0b, expected %0b",
          host_room, expected_room));
    glb.host_quota = 12'(source_cells[0] + 13);
    repeat (4) @(negedge clk);
    check(host_room, "quota per source: no host room with 13 cells left under the quota");
    quota_model    = 0;
    hold_decisions = 0;
    while (held.size() != 0) decisions.push_back(held.pop_front());
    drain_and_check("quota per source");
  endtask

  // Port taken out with copies queued for it
  task automatic phase_port_down();
    defaults();
    ready_pct[2] = 0;
    discard_pct  = 0;
    set_traffic(1);
    repeat (20000) @(negedge clk);
    port_up[2] = 1'b0;
    repeat (5000) @(negedge clk);
    ready_pct[2] = 100;
    repeat (10000) @(negedge clk);
    set_traffic(0);
    wait_drivers_idle();
    while (quiet_cycles < DRAIN_QUIET) @(negedge clk);
    check(que_drops[2] > 0, $sformatf("port down: %0d copies flushed", que_drops[2]));
    drain_and_check("port down");
  endtask

  // Core reset in mid-traffic, then traffic again
  task automatic phase_reset();
    defaults();
    set_gap(10, 2);
    set_traffic(1);
    repeat (15000) @(negedge clk);
    early_ready = 0;
    apply_reset();
    check_init("reset");
    repeat (30000) @(negedge clk);
    drain_and_check("after reset");
  endtask

  // MAIN
  initial begin
    string only;
    if (!$value$plusargs("phase=%s", only)) only = "";
    seed_thread(0);
    model         = new();
    passed        = 0;
    failed        = 0;
    epoch         = 0;
    next_frame_id = 1;
    next_copy_id  = 0;
    early_ready   = 0;
    record_order  = 0;
    check_rank    = 0;
    quiet_cycles  = 0;
    set_traffic(0);
    defaults();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);

    // Init phase, with the host offering a frame from the first cycle
    traffic_on[HOST_PORT] = 1;
    rst_n = 1'b1;
    check_init("init");
    traffic_on[HOST_PORT] = 0;
    drain_and_check("first frame");

    if (only == "" || only == "random") phase_random();
    if (only == "" || only == "burst") phase_burst();
    if (only == "" || only == "order") phase_order();
    if (only == "" || only == "exhaustion") phase_exhaustion();
    if (only == "" || only == "chase") phase_chase();
    if (only == "" || only == "quota") phase_quota();
    if (only == "" || only == "port_down") phase_port_down();
    if (only == "" || only == "reset") phase_reset();
    if (only == "" || only == "fast") phase_fast();
    if (only == "" || only == "fast_egress") phase_fast_egress();
    if (only == "" || only == "host_rate") phase_host_rate();
    if (only == "" || only == "quota_source") phase_quota_source(1'b0);
    if (only == "" || only == "quota_cell") phase_quota_source(1'b1);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "bufq: %0d checks failed", failed);
    end
    $finish;
  end

endmodule
