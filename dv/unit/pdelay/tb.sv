// Unit testbench of the peer delay unit.
`timescale 1ns / 1ps

module tb;
  import rsp_pkg::*;

  localparam int IntervalUs = 20;
  localparam longint IntervalCycles = IntervalUs * 400;
  localparam int Intervals = 90;
  localparam int FrameBytes = 68;
  localparam longint Wrap48 = 64'h1_0000_0000_0000;

  typedef byte unsigned bytes_t[$];

  // What the peer does in one exchange
  typedef enum {
    EX_ONE_STEP,
    EX_TWO_STEP,
    EX_T1_LATE,     // t1 reported after the response
    EX_DUPLICATE,   // a second response, from another responder, follows the first
    EX_ID_CHANGE,   // the node's clock identity changes during the exchange
    EX_FU_OTHER,    // a follow-up from another responder comes first
    EX_EDGE,        // sample at the ends of its range
    EX_NO_RESP,
    EX_WRONG_SEQ,
    EX_WRONG_ID,
    EX_LATE,        // response after the next request
    EX_NO_FU,       // two-step without its follow-up, or with a wrong one
    EX_NO_T1,
    EX_RX_RESET,
    EX_RX_RESET_DONE,  // receive reset after the response is complete, before the tick
    EX_RANGE,       // sample outside ±32,768 ns
    EX_SECONDS,     // two-step turnaround of two seconds or negative
    EX_TURN_WIDE    // turnaround beyond 48 bits signed
  } ex_kind_e;

  // Directed exchanges on one port, in which a refused sample, a receive reset, a second
  // Pdelay_Resp, a late result and the tick come in a chosen order
  typedef enum {
    D_GOOD,                  // a good sample
    D_REFUSE,                // a refused sample
    D_REFUSE_RESET,          // refused sample, then a receive reset
    D_REFUSE_WITH_RESET,     // receive reset from the cycle the refused result comes back
    D_REFUSE_DUP_RESET,      // refused sample, a second Pdelay_Resp, then a receive reset
    D_RESET_REFUSE,          // receive reset while the refused sample is in the pipeline
    D_REFUSE_AT_TICK,        // refused result in the tick cycle
    D_REFUSE_AT_TICK_RESET,  // the same, with a receive reset from the tick into the next exchange
    D_RESET_LATE,            // receive reset before the tick, good result after it
    D_LATE_REFUSE_RESET,     // refused result after the tick, then a reset in the next exchange
    D_RESET_LATE_REFUSE,     // reset in the next exchange, then the refused result after the tick
    D_RESET_LATE_GOOD,       // reset in the next exchange, then the good result after the tick
    D_REFUSE_TOGGLE_RESET,   // refused sample, ENABLE cleared and set again, then a reset
    D_LOST                   // a reset that the case before put here comes ahead of the response
  } dcase_e;

  typedef struct {
    ex_kind_e    kind;
    string       name;        // the directed case, or the kind
    logic [15:0] seq;
    bit          good;
    bit          aborted;     // ENABLE cleared during the exchange
    bit          refused_first;  // response and refused result came before ENABLE was cleared
    longint      plan_wb;     // cycle of the directed sample's pipeline result, or -1
    bit          refused;     // the directed sample is out of range
    int          sample;
    int          shift;
    int          limit;
    bit          counts_resp;
    bit          two_step;
  } exchange_t;

  typedef struct {
    longint   due;
    ptp_rec_t rec;
  } sched_rec_t;

  typedef struct {
    longint      due;
    logic [47:0] t1;
  } sched_t1_t;

  typedef struct {
    logic [15:0] seq;
    logic [7:0]  domain;
    logic [63:0] corr;
    logic [79:0] req_id;
    logic [47:0] t2;
  } answer_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = !clk;

  // DUT
  rsp_ptp_if ptp[NUM_PORTS] ();
  rsp_ts_if req_ts[NUM_GMII] ();
  rsp_stream_if gen ();
  rsp_ts_if gen_ts ();

  logic        [NUM_PORTS-1:0] ptp_ready;
  logic        [NUM_PORTS-1:0] other_ready = '1;  // the other PTP units' part of ready
  logic        [NUM_PORTS-1:0] rec_valid = '0;
  ptp_rec_t    [NUM_PORTS-1:0] rec_data = '0;
  logic        [ NUM_GMII-1:0] t1_valid = '0;
  logic        [ NUM_GMII-1:0][47:0] t1_value = '0;
  cfg_port_t                   active     [NUM_GMII];
  logic        [         63:0] clock_id;
  pdelay_cfg_t                 pcfg;
  logic        [ NUM_GMII-1:0] rx_in_reset = '0;
  pdelay_sts_t                 psts;
  logic                        gen_ready = 1'b0;
  logic        [          3:0] gen_dest;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ptp
    assign ptp[p].valid = rec_valid[p];
    assign ptp[p].rec   = rec_data[p];
    assign ptp[p].ready = ptp_ready[p] && other_ready[p];
  end

  for (genvar p = 0; p < NUM_GMII; p++) begin : g_ts
    assign req_ts[p].valid  = t1_valid[p];
    assign req_ts[p].ts.res = {16'hA5A5, t1_value[p]};  // upper bits must be ignored
    assign req_ts[p].ts.ptp = '0;
  end

  assign gen.ready = gen_ready;

  rsp_pdelay u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ptp_i      (ptp),
      .ptp_ready  (ptp_ready),
      .req_ts_i   (req_ts),
      .gen_o      (gen),
      .gen_dest   (gen_dest),
      .gen_ts_o   (gen_ts),
      .active     (active),
      .clock_id   (clock_id),
      .pcfg       (pcfg),
      .rx_in_reset(rx_in_reset),
      .psts       (psts)
  );


  // CHECKING
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 30) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // FRAME LAYOUT OF IEEE 1588 PEER DELAY MESSAGES
  function automatic bytes_t be(input logic [79:0] value, input int bytes);
    bytes_t out;
    for (int i = bytes - 1; i >= 0; i--) out.push_back(value[8*i+:8]);
    return out;
  endfunction

  function automatic bytes_t expected_frame(input bit resp, input int port,
                                            input logic [47:0] addr, input logic [63:0] clock,
                                            input logic [15:0] seq,
                                            input logic [7:0] domain, input logic [63:0] corr,
                                            input logic [79:0] req_id);
    bytes_t f;
    f = {be(48'h0180_C200_000E, 6), be(addr, 6), be(16'h88F7, 2)};
    f.push_back(resp ? 8'h03 : 8'h02);       // transportSpecific 0, messageType
    f.push_back(8'h02);                      // versionPTP 2
    f = {f, be(16'd54, 2)};                  // messageLength
    f.push_back(resp ? domain : 8'h00);      // domainNumber
    f.push_back(8'h00);
    f = {f, be(16'h0000, 2)};                // flagField, twoStepFlag clear
    f = {f, be(resp ? corr : 64'h0, 8)};     // correctionField
    f = {f, be(32'h0, 4)};
    f = {f, be(clock, 8)};                   // clockIdentity
    f = {f, be(16'(port + 1), 2)};           // portNumber
    f = {f, be(seq, 2)};                     // sequenceId
    f.push_back(8'h05);                      // controlField
    f.push_back(8'h7F);                      // logMessageInterval
    f = {f, be(80'h0, 10)};                  // originTimestamp, requestReceiptTimestamp
    f = {f, be(resp ? req_id : 80'h0, 10)};  // reserved, requestingPortIdentity
    return f;
  endfunction

  // Identity a request must carry: the node's identity at the tick that started its exchange.
  // The tick is taken from the unit, whose request times are checked on their own.
  logic [63:0] tick_clock;

  always @(posedge clk) if (u_dut.tick) tick_clock = clock_id;

  function automatic logic [79:0] identity(input logic [63:0] clock, input int port);
    return {clock, 16'(port + 1)};
  endfunction

  // STIMULUS QUEUES
  longint     cycle = 0;
  sched_rec_t rec_q       [NUM_PORTS][$];
  sched_t1_t  t1_q        [NUM_GMII][$];
  longint     reset_from  [NUM_GMII];
  longint     reset_until [NUM_GMII];
  bit         reset_armed [NUM_GMII];  // reset once the record below is taken
  logic [3:0] reset_msg   [NUM_GMII];
  logic [15:0] reset_seq  [NUM_GMII];

  // Directed exchanges run on one port. A transmit time given in cycle c makes t1 valid,
  // the sample is issued in cycle c + 1 and its pipeline result comes back CalcLatency
  // cycles after that; the unit acts on the inputs of a cycle in that cycle.
  localparam int CalcLatency = 8;
  localparam int DirPort = 2;
  bit directed = 0;
  dcase_e dir_q[NUM_GMII][$];
  longint last_tick = 0;  // cycle of the unit's last tick
  bit wb_ok_at[longint];  // pipeline results of DirPort, by cycle
  longint toggle_from[NUM_GMII];  // ENABLE cleared in this cycle
  longint toggle_until[NUM_GMII];  // and set again in this one

  always @(posedge clk) begin
    if (u_dut.tick) last_tick = cycle;
    if (u_dut.wb_valid && u_dut.wb_port == port_t'(DirPort)) wb_ok_at[cycle] = u_dut.wb_ok;
  end

  function automatic void schedule_rec(input int port, input longint due, input ptp_rec_t rec);
    sched_rec_t item;
    int at;
    item.due = due;
    item.rec = rec;
    at = rec_q[port].size();
    while (at > 0 && rec_q[port][at-1].due > due) at--;
    rec_q[port].insert(at, item);
  endfunction

  function automatic void schedule_t1(input int port, input longint due, input logic [47:0] t1);
    sched_t1_t item;
    int at;
    item.due = due;
    item.t1 = t1;
    at = t1_q[port].size();
    while (at > 0 && t1_q[port][at-1].due > due) at--;
    t1_q[port].insert(at, item);
  endfunction

  function automatic ptp_rec_t base_rec(input int port, input logic [3:0] msg);
    ptp_rec_t r;
    r = '0;
    r.port = port_t'(port);
    r.handle = handle_t'($urandom);
    r.msg_type = msg;
    r.src_port_id = {$urandom, $urandom, 16'($urandom)};
    r.rx_ts.res = {$urandom, $urandom};
    r.rx_ts.ptp = {16'($urandom), $urandom, $urandom};
    return r;
  endfunction

  // REFERENCE MODEL
  // The link delay of a port follows its exchanges in order, so each is
  // applied when the port's next request shows that the exchange is over.
  bit          m_valid       [NUM_GMII];
  int          m_filt        [NUM_GMII];
  int          m_sample      [NUM_GMII];
  int          m_miss_run    [NUM_GMII];
  int unsigned m_req_sent    [NUM_GMII];
  int unsigned m_resp_rcvd   [NUM_GMII];
  int unsigned m_missed      [NUM_GMII];
  int unsigned m_two_step    [NUM_GMII];
  int unsigned m_resp_sent   [NUM_GMII];
  int unsigned m_multi       [NUM_GMII];
  logic [63:0] ex_clock      [NUM_GMII];  // identity the exchange's request carried
  longint      id_change_due [NUM_GMII];
  int          id_changes = 0;
  longint      last_resp_eof [NUM_GMII];
  logic [15:0] m_seq         [NUM_GMII];
  bit          ex_open       [NUM_GMII];
  exchange_t   ex_cur        [NUM_GMII];
  exchange_t   ex_closed     [NUM_GMII];
  answer_t     answers       [NUM_GMII][$];
  bit          answer_wait   [NUM_GMII];
  int          kind_seen     [ex_kind_e];
  int          good_seen = 0;
  int          dir_exchanges = 0;
  int          invalid_seen = 0;

  function automatic void close_exchange(input int port);
    exchange_t ex;
    if (!ex_open[port]) return;
    ex = ex_cur[port];
    ex_open[port] = 0;
    ex_closed[port] = ex;
    if (ex.aborted) begin
      if (ex.refused_first) begin
        m_resp_rcvd[port]++;
        m_missed[port]++;
      end
      return;
    end
    if (ex.counts_resp) m_resp_rcvd[port]++;
    if (ex.kind == EX_DUPLICATE) m_multi[port]++;
    if (ex.counts_resp && ex.two_step) m_two_step[port]++;
    if (ex.good) begin
      longint diff;
      if (m_valid[port]) begin
        diff = longint'(ex.sample) - longint'(m_filt[port]);
        m_filt[port] = int'(longint'(m_filt[port]) + (diff >>> ex.shift));
      end else begin
        m_filt[port] = ex.sample;
      end
      m_sample[port] = ex.sample;
      m_valid[port] = 1;
      m_miss_run[port] = 0;
      good_seen++;
    end else begin
      m_missed[port]++;
      if (m_miss_run[port] < 255) m_miss_run[port]++;
      if (m_miss_run[port] >= ((ex.limit == 0) ? 1 : ex.limit)) begin
        if (m_valid[port]) invalid_seen++;
        m_valid[port] = 0;
      end
    end
  endfunction

  task automatic compare_port(input int port, input string when);
    pdelay_port_sts_t s;
    s = psts.port[port];
    check(psts.valid[port] == m_valid[port],
          $sformatf("%s port %0d valid %0d, model %0d", when, port, psts.valid[port],
                    m_valid[port]));
    check(s.delay == m_filt[port],
          $sformatf("%s port %0d link delay %0d, model %0d", when, port, $signed(s.delay),
                    m_filt[port]));
    check(s.sample == m_sample[port],
          $sformatf("%s port %0d sample %0d, model %0d", when, port, $signed(s.sample),
                    m_sample[port]));
    check(s.req_sent == m_req_sent[port],
          $sformatf("%s port %0d requests sent %0d, model %0d", when, port, s.req_sent,
                    m_req_sent[port]));
    check(s.resp_rcvd == m_resp_rcvd[port],
          $sformatf("%s port %0d responses %0d, model %0d", when, port, s.resp_rcvd,
                    m_resp_rcvd[port]));
    check(s.resp_missed == m_missed[port],
          $sformatf("%s port %0d missed %0d, model %0d", when, port, s.resp_missed,
                    m_missed[port]));
    check(s.two_step == m_two_step[port],
          $sformatf("%s port %0d two-step %0d, model %0d", when, port, s.two_step,
                    m_two_step[port]));
    check(s.multi_resp == m_multi[port],
          $sformatf("%s port %0d second responses %0d, model %0d", when, port, s.multi_resp,
                    m_multi[port]));
    if (cycle - last_resp_eof[port] > 3) begin
      check(s.resp_sent == m_resp_sent[port],
            $sformatf("%s port %0d answers sent %0d, model %0d", when, port, s.resp_sent,
                      m_resp_sent[port]));
    end
  endtask

  // PEER MODEL
  // Started at the end of each request frame. It draws what the peer does,
  // schedules the records and the transmit time, and notes the outcome.
  int fault_percent = 30;
  int two_step_percent = 40;
  int toggle_percent = 0;
  int cur_shift;
  int cur_limit;

  function automatic ex_kind_e draw_kind();
    if ($urandom_range(99) >= fault_percent) begin
      case ($urandom_range(11))
        0: return EX_T1_LATE;
        1: return EX_DUPLICATE;
        2: return EX_EDGE;
        3: return EX_ID_CHANGE;
        4: return EX_FU_OTHER;
        default: return ($urandom_range(99) < two_step_percent) ? EX_TWO_STEP : EX_ONE_STEP;
      endcase
    end
    case ($urandom_range(10))
      0: return EX_NO_RESP;
      1: return EX_WRONG_SEQ;
      2: return EX_WRONG_ID;
      3: return EX_LATE;
      4: return EX_NO_FU;
      5: return EX_NO_T1;
      6: return EX_RX_RESET;
      7: return EX_RANGE;
      8: return EX_SECONDS;
      9: return EX_RX_RESET_DONE;
      default: return EX_TURN_WIDE;
    endcase
  endfunction

  function automatic longint rand_signed(input longint low, input longint high);
    longint span;
    span = high - low + 1;
    return low + longint'({$urandom, $urandom} % span);
  endfunction

  function automatic void start_exchange(input int port, input logic [15:0] seq);
    exchange_t ex;
    ex_kind_e kind;
    logic [47:0] t1;
    logic [47:0] t4;
    longint twice;  // (t4 - t1) - turnaround, ns x 2^16
    longint turn;
    logic [63:0] corr_resp;
    logic [63:0] corr_fu;
    ptp_time_t t2;
    ptp_time_t t3;
    longint t1_due;
    longint resp_due;
    longint fu_due;
    bit two;
    bit sends_fu;
    ptp_rec_t r;
    int flip;

    if (dir_q[port].size() != 0) begin
      start_directed(port, seq, dir_q[port].pop_front());
      return;
    end
    kind = draw_kind();
    kind_seen[kind]++;
    ex = '{kind: kind, name: kind.name(), seq: seq, good: 0, aborted: 0, refused_first: 0,
           plan_wb: -1, refused: 0, sample: 0, shift: cur_shift, limit: cur_limit,
           counts_resp: 0, two_step: 0};

    // Times: t1 anywhere, sometimes just below the 48-bit wrap
    t1 = ($urandom_range(9) == 0) ? 48'(Wrap48 - longint'($urandom_range(1 << 24))) :
        {$urandom, 16'($urandom)};
    twice = rand_signed(-(64'sd1 << 20), 64'sd1 << 28);  // about -16 ns to 4,096 ns, doubled
    if (kind == EX_EDGE) begin
      case ($urandom_range(3))
        0: twice = 64'sd4294967295;
        1: twice = -64'sd4294967296;
        2: twice = -64'sd4294967295;
        default: twice = 64'sd4294967294;
      endcase
    end
    if (kind == EX_RANGE) begin
      twice = $urandom_range(1) ? (64'sd4294967296 + rand_signed(0, 1 << 30)) :
          (-64'sd4294967297 - rand_signed(0, 1 << 30));
    end

    two = (kind == EX_TWO_STEP) || (kind == EX_NO_FU) || (kind == EX_SECONDS) ||
        (kind == EX_FU_OTHER) || ((kind == EX_EDGE || kind == EX_DUPLICATE || kind == EX_T1_LATE ||
                                   kind == EX_ID_CHANGE || kind == EX_RX_RESET_DONE) &&
                                  $urandom_range(1));
    corr_fu = '0;
    t2 = '0;
    t3 = '0;
    if (two) begin
      longint ns_turn;
      int sec_step;
      corr_resp = 64'(rand_signed(-(64'sd1 << 30), 64'sd1 << 30));
      corr_fu = 64'(rand_signed(-(64'sd1 << 30), 64'sd1 << 30));
      t2.sec = ($urandom_range(3) == 0) ? {16'($urandom), 32'hFFFF_FFFF} :
          {16'($urandom), $urandom};
      t2.ns = $urandom_range(999_999_999);
      ns_turn = $urandom_range(2) == 0 ? longint'($urandom_range(999_999_999)) :
          longint'($urandom_range(100_000));
      sec_step = (longint'(t2.ns) + ns_turn >= 1_000_000_000) ? 1 : 0;
      t3.sec = t2.sec + 48'(sec_step);
      t3.ns = 32'(longint'(t2.ns) + ns_turn - (sec_step ? 1_000_000_000 : 0));
      if (kind == EX_SECONDS) begin
        if ($urandom_range(1)) t3.sec = t2.sec + 48'(2 + $urandom_range(3));
        else t3.sec = t2.sec - 48'd1;
      end
      turn = (longint'(t3.sec - t2.sec) * 1_000_000_000 + longint'(t3.ns) - longint'(t2.ns)) *
          65536 + longint'($signed(corr_resp)) + longint'($signed(corr_fu));
    end else begin
      corr_resp = 64'(rand_signed(0, 64'sd1 << 40));
      if ($urandom_range(4) == 0) corr_resp = 64'(rand_signed(-(64'sd1 << 20), 0));
      if (kind == EX_TURN_WIDE) begin
        corr_resp = $urandom_range(1) ? 64'((64'sd1 <<< 47) + rand_signed(0, 1 << 30)) :
            64'(-(64'sd1 <<< 47) - 1 - rand_signed(0, 1 << 30));
      end
      turn = longint'($signed(corr_resp));
    end
    t4 = 48'(longint'(t1) + twice + turn);

    ex.two_step = two;
    ex.good = kind inside {EX_ONE_STEP, EX_TWO_STEP, EX_T1_LATE, EX_EDGE, EX_ID_CHANGE} ||
        (kind == EX_FU_OTHER && $urandom_range(1));
    ex.counts_resp = kind inside {EX_ONE_STEP, EX_TWO_STEP, EX_T1_LATE, EX_DUPLICATE, EX_EDGE,
                                  EX_NO_FU, EX_NO_T1, EX_RANGE, EX_SECONDS, EX_TURN_WIDE,
                                  EX_ID_CHANGE, EX_FU_OTHER, EX_RX_RESET_DONE};
    ex.sample = int'(twice >>> 1);

    // Schedule
    resp_due = cycle + $urandom_range(100, int'(IntervalCycles * 2 / 5));
    fu_due = resp_due + $urandom_range(5, 400);
    t1_due = cycle + $urandom_range(3, 200);
    if (kind == EX_T1_LATE) t1_due = (two ? fu_due : resp_due) + $urandom_range(1, 300);
    if (kind != EX_NO_T1) schedule_t1(port, t1_due, t1);

    r = base_rec(port, PTP_PDELAY_RESP);
    r.seq_id = seq;
    r.req_port_id = identity(ex_clock[port], port);
    r.two_step = two;
    r.correction = corr_resp;
    r.timestamp = two ? 80'(t2) : 80'($urandom);  // requestReceiptTimestamp is zero in one-step
    if (!two) r.timestamp = '0;
    r.rx_ts.res[47:0] = t4;
    if (kind == EX_WRONG_SEQ) r.seq_id = seq + 16'($urandom_range(1, 65535));
    // Random bit indices are drawn into a variable first, because a compound assignment can
    // evaluate its index twice and then copy one bit onto another instead of flipping it.
    if (kind == EX_WRONG_ID) begin
      flip = $urandom_range(79);
      r.req_port_id[flip] ^= 1'b1;
    end
    if (kind == EX_RX_RESET) begin
      reset_from[port] = cycle + $urandom_range(5, 60);
      reset_until[port] = reset_from[port] + $urandom_range(1, 20);
      resp_due = reset_until[port] + $urandom_range(2, 200);
      fu_due = resp_due + 10;
    end
    // The reset comes when the last record of the response has been taken, a few cycles later
    // while the sample may still be in the pipeline, or much later while it waits for the tick.
    if (kind == EX_RX_RESET_DONE) begin
      reset_armed[port] = 1;
      reset_msg[port] = two ? PTP_PDELAY_RESP_FU : PTP_PDELAY_RESP;
      reset_seq[port] = seq;
    end
    if (kind != EX_NO_RESP && kind != EX_LATE) schedule_rec(port, resp_due, r);
    if (kind == EX_ID_CHANGE) id_change_due[port] = cycle + $urandom_range(1, resp_due - cycle);
    sends_fu = two && (kind != EX_NO_FU || $urandom_range(1));
    if (sends_fu) begin
      ptp_rec_t f;
      f = base_rec(port, PTP_PDELAY_RESP_FU);
      f.src_port_id = r.src_port_id;
      f.seq_id = (kind == EX_NO_FU) ? seq - 16'd1 : seq;
      f.req_port_id = identity(ex_clock[port], port);
      f.correction = corr_fu;
      f.timestamp = 80'(t3);
      if (kind == EX_FU_OTHER) begin
        ptp_rec_t other;
        other = f;
        flip = $urandom_range(79);
        other.src_port_id[flip] ^= 1'b1;
        other.correction = corr_fu + 64'd65536;
        schedule_rec(port, fu_due, other);
        if (ex.good) schedule_rec(port, fu_due + $urandom_range(1, 100), f);
      end else begin
        schedule_rec(port, fu_due, f);
      end
    end
    if (kind == EX_DUPLICATE) begin
      r = base_rec(port, PTP_PDELAY_RESP);
      r.seq_id = seq;
      r.req_port_id = identity(ex_clock[port], port);
      r.correction = corr_resp + 64'd65536;
      r.rx_ts.res[47:0] = t4;
      schedule_rec(port, (sends_fu ? fu_due : resp_due) + $urandom_range(1, 100), r);
    end

    ex_cur[port] = ex;
    ex_open[port] = 1;
  endfunction

  // A late response goes out once the next request is on its way.
  function automatic void send_late(input int port, input exchange_t ex);
    ptp_rec_t r;
    r = base_rec(port, PTP_PDELAY_RESP);
    r.seq_id = ex.seq;
    r.req_port_id = identity(ex_clock[port], port);
    r.correction = 64'd1000;
    schedule_rec(port, cycle + $urandom_range(1, 40), r);
  endfunction

  // A directed exchange: a one-step response 100 cycles after the request, t1 timed so that
  // the sample is issued early or just before the next tick, and the receive reset, the second
  // response or the ENABLE toggle timed from that.
  function automatic void start_directed(input int port, input logic [15:0] seq, input dcase_e dc);
    exchange_t ex;
    logic [47:0] t1;
    longint twice;
    logic [63:0] corr;
    longint next_tick;
    longint issue_at;
    longint resp_due;
    longint reset_at;
    ptp_rec_t r;

    next_tick = last_tick + IntervalCycles;
    ex = '{
        kind: EX_ONE_STEP,
        name: dc.name(),
        seq: seq,
        good: 0,
        aborted: 0,
        refused_first: 0,
        plan_wb: -1,
        refused: 0,
        sample : 0,
        shift: cur_shift,
        limit: cur_limit,
        counts_resp: 1,
        two_step: 0
    };
    ex.refused = !(dc inside {D_GOOD, D_RESET_LATE, D_RESET_LATE_GOOD, D_LOST});
    // A reset in the next exchange leaves this one good.
    ex.good = dc inside {D_GOOD, D_RESET_LATE_GOOD};
    // A response after the reset is not taken.
    ex.counts_resp = (dc != D_LOST);
    if (dc == D_REFUSE_DUP_RESET) ex.kind = EX_DUPLICATE;

    t1 = {$urandom, 16'($urandom)};
    if (ex.refused) begin
      twice = $urandom_range(1) ? (64'sd4294967296 + rand_signed(0, 1 << 30)) :
          (-64'sd4294967297 - rand_signed(0, 1 << 30));
    end else begin
      twice = rand_signed(-(64'sd1 << 20), 64'sd1 << 28);
    end
    corr = 64'(rand_signed(0, 64'sd1 << 40));
    ex.sample = int'(twice >>> 1);

    resp_due = cycle + 100;
    if (dc == D_LOST && resp_due < reset_until[port] + 50) resp_due = reset_until[port] + 50;
    case (dc)
      D_REFUSE_AT_TICK, D_REFUSE_AT_TICK_RESET: issue_at = next_tick - CalcLatency;
      D_RESET_LATE, D_LATE_REFUSE_RESET, D_RESET_LATE_REFUSE, D_RESET_LATE_GOOD:
      issue_at = next_tick - 3;
      default: issue_at = cycle + 400;
    endcase
    schedule_t1(port, issue_at - 1, t1);
    if (dc != D_LOST) ex.plan_wb = issue_at + CalcLatency;

    r = base_rec(port, PTP_PDELAY_RESP);
    r.seq_id = seq;
    r.req_port_id = identity(ex_clock[port], port);
    r.correction = corr;
    r.rx_ts.res[47:0] = 48'(longint'(t1) + twice + longint'(corr));
    schedule_rec(port, resp_due, r);
    if (dc == D_REFUSE_DUP_RESET) begin
      r.src_port_id = ~r.src_port_id;
      r.correction  = corr + 64'd65536;
      schedule_rec(port, ex.plan_wb + 20, r);
    end

    case (dc)
      D_REFUSE_RESET: reset_at = ex.plan_wb + 1000;
      D_REFUSE_WITH_RESET: reset_at = ex.plan_wb;
      D_REFUSE_DUP_RESET: reset_at = ex.plan_wb + 600;
      D_RESET_REFUSE: reset_at = issue_at + 3;
      D_REFUSE_AT_TICK_RESET: reset_at = next_tick;
      D_RESET_LATE: reset_at = next_tick - 2;
      D_LATE_REFUSE_RESET: reset_at = next_tick + 100;
      D_RESET_LATE_REFUSE, D_RESET_LATE_GOOD: reset_at = next_tick + 1;
      D_REFUSE_TOGGLE_RESET: reset_at = ex.plan_wb + 200;
      default: reset_at = -1;
    endcase
    if (reset_at >= 0) begin
      reset_from[port]  = reset_at;
      reset_until[port] = reset_at + ((dc == D_RESET_LATE) ? 2 : 8);
    end
    if (dc == D_REFUSE_TOGGLE_RESET) begin
      toggle_from[port]  = ex.plan_wb + 50;
      toggle_until[port] = ex.plan_wb + 60;
      ex.refused_first   = 1;
    end

    ex_cur[port]  = ex;
    ex_open[port] = 1;
  endfunction

  // PEER REQUESTS
  int answer_percent_x10 = 3;  // chance per port and cycle, in tenths of a percent

  function automatic void maybe_request(input int port);
    ptp_rec_t r;
    answer_t a;
    if (answer_wait[port] || rec_q[port].size() > 4) return;
    if ($urandom_range(999) >= answer_percent_x10) return;
    r = base_rec(port, PTP_PDELAY_REQ);
    r.seq_id = 16'($urandom);
    r.domain = ($urandom_range(3) == 0) ? 8'($urandom) : 8'h00;
    r.correction = {$urandom, $urandom};
    r.timestamp = {$urandom, $urandom, 16'($urandom)};
    a = '{seq: r.seq_id, domain: r.domain, corr: r.correction, req_id: r.src_port_id,
          t2: r.rx_ts.res[47:0]};
    // The answer is expected only when the request is taken on an enabled port.
    schedule_rec(port, cycle, r);
    answers[port].push_back(a);
    answer_wait[port] = 1;
  endfunction

  // GENERATED FRAMES
  bytes_t frame_bytes;
  int     frame_words = 0;
  int     frame_port;
  bit     frame_resp;
  bit     frame_ts_valid;
  logic [63:0] frame_ts_res;
  int     req_frames = 0;
  int     resp_frames = 0;
  bit     port_has_req [NUM_GMII];

  task automatic frame_word_taken();
    word_t w;
    int n;
    w = gen.word;
    if (frame_words == 0) begin
      check(w.sof, "first word has sof");
      frame_bytes.delete();
      frame_port = int'(gen_dest) - 8;
      frame_ts_valid = gen_ts.valid;
      frame_ts_res = gen_ts.ts.res;
      check(gen_dest >= 8 && gen_dest <= 13, $sformatf("gen_dest %0d names a GMII port", gen_dest));
    end else begin
      check(!w.sof, "sof only on the first word");
      check(int'(gen_dest) - 8 == frame_port, "gen_dest stable during the frame");
    end
    check(!w.meta && !w.err, "no metadata word, no error");
    check(gen.act == '0, "no egress action");
    n = w.eof ? ((w.last_bytes == 0) ? 8 : int'(w.last_bytes)) : 8;
    for (int b = 0; b < n; b++) frame_bytes.push_back(w.data[8*b+:8]);
    frame_words++;

    // The message type is known with the second word, which is when a
    // request shows that the port's previous exchange is over.
    if (frame_words == 2) begin
      frame_resp = frame_bytes[14] == 8'h03;
      if (!frame_resp && frame_port >= 0 && frame_port < NUM_GMII) begin
        if (frame_port == 0) begin
          // parameters change only at the start of an interval
          if ($urandom_range(5) == 0) begin
            cur_shift = $urandom_range(7);
            pcfg.shift = 3'(cur_shift);
          end
          if ($urandom_range(5) == 0) begin
            cur_limit = $urandom_range(4);
            pcfg.lost_limit = 8'(cur_limit);
          end
        end
        if (ex_open[frame_port] && ex_cur[frame_port].kind == EX_LATE) begin
          send_late(frame_port, ex_cur[frame_port]);
        end
        close_exchange(frame_port);
        // Directed exchanges are compared later, once a late result is back.
        if (!directed) compare_port(frame_port, "at request");
      end
    end

    if (w.eof) begin
      check(frame_words == 9, $sformatf("frame of %0d words", frame_words));
      check(frame_bytes.size() == FrameBytes, $sformatf("frame of %0d bytes", frame_bytes.size()));
      frame_words = 0;
      if (frame_port < 0 || frame_port >= NUM_GMII) return;
      if (!frame_resp) begin
        bytes_t want;
        req_frames++;
        check(active[frame_port].enable && pcfg.enable[frame_port],
              $sformatf("request on port %0d only when enabled", frame_port));
        check(!frame_ts_valid, "no supplied time with a request");
        ex_clock[frame_port] = tick_clock;
        want = expected_frame(0, frame_port, active[frame_port].node_addr, ex_clock[frame_port],
                              m_seq[frame_port], 8'h00, 64'h0, 80'h0);
        check(frame_bytes == want, $sformatf("Pdelay_Req bytes on port %0d, seq %0d", frame_port,
                                             m_seq[frame_port]));
        m_req_sent[frame_port]++;
        start_exchange(frame_port, m_seq[frame_port]);
        m_seq[frame_port]++;
        port_has_req[frame_port] = 1;
        if ($urandom_range(99) < toggle_percent && frame_port != 0) begin
          toggle_enable(frame_port);
        end
      end else begin
        bytes_t want;
        answer_t a;
        resp_frames++;
        check(answers[frame_port].size() != 0,
              $sformatf("Pdelay_Resp on port %0d answers a request", frame_port));
        if (answers[frame_port].size() == 0) return;
        a = answers[frame_port].pop_front();
        answer_wait[frame_port] = 0;
        want = expected_frame(1, frame_port, active[frame_port].node_addr, clock_id, a.seq,
                              a.domain, a.corr, a.req_id);
        check(frame_bytes == want, $sformatf("Pdelay_Resp bytes on port %0d", frame_port));
        check(frame_ts_valid && frame_ts_res[47:0] == a.t2,
              $sformatf("Pdelay_Resp carries the request's receive time, port %0d", frame_port));
        m_resp_sent[frame_port]++;
        last_resp_eof[frame_port] = cycle;
      end
    end
  endtask

  // ENABLE TOGGLE
  // Clearing ENABLE ends the exchange uncounted and makes the link delay
  // invalid at once; the bit is back before the next tick.
  task automatic toggle_enable(input int port);
    fork
      begin
        repeat (2) @(negedge clk);
        pcfg.enable[port] = 1'b0;
        ex_cur[port].aborted = 1;
        m_valid[port] = 0;
        m_miss_run[port] = 0;
        repeat ($urandom_range(1, 30)) @(negedge clk);
        check(!psts.valid[port], $sformatf("port %0d invalid while disabled", port));
        pcfg.enable[port] = 1'b1;
      end
    join_none
  endtask

  // CYCLE LOOP
  // Inputs change at the falling edge, handshakes are sampled before the
  // next rising edge.
  bit run_traffic = 0;
  bit rec_taken [NUM_PORTS];
  int resets_after_resp = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      cycle++;
      gen_ready = ($urandom_range(99) < 70);
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rec_taken[p]) begin
          rec_valid[p] = 1'b0;
          rec_taken[p] = 1'b0;
          void'(rec_q[p].pop_front());
        end
        other_ready[p] = ($urandom_range(99) < 80);
        if (p < NUM_GMII && run_traffic) maybe_request(p);
        if (p == HOST_PORT && run_traffic && !rec_valid[p] && $urandom_range(99) < 2) begin
          schedule_rec(p, cycle, base_rec(p, PTP_PDELAY_REQ));
        end
        if (!rec_valid[p] && rec_q[p].size() != 0 && rec_q[p][0].due <= cycle) begin
          rec_valid[p] = 1'b1;
          rec_data[p] = rec_q[p][0].rec;
        end
      end
      // A new clock identity, never while a frame is being built, because the expected bytes
      // of a response are formed at the frame's end.
      for (int p = 0; p < NUM_GMII; p++) begin
        if (id_change_due[p] >= 0 && id_change_due[p] <= cycle && !gen.valid) begin
          clock_id = {$urandom, $urandom};
          id_change_due[p] = -1;
          id_changes++;
        end
      end
      for (int p = 0; p < NUM_GMII; p++) begin
        t1_valid[p] = 1'b0;
        if (t1_q[p].size() != 0 && t1_q[p][0].due <= cycle) begin
          t1_valid[p] = 1'b1;
          t1_value[p] = t1_q[p][0].t1;
          void'(t1_q[p].pop_front());
        end
        rx_in_reset[p] = (cycle >= reset_from[p]) && (cycle < reset_until[p]);
        if (cycle == toggle_from[p]) begin
          pcfg.enable[p] = 1'b0;
          ex_cur[p].aborted = 1;
          m_valid[p] = 0;
          m_miss_run[p] = 0;
        end
        if (cycle == toggle_until[p]) begin
          check(!psts.valid[p], $sformatf("port %0d invalid while disabled", p));
          pcfg.enable[p] = 1'b1;
        end
      end

      #0.75;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rec_valid[p] && ptp_ready[p] && other_ready[p]) begin
          // A request taken while the port is disabled gets no answer.
          if (p < NUM_GMII && rec_data[p].msg_type == PTP_PDELAY_REQ &&
              !(pcfg.enable[p] && active[p].enable)) begin
            void'(answers[p].pop_back());
            answer_wait[p] = 0;
          end
          if (p < NUM_GMII && reset_armed[p] && rec_data[p].msg_type == reset_msg[p] &&
              rec_data[p].seq_id == reset_seq[p]) begin
            reset_armed[p] = 0;
            reset_from[p] = cycle + ($urandom_range(1) ? $urandom_range(1, 10) :
                                     $urandom_range(11, 2000));
            reset_until[p] = reset_from[p] + $urandom_range(1, 20);
            resets_after_resp++;
          end
          rec_taken[p] = 1'b1;
        end
      end
      if (gen.valid && gen.ready) frame_word_taken();
    end
  end

  // TEST
  initial begin
    clock_id = {$urandom, $urandom};
    tick_clock = clock_id;
    for (int p = 0; p < NUM_GMII; p++) begin
      active[p] = '0;
      active[p].enable = 1'b1;
      active[p].node_addr = {$urandom, 16'($urandom)};
      reset_from[p] = -1;
      reset_until[p] = -1;
      reset_armed[p] = 0;
      toggle_from[p] = -1;
      toggle_until[p] = -1;
      id_change_due[p] = -1;
      m_multi[p] = 0;
      last_resp_eof[p] = 0;
      m_seq[p] = '0;
    end
    pcfg = '0;
    pcfg.interval_us = 21'(IntervalUs);
    cur_shift = 2;
    cur_limit = 3;
    pcfg.shift = 3'(cur_shift);
    pcfg.lost_limit = 8'(cur_limit);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Nothing is sent while disabled.
    repeat (3 * IntervalCycles) @(negedge clk);
    check(req_frames == 0 && resp_frames == 0, "no frame while peer delay is off");
    check(psts.valid == '0, "nothing valid while off");

    // Mixed traffic on all ports
    pcfg.enable = '1;
    run_traffic = 1;
    repeat (Intervals / 3 * IntervalCycles) @(negedge clk);

    // Many faults, so the lost limit is crossed often
    fault_percent = 70;
    repeat (Intervals / 3 * IntervalCycles) @(negedge clk);

    // Port 3 taken out of service for a while, ENABLE toggles
    fault_percent = 25;
    toggle_percent = 15;
    active[3].enable = 1'b0;
    repeat (5 * IntervalCycles) @(negedge clk);
    active[3].enable = 1'b1;
    repeat (Intervals / 3 * IntervalCycles) @(negedge clk);

    // Drain: no new peer requests, one last interval closes every exchange
    run_traffic = 0;
    toggle_percent = 0;
    repeat (2 * IntervalCycles) @(negedge clk);
    pcfg.enable = '0;
    repeat (100) @(negedge clk);
    for (int p = 0; p < NUM_GMII; p++) begin
      check(answers[p].size() == 0, $sformatf("port %0d: %0d answers missing", p,
                                              answers[p].size()));
      check(psts.port[p].resp_sent == m_resp_sent[p],
            $sformatf("port %0d answers sent %0d, model %0d", p, psts.port[p].resp_sent,
                      m_resp_sent[p]));
      check(psts.port[p].req_sent == m_req_sent[p], $sformatf("port %0d requests at the end", p));
      check(!psts.valid[p], $sformatf("port %0d invalid once disabled", p));
    end

    // Directed orders on one port with PD_LOST_LIMIT 2, each case between good exchanges, so
    // that a second miss counted for one exchange also clears the valid flag. Every exchange
    // is compared 50 cycles after the tick that closes it, once a late result is back.
    repeat (3 * IntervalCycles) @(negedge clk);  // the random exchanges' events are over
    // The exchange in flight when ENABLE was cleared may have counted its response or a
    // refusal, so the model takes those counters from the unit.
    reset_armed[DirPort] = 0;
    ex_open[DirPort] = 0;
    m_resp_rcvd[DirPort] = psts.port[DirPort].resp_rcvd;
    m_two_step[DirPort] = psts.port[DirPort].two_step;
    m_multi[DirPort] = psts.port[DirPort].multi_resp;
    m_missed[DirPort] = psts.port[DirPort].resp_missed;
    m_valid[DirPort] = 0;
    m_miss_run[DirPort] = 0;
    cur_limit = 2;
    pcfg.lost_limit = 8'(cur_limit);
    directed = 1;
    dir_q[DirPort] = {D_GOOD, D_GOOD};
    for (int c = int'(D_REFUSE); c < int'(D_LOST); c++) begin
      dir_q[DirPort].push_back(dcase_e'(c));
      if (dcase_e'(c) inside {D_REFUSE_AT_TICK_RESET, D_LATE_REFUSE_RESET, D_RESET_LATE_REFUSE,
                              D_RESET_LATE_GOOD}) begin
        dir_q[DirPort].push_back(D_LOST);
      end
      dir_q[DirPort].push_back(D_GOOD);
    end
    dir_exchanges = dir_q[DirPort].size();
    dir_q[DirPort].push_back(D_GOOD);  // started at the last tick, ended by ENABLE
    pcfg.enable[DirPort] = 1'b1;
    repeat (dir_exchanges + 1) begin
      longint t;
      exchange_t ex;
      bit as_planned;
      t = last_tick;
      do @(negedge clk); while (last_tick == t);
      while (cycle < last_tick + 50) @(negedge clk);
      compare_port(DirPort, $sformatf("after %s", ex_closed[DirPort].name));
      ex = ex_closed[DirPort];
      $display("pdelay: %s missed %0d, valid %0d", ex.name, psts.port[DirPort].resp_missed,
               psts.valid[DirPort]);
      if (ex.plan_wb >= 0) begin
        as_planned = wb_ok_at.exists(ex.plan_wb) && wb_ok_at[ex.plan_wb] == !ex.refused;
        check(as_planned, $sformatf(
              "%s: result %s in cycle %0d as planned",
              ex.name,
              ex.refused ? "refused" : "good",
              ex.plan_wb
              ));
      end
    end
    pcfg.enable[DirPort] = 1'b0;
    ex_cur[DirPort].aborted = 1;
    repeat (100) @(negedge clk);
    check(!psts.valid[DirPort], "directed port invalid once disabled");

    check(good_seen > 100, $sformatf("%0d good samples", good_seen));
    check(invalid_seen > 3, $sformatf("%0d times a link delay became invalid", invalid_seen));
    check(id_changes > 10, $sformatf("%0d clock identity changes during an exchange", id_changes));
    check(resets_after_resp > 10, $sformatf("%0d receive resets after a complete response",
                                            resets_after_resp));

    foreach (kind_seen[k]) $display("pdelay: %s %0d", k.name(), kind_seen[k]);
    $display("pdelay: %0d requests, %0d answers, %0d good samples, %0d invalidations",
             req_frames, resp_frames, good_seen, invalid_seen);
    $display("pdelay: %0d identity changes in flight", id_changes);
    $display("pdelay: %0d directed exchanges on port %0d", dir_exchanges, DirPort);
    $display("pdelay: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("pdelay test failed");
    $finish;
  end

  // CYCLE WATCHDOG
  rsp_unit_watchdog #(
      .CYCLES(4_000_000)
  ) u_watchdog (
      .clk(clk)
  );

endmodule
