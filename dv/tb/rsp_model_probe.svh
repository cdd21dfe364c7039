// Host frame as a test handed it to the stream source.
class rsp_model_host_frame;
  int             node;
  int             dest;
  int             index;  // position among the frames of that source
  rsp_model_frame frame;
endclass

// HARNESS TO MODEL
//
// After a run every frame the monitors saw is handed to the board. Frames on the receive lines of
// a switch are its inputs, and frames on its transmit lines and on m_axis are its outputs.
class rsp_model_probe;
  rsp_model_board      board;
  rsp_model_host_frame host_frames     [$];
  int                  host_count[int];

  function new(rsp_model_board scoreboard);
    board = scoreboard;
  endfunction

  static function rsp_model_frame from_tb(rsp_tb_pkg::rsp_frame frame);
    rsp_model_frame copy = new();
    copy.data = frame.data;
    copy.fcs_ok = frame.fcs_ok && frame.sfd_seen && !frame.er_seen;
    copy.sfd_time = frame.sfd_time;
    return copy;
  endfunction

  static function rsp_tb_pkg::rsp_frame to_tb(rsp_model_frame frame);
    rsp_tb_pkg::rsp_frame copy = new();
    copy.data = frame.data;
    copy.fcs_bad = !frame.fcs_ok;
    return copy;
  endfunction

  // Frames go through the source in the order they were queued. The frame is queued on the
  // first falling clock edge after the time step of the call, which the clock may have passed or
  // not when a caller woken by a delay runs.
  task host_send(int node, rsp_model_frame frame, int dest);
    rsp_tb_pkg::rsp_node switch_model = rsp_tb_pkg::rsp_tb_env::node(node);
    rsp_model_host_frame item = new();
    realtime called_at = $realtime;
    item.node = node;
    item.dest = dest;
    item.frame = frame.copy();
    item.index = host_count.exists(node) ? host_count[node] : 0;
    host_count[node] = item.index + 1;
    host_frames.push_back(item);
    do @(negedge switch_model.vif.clk); while ($realtime == called_at);
    rsp_tb_pkg::rsp_tb_env::host_tx(node).send(frame.data, 4'(dest >= 2 ? dest + 6 : dest));
  endtask

  function void collect();
    for (int node = 0; node < rsp_tb_pkg::rsp_tb_env::num_nodes; node++) begin
      rsp_tb_pkg::rsp_axis_sink   sink = rsp_tb_pkg::rsp_tb_env::host_rx(node);
      rsp_tb_pkg::rsp_axis_source source = rsp_tb_pkg::rsp_tb_env::host_tx(node);

      for (int port = 0; port < rsp_pkg::NUM_GMII; port++) begin
        rsp_tb_pkg::rsp_phy phy = rsp_tb_pkg::rsp_tb_env::port(node, port);
        string pcap = phy.byte_time < 1.0 ? $sformatf("n%0d_xg_out", node) :
            $sformatf("n%0d_p%0d_out", node, port);
        foreach (phy.delivered[i]) board.note_rx(node, port, from_tb(phy.delivered[i]));
        foreach (phy.received[i]) board.note_tx(node, port, from_tb(phy.received[i]), pcap, i + 1);
      end

      foreach (sink.packets[i]) begin
        rsp_model_frame frame = new();
        frame.data = sink.packets[i].data;
        frame.fcs_ok = !sink.packets[i].last_user && !sink.packets[i].keep_error;
        frame.sfd_time = sink.packets[i].first_time;
        frame.status_port = sink.packets[i].has_status ? int'(sink.packets[i].status[51:49]) : -1;
        board.note_tx(node, rsp_pkg::HOST_PORT, frame);
      end

      foreach (host_frames[i]) begin
        if (host_frames[i].node != node) continue;
        if (host_frames[i].index >= source.accept_times.size()) begin
          board.fail($sformatf(
                     "node %0d host frame %0d was never taken by s_axis", node, host_frames[i].index
                     ));
          continue;
        end
        host_frames[i].frame.sfd_time = source.accept_times[host_frames[i].index];
        board.note_host(node, host_frames[i].frame, host_frames[i].dest,
                        source.first_times[host_frames[i].index]);
      end
    end
  endfunction

  function void write_expectations(string dir);
    board.write_expectations(dir);
  endfunction
endclass
