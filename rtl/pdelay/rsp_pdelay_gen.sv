// Peer delay frame builder: one Pdelay_Req or Pdelay_Resp at a time on the generator stream.
module rsp_pdelay_gen
  import rsp_pkg::*;
  import rsp_pdelay_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PENDING FRAMES
    input  logic    [NUM_GMII-1:0]       req_pend,
    input  logic    [NUM_GMII-1:0][15:0] req_seq,
    input  logic    [NUM_GMII-1:0]       resp_pend,
    input  answer_t [NUM_GMII-1:0]       answer,
    input  logic    [NUM_GMII-1:0][47:0] node_addr,
    input  logic    [NUM_GMII-1:0][63:0] req_clock,   // identity of each port's exchange
    input  logic    [NUM_GMII-1:0][63:0] resp_clock,  // identity of each port's active set
    output logic    [NUM_GMII-1:0]       req_start,   // the pending request was taken
    output logic    [NUM_GMII-1:0]       resp_start,
    output logic    [NUM_GMII-1:0]       req_done,    // its last word left
    output logic    [NUM_GMII-1:0]       resp_done,

    // GENERATED FRAMES
           rsp_stream_if.src       gen_o,
    output logic             [3:0] gen_dest,
           rsp_ts_if.src           gen_ts_o
);

  localparam int FlatW = 8 * WORD_BYTES * FRAME_WORDS;
  localparam int PadW = FlatW - 8 * FRAME_BYTES;
  localparam logic [LAST_W-1:0] LastBytes = LAST_W'(FRAME_BYTES % WORD_BYTES);

  typedef struct packed {
    logic                 resp;
    port_t                port;
    logic [47:0]          src;
    logic [63:0]          clock;
    logic [15:0]          seq;
    logic [7:0]           domain;
    logic [CORR_W-1:0]    corr;
    logic [PORT_ID_W-1:0] req_id;
    logic [META_TS_W-1:0] t2;
  } frame_t;

  logic                     busy;
  frame_t                   frame;
  logic   [FRAME_IDX_W-1:0] word_idx;
  logic                     pick_valid;
  logic                     pick_resp;
  port_t                    pick_port;
  logic                     start;
  logic                     word_take;
  logic                     last_take;

  // PICK
  // Answers go first, because their turnaround grows while they wait.
  always_comb begin
    pick_valid = 1'b0;
    pick_resp  = 1'b0;
    pick_port  = '0;
    for (int p = NUM_GMII - 1; p >= 0; p--) begin
      if (req_pend[p]) begin
        pick_valid = 1'b1;
        pick_port  = port_t'(p);
      end
    end
    for (int p = NUM_GMII - 1; p >= 0; p--) begin
      if (resp_pend[p]) begin
        pick_valid = 1'b1;
        pick_resp  = 1'b1;
        pick_port  = port_t'(p);
      end
    end
  end

  assign start = !busy && pick_valid;

  always_comb begin
    req_start  = '0;
    resp_start = '0;
    if (start) begin
      req_start[pick_port]  = !pick_resp;
      resp_start[pick_port] = pick_resp;
    end
  end

  // Port-indexed reads go through explicit selects, so no index passes the
  // last port.
  answer_t        pick_answer;
  logic    [15:0] pick_seq;
  logic    [47:0] pick_addr;
  logic    [63:0] pick_clock;

  always_comb begin
    pick_answer = '0;
    pick_seq    = '0;
    pick_addr   = '0;
    pick_clock  = '0;
    for (int p = 0; p < NUM_GMII; p++) begin
      if (pick_port == port_t'(p)) begin
        pick_answer = answer[p];
        pick_seq    = req_seq[p];
        pick_addr   = node_addr[p];
        pick_clock  = pick_resp ? resp_clock[p] : req_clock[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      frame.resp   <= pick_resp;
      frame.port   <= pick_port;
      frame.src    <= pick_addr;
      frame.clock  <= pick_clock;
      frame.seq    <= pick_resp ? pick_answer.seq : pick_seq;
      frame.domain <= pick_resp ? pick_answer.domain : 8'h00;
      frame.corr   <= pick_resp ? pick_answer.corr : '0;
      frame.req_id <= pick_resp ? pick_answer.req_id : '0;
      frame.t2     <= pick_answer.t2;
    end
  end

  // WORDS
  assign word_take = gen_o.valid && gen_o.ready;
  assign last_take = word_take && (word_idx == FRAME_IDX_W'(FRAME_WORDS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy     <= 1'b0;
      word_idx <= '0;
    end else if (start) begin
      busy     <= 1'b1;
      word_idx <= '0;
    end else if (last_take) begin
      busy <= 1'b0;
    end else if (word_take) begin
      word_idx <= word_idx + 1'b1;
    end
  end

  // The frame is laid out first byte in the top bits, as on the wire.
  logic [FlatW-1:0] flat;

  assign flat = {
    PDELAY_DST,
    frame.src,
    ETH_PTP,
    4'h0,
    frame.resp ? PTP_PDELAY_RESP : PTP_PDELAY_REQ,
    8'h02,  // versionPTP
    16'(PTP_MSG_BYTES),
    frame.domain,
    8'h00,
    16'h0000,  // flagField
    frame.corr,
    32'h0000_0000,
    port_identity(frame.clock, frame.port),
    frame.seq,
    8'h05,  // controlField
    8'h7F,  // logMessageInterval
    80'h0,  // originTimestamp or requestReceiptTimestamp
    frame.req_id,
    PadW'(0)
  };

  always_comb begin
    gen_o.word = '0;
    for (int b = 0; b < WORD_BYTES; b++) begin
      for (int w = 0; w < FRAME_WORDS; w++) begin
        if (word_idx == FRAME_IDX_W'(w)) begin
          gen_o.word.data[8*b+:8] = flat[FlatW-1-8*(WORD_BYTES*w+b)-:8];
        end
      end
    end
    gen_o.word.sof = word_idx == '0;
    gen_o.word.eof = word_idx == FRAME_IDX_W'(FRAME_WORDS - 1);
    gen_o.word.last_bytes = gen_o.word.eof ? LastBytes : '0;
  end

  assign gen_o.valid = busy;
  assign gen_o.act = '0;
  assign gen_dest = {1'b1, frame.port};
  assign gen_ts_o.valid = busy && frame.resp;
  assign gen_ts_o.ts = '{res: RES_W'(frame.t2), ptp: '0};

  // DONE EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_done  <= '0;
      resp_done <= '0;
    end else begin
      req_done  <= '0;
      resp_done <= '0;
      if (last_take) begin
        req_done[frame.port]  <= !frame.resp;
        resp_done[frame.port] <= frame.resp;
      end
    end
  end

endmodule
