// Proof stand-in for the proxy node table: the real record handshake at a free phase, with free lookup results.
module rsp_fwd_proxy
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;
#(
    parameter int TICK_W = PROXY_TICK_W
) (
    input logic clk,
    input logic rst_n,

    // RECORDS
    input  logic in_valid,
    output logic in_ready,
    input  rec_t in_rec,
    output logic out_valid,
    input  logic out_ready,
    output rec_t out_rec,

    // LEARNING
    input logic        learn_valid,
    input logic        learn_pair,
    input logic [47:0] learn_addr,

    input mode_e mode[NUM_GMII],

    rsp_proxy_if.fwd acc,

    output logic busy
);

  // FREE TABLE ANSWERS
  // These are left undriven and the proof script gives them a free value every cycle. Every
  // answer the real table could give is allowed, so a safety property proved here holds for
  // the real table.
  logic               free_take;
  logic               free_src;
  logic               free_dst;
  proxy_view_t        free_view;
  logic               free_miss;
  logic               free_overflow;
  logic               free_walk_valid;
  logic               free_walk_pair;
  logic        [47:0] free_walk_addr;

  // LOOKUP PIPELINE
  // The real table is ready only in slot 0, so at most once in four cycles, and offers the
  // record four cycles after it took it. Here the ready comes in any cycle that free_take
  // picks, at least four cycles after the one before. This also covers the real phase.
  logic        [ 1:0] since_ready;
  logic               look_valid;
  logic               look_done;
  rec_t               look_rec;

  assign look_done = since_ready == 2'd3;
  assign in_ready  = free_take && look_done && (!look_valid || out_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_ready <= 2'd3;
      look_valid  <= 1'b0;
    end else begin
      if (in_ready) begin
        since_ready <= '0;
      end else if (!look_done) begin
        since_ready <= since_ready + 1'b1;
      end
      if (in_ready) begin
        look_valid <= in_valid;
      end else if (out_valid && out_ready) begin
        look_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready) begin
      look_rec           <= in_rec;
      look_rec.proxy_src <= !in_rec.last && free_src;
      look_rec.proxy_dst <= !in_rec.last && free_dst;
    end
  end

  assign out_valid = look_valid && look_done;
  assign out_rec   = look_rec;
  assign busy      = look_valid;

  // REGISTER ACCESS AND WALK
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc.view       <= '0;
      acc.learn_miss <= 1'b0;
      acc.overflow   <= 1'b0;
      acc.walk_valid <= 1'b0;
    end else begin
      acc.view       <= free_view;
      acc.learn_miss <= free_miss;
      acc.overflow   <= free_overflow;
      acc.walk_valid <= free_walk_valid;
    end
  end

  always_ff @(posedge clk) begin
    acc.walk_pair <= free_walk_pair;
    acc.walk_addr <= free_walk_addr;
  end

endmodule
