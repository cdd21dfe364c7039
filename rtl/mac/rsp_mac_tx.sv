// GMII transmitter with start threshold, preamble and regenerated FCS.
module rsp_mac_tx
  import rsp_pkg::*;
  import rsp_mac_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  logic            fifo_valid,
    output logic            fifo_ready,
    input  tx_entry_t       fifo_data,
    input  logic            fifo_flush,
    output logic      [7:0] gmii_txd,
    output logic            gmii_tx_en,
    output logic            gmii_tx_er,
    output logic            start_event,     // first preamble byte is driven at the next edge
    output logic            frame_event,
    output logic            underrun_event,
    output logic            errored_event
);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PREAMBLE,
    ST_DATA,
    ST_FCS,
    ST_IFG
  } state_e;

  // A frame starts once two words are staged, or its only word. The third
  // word, which may hold a correctionField, is still on its way.
  localparam int StageDepth = 2;
  localparam int StageCountW = $clog2(StageDepth + 1);
  localparam int CountW = 4;

  // STAGE
  logic                        stage_rst_n;
  logic                        stage_valid;
  logic                        stage_ready;
  tx_entry_t                   stage_word;
  logic      [StageCountW-1:0] stage_count;

  assign stage_rst_n = rst_n && !fifo_flush;

  rsp_sync_fifo #(
      .WIDTH($bits(tx_entry_t)),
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

  // FRAME STATE
  state_e              state;
  logic   [CountW-1:0] count;
  logic   [LAST_W-1:0] byte_index;
  logic   [      31:0] crc;
  logic                bad_fcs;
  logic   [       7:0] tx_byte;
  logic   [      31:0] fcs;

  logic                flushed;  // cut by a core reset, whose counters start again
  logic                drop;
  logic                start;
  logic                cut;
  logic                last_byte;

  assign drop = state == ST_IDLE && stage_valid && !stage_word.sof;
  assign start = state == ST_IDLE && stage_valid && stage_word.sof && !fifo_flush &&
      (stage_count == StageCountW'(StageDepth) || stage_word.eof);
  assign cut = state == ST_DATA && (fifo_flush || !stage_valid);
  assign tx_byte = stage_word.data[byte_index*8+:8];
  assign last_byte = byte_index == (stage_word.eof ? stage_word.last_bytes - 1'b1 : '1);
  assign stage_ready = drop || (state == ST_DATA && !cut && last_byte);
  assign fcs = bad_fcs ? crc : ~crc;

  assign start_event = start;
  assign underrun_event = cut && !fifo_flush;
  assign frame_event = state == ST_FCS && count == CountW'(FCS_BYTES - 1) && !flushed;
  assign errored_event = frame_event && bad_fcs;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      count      <= '0;
      byte_index <= '0;
      crc        <= CRC_INIT;
      bad_fcs    <= 1'b0;
      flushed    <= 1'b0;
      gmii_txd   <= '0;
      gmii_tx_en <= 1'b0;
      gmii_tx_er <= 1'b0;
    end else begin
      case (state)
        ST_IDLE: begin
          gmii_tx_en <= 1'b0;
          gmii_txd   <= '0;
          if (start) begin
            state      <= ST_PREAMBLE;
            count      <= CountW'(1);
            byte_index <= '0;
            crc        <= CRC_INIT;
            bad_fcs    <= 1'b0;
            flushed    <= 1'b0;
            gmii_tx_en <= 1'b1;
            gmii_txd   <= PREAMBLE_BYTE;
          end
        end

        // A core reset in the preamble sends the bad FCS at once.
        ST_PREAMBLE: begin
          if (fifo_flush) begin
            state    <= ST_FCS;
            count    <= CountW'(1);
            bad_fcs  <= 1'b1;
            flushed  <= 1'b1;
            gmii_txd <= crc[7:0];
          end else if (count == CountW'(PREAMBLE_BYTES)) begin
            state    <= ST_DATA;
            gmii_txd <= SFD_BYTE;
          end else begin
            count    <= count + 1'b1;
            gmii_txd <= PREAMBLE_BYTE;
          end
        end

        // An underrun or a core reset ends the frame with the complement of
        // the FCS of the bytes sent so far.
        ST_DATA: begin
          if (cut) begin
            state    <= ST_FCS;
            count    <= CountW'(1);
            bad_fcs  <= 1'b1;
            flushed  <= fifo_flush;
            gmii_txd <= crc[7:0];
          end else begin
            crc      <= crc32_byte(crc, tx_byte);
            gmii_txd <= tx_byte;
            if (last_byte) begin
              byte_index <= '0;
              if (stage_word.eof) begin
                state   <= ST_FCS;
                count   <= '0;
                bad_fcs <= stage_word.err;
              end
            end else begin
              byte_index <= byte_index + 1'b1;
            end
          end
        end

        ST_FCS: begin
          gmii_txd <= fcs[count[1:0]*8+:8];
          if (count == CountW'(FCS_BYTES - 1)) begin
            state <= ST_IFG;
            count <= '0;
          end else begin
            count <= count + 1'b1;
          end
        end

        default: begin
          gmii_tx_en <= 1'b0;
          gmii_txd   <= '0;
          if (count == CountW'(IFG_BYTES - 1)) begin
            state <= ST_IDLE;
          end else begin
            count <= count + 1'b1;
          end
        end
      endcase
    end
  end

endmodule
