// Egress tagger: inserts, strips and converts HSR tags and PRP trailers, and pads.
module rsp_tagger
  import rsp_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // every port's tagger is the same
    parameter int PORT = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic             clk,
    input logic             rst_n,
          rsp_stream_if.snk in_i,
          rsp_stream_if.src out_o
);

  localparam int PosW = LEN_W + 1;  // room for a length grown by a tag
  localparam int OutWordW = PosW - 3;
  localparam int WinWords = 4;  // input words w-1 to w+2 around output word w
  localparam int FillW = 3;
  localparam int MinFrame = MIN_FRAME_BYTES;
  localparam int MinTagged = MIN_FRAME_BYTES + HSR_TAG_BYTES;
  localparam int OutDepth = 2;
  localparam int OutBits = $bits(word_t) + $bits(action_t);

  typedef logic [PosW-1:0] pos_t;
  typedef logic [OutWordW-1:0] out_word_t;

  typedef enum logic [2:0] {
    IN_IDLE,    // waiting for the sof metadata word
    IN_META,    // metadata words pass through
    IN_ASIS,    // data words pass through unchanged
    IN_FORMAT,  // data words fill the window
    IN_DISCARD  // frame dropped through its eof
  } in_state_e;

  typedef enum logic [1:0] {
    SHIFT_NONE,
    SHIFT_INSERT,  // copy lags the input by six bytes
    SHIFT_REMOVE   // copy leads the input by six bytes
  } shift_e;

  in_state_e in_state;

  // FRAME PLAN
  action_t act_q;
  logic head_at_tag;  // the first boundary is the tag position, 12 or 16
  pos_t head_end;  // first boundary when it is not the tag position
  logic insert_tag;
  shift_e shift;
  pos_t body_end;  // end of copied bytes
  pos_t pad_end;  // end of zero padding
  pos_t out_len;
  logic [11:0] lsdu_plain;  // LSDU size without a VLAN tag
  logic [11:0] lsdu_vlan;
  out_word_t last_word;
  logic [LAST_W-1:0] last_bytes;

  logic plan_load;
  logic fast_asis;
  pos_t in_len;

  assign in_len = {1'b0, in_i.act.len};
  assign fast_asis = (in_i.act.fmt == FMT_ASIS) &&
      ((in_i.act.len == '0) || (in_len >= pos_t'(MinFrame)));

  // PLAN LENGTHS
  // Every output length is one of five, each formed from act.len by one add,
  // and the format with two compares picks it. This keeps the compare, pad
  // and trailer steps from following each other in one cycle.
  typedef enum logic [2:0] {
    LEN_PLUS_TAG,   // L + 6
    LEN_LESS_TAG,   // L - 6
    LEN_SAME,       // L
    LEN_MIN,        // 60
    LEN_MIN_TAGGED  // 66
  } len_pick_e;

  logic             at_min;  // L >= 60
  logic             at_min_tagged;  // L >= 66
  len_pick_e        out_pick;
  len_pick_e        pad_pick;
  pos_t             len_plus_tag;
  pos_t             len_less_tag;  // 0 below six bytes
  pos_t             plan_body_end;
  pos_t             plan_pad_end;
  pos_t             plan_out_len;
  logic      [11:0] plan_lsdu_plain;
  logic      [11:0] plan_lsdu_vlan;
  out_word_t        plan_last_word;

  assign at_min = in_len >= pos_t'(MinFrame);
  assign at_min_tagged = in_len >= pos_t'(MinTagged);
  assign len_plus_tag = in_len + pos_t'(HSR_TAG_BYTES);
  assign len_less_tag = (in_len > pos_t'(HSR_TAG_BYTES)) ? in_len - pos_t'(HSR_TAG_BYTES) : '0;

  // A frame that gets a tag or trailer is padded to the minimum size
  // without it, so a receiver that removes the tag or trailer still sees a
  // minimum-size frame.
  always_comb begin
    plan_body_end = in_len;
    out_pick = at_min ? LEN_SAME : LEN_MIN;
    pad_pick = out_pick;
    unique case (in_i.act.fmt)
      FMT_TAG_ADD: begin
        plan_body_end = len_plus_tag;
        out_pick = at_min ? LEN_PLUS_TAG : LEN_MIN_TAGGED;
        pad_pick = out_pick;
      end
      FMT_TAG_DEL, FMT_RCT_DEL: begin
        plan_body_end = len_less_tag;
        out_pick = at_min_tagged ? LEN_LESS_TAG : LEN_MIN;
        pad_pick = out_pick;
      end
      FMT_TAG2RCT: begin
        plan_body_end = len_less_tag;
        out_pick = at_min_tagged ? LEN_SAME : LEN_MIN_TAGGED;
        pad_pick = at_min_tagged ? LEN_LESS_TAG : LEN_MIN;
      end
      FMT_RCT_ADD: begin
        out_pick = at_min ? LEN_PLUS_TAG : LEN_MIN_TAGGED;
        pad_pick = at_min ? LEN_SAME : LEN_MIN;
      end
      FMT_RCT2TAG: begin
        out_pick = at_min_tagged ? LEN_SAME : LEN_MIN_TAGGED;
        pad_pick = out_pick;
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    unique case (pad_pick)
      LEN_PLUS_TAG: plan_pad_end = len_plus_tag;
      LEN_LESS_TAG: plan_pad_end = in_len - pos_t'(HSR_TAG_BYTES);
      LEN_SAME: plan_pad_end = in_len;
      LEN_MIN: plan_pad_end = pos_t'(MinFrame);
      default: plan_pad_end = pos_t'(MinTagged);
    endcase
  end

  always_comb begin
    unique case (out_pick)
      LEN_PLUS_TAG: begin
        plan_out_len    = len_plus_tag;
        plan_lsdu_plain = 12'(in_len + pos_t'(HSR_TAG_BYTES) - pos_t'(14));
        plan_lsdu_vlan  = 12'(in_len + pos_t'(HSR_TAG_BYTES) - pos_t'(18));
        plan_last_word  = out_word_t'((in_len + pos_t'(HSR_TAG_BYTES - 1)) >> 3);
      end
      LEN_LESS_TAG: begin
        plan_out_len    = in_len - pos_t'(HSR_TAG_BYTES);
        plan_lsdu_plain = 12'(in_len - pos_t'(HSR_TAG_BYTES + 14));
        plan_lsdu_vlan  = 12'(in_len - pos_t'(HSR_TAG_BYTES + 18));
        plan_last_word  = out_word_t'((in_len - pos_t'(HSR_TAG_BYTES + 1)) >> 3);
      end
      LEN_SAME: begin
        plan_out_len    = in_len;
        plan_lsdu_plain = 12'(in_len - pos_t'(14));
        plan_lsdu_vlan  = 12'(in_len - pos_t'(18));
        plan_last_word  = out_word_t'((in_len - 1'b1) >> 3);
      end
      LEN_MIN: begin
        plan_out_len    = pos_t'(MinFrame);
        plan_lsdu_plain = 12'(MinFrame - 14);
        plan_lsdu_vlan  = 12'(MinFrame - 18);
        plan_last_word  = out_word_t'((MinFrame - 1) >> 3);
      end
      default: begin
        plan_out_len    = pos_t'(MinTagged);
        plan_lsdu_plain = 12'(MinTagged - 14);
        plan_lsdu_vlan  = 12'(MinTagged - 18);
        plan_last_word  = out_word_t'((MinTagged - 1) >> 3);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (plan_load) begin
      act_q       <= in_i.act;
      head_at_tag <= 1'b0;
      head_end    <= plan_body_end;
      insert_tag  <= 1'b0;
      shift       <= SHIFT_NONE;
      body_end    <= plan_body_end;
      pad_end     <= plan_pad_end;
      out_len     <= plan_out_len;
      lsdu_plain  <= plan_lsdu_plain;
      lsdu_vlan   <= plan_lsdu_vlan;
      last_word   <= plan_last_word;
      last_bytes  <= plan_out_len[LAST_W-1:0];
      unique case (in_i.act.fmt)
        FMT_TAG_ADD, FMT_RCT2TAG: begin
          head_at_tag <= 1'b1;
          insert_tag  <= 1'b1;
          shift       <= SHIFT_INSERT;
        end
        FMT_TAG_DEL, FMT_TAG2RCT: begin
          head_at_tag <= 1'b1;
          shift       <= SHIFT_REMOVE;
        end
        default: begin
        end
      endcase
    end
  end

  // VLAN DETECTION
  logic vlan_q;
  logic [OutWordW:0] in_count;  // data words taken

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vlan_q <= 1'b0;
    end else if (plan_load) begin
      vlan_q <= 1'b0;
    end else if (in_i.valid && in_i.ready && !in_i.word.meta && (in_count == 1)) begin
      vlan_q <= in_i.word.data[47:32] == {ETH_VLAN[7:0], ETH_VLAN[15:8]};
    end
  end

  // WINDOW
  logic [WORD_W-1:0] window[WinWords];
  logic [FillW-1:0] fill;  // valid window words, counted from window[0]
  out_word_t out_idx;
  logic fmt_active;
  logic input_done;
  logic frame_err;
  logic emit;
  logic take;
  logic store;
  logic fifo_in_ready;
  logic [FillW-1:0] store_at;

  logic fast_asis_q;
  logic store_possible;

  always_ff @(posedge clk) begin
    if (plan_load) begin
      fast_asis_q <= fast_asis;
    end
  end

  // Words past the last output word are never needed, so they are taken
  // and dropped even with a full window.
  assign store_possible = in_count <= {1'b0, last_word} + 1'b1;
  assign store = take && ((in_state == IN_FORMAT) || (in_state == IN_META)) &&
      !in_i.word.meta && !fast_asis_q && store_possible;
  assign store_at = fill - FillW'(emit && (fill != '0));

  always_ff @(posedge clk) begin
    if (plan_load) begin
      window[0] <= '0;
    end else begin
      if (emit) begin
        for (int j = 0; j < WinWords - 1; j++) begin
          window[j] <= window[j+1];
        end
      end
      if (store) begin
        window[store_at[1:0]] <= in_i.word.data;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill       <= '0;
      out_idx    <= '0;
      in_count   <= '0;
      fmt_active <= 1'b0;
      input_done <= 1'b0;
      frame_err  <= 1'b0;
    end else if (plan_load) begin
      fill       <= FillW'(1);
      out_idx    <= '0;
      in_count   <= '0;
      fmt_active <= !fast_asis && (in_i.act.fmt != FMT_DISCARD);
      input_done <= 1'b0;
      frame_err  <= 1'b0;
    end else begin
      fill <= store_at + FillW'(store);
      if (emit) begin
        out_idx <= out_idx + 1'b1;
        if (out_idx == last_word) begin
          fmt_active <= 1'b0;
        end
      end
      if (take && !in_i.word.meta && (in_count != '1)) begin
        in_count <= in_count + 1'b1;
      end
      if (take && in_i.word.eof) begin
        input_done <= 1'b1;
        frame_err  <= in_i.word.err;
      end
    end
  end

  // OUTPUT WORD
  logic [WORD_W-1:0] win_word[3];
  logic [7:0] tag_byte[WORD_BYTES];  // six bytes used, the rest zero
  logic [7:0] trailer_byte[WORD_BYTES];
  logic [11:0] lsdu;
  pos_t head_pos;
  pos_t tag_end;
  logic [WORD_W-1:0] out_data;
  logic can_emit;
  logic [1:0] need_fill;

  for (genvar j = 0; j < 3; j++) begin : g_win
    assign win_word[j] = (FillW'(j) < fill) ? window[j] : '0;
  end

  // TAG BOUNDARIES
  // Both boundaries are registered for each VLAN case a cycle after the plan,
  // so the output lanes only select them. The first data word reaches the
  // window no earlier than the cycle after the plan, and a word is sent one
  // cycle after that at the earliest.
  pos_t head_pos_plain;
  pos_t head_pos_vlan;
  pos_t tag_end_plain;
  pos_t tag_end_vlan;

  always_ff @(posedge clk) begin
    head_pos_plain <= head_at_tag ? pos_t'(12) : head_end;
    head_pos_vlan <= head_at_tag ? pos_t'(16) : head_end;
    tag_end_plain  <= (head_at_tag ? pos_t'(12) : head_end) +
        (insert_tag ? pos_t'(HSR_TAG_BYTES) : pos_t'(0));
    tag_end_vlan   <= (head_at_tag ? pos_t'(16) : head_end) +
        (insert_tag ? pos_t'(HSR_TAG_BYTES) : pos_t'(0));
  end

  assign lsdu = vlan_q ? lsdu_vlan : lsdu_plain;
  assign head_pos = vlan_q ? head_pos_vlan : head_pos_plain;
  assign tag_end = vlan_q ? tag_end_vlan : tag_end_plain;

  always_comb begin
    tag_byte[0] = ETH_HSR[15:8];
    tag_byte[1] = ETH_HSR[7:0];
    tag_byte[2] = {act_q.path, lsdu[11:8]};
    tag_byte[3] = lsdu[7:0];
    tag_byte[4] = act_q.seq[15:8];
    tag_byte[5] = act_q.seq[7:0];
    trailer_byte[0] = act_q.seq[15:8];
    trailer_byte[1] = act_q.seq[7:0];
    trailer_byte[2] = {act_q.path[0] ? 4'hB : 4'hA, lsdu[11:8]};
    trailer_byte[3] = lsdu[7:0];
    trailer_byte[4] = ETH_PRP_SUFFIX[15:8];
    trailer_byte[5] = ETH_PRP_SUFFIX[7:0];
    for (int j = HSR_TAG_BYTES; j < WORD_BYTES; j++) begin
      tag_byte[j] = '0;
    end
    for (int j = PRP_RCT_BYTES; j < WORD_BYTES; j++) begin
      trailer_byte[j] = '0;
    end
  end

  // Each lane picks from the three window words, the tag, the trailer or zero.
  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      pos_t k;
      logic [2:0] tag_idx;
      logic [2:0] trailer_idx;
      k = {out_idx, 3'(b)};
      tag_idx = 3'(k - head_pos);
      trailer_idx = 3'(k - pad_end);
      out_data[8*b+:8] = '0;
      if (k < head_pos) begin
        out_data[8*b+:8] = win_word[1][8*b+:8];
      end else if (k < tag_end) begin
        out_data[8*b+:8] = tag_byte[tag_idx];
      end else if (k < body_end) begin
        if (shift == SHIFT_INSERT) begin
          out_data[8*b+:8] = win_word[(b<6)?0 : 1][8*((b+2)%8)+:8];
        end else begin
          out_data[8*b+:8] = win_word[(b<2)?1 : 2][8*((b+6)%8)+:8];
        end
      end else if (k < pad_end) begin
        out_data[8*b+:8] = '0;
      end else if (k < out_len) begin
        out_data[8*b+:8] = trailer_byte[trailer_idx];
      end
    end
  end

  assign need_fill = (shift == SHIFT_REMOVE) ? 2'd3 : 2'd2;
  assign can_emit = (out_idx == last_word) ? input_done :
      (input_done || (fill >= FillW'(need_fill)));
  assign emit = fmt_active && can_emit && fifo_in_ready;

  // INPUT HANDSHAKE
  logic fifo_in_valid;
  word_t fifo_in_word;
  action_t fifo_in_act;

  always_comb begin
    in_i.ready = 1'b0;
    unique case (in_state)
      IN_IDLE: begin
        if (!in_i.word.sof) begin
          in_i.ready = 1'b1;
        end else if (!fmt_active) begin
          in_i.ready = (in_i.act.fmt == FMT_DISCARD) || fifo_in_ready;
        end
      end
      IN_META: begin
        if (in_i.word.meta || fast_asis_q) begin
          in_i.ready = fifo_in_ready;
        end else begin
          in_i.ready = 1'b1;
        end
      end
      IN_ASIS:   in_i.ready = fifo_in_ready;
      IN_FORMAT: in_i.ready = (fill < FillW'(WinWords)) || !store_possible;
      default:   in_i.ready = 1'b1;
    endcase
  end

  assign take = in_i.valid && in_i.ready;
  assign plan_load = take && (in_state == IN_IDLE) && in_i.word.sof;

  always_comb begin
    fifo_in_valid = 1'b0;
    fifo_in_word  = in_i.word;
    fifo_in_act   = act_q;
    if (emit) begin
      fifo_in_valid = 1'b1;
      fifo_in_word = '0;
      fifo_in_word.data = out_data;
      if (out_idx == last_word) begin
        fifo_in_word.eof = 1'b1;
        fifo_in_word.last_bytes = last_bytes;
        fifo_in_word.err = frame_err || act_q.err;
      end
    end else if (take) begin
      unique case (in_state)
        IN_IDLE: begin
          fifo_in_valid = in_i.word.sof && (in_i.act.fmt != FMT_DISCARD);
          fifo_in_act   = in_i.act;
        end
        IN_META: fifo_in_valid = in_i.word.meta || fast_asis_q;
        IN_ASIS: fifo_in_valid = 1'b1;
        default: fifo_in_valid = 1'b0;
      endcase
      if (!in_i.word.meta && in_i.word.eof && act_q.err) begin
        fifo_in_word.err = 1'b1;
      end
    end
  end

  // INPUT STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_state <= IN_IDLE;
    end else if (take) begin
      unique case (in_state)
        IN_IDLE: begin
          if (in_i.word.sof) begin
            in_state <= (in_i.act.fmt == FMT_DISCARD) ? IN_DISCARD : IN_META;
          end
        end
        IN_META: begin
          if (!in_i.word.meta) begin
            if (in_i.word.eof) begin
              in_state <= IN_IDLE;
            end else begin
              in_state <= fast_asis_q ? IN_ASIS : IN_FORMAT;
            end
          end
        end
        default: begin
          if (in_i.word.eof) begin
            in_state <= IN_IDLE;
          end
        end
      endcase
    end
  end

  // OUTPUT FIFO
  logic [OutBits-1:0] fifo_out;
  logic [$clog2(OutDepth+1)-1:0] fifo_count;

  rsp_sync_fifo #(
      .WIDTH(OutBits),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  ({fifo_in_word, fifo_in_act}),
      .out_valid(out_o.valid),
      .out_ready(out_o.ready),
      .out_data (fifo_out),
      .count    (fifo_count)
  );

  assign {out_o.word, out_o.act} = fifo_out;

  logic unused_tagger;
  assign unused_tagger = ^{fifo_count, act_q.cut_through, act_q.ptp_event, act_q.ptp_convert,
                           act_q.ingress, act_q.len, act_q.fmt, act_q.path[3:1]};

endmodule
