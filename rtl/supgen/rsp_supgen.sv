// Supervision frames of this node and of the proxy nodes of each pair.
module rsp_supgen
  import rsp_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  sup_cfg_t                cfg,
    input  mode_e                   pair_mode[NUM_PAIRS],  // active mode of port A
    input  logic             [47:0] pair_addr[NUM_PAIRS],  // active node address of port A
           rsp_proxy_if.walk        proxy,
           rsp_stream_if.src        gen_o,
    output logic             [ 3:0] gen_dest,
    output sup_evt_t                evt
);

  localparam int CyclesPerUs = 400;
  localparam int PrescaleW = 9;
  localparam int FrameBytes = 60;
  localparam int FrameWords = 8;
  localparam int WordIndexW = 3;
  localparam int WalkW = PROXY_INDEX_W + 1;  // one past the last entry ends the walk

  localparam logic [39:0] DstPrefix = 40'h01_15_4E_00_01;
  localparam logic [15:0] SupPathVersion = 16'h0001;
  localparam logic [7:0] TlvHsr = 8'd23;
  localparam logic [7:0] TlvPrp = 8'd20;
  localparam logic [7:0] TlvRedBox = 8'd30;
  localparam logic [7:0] TlvMacLength = 8'd6;

  typedef enum logic [1:0] {
    SG_IDLE,
    SG_LOAD,
    SG_SEND,
    SG_WALK
  } sg_state_e;

  function automatic logic supported(input mode_e mode);
    return mode == MODE_HSR || mode == MODE_PRP || mode == MODE_HSR_SAN || mode == MODE_HSR_PRP
        || mode == MODE_QUADBOX;
  endfunction

  // INTERVAL TIMER
  logic                      running;
  logic [     PrescaleW-1:0] prescale;
  logic                      us_end;
  logic [SUP_INTERVAL_W-1:0] us_count;
  logic [SUP_INTERVAL_W-1:0] us_last;
  logic                      tick;

  assign running = |cfg.enable;
  assign us_end  = prescale == PrescaleW'(CyclesPerUs - 1);
  assign tick    = running && us_end && us_count >= us_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      us_last <= '0;
    end else begin
      us_last <= (cfg.interval_us == '0) ? '0 : cfg.interval_us - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !running) begin
      prescale <= '0;
      us_count <= '0;
    end else begin
      prescale <= us_end ? '0 : prescale + 1'b1;
      if (us_end) begin
        us_count <= (us_count >= us_last) ? '0 : us_count + 1'b1;
      end
    end
  end

  // ROUND CONTROL
  sg_state_e                 state;
  logic      [NUM_PAIRS-1:0] due;
  logic      [NUM_PAIRS-1:0] late;
  logic      [NUM_PAIRS-1:0] eligible;
  logic                      start;
  logic                      pick;
  logic                      round_pair;
  mode_e                     round_mode;
  logic      [         47:0] round_addr;
  logic                      round_redbox;

  always_comb begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      eligible[p] = cfg.enable[p] && supported(pair_mode[p]);
      late[p] = tick && eligible[p] && (due[p] || (state != SG_IDLE && round_pair == 1'(p)));
    end
  end

  assign start = state == SG_IDLE && due != '0;
  assign pick  = !due[0];

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PAIRS; p++) begin
      if (!rst_n || !cfg.enable[p]) begin
        due[p] <= 1'b0;
      end else if (tick && eligible[p] && !late[p]) begin
        due[p] <= 1'b1;
      end else if (start && pick == 1'(p)) begin
        due[p] <= 1'b0;
      end
    end
  end

  // FRAME BUILDER
  typedef logic [FrameBytes*8-1:0] frame_t;

  function automatic frame_t build(input logic is_proxy, input mode_e mode, input logic [47:0] node,
                                   input logic [47:0] member, input logic [7:0] dst_low,
                                   input logic [15:0] seq);
    logic   [7:0] bytes        [FrameBytes];
    frame_t       packed_frame;
    for (int b = 0; b < FrameBytes; b++) bytes[b] = '0;

    {bytes[0], bytes[1], bytes[2], bytes[3], bytes[4], bytes[5]} = {DstPrefix, dst_low};
    {bytes[6], bytes[7], bytes[8], bytes[9], bytes[10], bytes[11]} = node;
    {bytes[12], bytes[13]} = ETH_SUPERVISION;
    {bytes[14], bytes[15]} = SupPathVersion;
    {bytes[16], bytes[17]} = seq;

    // TLV1
    bytes[18] = (mode == MODE_PRP && !is_proxy) ? TlvPrp : TlvHsr;
    bytes[19] = TlvMacLength;
    {bytes[20], bytes[21], bytes[22], bytes[23], bytes[24], bytes[25]} = is_proxy ? member : node;

    // TLV2 and TLV0
    if (is_proxy) begin
      bytes[26] = TlvRedBox;
      bytes[27] = TlvMacLength;
      {bytes[28], bytes[29], bytes[30], bytes[31], bytes[32], bytes[33]} = node;
    end

    for (int b = 0; b < FrameBytes; b++) packed_frame[b*8+:8] = bytes[b];
    return packed_frame;
  endfunction

  // SENDER
  frame_t                       frame;
  logic                         is_proxy;
  logic     [             47:0] member;
  logic     [             15:0] seq;
  logic     [   WordIndexW-1:0] word_index;
  logic                         take;
  logic                         last_taken;
  logic     [        WalkW-1:0] walk_next;
  logic                         resp_valid;
  logic     [PROXY_INDEX_W-1:0] resp_index;
  logic                         walk_hit;
  sup_evt_t                     evt_next;

  assign take       = gen_o.valid && gen_o.ready;
  assign last_taken = take && word_index == WordIndexW'(FrameWords - 1);
  assign walk_hit   = resp_valid && proxy.walk_valid && proxy.walk_pair == round_pair;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= SG_IDLE;
      round_pair   <= 1'b0;
      round_redbox <= 1'b0;
      is_proxy     <= 1'b0;
      seq          <= '0;
      word_index   <= '0;
      walk_next    <= '0;
      resp_valid   <= 1'b0;
      resp_index   <= '0;
    end else begin
      unique case (state)
        SG_IDLE: begin
          if (start && supported(pair_mode[pick])) begin
            round_pair   <= pick;
            round_redbox <= pair_mode[pick] == MODE_HSR_SAN || pair_mode[pick] == MODE_HSR_PRP;
            is_proxy     <= 1'b0;
            walk_next    <= '0;
            state        <= SG_LOAD;
          end
        end
        SG_LOAD: begin
          word_index <= '0;
          state      <= cfg.enable[round_pair] ? SG_SEND : SG_IDLE;
        end
        SG_SEND: begin
          if (take) begin
            word_index <= word_index + 1'b1;
          end
          if (last_taken) begin
            seq        <= seq + 1'b1;
            resp_valid <= 1'b0;
            state      <= round_redbox ? SG_WALK : SG_IDLE;
          end
        end
        SG_WALK: begin
          resp_valid <= 1'b0;
          if (!cfg.enable[round_pair]) begin
            state <= SG_IDLE;
          end else if (walk_hit) begin
            is_proxy  <= 1'b1;
            walk_next <= WalkW'(resp_index) + 1'b1;
            state     <= SG_LOAD;
          end else if ((resp_valid && resp_index == '1) || walk_next[WalkW-1]) begin
            state <= SG_IDLE;
          end else begin
            resp_valid <= 1'b1;
            resp_index <= walk_next[PROXY_INDEX_W-1:0];
            walk_next  <= walk_next + 1'b1;
          end
        end
        default: state <= SG_IDLE;
      endcase
    end
  end

  // Mode and address hold for the whole round.
  always_ff @(posedge clk) begin
    if (start && state == SG_IDLE) begin
      round_mode <= pair_mode[pick];
      round_addr <= pair_addr[pick];
    end
    if (state == SG_WALK && walk_hit) begin
      member <= proxy.walk_addr;
    end
    if (state == SG_LOAD) begin
      frame <= build(is_proxy, round_mode, round_addr, member, cfg.dst_low, seq);
    end
  end

  assign proxy.walk_index = walk_next[PROXY_INDEX_W-1:0];

  // OUTPUT
  always_comb begin
    gen_o.valid = state == SG_SEND;
    gen_o.act   = '0;
    gen_o.word  = '0;
    for (int index = 0; index < FrameWords; index++) begin
      if (word_index == WordIndexW'(index)) begin
        for (int lane = 0; lane < WORD_BYTES; lane++) begin
          if (index * WORD_BYTES + lane < FrameBytes) begin
            gen_o.word.data[lane*8+:8] = frame[(index*WORD_BYTES+lane)*8+:8];
          end
        end
      end
    end
    gen_o.word.sof        = word_index == '0;
    gen_o.word.eof        = word_index == WordIndexW'(FrameWords - 1);
    gen_o.word.last_bytes = LAST_W'(FrameBytes % WORD_BYTES);
  end

  assign gen_dest = {3'b000, round_pair};

  // EVENTS
  always_comb begin
    evt_next = '0;
    evt_next.late = late;
    if (last_taken) begin
      evt_next.sent[round_pair] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt <= '0;
    end else begin
      evt <= evt_next;
    end
  end

endmodule
