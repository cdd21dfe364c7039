// API
//   phy = rsp_tb_env::phy(node, port)
//   phy.rx_ppm, phy.tx_ppm     clock offsets in ppm of the clocks this model gives the switch,
//                              read every half period so they can change at run time
//   phy.rx_phase, phy.tx_phase start delay of those clocks in ns
//   phy.send(frame)            queue a frame into the switch receive side (not on a linked port)
//   phy.wait_idle(max_ns)      wait until every queued frame has been sent
//   phy.received[$]            frames the switch transmitted, with sfd_time, fcs_ok, er_seen
//   phy.delivered[$]           frames on the switch receive lines (own or from a linked peer)
//   phy.wait_received(count, max_ns, ok)  ok is 0 on timeout
//   phy.set_link(on, n, p)     cable the receive side to the transmit side of port p of node
//                              n (set it while the port's receive reset is low)
//   phy.abort()                drop rx_dv at the next edge, ending the frame being sent
//   phy.sending                a frame is on the receive lines
//   phy.cut_link(on)           a linked port sees an idle line while on
//   phy.set_cable(delay)       a linked port sees its peer's lines this much later
//   phy.clear()                forget received and delivered frames
//   phy.tx_cycles(n), phy.rx_cycles(n)  wait n edges of the transmit or receive clock
//   phy.settled_queued(), settled_sending(), settled_received(), settled_delivered(),
//   phy.settled_rx_edge()      the same values as they stood when the current time step began
// SFD times follow the timestamp points of the interface specification: the edge at which the
// switch samples the SFD for delivered frames, the edge at which it starts driving the SFD for
// received ones. Frames have their FCS removed and checked. Each port writes n<node>_p<port>_in
// and _out pcap files into the run folder.

