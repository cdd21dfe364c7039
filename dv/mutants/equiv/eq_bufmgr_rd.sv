// Shell around an egress reader that starts it from reset.
module eq_bufmgr_rd
  import rsp_pkg::*;
#(
    parameter int POS_W = 8,
    parameter int RD_LAT = 3,
    parameter int OUT_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic wide,

    // DEQUEUE
    input  logic bind_ok,
    input  logic deq_valid,
    output logic deq_ready,
    input  enq_t deq_entry,

    // STREAM OUT
    output logic    out_valid,
    input  logic    out_ready,
    output word_t   out_word,
    output action_t out_act,

    // FRAME STATUS
    output logic    st_req,
    input  logic    st_gnt,
    output handle_t st_handle,
    input  logic    st_end,
    input  flen_t   st_len,
    input  logic    st_err,

    // WRITER PROGRESS
    input logic    [NUM_PORTS-1:0]            live_active,
    input handle_t [NUM_PORTS-1:0]            live_handle,
    input logic    [NUM_PORTS-1:0][POS_W-1:0] live_pos,
    input logic    [NUM_PORTS-1:0]            live_ended,
    input flen_t   [NUM_PORTS-1:0]            live_len,
    input logic    [NUM_PORTS-1:0]            live_err,

    // LINK READ
    output logic  link_req,
    input  logic  link_gnt,
    output cell_t link_addr,
    input  cell_t link_rdata,

    // BUFFER READ
    output logic                   buf_req,
    output logic                   buf_pair,
    input  logic                   buf_gnt,
    output buf_addr_t              buf_addr,
    input  logic      [WORD_W-1:0] buf_rdata0,
    input  logic      [WORD_W-1:0] buf_rdata1,

    // COPY DONE
    output logic    done_req,
    input  logic    done_gnt,
    output handle_t done_handle
);

  // Reset on the first edge, because before it the registers hold states that
  // no reset leads to.
  logic started = 1'b0;
  logic reset_n;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign reset_n = rst_n && started;

  handle_t live_handle_array[NUM_PORTS];
  flen_t   live_len_array   [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_live
    assign live_handle_array[p] = live_handle[p];
    assign live_len_array[p] = live_len[p];
  end

  rsp_bufmgr_rd #(
      .POS_W    (POS_W),
      .RD_LAT   (RD_LAT),
      .OUT_DEPTH(OUT_DEPTH)
  ) u_rd (
      .clk        (clk),
      .rst_n      (reset_n),
      .wide       (wide),
      .frame_level(),
      .bind_ok    (bind_ok),
      .deq_valid  (deq_valid),
      .deq_ready  (deq_ready),
      .deq_entry  (deq_entry),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_word   (out_word),
      .out_act    (out_act),
      .st_req     (st_req),
      .st_gnt     (st_gnt),
      .st_handle  (st_handle),
      .st_end     (st_end),
      .st_len     (st_len),
      .st_err     (st_err),
      .live_active(live_active),
      .live_handle(live_handle_array),
      .live_pos   (live_pos),
      .live_ended (live_ended),
      .live_len   (live_len_array),
      .live_err   (live_err),
      .link_req   (link_req),
      .link_gnt   (link_gnt),
      .link_addr  (link_addr),
      .link_rdata (link_rdata),
      .buf_req    (buf_req),
      .buf_pair   (buf_pair),
      .buf_gnt    (buf_gnt),
      .buf_addr   (buf_addr),
      .buf_rdata0 (buf_rdata0),
      .buf_rdata1 (buf_rdata1),
      .done_req   (done_req),
      .done_gnt   (done_gnt),
      .done_handle(done_handle)
  );
endmodule
