// OBSERVED OUTPUT

class rsp_model_seen;
  int              node;
  int              port;
  rsp_model_frame  frame;
  string           pcap;  // capture file holding it, empty for the host port
  int              pcap_frame;  // frame number in that file, from 1
  rsp_model_expect match;
endclass

// Figures of one kind of frame, for the latency and accuracy runs.
class rsp_model_stat;
  int      count;
  realtime worst;
  realtime best;
  int      worst_bytes;  // frame size with FCS at the worst figure

  function new();
    count = 0;
    worst = -1.0e9;
    best  = 1.0e9;
  endfunction

  function void add(realtime value, int bytes = 0);
    count++;
    if (value > worst) begin
      worst = value;
      worst_bytes = bytes;
    end
    if (value < best) best = value;
  endfunction
endclass

// SCOREBOARD OF A TEST NETWORK
//
// Monitors report what enters and leaves every port of every switch. At the end the node models run
// over the inputs in time order and every output is matched against what they expect.
class rsp_model_board;
  rsp_model_node nodes                   [$];
  rsp_model_seen seen                    [$];
  rsp_model_stat latency[string];
  rsp_model_stat residence_error[string];
  realtime       latency_limit                = 1000ns;
  realtime       residence_limit              = 5ns;
  int            errors;
  int            matched_frames;
  int            ignored_frames;
  bit            ignore_pdelay                = 1'b1;
  bit            check_latency                = 1'b0;

  string extra_expect[string][$];  // pcap expectation lines from checks outside the model

  function rsp_model_node add_node(bit [47:0] addr);
    rsp_model_node node = new(nodes.size(), addr);
    nodes.push_back(node);
    return node;
  endfunction

  // INPUTS AND OUTPUTS
  function void note_rx(int node, int port, rsp_model_frame frame);
    nodes[node].note_rx(port, frame);
  endfunction

  function void note_host(int node, rsp_model_frame frame, int dest, realtime first = -1);
    nodes[node].note_host(frame, dest, first);
  endfunction

  function void note_tx(int node, int port, rsp_model_frame frame, string pcap = "",
                        int pcap_frame = 0);
    rsp_model_seen item = new();
    item.pcap = pcap;
    item.pcap_frame = pcap_frame;
    if (ignore_pdelay && frame.dst() == MAC_PTP_PDELAY) begin
      ignored_frames++;
      return;
    end
    item.node  = node;
    item.port  = port;
    item.frame = frame;
    seen.push_back(item);
  endfunction

  function void add_expect_line(string pcap, string line);
    string file_lines[$];
    if (extra_expect.exists(pcap)) file_lines = extra_expect[pcap];
    file_lines.push_back(line);
    extra_expect[pcap] = file_lines;
  endfunction

  function void fail(string text);
    errors++;
    rsp_tb_pkg::rsp_tb_log::error({"model: ", text});
  endfunction

  // CHECK

  // Frames on m_axis may or may not be padded to 60 bytes, so host frames are compared padded.
  function string group_of(int node, int port, rsp_model_frame frame);
    rsp_model_frame view = frame;
    if (port == rsp_pkg::HOST_PORT && frame.length() < rsp_pkg::MIN_FRAME_BYTES) begin
      view = frame.copy();
      view.pad();
    end
    return $sformatf("%0d/%0d/%0d/%s", node, port, frame.fcs_ok, view.match_key());
  endfunction

  function void check();
    rsp_model_expect pending [string][$];
    rsp_model_seen   observed[string][$];

    foreach (nodes[n]) begin
      learn_seq(nodes[n]);
      nodes[n].run();
      foreach (nodes[n].problems[i]) fail(nodes[n].problems[i]);
      if (nodes[n].proxy_unsure > 0)
        fail($sformatf(
             "node %0d: %0d proxy lookups fell where ageing may or may not have acted, so the test cannot decide them",
             n,
             nodes[n].proxy_unsure
             ));
      foreach (nodes[n].expected[i]) begin
        rsp_model_expect exp = nodes[n].expected[i];
        pending[group_of(exp.node, exp.port, exp.frame)].push_back(exp);
      end
    end
    foreach (seen[i]) begin
      observed[group_of(seen[i].node, seen[i].port, seen[i].frame)].push_back(seen[i]);
    end

    foreach (observed[g]) begin
      rsp_model_seen first = observed[g][0];
      rsp_model_expect group_expected[$];
      int must = 0;
      int may = 0;
      if (pending.exists(g)) begin
        group_expected = pending[g];
        foreach (group_expected[i]) begin
          if (group_expected[i].must) must++;
          else may++;
        end
      end
      if (must + may == 0) begin
        fail($sformatf(
             "node %0d port %0d sent an unexpected frame (%0d times): %s",
             first.node,
             first.port,
             observed[g].size(),
             first.frame.describe()
             ));
        continue;
      end
      if (observed[g].size() > must + may) begin
        fail($sformatf(
             "node %0d port %0d sent a frame %0d times, at most %0d expected: %s",
             first.node,
             first.port,
             observed[g].size(),
             must + may,
             first.frame.describe()
             ));
      end else if (first.frame.fcs_ok && observed[g].size() > distinct_inputs(group_expected) &&
                   !(first.frame.is_ptp() && first.port >= rsp_pkg::NUM_RING)) begin
        // The ring copies of a PTP message with different path identifiers are different keys,
        // which the host and an interlink may each get once their tags are removed.
        fail($sformatf(
             "node %0d port %0d sent a good frame %0d times: %s",
             first.node,
             first.port,
             observed[g].size(),
             first.frame.describe()
             ));
      end
      pair_up(pending[g], observed[g]);
    end

    foreach (pending[g]) begin
      rsp_model_expect group_expected[$] = pending[g];
      rsp_model_expect first = group_expected[0];
      int must = 0;
      int got = observed.exists(g) ? observed[g].size() : 0;
      bit deliver = 1'b0;
      foreach (group_expected[i]) begin
        must += group_expected[i].must;
        deliver |= group_expected[i].deliver;
      end
      if (got < must || (deliver && first.frame.fcs_ok && got == 0)) begin
        fail($sformatf(
             "node %0d port %0d did not send %s (expected %0d, seen %0d)",
             first.node,
             first.port,
             first.frame.describe(),
             must > 0 ? must : 1,
             got
             ));
      end
    end
  endfunction

  // Frames with equal bytes may leave one port once per duplicate key, as the two copies of a
  // PTP message do, whose keys differ in the path identifier.
  function int distinct_inputs(rsp_model_expect group_expected[$]);
    bit seen_key[string];
    foreach (group_expected[i]) begin
      string key = group_expected[i].key;
      if (key == "") key = $sformatf("host@%0t", group_expected[i].in_time);
      seen_key[key] = 1'b1;
    end
    return seen_key.size() > 0 ? seen_key.size() : 1;
  endfunction

  // The sequence counter has no specified reset value, so the model takes its start from the
  // tag of the first redundant host frame and checks every later number against its own count.
  function void learn_seq(rsp_model_node node);
    rsp_model_event first;
    if (node.seq_from_reset) return;
    foreach (node.events[i]) begin
      if (node.events[i].kind == EV_HOST && node.events[i].dest < rsp_pkg::NUM_PAIRS &&
          (first == null || node.events[i].at < first.at))
        first = node.events[i];
    end
    if (first == null) return;
    foreach (seen[i]) begin
      rsp_model_frame frame;
      if (seen[i].node != node.id || seen[i].port >= rsp_pkg::NUM_RING || !seen[i].frame.has_hsr())
        continue;
      frame = seen[i].frame.copy();
      frame.strip_hsr_tag();
      frame.data = frame.data[0:first.frame.length()-1];
      if (frame.data.size() == first.frame.length() && frame.data == first.frame.data) begin
        node.seq = seen[i].frame.hsr_seq();
        return;
      end
    end
  endfunction

  // Observed copies are paired in time order with the expectations of their group.
  function void pair_up(rsp_model_expect exp[$], rsp_model_seen obs[$]);
    obs.sort(o) with (o.frame.sfd_time);
    exp.sort(e) with (e.in_time);
    foreach (obs[i]) begin
      int pick = -1;
      foreach (exp[j]) if (!exp[j].used && exp[j].in_time < obs[i].frame.sfd_time) pick = j;

      // Copies of an event message that look alike are told apart by their correctionField.
      if (obs[i].frame.is_ptp_event() && obs[i].frame.fcs_ok) begin
        real best = 1.0e30;
        foreach (exp[j]) begin
          real error;
          if (exp[j].used || exp[j].in_time >= obs[i].frame.sfd_time ||
              exp[j].in_port >= rsp_pkg::NUM_GMII || obs[i].port >= rsp_pkg::NUM_GMII)
            continue;
          error = real'(obs[i].frame.ptp_correction() - exp[j].in_corr -
                        nodes[exp[j].node].link_delay[exp[j].in_port]) / 65536.0 -
              (obs[i].frame.sfd_time - exp[j].in_time) / 1ns;
          if (error < 0) error = -error;
          if (error < best) begin
            best = error;
            pick = j;
          end
        end
      end

      // Either copy of a frame may be the one delivered, and the status beat tells which.
      if (obs[i].frame.status_port >= 0)
        foreach (exp[j]) begin
          if (!exp[j].used && exp[j].in_time < obs[i].frame.sfd_time && exp[j].in_port == obs[i].frame.status_port) begin
            pick = j;
          end
        end
      if (pick < 0) begin
        fail($sformatf(
             "node %0d port %0d sent %s before its input arrived",
             obs[i].node,
             obs[i].port,
             obs[i].frame.describe()
             ));
        continue;
      end
      exp[pick].used = 1'b1;
      obs[i].match   = exp[pick];
      matched_frames++;
      measure(exp[pick], obs[i]);
    end
  endfunction

  function string frame_kind(rsp_model_frame frame);
    string kind = frame.is_ptp() ? "sync" : "data";
    if (frame.has_vlan()) kind = {kind, "_vlan"};
    return kind;
  endfunction

  // Latency of cut-through copies and the correctionField of event messages.
  function void measure(rsp_model_expect exp, rsp_model_seen obs);
    realtime residence = obs.frame.sfd_time - exp.in_time;
    string   kind = frame_kind(obs.frame);
    if (obs.port == rsp_pkg::HOST_PORT && obs.frame.status_port != exp.in_port)
      fail($sformatf(
           "node %0d host status beat names port %0d, frame came in on port %0d: %s",
           obs.node,
           obs.frame.status_port,
           exp.in_port,
           obs.frame.describe()
           ));
    if (exp.cut_through && obs.frame.fcs_ok) begin
      if (!latency.exists(kind)) latency[kind] = new();
      latency[kind].add(residence, obs.frame.length() + rsp_pkg::FCS_BYTES);
      if (check_latency && residence >= latency_limit)
        fail($sformatf(
             "node %0d port %0d cut-through latency %0.3f ns for %s",
             obs.node,
             obs.port,
             residence / 1ns,
             obs.frame.describe()
             ));
    end
    // Copies forwarded between GMII ports carry their residence time, host copies need not.
    if (obs.frame.is_ptp_event() && obs.frame.fcs_ok && exp.in_port < rsp_pkg::NUM_GMII &&
        obs.port < rsp_pkg::NUM_GMII) begin
      longint added = obs.frame.ptp_correction() - exp.in_corr - nodes[exp.node].link_delay[exp.in_port];
      realtime error = real'(added) / 65536.0 * 1ns - residence;
      if (!residence_error.exists(kind)) residence_error[kind] = new();
      residence_error[kind].add(error < 0 ? -error : error,
                                obs.frame.length() + rsp_pkg::FCS_BYTES);
      if (error > residence_limit || error < -residence_limit)
        fail($sformatf(
             "node %0d port %0d correctionField off by %0.3f ns (residence %0.3f ns): %s",
             obs.node,
             obs.port,
             error / 1ns,
             residence / 1ns,
             obs.frame.describe()
             ));
    end
  endfunction

  // Fields tshark must find in each matched frame, from the frame the model expected.
  function void write_expectations(string dir);
    string lines[string][$] = extra_expect;
    foreach (seen[i]) begin
      rsp_model_seen item = seen[i];
      rsp_model_frame frame;
      string at;
      if (item.pcap == "" || item.match == null || !item.frame.fcs_ok) continue;
      frame = item.match.frame;
      at = $sformatf("%0d", item.pcap_frame);
      if (frame.has_vlan())
        lines[item.pcap].push_back($sformatf("%s vlan.id %0d", at, frame.get16(14) & 16'h0FFF));
      if (frame.has_hsr()) begin
        lines[item.pcap].push_back($sformatf("%s hsr.netid %0d", at, frame.hsr_path() [3:1]));
        lines[item.pcap].push_back($sformatf("%s hsr.laneid %0d", at, frame.hsr_path() [0]));
        lines[item.pcap].push_back($sformatf("%s hsr.lsdu_size %0d", at, frame.hsr_lsdu()));
        lines[item.pcap].push_back($sformatf("%s hsr.sequence_nr %0d", at, frame.hsr_seq()));
      end
      // tshark finds a trailer only behind a payload whose length it knows, such as IPv4.
      if (frame.has_prp() && frame.ethertype() == 16'h0800) begin
        lines[item.pcap].push_back($sformatf(
                                   "%s prp.trailer.prp_sequence_nr %0d", at, frame.prp_seq()));
        lines[item.pcap].push_back($sformatf("%s prp.trailer.prp_lan 0x%0h", at, frame.prp_lan()));
        lines[item.pcap].push_back(
            $sformatf("%s prp.trailer.prp_size %0d", at, frame.get16(frame.length() - 4) & 16'h0FFF
            ));
      end
      // tshark shows the originTimestamp of one-step Syncs only
      if (frame.is_ptp() && frame.ptp_msg() == rsp_pkg::PTP_SYNC && !frame.ptp_two_step()) begin
        bit [79:0] origin = model_ptp_body_time(frame);
        lines[item.pcap].push_back($sformatf(
                                   "%s ptp.v2.sdr.origintimestamp.seconds %0d", at, origin[79:32]));
        lines[item.pcap].push_back(
            $sformatf("%s ptp.v2.sdr.origintimestamp.nanoseconds %0d", at, origin[31:0]));
      end
      if (frame.is_ptp()) begin
        lines[item.pcap].push_back($sformatf("%s ptp.v2.messagetype 0x%02x", at, frame.ptp_msg()));
        lines[item.pcap].push_back($sformatf("%s ptp.v2.sequenceid %0d", at, frame.ptp_seq_id()));
        lines[item.pcap].push_back(
            $sformatf("%s ptp.v2.flags.twostep %s", at, frame.ptp_two_step() ? "True" : "False"));
      end
    end
    foreach (lines[name]) begin
      string file_lines[$] = lines[name];
      int fd = $fopen({dir, "/", name, ".expect"}, "w");
      if (fd == 0) begin
        fail($sformatf("cannot write %s/%s.expect", dir, name));
        continue;
      end
      foreach (file_lines[i]) $fwrite(fd, "%s\n", file_lines[i]);
      $fclose(fd);
    end
  endfunction
endclass
