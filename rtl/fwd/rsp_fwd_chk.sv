// Assertions on the forwarding unit's handshakes, copy accounting and reservations.
module rsp_fwd_chk
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic       [ NUM_PORTS-1:0]                 hdr_valid,
    input logic       [ NUM_PORTS-1:0]                 hdr_ready,
    input hdr_rec_t                                    hdr_rec    [NUM_PORTS],
    input logic       [ NUM_PORTS-1:0]                 end_valid,
    input logic       [ NUM_PORTS-1:0]                 end_ready,
    input end_rec_t                                    end_rec    [NUM_PORTS],
    input cfg_port_t                                   sets       [NUM_PORTS][2],
    input logic       [ NUM_PORTS-1:0][NUM_QCLASS-1:0] credit,
    input logic                                        rsv_valid,
    input port_mask_t                                  rsv_mask,
    input qclass_e                                     rsv_class,
    input logic                                        unrsv_valid,
    input port_mask_t                                  unrsv_mask,
    input qclass_e                                     unrsv_class,
    input logic                                        enq_valid,
    input logic                                        enq_ready,
    input enq_t                                        enq_entry,
    input logic                                        req_valid,
    input logic                                        req_ready,
    input dup_req_t                                    req,
    input logic                                        rsp_valid,
    input logic       [ DUP_TAG_W-1:0]                 rsp_tag,
    input logic                                        copy_valid,
    input handle_t                                     copy_handle,
    input logic       [    PORT_W-1:0]                 copy_add,
    input logic                                        copy_done,
    input logic                                        ctx_pop,
    input logic                                        ctx_req,
    input port_mask_t                                  ctx_rsv,
    input port_mask_t                                  ctx_grant,
    input logic       [ NUM_PORTS-1:0][           1:0] inflight,
    input logic                                        hold_take,
    input logic                                        rel_take,
    input logic                                        idle,
    input logic       [PARK_SLOTS-1:0]                 park_slots,
    input logic       [PARK_SLOTS-1:0]                 park_woken,
    input logic                                        park_valid,
    input port_t                                       park_port,
    input logic       [ NUM_PORTS-1:0]                 end_hold
);

  localparam int CountW = 8;
  localparam int RETRY_BOUND = 64;  // cycles a woken decision may wait for the issue stage
  localparam int AgeW = $clog2(RETRY_BOUND + 1);

  // FRAME TRACKING
  logic own_of[NUM_CELLS];  // received on a ring port from this node
  logic open_of[NUM_CELLS];  // admitted, done not yet seen
  port_mask_t sent_of[NUM_CELLS];
  logic [PORT_W:0] queued_of[NUM_CELLS];
  logic [PORT_W:0] added_of[NUM_CELLS];
  logic [NUM_PORTS-1:0] port_open;
  logic [CountW-1:0] ends_open;
  logic [CountW-1:0] held_syncs;  // handed to the step converter, not released yet

  // RESERVATIONS AND GRANTS
  logic [CountW-1:0] held[NUM_PORTS][NUM_QCLASS];
  port_mask_t expect_mask;
  logic [DUP_TAG_W-1:0] tag_fifo[CTX_DEPTH];
  logic [DUP_TAG_W-1:0] tag_wr;
  logic [DUP_TAG_W-1:0] tag_rd;
  logic [DUP_TAG_W:0] tag_count;

  logic enq_fire;
  port_mask_t enq_bit;
  port_mask_t granted;
  logic hdr_take;
  logic end_take;
  handle_t take_handle;
  logic take_admitted;
  logic take_own;
  port_mask_t credit_of_class;
  logic held_short;
  logic held_left;

  assign enq_fire = enq_valid && enq_ready;
  assign enq_bit  = enq_fire ? port_mask_t'(1) << enq_entry.egress : '0;
  assign granted  = ctx_req ? (ctx_grant & ctx_rsv) : ctx_rsv;

  always_comb begin
    hdr_take = 1'b0;
    end_take = 1'b0;
    take_handle = '0;
    take_admitted = 1'b0;
    take_own = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (hdr_valid[p] && hdr_ready[p]) begin
        hdr_take = 1'b1;
        take_handle = hdr_rec[p].handle;
        take_admitted = hdr_rec[p].admitted;
        take_own = is_ring_port(port_t'(p)) &&
            hdr_rec[p].src == sets[p][hdr_rec[p].cfg_set].node_addr;
      end
      if (end_valid[p] && end_ready[p]) begin
        end_take = 1'b1;
        take_admitted = end_rec[p].admitted;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      credit_of_class[q] = credit[q][rsv_class];
    end
  end

  always_comb begin
    held_short = 1'b0;
    held_left  = 1'b0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      for (int c = 0; c < NUM_QCLASS; c++) begin
        logic [CountW-1:0] used;
        used = CountW'(unrsv_valid && unrsv_class == qclass_e'(c) && unrsv_mask[q])
            + CountW'(enq_fire && enq_entry.egress == port_t'(q) && enq_entry.qclass == qclass_e'(c));
        held_short |= used > held[q][c];
        held_left |= held[q][c] != '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int h = 0; h < NUM_CELLS; h++) begin
        own_of[h] <= 1'b0;
        open_of[h] <= 1'b0;
        sent_of[h] <= '0;
        queued_of[h] <= '0;
        added_of[h] <= '0;
      end
      for (int q = 0; q < NUM_PORTS; q++) begin
        for (int c = 0; c < NUM_QCLASS; c++) begin
          held[q][c] <= '0;
        end
      end
      port_open <= '0;
      ends_open <= '0;
      held_syncs <= '0;
      expect_mask <= '0;
      tag_wr <= '0;
      tag_rd <= '0;
      tag_count <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (hdr_valid[p] && hdr_ready[p]) begin
          port_open[p] <= 1'b1;
        end
        if (end_valid[p] && end_ready[p]) begin
          port_open[p] <= 1'b0;
        end
      end
      if (hdr_take && take_admitted) begin
        own_of[take_handle] <= take_own;
        open_of[take_handle] <= 1'b1;
        sent_of[take_handle] <= '0;
        queued_of[take_handle] <= '0;
        added_of[take_handle] <= '0;
      end
      if (enq_fire) begin
        sent_of[enq_entry.handle]   <= sent_of[enq_entry.handle] | enq_bit;
        queued_of[enq_entry.handle] <= queued_of[enq_entry.handle] + 1'b1;
      end
      if (copy_valid) begin
        added_of[copy_handle] <= added_of[copy_handle] + (PORT_W + 1)'(copy_add);
        if (copy_done) begin
          open_of[copy_handle] <= 1'b0;
        end
      end
      ends_open <= ends_open + CountW'(end_take && take_admitted) - CountW'(copy_valid && copy_done);
      held_syncs <= held_syncs + CountW'(hold_take) - CountW'(rel_take);

      for (int q = 0; q < NUM_PORTS; q++) begin
        for (int c = 0; c < NUM_QCLASS; c++) begin
          held[q][c] <= held[q][c]
              + CountW'(rsv_valid && rsv_class == qclass_e'(c) && rsv_mask[q])
              - CountW'(unrsv_valid && unrsv_class == qclass_e'(c) && unrsv_mask[q])
              - CountW'(enq_fire && enq_entry.egress == port_t'(q) && enq_entry.qclass == qclass_e'(c));
        end
      end

      if (ctx_pop) begin
        expect_mask <= granted;
      end else begin
        expect_mask <= expect_mask & ~enq_bit;
      end

      if (req_valid && req_ready) begin
        tag_fifo[tag_wr] <= req.tag;
        tag_wr <= tag_wr + 1'b1;
      end
      if (rsp_valid) begin
        tag_rd <= tag_rd + 1'b1;
      end
      tag_count <= tag_count + (DUP_TAG_W + 1)'(req_valid && req_ready) - (DUP_TAG_W + 1)'(rsp_valid);
    end
  end

  // PARKED DECISIONS
  logic [$clog2(PARK_SLOTS):0] parked;
  logic [AgeW-1:0] woken_age[PARK_SLOTS];
  logic orphaned;

  always_comb begin
    parked = '0;
    for (int s = 0; s < PARK_SLOTS; s++) begin
      parked = parked + ($clog2(PARK_SLOTS) + 1)'(park_slots[s]);
    end
  end

  // Every end taken is parked and every frame between its header and its end is held back
  // behind an unwoken parked decision of its port, so no copy is left that could end and wake
  // a decision still waiting. This is also the deadlock of the end gate.
  logic [NUM_PORTS-1:0] blocked;

  assign blocked  = end_hold & ~{{(NUM_PORTS - PARK_SLOTS) {1'b0}}, park_woken};
  assign orphaned = (park_slots & ~park_woken) != '0 && (port_open & ~blocked) == '0 &&
      !end_take && ends_open == CountW'(parked);

  always_ff @(posedge clk) begin
    for (int s = 0; s < PARK_SLOTS; s++) begin
      if (!rst_n || !(park_slots[s] && park_woken[s])) begin
        woken_age[s] <= '0;
      end else if (woken_age[s] != '1) begin
        woken_age[s] <= woken_age[s] + 1'b1;
      end
    end
  end

  a_park_not_orphaned :
  assert property (@(posedge clk) disable iff (!rst_n) !orphaned);

  for (genvar s = 0; s < PARK_SLOTS; s++) begin : g_retry
    a_retry_bound :
    assert property (@(posedge clk) disable iff (!rst_n) woken_age[s] < AgeW'(RETRY_BOUND));
  end

  // A decision parks only in the free slot of its own port, so its waiting ports are kept.
  a_park_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_valid |-> 32'(park_port) < PARK_SLOTS && !park_slots[park_port]);

  // An end record held back behind its port's decision is taken soon after that decision is
  // done. Lower ports go first, so the bound allows a record of every other port.
  localparam int GATE_BOUND = 16;

  for (genvar p = 0; p < NUM_GMII; p++) begin : g_gate
    a_held_end_taken :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        end_hold[p]
    ) && end_valid[p] && port_open[p] |-> ##[0:GATE_BOUND] end_ready[p]);
  end

  // The table marks an arrival port at the header only for a ring port.
  a_hdr_mark_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req.kind == DUP_HDR && req.arrival_set |-> is_ring_port(req.arrival));

  // HANDSHAKES
  a_enq_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid && !enq_ready |=> enq_valid && $stable(
      enq_entry
  ));

  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req
  ));

  a_rsp_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_valid |-> tag_count != '0 && rsp_tag == tag_fifo[tag_rd]);

  // COPIES
  a_never_ingress :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid |-> enq_entry.egress != enq_entry.action.ingress);

  a_never_originator :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid && is_ring_port(
      enq_entry.egress
  ) |-> !own_of[enq_entry.handle]);

  a_once_per_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_fire |-> !sent_of[enq_entry.handle][enq_entry.egress]);

  a_enq_granted :
  assert property (@(posedge clk) disable iff (!rst_n) enq_fire |-> expect_mask[enq_entry.egress]);

  a_grants_enqueued :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_pop |-> (expect_mask & ~enq_bit) == '0);

  a_cut_through_asis :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_valid && enq_entry.action.cut_through |->
      enq_entry.action.fmt == FMT_ASIS && enq_entry.action.len == '0);

  // RESERVATIONS
  a_rsv_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsv_valid |-> (rsv_mask & ~credit_of_class) == '0);

  a_rsv_not_with_return :
  assert property (@(posedge clk) disable iff (!rst_n) !(rsv_valid && unrsv_valid));

  a_rsv_used_once :
  assert property (@(posedge clk) disable iff (!rst_n) !held_short);

  a_rsv_balanced :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> !held_left);

  // COPY ACCOUNTING
  a_copy_of_open_frame :
  assert property (@(posedge clk) disable iff (!rst_n) copy_valid |-> open_of[copy_handle]);

  a_done_counts_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      copy_valid && copy_done |->
      added_of[copy_handle] + (PORT_W + 1)'(copy_add) == queued_of[copy_handle]);

  a_handle_reused_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdr_take && take_admitted |-> !open_of[take_handle]);

  a_done_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> ends_open == held_syncs);

  a_inflight_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle && port_open == '0 && !hdr_take && held_syncs == '0 && !rel_take |=> inflight == '0);

  // HELD SYNCS
  a_release_held :
  assert property (@(posedge clk) disable iff (!rst_n) rel_take |-> held_syncs != '0);

endmodule

bind rsp_fwd rsp_fwd_chk u_fwd_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .hdr_valid  (hdr_valid),
    .hdr_ready  (hdr_ready),
    .hdr_rec    (hdr_rec),
    .end_valid  (end_valid),
    .end_ready  (end_ready),
    .end_rec    (end_rec),
    .sets       (sets),
    .credit     (credit),
    .rsv_valid  (rsv_valid),
    .rsv_mask   (rsv_mask),
    .rsv_class  (rsv_class),
    .unrsv_valid(unrsv_valid),
    .unrsv_mask (unrsv_mask),
    .unrsv_class(unrsv_class),
    .enq_valid  (enq_valid),
    .enq_ready  (enq_ready),
    .enq_entry  (enq_entry),
    .req_valid  (req_valid),
    .req_ready  (req_ready),
    .req        (req),
    .rsp_valid  (rsp_valid),
    .rsp_tag    (rsp.tag),
    .copy_valid (copy_valid),
    .copy_handle(copy_handle),
    .copy_add   (copy_add),
    .copy_done  (copy_done),
    .ctx_pop    (ctx_pop),
    .ctx_req    (ctx_head.req),
    .ctx_rsv    (ctx_head.rsv),
    .ctx_grant  (ctx_grant),
    .inflight   (inflight),
    .hold_take  (hold_o.hold_valid && hold_o.hold_ready),
    .rel_take   (hold_o.rel_valid && hold_o.rel_ready),
    .idle       (idle),
    .park_slots (u_park.valid),
    .park_woken (u_park.woken),
    .park_valid (park_valid),
    .park_port  (park_ctx.ingress),
    .end_hold   (end_hold)
);
