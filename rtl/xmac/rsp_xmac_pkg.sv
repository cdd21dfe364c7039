// Types and constants private to the 10 Gb/s MAC.
package rsp_xmac_pkg;
  import rsp_pkg::*;
  import rsp_mac_pkg::*;

  // LANES AND COLUMNS
  localparam int LANE_W = $clog2(XGMII_LANES);
  localparam int HALF_W = XGMII_W / 2;
  localparam int HALF_LANES = XGMII_LANES / 2;
  localparam int COUNT_W = $clog2(WORD_BYTES + 1);  // 0 to 8 bytes of a word
  localparam logic [XGMII_W-1:0] START_WORD = {SFD_BYTE, {6{PREAMBLE_BYTE}}, XGMII_START};
  localparam logic [XGMII_W-1:0] IDLE_WORD = {XGMII_LANES{XGMII_IDLE}};
  localparam logic [7:0] FAULT_LOCAL = 8'h01;
  localparam logic [7:0] FAULT_REMOTE = 8'h02;
  localparam logic [HALF_W-1:0] REMOTE_FAULT_COLUMN = {FAULT_REMOTE, 8'h00, 8'h00, XGMII_SEQUENCE};

  typedef logic [LANE_W-1:0] lane_t;
  typedef logic [COUNT_W-1:0] count_t;

  // LINK FAULT
  localparam int FAULT_SEQUENCES = 4;
  localparam int FAULT_COLUMNS = 128;

  typedef enum logic [1:0] {
    LINK_OK,
    LINK_LOCAL_FAULT,
    LINK_REMOTE_FAULT
  } link_e;

  // TRANSMIT
  localparam int MAX_DEFICIT = 3;

  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic sof;
    logic eof;
    logic [LAST_W-1:0] last_bytes;
    logic err;
    logic timed;  // start XGMII_START_DELAY cycles after the event, on the sof word
  } xtx_entry_t;

  // Start event kinds, read by the core with the event
  typedef struct packed {
    logic timed;
    logic lane4;
  } start_info_t;

  // TIMESTAMP CONSTANTS (ns * 2^16)
  // Both events are sampled one core cycle later than on GMII, which gives
  // the lane and start kind an extra core cycle to settle before they are read.
  localparam longint XPORT_PERIOD = (64 * NS + 5) / 10;
  localparam longint XRX_EVENT_DELAY = XPORT_PERIOD + 2 * CORE_PERIOD + CORE_PERIOD / 2;
  localparam longint XTX_EVENT_DELAY = 2 * CORE_PERIOD + CORE_PERIOD / 2;

  // Lane steps of 0.8 ns, rounded to the nearest count
  function automatic longint lane_time(input int lanes);
    return (longint'(lanes) * 8 * NS + 5) / 10;
  endfunction

  // From the transmit event to the SFD: the start delay of a timed frame,
  // then seven lanes from the start character.
  function automatic longint start_offset(input bit timed, input bit lane4);
    return lane_time((timed ? XGMII_START_DELAY * XGMII_LANES : 0) + PREAMBLE_BYTES
                     + (lane4 ? XGMII_LANES / 2 : 0));
  endfunction

  // Receive offsets by start lane, transmit offsets by start_info_t
  localparam logic [1:0][EVENT_OFFSET_W-1:0] RX_LANE_OFFSETS = {
    EVENT_OFFSET_W'(lane_time(HALF_LANES - 1)), EVENT_OFFSET_W'(lane_time(XGMII_LANES - 1))
  };
  localparam logic [3:0][EVENT_OFFSET_W-1:0] TX_START_OFFSETS = {
    EVENT_OFFSET_W'(start_offset(1'b1, 1'b1)),
    EVENT_OFFSET_W'(start_offset(1'b1, 1'b0)),
    EVENT_OFFSET_W'(start_offset(1'b0, 1'b1)),
    EVENT_OFFSET_W'(start_offset(1'b0, 1'b0))
  };

endpackage
