// Announce, Sync and Follow_Up generator for the ports in MASTER state.
module rsp_ptpgen
  import rsp_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  ptpgen_cfg_t                     cfg,
    input  logic             [        63:0] clock_id,  // this node's clockIdentity
    input  logic             [NUM_GMII-1:0] master,    // ports in MASTER state
           rsp_time_if.snk                  time_i,
           rsp_stream_if.src                gen_o,
    output logic             [         3:0] gen_dest,
    output ptpgen_evt_t                     evt
);

  localparam int FrameBytes = 80;
  localparam int Groups = 4;
  localparam int OriginByte = 14 + 34;
  localparam int SyncBytes = 14 + 44;
  localparam int AnnounceBytes = 14 + 64;
  localparam int WordIndexW = 4;

  localparam logic [7:0] CtlSync = 8'h00;
  localparam logic [7:0] CtlFollowUp = 8'h02;
  localparam logic [7:0] CtlAnnounce = 8'h05;
  localparam logic [7:0] FlagTwoStep = 8'h02;  // first byte of flagField

  typedef enum logic [1:0] {
    GEN_IDLE,
    GEN_LOAD,
    GEN_SEND
  } gen_state_e;

  typedef enum logic [1:0] {
    MSG_SYNC,
    MSG_FOLLOW_UP,
    MSG_ANNOUNCE
  } msg_kind_e;

  // SCHEDULE
  localparam int Timers = 2;
  localparam int TimerSync = 0;
  localparam int TimerAnnounce = 1;
  localparam int HalfW = 16;

  logic [Timers-1:0][31:0] period;
  logic [Timers-1:0]       due;
  logic                    sync_due;
  logic                    announce_due;
  logic                    sync_pend;
  logic                    announce_pend;
  logic [      15:0]       sync_seq;
  logic [      15:0]       announce_seq;
  logic [      15:0]       sync_next;
  logic [      15:0]       announce_next;
  logic                    sync_done;
  logic                    announce_done;

  assign period[TimerSync]     = cfg.sync_period;
  assign period[TimerAnnounce] = cfg.announce_period;
  assign sync_due              = due[TimerSync];
  assign announce_due          = due[TimerAnnounce];

  // The timers count down and reload with the period itself, so no subtract of the
  // period sits in front of the compare. Each counts in 16-bit halves, and the upper
  // half keeps its value less one ready, so a borrow from the lower half only selects.
  for (genvar timer = 0; timer < Timers; timer++) begin : g_timer
    logic [HalfW-1:0] low;
    logic [HalfW-1:0] high_less;  // upper half less one
    logic             high_zero;  // upper half is zero
    logic             low_zero;
    logic             low_small;  // low is 0 or 1

    assign low_zero   = (low == '0);
    assign low_small  = (low[HalfW-1:1] == '0);
    assign due[timer] = cfg.enable && (period[timer] != '0) && high_zero && low_small;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        low       <= '0;
        high_less <= '1;
        high_zero <= 1'b1;
      end else if (due[timer]) begin
        low       <= period[timer][HalfW-1:0];
        high_less <= period[timer][31:HalfW] - 1'b1;
        high_zero <= (period[timer][31:HalfW] == '0);
      end else if (!(high_zero && low_zero)) begin
        low <= low - 1'b1;
        if (low_zero) begin
          high_less <= high_less - 1'b1;
          high_zero <= (high_less == '0);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_pend     <= 1'b0;
      announce_pend <= 1'b0;
      sync_next     <= '0;
      announce_next <= '0;
      evt.late      <= 1'b0;
    end else begin
      evt.late <= (sync_due && sync_pend && !sync_done)
          || (announce_due && announce_pend && !announce_done);
      if (sync_due && (!sync_pend || sync_done)) begin
        sync_pend <= 1'b1;
        sync_seq  <= sync_next;
        sync_next <= sync_next + 1'b1;
      end else if (sync_done) begin
        sync_pend <= 1'b0;
      end
      if (announce_due && (!announce_pend || announce_done)) begin
        announce_pend <= 1'b1;
        announce_seq  <= announce_next;
        announce_next <= announce_next + 1'b1;
      end else if (announce_done) begin
        announce_pend <= 1'b0;
      end
    end
  end

  // FRAME BUILDER
  typedef logic [7:0] frame_t[FrameBytes];
  logic [63:0] message_clock_id;  // taken when a message starts, kept for its Follow_Ups

  function automatic frame_t build(input msg_kind_e kind, input logic two_step,
                                   input logic [15:0] seq, input logic [1:0] group,
                                   input logic [79:0] origin);
    frame_t       bytes;
    logic         announce;
    logic   [3:0] msg_type;
    logic   [7:0] control;

    announce = kind == MSG_ANNOUNCE;
    unique case (kind)
      MSG_SYNC: begin
        msg_type = PTP_SYNC;
        control  = CtlSync;
      end
      MSG_FOLLOW_UP: begin
        msg_type = PTP_FOLLOW_UP;
        control  = CtlFollowUp;
      end
      default: begin
        msg_type = PTP_ANNOUNCE;
        control  = CtlAnnounce;
      end
    endcase
    bytes = '{default: '0};

    // ETHERNET HEADER
    {bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]} = cfg.dst_mac;
    {bytes[6], bytes[7], bytes[8], bytes[9], bytes[10], bytes[11]} = cfg.src_mac;
    {bytes[12], bytes[13]} = ETH_PTP;

    // PTP COMMON HEADER
    bytes[14] = {cfg.transport_specific, msg_type};
    bytes[15] = 8'h02;
    {bytes[16], bytes[17]} = announce ? 16'd64 : 16'd44;
    bytes[18] = cfg.domain;
    {bytes[20], bytes[21]} = announce ? cfg.announce_flags : 16'h0;
    if ((kind == MSG_SYNC) && two_step) bytes[20] = FlagTwoStep;
    {bytes[34], bytes[35], bytes[36], bytes[37], bytes[38], bytes[39], bytes[40], bytes[41]} =
        message_clock_id;
    {bytes[42], bytes[43]} = {13'h0, 3'(group) + 3'd1};
    {bytes[44], bytes[45]} = seq;
    bytes[46] = control;
    bytes[47] = announce ? cfg.announce_log_interval : cfg.sync_log_interval;

    // FOLLOW_UP BODY
    if (kind == MSG_FOLLOW_UP) begin
      {bytes[OriginByte], bytes[OriginByte+1], bytes[OriginByte+2], bytes[OriginByte+3],
       bytes[OriginByte+4], bytes[OriginByte+5], bytes[OriginByte+6], bytes[OriginByte+7],
       bytes[OriginByte+8], bytes[OriginByte+9]} = origin;
    end

    // ANNOUNCE BODY
    if (announce) begin
      {bytes[58], bytes[59]} = cfg.utc_offset;
      bytes[61] = cfg.priority1;
      bytes[62] = cfg.clock_class;
      bytes[63] = cfg.clock_accuracy;
      {bytes[64], bytes[65]} = cfg.variance;
      bytes[66] = cfg.priority2;
      {bytes[67], bytes[68], bytes[69], bytes[70], bytes[71], bytes[72], bytes[73], bytes[74]} =
          message_clock_id;
      bytes[77] = cfg.time_source;
    end
    return bytes;
  endfunction

  // SENDER
  gen_state_e                  state;
  msg_kind_e                   kind;
  logic                        two_step;  // mode of the Sync being sent
  logic       [          79:0] sync_origin;
  logic       [    Groups-1:0] groups_left;
  logic       [           1:0] group;
  frame_t                      frame;
  logic       [WordIndexW-1:0] word_index;
  logic       [WordIndexW-1:0] last_word;
  logic       [    Groups-1:0] groups_now;
  logic                        first_taken;
  logic                        take;

  assign groups_now = {master[5], master[4], master[2] || master[3], master[0] || master[1]};
  assign take = gen_o.valid && gen_o.ready;

  always_comb begin
    group = '0;
    for (int index = Groups - 1; index >= 0; index--) begin
      if (groups_left[index]) group = 2'(index);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state              <= GEN_IDLE;
      kind               <= MSG_SYNC;
      two_step           <= 1'b0;
      groups_left        <= '0;
      message_clock_id   <= '0;
      word_index         <= '0;
      first_taken        <= 1'b0;
      sync_done          <= 1'b0;
      announce_done      <= 1'b0;
      evt.sync_sent      <= 1'b0;
      evt.follow_up_sent <= 1'b0;
      evt.announce_sent  <= 1'b0;
    end else begin
      sync_done          <= 1'b0;
      announce_done      <= 1'b0;
      evt.sync_sent      <= 1'b0;
      evt.follow_up_sent <= 1'b0;
      evt.announce_sent  <= 1'b0;
      unique case (state)
        GEN_IDLE: begin
          if ((sync_pend && !sync_done) || (announce_pend && !announce_done)) begin
            kind             <= (sync_pend && !sync_done) ? MSG_SYNC : MSG_ANNOUNCE;
            two_step         <= cfg.two_step;
            groups_left      <= groups_now;
            message_clock_id <= clock_id;
            state            <= GEN_LOAD;
          end
        end
        GEN_LOAD: begin
          if (groups_left == '0) begin
            sync_done     <= kind != MSG_ANNOUNCE;
            announce_done <= kind == MSG_ANNOUNCE;
            state         <= GEN_IDLE;
          end else begin
            word_index  <= '0;
            first_taken <= 1'b0;
            state       <= GEN_SEND;
          end
        end
        GEN_SEND: begin
          if (take) begin
            first_taken <= 1'b1;
            if (word_index == last_word) begin
              evt.sync_sent      <= kind == MSG_SYNC;
              evt.follow_up_sent <= kind == MSG_FOLLOW_UP;
              evt.announce_sent  <= kind == MSG_ANNOUNCE;
              state              <= GEN_LOAD;

              // The Follow_Up of a group goes right after its Sync.
              if ((kind == MSG_SYNC) && two_step) begin
                kind <= MSG_FOLLOW_UP;
              end else begin
                groups_left[group] <= 1'b0;
                if (kind == MSG_FOLLOW_UP) kind <= MSG_SYNC;
              end
            end else begin
              word_index <= word_index + 1'b1;
            end
          end
        end
        default: state <= GEN_IDLE;
      endcase
    end
  end

  // The origin is written when the first word is taken, five words before it is sent. A
  // Follow_Up has its origin from the build.
  always_ff @(posedge clk) begin
    if ((state == GEN_LOAD) && (groups_left != '0)) begin
      frame <= build(kind, two_step, (kind == MSG_ANNOUNCE) ? announce_seq : sync_seq, group,
                     sync_origin);
    end else if ((state == GEN_SEND) && take && !first_taken && (kind != MSG_FOLLOW_UP)) begin
      {frame[OriginByte], frame[OriginByte+1], frame[OriginByte+2], frame[OriginByte+3],
       frame[OriginByte+4], frame[OriginByte+5], frame[OriginByte+6], frame[OriginByte+7],
       frame[OriginByte+8], frame[OriginByte+9]} <= {
        time_i.ptp.sec, time_i.ptp.ns
      };
    end
  end

  always_ff @(posedge clk) begin
    if ((state == GEN_SEND) && take && !first_taken && (kind == MSG_SYNC)) begin
      sync_origin <= {time_i.ptp.sec, time_i.ptp.ns};
    end
  end

  assign last_word = (kind == MSG_ANNOUNCE) ? WordIndexW'((AnnounceBytes - 1) / 8)
      : WordIndexW'((SyncBytes - 1) / 8);

  // OUTPUT
  always_comb begin
    gen_o.valid = (state == GEN_SEND);
    gen_o.act   = '0;
    gen_o.word  = '0;
    for (int index = 0; index < FrameBytes / 8; index++) begin
      if (word_index == WordIndexW'(index)) begin
        for (int lane = 0; lane < 8; lane++) gen_o.word.data[lane*8+:8] = frame[index*8+lane];
      end
    end
    gen_o.word.sof = (word_index == '0);
    gen_o.word.eof = (word_index == last_word);
    gen_o.word.last_bytes = (kind == MSG_ANNOUNCE) ? LAST_W'(AnnounceBytes % 8)
        : LAST_W'(SyncBytes % 8);
  end

  always_comb begin
    unique case (group)
      2'd0: gen_dest = 4'd0;
      2'd1: gen_dest = 4'd1;
      2'd2: gen_dest = 4'd12;
      default: gen_dest = 4'd13;
    endcase
  end

endmodule
