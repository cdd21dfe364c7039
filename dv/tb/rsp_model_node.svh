typedef class rsp_model_stepconv;
typedef class rsp_model_quadbox;
typedef class rsp_model_prp;

// EXPECTED OUTPUT

class rsp_model_expect;
  int             node;
  int             port;
  rsp_model_frame frame;  // bytes as they must leave, fcs_ok as it must end
  bit             must;  // 0 when the timing of two copies decides whether it is sent
  bit             deliver;  // host or interlink delivery, sent exactly once per frame
  bit             cut_through;
  int             in_port;  // ingress port, HOST_PORT for a host frame
  realtime        in_time;  // ingress SFD
  longint         in_corr;  // correctionField on ingress
  string          key;  // duplicate key of the input, empty for a host frame
  bit             used;
endclass

// DUPLICATE TABLE ENTRY

class rsp_model_entry;
  rsp_pkg::port_state_e state  [rsp_pkg::NUM_PORTS];
  realtime              changed[rsp_pkg::NUM_PORTS];

  function new();
    foreach (state[p]) begin
      state[p]   = rsp_pkg::PST_CLEAR;
      changed[p] = -1.0e9;
    end
  endfunction

  function void set(int port, rsp_pkg::port_state_e value, realtime now);
    state[port]   = value;
    changed[port] = now;
  endfunction
endclass

// One received frame between its header-time and end-time decisions.
class rsp_model_rx;
  int                    port;
  rsp_model_frame        frame;
  string                 key;
  bit                    good;  // FCS, length and LSDU size all correct
  bit                    use_table;
  bit                    arrival_set;
  bit                    deliver_host;
  int                    ring_out;  // other ring port, -1 when none
  bit                    ring_ct;  // ring copy goes cut-through
  bit                    held;  // two-step Sync, decided when the step converter releases it
  bit                    deliver_interlink;
  bit                    from_interlink;  // taken from the interlink of a RedBox pair
  bit                    lan;  // LAN of the ingress port, PRP node mode
  bit             [ 6:0] cross_out;  // ports of the other ring of a QuadBox
  bit                    flux;  // met a commit of QuadBox membership
  bit                    ingress_mark;  // QuadBox: ingress port made provisional at the header
  rsp_pkg::mode_e        mode;  // mode of the set the frame started under
  bit             [47:0] node_addr;
  bit             [ 6:0] granted;  // header-time grants
  bit             [ 6:0] deferred;
  bit             [ 6:0] unsure;  // grants the timing of another copy could change
  bit             [ 6:0] sure_sent;  // end-time copies that must leave
  bit             [ 6:0] maybe_sent;  // end-time copies that may leave
  realtime               hdr_time;
  realtime               end_time;
endclass

typedef enum int {
  EV_HDR,
  EV_END,
  EV_HOST,
  EV_CONFIG,
  EV_PROXY_READ
} model_event_e;

// Proxy node table registers as a test read them while the switch was idle, or a write to
// PROXY_CTRL.
class rsp_model_proxy_read;
  bit [ 3:0] clear;  // PROXY_CTRL bits written, zero for a read
  int        entry;  // -1 for the two counters alone
  bit [31:0] entry_hi;
  bit [31:0] entry_lo;
  bit [31:0] entry_age;
  bit [31:0] learn_miss;
  bit [31:0] overflow;
endclass

// Configuration of one switch as a commit leaves it, applied at the time of the commit.
class rsp_model_config;
  rsp_pkg::mode_e mode[rsp_pkg::NUM_PAIRS];
  bit [47:0] node_addr[rsp_pkg::NUM_PAIRS];
  bit [2:0] net_id[rsp_pkg::NUM_PAIRS];
  bit cut_through[rsp_pkg::NUM_PAIRS];
  bit interlink_lan[rsp_pkg::NUM_PAIRS];
  bit [2:0] interlink_net_id[rsp_pkg::NUM_PAIRS];
  bit enable[rsp_pkg::NUM_PORTS];
  bit lan[rsp_pkg::NUM_PORTS];
endclass

class rsp_model_event;
  realtime             at;
  model_event_e        kind;
  rsp_model_rx         rx;
  rsp_model_frame      frame;
  int                  dest;  // pair of a host frame, or 2 + port for one port alone
  realtime             first;  // first beat of a host frame, -1 when not known
  rsp_model_config     settings;
  rsp_model_proxy_read proxy_read;
endclass

// SWITCH MODEL

localparam int PROXY_SETS = 32;
localparam int PROXY_WAYS = 4;
localparam int PROXY_ENTRIES = PROXY_SETS * PROXY_WAYS;

