// Egress reader of one port: follows a frame's chain behind its writer.
module rsp_bufmgr_rd
  import rsp_pkg::*;
#(
    parameter int POS_W = 8,
    parameter int RD_LAT = 3,
    parameter int OUT_DEPTH = 4,
    parameter bit WHOLE_FRAMES = 1'b0,  // the frame FIFO of port 4 is used when wide
    parameter int FRAME_DEPTH = 256,
    parameter int ACT_DEPTH = 16,  // actions of frames read ahead into the frame FIFO
    localparam int OutCountW = $clog2(OUT_DEPTH + 1),
    localparam int LevelW = $clog2(FRAME_DEPTH + 1)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              wide,        // two words a slot
    output logic [LevelW-1:0] frame_level, // words in the frame FIFO

    // DEQUEUE
    input  logic bind_ok,    // the egress is ready for the next frame
    input  logic deq_valid,
    output logic deq_ready,
    input  enq_t deq_entry,

    // STREAM OUT
    output logic    out_valid,
    input  logic    out_ready,
    output word_t   out_word,
    output action_t out_act,

    // FRAME STATUS
    output logic    st_req,
    input  logic    st_gnt,
    output handle_t st_handle,
    input  logic    st_end,
    input  flen_t   st_len,
    input  logic    st_err,

    // WRITER PROGRESS
    input logic    [NUM_PORTS-1:0]            live_active,
    input handle_t                            live_handle[NUM_PORTS],
    input logic    [NUM_PORTS-1:0][POS_W-1:0] live_pos,
    input logic    [NUM_PORTS-1:0]            live_ended,
    input flen_t                              live_len   [NUM_PORTS],
    input logic    [NUM_PORTS-1:0]            live_err,

    // LINK READ
    output logic  link_req,
    input  logic  link_gnt,
    output cell_t link_addr,
    input  cell_t link_rdata,

    // BUFFER READ
    output logic                   buf_req,
    output logic                   buf_pair,
    input  logic                   buf_gnt,
    output buf_addr_t              buf_addr,
    input  logic      [WORD_W-1:0] buf_rdata0,
    input  logic      [WORD_W-1:0] buf_rdata1,

    // COPY DONE
    output logic    done_req,
    input  logic    done_gnt,
    output handle_t done_handle
);

  localparam int CellIdxW = POS_W - CELL_WORD_W;

  typedef enum logic [1:0] {
    RD_IDLE,
    RD_STATUS,
    RD_STWAIT,
    RD_READ
  } rd_state_e;

  typedef struct packed {
    logic              valid;
    logic              sof;
    logic              eof;
    logic              meta;
    logic [LAST_W-1:0] last_bytes;
    logic              err;
  } flags_t;

  rd_state_e                 state;
  handle_t                   handle;
  logic                      convert;  // metadata words 1 to 3 are sent
  port_t                     ingress;
  logic      [    POS_W-1:0] pos;
  logic      [ CellIdxW-1:0] base_idx;
  cell_t                     cur;
  cell_t                     next_cell;
  logic                      next_valid;
  logic                      link_wait;
  logic      [    POS_W-1:0] limit;
  logic                      ended;
  flen_t                     len;
  logic                      err;
  logic      [OutCountW-1:0] inflight;
  flags_t                    pipe0                                      [RD_LAT];
  flags_t                    pipe1                                      [RD_LAT];

  logic                      done_pending;
  logic                      disc_pending;
  handle_t                   disc_handle;

  logic                      is_discard;
  logic                      take;
  logic                      take_frame;
  logic                      take_discard;
  logic                      act_in_ready;
  logic      [          1:0] act_count;
  logic      [OutCountW-1:0] out_count;
  logic                      out_pop;
  logic                      st_wait_q;

  logic      [    POS_W-1:0] npos;
  logic      [    POS_W-1:0] avail;
  logic      [    POS_W-1:0] pos_next;
  logic      [    POS_W-1:0] next_cell_start;
  logic                      in_cell;
  logic                      is_last;
  logic                      is_last_pair;
  logic                      issue;
  logic                      issue_pair;
  logic                      room;
  logic                      room_pair;
  logic                      chase;
  logic                      writer_active;
  handle_t                   writer_handle;
  logic      [    POS_W-1:0] writer_pos;
  logic                      writer_ended;
  flen_t                     writer_len;
  logic                      writer_err;
  flags_t                    flags0;
  flags_t                    flags1;
  logic                      frame_done_gnt;

  // TAKE
  assign is_discard = deq_entry.action.fmt == FMT_DISCARD;
  assign deq_ready = is_discard ? !disc_pending :
      (state == RD_IDLE && !done_pending && act_in_ready && bind_ok);
  assign take = deq_valid && deq_ready;
  assign take_frame = take && !is_discard;
  assign take_discard = take && is_discard;

  // POSITIONS
  assign npos = POS_W'(META_WORDS) + POS_W'((len + flen_t'(WORD_BYTES - 1)) >> 3);
  assign avail = ended ? npos : limit;
  assign pos_next = (pos == '0 && !convert) ? POS_W'(META_WORDS) : pos + 1'b1;
  assign in_cell = pos[POS_W-1:CELL_WORD_W] == base_idx;
  assign next_cell_start = {base_idx + 1'b1, {CELL_WORD_W{1'b0}}};
  assign is_last = ended && pos_next >= npos;
  assign is_last_pair = ended && pos + POS_W'(2) >= npos;
  logic frames_on;

  assign frames_on = WHOLE_FRAMES && wide;

  always_comb begin
    if (frames_on) begin
      room = (LevelW + 1)'(inflight) + (LevelW + 1)'(frame_level) < (LevelW + 1)'(FRAME_DEPTH);
      room_pair = (LevelW + 1)'(inflight) + (LevelW + 1)'(frame_level) + 1'b1 <
          (LevelW + 1)'(FRAME_DEPTH);
    end else begin
      room = (OutCountW + 1)'(inflight) + (OutCountW + 1)'(out_count) < (OutCountW + 1)'(OUT_DEPTH);
      room_pair = (OutCountW + 1)'(inflight) + (OutCountW + 1)'(out_count) + 1'b1 <
          (OutCountW + 1)'(OUT_DEPTH);
    end
  end

  // A pair is two neighbouring words of one cell, both already written.
  assign buf_req = state == RD_READ && pos < avail && in_cell && room;
  assign buf_pair = wide && pos_next == pos + 1'b1 && pos + 1'b1 < avail && !is_last &&
      pos[CELL_WORD_W-1:0] != '1 && room_pair;
  assign buf_addr = {cur, pos[CELL_WORD_W-1:0]};
  assign issue = buf_req && buf_gnt;
  assign issue_pair = issue && buf_pair;

  assign link_req = state == RD_READ && !next_valid && !link_wait && avail > next_cell_start;
  assign link_addr = cur;

  assign st_req = state == RD_STATUS;
  assign st_handle = handle;

  // WRITER CHASE
  always_comb begin
    writer_active = 1'b0;
    writer_handle = '0;
    writer_pos    = '0;
    writer_ended  = 1'b0;
    writer_len    = '0;
    writer_err    = 1'b0;
    for (int w = 0; w < NUM_PORTS; w++) begin
      if (ingress == port_t'(w)) begin
        writer_active = live_active[w];
        writer_handle = live_handle[w];
        writer_pos    = live_pos[w];
        writer_ended  = live_ended[w];
        writer_len    = live_len[w];
        writer_err    = live_err[w];
      end
    end
  end

  assign chase = state != RD_IDLE && !ended && writer_active && writer_handle == handle;

  always_comb begin
    flags0            = '0;
    flags0.valid      = issue;
    flags0.sof        = pos == '0;
    flags0.meta       = pos < POS_W'(META_WORDS);
    flags0.eof        = is_last;
    flags0.err        = flags0.eof && err;
    flags0.last_bytes = (flags0.eof && !flags0.meta) ? len[LAST_W-1:0] : '0;
    flags1            = '0;
    flags1.valid      = issue_pair;
    flags1.meta       = pos + 1'b1 < POS_W'(META_WORDS);
    flags1.eof        = is_last_pair;
    flags1.err        = is_last_pair && err;
    flags1.last_bytes = (is_last_pair && !flags1.meta) ? len[LAST_W-1:0] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= RD_IDLE;
      handle       <= '0;
      convert      <= 1'b0;
      ingress      <= '0;
      pos          <= '0;
      base_idx     <= '0;
      cur          <= '0;
      next_cell    <= '0;
      next_valid   <= 1'b0;
      link_wait    <= 1'b0;
      limit        <= '0;
      ended        <= 1'b0;
      len          <= '0;
      err          <= 1'b0;
      st_wait_q    <= 1'b0;
      done_pending <= 1'b0;
    end else begin
      st_wait_q <= st_gnt;

      unique case (state)
        RD_IDLE: begin
          if (take_frame) begin
            state      <= RD_STATUS;
            handle     <= deq_entry.handle;
            convert    <= deq_entry.action.ptp_convert;
            ingress    <= deq_entry.action.ingress;
            pos        <= '0;
            base_idx   <= '0;
            cur        <= deq_entry.handle;
            next_valid <= 1'b0;
            limit      <= '0;
            ended      <= 1'b0;
            len        <= '0;
            err        <= 1'b0;
          end
        end
        RD_STATUS: begin
          if (st_gnt) begin
            state <= RD_STWAIT;
          end
        end
        RD_STWAIT: begin
          state <= RD_READ;
        end
        default: begin
          if (issue_pair) begin
            pos <= pos + POS_W'(2);
            if (is_last_pair) begin
              state        <= RD_IDLE;
              done_pending <= 1'b1;
            end
          end else if (issue) begin
            pos <= pos_next;
            if (is_last) begin
              state        <= RD_IDLE;
              done_pending <= 1'b1;
            end
          end
          if (!in_cell && next_valid) begin
            cur        <= next_cell;
            base_idx   <= base_idx + 1'b1;
            next_valid <= 1'b0;
          end
        end
      endcase

      // The status read and the writer's registers cover each other. A frame
      // ends either before the status read or while its writer still shows it.
      if (chase) begin
        limit <= writer_pos;
        if (writer_ended) begin
          ended <= 1'b1;
          len   <= writer_len;
          err   <= writer_err;
        end
      end
      if (st_wait_q && st_end && !ended) begin
        ended <= 1'b1;
        len   <= st_len;
        err   <= st_err;
      end

      if (link_gnt) begin
        link_wait <= 1'b1;
      end
      if (link_wait) begin
        link_wait  <= 1'b0;
        next_cell  <= link_rdata;
        next_valid <= 1'b1;
      end

      if (frame_done_gnt) begin
        done_pending <= 1'b0;
      end
    end
  end

  // COPY DONE
  // Frame copies go first. A discarded copy is taken at any time, so that drops
  // at the queue never wait for the frame on the wire.
  assign done_req = done_pending || disc_pending;
  assign done_handle = done_pending ? handle : disc_handle;
  assign frame_done_gnt = done_gnt && done_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      disc_pending <= 1'b0;
      disc_handle  <= '0;
    end else begin
      if (done_gnt && !done_pending) begin
        disc_pending <= 1'b0;
      end
      if (take_discard) begin
        disc_pending <= 1'b1;
        disc_handle  <= deq_entry.handle;
      end
    end
  end

  // READ PIPE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < RD_LAT; i++) begin
        pipe0[i] <= '0;
        pipe1[i] <= '0;
      end
      inflight <= '0;
    end else begin
      pipe0[0] <= flags0;
      pipe1[0] <= flags1;
      for (int i = 1; i < RD_LAT; i++) begin
        pipe0[i] <= pipe0[i-1];
        pipe1[i] <= pipe1[i-1];
      end
      inflight <= inflight + OutCountW'(issue) + OutCountW'(issue_pair) -
          OutCountW'(pipe0[RD_LAT-1].valid) - OutCountW'(pipe1[RD_LAT-1].valid);
    end
  end

  // OUTPUT
  word_t in_word0;
  word_t in_word1;
  word_t unused_second;

  assign in_word0 = '{
          data: buf_rdata0,
          sof: pipe0[RD_LAT-1].sof,
          eof: pipe0[RD_LAT-1].eof,
          meta: pipe0[RD_LAT-1].meta,
          last_bytes: pipe0[RD_LAT-1].last_bytes,
          err: pipe0[RD_LAT-1].err
      };
  assign in_word1 = '{
          data: buf_rdata1,
          sof: 1'b0,
          eof: pipe1[RD_LAT-1].eof,
          meta: pipe1[RD_LAT-1].meta,
          last_bytes: pipe1[RD_LAT-1].last_bytes,
          err: pipe1[RD_LAT-1].err
      };

  logic  [1:0] push;
  logic        small_valid;
  word_t       small_word;

  assign push = 2'(pipe0[RD_LAT-1].valid) + 2'(pipe1[RD_LAT-1].valid);

  rsp_bufmgr_fifo #(
      .WIDTH($bits(word_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (frames_on ? 2'd0 : push),
      .in_data0 (in_word0),
      .in_data1 (in_word1),
      .pop      (2'(out_pop && !frames_on)),
      .out_data0(small_word),
      .out_data1(unused_second),
      .count    (out_count)
  );

  assign small_valid = out_count != '0;

  // FRAME FIFO
  if (WHOLE_FRAMES) begin : g_frames
    logic  frames_valid;
    word_t frames_word;

    rsp_bufmgr_frame_fifo #(
        .DEPTH(FRAME_DEPTH)
    ) u_frames (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (frames_on ? push : 2'd0),
        .in_word0 (in_word0),
        .in_word1 (in_word1),
        .out_valid(frames_valid),
        .out_ready(out_ready && frames_on),
        .out_word (frames_word),
        .level    (frame_level)
    );

    assign out_valid = frames_on ? frames_valid : small_valid;
    assign out_word  = frames_on ? frames_word : small_word;
  end else begin : g_no_frames
    assign frame_level = '0;
    assign out_valid   = small_valid;
    assign out_word    = small_word;
  end

  assign out_pop = out_valid && out_ready;

  // ACTION FIFO
  // Two actions, the older always in act_head, so the tagger's plan starts
  // from a register and not from a read pointer.
  action_t act_head;
  action_t act_next;
  action_t act_in;
  logic    act_push;
  logic    act_pop;
  logic    stage_ready;

  assign stage_ready = act_count != 2'd2;
  assign act_pop     = out_pop && out_word.sof && act_count != '0;

  // At 10 Gb/s more frames wait in the frame FIFO than the two actions held
  // here, so their actions queue in front in the order taken.
  if (WHOLE_FRAMES) begin : g_act_queue
    logic    queue_in_ready;
    logic    queue_valid;
    action_t queue_action;
    logic [$clog2(ACT_DEPTH+1)-1:0] queue_count;

    rsp_sync_fifo #(
        .WIDTH($bits(action_t)),
        .DEPTH(ACT_DEPTH)
    ) u_act (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (take_frame && frames_on),
        .in_ready (queue_in_ready),
        .in_data  (deq_entry.action),
        .out_valid(queue_valid),
        .out_ready(stage_ready && frames_on),
        .out_data (queue_action),
        .count    (queue_count)
    );

    assign act_in_ready = frames_on ? queue_in_ready : stage_ready;
    assign act_push = frames_on ? queue_valid && stage_ready : take_frame && stage_ready;
    assign act_in = frames_on ? queue_action : deq_entry.action;

    /* verilator lint_off UNUSEDSIGNAL */  // the queue level is not needed
    logic unused_queue;
    assign unused_queue = ^queue_count;
    /* verilator lint_on UNUSEDSIGNAL */
  end else begin : g_no_act_queue
    assign act_in_ready = stage_ready;
    assign act_push     = take_frame && stage_ready;
    assign act_in       = deq_entry.action;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_count <= '0;
    end else begin
      act_count <= act_count + 2'(act_push) - 2'(act_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (act_pop) begin
      if (act_count == 2'd2) begin
        act_head <= act_next;
      end else if (act_push) begin
        act_head <= act_in;
      end
    end else if (act_push && act_count == '0) begin
      act_head <= act_in;
    end
    if (act_push && (act_count == 2'd1) != act_pop) begin
      act_next <= act_in;
    end
  end

  assign out_act = act_head;

  /* verilator lint_off UNUSEDSIGNAL */  // FIFO levels and the queue's own fields of the entry
  logic unused_flags;
  assign unused_flags = ^{unused_second, pipe1[RD_LAT-1].sof, deq_entry.egress, deq_entry.qclass,
                         deq_entry.prio};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
