// CLOCK NETWORK
//
// API
//   model_clock_id(mac)                       clockIdentity of a sender (EUI-64 of its address)
//   model_make_announce(src, seq, dataset)    Announce as a grandmaster sends it
//   model_make_gen(announce, group, seq, gen) frame the generator must send, origin zero
//   model_make_gen_follow_up(group, seq, gen, origin)  Follow_Up of a two-step generator Sync
//   g = new(seed); g.next()                   Gaussian of unit spread on a fixed seed
//   gm = new(mac, epoch_ns, priority1)        grandmaster whose true time is the simulation
//                                             time plus epoch_ns
//   ring = new(hops, seed)                    transparent-clock hops between a grandmaster and
//   ring.transit_ns(n), ring.path_error_ns(h) a switch port, their delay and correction error
//   model_bmc_key(...), rsp_model_bmc         the port states of the best-master rules
//   bmc.in_use()                              grandmaster identity in use of the last decision

localparam int PTP_ANNOUNCE_BYTES = 64;
localparam bit [15:0] ETH_PTP = 16'h88F7;

function automatic bit [63:0] model_clock_id(bit [47:0] mac);
  return {mac[47:24], 16'hFFFE, mac[23:0]};
endfunction

// Dataset of a clock as its Announce carries it.
typedef struct {
  bit [7:0]  priority1;
  bit [7:0]  clock_class;
  bit [7:0]  clock_accuracy;
  bit [15:0] variance;
  bit [7:0]  priority2;
  bit [63:0] gm_identity;
  bit [15:0] steps_removed;
} model_dataset_t;

function automatic model_dataset_t model_dataset(bit [7:0] priority1, bit [63:0] identity,
                                                 bit [7:0] clock_class = 8'd248,
                                                 bit [15:0] steps_removed = 16'd0);
  model_dataset_t dataset;
  dataset.priority1 = priority1;
  dataset.clock_class = clock_class;
  dataset.clock_accuracy = 8'hFE;
  dataset.variance = 16'hFFFF;
  dataset.priority2 = 8'd128;
  dataset.gm_identity = identity;
  dataset.steps_removed = steps_removed;
  return dataset;
endfunction

// Announce of the layer 2 power profile from the clock whose address is src, port 1.
function automatic rsp_model_frame model_make_announce(
    bit [47:0] src, bit [15:0] seq_id, model_dataset_t dataset, bit [79:0] origin = '0,
    bit [7:0] domain = 8'd0);
  rsp_model_frame frame = model_make_sync(src, seq_id, 0, 1'b0, 16'h0, origin);
  int at = frame.ptp_offset();
  repeat (PTP_ANNOUNCE_BYTES - PTP_SYNC_BYTES) frame.data.push_back(8'h00);
  frame.data[at] = 8'h1B;  // transportSpecific 1, Announce
  frame.put16(at + 2, 16'(PTP_ANNOUNCE_BYTES));
  frame.data[at+4] = domain;
  frame.put16(at + 6, 16'h0008);
  frame.data[at+32] = 8'h05;
  frame.data[at+33] = 8'h01;
  frame.put16(at + 44, 16'd37);
  frame.data[at+47] = dataset.priority1;
  frame.data[at+48] = dataset.clock_class;
  frame.data[at+49] = dataset.clock_accuracy;
  frame.put16(at + 50, dataset.variance);
  frame.data[at+52] = dataset.priority2;
  for (int i = 0; i < 8; i++) frame.data[at+53+i] = dataset.gm_identity[63-8*i-:8];
  frame.put16(at + 61, dataset.steps_removed);
  frame.data[at+63] = 8'h20;  // GPS
  return frame;
endfunction

// Generator settings as software writes them.
typedef struct {
  bit [47:0]      dst_mac;
  bit [47:0]      src_mac;
  bit [3:0]       transport;
  bit [7:0]       sync_log;
  bit [7:0]       announce_log;
  bit [7:0]       domain;
  bit [15:0]      announce_flags;
  bit [15:0]      utc_offset;
  bit [7:0]       time_source;
  bit [63:0]      clock_id;
  model_dataset_t dataset;
  bit             two_step;        // GEN_CTRL.TWO_STEP
} model_gen_t;

// portNumber of each generator group: pair 0, pair 1, interlink 4, interlink 5
function automatic bit [15:0] model_gen_port_number(int group);
  return 16'(group + 1);
endfunction

// Frame the generator sends for a group, with origin and correction zero, before the tag or
// padding of the egress port.
function automatic rsp_model_frame model_make_gen(bit announce, int group, bit [15:0] seq_id,
                                                  model_gen_t gen);
  rsp_model_frame frame = model_make_frame(
      gen.dst_mac, gen.src_mac, ETH_HDR_BYTES, 1'b0, 16'h0, ETH_PTP
  );
  int at = ETH_HDR_BYTES;
  int length = announce ? PTP_ANNOUNCE_BYTES : PTP_SYNC_BYTES;
  repeat (length) frame.data.push_back(8'h00);
  frame.data[at]   = {gen.transport, announce ? 4'hB : 4'h0};
  frame.data[at+1] = 8'h02;
  frame.put16(at + 2, 16'(length));
  frame.data[at+4] = gen.domain;
  if (announce) frame.put16(at + 6, gen.announce_flags);
  else if (gen.two_step) frame.data[at+6] = 8'h02;
  for (int i = 0; i < 8; i++) frame.data[at+20+i] = gen.clock_id[63-8*i-:8];
  frame.put16(at + 28, model_gen_port_number(group));
  frame.put16(at + 30, seq_id);
  frame.data[at+32] = announce ? 8'h05 : 8'h00;
  frame.data[at+33] = announce ? gen.announce_log : gen.sync_log;
  if (announce) begin
    frame.put16(at + 44, gen.utc_offset);
    frame.data[at+47] = gen.dataset.priority1;
    frame.data[at+48] = gen.dataset.clock_class;
    frame.data[at+49] = gen.dataset.clock_accuracy;
    frame.put16(at + 50, gen.dataset.variance);
    frame.data[at+52] = gen.dataset.priority2;
    for (int i = 0; i < 8; i++) frame.data[at+53+i] = gen.clock_id[63-8*i-:8];
    frame.put16(at + 61, 16'd0);
    frame.data[at+63] = gen.time_source;
  end
  return frame;
endfunction

// Follow_Up of a two-step generator Sync, with zero correction, before the tag of the egress port.
function automatic rsp_model_frame model_make_gen_follow_up(int group, bit [15:0] seq_id,
                                                            model_gen_t gen, bit [79:0] origin);
  model_gen_t sync_gen = gen;
  rsp_model_frame frame;
  int at = ETH_HDR_BYTES;
  sync_gen.two_step = 1'b0;
  frame = model_make_gen(1'b0, group, seq_id, sync_gen);
  frame.data[at] = {gen.transport, 4'h8};
  frame.data[at+32] = 8'h02;
  for (int i = 0; i < 10; i++) frame.data[at+34+i] = origin[79-8*i-:8];
  return frame;
endfunction

function automatic void model_set_origin(rsp_model_frame frame, longint origin_ns);
  int at = frame.ptp_offset();
  bit [47:0] sec = 48'(origin_ns / 64'd1_000_000_000);
  bit [31:0] ns = 32'(origin_ns % 64'd1_000_000_000);
  for (int i = 0; i < 6; i++) frame.data[at+34+i] = sec[47-8*i-:8];
  for (int i = 0; i < 4; i++) frame.data[at+40+i] = ns[31-8*i-:8];
endfunction

// GAUSSIAN NOISE ON A FIXED SEED
//
// xorshift64* and Box-Muller, so the noise of a hop never depends on what else drew numbers.
class rsp_model_gauss;
  bit  [63:0] state;
  real        spare;
  bit         has_spare;

  function new(longint unsigned seed);
    state = 64'h9E37_79B9_7F4A_7C15 ^ (seed * 64'hBF58_476D_1CE4_E5B9);
    if (state == 0) state = 1;
    repeat (4) void'(next_bits());
  endfunction

  function bit [63:0] next_bits();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  // uniform in (0, 1)
  function real uniform();
    return (real'(next_bits() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function real next();
    real radius;
    real angle;
    if (has_spare) begin
      has_spare = 1'b0;
      return spare;
    end
    radius = $sqrt(-2.0 * $ln(uniform()));
    angle = 6.283185307179586 * uniform();
    spare = radius * $sin(angle);
    has_spare = 1'b1;
    return radius * $cos(angle);
  endfunction
endclass

// GRANDMASTER
//
// Its true time is the simulation time plus an epoch, so every Sync it sends at a whole
// nanosecond carries an exact originTimestamp.
class rsp_model_gm;
  bit             [47:0] mac;
  bit             [63:0] clock_id;
  longint                epoch_ns;
  model_dataset_t        dataset;
  bit             [15:0] sync_seq;
  bit             [15:0] announce_seq;
  bit             [15:0] hsr_seq;

  function new(bit [47:0] mac, longint epoch_ns, bit [7:0] priority1);
    this.mac = mac;
    this.clock_id = model_clock_id(mac);
    this.epoch_ns = epoch_ns;
    this.dataset = model_dataset(priority1, clock_id, 8'd6);
  endfunction

  function rsp_model_frame sync(realtime sent_at);
    longint origin = epoch_ns + longint'(sent_at / 1ns);
    rsp_model_frame frame = model_make_sync(mac, sync_seq, 0, 1'b0, 16'h0, '0);
    model_set_origin(frame, origin);
    sync_seq++;
    return frame;
  endfunction

  function rsp_model_frame announce(realtime sent_at);
    rsp_model_frame frame = model_make_announce(mac, announce_seq, dataset);
    model_set_origin(frame, epoch_ns + longint'(sent_at / 1ns));
    announce_seq++;
    return frame;
  endfunction
endclass

// TRANSPARENT-CLOCK HOPS
//
// Hop h of the ring adds its residence and the link delay of its ingress port to the
// correctionField, with an error drawn from its own Gaussian generator. The hops of one path
// are given by index, so two paths that share a hop share its noise stream.
class rsp_model_ring;
  rsp_model_gauss noise            [$];
  real            spread_ns;
  real            link_ns;
  real            residence_min_ns;
  real            residence_max_ns;
  rsp_model_gauss residence_draw;

  function new(int hops, longint unsigned seed, real spread_ns = 20.0, real link_ns = 100.0,
               real residence_min_ns = 2000.0, real residence_max_ns = 3000.0);
    for (int h = 0; h < hops; h++) begin
      rsp_model_gauss hop_noise = new(seed * 1000 + 64'(h) + 1);
      noise.push_back(hop_noise);
    end
    residence_draw = new(seed * 1000 + 999);
    this.spread_ns = spread_ns;
    this.link_ns = link_ns;
    this.residence_min_ns = residence_min_ns;
    this.residence_max_ns = residence_max_ns;
  endfunction

  // Time from the grandmaster's SFD to the SFD at the switch over a path of `count` hops.
  function real transit_ns(int count);
    real total = link_ns;
    repeat (count) begin
      total += link_ns + residence_min_ns +
          (residence_max_ns - residence_min_ns) * residence_draw.uniform();
    end
    return total;
  endfunction

  // Error the hops of a path add to the correctionField, in ns
  function real path_error_ns(int hops[$]);
    real total = 0.0;
    foreach (hops[i]) total += spread_ns * noise[hops[i]].next();
    return total;
  endfunction
endclass

// BEST MASTER
//
// The ranking key of the best-master rules: the six grandmaster fields, then stepsRemoved,
// sender portIdentity and receiving port, lowest best.
function automatic bit [210:0] model_bmc_key(model_dataset_t dataset, bit [79:0] sender, int port);
  return {
    dataset.priority1,
    dataset.clock_class,
    dataset.clock_accuracy,
    dataset.variance,
    dataset.priority2,
    dataset.gm_identity,
    dataset.steps_removed,
    sender,
    3'(port)
  };
endfunction

function automatic bit [111:0] model_gm_key(model_dataset_t dataset);
  return {
    dataset.priority1,
    dataset.clock_class,
    dataset.clock_accuracy,
    dataset.variance,
    dataset.priority2,
    dataset.gm_identity
  };
endfunction

// Qualified foreign masters heard on the ports of one node, and the states they lead to.
class rsp_model_bmc;
  model_dataset_t        own;
  bit             [ 5:0] ports;
  bit                    slave_only;
  model_dataset_t        heard       [6] [$];
  bit             [79:0] sender      [6] [$];
  int                    state       [6];
  bit             [63:0] gm_id;
  bit                    grandmaster;

  function void clear();
    foreach (heard[p]) begin
      heard[p].delete();
      sender[p].delete();
    end
  endfunction

  function void hear(int port, model_dataset_t dataset, bit [79:0] from);
    heard[port].push_back(dataset);
    sender[port].push_back(from);
  endfunction

  // States once the decision has been followed on every port
  function void decide();
    bit found = 1'b0;
    bit [210:0] best_key;
    int best_port;
    model_dataset_t best;
    for (int p = 0; p < 6; p++) begin
      if (!ports[p]) continue;
      for (int i = 0; i < heard[p].size(); i++) begin
        bit [210:0] key = model_bmc_key(heard[p][i], sender[p][i], p);
        if (!found || key < best_key) begin
          found = 1'b1;
          best_key = key;
          best_port = p;
          best = heard[p][i];
        end
      end
    end
    gm_id = '0;
    grandmaster = 1'b0;
    for (int p = 0; p < 6; p++) state[p] = ports[p] ? 1 : 0;
    if (found && model_gm_key(best) < model_gm_key(own)) begin
      int other = best_port ^ 1;
      gm_id = best.gm_identity;
      for (int p = 0; p < 6; p++) if (ports[p]) state[p] = 4;
      state[best_port] = 3;
      if (best_port < 4 && ports[other]) begin
        for (int i = 0; i < heard[other].size(); i++)
        if (heard[other][i].gm_identity == best.gm_identity) state[other] = 3;
      end
    end else if (!slave_only) begin
      for (int p = 0; p < 6; p++) if (ports[p]) state[p] = 2;
      grandmaster = ports != 0;
    end
  endfunction

  // Grandmaster identity in use for the states of the last decide(). Ports hold these states
  // through the holdoff until the next decision is taken, so a test calls decide() again only
  // once it expects the ports to follow. `own.gm_identity` stands for the node's clock identity,
  // so a test that commits a new one sets it there.
  function bit [63:0] in_use();
    if (grandmaster) return own.gm_identity;
    foreach (state[p]) if (state[p] == 3) return gm_id;
    return '0;
  endfunction
endclass
