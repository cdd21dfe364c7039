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
    input logic    [ NUM_GMII-1:0] issue,
    input logic    [ NUM_GMII-1:0] valid,
    input logic    [ NUM_GMII-1:0] commit,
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
    .issue       (issue),
    .valid       (valid),
    .commit      (commit),
    .wb_valid    (wb_valid),
    .wb_port     (wb_port),
    .wb_ok       (wb_ok)
);
