// Internal types of the peer delay unit.
package rsp_pdelay_pkg;
  import rsp_pkg::*;

  localparam int FRAME_BYTES = 68;  // both messages, without FCS
  localparam int FRAME_WORDS = 9;
  localparam int FRAME_IDX_W = 4;
  localparam int PTP_MSG_BYTES = 54;
  localparam logic [47:0] PDELAY_DST = 48'h0180_C200_000E;
  localparam int US_CYCLES = 400;  // core cycles per microsecond
  localparam int SAMPLE_W = 32;
  localparam int CORR_W = 64;
  localparam int PORT_ID_W = 80;

  typedef enum logic [2:0] {
    EX_IDLE,    // no request outstanding
    EX_WAIT,    // request asked for, no matching response yet
    EX_FOLLOW,  // two-step response seen, waiting for its follow-up
    EX_READY,   // response complete, waiting for t1 and the pipeline
    EX_DONE,    // sample handed to the pipeline
    EX_LOST     // receive reset during the exchange
  } ex_state_e;

  // A request to answer with a one-step Pdelay_Resp
  typedef struct packed {
    logic [15:0]          seq;
    logic [7:0]           domain;
    logic [CORR_W-1:0]    corr;
    logic [PORT_ID_W-1:0] req_id;
    logic [META_TS_W-1:0] t2;
  } answer_t;

  // Operands of one link delay sample
  typedef struct packed {
    port_t                port;
    logic                 two_step;
    logic [META_TS_W-1:0] t1;
    logic [META_TS_W-1:0] t4;
    logic [CORR_W-1:0]    corr_resp;
    logic [CORR_W-1:0]    corr_fu;
    ptp_time_t            t2;         // requestReceiptTimestamp of a two-step peer
    ptp_time_t            t3;         // responseOriginTimestamp of a two-step peer
  } calc_in_t;

  // Identity of a port: its clock identity, port number from 1
  function automatic logic [PORT_ID_W-1:0] port_identity(input logic [63:0] clock,
                                                         input port_t port);
    return {clock, 13'd0, port + 3'd1};
  endfunction

endpackage
