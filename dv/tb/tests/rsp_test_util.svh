// ADDRESSES AND LIMITS
localparam bit [47:0] NODE_ADDR = 48'h0015_4E00_0001;
localparam bit [47:0] NODE_ADDR_B = 48'h0015_4E00_0002;
localparam bit [47:0] PEER_ADDR = 48'h0015_4E00_0100;
localparam bit [47:0] HOST_ADDR = 48'h0015_4E00_0200;
localparam bit [47:0] GROUP_ADDR = 48'h0115_4E00_0100;
localparam bit [15:0] TEST_TYPE = 16'h88B5;
localparam int INIT_CYCLES = 4352;

typedef int unsigned counters_t[NUM_COUNTERS];

realtime commit_written_at = -1;  // end of the last COMMIT write of commit_ports

// BRING-UP
task automatic wait_init_done(int node, output longint last_busy, output longint first_done);
  rsp_node              sw = rsp_tb_env::node(node);
  rsp_apb_master        apb = rsp_tb_env::apb(node);
  longint               start = sw.cycle_count;
  bit            [31:0] status;
  last_busy = -1;
  do begin
    apb.read_ok(REG_STATUS, status);
    if (!status[STATUS_INIT_DONE]) last_busy = sw.cycle_count - start;
  end while (!status[STATUS_INIT_DONE] && sw.cycle_count - start < 2 * INIT_CYCLES);
  first_done = sw.cycle_count - start;
  rsp_tb_env::check(status[STATUS_INIT_DONE] === 1'b1,
                    $sformatf("n%0d: STATUS.INIT_DONE still low %0d cycles after reset", node,
                              first_done));
  rsp_tb_env::check(last_busy < INIT_CYCLES + 2,
                    $sformatf("n%0d: init phase still running %0d cycles after reset", node,
                              last_busy));
endtask

task automatic bring_up(int node);
  longint last_busy;
  longint first_done;
  rsp_tb_env::node(node).power_up();
  wait_init_done(node, last_busy, first_done);
endtask

