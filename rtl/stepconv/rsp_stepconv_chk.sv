// Assertions on the step converter's slots, releases and handshakes.
module rsp_stepconv_chk
  import rsp_pkg::*;
#(
    parameter int NUM_SLOTS = 24
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       hold_valid,
    input logic                       hold_ready,
    input end_rec_t                   hold_fin,
    input logic      [HOLD_CTX_W-1:0] hold_ctx,
    input logic                       rel_valid,
    input logic                       rel_ready,
    input end_rec_t                   rel_fin,
    input logic      [HOLD_CTX_W-1:0] rel_ctx,
    input logic                       rel_convert,
    input logic                       patch_valid,
    input logic                       patch_ready,
    input buf_addr_t                  patch_addr,
    input logic      [    WORD_W-1:0] patch_data,
    input logic                       patch_push,
    input logic                       patch_fifo_ready,
    input logic      [ NUM_SLOTS-1:0] slot_live,
    input handle_t                    slot_handle     [NUM_SLOTS]
);

  // HANDSHAKES
  logic                       hold_stalled;
  end_rec_t                   hold_fin_q;
  logic      [HOLD_CTX_W-1:0] hold_ctx_q;
  logic                       rel_stalled;
  end_rec_t                   rel_fin_q;
  logic      [HOLD_CTX_W-1:0] rel_ctx_q;
  logic                       rel_convert_q;
  logic                       patch_stalled;
  buf_addr_t                  patch_addr_q;
  logic      [    WORD_W-1:0] patch_data_q;

  always_ff @(posedge clk) begin
    hold_stalled  <= rst_n && hold_valid && !hold_ready;
    hold_fin_q    <= hold_fin;
    hold_ctx_q    <= hold_ctx;
    rel_stalled   <= rst_n && rel_valid && !rel_ready;
    rel_fin_q     <= rel_fin;
    rel_ctx_q     <= rel_ctx;
    rel_convert_q <= rel_convert;
    patch_stalled <= rst_n && patch_valid && !patch_ready;
    patch_addr_q  <= patch_addr;
    patch_data_q  <= patch_data;
  end

  a_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_stalled |-> hold_valid && hold_fin == hold_fin_q && hold_ctx == hold_ctx_q);

  a_rel_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_stalled |-> rel_valid && rel_fin == rel_fin_q && rel_ctx == rel_ctx_q
      && rel_convert == rel_convert_q);

  a_patch_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      patch_stalled |-> patch_valid && patch_addr == patch_addr_q && patch_data == patch_data_q);

  // The FIFO can fill, since the record in flight adds its entry after records stop, so only
  // a push may not meet it full.
  a_patch_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) patch_push |-> patch_fifo_ready);

  a_patch_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      patch_valid |-> patch_addr[CELL_WORD_W-1:0] inside {4'd1, 4'd2, 4'd3});

  // SLOT OWNERSHIP
  logic shared_owner;  // two live slots name the same frame

  always_comb begin
    shared_owner = 1'b0;
    for (int a = 0; a < NUM_SLOTS; a++) begin
      for (int b = a + 1; b < NUM_SLOTS; b++) begin
        if (slot_live[a] && slot_live[b] && slot_handle[a] == slot_handle[b]) begin
          shared_owner = 1'b1;
        end
      end
    end
  end

  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !shared_owner);

  // HAND-OVER AND RELEASE
  // Every frame handed over is released exactly once, and a converted release
  // follows the write of word 3 into its head cell.
  logic    [NUM_CELLS-1:0] held;
  logic    [NUM_CELLS-1:0] patched;
  logic                    hold_take;
  logic                    rel_take;
  logic                    patch_done;
  handle_t                 patch_handle;

  assign hold_take = hold_valid && hold_ready;
  assign rel_take = rel_valid && rel_ready;
  assign patch_handle = patch_addr[BUF_ADDR_W-1:CELL_WORD_W];
  assign patch_done = patch_valid && patch_ready && patch_addr[CELL_WORD_W-1:0] == 4'd3;

  a_hold_once :
  assert property (@(posedge clk) disable iff (!rst_n) hold_take |-> !held[hold_fin.handle]);

  a_release_once :
  assert property (@(posedge clk) disable iff (!rst_n) rel_take |-> held[rel_fin.handle]);

  a_convert_patched :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_take && rel_convert |-> patched[rel_fin.handle]);

  a_patch_held :
  assert property (@(posedge clk) disable iff (!rst_n) patch_valid |-> held[patch_handle]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held    <= '0;
      patched <= '0;
    end else begin
      if (patch_done) begin
        patched[patch_handle] <= 1'b1;
      end
      if (rel_take) begin
        held[rel_fin.handle]    <= 1'b0;
        patched[rel_fin.handle] <= 1'b0;
      end
      if (hold_take) begin
        held[hold_fin.handle] <= 1'b1;
      end
    end
  end

endmodule

bind rsp_stepconv rsp_stepconv_chk #(
    .NUM_SLOTS(NumSlots)
) u_stepconv_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .hold_valid      (hold_valid),
    .hold_ready      (hold_ready),
    .hold_fin        (hold_fin),
    .hold_ctx        (hold_ctx),
    .rel_valid       (rel_valid),
    .rel_ready       (rel_ready),
    .rel_fin         (rel_fin),
    .rel_ctx         (rel_ctx),
    .rel_convert     (rel_convert),
    .patch_valid     (patch_valid),
    .patch_ready     (patch_ready),
    .patch_addr      (patch_addr),
    .patch_data      (patch_data),
    .patch_push      (matched),
    .patch_fifo_ready(patch_fifo_ready),
    .slot_live       (slot_live),
    .slot_handle     (slot_handle)
);
