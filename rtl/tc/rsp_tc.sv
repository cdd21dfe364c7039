// Transparent clock: rewrites the correctionField of PTP event frames on their way to the MAC.
module rsp_tc
  import rsp_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */  // every port's rewriter is the same
    parameter int PORT = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tx_in_reset,  // transmit side of the egress MAC in reset
          rsp_stream_if.snk in_i,
          rsp_stream_if.src out_o,
          rsp_ts_if.snk     tx_ts_i,
          rsp_cfg_if.user   cfg,
          rsp_ts_if.src     req_ts_o      // transmit time of a generated Pdelay_Req
);

  localparam int WordIdxW = 4;
  localparam int OwedW = 4;
  localparam int TimeoutW = 13;  // 8,192 cycles, longer than a maximum frame on the wire
  localparam int HeaderPosW = 7;
  localparam int CorrW = 64;
  localparam int PotBytes = 10;
  localparam int HalfW = CorrW / 2;
  localparam int ResHighW = META_TS_W - HalfW;
  localparam int TopW = CorrW - HalfW - ResHighW;  // correctionField bits above the residence
  localparam int ChunkW = 16;  // width of the last adds, which follow the egress event
  localparam int LinkW = 32;

  typedef enum logic [2:0] {
    LAYOUT_NONE,
    LAYOUT_PLAIN,
    LAYOUT_VLAN,
    LAYOUT_HSR,
    LAYOUT_VLAN_HSR
  } layout_e;

  typedef enum logic [1:0] {
    TC_PASS,   // words pass straight through
    TC_WAIT,   // correctionField words held, waiting for the egress time
    TC_SEND0,  // first held word offered
    TC_SEND1   // second held word offered
  } tc_state_e;

  tc_state_e state;

  // FRAME CONTEXT
  action_t act_q;
  logic [META_TS_W-1:0] rx_res;
  logic rx_valid;
  logic [CorrW-1:0] fu_corr;
  logic [SEC_W-1:0] pot_sec;
  logic [NS_W-1:0] pot_ns;
  logic [1:0] meta_idx;
  logic [WordIdxW-1:0] word_idx;
  logic force_err;

  logic take;
  logic meta_take;
  logic data_take;
  meta0_t meta0;

  assign take = in_i.valid && in_i.ready;
  assign meta_take = take && in_i.word.meta;
  assign data_take = take && !in_i.word.meta;
  assign meta0 = meta0_t'(in_i.word.data);

  always_ff @(posedge clk) begin
    if (meta_take && in_i.word.sof) begin
      act_q    <= in_i.act;
      rx_res   <= meta0.rx_res;
      rx_valid <= meta0.rx_valid;
    end
    if (meta_take && !in_i.word.sof) begin
      unique case (meta_idx)
        2'd1: fu_corr <= in_i.word.data;
        2'd2: pot_sec <= in_i.word.data[SEC_W-1:0];
        default: pot_ns <= in_i.word.data[NS_W-1:0];
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_idx <= '0;
      word_idx <= '0;
    end else if (meta_take) begin
      meta_idx <= in_i.word.sof ? 2'd1 : meta_idx + 1'b1;
      word_idx <= '0;
    end else if (data_take && (word_idx != '1)) begin
      word_idx <= word_idx + 1'b1;
    end
  end

  // LAYOUT
  // The layout and the position of the PTP header are registered as words 1
  // and 2 go by, and cleared at every sof, so the field positions depend on
  // flops alone and stay off the paths from the input word to its ready and
  // to the MAC. Only the plain layout is known while word 2 is on the input,
  // and it is the only one that needs it.
  logic ether1_vlan;
  logic ether1_hsr;
  logic [3:0] msg_plain;
  logic [3:0] msg_vlan;
  logic [3:0] msg_hsr;
  logic [3:0] msg_vlan_hsr;
  layout_e layout;
  logic [HeaderPosW-1:0] ptp_pos;  // frame byte holding messageType
  logic [3:0] msg_type;

  function automatic logic [15:0] be16(input logic [WORD_W-1:0] data, input int lane);
    return {data[8*lane+:8], data[8*(lane+1)+:8]};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layout      <= LAYOUT_NONE;
      ptp_pos     <= '0;
      ether1_vlan <= 1'b0;
      ether1_hsr  <= 1'b0;
    end else if (meta_take && in_i.word.sof) begin
      layout      <= LAYOUT_NONE;
      ptp_pos     <= '0;
      ether1_vlan <= 1'b0;
      ether1_hsr  <= 1'b0;
    end else if (data_take) begin
      unique case (word_idx)
        4'd1: begin
          ether1_vlan <= be16(in_i.word.data, 4) == ETH_VLAN;
          ether1_hsr  <= be16(in_i.word.data, 4) == ETH_HSR;
          if (be16(in_i.word.data, 4) == ETH_PTP) begin
            layout  <= LAYOUT_PLAIN;
            ptp_pos <= 7'd14;
          end
        end
        4'd2: begin
          if (ether1_hsr && be16(in_i.word.data, 2) == ETH_PTP) begin
            layout  <= LAYOUT_HSR;
            ptp_pos <= 7'd20;
          end else if (ether1_vlan && be16(in_i.word.data, 0) == ETH_PTP) begin
            layout  <= LAYOUT_VLAN;
            ptp_pos <= 7'd18;
          end else if (ether1_vlan && be16(
                  in_i.word.data, 0
              ) == ETH_HSR && be16(
                  in_i.word.data, 6
              ) == ETH_PTP) begin
            layout  <= LAYOUT_VLAN_HSR;
            ptp_pos <= 7'd24;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (data_take) begin
      unique case (word_idx)
        4'd1: begin
          msg_plain <= in_i.word.data[51:48];
        end
        4'd2: begin
          msg_vlan <= in_i.word.data[19:16];
          msg_hsr  <= in_i.word.data[35:32];
        end
        4'd3: msg_vlan_hsr <= in_i.word.data[3:0];
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    unique case (layout)
      LAYOUT_PLAIN: msg_type = msg_plain;
      LAYOUT_VLAN: msg_type = msg_vlan;
      LAYOUT_HSR: msg_type = msg_hsr;
      LAYOUT_VLAN_HSR: msg_type = msg_vlan_hsr;
      default: msg_type = '0;
    endcase
  end

  // HOLD
  word_t hold[2];
  logic [WordIdxW-1:0] hold_first;  // word index of hold[0]
  logic two_words;
  logic hold_count;
  logic rewrite;
  logic hold_word;
  logic hold_last;
  logic keep_corr;  // generated Pdelay_Req: held for its egress time only
  logic [HeaderPosW-1:0] corr_pos;

  assign corr_pos = ptp_pos + 7'd8;
  assign rewrite = act_q.ptp_event && rx_valid && (layout != LAYOUT_NONE);
  assign hold_word = rewrite && (state == TC_PASS) &&
      (word_idx == WordIdxW'(corr_pos[HeaderPosW-1:3]) + WordIdxW'(hold_count));
  assign hold_last = hold_word && (!two_words || hold_count || in_i.word.eof);
  assign two_words = corr_pos[2:0] != '0;

  always_ff @(posedge clk) begin
    if (data_take && hold_word) begin
      hold[hold_count] <= in_i.word;
      if (!hold_count) begin
        hold_first <= word_idx;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keep_corr <= 1'b0;
    end else if (data_take && hold_word && !hold_count) begin
      keep_corr <= msg_type == PTP_PDELAY_REQ;
    end
  end

  // OUTPUT REWRITE
  logic release_word;
  logic [CorrW-1:0] new_corr;
  logic [7:0] pot_byte[16];  // ten bytes used, the rest zero
  word_t rewrite_in;
  logic [WordIdxW-1:0] rewrite_idx;
  logic [WORD_W-1:0] rewrite_out;
  logic convert;

  assign convert = rewrite && act_q.ptp_convert;
  assign release_word = (state == TC_SEND0) || (state == TC_SEND1);
  assign rewrite_in = (state == TC_SEND1) ? hold[1] : (release_word ? hold[0] : in_i.word);
  assign rewrite_idx = (state == TC_SEND1) ? hold_first + 1'b1 :
      (release_word ? hold_first : word_idx);

  for (genvar j = 0; j < 6; j++) begin : g_pot_sec
    assign pot_byte[j] = pot_sec[SEC_W-1-8*j-:8];
  end
  for (genvar j = 0; j < 4; j++) begin : g_pot_ns
    assign pot_byte[6+j] = pot_ns[NS_W-1-8*j-:8];
  end
  for (genvar j = PotBytes; j < 16; j++) begin : g_pot_pad
    assign pot_byte[j] = '0;
  end

  // Conversion writes the twoStep flag and the originTimestamp wherever they
  // fall, and a released word also gets the new correctionField.
  always_comb begin
    rewrite_out = rewrite_in.data;
    for (int b = 0; b < WORD_BYTES; b++) begin
      logic [HeaderPosW-1:0] k;
      logic [2:0] from_corr;
      logic [3:0] from_origin;
      k = {rewrite_idx, 3'(b)};
      from_corr = 3'(k - corr_pos);
      from_origin = 4'(k - (ptp_pos + 7'd34));
      if (convert && (k == ptp_pos + 7'd6)) begin
        rewrite_out[8*b+1] = 1'b0;
      end
      if (convert && (k >= ptp_pos + 7'd34) && (k < ptp_pos + 7'd44)) begin
        rewrite_out[8*b+:8] = pot_byte[from_origin];
      end
      if (release_word && (k >= corr_pos) && (k < corr_pos + 7'd8)) begin
        rewrite_out[8*b+:8] = new_corr[CorrW-1-8*from_corr-:8];
      end
    end
  end

  // CORRECTION ARITHMETIC
  logic [7:0] hold_byte[2*WORD_BYTES];
  logic [CorrW-1:0] old_corr;
  logic [CorrW-1:0] old_corr_q;
  logic [LinkW-1:0] link_add;  // signed
  logic [LinkW-1:0] link_add_q;
  logic [CorrW-1:0] fu_add;  // Follow_Up correction of a converted Sync, else zero
  logic [HalfW+1:0] base_low;  // low half, carries of three operands on top
  logic [CorrW-1:0] sum_base;
  logic [META_TS_W-1:0] egress_res;
  logic [HalfW:0] res_low;  // low half, borrow on top
  logic [ResHighW-1:0] res_high;  // high half before the borrow
  logic [HalfW-1:0] res_low_q;
  logic [ResHighW-1:0] res_high_net;  // high half with the borrow taken
  logic [ChunkW:0] corr_low;  // bits 15:0, carry on top
  logic [ChunkW:0] corr_low_hi;  // bits 31:16 without the carry of bits 15:0, carry on top
  logic [ChunkW:0] corr_low_hi_up;  // the same with that carry
  logic [ChunkW:0] low_hi_sum;
  logic [ResHighW:0] corr_mid;  // bits 47:32 without the carry of the low half, carry on top
  logic [ResHighW:0] corr_mid_up;  // the same with that carry
  logic [TopW-1:0] corr_top;  // bits 63:48 without a carry from below
  logic [TopW-1:0] corr_top_up;  // the same plus one
  logic [ResHighW:0] mid_sum;
  logic operands_valid;
  logic base_half_valid;
  logic sum_base_valid;
  logic res_half_valid;
  logic res_valid;
  logic corr_half_valid;
  logic corr_valid;
  logic event_in;
  logic [OwedW-1:0] owed;  // frames started on the wire whose egress event is not in
  logic sof_sent;
  logic frame_dropped;  // the MAC drops the current frame
  logic lost;
  logic [TimeoutW-1:0] wait_cycles;
  logic timed_out;

  for (genvar k = 0; k < WORD_BYTES; k++) begin : g_hold_byte
    assign hold_byte[k] = hold[0].data[8*k+:8];
    assign hold_byte[WORD_BYTES+k] = hold[1].data[8*k+:8];
  end

  always_comb begin
    for (int j = 0; j < 8; j++) begin
      old_corr[CorrW-1-8*j-:8] = hold_byte[4'(corr_pos[2:0])+4'(j)];
    end
  end

  // Link delay belongs to a Sync that came in on a GMII port. A Pdelay_Resp
  // and a generator Sync take the turnaround or generation time alone.
  always_comb begin
    link_add = '0;
    for (int p = 0; p < NUM_GMII; p++) begin
      if ((msg_type == PTP_SYNC) && (act_q.ingress == port_t'(p))) begin
        link_add = cfg.tport[p].link_delay;
      end
    end
  end

  // Every add is split into 32-bit halves with the carry registered between
  // them. The high halves read operands that are still held (the words, the
  // frame context, the sample of both times), so they need no delay copies.
  // The borrow of the residence is taken in a stage of its own. The last add
  // is done in 16-bit chunks, each with and without the carry from below
  // (bits 63:48 are only incremented, as the residence ends at bit 47), and
  // the carries pick the chunks in the next cycle. So no stage after the
  // egress event chains two adds or adds more than 17 bits.
  always_ff @(posedge clk) begin
    old_corr_q <= old_corr;
    link_add_q <= link_add;
    fu_add <= act_q.ptp_convert ? fu_corr : '0;
    base_low <= {2'b00, old_corr_q[HalfW-1:0]} + {2'b00, link_add_q} + {2'b00, fu_add[HalfW-1:0]};
    sum_base <= {
      old_corr_q[CorrW-1:HalfW] + fu_add[CorrW-1:HalfW] - HalfW'(link_add_q[LinkW-1]) +
          HalfW'(base_low[HalfW+1:HalfW]),
      base_low[HalfW-1:0]
    };
    res_low <= {1'b0, egress_res[HalfW-1:0]} - {1'b0, rx_res[HalfW-1:0]};
    res_high <= egress_res[META_TS_W-1:HalfW] - rx_res[META_TS_W-1:HalfW];
    res_low_q <= res_low[HalfW-1:0];
    res_high_net <= res_high - ResHighW'(res_low[HalfW]);
    corr_low <= {1'b0, sum_base[ChunkW-1:0]} + {1'b0, res_low_q[ChunkW-1:0]};
    corr_low_hi <= {1'b0, sum_base[ChunkW+:ChunkW]} + {1'b0, res_low_q[ChunkW+:ChunkW]};
    corr_low_hi_up <= {1'b0, sum_base[ChunkW+:ChunkW]} + {1'b0, res_low_q[ChunkW+:ChunkW]} + 1'b1;
    corr_mid <= {1'b0, sum_base[HalfW+:ResHighW]} + {1'b0, res_high_net};
    corr_mid_up <= {1'b0, sum_base[HalfW+:ResHighW]} + {1'b0, res_high_net} + 1'b1;
    corr_top <= sum_base[CorrW-1-:TopW];
    corr_top_up <= sum_base[CorrW-1-:TopW] + 1'b1;
    if ((state == TC_WAIT) && corr_half_valid && !corr_valid) begin
      new_corr <= {
        mid_sum[ResHighW] ? corr_top_up : corr_top,
        mid_sum[ResHighW-1:0],
        low_hi_sum[ChunkW-1:0],
        corr_low[ChunkW-1:0]
      };
    end
  end

  assign low_hi_sum = corr_low[ChunkW] ? corr_low_hi_up : corr_low_hi;
  assign mid_sum = low_hi_sum[ChunkW] ? corr_mid_up : corr_mid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operands_valid  <= 1'b0;
      base_half_valid <= 1'b0;
      sum_base_valid  <= 1'b0;
      res_half_valid  <= 1'b0;
      res_valid       <= 1'b0;
      corr_half_valid <= 1'b0;
      corr_valid      <= 1'b0;
    end else begin
      operands_valid <= state == TC_WAIT;
      base_half_valid <= (state == TC_WAIT) && operands_valid;
      sum_base_valid <= (state == TC_WAIT) && base_half_valid;
      res_half_valid <= (state == TC_WAIT) && event_in;
      res_valid <= (state == TC_WAIT) && res_half_valid;
      corr_half_valid <= (state == TC_WAIT) && sum_base_valid && res_valid;
      corr_valid <= (state != TC_PASS) && (corr_valid || ((state == TC_WAIT) && corr_half_valid));
    end
  end

  // EGRESS EVENTS
  logic out_take;
  logic sof_out;

  assign out_take = out_o.valid && out_o.ready;
  assign sof_out  = out_take && out_o.word.sof;

  always_ff @(posedge clk) begin
    if (tx_ts_i.valid) begin
      egress_res <= tx_ts_i.ts.res[META_TS_W-1:0];
    end
  end

  // A transmit reset drops every frame handed to the MAC and kills their
  // events. A sof taken in a reset cycle still counts, because the MAC drops
  // it only if the reset is also seen when the word leaves its input register
  // in the next cycle, and this count is then cleared again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
    end else if (tx_in_reset) begin
      owed <= OwedW'(sof_out);
    end else if (timed_out) begin
      owed <= '0;
    end else if (sof_out && !(tx_ts_i.valid && owed != '0)) begin
      owed <= (owed == '1) ? owed : owed + 1'b1;
    end else if (!sof_out && tx_ts_i.valid && (owed != '0)) begin
      owed <= owed - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sof_sent <= 1'b0;
    end else if (meta_take && in_i.word.sof) begin
      sof_sent <= 1'b0;
    end else if (sof_out) begin
      sof_sent <= 1'b1;
    end
  end

  // DROPPED FRAME
  // A reset seen after the cycle that took the sof finds the frame open in the
  // MAC, which drops it to its eof, so its held words need no event.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_dropped <= 1'b0;
    end else if (meta_take && in_i.word.sof) begin
      frame_dropped <= 1'b0;
    end else if (tx_in_reset && sof_sent) begin
      frame_dropped <= 1'b1;
    end
  end

  assign lost = frame_dropped || (tx_in_reset && sof_sent);
  assign event_in = sof_sent && (owed == '0) && !lost;

  // Last resort if an event never comes for a frame the MAC has not dropped.
  // The held words leave unchanged and the frame is marked errored. Events
  // still owed are written off.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_cycles <= '0;
    end else if (state == TC_WAIT) begin
      wait_cycles <= wait_cycles + 1'b1;
    end else begin
      wait_cycles <= '0;
    end
  end

  assign timed_out = (state == TC_WAIT) && (wait_cycles == '1);

  // STATE
  logic short_hold;  // the frame ended inside the correctionField

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= TC_PASS;
      hold_count <= 1'b0;
      short_hold <= 1'b0;
      force_err  <= 1'b0;
    end else begin
      if (meta_take && in_i.word.sof) begin
        force_err <= in_i.act.ptp_event && !meta0.rx_valid;
      end
      unique case (state)
        TC_PASS: begin
          if (data_take && hold_word) begin
            hold_count <= !hold_last;
            if (hold_last) begin
              state      <= TC_WAIT;
              short_hold <= in_i.word.eof;
            end
          end
        end
        TC_WAIT: begin
          if (short_hold || timed_out || lost) begin
            state     <= TC_SEND0;
            force_err <= 1'b1;
          end else if (corr_valid) begin
            state <= TC_SEND0;
          end
        end
        TC_SEND0: begin
          if (out_take) begin
            state <= (two_words && !hold[0].eof) ? TC_SEND1 : TC_PASS;
          end
        end
        default: begin
          if (out_take) begin
            state <= TC_PASS;
          end
        end
      endcase
    end
  end

  // STREAMS
  logic corr_written;

  assign corr_written = corr_valid && !force_err && !keep_corr;

  // TRANSMIT TIME OF A GENERATED PDELAY_REQ
  // Only the peer delay unit sends a Pdelay_Req with ptp_event, so the
  // egress time of every such frame goes back to it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_ts_o.valid <= 1'b0;
    end else begin
      req_ts_o.valid <= (state == TC_WAIT) && !short_hold && !timed_out && !lost && corr_valid &&
          keep_corr;
    end
  end

  always_ff @(posedge clk) begin
    req_ts_o.ts <= '{res: RES_W'(egress_res), ptp: '0};
  end

  always_comb begin
    in_i.ready = 1'b0;
    if (in_i.word.meta) begin
      in_i.ready = (state == TC_PASS);
    end else if (state == TC_PASS) begin
      in_i.ready = hold_word || out_o.ready;
    end
  end

  always_comb begin
    out_o.valid = release_word || ((state == TC_PASS) && in_i.valid && !in_i.word.meta && !hold_word);
    // A frame without its receive time passes unheld with a bad FCS, so it must not ask the MAC
    // for a timed start.
    out_o.act = act_q;
    out_o.act.ptp_event = act_q.ptp_event && rx_valid;
    out_o.word = rewrite_in;
    out_o.word.data = (release_word && !corr_written) ? rewrite_in.data : rewrite_out;
    out_o.word.sof = !release_word && (word_idx == '0);
    out_o.word.meta = 1'b0;
    out_o.word.err = rewrite_in.err || (rewrite_in.eof && force_err);
  end

  logic unused_tc;
  assign unused_tc = ^{act_q, meta0, tx_ts_i.ts.res[RES_W-1:META_TS_W], tx_ts_i.ts.ptp};

endmodule