class rsp_gmii_phy extends rsp_phy;
  virtual rsp_gmii_tb_if vif;
  bit                    linked;
  mailbox #(rsp_frame)   pending;
  bit                    aborting;

  function new(virtual rsp_gmii_tb_if vif, int node, int port);
    this.vif  = vif;
    this.node = node;
    this.port = port;
    byte_time = 8.0;
    pending   = new();
    vif.cut   = 1'b0;
    vif.link  = 1'b0;
    vif.cable_delay = 0.0;
  endfunction

  // Cables the receive side of this port to the transmit side of another
  function void set_link(bit on, int peer_node = 0, int peer_port = 0);
    linked = on;
    vif.link = on;
    vif.peer_node = peer_node;
    vif.peer_port = peer_port;
  endfunction

  // Ends the frame being sent at the next clock edge, without its remaining bytes and gap
  virtual function void abort();
    rsp_tb_stimulus::line($sformatf("n%0d p%0d abort", node, port));
    aborting = 1'b1;
  endfunction

  virtual function void open_pcap(string dir);
    pcap_out = new($sformatf("%s/n%0d_p%0d_out.pcap", dir, node, port));
    pcap_in  = new($sformatf("%s/n%0d_p%0d_in.pcap", dir, node, port));
  endfunction

  virtual function void send(rsp_frame frame);
    if (linked) begin
      rsp_tb_log::error($sformatf("n%0d p%0d is cabled to a peer and takes no frame",
                                  node, port));
      return;
    end
    rsp_tb_stimulus::line($sformatf(
                          "n%0d p%0d send len %0d %08x fcs_bad %0d er_at %0d preamble %0d gap %0d",
                          node, port, frame.data.size(), rsp_tb_stimulus::digest(frame.data),
                          frame.fcs_bad, frame.er_at, frame.preamble, frame.gap));
    queued++;
    if (held_at == $realtime) held_queued++;
    void'(pending.try_put(frame));
  endfunction

  function void cut_link(bit on);
    rsp_tb_stimulus::line($sformatf("n%0d p%0d cut %0d", node, port, on));
    vif.cut = on;
  endfunction

  function void set_cable(realtime delay);
    rsp_tb_stimulus::line($sformatf("n%0d p%0d cable %0.3f ns", node, port, delay));
    vif.cable_delay = delay;
  endfunction

  virtual task tx_cycles(int count);
    repeat (count) @(posedge vif.tx_clk);
  endtask

  virtual task rx_cycles(int count);
    repeat (count) @(posedge vif.line_clk);
  endtask

  virtual function realtime rx_period();
    return 8.0 / (1.0 + rx_ppm * 1.0e-6);
  endfunction

  virtual function realtime sfd_after_edge();
    return 8 * rx_period();
  endfunction

  virtual task start();
    vif.rx_clk = 1'b0;
    vif.tx_clk = 1'b0;
    vif.rxd = 8'h00;
    vif.rx_dv = 1'b0;
    vif.rx_er = 1'b0;
    rsp_tb_stimulus::line($sformatf("n%0d p%0d clocks rx %0.3f ppm %0.3f ns, tx %0.3f ppm %0.3f ns",
                                    node, port, rx_ppm, rx_phase, tx_ppm, tx_phase));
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
      #(4.0 / (1.0 + rx_ppm * 1.0e-6));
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
      #(4.0 / (1.0 + tx_ppm * 1.0e-6));
      vif.tx_clk = ~vif.tx_clk;
    end
  endtask

  // DRIVER
  task run_driver();
    rsp_frame        frame;
    bytes_t          symbols;
    bit       [31:0] fcs;
    int              start;
    forever begin
      pending.get(frame);
      symbols.delete();
      repeat (frame.preamble) symbols.push_back(8'h55);
      symbols.push_back(8'hD5);
      start = symbols.size();
      symbols = {symbols, frame.data};
      fcs = frame.fcs();
      if (frame.fcs_bad) fcs = ~fcs;
      for (int i = 0; i < 4; i++) symbols.push_back(fcs[8*i+:8]);

      // A frame queued right on a clock edge starts there, which lets a test place it in
      // the first cycle after a reset.
      if ($realtime != last_rx_edge) @(posedge vif.rx_clk);
      aborting = 1'b0;
      hold();
      sending = 1'b1;
      foreach (symbols[i]) begin
        vif.rxd   <= symbols[i];
        vif.rx_dv <= 1'b1;
        vif.rx_er <= (frame.er_at >= 0) && (i == start + frame.er_at);
        @(posedge vif.rx_clk);
        if (aborting) break;
      end
      vif.rxd   <= 8'h00;
      vif.rx_dv <= 1'b0;
      vif.rx_er <= 1'b0;
      hold();
      sending = 1'b0;
      if (!aborting) repeat (frame.gap - 1) @(posedge vif.rx_clk);
      aborting = 1'b0;
      hold();
      sent_count++;
      queued--;
    end
  endtask

  // MONITORS
  task run_monitor(bit transmit);
    rsp_frame       frame;
    bytes_t         bytes;
    bit             active;
    bit             in_data;
    logic     [7:0] d;
    logic           en;
    logic           er;
    realtime        edge_time;
    realtime        last_edge;
    forever begin
      last_edge = edge_time;
      if (transmit) begin
        @(posedge vif.tx_clk);
        d  = vif.txd;
        en = vif.tx_en;
        er = vif.tx_er;
      end else begin
        @(posedge vif.line_clk);
        d  = vif.line_d;
        en = vif.line_dv;
        er = vif.line_er;
      end
      edge_time = $realtime;

      if (en === 1'b1) begin
        if (!active) begin
          frame = new();
          frame.node = node;
          frame.port = port;
          frame.preamble = 0;
          bytes.delete();
          active  = 1'b1;
          in_data = 1'b0;
        end
        if (er === 1'b1) frame.er_seen = 1'b1;
        if (in_data) bytes.push_back(d);
        else if (d == 8'h55) frame.preamble++;
        else if (d == 8'hD5) begin
          in_data = 1'b1;
          frame.sfd_seen = 1'b1;
          frame.sfd_time = transmit ? last_edge : edge_time;
        end else begin
          // Not a preamble: keep the bytes so that the frame is reported malformed
          in_data = 1'b1;
          frame.sfd_time = transmit ? last_edge : edge_time;
          bytes.push_back(d);
        end
      end else if (active) begin
        active = 1'b0;
        finish_frame(frame, bytes, transmit);
      end
    end
  endtask

  function void finish_frame(rsp_frame frame, bytes_t bytes, bit transmit);
    bit [31:0] fcs;
    if (bytes.size() >= 4) begin
      for (int i = 0; i < 4; i++) fcs[8*i+:8] = bytes[bytes.size()-4+i];
      frame.fcs_seen = fcs;
      frame.data = bytes[0:bytes.size()-5];
      frame.fcs_ok = frame.sfd_seen && (frame.fcs() == fcs);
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
