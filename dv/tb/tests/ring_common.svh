// MODEL-CHECKED RUNS

rsp_model_pkg::rsp_model_board model_board;
rsp_model_pkg::rsp_model_probe model_probe;

localparam bit [47:0] RING_NODE_BASE = 48'h0015_4E00_0010;
localparam bit [47:0] RING_FOREIGN_BASE = 48'h0015_4E00_0100;  // nodes outside the test network
localparam bit [47:0] RING_NOBODY = 48'h0002_DEAD_0000;  // owned by no node
localparam bit [47:0] RING_GROUP = 48'h0115_4E00_0001;
localparam realtime RING_DRAIN = 20us;

function automatic bit [47:0] ring_node_addr(int node);
  return RING_NODE_BASE + 48'(node);
endfunction

// Port B of node k to port A of node k + 1 on both pairs, while the resets are still low.
task automatic ring_cable(int nodes, bit [NUM_GMII-1:0] ports = 6'b00_1111);
  for (int node = 0; node < nodes; node++) begin
    for (int port = 0; port < NUM_GMII; port++) begin
      rsp_gmii_phy phy = rsp_tb_env::phy(node, port);
      int peer = (port % 2 == 1) ? (node + 1) % nodes : (node + nodes - 1) % nodes;
      if (ports[port]) phy.set_link(1'b1, peer, port ^ 1);
    end
  end
endtask

// Every port in HSR node mode with the node's address, committed, and the model set alike.
task automatic ring_configure(int node, bit cut_through = 1'b1, bit ptp_to_host = 1'b0,
                              bit [NUM_PORTS-1:0] enable = 7'h7F);
  rsp_model_pkg::rsp_model_node model = model_board.nodes[node];
  bit [47:0] addr = ring_node_addr(node);
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit [31:0] ctrl = port_ctrl(MODE_HSR, cut_through);
    if (!enable[port]) ctrl &= ~CTRL_ENABLE;
    if (ptp_to_host) ctrl |= CTRL_PTP_TO_HOST;
    set_port(node, port, ctrl, addr);
    model.enable[port] = enable[port];
  end
  commit_ports(node, 7'h7F);
  for (int pair = 0; pair < NUM_PAIRS; pair++) begin
    model.mode[pair] = MODE_HSR;
    model.node_addr[pair] = addr;
    model.net_id[pair] = 3'd0;
    model.cut_through[pair] = cut_through;
  end
  model.ptp_to_host = ptp_to_host;
endtask

task automatic ring_set_link_delay(int node, int port, longint delay);
  rsp_tb_env::apb(node).write_ok(port_reg(port, REG_LINK_DELAY), 32'(delay));
  model_board.nodes[node].link_delay[port] = delay;
endtask

// Power up every node and configure it, with one model node per switch.
// +store_forward runs the same test with CUT_THROUGH clear on every port.
task automatic ring_start(int nodes, bit cut_through = 1'b1, bit ptp_to_host = 1'b0);
  if ($test$plusargs("store_forward")) cut_through = 1'b0;
  model_board = new();
  model_probe = new(model_board);
  for (int node = 0; node < nodes; node++) void'(model_board.add_node(ring_node_addr(node)));
  fork
    begin : power_up_all
      for (int node = 0; node < nodes; node++) begin
        automatic int index = node;
        fork
          rsp_tb_env::node(index).power_up();
        join_none
      end
      wait fork;
    end
  join
  for (int node = 0; node < nodes; node++) begin
    longint last_busy;
    longint first_done;
    wait_init_done(node, last_busy, first_done);
    ring_configure(node, cut_through, ptp_to_host);
  end
endtask

// A ring of four needs tb_top elaborated with four nodes.
function automatic bit ring_four_ready();
  if (rsp_tb_env::num_nodes >= 4) return 1'b1;
  rsp_tb_log::error($sformatf(
                    "%s needs tb_top with NUM_NODES=4, this build has %0d",
                    rsp_tb_log::test_name,
                    rsp_tb_env::num_nodes
                    ));
  return 1'b0;
endfunction

// FRAMES
function automatic rsp_model_pkg::rsp_model_frame ring_data_frame(bit [47:0] dst, bit [47:0] src,
                                                                  int length, bit vlan = 1'b0);
  return rsp_model_pkg::model_make_frame(dst, src, length, vlan, {3'($urandom), 1'b0, 12'd5},
                                         16'h88B5, $urandom);
endfunction

// Frame as another HSR node would put it on a ring port.
function automatic rsp_model_pkg::rsp_model_frame ring_tagged_frame(
    bit [47:0] dst, bit [47:0] src, bit [15:0] seq, int length, bit vlan = 1'b0, bit side = 1'b0);
  rsp_model_pkg::rsp_model_frame frame = ring_data_frame(dst, src, length - HSR_TAG_BYTES, vlan);
  frame.insert_hsr_tag({3'd0, side}, seq);
  return frame;
endfunction

function automatic void ring_host_gap(int node, int percent);
  rsp_axis_source source = rsp_tb_env::host_tx(node);
  source.gap_pct = percent;
endfunction

function automatic void ring_host_ready(int node, int percent);
  rsp_axis_sink sink = rsp_tb_env::host_rx(node);
  sink.ready_pct = percent;
endfunction

function automatic void ring_phy_send(int node, int port, rsp_model_pkg::rsp_model_frame frame,
                                      int gap = 12);
  rsp_frame line_frame = rsp_model_pkg::rsp_model_probe::to_tb(frame);
  line_frame.gap = gap;
  rsp_tb_env::port(node, port).send(line_frame);
endfunction

// Wait until every source is idle and no frame has moved anywhere in the network for a while.
// The counts are read as they stood before the time step, because a poll can fall on a clock
// edge at which a model changes them.
task automatic ring_drain(realtime quiet = RING_DRAIN, realtime limit = 20ms);
  realtime give_up = $realtime + limit;
  realtime still_since = $realtime;
  int last_moved = -1;
  while ($realtime < give_up) begin
    int moved = 0;
    int waiting = 0;
    for (int node = 0; node < rsp_tb_env::num_nodes; node++) begin
      rsp_axis_source source = rsp_tb_env::host_tx(node);
      moved += rsp_tb_env::host_rx(node).settled_packets() + source.settled_sent();
      waiting += source.settled_queued();
      for (int port = 0; port < NUM_GMII; port++) begin
        rsp_phy phy = rsp_tb_env::port(node, port);
        moved += phy.settled_received() + phy.settled_delivered();
        waiting += phy.settled_queued();
      end
    end
    if (moved != last_moved) begin
      last_moved  = moved;
      still_since = $realtime;
    end else if (waiting == 0 && $realtime - still_since >= quiet) begin
      return;
    end
    #200ns;
  end
  rsp_tb_log::error($sformatf("the network did not settle within %0.0f us", limit / 1us));
endtask

// Hand everything seen to the model and check it.
task automatic ring_check();
  model_probe.collect();
  model_board.check();
  model_probe.write_expectations(rsp_tb_env::run_dir);
  rsp_tb_env::note($sformatf(
                   "model: %0d frames matched, %0d link-local frames ignored, %0d errors",
                   model_board.matched_frames,
                   model_board.ignored_frames,
                   model_board.errors
                   ));
  check_pcaps();
endtask

task automatic ring_counter(int node, int port, int counter, output longint count);
  bit [31:0] value;
  rsp_tb_env::apb(node).read_ok(counter_reg(port, counter), value);
  count = longint'(value);
endtask

// Sum of one counter over a set of ports.
task automatic ring_counter_sum(int node, bit [NUM_PORTS-1:0] ports, int counter,
                                output longint sum);
  longint count;
  sum = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (!ports[port]) continue;
    ring_counter(node, port, counter, count);
    sum += count;
  end
endtask
