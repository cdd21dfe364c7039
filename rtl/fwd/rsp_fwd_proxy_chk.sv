// Assertions on the proxy node table: record hold, record rate and latency, unique entries, clears and learn queue.
module rsp_fwd_proxy_chk
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_valid,
    input logic                     in_ready,
    input logic                     out_valid,
    input logic                     out_ready,
    input rec_t                     out_rec,
    input logic                     busy,
    input logic [              1:0] slot,
    input logic                     valid      [PROXY_ENTRIES],
    input logic                     pair       [PROXY_ENTRIES],
    input logic                     write_valid,
    input logic [PROXY_INDEX_W-1:0] write_index,
    input logic [             47:0] write_addr,
    input logic                     learn_valid,
    input logic [              2:0] queue_count,
    input logic [  PROXY_AGE_W-1:0] now,
    input logic [  PROXY_AGE_W-1:0] now_ahead,
    input logic                     clear_all,
    input logic [    NUM_PAIRS-1:0] pair_clear,
    input logic                     learn_miss,
    input logic                     overflow
);

  localparam int LearnDepth = 4;

  // ADDRESSES WRITTEN
  // The checker keeps the address of every entry from the write port, because
  // the table holds them in RAM.
  logic [47:0] addr[PROXY_ENTRIES];

  always_ff @(posedge clk) begin
    if (write_valid) begin
      addr[write_index] <= write_addr;
    end
  end

  // One address and pair is held by one way at most.
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int s = 0; s < PROXY_SETS; s++) begin
      for (int a = 0; a < PROXY_WAYS; a++) begin
        for (int b = a + 1; b < PROXY_WAYS; b++) begin
          if (valid[a*PROXY_SETS+s] && valid[b*PROXY_SETS+s] &&
              pair[a*PROXY_SETS+s] == pair[b*PROXY_SETS+s] &&
              addr[a*PROXY_SETS+s] == addr[b*PROXY_SETS+s]) begin
            duplicate = 1'b1;
          end
        end
      end
    end
  end

  logic [NUM_PAIRS-1:0] pair_live;
  logic                 any_live;

  always_comb begin
    pair_live = '0;
    for (int e = 0; e < PROXY_ENTRIES; e++) begin
      if (valid[e]) begin
        pair_live[pair[e]] = 1'b1;
      end
    end
  end

  assign any_live = pair_live != '0;

  // Every entry sits in the set of its address.
  logic misplaced;

  always_comb begin
    misplaced = 1'b0;
    for (int e = 0; e < PROXY_ENTRIES; e++) begin
      if (valid[e] && proxy_hash(addr[e]) != PROXY_SET_W'(e % PROXY_SETS)) begin
        misplaced = 1'b1;
      end
    end
  end

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_rec
  ));

  // A record is taken in every learn slot while the output is taken.
  a_record_rate :
  assert property (@(posedge clk) disable iff (!rst_n) out_ready && slot == 2'd0 |-> in_ready);

  // The forwarding proof's stand-in for the table keeps to these three, at a free phase.
  // The sampled reset is part of the first two, because the table is ready in every cycle
  // of a reset, and a reset released at a clock edge is already high when its last cycle
  // is checked.
  a_ready_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && in_ready |=> !in_ready [* 3]);

  a_lookup_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && in_valid && in_ready |=> !out_valid [* 3] ##1 out_valid);

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready && busy |-> out_valid && out_ready);

  a_busy_with_output :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> busy);

  a_no_proxy_on_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_rec.last |-> !out_rec.proxy_src && !out_rec.proxy_dst);

  a_unique_entries :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate);

  a_entry_in_its_set :
  assert property (@(posedge clk) disable iff (!rst_n) !misplaced);

  a_clear_all :
  assert property (@(posedge clk) disable iff (!rst_n) clear_all |=> !any_live);

  a_clear_pair0 :
  assert property (@(posedge clk) disable iff (!rst_n) pair_clear[0] |=> !pair_live[0]);

  a_clear_pair1 :
  assert property (@(posedge clk) disable iff (!rst_n) pair_clear[1] |=> !pair_live[1]);

  a_overflow_is_miss :
  assert property (@(posedge clk) disable iff (!rst_n) overflow |-> learn_miss);

  // The forwarding unit gives at most one learn per record taken from the
  // table plus the two in its record FIFO, so the queue never fills.
  a_learn_room :
  assert property (@(posedge clk) disable iff (!rst_n) learn_valid |-> queue_count < 3'(LearnDepth));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'(LearnDepth));

  a_tick_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      now_ahead == now || now_ahead == PROXY_AGE_W'(now + 1'b1));

endmodule

bind rsp_fwd_proxy rsp_fwd_proxy_chk u_proxy_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_rec    (out_rec),
    .busy       (busy),
    .slot       (slot),
    .valid      (valid),
    .pair       (pair),
    .write_valid(learn_write),
    .write_index({write_way, learn_set}),
    .write_addr (learn_addr_q),
    .learn_valid(learn_valid),
    .queue_count(queue_count),
    .now        (now),
    .now_ahead  (now_ahead),
    .clear_all  (acc.clear_all),
    .pair_clear (pair_clear),
    .learn_miss (acc.learn_miss),
    .overflow   (acc.overflow)
);
