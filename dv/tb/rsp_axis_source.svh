// API
//   src = rsp_tb_env::host_tx(node)        drives s_axis of the switch
//   src.send(bytes, dest [, user])         queue one frame, byte 0 in TDATA[7:0]
//   src.gap_pct                            chance in percent of an idle cycle ahead of a beat
//   src.wait_idle(max_ns), src.sent        frames fully accepted so far
//   src.settled_queued(), settled_sent()   those counts as they stood when the time step began
//   src.accepted[$], src.accept_times[$]   frames taken whole, and the edge of their last beat
//   src.dropped                            frames abandoned because a core reset hit them
// A frame does not start in core reset, and one that a core reset hits is abandoned, as a
// host in the same reset would. A frame starts on the first clock edge after the time step of
// its send().

class rsp_axis_source;
  virtual rsp_axis_tb_if     vif;
  int                        node;
  int                        gap_pct;
  mailbox #(rsp_axis_packet) pending;
  int                        queued;
  int                        sent;
  int                        dropped;
  realtime                   accept_times[$];
  bytes_t                    accepted[$];
  realtime                   send_times[$];

  // Counts at the start of the time step in which they last changed
  realtime                   held_at = -1.0;
  int                        held_queued;
  int                        held_sent;

  function new(virtual rsp_axis_tb_if vif, int node);
    this.vif = vif;
    this.node = node;
    pending = new();
    vif.tvalid = 1'b0;
    vif.tdata = '0;
    vif.tkeep = '0;
    vif.tlast = 1'b0;
    vif.tdest = '0;
    vif.tuser = 1'b0;
  endfunction

  function void send(bytes_t bytes, bit [3:0] dest, bit user = 1'b0);
    rsp_axis_packet packet = new();
    packet.data = bytes;
    packet.dest = dest;
    packet.user = user;
    rsp_tb_stimulus::line($sformatf("n%0d host send dest %0d user %0d len %0d %08x", node, dest,
                                    user, bytes.size(), rsp_tb_stimulus::digest(bytes)));
    queued++;
    if (held_at == $realtime) held_queued++;
    send_times.push_back($realtime);
    void'(pending.try_put(packet));
  endfunction

  // SETTLED COUNTS
  // run() changes the counts on a clock edge. A poller woken in the same time step reads the
  // counts from before it, so its result does not depend on which process the simulator runs
  // first. A frame of send() counts at once, because its caller is the one that polls.
  function void hold();
    if (held_at == $realtime) return;
    held_at = $realtime;
    held_queued = queued;
    held_sent = sent;
  endfunction

  function int settled_queued();
    return held_at == $realtime ? held_queued : queued;
  endfunction

  function int settled_sent();
    return held_at == $realtime ? held_sent : sent;
  endfunction

  task wait_idle(realtime max_ns = 1e6);
    realtime limit = $realtime + max_ns;
    while (settled_queued() != 0 && $realtime < limit) @(posedge vif.clk);
    if (settled_queued() != 0)
      rsp_tb_log::error($sformatf("n%0d host source: %0d frames still queued", node,
                                  settled_queued()));
  endtask

  task start();
    fork
      run();
    join_none
  endtask

  task run();
    rsp_axis_packet packet;
    int beats;
    bit cut;
    int idle;
    realtime queued_at;
    forever begin
      pending.get(packet);
      queued_at = send_times.pop_front();
      beats = (packet.data.size() + 7) / 8;
      cut   = 1'b0;
      idle  = 0;

      // A caller woken by a delay may run before or after the clock edge of its time step, so
      // an edge in the time step of send() is skipped either way.
      do @(posedge vif.clk); while ($realtime == queued_at);
      for (int beat = 0; beat < beats && !cut; beat++) begin
        bit [63:0] data = '0;
        bit [ 7:0] keep = '0;
        while ($urandom_range(
            99
        ) < gap_pct || (beat == 0 && vif.rst_n !== 1'b1)) begin
          vif.tvalid <= 1'b0;
          idle++;
          @(posedge vif.clk);
        end
        for (int i = 0; i < 8; i++) begin
          if (beat * 8 + i < packet.data.size()) begin
            data[8*i+:8] = packet.data[beat*8+i];
            keep[i] = 1'b1;
          end
        end
        vif.tvalid <= 1'b1;
        vif.tdata  <= data;
        vif.tkeep  <= keep;
        vif.tlast  <= beat == beats - 1;
        vif.tdest  <= packet.dest;
        vif.tuser  <= packet.user;
        do begin
          @(posedge vif.clk);
          cut = vif.rst_n !== 1'b1;
        end while (vif.tready !== 1'b1 && !cut);
      end
      vif.tvalid <= 1'b0;
      vif.tlast  <= 1'b0;
      rsp_tb_stimulus::line($sformatf("n%0d host %s after %0d idle cycles", node,
                                      cut ? "frame cut" : "frame taken", idle));
      hold();
      if (cut) dropped++;
      else begin
        accept_times.push_back($realtime);
        accepted.push_back(packet.data);
        sent++;
      end
      queued--;
    end
  endtask
endclass
