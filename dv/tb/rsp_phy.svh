virtual class rsp_phy;
  int       node;
  int       port;
  real      byte_time;

  real      rx_ppm;
  real      tx_ppm;
  realtime  rx_phase;
  realtime  tx_phase;

  int       queued;
  rsp_frame received       [$];
  rsp_frame delivered      [$];
  rsp_pcap  pcap_out;
  rsp_pcap  pcap_in;
  int       sent_count;
  realtime  last_rx_edge        = -1.0;
  bit       sending;

  // Values at the start of the time step in which they last changed
  realtime  held_at             = -1.0;
  int       held_queued;
  int       held_received;
  int       held_delivered;
  bit       held_sending;
  realtime  held_rx_edge;

  pure virtual function void send(rsp_frame frame);
  pure virtual function void abort();
  pure virtual function void open_pcap(string dir);
  pure virtual task start();
  pure virtual task tx_cycles(int count);
  pure virtual task rx_cycles(int count);

  // Receive clock period, and the time from the receive edge at which a frame is queued on an
  // idle line to the point where the switch takes the timestamp of its SFD
  pure virtual function realtime rx_period();
  pure virtual function realtime sfd_after_edge();

  function void close_pcap();
    if (pcap_out != null) pcap_out.close();
    if (pcap_in != null) pcap_in.close();
  endfunction

  function void clear();
    received.delete();
    delivered.delete();
    held_received  = 0;
    held_delivered = 0;
  endfunction

  // SETTLED VALUES
  // The driver, the monitors and the clock change these on clock edges. Another process that
  // reads them in the same time step would see the old or the new value depending on which ran
  // first, so pollers read the value from before the time step instead, as a clocking block
  // samples its inputs. send() and clear() come from the caller, which polls next, so they count
  // in the settled values at once.
  function void hold();
    if (held_at == $realtime) return;
    held_at = $realtime;
    held_queued = queued;
    held_received = received.size();
    held_delivered = delivered.size();
    held_sending = sending;
    held_rx_edge = last_rx_edge;
  endfunction

  function int settled_queued();
    return held_at == $realtime ? held_queued : queued;
  endfunction

  // Nothing queued or still on the receive lines, so a frame queued now starts at the next edge
  virtual function bit settled_idle();
    return settled_queued() == 0;
  endfunction

  function bit settled_sending();
    return held_at == $realtime ? held_sending : sending;
  endfunction

  function int settled_received();
    return held_at == $realtime ? held_received : received.size();
  endfunction

  function int settled_delivered();
    return held_at == $realtime ? held_delivered : delivered.size();
  endfunction

  function realtime settled_rx_edge();
    return held_at == $realtime ? held_rx_edge : last_rx_edge;
  endfunction

  task wait_idle(realtime max_ns = 1e6);
    realtime limit = $realtime + max_ns;
    while (settled_queued() != 0 && $realtime < limit) #8ns;
    if (settled_queued() != 0)
      rsp_tb_log::error($sformatf("n%0d p%0d: %0d frames still queued", node, port, settled_queued()
                        ));
  endtask

  task automatic wait_received(int count, realtime max_ns, output bit ok);
    realtime limit = $realtime + max_ns;
    while (settled_received() < count && $realtime < limit) #8ns;
    ok = settled_received() >= count;
  endtask
endclass
