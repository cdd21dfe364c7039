// Switch to host: metadata word as the status beat, then the frame.
module rsp_host_tx
  import rsp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FROM THE HOST TAGGER
    input  logic  in_valid,
    output logic  in_ready,
    input  word_t in_word,

    // AXI4-STREAM OUT
    output logic        m_axis_tvalid,
    input  logic        m_axis_tready,
    output logic [63:0] m_axis_tdata,
    output logic [ 7:0] m_axis_tkeep,
    output logic        m_axis_tlast,
    output logic        m_axis_tuser,

    output mac_tx_evt_t tx_evt
);

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  keep;
    logic        last;
    logic        user;
  } beat_t;

  beat_t       beat_in;
  beat_t       beat_out;
  logic  [1:0] out_count;

  function automatic logic [7:0] keep_of(input logic [LAST_W-1:0] last_bytes);
    logic [7:0] keep;
    for (int b = 0; b < WORD_BYTES; b++) begin
      keep[b] = (last_bytes == '0) || (b < int'(last_bytes));
    end
    return keep;
  endfunction

  // BEAT FORMAT
  always_comb begin
    beat_in.data = in_word.data;
    beat_in.user = in_word.meta;
    beat_in.last = in_word.eof && !in_word.meta;
    beat_in.keep = (in_word.eof && !in_word.meta) ? keep_of(in_word.last_bytes) : 8'hFF;
  end

  rsp_sync_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (beat_in),
      .out_valid(m_axis_tvalid),
      .out_ready(m_axis_tready),
      .out_data (beat_out),
      .count    (out_count)
  );

  assign m_axis_tdata = beat_out.data;
  assign m_axis_tkeep = beat_out.keep;
  // The FIFO storage has no reset, so last is gated to stay known while no beat is shown
  assign m_axis_tlast = beat_out.last && m_axis_tvalid;
  assign m_axis_tuser = beat_out.user;

  // EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_evt <= '0;
    end else begin
      tx_evt.frame    <= m_axis_tvalid && m_axis_tready && m_axis_tlast;
      tx_evt.errored  <= in_valid && in_ready && in_word.eof && in_word.err;
      tx_evt.underrun <= 1'b0;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // fill level and sof are not needed here
  logic unused;
  assign unused = ^{out_count, in_word.sof};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
