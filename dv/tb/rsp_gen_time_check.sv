// Receive time of every Announce, Sync and supervision frame at the host classifier.
module rsp_gen_time_check
  import rsp_pkg::*;
#(
    parameter int NUM_GEN = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic      [NUM_GEN-1:0] gen_valid,
    input logic      [NUM_GEN-1:0] gen_ready,
    input word_t     [NUM_GEN-1:0] gen_word,
    input res_t                    time_res,
    input ptp_time_t               time_ptp,
    input logic                    out_valid,
    input logic                    out_ready,
    input logic                    out_sof,
    input logic                    out_gen,
    input ts_t                     out_ts
);
  timeunit 1ns; timeprecision 1fs;
  import rsp_tb_pkg::*;

  // Only peer delay hands the mux a receive time of its own (for a Pdelay_Resp),
  // so its frames are left out. Generators 1 and 2 must carry the mux time.
  localparam int FirstStamped = 1;

  typedef struct {
    int  source;
    ts_t expected;
  } take_t;

  take_t taken[$];
  longint checked[NUM_GEN];

  function automatic string show(ts_t ts);
    return $sformatf("res %h ptp %0d.%09d", ts.res, ts.ptp.sec, ts.ptp.ns);
  endfunction

  // FIRST WORDS TAKEN BY THE MUX
  always @(posedge clk) begin
    if (!rst_n) begin
      taken.delete();
    end else begin
      for (int g = 0; g < NUM_GEN; g++) begin
        if (gen_valid[g] && gen_ready[g] && gen_word[g].sof) begin
          taken.push_back('{source: g, expected: '{res: time_res, ptp: time_ptp}});
        end
      end
    end
  end

  // FIRST WORDS TO THE CLASSIFIER
  always @(posedge clk) begin
    take_t first;
    string message;
    if (rst_n && out_valid && out_ready && out_sof && out_gen) begin
      if (taken.size() == 0) begin
        rsp_tb_log::error("gen time: generator frame at the classifier that the mux never took");
      end else begin
        first = taken.pop_front();
        if (first.source >= FirstStamped) begin
          checked[first.source]++;
          if (out_ts !== first.expected) begin
            message =
                $sformatf("gen time: generator %0d frame stamped %s", first.source, show(out_ts));
            rsp_tb_log::error({message, ", taken at ", show(first.expected)});
          end
        end
      end
    end
  end

  final begin
    for (int g = FirstStamped; g < NUM_GEN; g++) begin
      $display("gen time: %0d frames of generator %0d checked", checked[g], g);
    end
  end
endmodule

bind rsp_host rsp_gen_time_check #(
    .NUM_GEN(NUM_GEN)
) u_gen_time_check (
    .clk      (clk),
    .rst_n    (rst_n),
    .gen_valid(gen_valid),
    .gen_ready(gen_ready),
    .gen_word (gen_word),
    .time_res (time_i.res),
    .time_ptp (time_i.ptp),
    .out_valid(rx_o.valid),
    .out_ready(rx_o.ready),
    .out_sof  (rx_o.word.sof),
    .out_gen  (rx_gen),
    .out_ts   (out_ts)
);
