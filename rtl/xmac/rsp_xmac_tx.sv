// XGMII transmitter with start lanes, deficit idle count, FCS, fault sending and timed starts.
module rsp_xmac_tx
  import rsp_pkg::*;
  import rsp_mac_pkg::*;
  import rsp_xmac_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic fifo_valid,
    output logic fifo_ready,
    input xtx_entry_t fifo_data,
    input logic fifo_flush,
    input logic send_fault,  // remote fault sequences instead of frames
    input logic send_idle,  // idle instead of frames
    output logic [XGMII_W-1:0] xgmii_txd,
    output logic [XGMII_LANES-1:0] xgmii_txc,
    output logic start_event,  // see start_info
    output start_info_t start_info,  // held to the next start event
    output logic frame_event,
    output logic drained_event,
    output logic underrun_event,
    output logic errored_event
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_TIMED,  // event given, waiting for the start slot
    ST_DATA,
    ST_TAIL
  } state_e;

  typedef enum logic [1:0] {
    TK_IDLE,
    TK_PRE,
    TK_DATA,
    TK_TAIL   // FCS bytes and terminate left over from the last data word
  } kind_e;

  typedef struct packed {
    kind_e             kind;
    logic [WORD_W-1:0] data;
    count_t            bytes;        // 0 in a cut word; in a tail, those of the word before
    logic              first;
    logic              last;
    logic              bad;          // send the complement of the FCS
    logic              underrun;
    logic              flushed;
    logic              offset_high;  // start in lane 4
    logic              timed;
  } token_t;

  localparam int StageDepth = 2;
  localparam int StageCountW = $clog2(StageDepth + 1);
  localparam int HalvesW = 4;  // signed, four-byte steps to the earliest start
  localparam int DeficitW = $clog2(MAX_DEFICIT + 1);
  localparam int WaitW = $clog2(XGMII_START_DELAY);
  localparam int IssueDepth = 4;  // cycles from the start decision to the output register
  localparam int TermPos = FCS_BYTES;  // terminate behind the FCS
  localparam logic [HALF_W-1:0] IdleHalf = IDLE_WORD[HALF_W-1:0];

  // STAGE
  logic                         stage_rst_n;
  logic                         stage_valid;
  logic                         stage_ready;
  xtx_entry_t                   stage_word;
  logic       [StageCountW-1:0] stage_count;

  assign stage_rst_n = rst_n && !fifo_flush;

  rsp_sync_fifo #(
      .WIDTH($bits(xtx_entry_t)),
      .DEPTH(StageDepth)
  ) u_stage (
      .clk      (clk),
      .rst_n    (stage_rst_n),
      .in_valid (fifo_valid),
      .in_ready (fifo_ready),
      .in_data  (fifo_data),
      .out_valid(stage_valid),
      .out_ready(stage_ready),
      .out_data (stage_word),
      .count    (stage_count)
  );

  // GAP
  // The gap runs from the terminate to the next start, 12 bytes on average.
  // A start that would fall in lanes 1 to 3 moves back to the column start
  // while the deficit stays within 3 bytes, else forward to the next column.
  function automatic logic [HalvesW+DeficitW-1:0] gap_after(
      input logic offset_high, input lane_t term_lane, input logic [DeficitW-1:0] deficit);
    logic [4:0] target;
    logic [1:0] rest;
    /* verilator lint_off UNUSEDSIGNAL */  // a column start, so the low two bits are zero
    logic [4:0] start;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [DeficitW:0] sum;
    logic [DeficitW-1:0] next;
    target = 5'(offset_high ? XGMII_LANES / 2 : 0) + 5'(term_lane) + 5'(IFG_BYTES);
    rest = target[1:0];
    sum = {1'b0, deficit} + (DeficitW + 1)'(rest);
    if (rest == '0) begin
      start = target;
      next  = deficit;
    end else if (sum <= (DeficitW + 1)'(MAX_DEFICIT)) begin
      start = target - 5'(rest);
      next  = DeficitW'(sum);
    end else begin
      start = target + 5'(3'd4 - 3'(rest));
      next  = DeficitW'(sum - 3'd4);
    end
    return {HalvesW'(start[4:2]) - HalvesW'(2), next};
  endfunction

  // ISSUE
  state_e                        state;
  logic   [         HalvesW-1:0] halves;  // signed, for the next slot
  logic   [        DeficitW-1:0] deficit;
  logic   [        DeficitW-1:0] deficit_next;  // taken if the next frame starts on time
  logic   [           WaitW-1:0] wait_count;
  logic                          frame_high;
  count_t                        tail_bytes;
  logic                          tail_bad;
  logic                          first_data;
  token_t                        issue;
  logic                          may_start;
  logic                          start_now;
  logic                          timed_event;
  logic                          gap_set;
  lane_t                         term_lane;
  logic   [HalvesW+DeficitW-1:0] gap;
  logic   [         HalvesW-1:0] halves_step;

  assign may_start = stage_valid && stage_word.sof && !fifo_flush && $signed(
      halves
  ) <= $signed(
      HalvesW'(1)
  );
  assign start_now = state == ST_IDLE && may_start && !stage_word.timed &&
      (stage_count == StageCountW'(StageDepth) || stage_word.eof);
  assign timed_event = state == ST_IDLE && may_start && stage_word.timed;
  assign gap = gap_after(frame_high, term_lane, deficit);
  assign halves_step = $signed(halves) < 0 ? halves : halves - HalvesW'(2);

  always_comb begin
    issue = '{
        kind: TK_IDLE,
        data: stage_word.data,
        bytes:
        stage_word.eof
        ?
        count_t'({stage_word.last_bytes == '0, stage_word.last_bytes})
        :
        count_t
        '(
        WORD_BYTES
        ),
        first: first_data,
        last: stage_word.eof,
        bad: stage_word.err,
        underrun: 1'b0,
        flushed: 1'b0,
        offset_high: 1'b0,
        timed: 1'b0
    };
    stage_ready = 1'b0;
    gap_set = 1'b0;
    term_lane = '0;
    case (state)
      ST_IDLE: begin
        stage_ready = stage_valid && !stage_word.sof;
        if (start_now) begin
          issue.kind = TK_PRE;
          issue.offset_high = halves == HalvesW'(1);
        end
      end
      ST_TIMED: begin
        if (!fifo_flush && wait_count == '0) begin
          issue.kind  = TK_PRE;
          issue.timed = 1'b1;
        end
      end
      ST_DATA: begin
        issue.kind = TK_DATA;
        if (fifo_flush || !stage_valid) begin
          issue.bytes    = '0;
          issue.last     = 1'b1;
          issue.bad      = 1'b1;
          issue.underrun = !fifo_flush;
          issue.flushed  = fifo_flush;
          gap_set        = 1'b1;
          term_lane      = lane_t'(TermPos);
        end else begin
          stage_ready = 1'b1;
          if (stage_word.eof && issue.bytes < count_t'(TermPos)) begin
            gap_set   = 1'b1;
            term_lane = lane_t'(issue.bytes) + lane_t'(TermPos);
          end
        end
      end
      default: begin
        issue.kind  = TK_TAIL;
        issue.bytes = tail_bytes;
        issue.last  = 1'b1;
        issue.bad   = tail_bad;
        gap_set     = 1'b1;
        term_lane   = lane_t'(tail_bytes - count_t'(TermPos));
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= ST_IDLE;
      halves       <= '1;
      deficit      <= '0;
      deficit_next <= '0;
      wait_count   <= '0;
      frame_high   <= 1'b0;
      first_data   <= 1'b0;
      tail_bytes   <= '0;
      tail_bad     <= 1'b0;
    end else begin
      halves <= halves_step;
      if (gap_set) begin
        halves       <= gap[HalvesW+DeficitW-1:DeficitW];
        deficit_next <= gap[DeficitW-1:0];
      end

      if (issue.kind == TK_PRE) begin
        frame_high <= issue.offset_high;
        first_data <= 1'b1;
        deficit    <= $signed(halves) < 0 ? '0 : deficit_next;
      end else if (issue.kind == TK_DATA) begin
        first_data <= 1'b0;
      end

      case (state)
        ST_IDLE: begin
          if (timed_event) begin
            state      <= ST_TIMED;
            wait_count <= WaitW'(XGMII_START_DELAY - IssueDepth);
          end else if (start_now) begin
            state <= ST_DATA;
          end
        end
        ST_TIMED: begin
          if (fifo_flush) begin
            state <= ST_IDLE;
          end else if (wait_count == '0) begin
            state <= ST_DATA;
          end else begin
            wait_count <= wait_count - 1'b1;
          end
        end
        ST_DATA: begin
          if (issue.last) begin
            if (gap_set) begin
              state <= ST_IDLE;
            end else begin
              state      <= ST_TAIL;
              tail_bytes <= issue.bytes;
              tail_bad   <= issue.bad;
            end
          end
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // CRC PIPELINE
  token_t        token_1;
  token_t        token_2;
  /* verilator lint_off UNUSEDSIGNAL */  // first is read by the CRC a stage earlier
  token_t        token_3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [31:0] crc_3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      token_1.kind <= TK_IDLE;
      token_2.kind <= TK_IDLE;
      token_3.kind <= TK_IDLE;
    end else begin
      token_1.kind <= issue.kind;
      token_2.kind <= token_1.kind;
      token_3.kind <= token_2.kind;
    end
  end

  always_ff @(posedge clk) begin
    {token_1.data, token_1.bytes, token_1.first, token_1.last, token_1.bad, token_1.underrun,
     token_1.flushed, token_1.offset_high, token_1.timed} <=
        {
      issue.data,
      issue.bytes,
      issue.first,
      issue.last,
      issue.bad,
      issue.underrun,
      issue.flushed,
      issue.offset_high,
      issue.timed
    };
    {token_2.data, token_2.bytes, token_2.first, token_2.last, token_2.bad, token_2.underrun,
     token_2.flushed, token_2.offset_high, token_2.timed} <=
        {
      token_1.data,
      token_1.bytes,
      token_1.first,
      token_1.last,
      token_1.bad,
      token_1.underrun,
      token_1.flushed,
      token_1.offset_high,
      token_1.timed
    };
    {token_3.data, token_3.bytes, token_3.first, token_3.last, token_3.bad, token_3.underrun,
     token_3.flushed, token_3.offset_high, token_3.timed} <=
        {
      token_2.data,
      token_2.bytes,
      token_2.first,
      token_2.last,
      token_2.bad,
      token_2.underrun,
      token_2.flushed,
      token_2.offset_high,
      token_2.timed
    };
  end

  rsp_xmac_crc u_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(token_1.kind == TK_DATA),
      .in_first(token_1.first),
      .in_data (token_1.data),
      .in_bytes(token_1.bytes),
      .crc     (crc_3)
  );

  // FRAME WORD
  logic [           31:0] fcs;
  logic [           31:0] fcs_held;
  logic [    XGMII_W-1:0] frame_data;
  logic [XGMII_LANES-1:0] frame_ctrl;
  logic                   is_tail;

  assign is_tail = token_3.kind == TK_TAIL;
  assign fcs = is_tail ? fcs_held : (token_3.bad ? crc_3 : ~crc_3);

  always_ff @(posedge clk) begin
    if (token_3.kind == TK_DATA && token_3.last) begin
      fcs_held <= fcs;
    end
  end

  // Lane i carries data below the word's byte count, then the FCS, the
  // terminate and idle. A tail word continues eight lanes further on.
  always_comb begin
    frame_data = IDLE_WORD;
    frame_ctrl = '1;
    case (token_3.kind)
      TK_PRE: begin
        frame_data = START_WORD;
        frame_ctrl = 8'h01;
      end
      TK_DATA, TK_TAIL: begin
        for (int i = 0; i < XGMII_LANES; i++) begin
          logic signed [5:0] index;
          index = 6'(i) + (is_tail ? 6'(WORD_BYTES) : 6'd0) - 6'(token_3.bytes);
          if (index < 0) begin
            frame_data[8*i+:8] = token_3.data[8*i+:8];
            frame_ctrl[i]      = 1'b0;
          end else if (index < 6'(FCS_BYTES)) begin
            frame_data[8*i+:8] = fcs[8*index[1:0]+:8];
            frame_ctrl[i]      = 1'b0;
          end else if (index == 6'(TermPos)) begin
            frame_data[8*i+:8] = XGMII_TERMINATE;
          end
        end
      end
      default: begin
      end
    endcase
  end

  // OUTPUT
  // A frame that meets a fault is drained to its end, wherever the fault
  // began, so the peer sees no terminate and the next frame starts whole.
  logic                     out_high;
  logic                     frame_high_out;
  logic                     draining;
  logic                     frame_token;
  logic                     drain_now;
  logic                     replace;
  logic                     term_now;
  logic [       HALF_W-1:0] pend_data;
  logic [XGMII_LANES/2-1:0] pend_ctrl;
  logic [      XGMII_W-1:0] next_data;
  logic [  XGMII_LANES-1:0] next_ctrl;

  assign out_high = token_3.kind == TK_PRE ? token_3.offset_high : frame_high_out;
  assign frame_token = token_3.kind != TK_IDLE;
  assign drain_now = token_3.kind == TK_PRE ? send_fault || send_idle :
      draining || send_fault || send_idle;
  assign replace = send_fault || send_idle || (frame_token && drain_now);
  assign term_now = is_tail || (token_3.kind == TK_DATA && token_3.last &&
      token_3.bytes < count_t'(TermPos));

  always_comb begin
    if (replace) begin
      next_data = send_fault ? {2{REMOTE_FAULT_COLUMN}} : IDLE_WORD;
      next_ctrl = send_fault ? 8'h11 : '1;
    end else if (out_high) begin
      next_data = {frame_data[HALF_W-1:0], pend_data};
      next_ctrl = {frame_ctrl[XGMII_LANES/2-1:0], pend_ctrl};
    end else begin
      next_data = frame_data;
      next_ctrl = frame_ctrl;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xgmii_txd      <= IDLE_WORD;
      xgmii_txc      <= '1;
      pend_data      <= IdleHalf;
      pend_ctrl      <= '1;
      frame_high_out <= 1'b0;
      draining       <= 1'b0;
      start_info     <= '0;
    end else begin
      xgmii_txd <= next_data;
      xgmii_txc <= next_ctrl;
      if (!replace && out_high) begin
        pend_data <= frame_data[XGMII_W-1:HALF_W];
        pend_ctrl <= frame_ctrl[XGMII_LANES-1:XGMII_LANES/2];
      end else begin
        pend_data <= IdleHalf;
        pend_ctrl <= '1;
      end
      if (token_3.kind == TK_PRE) begin
        frame_high_out <= token_3.offset_high;
      end
      if (frame_token) begin
        draining <= drain_now;
      end
      if (timed_event) begin
        start_info <= '{timed: 1'b1, lane4: 1'b0};
      end else if (token_3.kind == TK_PRE && !token_3.timed) begin
        start_info <= '{timed: 1'b0, lane4: token_3.offset_high};
      end
    end
  end

  // EVENTS
  // Untimed frames give their start event on the edge that drives the start
  // character, timed frames when they reach the head.
  assign start_event = timed_event || (token_3.kind == TK_PRE && !token_3.timed);
  assign frame_event = term_now && !token_3.flushed && !drain_now;
  assign drained_event = term_now && !token_3.flushed && drain_now;
  assign errored_event = frame_event && token_3.bad;
  assign underrun_event = frame_event && token_3.underrun;

endmodule
