// Flat-port shell around the proxy node table for the equivalence check.
module eq_fwd_proxy
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;
(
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
    input logic                 learn_valid,
    input logic                 learn_pair,
    input logic  [        47:0] learn_addr,
    input mode_e [NUM_GMII-1:0] mode,

    // REGISTER ACCESS
    input  logic        [PROXY_FORGET_W-1:0] forget,
    input  logic        [ PROXY_INDEX_W-1:0] index,
    input  logic                             clear_all,
    input  logic        [     NUM_PAIRS-1:0] clear_pair,
    input  logic                             clear_entry,
    output proxy_view_t                      view,
    output logic                             learn_miss,
    output logic                             overflow,

    // SUPERVISION WALK
    input  logic [PROXY_INDEX_W-1:0] walk_index,
    output logic                     walk_valid,
    output logic                     walk_pair,
    output logic [             47:0] walk_addr,

    output logic busy
);

  rsp_proxy_if acc ();
  mode_e mode_array[NUM_GMII];

  for (genvar p = 0; p < NUM_GMII; p++) begin : g_mode
    assign mode_array[p] = mode[p];
  end

  assign acc.forget = forget;
  assign acc.index = index;
  assign acc.clear_all = clear_all;
  assign acc.clear_pair = clear_pair;
  assign acc.clear_entry = clear_entry;
  assign acc.walk_index = walk_index;
  assign view = acc.view;
  assign learn_miss = acc.learn_miss;
  assign overflow = acc.overflow;
  assign walk_valid = acc.walk_valid;
  assign walk_pair = acc.walk_pair;
  assign walk_addr = acc.walk_addr;

  rsp_fwd_proxy u_proxy (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_rec     (in_rec),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_rec    (out_rec),
      .learn_valid(learn_valid),
      .learn_pair (learn_pair),
      .learn_addr (learn_addr),
      .mode       (mode_array),
      .acc        (acc),
      .busy       (busy)
  );
endmodule
