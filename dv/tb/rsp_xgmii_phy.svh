typedef bit [8:0] xgmii_symbol_t;  // control bit above the byte

class rsp_xgmii_item;
  rsp_frame frame;  // null for a run of sequence ordered sets
  byte unsigned fault;  // 0x01 local fault, 0x02 remote fault
  int columns;  // sequence columns, -1 until stop_fault()
  int spacing;  // idle columns after each sequence column
endclass

class rsp_xgmii_phy extends rsp_phy;
  localparam real LaneTime = 0.8;
  localparam byte unsigned LocalFault = 8'h01;
  localparam byte unsigned RemoteFault = 8'h02;

  virtual rsp_xgmii_tb_if vif;
  mailbox #(rsp_xgmii_item) pending;

  // SENDING OPTIONS
  int start_lane = -1;  // -1 where the gap falls, 0, 4, or 8 for random
  bit dic = 1'b1;
  int pcs_percent;  // chance that a gap gains or loses four idles

  // DRIVER STATE
  rsp_frame current;
  xgmii_symbol_t symbols[$];
  int index;
  int gap_left;
  int deficit;
  xgmii_symbol_t filler[$];
  rsp_xgmii_item next_item;
  rsp_xgmii_item fault_item;
  rsp_xgmii_item urgent;
  bit aborting;
  bit stopping;
  bit closing;
  int wanted_lane = -1;

  // MONITOR RESULTS, INDEXED 0 FOR THE RECEIVE LINES AND 1 FOR THE TRANSMIT LINES
  int starts[2][2];  // frames started in lane 0 and lane 4
  int gap_min[2];  // gaps count the terminate and the idles up to the next start
  int gap_max[2];
  longint gap_sum[2];
  int gap_count[2];
  int sequences[2][2];  // local and remote fault sequences
  realtime last_sequence[2][2];
  longint words[2];
  longint idle_words[2];
  longint unknown_words[2];
  int violations[2];
  string violation_text[2];

  // MONITOR STATE
  bit active[2];
  bit in_data[2];
  rsp_frame open_frame[2];
  bytes_t open_bytes[2];
  int since_terminate[2];
  realtime monitor_edge[2];

  function new(virtual rsp_xgmii_tb_if vif, int node);
    this.vif = vif;
    this.node = node;
    this.port = rsp_pkg::XGMII_PORT;
    byte_time = LaneTime;
    pending = new();
    since_terminate = '{-1, -1};
    clear_stats();
  endfunction

  virtual function void open_pcap(string dir);
    pcap_out = new($sformatf("%s/n%0d_xg_out.pcap", dir, node));
    pcap_in  = new($sformatf("%s/n%0d_xg_in.pcap", dir, node));
  endfunction

  virtual function void send(rsp_frame frame);
    rsp_xgmii_item item = new();
    item.frame = frame;
    rsp_tb_stimulus::line($sformatf(
                          "n%0d xg send len %0d %08x fcs_bad %0d er_at %0d ctrl_at %0d %02x lane %0d preamble %0d gap %0d",
                          node,
                          frame.data.size(),
                          rsp_tb_stimulus::digest(
                              frame.data
                          ),
                          frame.fcs_bad,
                          frame.er_at,
                          frame.ctrl_at,
                          frame.ctrl_char,
                          frame.lane,
                          frame.preamble,
                          frame.gap
                          ));
    put(item);
  endfunction

  // Sequence ordered sets after the frames queued so far
  function void fault(byte unsigned kind, int columns, int spacing = 0);
    rsp_xgmii_item item = new();
    item.fault   = kind;
    item.columns = columns;
    item.spacing = spacing;
    rsp_tb_stimulus::line(
        $sformatf("n%0d xg fault %0d columns %0d spacing %0d", node, kind, columns, spacing));
    put(item);
  endfunction

  function void fault_for(byte unsigned kind, realtime duration);
    fault(kind, int'($ceil(duration / (4 * LaneTime))));
  endfunction

  // Sequence ordered sets from the next column on, cutting a frame being sent
  function void fault_now(byte unsigned kind, int columns);
    urgent = new();
    urgent.fault = kind;
    urgent.columns = columns;
    rsp_tb_stimulus::line($sformatf("n%0d xg fault now %0d columns %0d", node, kind, columns));
    queued++;
    if (held_at == $realtime) held_queued++;
  endfunction

  // Ends a run of sequence ordered sets given -1 columns at its next column
  function void stop_fault();
    rsp_tb_stimulus::line($sformatf("n%0d xg stop fault", node));
    stopping = 1'b1;
  endfunction

  // Ends the frame being sent with a terminate in the next lane
  virtual function void abort();
    rsp_tb_stimulus::line($sformatf("n%0d xg abort", node));
    aborting = 1'b1;
  endfunction

  function void put(rsp_xgmii_item item);
    queued++;
    if (held_at == $realtime) held_queued++;
    void'(pending.try_put(item));
  endfunction

  function void clear_stats();
    for (int side = 0; side < 2; side++) begin
      starts[side] = '{0, 0};
      gap_min[side] = 1 << 30;
      gap_max[side] = 0;
      gap_sum[side] = 0;
      gap_count[side] = 0;
      sequences[side] = '{0, 0};
      words[side] = 0;
      idle_words[side] = 0;
      unknown_words[side] = 0;
      violations[side] = 0;
      violation_text[side] = "";
      since_terminate[side] = -1;
    end
  endfunction

  function real gap_average(bit transmit);
    return gap_count[transmit] == 0 ? 0.0 : real'(gap_sum[transmit]) / gap_count[transmit];
  endfunction

  virtual task tx_cycles(int count);
    repeat (count) @(posedge vif.tx_clk);
  endtask

  virtual task rx_cycles(int count);
    repeat (count) @(posedge vif.rx_clk);
  endtask

  virtual function realtime rx_period();
    return 6.4 / (1.0 + rx_ppm * 1.0e-6);
  endfunction

  // The start goes into lane 0 of the word made just after the edge, so the SFD is in lane 7 of
  // the word sampled one edge later. A fixed start lane of 4 would move it by half a word.
  virtual function realtime sfd_after_edge();
    if (start_lane > 0) rsp_tb_log::error("a frame timed from its edge needs start_lane -1 or 0");
    return rx_period() + 7 * LaneTime;
  endfunction

  // The count of queued frames falls at the terminate, before the gap behind it has passed
  virtual function bit settled_idle();
    return settled_queued() == 0 && current == null && gap_left == 0 && filler.size() == 0 &&
        !fault_running();
  endfunction

  // Sequence ordered sets are on the receive lines, or about to be
  function bit fault_running();
    return fault_item != null || urgent != null;
  endfunction

  virtual task start();
    vif.rx_clk = 1'b0;
    vif.tx_clk = 1'b0;
    vif.rxd = {8{rsp_pkg::XGMII_IDLE}};
    vif.rxc = '1;
    rsp_tb_stimulus::line($sformatf(
                          "n%0d xg clocks rx %0.3f ppm %0.3f ns, tx %0.3f ppm %0.3f ns, lane %0d dic %0d pcs %0d%%",
                          node,
                          rx_ppm,
                          rx_phase,
                          tx_ppm,
                          tx_phase,
                          start_lane,
                          dic,
                          pcs_percent
                          ));
    fork
      run_rx_clock();
      run_tx_clock();
      run_driver();
      run_monitor(1'b0);
      run_monitor(1'b1);
    join_none
  endtask

  // CLOCKS
  task run_rx_clock();
    #(rx_phase);
    forever begin
      #(3.2 / (1.0 + rx_ppm * 1.0e-6));
      vif.rx_clk = ~vif.rx_clk;
      if (vif.rx_clk) begin
        hold();
        last_rx_edge = $realtime;
      end
    end
  endtask

  task run_tx_clock();
    #(tx_phase);
    forever begin
      #(3.2 / (1.0 + tx_ppm * 1.0e-6));
      vif.tx_clk = ~vif.tx_clk;
    end
  endtask

  // DRIVER
  // Each word is made 1 ps after the edge, so a frame queued in the time step of an edge
  // (such as the one that releases a reset) is sampled on the next edge.
  task run_driver();
    logic [63:0] data;
    logic [ 7:0] ctrl;
    forever begin
      @(posedge vif.rx_clk);
      #1ps;
      for (int lane = 0; lane < 8; lane++) {ctrl[lane], data[8*lane+:8]} = next_lane(lane);
      vif.rxd = data;
      vif.rxc = ctrl;
    end
  endtask

  function xgmii_symbol_t control(byte unsigned code);
    return {1'b1, code};
  endfunction

  function xgmii_symbol_t next_lane(int lane);
    xgmii_symbol_t symbol;

    // Urgent fault
    if (urgent != null && lane % 4 == 0) begin
      if (current != null) end_frame(lane, 1'b1);
      if (closing) close_frame();
      filler.delete();
      gap_left = 0;
      if (fault_item != null) finish_item();
      fault_item = urgent;
      urgent = null;
    end

    // Frame in flight
    if (current != null) begin
      if (aborting) begin
        aborting = 1'b0;
        end_frame(lane, 1'b0);
        return control(rsp_pkg::XGMII_TERMINATE);
      end
      symbol = symbols[index++];
      if (index == symbols.size()) end_frame(lane, 1'b0);
      return symbol;
    end
    aborting = 1'b0;

    if (gap_left > 0) begin
      gap_left--;
      if (gap_left == 0 && closing) close_frame();
      return control(rsp_pkg::XGMII_IDLE);
    end
    if (filler.size() != 0) return filler.pop_front();

    // Sequence ordered sets
    if (fault_item == null && next_item == null) void'(pending.try_get(next_item));
    if (fault_item == null && next_item != null && next_item.frame == null && lane % 4 == 0) begin
      fault_item = next_item;
      next_item  = null;
    end
    if (fault_item != null) begin
      if (lane % 4 != 0) return control(rsp_pkg::XGMII_IDLE);
      if (fault_item.columns == 0 || stopping) begin
        stopping = 1'b0;
        finish_item();
      end else begin
        if (fault_item.columns > 0) fault_item.columns--;
        filler.push_back(8'h00);
        filler.push_back(8'h00);
        filler.push_back(fault_item.fault);
        repeat (4 * fault_item.spacing) filler.push_back(control(rsp_pkg::XGMII_IDLE));
        return control(rsp_pkg::XGMII_SEQUENCE);
      end
    end

    // Next frame
    if (next_item == null) void'(pending.try_get(next_item));
    if (next_item == null || next_item.frame == null) return control(rsp_pkg::XGMII_IDLE);
    if (wanted_lane < 0) begin
      wanted_lane = next_item.frame.lane >= 0 ? next_item.frame.lane : start_lane;
      if (wanted_lane == 8) wanted_lane = ($urandom_range(1) == 0) ? 0 : 4;
      if (wanted_lane < 0) wanted_lane = 9;
    end
    if (lane % 4 != 0 || (wanted_lane != 9 && lane != wanted_lane))
      return control(rsp_pkg::XGMII_IDLE);
    begin_frame(next_item.frame);
    next_item   = null;
    wanted_lane = -1;
    return symbols[index++];
  endfunction

  function void begin_frame(rsp_frame frame);
    bit [31:0] fcs = frame.fcs();
    if (frame.fcs_bad) fcs = ~fcs;
    symbols.delete();
    symbols.push_back(control(rsp_pkg::XGMII_START));
    repeat (frame.preamble - 1) symbols.push_back(8'h55);
    symbols.push_back(8'hD5);
    foreach (frame.data[i]) begin
      if (i == frame.er_at) symbols.push_back(control(rsp_pkg::XGMII_ERROR));
      else if (i == frame.ctrl_at) symbols.push_back(control(frame.ctrl_char));
      else symbols.push_back(frame.data[i]);
    end
    for (int i = 0; i < 4; i++) symbols.push_back(fcs[8*i+:8]);
    symbols.push_back(control(rsp_pkg::XGMII_TERMINATE));
    index   = 0;
    current = frame;
    hold();
    sending = 1'b1;
  endfunction

  // The gap counts the terminate. The deficit idle count keeps its average at frame.gap, and
  // a PCS may then add or remove four idles as long as the gap stays at five or more.
  function void end_frame(int lane, bit cut);
    int gap = current.gap < 1 ? 1 : current.gap;
    int rest;
    if (!cut) begin
      rest = (lane + gap) % 4;
      if (dic && rest != 0) begin
        if (deficit + rest <= 3 && gap - rest >= 2) begin
          gap -= rest;
          deficit += rest;
        end else begin
          gap += 4 - rest;
          deficit = deficit > 4 - rest ? deficit - (4 - rest) : 0;
        end
      end
      if (pcs_percent > 0 && $urandom_range(99) < pcs_percent) begin
        if ($urandom_range(1) == 0) gap += 4;
        else if (gap - 4 >= 5) gap -= 4;
      end
      gap_left = gap - 1;
    end
    current = null;
    hold();
    sending = 1'b0;
    closing = 1'b1;
    if (gap_left == 0) close_frame();
  endfunction

  // A frame leaves the queue once its gap has passed, as on the GMII model
  function void close_frame();
    hold();
    closing = 1'b0;
    sent_count++;
    queued--;
  endfunction

  function void finish_item();
    fault_item = null;
    filler.delete();
    hold();
    queued--;
  endfunction

  // MONITORS
  task run_monitor(bit transmit);
    logic    [63:0] data;
    logic    [ 7:0] ctrl;
    realtime        edge_time;
    forever begin
      if (transmit) begin
        @(posedge vif.tx_clk);
        data = vif.txd;
        ctrl = vif.txc;
      end else begin
        @(posedge vif.rx_clk);
        data = vif.rxd;
        ctrl = vif.rxc;
      end
      edge_time = $realtime;
      parse_word(transmit, data, ctrl, transmit ? monitor_edge[1] : edge_time);
      monitor_edge[transmit] = edge_time;
    end
  endtask

  function void violation(bit transmit, string text);
    violations[transmit]++;
    if (violation_text[transmit] == "")
      violation_text[transmit] = $sformatf("%0.3f ns %s", $realtime, text);
  endfunction

  // The word edge is where the word holding each lane was sampled by the switch (receive lines)
  // or driven by it (transmit lines), the reference point of both timestamps.
  function void parse_word(bit transmit, logic [63:0] data, logic [7:0] ctrl, realtime word_edge);
    int lane = 0;
    words[transmit]++;
    if ($isunknown({data, ctrl})) begin
      unknown_words[transmit]++;
      return;
    end
    if (ctrl == '1 && data == {8{rsp_pkg::XGMII_IDLE}}) idle_words[transmit]++;
    while (lane < 8) begin
      bit           is_control = ctrl[lane];
      byte unsigned code = data[8*lane+:8];
      if (!active[transmit]) begin
        if (is_control && code == rsp_pkg::XGMII_START) begin
          if (lane != 0 && lane != 4) violation(transmit, $sformatf("start in lane %0d", lane));
          else starts[transmit][lane/4]++;
          open_frame[transmit] = new();
          open_frame[transmit].node = node;
          open_frame[transmit].port = port;
          open_frame[transmit].preamble = 1;
          open_frame[transmit].lane = lane;
          open_frame[transmit].gap = since_terminate[transmit];
          open_bytes[transmit].delete();
          if (since_terminate[transmit] > 0) begin
            gap_sum[transmit] += since_terminate[transmit];
            gap_count[transmit]++;
            if (since_terminate[transmit] < gap_min[transmit])
              gap_min[transmit] = since_terminate[transmit];
            if (since_terminate[transmit] > gap_max[transmit])
              gap_max[transmit] = since_terminate[transmit];
          end
          since_terminate[transmit] = -1;
          active[transmit] = 1'b1;
          in_data[transmit] = 1'b0;
        end else if (is_control && code == rsp_pkg::XGMII_SEQUENCE) begin
          if (lane % 4 != 0) begin
            violation(transmit, $sformatf("sequence in lane %0d", lane));
          end else begin
            byte unsigned kind = data[8*(lane+3)+:8];
            if (ctrl[lane+1+:3] != 3'b000 || data[8*(lane+1)+:16] != 16'h0000 ||
                (kind != LocalFault && kind != RemoteFault))
              violation(transmit, $sformatf("malformed sequence in lane %0d", lane));
            else begin
              sequences[transmit][kind-1]++;
              last_sequence[transmit][kind-1] = word_edge;
            end
            lane += 3;
          end
          since_terminate[transmit] = -1;
        end else if (is_control && code == rsp_pkg::XGMII_IDLE) begin
          if (since_terminate[transmit] >= 0) since_terminate[transmit]++;
        end else begin
          violation(
              transmit, $sformatf(
              "%s %02x outside a frame in lane %0d", is_control ? "control" : "data", code, lane));
          since_terminate[transmit] = -1;
        end
      end else if (is_control) begin
        if (code == rsp_pkg::XGMII_TERMINATE) begin
          finish_frame(transmit);
          since_terminate[transmit] = 1;
        end else if (code == rsp_pkg::XGMII_ERROR) begin
          open_frame[transmit].er_seen = 1'b1;
        end else begin
          open_frame[transmit].er_seen = 1'b1;
          open_frame[transmit].cut = 1'b1;
          finish_frame(transmit);
          since_terminate[transmit] = -1;
          continue;
        end
      end else if (in_data[transmit]) begin
        open_bytes[transmit].push_back(code);
      end else if (code == 8'h55) begin
        open_frame[transmit].preamble++;
      end else begin
        // Not a preamble: keep the byte so that the frame is reported malformed
        in_data[transmit] = 1'b1;
        open_frame[transmit].sfd_lane = lane;
        open_frame[transmit].sfd_time = word_edge + LaneTime * lane;
        if (code == 8'hD5) open_frame[transmit].sfd_seen = 1'b1;
        else open_bytes[transmit].push_back(code);
      end
      lane++;
    end
  endfunction

  function void finish_frame(bit transmit);
    rsp_frame  frame = open_frame[transmit];
    bytes_t    bytes = open_bytes[transmit];
    bit [31:0] fcs;
    active[transmit] = 1'b0;
    if (bytes.size() >= 4) begin
      for (int i = 0; i < 4; i++) fcs[8*i+:8] = bytes[bytes.size()-4+i];
      frame.fcs_seen = fcs;
      frame.data = bytes[0:bytes.size()-5];
      frame.fcs_ok = frame.sfd_seen && !frame.cut && !frame.er_seen && (frame.fcs() == fcs);
    end else begin
      frame.data   = bytes;
      frame.fcs_ok = 1'b0;
    end
    hold();
    if (transmit) begin
      received.push_back(frame);
      if (pcap_out != null) pcap_out.write(frame);
    end else begin
      delivered.push_back(frame);
      if (pcap_in != null) pcap_in.write(frame);
    end
  endfunction
endclass
