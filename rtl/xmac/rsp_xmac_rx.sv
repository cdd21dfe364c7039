// XGMII receiver with start and SFD checks, lane alignment, FCS check and strip.
module rsp_xmac_rx
  import rsp_pkg::*;
  import rsp_mac_pkg::*;
  import rsp_xmac_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic      [    XGMII_W-1:0] xgmii_rxd,
    input  logic      [XGMII_LANES-1:0] xgmii_rxc,
    input  logic                        open,         // port may take a frame, synchronized
    input  logic                        fifo_flush,
    output logic                        fifo_valid,
    input  logic                        fifo_ready,
    output rx_entry_t                   fifo_data,
    output logic                        sfd_event,    // toggles the timestamp event
    output logic                        taken_high,   // the last frame taken started in lane 4
    output logic                        drop_event,   // a frame was refused for lack of room
    output logic                        busy,         // a frame is somewhere in the receiver
    output link_e                       link,
    output logic                        local_entry,
    output logic                        remote_entry
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_PREAMBLE,  // start in lane 4, SFD expected in lane 3 of the next word
    ST_DATA
  } state_e;

  // Word on its way to the FIFO, with byte 0 in lane 0
  typedef struct packed {
    logic [WORD_W-1:0] data;
    count_t            bytes;
    logic              first;
    logic              last;
    logic              err;    // a control character other than terminate ended it
    sfd_tag_t          tag;
  } aligned_t;

  localparam int HoldBytes = WORD_BYTES / 2;
  localparam int WireCountW = WIRE_COUNT_W + 1;

  // INPUT REGISTERS
  logic [    XGMII_W-1:0] rxd_q;
  logic [XGMII_LANES-1:0] rxc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rxd_q <= IDLE_WORD;
      rxc_q <= '1;
    end else begin
      rxd_q <= xgmii_rxd;
      rxc_q <= xgmii_rxc;
    end
  end

  rsp_xmac_fault u_fault (
      .clk         (clk),
      .rst_n       (rst_n),
      .rxd         (rxd_q),
      .rxc         (rxc_q),
      .link        (link),
      .local_entry (local_entry),
      .remote_entry(remote_entry)
  );

  // LANE DECODE
  logic       start_low_ok;  // start in lane 0 with the preamble and SFD behind it
  logic       start_high;  // start character in lane 4
  logic       start_high_ok;
  logic       sfd_high_ok;  // preamble end and SFD in lanes 0 to 3
  logic [3:0] ctrl_first;  // first control lane, 8 when none
  logic [3:0] ctrl_first_high;  // first control lane from lane 4 on
  logic       ctrl_is_term;
  logic       ctrl_high_is_term;

  assign start_low_ok = rxc_q == 8'h01 && rxd_q == START_WORD;
  assign start_high = rxc_q[4] && rxd_q[39:32] == XGMII_START;
  assign start_high_ok = start_high && rxc_q[7:5] == '0 && rxd_q[63:40] == {3{PREAMBLE_BYTE}};
  assign sfd_high_ok = rxc_q[3:0] == '0 && rxd_q[31:0] == {SFD_BYTE, {3{PREAMBLE_BYTE}}};

  always_comb begin
    ctrl_first = 4'd8;
    for (int i = XGMII_LANES - 1; i >= 0; i--) begin
      if (rxc_q[i]) begin
        ctrl_first = 4'(i);
      end
    end
    ctrl_first_high = 4'd8;
    for (int i = XGMII_LANES - 1; i >= HoldBytes; i--) begin
      if (rxc_q[i]) begin
        ctrl_first_high = 4'(i);
      end
    end
  end

  assign ctrl_is_term = rxd_q[ctrl_first[2:0]*8+:8] == XGMII_TERMINATE;
  assign ctrl_high_is_term = rxd_q[ctrl_first_high[2:0]*8+:8] == XGMII_TERMINATE;

  // FRAME START AND ALIGNMENT
  state_e                state;
  logic                  offset_high;  // frame bytes begin in lane 4
  logic                  first_next;
  logic     [HALF_W-1:0] hold;  // lanes 4 to 7 of the last word, frame order
  logic                  tail_valid;  // the held bytes end the frame
  count_t                tail_bytes;
  logic                  tail_err;
  sfd_tag_t              next_tag;
  sfd_tag_t              frame_tag;
  logic                  room;
  logic                  sfd_low;
  logic                  sfd_high;
  logic                  accept;
  logic                  frame_end;
  logic                  rearm_high;  // a start in lane 4 follows the end in this word
  aligned_t              aligned;
  logic                  aligned_valid;

  // A start in lane 0 may also follow an SFD that never came, or end a frame
  // as errored and begin the next.
  assign sfd_low = start_low_ok && open && (state != ST_DATA || ctrl_first == '0);
  assign sfd_high = state == ST_PREAMBLE && sfd_high_ok;
  assign accept = (sfd_low || sfd_high) && room;
  assign sfd_event = accept;
  assign drop_event = (sfd_low || sfd_high) && !room && !fifo_flush;

  // A word in a frame ends it at its first control lane. With the frame in
  // lane 4 the last four bytes wait in hold, and when more than four of the
  // word's lanes belong to the frame, the end goes out a cycle later.
  always_comb begin
    aligned_valid = 1'b0;
    aligned = '{
        data: rxd_q,
        bytes: count_t'(ctrl_first),
        first: first_next,
        last: ctrl_first != 4'd8,
        err: ctrl_first != 4'd8 && !ctrl_is_term,
        tag: frame_tag
    };
    frame_end = 1'b0;
    if (tail_valid) begin
      aligned_valid = 1'b1;
      aligned.data  = {{HALF_W{1'b0}}, hold};
      aligned.bytes = tail_bytes;
      aligned.first = 1'b0;
      aligned.last  = 1'b1;
      aligned.err   = tail_err;
    end else if (state == ST_DATA) begin
      aligned_valid = 1'b1;
      frame_end = ctrl_first != 4'd8;
      if (offset_high) begin
        aligned.data = {rxd_q[HALF_W-1:0], hold};
        if (ctrl_first > 4'(HoldBytes)) begin
          aligned.bytes = count_t'(WORD_BYTES);
          aligned.last  = 1'b0;
          aligned.err   = 1'b0;
        end else begin
          aligned.bytes = count_t'(ctrl_first) + count_t'(HoldBytes);
        end
      end
    end else if (accept && sfd_high && ctrl_first_high != 4'd8) begin
      aligned_valid = 1'b1;
      aligned.data  = {{HALF_W{1'b0}}, rxd_q[XGMII_W-1:HALF_W]};
      aligned.bytes = count_t'(ctrl_first_high) - count_t'(HoldBytes);
      aligned.first = 1'b1;
      aligned.last  = 1'b1;
      aligned.err   = !ctrl_high_is_term;
      aligned.tag   = next_tag;
    end
  end

  assign rearm_high = ctrl_first <= 4'(HoldBytes) && start_high_ok && open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      offset_high <= 1'b0;
      first_next  <= 1'b0;
      tail_valid  <= 1'b0;
      next_tag    <= '0;
      frame_tag   <= '0;
      taken_high  <= 1'b0;
    end else begin
      tail_valid <= 1'b0;
      if (aligned_valid) begin
        first_next <= 1'b0;
      end

      case (state)
        ST_IDLE: begin
          if (sfd_low) begin
            state       <= accept ? ST_DATA : ST_IDLE;
            offset_high <= 1'b0;
          end else if (start_high_ok && open) begin
            state <= ST_PREAMBLE;
          end
        end
        ST_PREAMBLE: begin
          if (sfd_high) begin
            offset_high <= 1'b1;
            if (!accept) begin
              state <= ST_IDLE;
            end else if (ctrl_first_high == 4'd8) begin
              state <= ST_DATA;
            end else begin
              state <= start_high_ok && open ? ST_PREAMBLE : ST_IDLE;
            end
          end else if (sfd_low) begin
            state       <= accept ? ST_DATA : ST_IDLE;
            offset_high <= 1'b0;
          end else begin
            state <= start_high_ok && open ? ST_PREAMBLE : ST_IDLE;
          end
        end
        default: begin
          if (frame_end) begin
            if (sfd_low) begin
              state       <= accept ? ST_DATA : ST_IDLE;
              offset_high <= 1'b0;
            end else begin
              state <= rearm_high ? ST_PREAMBLE : ST_IDLE;
            end
            if (offset_high && ctrl_first > 4'(HoldBytes)) begin
              tail_valid <= 1'b1;
              tail_bytes <= count_t'(ctrl_first) - count_t'(HoldBytes);
              tail_err   <= !ctrl_is_term;
            end
          end
        end
      endcase

      if (accept) begin
        first_next <= !(sfd_high && ctrl_first_high != 4'd8);
        frame_tag  <= next_tag;
        next_tag   <= next_tag + 1'b1;
        taken_high <= !sfd_low;
      end

      if (fifo_flush) begin
        state      <= ST_IDLE;
        tail_valid <= 1'b0;
        next_tag   <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    hold <= rxd_q[XGMII_W-1:HALF_W];
  end

  // CRC AND ALIGNED PIPELINE
  logic            valid_2;
  aligned_t        word_2;
  logic            valid_3;
  aligned_t        word_3;
  logic            valid_4;
  aligned_t        word_4;
  logic     [31:0] crc_4;

  always_ff @(posedge clk) begin
    if (!rst_n || fifo_flush) begin
      valid_2 <= 1'b0;
      valid_3 <= 1'b0;
      valid_4 <= 1'b0;
    end else begin
      valid_2 <= aligned_valid;
      valid_3 <= valid_2;
      valid_4 <= valid_3;
    end
  end

  always_ff @(posedge clk) begin
    word_2 <= aligned;
    word_3 <= word_2;
    word_4 <= word_3;
  end

  rsp_xmac_crc u_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_2),
      .in_first(word_2.first),
      .in_data (word_2.data),
      .in_bytes(word_2.bytes),
      .crc     (crc_4)
  );

  // FCS STRIP
  // Each word waits in held until the next one shows how many of its bytes
  // are FCS. The end word of a frame goes to the end register, which is
  // written out in the next cycle, when the following frame cannot yet have a
  // word of its own to write.
  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic [LAST_W-1:0] last_bytes;
    logic              sof;
    sfd_tag_t          tag;
    logic              gmii_err;
    logic              oversize;
    logic              runt;
    logic              overflow;
    logic              fcs_err;
  } end_t;

  logic                      held_valid;
  logic     [    WORD_W-1:0] held_data;
  logic     [WireCountW-1:0] wire_count;  // bytes of the frame before word_4
  logic                      cut;  // frame ended at the length limit, rest ignored
  logic                      overflowed;
  logic                      sof_written;
  sfd_tag_t                  emit_tag;
  logic                      end_valid;
  end_t                      end_word;

  logic                      first_4;
  logic     [WireCountW-1:0] count_before;
  logic     [WireCountW-1:0] count_after;
  logic                      in_cut;
  logic                      oversize_now;
  logic                      ends;
  logic                      long_end;  // more than the FCS in the last word
  logic                      emit_held;
  logic                      sof_done;
  logic                      over_before;
  end_t                      end_next;

  assign first_4 = valid_4 && word_4.first;
  assign count_before = first_4 ? '0 : wire_count;
  assign count_after = count_before + WireCountW'(word_4.bytes);
  assign in_cut = !first_4 && cut;
  assign oversize_now = valid_4 && !in_cut && !word_4.err &&
      count_before == WireCountW'(MAX_WIRE_BYTES) && word_4.bytes != '0;
  assign ends = valid_4 && !in_cut && (word_4.last || oversize_now);
  assign long_end = word_4.bytes > count_t'(FCS_BYTES) && !oversize_now;
  assign emit_held = valid_4 && !in_cut && !first_4 && held_valid && (!ends || long_end);
  assign sof_done = first_4 ? 1'b0 : sof_written;
  assign over_before = first_4 ? 1'b0 : overflowed;

  always_comb begin
    end_next = '{
        data: held_data,
        last_bytes: LAST_W'(word_4.bytes + count_t'(FCS_BYTES)),
        sof: 1'b0,
        tag: word_4.tag,
        gmii_err: word_4.err,
        oversize: oversize_now,
        runt: count_after < WireCountW'(MIN_WIRE_BYTES),
        overflow: 1'b0,
        fcs_err: crc_4 != CRC_RESIDUE
    };
    if (oversize_now) begin
      end_next.last_bytes = LAST_W'(FCS_BYTES);
    end else if (long_end) begin
      end_next.data       = word_4.data;
      end_next.last_bytes = LAST_W'(word_4.bytes - count_t'(FCS_BYTES));
    end else if (!held_valid || first_4) begin
      end_next.data       = word_4.data;
      end_next.last_bytes = '0;
    end
  end

  // OUTPUT REGISTER
  // A word that finds the register still waiting is lost and the frame is an
  // overflow. An end that finds a word of its own frame waiting turns that
  // word into the errored end. An end that finds another frame's end waiting
  // is queued as a lone errored word, since none of its words got through.
  localparam int OwedDepth = 4;

  typedef struct packed {
    sfd_tag_t    tag;
    mac_rx_evt_t cause;
  } owed_t;

  logic        out_valid;
  rx_entry_t   out_entry;
  logic        push;
  logic        out_busy;
  logic        owed_rst_n;
  logic        owed_push;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker, which asserts room at every push
  logic        owed_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        owed_valid;
  logic        owed_pop;
  owed_t       owed_in;
  owed_t       owed_head;
  logic        write_held;
  logic        write_end;
  logic        convert_end;
  logic        end_overflow;
  mac_rx_evt_t end_cause;

  assign push = out_valid && fifo_ready;
  assign out_busy = out_valid && !push;
  assign room = !fifo_flush && !owed_valid && !out_busy;

  assign owed_pop = owed_valid && !out_busy;
  assign write_held = emit_held && !owed_valid && !out_busy;
  assign write_end = end_valid && !owed_valid && !out_busy;
  assign convert_end = end_valid && !owed_valid && out_busy && !out_entry.eof &&
      out_entry.tag == end_word.tag;
  assign owed_push = end_valid && !write_end && !convert_end;
  assign end_overflow = end_word.overflow || !write_end;

  always_comb begin
    end_cause = '0;
    if (end_word.gmii_err) begin
      end_cause.gmii_err = 1'b1;
    end else if (end_word.oversize) begin
      end_cause.oversize = 1'b1;
    end else if (end_word.runt) begin
      end_cause.runt = 1'b1;
    end else if (end_overflow) begin
      end_cause.overflow = 1'b1;
    end else if (end_word.fcs_err) begin
      end_cause.fcs_err = 1'b1;
    end else begin
      end_cause.good = 1'b1;
    end
  end

  assign owed_rst_n = rst_n && !fifo_flush;
  assign owed_in = '{tag: end_word.tag, cause: end_cause};

  /* verilator lint_off PINCONNECTEMPTY */  // the checker watches the queue's room
  rsp_sync_fifo #(
      .WIDTH($bits(owed_t)),
      .DEPTH(OwedDepth)
  ) u_owed (
      .clk      (clk),
      .rst_n    (owed_rst_n),
      .in_valid (owed_push),
      .in_ready (owed_ready),
      .in_data  (owed_in),
      .out_valid(owed_valid),
      .out_ready(owed_pop),
      .out_data (owed_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid  <= 1'b0;
      wire_count  <= '0;
      cut         <= 1'b0;
      overflowed  <= 1'b0;
      sof_written <= 1'b0;
      emit_tag    <= '0;
      end_valid   <= 1'b0;
      out_valid   <= 1'b0;
    end else begin
      end_valid <= 1'b0;
      if (push) begin
        out_valid <= 1'b0;
      end

      if (valid_4) begin
        if (first_4) begin
          emit_tag <= word_4.tag;
        end
        if (!in_cut) begin
          wire_count <= count_after;
          held_valid <= !ends;
        end
        cut <= in_cut || oversize_now;
        overflowed <= over_before;
        sof_written <= sof_done;
      end

      if (emit_held) begin
        if (write_held) begin
          out_valid   <= 1'b1;
          sof_written <= 1'b1;
        end else begin
          overflowed <= 1'b1;
        end
      end

      if (ends) begin
        end_valid <= 1'b1;
      end

      if (owed_pop || write_end) begin
        out_valid <= 1'b1;
      end

      if (fifo_flush) begin
        held_valid <= 1'b0;
        end_valid  <= 1'b0;
        out_valid  <= 1'b0;
      end
    end
  end

  // The end register takes the frame's state after this cycle's write.
  always_ff @(posedge clk) begin
    if (valid_4 && !in_cut) begin
      held_data <= word_4.data;
    end

    if (ends) begin
      end_word          <= end_next;
      end_word.sof      <= !(sof_done || write_held);
      end_word.tag      <= first_4 ? word_4.tag : emit_tag;
      end_word.overflow <= over_before || (emit_held && !write_held);
    end

    if (owed_pop) begin
      out_entry <= '{
          data: '0,
          sof: 1'b1,
          eof: 1'b1,
          last_bytes: '0,
          err: 1'b1,
          tag: owed_head.tag,
          cause: owed_head.cause
      };
    end else if (write_end) begin
      out_entry <= '{
          data: end_word.data,
          sof: end_word.sof,
          eof: 1'b1,
          last_bytes: end_word.last_bytes,
          err: !end_cause.good,
          tag: end_word.tag,
          cause: end_cause
      };
    end else if (convert_end) begin
      out_entry.eof   <= 1'b1;
      out_entry.err   <= 1'b1;
      out_entry.cause <= end_cause;
    end else if (write_held) begin
      out_entry <= '{
          data: held_data,
          sof: !sof_done,
          eof: 1'b0,
          last_bytes: '0,
          err: 1'b0,
          tag: emit_tag,
          cause: '0
      };
    end
  end

  assign fifo_valid = out_valid;
  assign fifo_data = out_entry;

  assign busy = state != ST_IDLE || tail_valid || valid_2 || valid_3 || valid_4 || held_valid ||
      end_valid || out_valid || owed_valid;

endmodule
