// Peer delay: Pdelay_Req per port and interval, one-step answers, filtered link delay.
module rsp_pdelay
  import rsp_pkg::*;
  import rsp_pdelay_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // PTP RECORDS, BROADCAST TO EVERY PTP UNIT
           rsp_ptp_if.mon                 ptp_i    [NUM_PORTS],
    output logic          [NUM_PORTS-1:0] ptp_ready,

    // TRANSMIT TIMES OF OWN REQUESTS
    rsp_ts_if.snk req_ts_i[NUM_GMII],

    // GENERATED FRAMES
           rsp_stream_if.src       gen_o,
    output logic             [3:0] gen_dest,
           rsp_ts_if.src           gen_ts_o,

    // CONFIGURATION AND STATUS
    input  cfg_port_t                  active     [NUM_GMII],
    input  logic        [        63:0] clock_id,               // the node's clockIdentity
    input  pdelay_cfg_t                pcfg,
    input  logic        [NUM_GMII-1:0] rx_in_reset,
    output pdelay_sts_t                psts
);

  localparam int UsW = $clog2(US_CYCLES);
  localparam int IntervalW = $bits(pcfg.interval_us);
  localparam int MissW = $bits(pcfg.lost_limit);

  // RECORDS
  // Every record is taken at once, so the classifiers never wait on this unit.
  logic     [NUM_GMII-1:0] rec_take;
  ptp_rec_t [NUM_GMII-1:0] rec;

  assign ptp_ready = '1;

  logic unused_override;  // the register block chooses the link delay
  assign unused_override = ^pcfg.link_override;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rec
    if (p < NUM_GMII) begin : g_gmii
      assign rec_take[p] = ptp_i[p].valid && ptp_i[p].ready;
      assign rec[p] = ptp_i[p].rec;
    end else begin : g_host
      logic unused_host;
      assign unused_host = ^{ptp_i[p].valid, ptp_i[p].ready, ptp_i[p].rec};
    end
  end

  // INTERVAL TIMER
  logic [      UsW-1:0] us_count;
  logic [IntervalW-1:0] elapsed_us;
  logic [IntervalW-1:0] interval;
  logic                 us_tick;
  logic                 tick;

  assign interval = (pcfg.interval_us == '0) ? IntervalW'(1) : pcfg.interval_us;
  assign us_tick  = us_count == UsW'(US_CYCLES - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      us_count   <= '0;
      elapsed_us <= '0;
      tick       <= 1'b0;
    end else begin
      us_count <= us_tick ? '0 : us_count + 1'b1;
      tick     <= 1'b0;
      if (us_tick) begin
        if (elapsed_us + 1'b1 >= interval) begin
          elapsed_us <= '0;
          tick       <= 1'b1;
        end else begin
          elapsed_us <= elapsed_us + 1'b1;
        end
      end
    end
  end

  // SHARED UNITS
  logic     [NUM_GMII-1:0]               req_pend;
  logic     [NUM_GMII-1:0][        15:0] req_seq;
  logic     [NUM_GMII-1:0]               resp_pend;
  answer_t  [NUM_GMII-1:0]               answer;
  logic     [NUM_GMII-1:0][        47:0] node_addr;
  logic     [NUM_GMII-1:0][        63:0] req_clock;
  logic     [NUM_GMII-1:0][        63:0] resp_clock;
  logic     [NUM_GMII-1:0]               commit;  // a good sample enters the filter
  logic     [NUM_GMII-1:0]               miss;  // an exchange is counted missed
  logic     [NUM_GMII-1:0]               req_start;
  logic     [NUM_GMII-1:0]               resp_start;
  logic     [NUM_GMII-1:0]               req_done;
  logic     [NUM_GMII-1:0]               resp_done;
  logic     [NUM_GMII-1:0]               calc_ready;  // waits for a pipeline slot
  logic     [NUM_GMII-1:0]               issue;
  calc_in_t [NUM_GMII-1:0]               operands;
  logic     [NUM_GMII-1:0][SAMPLE_W-1:0] filt;
  logic     [NUM_GMII-1:0]               valid;
  logic                                  calc_in_valid;
  calc_in_t                              calc_in;
  logic                                  wb_valid;
  port_t                                 wb_port;
  logic                                  wb_ok;
  logic     [SAMPLE_W-1:0]               wb_sample;
  logic     [SAMPLE_W-1:0]               wb_filt;

  rsp_pdelay_gen u_gen (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_pend  (req_pend),
      .req_seq   (req_seq),
      .resp_pend (resp_pend),
      .answer    (answer),
      .node_addr (node_addr),
      .req_clock (req_clock),
      .resp_clock(resp_clock),
      .req_start (req_start),
      .resp_start(resp_start),
      .req_done  (req_done),
      .resp_done (resp_done),
      .gen_o     (gen_o),
      .gen_dest  (gen_dest),
      .gen_ts_o  (gen_ts_o)
  );

  // Lower port first, so a sample waits at most five cycles.
  always_comb begin
    issue = '0;
    calc_in_valid = 1'b0;
    calc_in = operands[0];
    for (int p = NUM_GMII - 1; p >= 0; p--) begin
      if (calc_ready[p]) begin
        issue = '0;
        issue[p] = 1'b1;
        calc_in_valid = 1'b1;
        calc_in = operands[p];
      end
    end
  end

  rsp_pdelay_calc u_calc (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (calc_in_valid),
      .in        (calc_in),
      .shift     (pcfg.shift),
      .filt      (filt),
      .seeded    (valid),
      .out_valid (wb_valid),
      .out_port  (wb_port),
      .out_ok    (wb_ok),
      .out_sample(wb_sample),
      .out_filt  (wb_filt)
  );

  // PORTS
  for (genvar p = 0; p < NUM_GMII; p++) begin : g_port
    ex_state_e                 state;
    logic      [         15:0] seq;
    logic                      t1_valid;
    logic      [META_TS_W-1:0] t1;
    logic      [META_TS_W-1:0] t4;
    logic                      two_step;
    logic      [   CORR_W-1:0] corr_resp;
    logic      [   CORR_W-1:0] corr_fu;
    ptp_time_t                 t2;
    ptp_time_t                 t3;
    logic      [         63:0] ex_clock;  // identity that the exchange's request carries
    logic      [PORT_ID_W-1:0] ex_id;
    logic      [PORT_ID_W-1:0] resp_src;  // sender of the exchange's first Pdelay_Resp
    logic                      resp_seen;
    logic                      multi;  // a second matching Pdelay_Resp came
    logic                      counted;  // the exchange in progress has counted its miss
    logic                      enabled;
    logic                      open;  // an exchange waits for something
    logic                      live;  // an exchange has not ended yet
    logic                      match;
    logic                      resp_match;
    logic                      resp_in;
    logic                      second;
    logic                      fu_in;
    logic                      req_in;
    logic                      wb_here;
    logic                      wb_use;
    logic                      wb_now;  // result of the exchange in progress
    logic                      wb_late;  // result of the exchange closed at the last tick
    logic                      in_calc;
    logic                      discard;  // result in the pipeline dropped by ENABLE or a reset
    logic                      late;
    logic                      late_multi;
    logic                      held;
    logic      [ SAMPLE_W-1:0] held_sample;
    logic      [ SAMPLE_W-1:0] held_filt;
    logic                      result_ok;  // good result of the exchange in progress
    logic                      close_good;
    logic                      close_miss;
    logic                      go_late;
    logic      [ SAMPLE_W-1:0] commit_sample;
    logic      [ SAMPLE_W-1:0] commit_filt;
    logic      [    MissW-1:0] miss_run;
    logic      [    MissW-1:0] miss_next;
    logic      [    MissW-1:0] limit;
    logic      [ SAMPLE_W-1:0] sample;
    logic      [         31:0] count_req_sent;
    logic      [         31:0] count_resp_rcvd;
    logic      [         31:0] count_resp_missed;
    logic      [         31:0] count_two_step;
    logic      [         31:0] count_resp_sent;
    logic      [         31:0] count_multi;

    assign node_addr[p] = active[p].node_addr;
    assign resp_clock[p] = clock_id;
    assign req_clock[p] = ex_clock;
    assign ex_id = port_identity(ex_clock, port_t'(p));
    assign enabled = pcfg.enable[p];
    assign open = (state == EX_WAIT) || (state == EX_FOLLOW) || (state == EX_READY);
    assign live = open || (state == EX_DONE);

    // Record matching
    assign match = (rec[p].seq_id == seq) && (rec[p].req_port_id == ex_id);
    assign req_in = rec_take[p] && enabled && active[p].enable &&
        (rec[p].msg_type == PTP_PDELAY_REQ);
    assign resp_match = rec_take[p] && match && (rec[p].msg_type == PTP_PDELAY_RESP);
    assign resp_in = resp_match && (state == EX_WAIT);
    assign second = resp_match && resp_seen && !multi && enabled && !tick;
    assign fu_in = rec_take[p] && (state == EX_FOLLOW) && match &&
        (rec[p].msg_type == PTP_PDELAY_RESP_FU) && (rec[p].src_port_id == resp_src);

    // Exchange
    assign calc_ready[p] = (state == EX_READY) && t1_valid;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state       <= EX_IDLE;
        seq         <= '1;
        ex_clock    <= '0;
        t1_valid    <= 1'b0;
        req_pend[p] <= 1'b0;
      end else if (!enabled) begin
        state    <= EX_IDLE;
        t1_valid <= 1'b0;
        req_pend[p] <= 1'b0;
      end else if (tick) begin
        t1_valid <= 1'b0;
        if (active[p].enable) begin
          state       <= EX_WAIT;
          seq         <= seq + 1'b1;
          ex_clock    <= clock_id;
          req_pend[p] <= 1'b1;
        end else begin
          state       <= EX_IDLE;
          req_pend[p] <= 1'b0;
        end
      end else begin
        if (req_start[p]) begin
          req_pend[p] <= 1'b0;
        end
        if (req_ts_i[p].valid && open && !t1_valid) begin
          t1_valid <= 1'b1;
        end
        if (live && rx_in_reset[p]) begin
          state <= EX_LOST;
        end else if (issue[p]) begin
          state <= EX_DONE;
        end else if (resp_in) begin
          state <= rec[p].two_step ? EX_FOLLOW : EX_READY;
        end else if (fu_in) begin
          state <= EX_READY;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (req_ts_i[p].valid && !t1_valid) begin
        t1 <= req_ts_i[p].ts.res[META_TS_W-1:0];
      end
      if (resp_in) begin
        resp_src  <= rec[p].src_port_id;
        t4        <= rec[p].rx_ts.res[META_TS_W-1:0];
        two_step  <= rec[p].two_step;
        corr_resp <= rec[p].correction;
        corr_fu   <= '0;
        t2        <= rec[p].two_step ? ptp_time_t'(rec[p].timestamp) : '0;
        t3        <= '0;
      end
      if (fu_in) begin
        corr_fu <= rec[p].correction;
        t3      <= ptp_time_t'(rec[p].timestamp);
      end
    end

    assign req_seq[p] = seq;
    assign operands[p] = '{
            port: port_t'(p),
            two_step: two_step,
            t1: t1,
            t4: t4,
            corr_resp: corr_resp,
            corr_fu: corr_fu,
            t2: t2,
            t3: t3
        };

    // Answers
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        resp_pend[p] <= 1'b0;
      end else if (req_in) begin
        resp_pend[p] <= 1'b1;
      end else if (resp_start[p]) begin
        resp_pend[p] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (req_in) begin
        answer[p].seq    <= rec[p].seq_id;
        answer[p].domain <= rec[p].domain;
        answer[p].corr   <= rec[p].correction;
        answer[p].req_id <= rec[p].src_port_id;
        answer[p].t2     <= rec[p].rx_ts.res[META_TS_W-1:0];
      end
    end

    // Second responders and held results
    // A good sample waits for the tick that ends its exchange, so that a second
    // Pdelay_Resp arriving after it can still keep it out of the filter. The filter
    // does not move in between, because a port commits one sample per exchange.
    // The result of an exchange lost to a receive reset is dropped, also when it
    // comes back after the tick, so the exchange counts one miss and no sample.
    // An exchange whose refused sample has counted its miss is not counted again
    // at the tick, whatever happens to it after the refusal.
    assign wb_here = wb_valid && (wb_port == port_t'(p));
    assign wb_use = wb_here && enabled && !discard && (late || (state != EX_LOST));
    assign wb_now = wb_use && !late;
    assign wb_late = wb_use && late;
    assign result_ok = held || (wb_now && wb_ok);
    assign close_good = tick && enabled && (state == EX_DONE) && !multi && result_ok;
    assign close_miss = tick && enabled && !counted &&
        ((open && !issue[p]) || (state == EX_LOST) || ((state == EX_DONE) && multi && result_ok));
    assign go_late = tick && enabled && (((state == EX_DONE) && in_calc && !wb_here) || issue[p]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_calc <= 1'b0;
        discard <= 1'b0;
      end else begin
        if (issue[p]) in_calc <= 1'b1;
        else if (wb_here) in_calc <= 1'b0;
        if (wb_here) discard <= 1'b0;
        else if ((!enabled || ((state == EX_LOST) && !late)) && in_calc) discard <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        resp_seen  <= 1'b0;
        multi      <= 1'b0;
        counted    <= 1'b0;
        held       <= 1'b0;
        late       <= 1'b0;
        late_multi <= 1'b0;
      end else if (!enabled) begin
        resp_seen <= 1'b0;
        multi     <= 1'b0;
        counted   <= 1'b0;
        held      <= 1'b0;
        late      <= 1'b0;
      end else if (tick) begin
        resp_seen  <= 1'b0;
        multi      <= 1'b0;
        counted    <= 1'b0;
        held       <= 1'b0;
        late       <= go_late;
        late_multi <= multi;
      end else begin
        if (resp_in) resp_seen <= 1'b1;
        if (second) multi <= 1'b1;
        if (wb_now && !wb_ok) counted <= 1'b1;
        if (wb_now && wb_ok) held <= 1'b1;
        if (wb_here) late <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (wb_now && wb_ok) begin
        held_sample <= wb_sample;
        held_filt   <= wb_filt;
      end
    end

    // Link delay and its valid flag
    assign commit[p] = close_good || (wb_late && wb_ok && !late_multi);
    assign commit_sample = held ? held_sample : wb_sample;
    assign commit_filt = held ? held_filt : wb_filt;
    assign miss[p] = close_miss || (wb_now && !wb_ok) || (wb_late && (!wb_ok || late_multi));
    assign limit = (pcfg.lost_limit == '0) ? MissW'(1) : pcfg.lost_limit;
    assign miss_next = (&miss_run) ? miss_run : miss_run + 1'b1;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid[p] <= 1'b0;
        miss_run <= '0;
        filt[p]  <= '0;
        sample   <= '0;
      end else if (!enabled) begin
        valid[p] <= 1'b0;
        miss_run <= '0;
      end else if (commit[p]) begin
        valid[p] <= 1'b1;
        miss_run <= '0;
        filt[p]  <= commit_filt;
        sample   <= commit_sample;
      end else if (miss[p]) begin
        miss_run <= miss_next;
        if (miss_next >= limit) begin
          valid[p] <= 1'b0;
        end
      end
    end

    // Counters
    rsp_event_counter u_req_sent (
        .clk      (clk),
        .rst_n    (rst_n),
        .increment(req_done[p]),
        .value    (count_req_sent)
    );

    rsp_event_counter u_resp_rcvd (
        .clk      (clk),
        .rst_n    (rst_n),
        .increment(resp_in),
        .value    (count_resp_rcvd)
    );

    rsp_event_counter u_resp_missed (
        .clk      (clk),
        .rst_n    (rst_n),
        .increment(miss[p]),
        .value    (count_resp_missed)
    );

    rsp_event_counter u_two_step (
        .clk      (clk),
        .rst_n    (rst_n),
        .increment(resp_in && rec[p].two_step),
        .value    (count_two_step)
    );

    rsp_event_counter u_resp_sent (
        .clk      (clk),
        .rst_n    (rst_n),
        .increment(resp_done[p]),
        .value    (count_resp_sent)
    );

    rsp_event_counter u_multi (
        .clk      (clk),
        .rst_n    (rst_n),
        .increment(second),
        .value    (count_multi)
    );

    assign psts.port[p] = '{
            delay: filt[p],
            sample : sample,
            req_sent: count_req_sent,
            resp_rcvd: count_resp_rcvd,
            resp_missed: count_resp_missed,
            two_step: count_two_step,
            resp_sent: count_resp_sent,
            multi_resp: count_multi
        };
  end

  assign psts.valid = valid;

endmodule
