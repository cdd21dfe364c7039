// PRP NODE MODE

// Only the host gets copies from a LAN port, and only a non-PTP frame with a valid trailer asks
// the duplicate table.
class rsp_model_prp;
  rsp_model_node node;

  function new(rsp_model_node owner);
    node = owner;
  endfunction

  function bit [3:0] lan_id(bit lan);
    return lan ? 4'hB : 4'hA;
  endfunction

  // Nothing is decided at the header, so no copy can be cut through.
  function void header(rsp_model_rx rx);
    rx.lan = node.lan[rx.port];
    rx.use_table = rx.frame.has_prp() && !rx.frame.is_ptp();
  endfunction

  // END TIME
  function void finish(rsp_model_rx rx);
    rsp_model_frame frame = rx.frame;
    bit for_node = frame.dst() == rx.node_addr || frame.is_group();
    bit deliver;
    if (!rx.good) return;

    if (frame.has_prp() && frame.prp_lan() != lan_id(rx.lan)) node.wrong_lan_count[rx.port]++;
    if (!for_node) return;

    if (!rx.use_table) begin
      deliver = !frame.is_ptp() || node.ptp_to_host;
      if (model_is_supervision(frame)) deliver &= node.sup_to_host[rx.port];
      if (deliver) begin
        host_copy(rx, 1'b1);
        node.count_unique(rx.port, 1'b1, 1'b1, 1'b0);
      end
      return;
    end
    if (model_is_supervision(frame) && !node.sup_to_host[rx.port]) return;
    table_decision(rx);
  endfunction

  // The first good copy of a key reaches the host. Two copies that end within the race window
  // may be served in either order, so each of them may be the one delivered.
  function void table_decision(rsp_model_rx rx);
    rsp_model_entry ent = node.entry(rx.key);
    int host = rsp_pkg::HOST_PORT;
    bit unsure = (rx.end_time - ent.changed[host]) < node.race_window || node.near_other(
        rx, rx.end_time, host
    );
    ent.set(rx.port, rsp_pkg::PST_FIRM, rx.end_time);
    if (ent.state[host] inside {rsp_pkg::PST_CLEAR, rsp_pkg::PST_ERR}) begin
      ent.set(host, rsp_pkg::PST_FIRM, rx.end_time);
      host_copy(rx, !unsure);
      node.count_unique(rx.port, !unsure, 1'b1, 1'b1);
    end else if (unsure) begin
      host_copy(rx, 1'b0);
      node.count_unique(rx.port, 1'b0, 1'b1, 1'b1);
    end else begin
      node.count_unique(rx.port, 1'b0, 1'b0, 1'b1);
    end
  endfunction

  // Host copy without a valid trailer. Frames outside the table get a key of their own copy, so
  // equal frames on both LANs may each reach the host.
  function void host_copy(rsp_model_rx rx, bit must);
    rsp_model_frame out = rx.frame.copy();
    out.strip_prp_trailer();
    out.fcs_ok = 1'b1;
    node.add(rsp_pkg::HOST_PORT, out, must, 1'b1, 1'b0, rx.port, rx.frame.sfd_time,
             rx.frame.ptp_correction());
    node.expected[$].key = rx.use_table ? rx.key :
        $sformatf("copy/%0d/%0t", rx.port, rx.frame.sfd_time);
  endfunction

  // HOST FRAMES
  // Both LAN ports get the frame padded to 60 bytes and a trailer of their own LAN with one shared
  // number. A PTP frame leaves without a trailer, is not registered and takes no number.
  function void host_send(rsp_model_frame frame, int pair, realtime now);
    bit is_ptp = frame.is_ptp();
    for (int side = 0; side < 2; side++) begin
      int port = 2 * pair + side;
      rsp_model_frame out = frame.copy();
      if (is_ptp) out.pad();
      else out.append_prp_trailer(lan_id(node.lan[port]), node.seq);
      if (node.enable[port])
        node.add(port, out, 1'b1, 1'b0, 1'b0, rsp_pkg::HOST_PORT, now, out.ptp_correction());
    end
    if (!is_ptp) begin
      rsp_model_entry ent = node.entry($sformatf("%012h/%04h/0/0", frame.src(), node.seq));
      ent.set(2 * pair, rsp_pkg::PST_FIRM, now);
      ent.set(2 * pair + 1, rsp_pkg::PST_FIRM, now);
      node.seq++;
    end
  endfunction
endclass
