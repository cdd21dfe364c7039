// Assertions bound to the peer delay unit.
module rsp_pdelay_chk
  import rsp_pkg::*;
  import rsp_pdelay_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    gen_valid,
    input logic                    gen_ready,
    input word_t                   gen_word,
    input action_t                 gen_act,
    input logic    [          3:0] gen_dest,
    input logic                    gen_ts_valid,
    input ts_t                     gen_ts,
    input logic    [NUM_PORTS-1:0] ptp_ready,
    input logic                    tick,
    input logic    [ NUM_GMII-1:0] issue,
    input logic    [ NUM_GMII-1:0] valid,
    input logic    [ NUM_GMII-1:0] commit,
    input logic    [ NUM_GMII-1:0] miss,
    input logic                    wb_valid,
    input port_t                   wb_port,
    input logic                    wb_ok
);

  localparam int PipeDepth = 8;

  // GENERATOR STREAM
  rsp_stream_hold_chk u_gen_hold (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(gen_valid),
      .ready(gen_ready),
      .word (gen_word),
      .act  (gen_act)
  );

  logic [FRAME_IDX_W-1:0] words;  // words of the current frame taken so far

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words <= '0;
    end else if (gen_valid && gen_ready) begin
      words <= gen_word.eof ? '0 : words + 1'b1;
    end
  end

  a_gen_sof :
  assert property (@(posedge clk) disable iff (!rst_n) gen_valid |-> gen_word.sof == (words == '0));

  a_gen_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_valid |-> gen_word.eof == (words == FRAME_IDX_W'(FRAME_WORDS - 1)));

  a_gen_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
      gen_valid |-> !gen_word.meta && !gen_word.err && gen_dest[3] && gen_dest[2:0] < 3'(NUM_GMII));

  a_gen_side_stable :
  assert property (@(posedge clk) disable iff (!rst_n) gen_valid && $past(
      gen_valid
  ) |-> $stable(
      gen_dest
  ) && $stable(
      gen_ts_valid
  ) && $stable(
      gen_ts
  ));

  // RECORDS
  a_records_taken :
  assert property (@(posedge clk) disable iff (!rst_n) ptp_ready == '1);

  // PIPELINE
  a_issue_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue));

  for (genvar p = 0; p < NUM_GMII; p++) begin : g_port
    a_issue_spaced :
    assert property (@(posedge clk) disable iff (!rst_n) issue[p] |=> !issue[p] [* PipeDepth]);

    a_valid_from_sample :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(valid[p]) |-> $past(commit[p]));

    // A sample commits at a tick or with its own late result, and only a good one.
    a_commit_good :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit[p] && wb_valid && wb_port == port_t'(p) |-> wb_ok);

    // An exchange runs from one tick to the next, and its pipeline result may come back
    // after the tick that closed it. It counts at most one miss, so PD_RESP_MISSED and the
    // missed-in-a-row count move at most once per exchange.
    logic in_pipe;  // a sample of the port is in the pipeline
    logic late;  // that sample was issued in the exchange closed at the last tick
    logic now_missed;  // the exchange in progress has counted a miss
    logic late_missed;  // the exchange closed at the last tick has counted a miss
    logic wb_here;
    logic miss_late;  // the miss of a late result
    logic miss_now;

    assign wb_here   = wb_valid && (wb_port == port_t'(p));
    assign miss_late = miss[p] && wb_here && late;
    assign miss_now  = miss[p] && !miss_late;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_pipe     <= 1'b0;
        late        <= 1'b0;
        now_missed  <= 1'b0;
        late_missed <= 1'b0;
      end else begin
        in_pipe <= issue[p] || (in_pipe && !wb_here);
        if (tick) begin
          late        <= issue[p] || (in_pipe && !wb_here);
          now_missed  <= 1'b0;
          late_missed <= now_missed || miss_now;
        end else begin
          if (wb_here) late <= 1'b0;
          if (miss_now) now_missed <= 1'b1;
          if (miss_late) late_missed <= 1'b1;
        end
      end
    end

    a_one_miss :
    assert property (@(posedge clk) disable iff (!rst_n) miss_now |-> !now_missed);

    a_one_late_miss :
    assert property (@(posedge clk) disable iff (!rst_n) miss_late |-> !late_missed);
  end

endmodule

bind rsp_pdelay rsp_pdelay_chk u_pdelay_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .gen_valid   (gen_o.valid),
    .gen_ready   (gen_o.ready),
    .gen_word    (gen_o.word),
    .gen_act     (gen_o.act),
    .gen_dest    (gen_dest),
    .gen_ts_valid(gen_ts_o.valid),
    .gen_ts      (gen_ts_o.ts),
    .ptp_ready   (ptp_ready),
    .tick        (tick),
    .issue       (issue),
    .valid       (valid),
    .commit      (commit),
    .miss        (miss),
    .wb_valid    (wb_valid),
    .wb_port     (wb_port),
    .wb_ok       (wb_ok)
);
