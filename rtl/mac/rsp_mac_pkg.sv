// Types and helpers private to the port MAC.
package rsp_mac_pkg;
  import rsp_pkg::*;

  // FRAMING
  localparam logic [7:0] PREAMBLE_BYTE = 8'h55;
  localparam logic [7:0] SFD_BYTE = 8'hD5;
  localparam int PREAMBLE_BYTES = 7;
  localparam int IFG_BYTES = 12;
  localparam int MIN_WIRE_BYTES = MIN_FRAME_BYTES + FCS_BYTES;  // 64
  localparam int MAX_WIRE_BYTES = MAX_FRAME_BYTES + FCS_BYTES;  // 1536
  localparam int WIRE_COUNT_W = 11;

  // CRC-32 (IEEE 802.3), bit-reversed form
  localparam logic [31:0] CRC_POLY = 32'hEDB88320;
  localparam logic [31:0] CRC_INIT = 32'hFFFFFFFF;
  localparam logic [31:0] CRC_RESIDUE = 32'hDEBB20E3;  // register after a good FCS

  function automatic logic [31:0] crc32_byte(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] next;
    next = crc;
    for (int i = 0; i < 8; i++) begin
      next = (next[0] ^ data[i]) ? ((next >> 1) ^ CRC_POLY) : (next >> 1);
    end
    return next;
  endfunction

  // CROSSING FIFOS
  localparam int SFD_TAG_W = 6;  // frames in flight, at most 18, stay below 2^(SFD_TAG_W-1)
  localparam int RX_FIFO_DEPTH_LOG2 = 4;
  localparam int TX_FIFO_DEPTH_LOG2 = 4;

  typedef logic [SFD_TAG_W-1:0] sfd_tag_t;

  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic              sof;
    logic              eof;
    logic [LAST_W-1:0] last_bytes;
    logic              err;
    sfd_tag_t          tag;         // SFD count of the frame, on the sof word
    mac_rx_evt_t       cause;       // one bit set, on the eof word
  } rx_entry_t;

  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic              sof;
    logic              eof;
    logic [LAST_W-1:0] last_bytes;
    logic              err;
  } tx_entry_t;

  // TIMESTAMP CONSTANTS (ns * 2^16)
  // The receive event toggles one port cycle after the SFD is sampled, the
  // transmit event on the edge that drives the first preamble byte. The sample
  // register holds the time of one core edge after the first synchronizer
  // flop, and half a core period centres that flop's uncertainty.
  localparam int TS_FRAC_W = 16;
  localparam longint NS = 64'd1 << TS_FRAC_W;
  localparam longint CORE_PERIOD = 5 * NS / 2;
  localparam longint PORT_PERIOD = 8 * NS;
  localparam longint RX_EVENT_DELAY = PORT_PERIOD + CORE_PERIOD + CORE_PERIOD / 2;
  localparam longint TX_EVENT_DELAY = CORE_PERIOD + CORE_PERIOD / 2;
  localparam longint SFD_AFTER_START = (PREAMBLE_BYTES * 8) * NS;
  localparam int EVENT_OFFSET_W = 24;  // per-event offset of the 10 Gb/s MAC, below 128 ns

endpackage