// CONFIGURATION
task automatic set_port(int node, int port, bit [31:0] ctrl, bit [47:0] addr);
  rsp_apb_master apb = rsp_tb_env::apb(node);
  apb.write_ok(port_reg(port, REG_PORT_CTRL), ctrl);
  apb.write_ok(port_reg(port, REG_NODE_ADDR_HI), {16'h0, addr[47:32]});
  apb.write_ok(port_reg(port, REG_NODE_ADDR_LO), addr[31:0]);
endtask

// Commits the ports in mask and waits for the copy and any epoch round it started
task automatic commit_ports(int node, bit [6:0] mask, int max_cycles = 40_000);
  rsp_node              sw = rsp_tb_env::node(node);
  rsp_apb_master        apb = rsp_tb_env::apb(node);
  longint               start = sw.cycle_count;
  bit            [31:0] pending;
  bit            [31:0] status;
  apb.write_ok(REG_COMMIT, {25'h0, mask});
  commit_written_at = $realtime;
  do begin
    apb.read_ok(REG_COMMIT, pending);
    apb.read_ok(REG_STATUS, status);
  end while ((pending[6:0] != 0 || status[STATUS_SWEEP_BUSY]) &&
             sw.cycle_count - start < max_cycles);
  rsp_tb_env::check(pending[6:0] == 0 && !status[STATUS_SWEEP_BUSY],
                    $sformatf("n%0d: commit of 0x%02x not done after %0d cycles (COMMIT 0x%02x)",
                              node, mask, max_cycles, pending[6:0]));
endtask

function automatic bit [31:0] port_ctrl(mode_e mode, bit cut_through = 1'b1, bit lan = 1'b0,
                                        bit [2:0] net_id = 3'd0, bit [2:0] prio = 3'd0);
  return CTRL_ENABLE | (cut_through ? CTRL_CUT_THROUGH : 0) | (lan ? CTRL_LAN : 0) |
      (32'(mode) << CTRL_MODE_LSB) | (32'(prio) << CTRL_PRIO_LSB) |
      (32'(net_id) << CTRL_NET_ID_LSB);
endfunction

// Both pairs as HSR nodes with one node address, every port in service
task automatic setup_hsr(int node, bit [47:0] addr = NODE_ADDR);
  for (int port = 0; port < NUM_PORTS; port++) begin
    set_port(node, port, port_ctrl(MODE_HSR, 1'b1, port == 1 || port == 3), addr);
  end
  commit_ports(node, 7'h7F);
endtask

// COUNTERS
task automatic read_counters(int node, int port, output counters_t values);
  rsp_apb_master apb = rsp_tb_env::apb(node);
  bit [31:0] value;
  for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
    apb.read_ok(counter_reg(port, counter), value);
    values[counter] = value;
  end
endtask

function automatic int unsigned delta(counters_t earlier, counters_t later, int counter);
  return later[counter] - earlier[counter];
endfunction

function automatic void check_delta(string label, int port, counters_t earlier, counters_t later,
                                    int counter, int unsigned expected);
  int unsigned seen = later[counter] - earlier[counter];
  rsp_tb_env::check(seen == expected, $sformatf("%s: port %0d %s moved by %0d, expected %0d", label,
                                                port, COUNTER_NAMES[counter], seen, expected));
endfunction

// The six receive counters move exactly as given
function automatic void check_rx_counts(
    string label, int port, counters_t earlier, counters_t later, int unsigned good,
    int unsigned fcs, int unsigned gmii, int unsigned runt, int unsigned oversize);
  check_delta(label, port, earlier, later, CNT_RX_GOOD, good);
  check_delta(label, port, earlier, later, CNT_RX_FCS_ERR, fcs);
  check_delta(label, port, earlier, later, CNT_RX_GMII_ERR, gmii);
  check_delta(label, port, earlier, later, CNT_RX_RUNT, runt);
  check_delta(label, port, earlier, later, CNT_RX_OVERSIZE, oversize);
  check_delta(label, port, earlier, later, CNT_RX_OVERFLOW, 0);
endfunction

// FRAMES
function automatic rsp_frame data_frame(bit [47:0] dst, bit [47:0] src, int len);
  return rsp_frame::build(dst, src, TEST_TYPE, len);
endfunction

function automatic rsp_frame tagged_frame(bit [47:0] dst, bit [47:0] src, int len, bit [15:0] seq,
                                          bit [3:0] path = 4'h0);
  rsp_frame frame = rsp_frame::build(dst, src, TEST_TYPE, len - HSR_TAG_BYTES);
  frame.add_hsr_tag(path, seq);
  return frame;
endfunction

// Bytes of a tagged frame with its tag taken out, as the host sees it
function automatic bytes_t untagged(rsp_frame frame);
  bytes_t bytes = frame.data;
  int     at = frame.type_offset();
  if (frame.get16(at) == ETH_HSR) begin
    for (int i = 0; i < HSR_TAG_BYTES; i++) bytes.delete(at);
  end
  return bytes;
endfunction

// The host may get a frame shortened by tag removal padded back to 60 bytes
function automatic bit host_match(bytes_t seen, bytes_t expected);
  return seen == expected || (expected.size() < MIN_FRAME_BYTES && seen == padded(expected));
endfunction

function automatic bytes_t padded(bytes_t bytes);
  bytes_t result = bytes;
  while (result.size() < MIN_FRAME_BYTES) result.push_back(8'h00);
  return result;
endfunction

// Where two byte strings first differ, for failure messages
function automatic string diff_text(bytes_t seen, bytes_t expected);
  int    at = 0;
  string seen_byte;
  string expected_byte;
  while (at < seen.size() && at < expected.size() && seen[at] == expected[at]) at++;
  if (at == seen.size() && at == expected.size()) return "equal";
  seen_byte = at < seen.size() ? $sformatf("%02x", seen[at]) : "end";
  expected_byte = at < expected.size() ? $sformatf("%02x", expected[at]) : "end";
  return $sformatf("lengths %0d and %0d, first difference at byte %0d: %s against %s",
                   seen.size(), expected.size(), at, seen_byte, expected_byte);
endfunction

// Length and a stretch of random payload name a test frame
function automatic string frame_key(bytes_t bytes);
  string key = $sformatf("%0d:", bytes.size());
  for (int i = 12; i < bytes.size() && i < 40; i++) key = {key, $sformatf("%02x", bytes[i])};
  return key;
endfunction

function automatic string bytes_text(bytes_t bytes, int max_bytes = 20);
  string text = $sformatf("len %0d:", bytes.size());
  foreach (bytes[i]) begin
    if (i >= max_bytes) begin
      text = {text, " ..."};
      break;
    end
    text = {text, $sformatf(" %02x", bytes[i])};
  end
  return text;
endfunction

// Status beat of a frame from GMII port `port`
function automatic void check_status(string label, rsp_axis_packet packet, int port, bit cfg_set);
  bit [63:0] status = packet.status;
  rsp_tb_env::check(packet.has_status, $sformatf("%s: no status beat", label));
  if (!packet.has_status) return;
  rsp_tb_env::check(status[48] === 1'b1, $sformatf("%s: status rx_valid low", label));
  rsp_tb_env::check(status[51:49] == 3'(port), $sformatf("%s: status port %0d, expected %0d", label,
                                                         status[51:49], port));
  rsp_tb_env::check(status[55:52] == 4'h0, $sformatf("%s: status host_dest %0d", label,
                                                     status[55:52]));
  rsp_tb_env::check(status[59:56] == 4'h0 && status[61] == 1'b0 && status[63:62] == 2'b00,
                    $sformatf("%s: reserved status bits set (0x%016x)", label, status));
  rsp_tb_env::check(status[60] == cfg_set, $sformatf("%s: status cfg_set %0d, expected %0d", label,
                                                     status[60], cfg_set));
endfunction

// Waits until no line has been active and no frame has moved for `quiet` ns
task automatic wait_quiet(int node, realtime quiet = 4000, realtime max_ns = 400_000);
  realtime limit = $realtime + max_ns;
  realtime still_since = $realtime;
  int      last_total = -1;
  while ($realtime < limit) begin
    int total = rsp_tb_env::host_rx(node).settled_packets() +
        rsp_tb_env::host_tx(node).settled_queued();
    rsp_axis_source source = rsp_tb_env::host_tx(node);
    bit busy = source.vif.tvalid === 1'b1;
    for (int p = 0; p < NUM_GMII; p++) begin
      rsp_gmii_phy phy = rsp_tb_env::phy(node, p);
      total += phy.settled_received() + phy.settled_delivered() + phy.settled_queued();
      busy |= phy.vif.tx_en === 1'b1 || phy.vif.line_dv === 1'b1;
    end
    begin
      rsp_xgmii_phy xphy = rsp_tb_env::xphy(node);
      total += xphy.settled_received() + xphy.settled_delivered() + xphy.settled_queued();
      busy |= xphy.settled_sending() || xphy.active[0] || xphy.active[1];
    end
    if (total != last_total || busy) begin
      last_total  = total;
      still_since = $realtime;
    end else if ($realtime - still_since >= quiet) begin
      return;
    end
    #100ns;
  end
  rsp_tb_log::error($sformatf("n%0d: traffic did not settle in %0.0f ns", node, max_ns));
endtask

// Runs tshark on the pcap files of the run folder that have expectations beside them
task automatic check_pcaps();
  int status;
  for (int k = 0; k < rsp_tb_env::num_nodes; k++) begin
    for (int p = 0; p < NUM_GMII; p++) rsp_tb_env::phy(k, p).close_pcap();
    rsp_tb_env::xphy(k).close_pcap();
  end
  status = $system({"python3 dv/tests/check_pcap.py ", rsp_tb_env::run_dir});
  rsp_tb_env::check(status == 0, $sformatf("pcap check failed (exit %0d)", status));
endtask

// CI FORMS
// A long test takes its frame, round or trial count from a plusarg in its CI row, and uses the
// full count without one.
function automatic int test_count(string name, int full);
  int value;
  if (!$value$plusargs({name, "=%d"}, value)) return full;
  rsp_tb_env::note($sformatf("+%s=%0d, %0d in the full form", name, value, full));
  if (value >= 1) return value;
  rsp_tb_log::error($sformatf("+%s=%0d leaves nothing to check", name, value));
  return 1;
endfunction
