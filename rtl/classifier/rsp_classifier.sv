// Ingress classifier: prepends metadata word 0 and parses each frame into its records.
module rsp_classifier
  import rsp_pkg::*;
#(
    parameter int PORT = 0
) (
    input  logic                   clk,
    input  logic                   rst_n,
           rsp_stream_if.snk       in_i,
           rsp_ts_if.snk           in_ts_i,
    input  logic             [3:0] in_dest,
    input  logic                   in_gen,   // generator frame, port 6 only
    input  logic                   cfg_idx,
    output logic                   busy,
           rsp_stream_if.src       out_o,
           rsp_admit_if.snk        admit_i,
           rsp_hdr_if.src          hdr_o,
           rsp_end_if.src          end_o,
           rsp_ptp_if.src          ptp_o
);

  localparam int KeepWords = 11;  // words 0 to 10 hold every parsed field
  localparam int KeepBytes = KeepWords * WORD_BYTES;
  localparam int WordIdxW = 4;
  localparam int OutDepth = 4;
  localparam int RecDepth = 2;
  localparam int WordBits = $bits(word_t);
  localparam int HdrBits = $bits(hdr_rec_t);
  localparam int EndBits = $bits(end_rec_t);
  localparam logic [39:0] SupervisionPrefix = 40'h01_15_4E_00_01;

  typedef enum logic [1:0] {
    FR_IDLE,  // waiting for a sof word
    FR_DATA,  // metadata word queued, data words flowing
    FR_END    // eof taken, records draining
  } frame_state_e;

  typedef enum logic [1:0] {
    LAYOUT_PLAIN,
    LAYOUT_VLAN,
    LAYOUT_HSR,
    LAYOUT_VLAN_HSR
  } layout_e;

  frame_state_e state;

  // OUTPUT WORD FIFO
  logic fifo_in_valid;
  logic fifo_in_ready;
  word_t fifo_in_word;
  logic [WordBits-1:0] fifo_out_data;
  logic [$clog2(OutDepth+1)-1:0] fifo_count;

  logic meta_push;
  logic data_take;
  logic eof_push;
  meta0_t meta_word;
  logic [WORD_W-1:0] last_word;
  logic [LAST_W:0] eof_bytes;
  logic eof_err;
  logic lsdu_bad;

  assign meta_push = (state == FR_IDLE) && in_i.valid && in_i.word.sof && fifo_in_ready;
  assign data_take = (state == FR_DATA) && in_i.valid && fifo_in_ready;

  always_comb begin
    meta_word = '0;
    meta_word.rx_res = in_ts_i.ts.res[META_TS_W-1:0];
    meta_word.rx_valid = in_ts_i.valid;
    meta_word.port = port_t'(PORT);
    meta_word.host_dest = (PORT == HOST_PORT) ? in_dest : '0;
    meta_word.rsvd[0] = (PORT == HOST_PORT) && in_gen;
    meta_word.cfg_set = cfg_idx;
  end

  // The eof word is held back until the LSDU check is done, so its err also
  // carries an LSDU size mismatch to the buffer and to every cut-through copy.
  always_comb begin
    fifo_in_word = in_i.word;
    fifo_in_word.sof = 1'b0;
    fifo_in_word.meta = 1'b0;
    if (state == FR_IDLE) begin
      fifo_in_word = '0;
      fifo_in_word.data = WORD_W'(meta_word);
      fifo_in_word.sof = 1'b1;
      fifo_in_word.meta = 1'b1;
    end else if (state == FR_END) begin
      fifo_in_word = '0;
      fifo_in_word.data = last_word;
      fifo_in_word.eof = 1'b1;
      fifo_in_word.last_bytes = eof_bytes[LAST_W-1:0];
      fifo_in_word.err = eof_err || lsdu_bad;
    end
  end

  assign fifo_in_valid = meta_push || (data_take && !in_i.word.eof) || eof_push;

  // A stray word outside a frame is dropped, and a sof word waits in
  // FR_IDLE for the cycle that queues its metadata word.
  always_comb begin
    unique case (state)
      FR_IDLE: in_i.ready = in_i.valid && !in_i.word.sof;
      FR_DATA: in_i.ready = fifo_in_ready;
      default: in_i.ready = 1'b0;
    endcase
  end

  rsp_sync_fifo #(
      .WIDTH(WordBits),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_word),
      .out_valid(out_o.valid),
      .out_ready(out_o.ready),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  assign out_o.word = word_t'(fifo_out_data);
  assign out_o.act  = '0;

  // FRAME CAPTURE
  logic [WORD_W-1:0] frame_words[KeepWords];
  logic [WORD_W-1:0] prev_word;
  logic [WordIdxW-1:0] word_idx;
  flen_t rx_bytes;
  ts_t rx_ts;
  logic [3:0] host_dest;
  logic frame_gen;
  logic frame_cfg;

  logic [LAST_W:0] in_bytes;
  logic [LEN_W:0] rx_bytes_sum;

  assign in_bytes = (in_i.word.last_bytes == '0) ? (LAST_W + 1)'(WORD_BYTES) :
      {1'b0, in_i.word.last_bytes};
  assign rx_bytes_sum = {1'b0, rx_bytes} + (LEN_W + 1)'(in_i.word.eof ? in_bytes : WORD_BYTES);

  // Parsed words start from zero so a short frame never carries unknown fields.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_words <= '{default: '0};
    end else if (data_take && (word_idx < WordIdxW'(KeepWords))) begin
      frame_words[word_idx] <= in_i.word.data;
    end
  end

  always_ff @(posedge clk) begin
    if (data_take) begin
      prev_word <= last_word;
      last_word <= in_i.word.data;
    end
    if (data_take && in_i.word.eof) begin
      eof_bytes <= in_bytes;
      eof_err   <= in_i.word.err;
    end
    if (meta_push) begin
      rx_ts     <= in_ts_i.valid ? in_ts_i.ts : '0;
      host_dest <= meta_word.host_dest;
      frame_gen <= meta_word.rsvd[0];
      frame_cfg <= cfg_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_idx <= '0;
      rx_bytes <= '0;
    end else if (meta_push) begin
      word_idx <= '0;
      rx_bytes <= '0;
    end else if (data_take) begin
      if (word_idx != '1) begin
        word_idx <= word_idx + 1'b1;
      end
      rx_bytes <= rx_bytes_sum[LEN_W] ? '1 : rx_bytes_sum[LEN_W-1:0];
    end
  end

  logic [7:0] frame_byte[KeepBytes];

  for (genvar k = 0; k < KeepBytes; k++) begin : g_byte
    assign frame_byte[k] = frame_words[k/WORD_BYTES][8*(k%WORD_BYTES)+:8];
  end

  // HEADER DECODE
  logic [15:0] ether1;
  logic [15:0] ether2;
  logic has_vlan;
  logic has_hsr;
  layout_e layout;
  flen_t type_end;
  logic [15:0] ethertype;
  logic type_known;
  logic is_ptp;
  logic hdr_done;
  logic is_supervision;
  logic [47:0] dst_addr;
  logic [47:0] src_addr;
  logic [7:0] tag_byte[6];
  logic [7:0] ptp_byte[64];

  assign ether1 = {frame_byte[12], frame_byte[13]};
  assign ether2 = {frame_byte[16], frame_byte[17]};
  assign has_vlan = (rx_bytes >= 14) && (ether1 == ETH_VLAN);
  assign has_hsr = has_vlan ? ((rx_bytes >= 18) && (ether2 == ETH_HSR)) :
      ((rx_bytes >= 14) && (ether1 == ETH_HSR));

  always_comb begin
    layout = has_vlan ? (has_hsr ? LAYOUT_VLAN_HSR : LAYOUT_VLAN) :
        (has_hsr ? LAYOUT_HSR : LAYOUT_PLAIN);
    unique case (layout)
      LAYOUT_PLAIN: begin
        type_end  = 14;
        ethertype = ether1;
      end
      LAYOUT_VLAN: begin
        type_end  = 18;
        ethertype = ether2;
      end
      LAYOUT_HSR: begin
        type_end  = 20;
        ethertype = {frame_byte[18], frame_byte[19]};
      end
      default: begin
        type_end  = 24;
        ethertype = {frame_byte[22], frame_byte[23]};
      end
    endcase
  end

  // The PTP header starts right after the EtherType, so type_end is its offset.
  always_comb begin
    for (int j = 0; j < 64; j++) begin
      unique case (layout)
        LAYOUT_PLAIN: ptp_byte[j] = frame_byte[14+j];
        LAYOUT_VLAN:  ptp_byte[j] = frame_byte[18+j];
        LAYOUT_HSR:   ptp_byte[j] = frame_byte[20+j];
        default:      ptp_byte[j] = frame_byte[24+j];
      endcase
    end
    for (int j = 0; j < 6; j++) begin
      tag_byte[j] = has_vlan ? frame_byte[16+j] : frame_byte[12+j];
    end
  end

  assign type_known = rx_bytes >= type_end;
  assign is_ptp = type_known && (ethertype == ETH_PTP);
  assign hdr_done = type_known && (!is_ptp || (rx_bytes >= type_end + 8));
  assign dst_addr = {
    frame_byte[0], frame_byte[1], frame_byte[2], frame_byte[3], frame_byte[4], frame_byte[5]
  };
  assign src_addr = {
    frame_byte[6], frame_byte[7], frame_byte[8], frame_byte[9], frame_byte[10], frame_byte[11]
  };
  assign is_supervision = type_known && (ethertype == ETH_SUPERVISION) &&
      (dst_addr[47:8] == SupervisionPrefix);

  // ADMISSION
  logic adm_known;
  handle_t adm_handle;
  logic adm_admitted;
  logic frame_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      adm_known <= 1'b0;
    end else if (admit_i.valid) begin
      adm_known <= 1'b1;
    end else if (frame_done) begin
      adm_known <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (admit_i.valid) begin
      adm_handle   <= admit_i.handle;
      adm_admitted <= admit_i.admitted;
    end
  end

  // TRUNCATION REPORT
  // The buffer reports an admitted frame's truncation once it has stored or
  // dropped the eof word, which can be after this unit took the eof. The end
  // record waits for that report.
  logic trunc_known;
  logic trunc_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trunc_known <= 1'b0;
      trunc_seen  <= 1'b0;
    end else if (frame_done) begin
      trunc_known <= 1'b0;
      trunc_seen  <= 1'b0;
    end else if (admit_i.trunc_valid) begin
      trunc_known <= 1'b1;
      trunc_seen  <= admit_i.truncated;
    end
  end

  // HEADER RECORD
  hdr_rec_t hdr_rec;
  logic hdr_sent;
  logic hdr_push;
  logic hdr_fifo_ready;

  always_comb begin
    hdr_rec = '0;
    hdr_rec.port = port_t'(PORT);
    hdr_rec.handle = adm_handle;
    hdr_rec.admitted = adm_admitted;
    hdr_rec.cfg_set = frame_cfg;
    hdr_rec.complete = hdr_done;
    hdr_rec.dst = dst_addr;
    hdr_rec.src = src_addr;
    hdr_rec.vlan = has_vlan;
    hdr_rec.hsr = has_hsr && type_known;
    if (has_vlan) begin
      hdr_rec.pcp = frame_byte[14][7:5];
      hdr_rec.vid = {frame_byte[14][3:0], frame_byte[15]};
    end
    if (hdr_rec.hsr) begin
      hdr_rec.hsr_path = tag_byte[2][7:4];
      hdr_rec.hsr_lsdu = {tag_byte[2][3:0], tag_byte[3]};
      hdr_rec.hsr_seq  = {tag_byte[4], tag_byte[5]};
    end
    hdr_rec.ethertype = type_known ? ethertype : '0;
    hdr_rec.ptp = is_ptp;
    hdr_rec.ptp_msg = ptp_byte[0][3:0];
    hdr_rec.ptp_two_step = ptp_byte[6][1];
    hdr_rec.supervision = is_supervision;
    hdr_rec.host_dest = host_dest;
    hdr_rec.gen = frame_gen;
    if (!is_ptp) begin
      hdr_rec.ptp_msg = '0;
      hdr_rec.ptp_two_step = 1'b0;
    end
  end

  assign hdr_push = !hdr_sent && adm_known && hdr_fifo_ready &&
      (((state == FR_DATA) && hdr_done) || (state == FR_END));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_sent <= 1'b0;
    end else if (frame_done) begin
      hdr_sent <= 1'b0;
    end else if (hdr_push) begin
      hdr_sent <= 1'b1;
    end
  end

  // END CALCULATION
  logic end_calc;  // trailer fields registered for the frame in FR_END
  logic [7:0] trailer_byte[PRP_RCT_BYTES];
  logic [11:0] expect_lsdu;
  logic trailer_fits;
  logic [7:0] tail_byte[2*WORD_BYTES];
  flen_t lsdu_bytes;

  assign lsdu_bytes = rx_bytes - (has_vlan ? flen_t'(18) : flen_t'(14));

  for (genvar k = 0; k < WORD_BYTES; k++) begin : g_tail
    assign tail_byte[k] = prev_word[8*k+:8];
    assign tail_byte[WORD_BYTES+k] = last_word[8*k+:8];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_calc <= 1'b0;
    end else begin
      end_calc <= (state == FR_END) && !frame_done;
    end
  end

  // The trailer is the last six bytes, which end eof_bytes into last_word.
  always_ff @(posedge clk) begin
    if ((state == FR_END) && !end_calc) begin
      for (int j = 0; j < PRP_RCT_BYTES; j++) begin
        trailer_byte[j] <= tail_byte[4'(eof_bytes+4'd2+4'(j))];
      end
      expect_lsdu  <= {1'b0, lsdu_bytes};
      trailer_fits <= rx_bytes >= (has_vlan ? flen_t'(24) : flen_t'(20));
    end
  end

  // LSDU CHECK
  // The compare result goes out with the eof word and is kept for the records.
  logic eof_sent;
  logic lsdu_err;

  assign lsdu_bad = hdr_rec.hsr && (hdr_rec.hsr_lsdu != expect_lsdu);
  assign eof_push = (state == FR_END) && end_calc && !eof_sent;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eof_sent <= 1'b0;
      lsdu_err <= 1'b0;
    end else if (frame_done) begin
      eof_sent <= 1'b0;
      lsdu_err <= 1'b0;
    end else if (eof_push && fifo_in_ready) begin
      eof_sent <= 1'b1;
      lsdu_err <= lsdu_bad;
    end
  end

  // END RECORD
  end_rec_t end_rec;
  logic end_push;
  logic end_fifo_ready;
  logic [3:0] trailer_lan;
  logic trailer_ok;

  assign trailer_lan = trailer_byte[2][7:4];
  assign trailer_ok = trailer_fits &&
      ({trailer_byte[4], trailer_byte[5]} == ETH_PRP_SUFFIX) &&
      ((trailer_lan == 4'hA) || (trailer_lan == 4'hB)) &&
      ({trailer_byte[2][3:0], trailer_byte[3]} == expect_lsdu);

  always_comb begin
    end_rec = '0;
    end_rec.port = port_t'(PORT);
    end_rec.handle = adm_handle;
    end_rec.admitted = adm_admitted;
    end_rec.cfg_set = frame_cfg;
    end_rec.err = eof_err || trunc_seen;
    end_rec.len = rx_bytes;
    end_rec.hsr_lsdu_ok = !has_hsr || (type_known && !lsdu_err);
    end_rec.prp = trailer_ok;
    end_rec.prp_seq = {trailer_byte[0], trailer_byte[1]};
    end_rec.prp_path = trailer_lan;
    end_rec.supervision = is_supervision;
  end

  // PTP RECORD
  ptp_rec_t ptp_rec;
  logic ptp_wanted;
  logic ptp_slot_free;

  rsp_classifier_ptp u_ptp (
      .port      (port_t'(PORT)),
      .handle    (adm_handle),
      .frame_len (rx_bytes),
      .ptp_offset(type_end),
      .ptp_byte  (ptp_byte),
      .rx_ts     (rx_ts),
      .rec       (ptp_rec),
      .rec_wanted(ptp_wanted)
  );

  logic ptp_send;

  assign ptp_send = is_ptp && hdr_done && !eof_err && !lsdu_err && ptp_wanted;
  assign ptp_slot_free = !ptp_o.valid || ptp_o.ready;
  assign end_push = (state == FR_END) && eof_sent && hdr_sent && end_fifo_ready &&
      (!adm_admitted || trunc_known) && (!ptp_send || ptp_slot_free);
  assign frame_done = end_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptp_o.valid <= 1'b0;
    end else if (end_push && ptp_send) begin
      ptp_o.valid <= 1'b1;
    end else if (ptp_o.ready) begin
      ptp_o.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (end_push && ptp_send) begin
      ptp_o.rec <= ptp_rec;
    end
  end

  // RECORD FIFOS
  logic [HdrBits-1:0] hdr_fifo_out;
  logic [EndBits-1:0] end_fifo_out;
  logic end_fifo_valid;
  logic [$clog2(RecDepth+1)-1:0] hdr_count;
  logic [$clog2(RecDepth+1)-1:0] end_count;
  logic [1:0] hdr_ahead;  // header records taken whose end record is not

  rsp_sync_fifo #(
      .WIDTH(HdrBits),
      .DEPTH(RecDepth)
  ) u_hdr_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hdr_push),
      .in_ready (hdr_fifo_ready),
      .in_data  (hdr_rec),
      .out_valid(hdr_o.valid),
      .out_ready(hdr_o.ready),
      .out_data (hdr_fifo_out),
      .count    (hdr_count)
  );

  rsp_sync_fifo #(
      .WIDTH(EndBits),
      .DEPTH(RecDepth)
  ) u_end_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_push),
      .in_ready (end_fifo_ready),
      .in_data  (end_rec),
      .out_valid(end_fifo_valid),
      .out_ready(end_o.ready && (hdr_ahead != '0)),
      .out_data (end_fifo_out),
      .count    (end_count)
  );

  assign hdr_o.rec   = hdr_rec_t'(hdr_fifo_out);
  assign end_o.rec   = end_rec_t'(end_fifo_out);

  // An end record is offered only once its header record has been taken.
  assign end_o.valid = end_fifo_valid && (hdr_ahead != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_ahead <= '0;
    end else begin
      hdr_ahead <= hdr_ahead + 2'(hdr_o.valid && hdr_o.ready) - 2'(end_o.valid && end_o.ready);
    end
  end

  // FRAME STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= FR_IDLE;
    end else begin
      unique case (state)
        FR_IDLE: if (meta_push) state <= FR_DATA;
        FR_DATA: if (data_take && in_i.word.eof) state <= FR_END;
        default: if (frame_done) state <= FR_IDLE;
      endcase
    end
  end

  assign busy = (in_i.valid && in_i.word.sof) || (state != FR_IDLE) || (end_count != '0);

  logic unused_counts;
  assign unused_counts = ^{fifo_count, hdr_count};

endmodule
