// API
//   snk = rsp_tb_env::host_rx(node)        takes m_axis of the switch
//   snk.ready_pct                          chance in percent that TREADY is high in a cycle
//   snk.packets[$]                         frames received (rsp_axis_packet)
//   snk.wait_packets(count, max_ns, ok)
//   snk.settled_packets()                  frames received before the current time step
//   snk.clear()
// TREADY is drawn afresh every cycle, independent of TVALID.

class rsp_axis_sink;
  virtual rsp_axis_tb_if vif;
  int                    node;
  int                    ready_pct            = 100;
  rsp_axis_packet        packets[$];
  int                    protocol_errors;
  realtime               held_at              = -1.0;
  int                    held_packets;

  function new(virtual rsp_axis_tb_if vif, int node);
    this.vif   = vif;
    this.node  = node;
    vif.tready = 1'b0;
  endfunction

  function void clear();
    packets.delete();
    held_packets = 0;
  endfunction

  // A frame is added on a clock edge, so a poller in the same time step reads the count from
  // before that step, whichever process runs first.
  function void hold();
    if (held_at == $realtime) return;
    held_at = $realtime;
    held_packets = packets.size();
  endfunction

  function int settled_packets();
    return held_at == $realtime ? held_packets : packets.size();
  endfunction

  task automatic wait_packets(int count, realtime max_ns, output bit ok);
    realtime limit = $realtime + max_ns;
    while (settled_packets() < count && $realtime < limit) @(posedge vif.clk);
    ok = settled_packets() >= count;
  endtask

  task start();
    fork
      run();
    join_none
  endtask

  task run();
    rsp_axis_packet        packet;
    bit                    held;
    logic           [63:0] held_data;
    logic           [ 7:0] held_keep;
    bit                    ready;
    bit                    gap;
    int                    stalls;
    forever begin
      ready = $urandom_range(99) < ready_pct;
      if (!ready) stalls++;
      vif.tready <= ready;
      @(posedge vif.clk);

      // Once offered, a beat must stay put until it is taken
      if (held && vif.rst_n === 1'b1 && (vif.tvalid !== 1'b1 || vif.tdata !== held_data ||
                                         vif.tkeep !== held_keep)) begin
        rsp_tb_log::error($sformatf("n%0d m_axis: beat withdrawn or changed before TREADY", node));
        protocol_errors++;
      end
      held = 1'b0;
      if (vif.rst_n !== 1'b1 || vif.tvalid !== 1'b1) continue;
      if (vif.tready !== 1'b1) begin
        held = 1'b1;
        held_data = vif.tdata;
        held_keep = vif.tkeep;
        continue;
      end

      if (packet == null) begin
        packet = new();
        packet.first_time = $realtime;
        if (vif.tuser === 1'b1) begin
          packet.has_status = 1'b1;
          packet.status = vif.tdata;
          packet.beats++;
          if (vif.tlast === 1'b1) begin
            rsp_tb_log::error($sformatf("n%0d m_axis: status beat with TLAST", node));
            protocol_errors++;
          end
          continue;
        end
      end
      packet.beats++;
      gap = 1'b0;
      for (int i = 0; i < 8; i++) begin
        if (vif.tkeep[i] === 1'b1) begin
          packet.data.push_back(vif.tdata[8*i+:8]);
          if (gap) packet.keep_error = 1'b1;
        end else begin
          gap = 1'b1;
          if (vif.tlast !== 1'b1) packet.keep_error = 1'b1;
        end
      end
      if (vif.tlast === 1'b1) begin
        packet.last_user = vif.tuser;
        packet.last_time = $realtime;
        hold();
        packets.push_back(packet);
        rsp_tb_stimulus::line($sformatf("n%0d host ready low %0d cycles up to packet %0d", node,
                                        stalls, packets.size()));
        packet = null;
      end
    end
  endtask
endclass