class rsp_model_node;
  int id;

  // configuration as software commits it
  rsp_pkg::mode_e mode[rsp_pkg::NUM_PAIRS];
  bit [47:0] node_addr[rsp_pkg::NUM_PAIRS];
  bit [2:0] net_id[rsp_pkg::NUM_PAIRS];
  bit cut_through[rsp_pkg::NUM_PAIRS];
  bit enable[rsp_pkg::NUM_PORTS];
  bit lan[rsp_pkg::NUM_PORTS];  // LAN bit of each port, 1 is LAN B
  bit ptp_to_host;
  bit [rsp_pkg::NUM_GMII-1:0] sup_to_host;  // SUP_TO_HOST
  longint link_delay[rsp_pkg::NUM_GMII];  // ns * 2^16 added to forwarded event messages
  realtime byte_time[rsp_pkg::NUM_GMII];  // 0.8 ns on port 4 while it runs on XGMII
  bit [15:0] seq;
  bit seq_from_reset = 1'b0;  // take the counter as zero after reset instead of from the first tag

  // RedBox pairs: LAN and PRP network of the interlink port
  bit interlink_lan[rsp_pkg::NUM_PAIRS];
  bit [2:0] interlink_net_id[rsp_pkg::NUM_PAIRS];

  // proxy node table: 32 sets of four ways, entry way * 32 + set
  bit [47:0] proxy_addr[PROXY_ENTRIES];
  bit proxy_pair[PROXY_ENTRIES];
  bit proxy_valid[PROXY_ENTRIES];
  realtime proxy_learned[PROXY_ENTRIES];
  int proxy_forget = 0;  // PROXY_FORGET in ticks, 0 is no ageing
  realtime proxy_tick = 2621440ns;  // 2^20 core cycles
  int proxy_learn_miss;
  int proxy_overflow;
  int proxy_unsure;  // lookups that fell where ageing may or may not have removed the entry
  string problems[$];  // disagreements found during the replay, reported by the board

  // counts the model keeps for comparison with the counters
  int own_count[rsp_pkg::NUM_PORTS];
  int wrong_lan_count[rsp_pkg::NUM_PORTS];
  int unique_min[rsp_pkg::NUM_PORTS];  // UNIQUE and DUPLICATE lie between these bounds
  int unique_max[rsp_pkg::NUM_PORTS];
  int duplicate_min[rsp_pkg::NUM_PORTS];
  int duplicate_max[rsp_pkg::NUM_PORTS];

  // An errored frame at least this long has surely started its cut-through copy before its end.
  int errored_sure_bytes = 200;

  // decision times after the ingress SFD, and the window inside which their order is open
  realtime hdr_delay = 250ns;
  realtime end_delay = 150ns;
  realtime record_gap = 2.5ns;  // end record at least one core cycle after the header record
  realtime race_window = 400ns;

  rsp_model_entry table_entries[string];
  int table_epoch = 0;  // membership commits replayed, each of which starts a new epoch
  rsp_model_rx key_frames[string][$];  // every received copy of a key, for races
  rsp_model_rx port_frames[int][$];  // every received frame of each port
  rsp_model_event events[$];
  rsp_model_expect expected[$];
  int own_removed;
  rsp_model_stepconv stepconv;
  rsp_model_quadbox quadbox;
  rsp_model_prp prp;

  function new(int index, bit [47:0] addr);
    id = index;
    stepconv = new(this);
    quadbox = new(this);
    prp = new(this);
    for (int q = 0; q < rsp_pkg::NUM_PAIRS; q++) begin
      mode[q] = rsp_pkg::MODE_HSR;
      node_addr[q] = addr;
      net_id[q] = 3'd0;
      cut_through[q] = 1'b1;
    end
    foreach (enable[p]) enable[p] = 1'b1;
    foreach (byte_time[p]) byte_time[p] = 8ns;

    // LAN B on port B of each pair, as the tests configure it
    foreach (lan[p]) lan[p] = p < rsp_pkg::NUM_RING && p[0];
    foreach (link_delay[p]) link_delay[p] = 0;
    foreach (own_count[p]) own_count[p] = 0;
    foreach (wrong_lan_count[p]) wrong_lan_count[p] = 0;
    foreach (unique_min[p]) begin
      unique_min[p] = 0;
      unique_max[p] = 0;
      duplicate_min[p] = 0;
      duplicate_max[p] = 0;
    end
    foreach (interlink_lan[q]) interlink_lan[q] = 1'b0;
    foreach (interlink_net_id[q]) interlink_net_id[q] = 3'd0;
    ptp_to_host = 1'b0;
    sup_to_host = '1;
    seq = 16'd0;
    foreach (proxy_valid[e]) proxy_valid[e] = 1'b0;
    proxy_learn_miss = 0;
    proxy_overflow = 0;
    proxy_unsure = 0;
  endfunction

  // CONFIGURATION CHANGES
  // A test that commits in the middle of traffic calls commit_at after setting the fields, once for
  // every commit including the first, so the replay takes each set from the time it was committed.
  function void commit_at(realtime at);
    rsp_model_event  change = new();
    rsp_model_config settings = new();
    settings.mode = mode;
    settings.node_addr = node_addr;
    settings.net_id = net_id;
    settings.cut_through = cut_through;
    settings.interlink_lan = interlink_lan;
    settings.interlink_net_id = interlink_net_id;
    settings.enable = enable;
    settings.lan = lan;
    change.at = at;
    change.kind = EV_CONFIG;
    change.settings = settings;
    events.push_back(change);
  endfunction

  // A commit that changes the mode of a pair clears its proxy entries.
  function void apply(rsp_model_config settings, realtime at);
    for (int q = 0; q < rsp_pkg::NUM_PAIRS; q++) begin
      if (settings.mode[q] != mode[q]) proxy_clear_pair(q);
    end
    quadbox.apply(settings, at);
    mode = settings.mode;
    node_addr = settings.node_addr;
    net_id = settings.net_id;
    cut_through = settings.cut_through;
    interlink_lan = settings.interlink_lan;
    interlink_net_id = settings.interlink_net_id;
    enable = settings.enable;
    lan = settings.lan;
  endfunction

  // PROXY NODE TABLE
  static function bit [4:0] proxy_set(bit [47:0] addr);
    bit [4:0] hash = '0;
    for (int j = 0; j < 48; j++) hash[j%5] ^= addr[j];
    return hash;
  endfunction

  // An entry ages out between PROXY_FORGET - 1 and PROXY_FORGET ticks after its last learn,
  // depending on where the tick boundaries fall, and at most 128 core cycles later.
  function bit proxy_alive(int entry, realtime now, output bit unsure);
    realtime age = now - proxy_learned[entry];
    unsure = 1'b0;
    if (!proxy_valid[entry]) return 1'b0;
    if (proxy_forget == 0) return 1'b1;
    if (age <= (proxy_forget - 1) * proxy_tick) return 1'b1;
    if (age > proxy_forget * proxy_tick + 128 * 2.5ns) begin
      proxy_valid[entry] = 1'b0;
      return 1'b0;
    end
    unsure = 1'b1;
    return 1'b1;
  endfunction

  function int proxy_find(int pair, bit [47:0] addr, realtime now);
    bit [4:0] set = proxy_set(addr);
    for (int way = 0; way < PROXY_WAYS; way++) begin
      int e = way * PROXY_SETS + set;
      bit unsure;
      if (proxy_alive(e, now, unsure) && proxy_addr[e] == addr && proxy_pair[e] == pair[0]) begin
        if (unsure) proxy_unsure++;
        return e;
      end
    end
    return -1;
  endfunction

  function bit proxied(int pair, bit [47:0] addr, realtime now);
    return proxy_find(pair, addr, now) >= 0;
  endfunction

  function void learn(int pair, bit [47:0] addr, realtime now);
    bit [4:0] set = proxy_set(addr);
    int hit = proxy_find(pair, addr, now);
    if (addr[40]) return;  // group addresses are never learned
    if (hit >= 0) begin
      proxy_learned[hit] = now;
      return;
    end
    proxy_learn_miss++;
    for (int way = 0; way < PROXY_WAYS; way++) begin
      int e = way * PROXY_SETS + set;
      bit unsure;
      if (proxy_alive(e, now, unsure)) begin
        if (unsure) proxy_unsure++;
        continue;
      end
      proxy_addr[e] = addr;
      proxy_pair[e] = pair[0];
      proxy_valid[e] = 1'b1;
      proxy_learned[e] = now;
      return;
    end
    proxy_overflow++;
  endfunction

  function void proxy_clear_pair(int pair);
    foreach (proxy_valid[e]) if (proxy_pair[e] == pair[0]) proxy_valid[e] = 1'b0;
  endfunction

  // Registers read at `at` against the table the replay holds at that time
  function void note_proxy_read(realtime at, rsp_model_proxy_read values);
    rsp_model_event read = new();
    read.at = at;
    read.kind = EV_PROXY_READ;
    read.proxy_read = values;
    events.push_back(read);
  endfunction

  function void check_proxy_read(rsp_model_proxy_read seen, realtime now);
    if (seen.clear != 0) begin
      if (seen.clear[0]) foreach (proxy_valid[e]) proxy_valid[e] = 1'b0;
      if (seen.clear[1]) proxy_clear_pair(0);
      if (seen.clear[2]) proxy_clear_pair(1);
      if (seen.clear[3]) proxy_valid[seen.entry] = 1'b0;
      return;
    end
    if (seen.learn_miss != 32'(proxy_learn_miss) || seen.overflow != 32'(proxy_overflow))
      problems.push_back($sformatf(
                         "node %0d PROXY_LEARN_MISS %0d and PROXY_OVERFLOW %0d, expected %0d and %0d",
                         id,
                         seen.learn_miss,
                         seen.overflow,
                         proxy_learn_miss,
                         proxy_overflow
                         ));
    if (seen.entry >= 0) begin
      int e = seen.entry;
      bit unsure;
      bit alive = proxy_alive(e, now, unsure);
      bit valid = seen.entry_hi[31];
      bit [47:0] addr = {seen.entry_hi[15:0], seen.entry_lo};
      if (unsure) begin
        proxy_unsure++;
        return;
      end
      if (valid != alive) begin
        problems.push_back($sformatf(
                           "node %0d proxy entry %0d valid %0d, expected %0d (%012h)",
                           id,
                           e,
                           valid,
                           alive,
                           proxy_addr[e]
                           ));
      end else if (alive) begin
        real ticks = (now - proxy_learned[e]) / proxy_tick;
        if (addr != proxy_addr[e] || seen.entry_hi[16] != proxy_pair[e])
          problems.push_back($sformatf(
                             "node %0d proxy entry %0d holds %012h pair %0d, expected %012h pair %0d",
                             id,
                             e,
                             addr,
                             seen.entry_hi[16],
                             proxy_addr[e],
                             proxy_pair[e]
                             ));
        // The age counts tick starts, so it is the whole ticks elapsed or one more.
        if (real'(seen.entry_age) < $floor(ticks) || real'(seen.entry_age) > $floor(ticks) + 1.0)
          problems.push_back(
              $sformatf(
              "node %0d proxy entry %0d age %0d after %0.2f ticks", id, e, seen.entry_age, ticks));
      end
    end
  endfunction

  // PORT ROLES
  function int pair_of(int port);
    return (port == 2 || port == 3 || port == 5) ? 1 : 0;
  endfunction

  function int partner(int port);
    return port ^ 1;
  endfunction

  function bit hsr_node(int pair);
    return mode[pair] == rsp_pkg::MODE_HSR;
  endfunction

  function bit redbox(int pair);
    return mode[pair] inside {rsp_pkg::MODE_HSR_SAN, rsp_pkg::MODE_HSR_PRP};
  endfunction

  // Ring ports follow the HSR rules in HSR node, both RedBox and QuadBox modes.
  function bit hsr_ring(int pair);
    return hsr_node(pair) || redbox(pair) || mode[pair] == rsp_pkg::MODE_QUADBOX;
  endfunction

  function int interlink_of(int pair);
    return rsp_pkg::NUM_RING + pair;
  endfunction

  function bit [3:0] lan_id(int pair);
    return interlink_lan[pair] ? 4'hB : 4'hA;
  endfunction

  // Path identifier of a tag on a frame that enters the ring from a PRP LAN: the PRP network and
  // the RedBox's own LAN.
  function bit [3:0] prp_path(int pair);
    return {interlink_net_id[pair], interlink_lan[pair]};
  endfunction

  // A tag this node inserts carries the network identifier and the ring side of the port.
  function bit [3:0] tag_path(int port);
    return {net_id[pair_of(port)], port[0]};
  endfunction


  // A frame is errored in every respect when its FCS, length or HSR LSDU size is wrong.
  function bit frame_good(rsp_model_frame frame);
    int lsdu = frame.length() - ETH_HDR_BYTES - (frame.has_vlan() ? rsp_pkg::VLAN_TAG_BYTES : 0);
    if (!frame.fcs_ok) return 1'b0;
    if (frame.length() < rsp_pkg::MIN_FRAME_BYTES || frame.length() > rsp_pkg::MAX_FRAME_BYTES)
      return 1'b0;
    if (frame.has_hsr() && int'(frame.hsr_lsdu()) != lsdu) return 1'b0;
    return 1'b1;
  endfunction

  // Data frames from a PRP LAN are keyed by their trailer, which a RedBox turns into the tag.
  function string key_of(rsp_model_frame frame);
    bit is_ptp = frame.is_ptp();
    bit [15:0] number = frame.has_hsr() ? frame.hsr_seq() : frame.prp_seq();
    return $sformatf(
        "%012h/%04h/%0d/%0h", frame.src(), number, is_ptp, is_ptp ? frame.hsr_path() : 4'h0
    );
  endfunction

  // Another copy of the same key acts on this port close enough to this moment that the order of
  // the two decisions is open (its header-time grant, or its end-time marks and grants).
  function bit near_other(rsp_model_rx rx, realtime now, int port);
    rsp_model_rx copies[$] = key_frames[rx.key];
    if (rx.mode == rsp_pkg::MODE_QUADBOX) return quadbox.near_other(rx, now, port);
    foreach (copies[i]) begin
      rsp_model_rx other = copies[i];
      realtime to_hdr = other.hdr_time - now;
      realtime to_end = other.end_time - now;
      bit hdr_near = to_hdr < race_window && to_hdr > -race_window;
      bit end_near = to_end < race_window && to_end > -race_window;
      bit same_ports = other.port == port || partner(other.port) == port;
      if (other == rx) continue;
      if (hdr_near && partner(other.port) == port) return 1'b1;
      if (end_near && (same_ports || port >= rsp_pkg::NUM_RING)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Pair 1 has a domain of its own unless it is a QuadBox pair. Only a QuadBox that parts
  // brings one key into both domains.
  function rsp_model_entry entry(string key, int domain = 0);
    string slot = (domain == 0) ? key : {key, "/domain1"};
    if (!table_entries.exists(slot)) table_entries[slot] = new();
    return table_entries[slot];
  endfunction

  function int domain_of(rsp_model_rx rx);
    return (rx.mode == rsp_pkg::MODE_QUADBOX) ? 0 : pair_of(rx.port);
  endfunction

  // INPUT EVENTS
  function void note_rx(int port, rsp_model_frame frame);
    rsp_model_rx rx = new();
    rsp_model_event hdr = new();
    rsp_model_event fin = new();
    int hdr_bytes = frame.payload_type_offset() + 2 + (frame.is_ptp() ? 8 : 0);
    rx.port = port;
    rx.frame = frame;
    rx.good = frame_good(frame);
    rx.key = key_of(frame);
    rx.hdr_time = frame.sfd_time + hdr_bytes * byte_time[port] + hdr_delay;
    rx.end_time = frame.sfd_time + (frame.length() + rsp_pkg::FCS_BYTES) * byte_time[port] +
        end_delay;

    // Forwarding takes a port's end record only after its header record. At 0.8 ns a byte the
    // two delays above would put the end of a short frame ahead of its header.
    if (rx.end_time < rx.hdr_time + record_gap) rx.end_time = rx.hdr_time + record_gap;
    if (frame.has_hsr() || frame.has_prp()) key_frames[rx.key].push_back(rx);
    port_frames[port].push_back(rx);
    hdr.at   = rx.hdr_time;
    hdr.kind = EV_HDR;
    hdr.rx   = rx;
    fin.at   = rx.end_time;
    fin.kind = EV_END;
    fin.rx   = rx;
    events.push_back(hdr);
    events.push_back(fin);
  endfunction

  function void note_host(rsp_model_frame frame, int dest, realtime first = -1);
    rsp_model_event host = new();
    host.at = frame.sfd_time;
    host.kind = EV_HOST;
    host.frame = frame;
    host.dest = dest;
    host.first = first;
    events.push_back(host);
  endfunction

  // Inputs are handled one at a time, earliest first. Copies of one frame that decide at the same
  // time are served lower port first, as the specification orders them.
  function void step();
    int pick = 0;
    rsp_model_event event_now;
    foreach (events[i]) begin
      if (events[i].at < events[pick].at) pick = i;
      else if (events[i].at == events[pick].at && events[i].kind == EV_HDR && events[pick].kind == EV_HDR &&
               events[i].rx.port < events[pick].rx.port)
        pick = i;
    end
    event_now = events[pick];
    events.delete(pick);
    case (event_now.kind)
      EV_HDR: header(event_now.rx);
      EV_END: finish(event_now.rx);
      EV_HOST: host_send(event_now.frame, event_now.dest, event_now.at, event_now.first);
      EV_CONFIG: apply(event_now.settings, event_now.at);
      EV_PROXY_READ: check_proxy_read(event_now.proxy_read, event_now.at);
      default: ;
    endcase
  endfunction

  function void run();
    while (events.size() > 0) step();
  endfunction

  function void add(int port, rsp_model_frame frame, bit must, bit deliver, bit cut, int in_port,
                    realtime in_time, longint in_corr);
    rsp_model_expect exp = new();
    exp.node = id;
    exp.port = port;
    exp.frame = frame;
    exp.must = must;
    exp.deliver = deliver;
    exp.cut_through = cut;
    exp.in_port = in_port;
    exp.in_time = in_time;
    exp.in_corr = in_corr;
    expected.push_back(exp);
  endfunction

  // Ring copies leave as received and the host gets the frame without its tag. Towards the
  // interlink the tag is removed, and on a PRP LAN the frame is padded and gets a trailer of the
  // RedBox's LAN with the tag's sequence number. PTP frames never get a trailer.
  function rsp_model_frame egress_form(rsp_model_rx rx, int port);
    rsp_model_frame out = rx.frame.copy();
    if (port == rsp_pkg::HOST_PORT) begin
      out.strip_hsr_tag();
      if (rx.from_interlink && rx.mode == rsp_pkg::MODE_HSR_PRP) out.strip_prp_trailer();
    end else if (port >= rsp_pkg::NUM_RING) begin
      bit [15:0] number = out.hsr_seq();
      out.strip_hsr_tag();
      out.pad();
      if (rx.mode == rsp_pkg::MODE_HSR_PRP && !out.is_ptp())
        out.append_prp_trailer(lan_id(pair_of(port)), number);
    end
    return out;
  endfunction

  // HEADER TIME
  function void header(rsp_model_rx rx);
    int pair = pair_of(rx.port);
    rsp_model_frame frame = rx.frame;
    bit [3:0] msg = frame.ptp_msg();
    bit sole;
    bit to_proxy;
    bit is_redbox;
    rx.ring_out = -1;
    rx.mode = mode[pair];
    rx.node_addr = node_addr[pair];
    is_redbox = redbox(pair);
    if (!enable[rx.port]) begin
      rx.ring_out = -2;
      return;
    end

    // The interlink of an HSR or PRP node drops every frame. A RedBox decides at the frame's end.
    if (rx.port >= rsp_pkg::NUM_RING) begin
      if (is_redbox) rx.from_interlink = 1'b1;
      else rx.ring_out = -2;
      return;
    end
    if (mode[pair] == rsp_pkg::MODE_PRP) begin
      prp.header(rx);
      return;
    end
    if (!hsr_ring(pair)) begin
      rx.ring_out = -2;
      return;
    end

    if (!frame.has_hsr()) begin
      rx.use_table = 1'b0;
      rx.deliver_host = frame.dst() == rx.node_addr || frame.is_group();
      if (frame.is_ptp()) rx.deliver_host = ptp_to_host;
      if (model_is_supervision(frame)) rx.deliver_host &= sup_to_host[rx.port];
      return;
    end

    // Never back to the originator, this node or a node behind its interlink
    if (frame.src() == rx.node_addr || (is_redbox && proxied(pair, frame.src(), rx.hdr_time))) begin
      own_removed++;
      own_count[rx.port]++;
      rx.ring_out = -2;
      return;
    end
    if (mode[pair] == rsp_pkg::MODE_QUADBOX || quadbox.in_flux(rx)) begin
      quadbox.header(rx);
      return;
    end

    // A QuadBox that parted may have let an earlier copy of the key cross under either set, and
    // that copy marked a domain and epoch the model cannot tell. A copy that comes back round the
    // other ring after the commit, under an HSR node set, is therefore open at every destination.
    rx.flux = quadbox.key_met_flux(rx);
    rx.use_table = 1'b1;
    sole = frame.dst() == rx.node_addr;
    to_proxy = is_redbox && !frame.is_group() && proxied(pair, frame.dst(), rx.hdr_time);
    if (frame.is_ptp()) begin
      rx.arrival_set  = 1'b0;
      rx.deliver_host = ptp_to_host;
      rx.held = msg == rsp_pkg::PTP_SYNC && frame.ptp_two_step();
      if (msg == rsp_pkg::PTP_SYNC || msg == rsp_pkg::PTP_ANNOUNCE) begin
        rx.ring_out = partner(rx.port);
        rx.deliver_interlink = is_redbox;
      end
    end else begin
      rx.arrival_set  = 1'b1;
      rx.deliver_host = sole || frame.is_group();
      if (model_is_supervision(frame)) rx.deliver_host &= sup_to_host[rx.port];
      if (!sole && !to_proxy) rx.ring_out = partner(rx.port);
      rx.deliver_interlink = is_redbox && !sole;
    end

    // A frame that entered the ring from this RedBox's own PRP network never goes back to it.
    if (rx.mode == rsp_pkg::MODE_HSR_PRP && frame.hsr_path() [3:1] == interlink_net_id[pair])
      rx.deliver_interlink = 1'b0;
    if (!enable[interlink_of(pair)]) rx.deliver_interlink = 1'b0;
    if (rx.ring_out >= 0 && !enable[rx.ring_out]) rx.ring_out = -1;
    rx.ring_ct = rx.ring_out >= 0 && cut_through[pair] && !rx.held;
    if (rx.ring_ct) grant_header(rx);
  endfunction

  function void grant_header(rsp_model_rx rx);
    rsp_model_entry ent = entry(rx.key, domain_of(rx));
    int port = rx.ring_out;
    bit unsure = rx.flux || (rx.hdr_time - ent.changed[port]) < race_window || near_other(
        rx, rx.hdr_time, port
    );
    case (ent.state[port])
      rsp_pkg::PST_CLEAR: begin
        rx.granted[port] = 1'b1;
        rx.unsure[port]  = unsure;
        ent.set(port, rsp_pkg::PST_PROV, rx.hdr_time);
      end
      rsp_pkg::PST_PROV, rsp_pkg::PST_ERR: begin
        rx.deferred[port] = 1'b1;
        rx.unsure[port]   = unsure;
      end
      rsp_pkg::PST_FIRM: if (unsure) add_copy(rx, port, 1'b0, 1'b1);
      default: ;
    endcase
    if (rx.granted[port])
      add_copy(rx, port, !unsure && (rx.good || rx.frame.length() >= errored_sure_bytes), 1'b1);
  endfunction

  function void add_copy(rsp_model_rx rx, int port, bit must, bit cut);
    rsp_model_frame out = egress_form(rx, port);
    bit deliver = port >= rsp_pkg::NUM_RING;
    out.fcs_ok = rx.good;
    add(port, out, must, deliver, cut, rx.port, rx.frame.sfd_time, rx.frame.ptp_correction());

    // An entry of an earlier epoch never discards a frame, so each epoch may send a key once.
    expected[$].key = (table_epoch == 0) ? rx.key : $sformatf("%s/%0d", rx.key, table_epoch);
  endfunction

  // END TIME
  function void finish(rsp_model_rx rx);
    rsp_model_entry ent;
    bit [6:0] late = rx.deferred;
    bit [6:0] local_ports = 7'(1 << rsp_pkg::HOST_PORT);
    if (enable[rx.port] && rx.good && rx.frame.ptp_msg() == rsp_pkg::PTP_FOLLOW_UP)
      stepconv.follow_up(rx);
    if (!enable[rx.port] || rx.ring_out == -2) return;
    if (rx.mode == rsp_pkg::MODE_PRP) begin
      prp.finish(rx);
      return;
    end
    if (rx.from_interlink) begin
      if (rx.good) interlink_frame(rx);
      return;
    end
    if (rx.held && stepconv.hand_over(rx)) return;

    if (!rx.use_table) begin
      if (rx.good && rx.deliver_host) begin
        add_copy(rx, rsp_pkg::HOST_PORT, 1'b1, 1'b0);
        count_unique(rx.port, 1'b1, 1'b1, 1'b0);
      end
      return;
    end

    if (rx.mode == rsp_pkg::MODE_QUADBOX) begin
      quadbox.finish(rx);
      return;
    end
    ent = entry(rx.key, domain_of(rx));
    if (!rx.good) begin
      for (int p = 0; p < rsp_pkg::NUM_PORTS; p++) begin
        if (rx.granted[p] && ent.state[p] == rsp_pkg::PST_PROV)
          ent.set(p, rsp_pkg::PST_ERR, rx.end_time);
      end
      return;
    end

    for (int p = 0; p < rsp_pkg::NUM_PORTS; p++) begin
      if (rx.granted[p] && ent.state[p] == rsp_pkg::PST_PROV)
        ent.set(p, rsp_pkg::PST_FIRM, rx.end_time);
    end
    if (rx.arrival_set) ent.set(rx.port, rsp_pkg::PST_FIRM, rx.end_time);

    if (rx.ring_out >= 0 && !rx.ring_ct) late[rx.ring_out] = 1'b1;
    if (rx.deliver_host) late[rsp_pkg::HOST_PORT] = 1'b1;
    if (rx.deliver_interlink) late[interlink_of(pair_of(rx.port))] = 1'b1;
    grant_late(rx, ent, late);
    if (redbox(pair_of(rx.port))) local_ports |= 7'(1 << interlink_of(pair_of(rx.port)));
    if ((late & local_ports) != 0)
      count_unique(rx.port, (rx.sure_sent & local_ports) != 0, (rx.maybe_sent & local_ports) != 0,
                   1'b1);
  endfunction

  // UNIQUE counts a frame that got a copy for the ports that matter, and DUPLICATE one whose
  // table request granted none of them. Copies whose timing decides leave both counts open.
  function void count_unique(int port, bit sure, bit maybe, bit asked);
    unique_min[port] += sure;
    unique_max[port] += maybe;
    if (asked) begin
      duplicate_min[port] += !maybe;
      duplicate_max[port] += !sure;
    end
  endfunction

  // Store-and-forward candidates of a good frame, decided at its end.
  function void grant_late(rsp_model_rx rx, rsp_model_entry ent, bit [6:0] late);
    for (int p = 0; p < rsp_pkg::NUM_PORTS; p++) begin
      bit unsure;
      if (!late[p]) continue;
      unsure = rx.flux || rx.unsure[p] || (rx.end_time - ent.changed[p]) < race_window ||
          near_other(rx, rx.end_time, p);
      if (ent.state[p] inside {rsp_pkg::PST_CLEAR, rsp_pkg::PST_ERR}) begin
        ent.set(p, rsp_pkg::PST_FIRM, rx.end_time);
        rx.maybe_sent[p] = 1'b1;
        rx.sure_sent[p]  = !unsure;
        if (p < rsp_pkg::NUM_RING && rx.from_interlink)
          add_ring_copy(rx, p, rx.frame.prp_seq(), !unsure);
        else add_copy(rx, p, !unsure, 1'b0);
      end else if (unsure) begin
        rx.maybe_sent[p] = 1'b1;
        if (p < rsp_pkg::NUM_RING && rx.from_interlink)
          add_ring_copy(rx, p, rx.frame.prp_seq(), 1'b0);
        else add_copy(rx, p, 1'b0, 1'b0);
      end
    end
  endfunction

  // INTERLINK FRAMES
  // A good frame from the interlink of a RedBox. Its source is learned as a proxy node, and a
  // unicast to another proxy node of the pair stays off the ring. A data frame with a PRP trailer
  // keeps the trailer's sequence number and is discarded as a duplicate like a ring frame. Every
  // other frame takes the node's next sequence number and is registered like a host frame.
  function void interlink_frame(rsp_model_rx rx);
    int pair = pair_of(rx.port);
    rsp_model_frame frame = rx.frame;
    bit for_node = frame.dst() == rx.node_addr;
    bit to_host = for_node || frame.is_group();
    bit to_ring = !for_node;
    bit keep_number = rx.mode == rsp_pkg::MODE_HSR_PRP && frame.has_prp() && !frame.is_ptp();
    // A unicast to another proxy node of the pair stays on the interlink's own network. The
    // lookup sees the table at the header, before this frame's own source is learned.
    if (!frame.is_group() && proxied(pair, frame.dst(), rx.hdr_time)) to_ring = 1'b0;
    if (redbox(pair)) learn(pair, frame.src(), rx.end_time);
    if (frame.has_hsr()) return;
    if (frame.is_ptp()) begin
      to_host = ptp_to_host;
      to_ring = to_ring && frame.ptp_msg() inside {rsp_pkg::PTP_SYNC, rsp_pkg::PTP_ANNOUNCE};
    end
    if (keep_number && frame.prp_lan() != lan_id(pair)) wrong_lan_count[rx.port]++;
    if (!to_ring) begin
      if (to_host) begin
        add_copy(rx, rsp_pkg::HOST_PORT, 1'b1, 1'b0);
        count_unique(rx.port, 1'b1, 1'b1, 1'b0);
      end
      return;
    end

    if (keep_number) begin
      rsp_model_entry ent = entry(rx.key, domain_of(rx));
      bit [6:0] late = '0;
      ent.set(rx.port, rsp_pkg::PST_FIRM, rx.end_time);
      for (int side = 0; side < 2; side++) late[2*pair+side] = enable[2*pair+side];
      late[rsp_pkg::HOST_PORT] = to_host;
      grant_late(rx, ent, late);
      count_unique(rx.port, rx.sure_sent != 0, rx.maybe_sent != 0, 1'b1);
      return;
    end

    // A two-step Sync waits for its Follow_Up and takes its number at the release.
    if (frame.is_ptp() && frame.ptp_msg() == rsp_pkg::PTP_SYNC && frame.ptp_two_step()) begin
      rx.held = 1'b1;
      rx.deliver_host = to_host;
      if (stepconv.hand_over(rx)) return;
    end

    // Frames without a trailer take a new number, as a host frame would
    if (to_host) add_copy(rx, rsp_pkg::HOST_PORT, 1'b1, 1'b0);
    for (int side = 0; side < 2; side++) add_ring_copy(rx, 2 * pair + side, seq, 1'b1);
    count_unique(rx.port, 1'b1, 1'b1, 1'b1);
    register(pair, rx.frame.src(), seq, frame.is_ptp(), rx.end_time);
    seq++;
  endfunction

  // Ring copy of an interlink frame: padded to 60 bytes, then tagged.
  function void add_ring_copy(rsp_model_rx rx, int port, bit [15:0] number, bit must);
    rsp_model_frame out = rx.frame.copy();
    int pair = pair_of(port);
    bit [3:0] path = tag_path(port);
    if (!enable[port]) return;
    if (rx.mode == rsp_pkg::MODE_HSR_PRP) begin
      out.strip_prp_trailer();
      path = prp_path(pair);
    end
    out.pad();
    out.insert_hsr_tag(path, number);
    out.fcs_ok = 1'b1;
    add(port, out, must, 1'b0, 1'b0, rx.port, rx.frame.sfd_time, rx.frame.ptp_correction());
  endfunction

  // A frame this node numbered itself is registered with path 0 (the PTP flag kept) and marked
  // sent on both ring ports, the host and the interlink.
  function void register(int pair, bit [47:0] src, bit [15:0] number, bit is_ptp, realtime now);
    rsp_model_entry ent = entry(
        $sformatf("%012h/%04h/%0d/0", src, number, is_ptp),
        (mode[pair] == rsp_pkg::MODE_QUADBOX) ? 0 : pair
    );
    ent.set(2 * pair, rsp_pkg::PST_FIRM, now);
    ent.set(2 * pair + 1, rsp_pkg::PST_FIRM, now);
    ent.set(interlink_of(pair), rsp_pkg::PST_FIRM, now);
    ent.set(rsp_pkg::HOST_PORT, rsp_pkg::PST_FIRM, now);
  endfunction

  // LOCAL FRAMES
  // A redundant host frame is padded to 60 bytes before its tag is inserted. In both RedBox
  // modes it also leaves the interlink, untagged or with this RedBox's trailer.
  function void host_send(rsp_model_frame frame, int dest, realtime now, realtime first = -1);
    int pair = dest;
    bit box_may;
    bit box_must;
    rsp_model_frame out;
    if (dest >= rsp_pkg::NUM_PAIRS) begin
      int port = dest - rsp_pkg::NUM_PAIRS;
      out = frame.copy();
      out.pad();
      if (enable[port]) add(port, out, 1'b1, 1'b1, 1'b0, rsp_pkg::HOST_PORT, now, 0);
      return;
    end
    if (mode[pair] == rsp_pkg::MODE_PRP) begin
      prp.host_send(frame, pair, now);
      return;
    end

    // One sequence number per redundant frame, whichever pair sends it. A QuadBox sends it
    // into both rings, to the other ring's ports while that pair is a QuadBox pair too.
    for (int side = 0; side < 2; side++) begin
      int port = 2 * pair + side;
      out = frame.copy();
      out.pad();
      out.insert_hsr_tag(tag_path(port), seq);
      if (enable[port])
        add(port, out, 1'b1, 1'b0, 1'b0, rsp_pkg::HOST_PORT, now, out.ptp_correction());
    end

    // The set of port A makes the pair a QuadBox pair, at an instant of the host frame that the
    // specification leaves open, so the frame's whole span counts. Each port of the other ring
    // counts by its own set at the decision.
    quadbox.port_member(2 * pair, first < 0 ? now : first, now + race_window, box_may, box_must);
    if (box_may) begin
      int other = 1 - pair;
      bit open = 1'b0;
      for (int side = 0; side < 2; side++) begin
        int port = 2 * other + side;
        bit may;
        bit must;
        quadbox.port_member(port, now, now + race_window, may, must);
        out = frame.copy();
        out.pad();
        out.insert_hsr_tag(tag_path(port), seq);
        if (enable[port] && may) begin
          add(port, out, box_must && must, 1'b0, 1'b0, rsp_pkg::HOST_PORT, now,
              out.ptp_correction());
          open |= !(box_must && must);
        end
      end
      quadbox.host_open += open;
      register(other, frame.src(), seq, frame.is_ptp(), now);
    end
    if (redbox(pair) && enable[interlink_of(pair)]) begin
      out = frame.copy();
      out.pad();
      if (mode[pair] == rsp_pkg::MODE_HSR_PRP && !frame.is_ptp())
        out.append_prp_trailer(lan_id(pair), seq);
      add(interlink_of(pair), out, 1'b1, 1'b1, 1'b0, rsp_pkg::HOST_PORT, now, out.ptp_correction());
    end
    register(pair, frame.src(), seq, frame.is_ptp(), now);
    seq++;
  endfunction
endclass
