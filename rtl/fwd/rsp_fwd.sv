// Forwarding decisions of the switch core.
module rsp_fwd
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
           rsp_hdr_if.snk                         hdr_i   [NUM_PORTS],
           rsp_end_if.snk                         end_i   [NUM_PORTS],
           rsp_dup_if.client                      dup_o,
           rsp_enq_if.fwd                         enq_o,
           rsp_copy_if.fwd                        copy_o,
           rsp_hold_if.fwd                        hold_o,
           rsp_cfg_if.user                        cfg,
           rsp_proxy_if.fwd                       proxy,
    output logic             [NUM_PORTS-1:0][1:0] inflight,
    output fwd_evt_t                              evt     [NUM_PORTS]
);

  // PORT SIGNALS
  logic      [NUM_PORTS-1:0] hdr_valid;
  logic      [NUM_PORTS-1:0] hdr_ready;
  hdr_rec_t                  hdr_rec   [NUM_PORTS];
  logic      [NUM_PORTS-1:0] end_valid;
  logic      [NUM_PORTS-1:0] end_ready;
  end_rec_t                  end_rec   [NUM_PORTS];
  cfg_port_t                 sets      [NUM_PORTS] [2];
  cfg_port_t                 active    [NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign hdr_valid[p] = hdr_i[p].valid;
    assign hdr_rec[p] = hdr_i[p].rec;
    assign hdr_i[p].ready = hdr_ready[p];
    assign end_valid[p] = end_i[p].valid;
    assign end_rec[p] = end_i[p].rec;
    assign end_i[p].ready = end_ready[p];
    assign sets[p][0] = cfg.set[p][0];
    assign sets[p][1] = cfg.set[p][1];
    assign active[p] = cfg.idx[p] ? cfg.set[p][1] : cfg.set[p][0];
  end

  // RECORD ARBITER
  logic                    arb_valid;
  logic                    arb_ready;
  rec_t                    arb_rec;
  logic                    head_valid;
  logic                    head_pop;
  logic [$bits(rec_t)-1:0] head_bits;
  logic [             1:0] head_count;
  rec_t                    head;
  logic [   NUM_PORTS-1:0] end_hold;

  rsp_fwd_arb u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .hdr_valid  (hdr_valid),
      .hdr_rec    (hdr_rec),
      .hdr_ready  (hdr_ready),
      .end_valid  (end_valid),
      .end_rec    (end_rec),
      .end_ready  (end_ready),
      .end_hold   (end_hold),
      .rel_valid  (hold_o.rel_valid),
      .rel_fin    (hold_o.rel_fin),
      .rel_ctx    (frame_t'(hold_o.rel_ctx[$bits(frame_t)-1:0])),
      .rel_convert(hold_o.rel_convert),
      .rel_ready  (hold_o.rel_ready),
      .out_valid  (arb_valid),
      .out_ready  (arb_ready),
      .out_rec    (arb_rec)
  );

  // PROXY NODE TABLE
  logic         look_valid;
  logic         look_ready;
  rec_t         look_rec;
  logic         learn_valid;
  logic         learn_pair;
  logic  [47:0] learn_addr;
  mode_e        gmii_mode   [NUM_GMII];
  logic         look_busy;

  for (genvar p = 0; p < NUM_GMII; p++) begin : g_mode
    assign gmii_mode[p] = active[p].mode;
  end

  rsp_fwd_proxy u_proxy (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (arb_valid),
      .in_ready   (arb_ready),
      .in_rec     (arb_rec),
      .out_valid  (look_valid),
      .out_ready  (look_ready),
      .out_rec    (look_rec),
      .learn_valid(learn_valid),
      .learn_pair (learn_pair),
      .learn_addr (learn_addr),
      .mode       (gmii_mode),
      .acc        (proxy),
      .busy       (look_busy)
  );

  rsp_sync_fifo #(
      .WIDTH($bits(rec_t)),
      .DEPTH(2)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (look_valid),
      .in_ready (look_ready),
      .in_data  (look_rec),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head_bits),
      .count    (head_count)
  );

  assign head = rec_t'(head_bits);

  // RETRIES OF PARKED DECISIONS
  logic      retry_req;
  job_t      retry_job;

  // RULE EVALUATION
  port_t     head_port;
  logic      head_set;
  frame_t    frames     [NUM_PORTS];
  frame_t    head_frame;
  cfg_port_t head_cfg;
  frame_t    frame_next;
  job_t      job;
  logic      job_valid;
  logic      hold_valid;
  logic      job_ready;
  fwd_evt_t  rule_evt;
  logic      rule_learn;

  assign head_port = head.last ? head.fin.port : head.hdr.port;
  assign head_set  = head.last ? head.fin.cfg_set : head.hdr.cfg_set;

  always_comb begin
    head_frame = '0;
    head_cfg   = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (head_port == port_t'(p)) begin
        head_frame = frames[p];
        head_cfg   = sets[p][head_set];
      end
    end
    if (head.released) begin
      head_frame = head.ctx;
    end
  end

  rsp_fwd_rules u_rules (
      .rec        (head),
      .frame      (head_frame),
      .cfg_in     (head_cfg),
      .active     (active),
      .sup_to_host(cfg.sup_to_host),
      .job_valid  (job_valid),
      .job        (job),
      .hold_valid (hold_valid),
      .frame_next (frame_next),
      .evt        (rule_evt),
      .learn_valid(rule_learn),
      .learn_pair (learn_pair),
      .learn_addr (learn_addr)
  );

  assign head_pop = head_valid && (!job_valid || (job_ready && !retry_req))
      && (!hold_valid || hold_o.hold_ready);
  assign learn_valid = head_pop && rule_learn;

  // HELD SYNCS
  if ($bits(frame_t) > HOLD_CTX_W) begin : g_ctx_width
    $error("frame_t no longer fits HOLD_CTX_W");
  end

  logic unused_ctx;
  assign unused_ctx = ^hold_o.rel_ctx[HOLD_CTX_W-1:$bits(frame_t)];

  assign hold_o.hold_valid = head_valid && hold_valid;
  assign hold_o.hold_fin = head.fin;
  assign hold_o.hold_ctx = HOLD_CTX_W'(head_frame);

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (head_pop && !head.last && head_port == port_t'(p)) begin
        frames[p] <= frame_next;
      end
    end
  end

  // ISSUE
  logic                                       unrsv_valid;
  logic                                       push_valid;
  logic                                       push_ready;
  logic       [DUP_TAG_W-1:0]                 push_tag;
  ctx_t                                       push_ctx;
  logic                                       wb_valid;
  port_t                                      wb_port;
  port_mask_t                                 wb_grant;
  port_mask_t                                 wb_defer;
  logic                                       refuse_valid;
  port_t                                      refuse_port;
  logic       [   PORT_W-1:0]                 refuse_count;
  logic                                       issue_busy;
  logic                                       rsv_valid;
  port_mask_t                                 rsv_mask;
  qclass_e                                    rsv_class;
  logic                                       req_valid;
  logic                                       req_ready;
  dup_req_t                                   req;
  logic                                       rsp_valid;
  dup_rsp_t                                   rsp;
  logic       [NUM_PORTS-1:0][NUM_QCLASS-1:0] credit;

  assign credit = enq_o.credit;
  assign req_ready = dup_o.req_ready;
  assign rsp_valid = dup_o.rsp_valid;
  assign rsp = dup_o.rsp;
  assign dup_o.req_valid = req_valid;
  assign dup_o.req = req;
  assign enq_o.rsv_valid = rsv_valid;
  assign enq_o.rsv_mask = rsv_mask;
  assign enq_o.rsv_class = rsv_class;

  rsp_fwd_issue u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_valid   (retry_req || (head_valid && job_valid)),
      .job_ready   (job_ready),
      .job         (retry_req ? retry_job : job),
      .credit      (credit),
      .rsv_valid   (rsv_valid),
      .rsv_mask    (rsv_mask),
      .rsv_class   (rsv_class),
      .unrsv_busy  (unrsv_valid),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req         (req),
      .push_valid  (push_valid),
      .push_ready  (push_ready),
      .push_tag    (push_tag),
      .push_ctx    (push_ctx),
      .wb_valid    (wb_valid),
      .wb_port     (wb_port),
      .wb_grant    (wb_grant),
      .wb_defer    (wb_defer),
      .refuse_valid(refuse_valid),
      .refuse_port (refuse_port),
      .refuse_count(refuse_count),
      .busy        (issue_busy)
  );

  // REQUEST CONTEXTS
  logic       ctx_valid;
  logic       ctx_pop;
  ctx_t       ctx_head;
  port_mask_t ctx_grant;
  port_mask_t ctx_defer;
  logic       ctx_empty;

  rsp_fwd_ctx u_ctx (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_ready(push_ready),
      .push_tag  (push_tag),
      .push_ctx  (push_ctx),
      .rsp_valid (rsp_valid),
      .rsp       (rsp),
      .head_valid(ctx_valid),
      .head_pop  (ctx_pop),
      .head_ctx  (ctx_head),
      .head_grant(ctx_grant),
      .head_defer(ctx_defer),
      .empty     (ctx_empty)
  );

  // ENQUEUE SEQUENCER
  logic                    enq_valid;
  logic                    enq_ready;
  enq_t                    enq_entry;
  port_mask_t              unrsv_mask;
  qclass_e                 unrsv_class;
  logic                    copy_valid;
  handle_t                 copy_handle;
  logic       [PORT_W-1:0] copy_add;
  logic                    copy_done;
  logic                    close_valid;
  port_t                   close_port;
  logic                    close_set;
  logic                    host_valid;
  port_t                   host_port;
  logic                    host_unique;
  logic                    host_dup;
  logic                    seq_busy;
  logic                    park_valid;
  ctx_t                    park_ctx;
  logic                    wake;
  logic                    park_busy;

  assign enq_ready = enq_o.ready;
  assign enq_o.valid = enq_valid;
  assign enq_o.entry = enq_entry;
  assign enq_o.unrsv_valid = unrsv_valid;
  assign enq_o.unrsv_mask = unrsv_mask;
  assign enq_o.unrsv_class = unrsv_class;
  assign copy_o.valid = copy_valid;
  assign copy_o.handle = copy_handle;
  assign copy_o.add = copy_add;
  assign copy_o.done = copy_done;

  rsp_fwd_enq u_enq (
      .clk        (clk),
      .rst_n      (rst_n),
      .head_valid (ctx_valid),
      .head_pop   (ctx_pop),
      .head_ctx   (ctx_head),
      .head_grant (ctx_grant),
      .head_defer (ctx_defer),
      .active     (active),
      .enq_valid  (enq_valid),
      .enq_ready  (enq_ready),
      .enq_entry  (enq_entry),
      .unrsv_valid(unrsv_valid),
      .unrsv_mask (unrsv_mask),
      .unrsv_class(unrsv_class),
      .wb_valid   (wb_valid),
      .wb_port    (wb_port),
      .wb_grant   (wb_grant),
      .wb_defer   (wb_defer),
      .copy_valid (copy_valid),
      .copy_handle(copy_handle),
      .copy_add   (copy_add),
      .copy_done  (copy_done),
      .close_valid(close_valid),
      .close_port (close_port),
      .close_set  (close_set),
      .host_valid (host_valid),
      .host_port  (host_port),
      .host_unique(host_unique),
      .host_dup   (host_dup),
      .park_valid (park_valid),
      .park_ctx   (park_ctx),
      .wake       (wake),
      .busy       (seq_busy)
  );

  // PARKED DECISIONS
  // A retry goes to the issue stage ahead of the next record's job.
  rsp_fwd_park u_park (
      .clk        (clk),
      .rst_n      (rst_n),
      .park_valid (park_valid),
      .park_ctx   (park_ctx),
      .wake       (wake),
      .retry_valid(retry_req),
      .retry_ready(job_ready),
      .retry_job  (retry_job),
      .busy       (park_busy)
  );

  // OPEN END-TIME DECISIONS
  // A GMII port's end record, or a Sync release of the port, is taken only once the port's
  // previous end-time decision is done. A port then never has two decisions waiting, so it needs
  // one parking slot. A decision waits only for a copy whose header request came before its own
  // end request, and the record it holds back comes after that decision's end, so no set of
  // held ports waits on itself.
  logic  [NUM_GMII-1:0] end_open;
  logic                 end_taken;
  port_t                end_taken_port;
  logic                 no_decision;

  assign end_taken = arb_valid && arb_ready && arb_rec.last;
  assign end_taken_port = arb_rec.fin.port;
  assign no_decision = head_pop && head.last && (!head.fin.admitted || hold_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_open <= '0;
    end else begin
      for (int p = 0; p < NUM_GMII; p++) begin
        if (end_taken && end_taken_port == port_t'(p)) begin
          end_open[p] <= 1'b1;
        end else if ((close_valid && close_port == port_t'(p))
            || (no_decision && head_port == port_t'(p))) begin
          end_open[p] <= 1'b0;
        end
      end
    end
  end

  assign end_hold = {{(NUM_PORTS - NUM_GMII) {1'b0}}, end_open};

  // FRAMES IN FLIGHT
  logic [INFLIGHT_W-1:0] frame_count[NUM_PORTS][2];
  logic                  opened;
  logic                  dropped;

  assign opened  = arb_valid && arb_ready && !arb_rec.last;
  assign dropped = head_pop && head.last && !head.fin.admitted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        frame_count[p][0] <= '0;
        frame_count[p][1] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int s = 0; s < 2; s++) begin
          frame_count[p][s] <= frame_count[p][s]
              + INFLIGHT_W'(opened && arb_rec.hdr.port == port_t'(p) && arb_rec.hdr.cfg_set == 1'(s))
              - INFLIGHT_W'(dropped && head_port == port_t'(p) && head_set == 1'(s))
              - INFLIGHT_W'(close_valid && close_port == port_t'(p) && close_set == 1'(s));
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      inflight[p][0] = frame_count[p][0] != '0;
      inflight[p][1] = frame_count[p][1] != '0;
    end
  end

  // EVENTS
  // Refused destinations are counted one per cycle, because a frame can lose
  // two at once and the counters take one event per cycle.
  logic     [OWED_W-1:0] owed    [NUM_PORTS];
  logic     [  OWED_W:0] owed_sum[NUM_PORTS];
  fwd_evt_t              evt_next[NUM_PORTS];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      owed_sum[p] = (OWED_W + 1)'(owed[p]) - (OWED_W + 1)'(owed[p] != '0);
      if (refuse_valid && refuse_port == port_t'(p)) begin
        owed_sum[p] = owed_sum[p] + (OWED_W + 1)'(refuse_count);
      end

      evt_next[p] = '0;
      evt_next[p].drop_credit = owed[p] != '0;
      if (head_pop && head.last && head_port == port_t'(p)) begin
        evt_next[p] = rule_evt;
        evt_next[p].drop_credit = owed[p] != '0;
      end
      if (host_valid && host_port == port_t'(p)) begin
        evt_next[p].unique_rx = host_unique;
        evt_next[p].dup_rx = host_dup;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        owed[p] <= '0;
        evt[p]  <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        owed[p] <= owed_sum[p][OWED_W] ? '1 : owed_sum[p][OWED_W-1:0];
        evt[p]  <= evt_next[p];
      end
    end
  end

  // Idle when no record or decision is anywhere in the pipeline.
  /* verilator lint_off UNUSEDSIGNAL */  // read only by the bound checker
  logic idle;
  /* verilator lint_on UNUSEDSIGNAL */
  assign idle = head_count == 2'd0 && !look_busy && !issue_busy && ctx_empty && !seq_busy
      && !unrsv_valid && !copy_valid && !close_valid && !park_busy;

endmodule
