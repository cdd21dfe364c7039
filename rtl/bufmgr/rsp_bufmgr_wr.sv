// Ingress writer of one port: admission, cell chaining and buffer writes.
module rsp_bufmgr_wr
  import rsp_pkg::*;
#(
    parameter port_t PORT = '0,
    parameter int POS_W = 8,
    parameter int MAX_CELLS = 13,
    parameter int FIFO_DEPTH = 2,
    localparam int NCELL_W = $clog2(MAX_CELLS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic spare_load,
    input logic wide,        // two words a slot and the whole FIFO

    // STREAM IN
    input  logic  in_valid,
    output logic  in_ready,
    input  word_t in_word,

    // ADMISSION
    output logic    admit_valid,
    output handle_t admit_handle,
    output logic    admit_admitted,
    output logic    trunc_valid,
    output logic    truncated,
    input  logic    room_ok,         // free cells above the generator reserve
    input  logic    quota_ok,        // cells of this port's source under its quota
    input  logic    cell_free,       // free list not empty

    // SPARE CELL
    output logic  alloc_req,
    input  logic  alloc_gnt,
    input  cell_t alloc_cell,
    output logic  cell_take,   // a cell joined a non-generator frame of this port

    // LINK WRITE
    output logic  link_req,
    input  logic  link_gnt,
    output cell_t link_addr,
    output cell_t link_data,

    // BUFFER WRITE
    output logic                   buf_req,
    output logic                   buf_pair,
    input  logic                   buf_gnt,
    output buf_addr_t              buf_addr,
    output logic      [WORD_W-1:0] buf_data0,
    output logic      [WORD_W-1:0] buf_data1,

    // PROGRESS
    output logic                live_active,
    output handle_t             live_handle,
    output logic    [POS_W-1:0] live_pos,     // positions written in the frame
    output logic                live_ended,
    output flen_t               live_len,
    output logic                live_err,

    // FRAME END
    output logic                     end_req,
    input  logic                     end_gnt,
    output handle_t                  end_handle,
    output cell_t                    end_tail,
    output logic       [NCELL_W-1:0] end_ncells,
    output flen_t                    end_len,
    output logic                     end_err,
    output quota_src_e               end_source,

    output buf_evt_t evt
);

  localparam quota_src_e Source = (PORT == port_t'(HOST_PORT)) ? QUOTA_HOST :
      (PORT == port_t'(XGMII_PORT)) ? QUOTA_IL0 : (PORT == port_t'(XGMII_PORT + 1)) ? QUOTA_IL1 :
      QUOTA_NONE;
  localparam bit Local = Source != QUOTA_NONE;
  localparam int FifoCountW = $clog2(FIFO_DEPTH + 1);
  localparam int NarrowDepth = 2;  // FIFO words used at 1 Gb/s

  typedef enum logic [1:0] {
    IN_IDLE,
    IN_FRAME,
    IN_DROP,
    IN_DONE
  } in_state_e;

  // Generator frames set bit 0 of the reserved field of metadata word 0.
  localparam int GenBit = $bits(meta0_t) - 2;

  in_state_e                  in_state;
  logic                       frame_busy;
  logic                       frame_gen;
  logic                       spare_valid;
  cell_t                      spare;

  logic                       fifo_in_valid;
  logic                       fifo_in_ready;
  logic                       fifo_out_valid;
  logic      [           1:0] fifo_pop;
  word_t                      fifo_out_word;
  word_t                      fifo_second;
  logic      [FifoCountW-1:0] fifo_count;

  cell_t                      cur;
  logic      [ CELL_WORD_W:0] word_idx;  // CELL_WORDS when the cell is full
  logic      [   NCELL_W-1:0] ncells;
  logic                       trunc;

  logic                       sof_seen;
  logic                       gen_sof;
  logic                       reject_room;
  logic                       reject_quota;
  logic                       wait_cell;
  logic                       take;
  logic                       take_sof;
  logic                       admit;
  logic                       cell_full;
  logic                       cell_last;
  logic                       need_cell;
  logic                       refill_ok;
  logic                       next_ok;  // a next cell is held or may still come
  logic                       spare_wait;
  logic                       cut;
  logic                       write_word;
  logic                       drain_word;
  logic                       pop_eof;
  logic                       pair_fits;
  logic      [           3:0] word_bytes;
  logic      [           3:0] second_bytes;

  // ADMISSION
  assign sof_seen = in_valid && in_word.sof;
  assign gen_sof = (PORT == port_t'(HOST_PORT)) && in_word.meta && in_word.data[GenBit];
  assign reject_room = !gen_sof && !room_ok;
  assign reject_quota = !gen_sof && Local && room_ok && !quota_ok;
  assign wait_cell = !reject_room && !reject_quota && !spare_valid;

  always_comb begin
    in_ready = 1'b0;
    unique case (in_state)
      IN_IDLE:  in_ready = init_done && !frame_busy && !(sof_seen && wait_cell);
      IN_FRAME: in_ready = fifo_in_ready;
      IN_DROP:  in_ready = 1'b1;
      default:  in_ready = 1'b0;
    endcase
  end

  assign take = in_valid && in_ready;
  assign take_sof = take && in_state == IN_IDLE && in_word.sof;
  assign admit = take_sof && !reject_room && !reject_quota;

  assign admit_valid = take_sof;
  assign admit_handle = spare;
  assign admit_admitted = admit;

  assign fifo_in_valid = (in_state == IN_FRAME && in_valid) || admit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_state <= IN_IDLE;
    end else begin
      unique case (in_state)
        IN_IDLE: begin
          if (take_sof) begin
            if (in_word.eof) begin
              in_state <= admit ? IN_DONE : IN_IDLE;
            end else begin
              in_state <= admit ? IN_FRAME : IN_DROP;
            end
          end
        end
        IN_FRAME: begin
          if (take && in_word.eof) begin
            in_state <= IN_DONE;
          end
        end
        IN_DROP: begin
          if (take && in_word.eof) begin
            in_state <= IN_IDLE;
          end
        end
        default: begin
          if (!frame_busy) begin
            in_state <= IN_IDLE;
          end
        end
      endcase
    end
  end

  // WORD FIFO
  // At 1 Gb/s only two words are used, as in a plain two-word FIFO.
  assign fifo_in_ready = wide ? fifo_count != FifoCountW'(FIFO_DEPTH) :
      fifo_count < FifoCountW'(NarrowDepth);
  assign fifo_out_valid = fifo_count != '0;

  rsp_bufmgr_fifo #(
      .WIDTH($bits(word_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (2'(fifo_in_valid && fifo_in_ready)),
      .in_data0 (in_word),
      .in_data1 (in_word),
      .pop      (fifo_pop),
      .out_data0(fifo_out_word),
      .out_data1(fifo_second),
      .count    (fifo_count)
  );

  // SPARE CELL
  // A generator frame may take the reserve, so its refill only needs a free cell.
  assign refill_ok = room_ok || (frame_busy && frame_gen) ||
      (in_state == IN_IDLE && sof_seen && gen_sof);
  assign alloc_req = init_done && !spare_valid && refill_ok;

  // CELL SWITCH
  // The last word of a cell is written only while the next cell is held, or as
  // the frame's last word when none can be had. A truncated end is then
  // published with its last word, and a chasing reader never passes it unseen.
  assign cell_full = word_idx[CELL_WORD_W];
  assign cell_last = word_idx == (CELL_WORD_W + 1)'(CELL_WORDS - 1);
  assign next_ok = ncells != NCELL_W'(MAX_CELLS) &&
      (spare_valid || (frame_gen ? cell_free : room_ok));
  assign spare_wait = cell_last && !fifo_out_word.eof && next_ok && !spare_valid;
  assign cut = cell_last && !fifo_out_word.eof && !next_ok;
  assign need_cell = frame_busy && fifo_out_valid && !fifo_out_word.sof && cell_full && !trunc;
  assign link_req = need_cell;
  assign link_addr = cur;
  assign link_data = spare;
  assign cell_take = (admit && !gen_sof) || (link_gnt && !frame_gen);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_valid <= 1'b0;
      spare       <= '0;
    end else begin
      if (spare_load) begin
        spare_valid <= 1'b1;
        spare       <= cell_t'(PORT);
      end else if (alloc_gnt) begin
        spare_valid <= 1'b1;
        spare       <= alloc_cell;
      end else if (admit || link_gnt) begin
        spare_valid <= 1'b0;
      end
    end
  end

  // BUFFER WRITE
  // A pair never starts with the metadata word, since words 1 to 3 are left to
  // the step converter. Its second word may take the last word of a cell only
  // under the same rule as a single word, so a pair never has to be cut.
  assign pair_fits = word_idx < (CELL_WORD_W + 1)'(CELL_WORDS - 2) ||
      (word_idx == (CELL_WORD_W + 1)'(CELL_WORDS - 2) &&
      (fifo_second.eof || (spare_valid && ncells != NCELL_W'(MAX_CELLS))));
  assign buf_req = frame_busy && fifo_out_valid && !trunc &&
      (fifo_out_word.sof || (!cell_full && !spare_wait));
  assign buf_pair = wide && fifo_count >= FifoCountW'(2) && !fifo_out_word.sof &&
      !fifo_out_word.eof && !cell_full && pair_fits;
  assign buf_addr = {cur, word_idx[CELL_WORD_W-1:0]};
  assign buf_data0 = fifo_out_word.data;
  assign buf_data1 = fifo_second.data;
  assign write_word = buf_req && buf_gnt;
  assign drain_word = frame_busy && fifo_out_valid && trunc;
  assign fifo_pop = (write_word && buf_pair) ? 2'd2 : 2'(write_word || drain_word);
  assign pop_eof = (write_word && buf_pair) ? fifo_second.eof :
      ((write_word || drain_word) && fifo_out_word.eof);
  assign word_bytes = (!fifo_out_word.eof || fifo_out_word.last_bytes == '0) ? 4'd8 :
      {1'b0, fifo_out_word.last_bytes};
  assign second_bytes = (!fifo_second.eof || fifo_second.last_bytes == '0) ? 4'd8 :
      {1'b0, fifo_second.last_bytes};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_busy  <= 1'b0;
      frame_gen   <= 1'b0;
      cur         <= '0;
      word_idx    <= '0;
      ncells      <= '0;
      trunc       <= 1'b0;
      live_active <= 1'b0;
      live_handle <= '0;
      live_pos    <= '0;
      live_ended  <= 1'b0;
      live_len    <= '0;
      live_err    <= 1'b0;
      end_req     <= 1'b0;
    end else begin
      if (admit) begin
        frame_busy  <= 1'b1;
        frame_gen   <= gen_sof;
        cur         <= spare;
        word_idx    <= '0;
        ncells      <= NCELL_W'(1);
        trunc       <= 1'b0;
        live_active <= 1'b1;
        live_handle <= spare;
        live_pos    <= '0;
        live_ended  <= 1'b0;
        live_len    <= '0;
        live_err    <= 1'b0;
      end

      if (link_gnt) begin
        cur      <= spare;
        word_idx <= '0;
        ncells   <= ncells + 1'b1;
      end

      if (write_word) begin
        if (fifo_out_word.sof) begin
          word_idx <= (CELL_WORD_W + 1)'(META_WORDS);
          live_pos <= POS_W'(META_WORDS);
        end else if (buf_pair) begin
          word_idx <= word_idx + (CELL_WORD_W + 1)'(2);
          live_pos <= live_pos + POS_W'(2);
          live_len <= live_len + flen_t'(word_bytes) + flen_t'(second_bytes);
        end else begin
          word_idx <= word_idx + 1'b1;
          live_pos <= live_pos + 1'b1;
          live_len <= live_len + flen_t'(word_bytes);
        end
      end

      if (write_word && cut) begin
        trunc      <= 1'b1;
        live_ended <= 1'b1;
        live_err   <= 1'b1;
      end

      if (pop_eof) begin
        live_ended <= 1'b1;
        live_err   <= ((write_word && buf_pair) ? fifo_second.err : fifo_out_word.err) || trunc;
        end_req    <= 1'b1;
      end

      if (end_gnt) begin
        end_req    <= 1'b0;
        frame_busy <= 1'b0;
      end
    end
  end

  assign end_handle = live_handle;
  assign end_tail = cur;
  assign end_ncells = ncells;
  assign end_len = live_len;
  assign end_err = live_err;
  assign end_source = frame_gen ? QUOTA_NONE : Source;

  // TRUNCATION REPORT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trunc_valid <= 1'b0;
      truncated   <= 1'b0;
    end else begin
      trunc_valid <= pop_eof;
      truncated   <= pop_eof && trunc;
    end
  end

  // EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt.drop_nocell <= take_sof && reject_room;
      evt.drop_quota  <= take_sof && reject_quota;
      evt.truncated   <= write_word && cut;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the stored meta flags and the second sof are not needed
  logic unused_flags;
  assign unused_flags = ^{fifo_out_word.meta, fifo_second.meta, fifo_second.sof};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
