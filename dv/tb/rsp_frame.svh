// API
//   rsp_frame f = rsp_frame::build(dst, src, ethertype, len);  random payload, len without FCS
//   rsp_frame::build_ipv4(dst, src, body_len)  an IPv4 packet, for trailers a dissector can find
//   f.add_vlan(pcp, vid); f.add_hsr_tag(path, seq); f.add_prp_trailer(lan, seq); f.pad(60)
//   f.data[]            bytes from the destination address to the last payload byte, no FCS
//   f.fcs_bad, f.er_at  corrupt the FCS, or assert rx_er on data byte er_at, when a PHY sends it
//   f.preamble, f.gap   0x55 bytes ahead of the SFD and idle bytes after the FCS
//   f.sfd_time          set by a monitor: the clock edge at which the receiver samples the SFD
//   f.lane              XGMII start lane to send in (-1 where the gap puts it), or the one seen
//   f.ctrl_at, f.ctrl_char  XGMII control character sent in place of data byte ctrl_at
//   f.cut, f.sfd_lane   seen on XGMII: ended by a control character other than terminate, and
//                       the lane of the SFD
//   f.fcs_ok, f.fcs_seen, f.er_seen, f.sfd_seen  set by a monitor on frames seen on a wire
//   rsp_frame::crc32(bytes), f.fcs(), f.get16(at), f.put16(at, v), f.copy(), f.same(other)

typedef byte unsigned bytes_t[$];

class rsp_frame;
  bytes_t         data;
  bit             fcs_bad;
  int             er_at     = -1;
  int             preamble  = 7;
  int             gap       = 12;
  int             lane      = -1;
  int             ctrl_at   = -1;
  byte unsigned   ctrl_char = 8'h07;

  // SEEN ON A WIRE
  realtime        sfd_time;
  bit             fcs_ok;
  bit      [31:0] fcs_seen;
  bit             er_seen;
  bit             sfd_seen;
  bit             cut;
  int             sfd_lane;
  int             node;
  int             port;
  int             id;

  static function bit [31:0] crc32(const ref bytes_t bytes);
    bit [31:0] crc = 32'hFFFF_FFFF;
    foreach (bytes[i]) begin
      crc ^= 32'(bytes[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function bit [31:0] fcs();
    return crc32(data);
  endfunction

  function int len();
    return data.size();
  endfunction

  function bit [15:0] get16(int at);
    return {data[at], data[at+1]};
  endfunction

  function void put16(int at, bit [15:0] value);
    data[at]   = value[15:8];
    data[at+1] = value[7:0];
  endfunction

  function bit [47:0] get48(int at);
    return {get16(at), get16(at + 2), get16(at + 4)};
  endfunction

  function bit [47:0] dst();
    return get48(0);
  endfunction

  function bit [47:0] src();
    return get48(6);
  endfunction

  // Offset of the EtherType behind the addresses and an optional VLAN tag
  function int type_offset();
    return (get16(12) == 16'h8100) ? 16 : 12;
  endfunction

  function rsp_frame copy();
    rsp_frame other = new();
    other.data = data;
    other.fcs_bad = fcs_bad;
    other.er_at = er_at;
    other.preamble = preamble;
    other.gap = gap;
    other.lane = lane;
    other.ctrl_at = ctrl_at;
    other.ctrl_char = ctrl_char;
    other.cut = cut;
    other.sfd_lane = sfd_lane;
    other.sfd_time = sfd_time;
    other.fcs_ok = fcs_ok;
    other.fcs_seen = fcs_seen;
    other.er_seen = er_seen;
    other.sfd_seen = sfd_seen;
    other.node = node;
    other.port = port;
    other.id = id;
    return other;
  endfunction

  function bit same(rsp_frame other);
    return data == other.data;
  endfunction

  function string sprint(int max_bytes = 24);
    string text = $sformatf("len %0d sfd %0.3f ns:", data.size(), sfd_time);
    foreach (data[i]) begin
      if (i >= max_bytes) begin
        text = {text, " ..."};
        break;
      end
      text = {text, $sformatf(" %02x", data[i])};
    end
    return text;
  endfunction

  // BUILDERS
  static function rsp_frame build(bit [47:0] dst, bit [47:0] src, bit [15:0] ethertype, int len);
    rsp_frame frame = new();
    for (int i = 0; i < 6; i++) frame.data.push_back(dst[47-8*i-:8]);
    for (int i = 0; i < 6; i++) frame.data.push_back(src[47-8*i-:8]);
    frame.data.push_back(ethertype[15:8]);
    frame.data.push_back(ethertype[7:0]);
    while (frame.data.size() < len) frame.data.push_back(8'($urandom));
    return frame;
  endfunction

  // An IPv4 packet with a random body, so that a dissector finds where it ends and reads what
  // follows (padding, a PRP trailer) as a trailer.
  static function rsp_frame build_ipv4(bit [47:0] dst, bit [47:0] src, int body_len);
    rsp_frame frame = build(dst, src, 16'h0800, 14);
    bit [31:0] sum = 0;
    bytes_t header = {
      8'h45,
      8'h00,
      8'(20 + body_len >> 8),
      8'(20 + body_len),
      8'h00,
      8'h01,
      8'h00,
      8'h00,
      8'h40,
      8'hFD,
      8'h00,
      8'h00,
      8'd10,
      8'd0,
      8'd0,
      8'd1,
      8'd10,
      8'd0,
      8'd0,
      8'd2
    };
    for (int i = 0; i < 20; i += 2) sum += {header[i], header[i+1]};
    sum = sum[15:0] + sum[31:16];
    sum = sum[15:0] + sum[31:16];
    header[10] = ~sum[15:8];
    header[11] = ~sum[7:0];
    frame.data = {frame.data, header};
    repeat (body_len) frame.data.push_back(8'($urandom));
    return frame;
  endfunction

  function void insert16(int at, bit [15:0] value);
    data.insert(at, value[7:0]);
    data.insert(at, value[15:8]);
  endfunction

  function void add_vlan(bit [2:0] pcp, bit [11:0] vid);
    insert16(12, {pcp, 1'b0, vid});
    insert16(12, 16'h8100);
  endfunction

  // LSDU size counts the bytes behind the HSR EtherType, tag included.
  function void add_hsr_tag(bit [3:0] path, bit [15:0] seq);
    int at = type_offset();
    insert16(at, seq);
    insert16(at, 16'h0);
    insert16(at, 16'h892F);
    put16(at + 2, {path, 12'(data.size() - at - 2)});
  endfunction

  function void pad(int min_len = 60);
    while (data.size() < min_len) data.push_back(8'h00);
  endfunction

  // Pads to 60 bytes first. LSDU size counts the bytes behind the EtherType (after the VLAN
  // tag) up to and including the trailer.
  function void add_prp_trailer(bit [3:0] lan, bit [15:0] seq);
    int start = type_offset();
    pad(60);
    data.push_back(seq[15:8]);
    data.push_back(seq[7:0]);
    data.push_back(8'h00);
    data.push_back(8'h00);
    data.push_back(8'h88);
    data.push_back(8'hFB);
    put16(data.size() - 4, {lan, 12'(data.size() - start - 2)});
  endfunction
endclass
