// Issue stage of forwarding, from the queue credit check to the table request.
module rsp_fwd_issue
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       job_valid,
    output logic                                       job_ready,
    input  job_t                                       job,
    input  logic       [NUM_PORTS-1:0][NUM_QCLASS-1:0] credit,
    output logic                                       rsv_valid,
    output port_mask_t                                 rsv_mask,
    output qclass_e                                    rsv_class,
    input  logic                                       unrsv_busy,    // a return leaves this cycle
    output logic                                       req_valid,
    input  logic                                       req_ready,
    output dup_req_t                                   req,
    output logic                                       push_valid,
    input  logic                                       push_ready,
    input  logic       [DUP_TAG_W-1:0]                 push_tag,
    output ctx_t                                       push_ctx,
    input  logic                                       wb_valid,      // header-time response taken
    input  port_t                                      wb_port,
    input  port_mask_t                                 wb_grant,
    input  port_mask_t                                 wb_defer,
    output logic                                       refuse_valid,
    output port_t                                      refuse_port,
    output logic       [   PORT_W-1:0]                 refuse_count,
    output logic                                       busy
);

  // STAGE REGISTERS
  logic                       a_valid;
  job_t                       a_job;
  logic                       b_valid;
  logic                       b_need;
  dup_req_t                   b_req;
  ctx_t                       b_ctx;

  // HEADER-TIME OUTCOME PER PORT
  logic       [NUM_PORTS-1:0] hdr_pending;
  port_mask_t                 hdr_grant    [NUM_PORTS];
  port_mask_t                 hdr_defer    [NUM_PORTS];
  port_mask_t                 hdr_rsv      [NUM_PORTS];

  logic       [         15:0] node_seq;

  port_t                      port;
  logic                       port_pending;
  port_mask_t                 port_grant;
  port_mask_t                 port_defer;
  port_mask_t                 port_rsv;
  logic                       wait_hdr;
  port_mask_t                 confirm;
  port_mask_t                 defer;
  port_mask_t                 cand;
  port_mask_t                 credit_ok;
  port_mask_t                 reserve;
  port_mask_t                 refused;
  port_mask_t                 credited;
  logic                       new_rsv;
  logic                       need_req;
  logic                       produce;
  logic                       a_fire;
  logic                       b_fire;
  dup_req_t                   next_req;
  ctx_t                       next_ctx;

  // CREDIT CHECK
  assign port = a_job.ingress;
  always_comb begin
    port_pending = 1'b0;
    port_grant   = '0;
    port_defer   = '0;
    port_rsv     = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port == port_t'(p)) begin
        port_pending = hdr_pending[p];
        port_grant   = hdr_grant[p];
        port_defer   = hdr_defer[p];
        port_rsv     = hdr_rsv[p];
      end
    end
  end

  assign wait_hdr = a_job.merge_hdr && port_pending;
  assign confirm = a_job.merge_hdr ? port_grant : '0;
  assign defer = (a_job.merge_hdr && a_job.kind == DUP_END) ? port_defer : '0;
  assign cand = a_job.cand | defer;

  always_comb begin
    for (int q = 0; q < NUM_PORTS; q++) begin
      credit_ok[q] = credit[q][a_job.qclass];
    end
  end

  // A retried decision keeps the reservation it was parked with. The reservation output takes
  // the credited mask as it stands, because it is on the critical path into the queue.
  assign credited = cand & credit_ok;
  assign reserve  = a_job.held ? cand : credited;
  assign refused  = a_job.held ? '0 : cand & ~credit_ok;
  assign new_rsv  = !a_job.held && credited != '0;

  always_comb begin
    unique case (a_job.kind)
      DUP_END:  need_req = a_job.req;
      DUP_UNDO: need_req = a_job.req && confirm != '0;
      DUP_HDR:  need_req = a_job.req && (reserve != '0 || a_job.arrival_set);
      default:  need_req = a_job.req && reserve != '0;
    endcase
  end

  assign produce = a_job.last || reserve != '0 || need_req;

  // Hold a reservation while a return goes out, since the queue takes one
  // reservation or return per cycle.
  assign a_fire = a_valid && !wait_hdr && !(unrsv_busy && new_rsv) && (!b_valid || b_fire);
  assign job_ready = !a_valid || a_fire;

  assign rsv_valid = a_fire && new_rsv;
  assign rsv_mask = credited;
  assign rsv_class = a_job.qclass;

  assign refuse_valid = a_fire && refused != '0;
  assign refuse_port = port;
  assign refuse_count = popcount(refused);

  always_comb begin
    next_req.kind = a_job.kind;
    next_req.key = a_job.key;
    next_req.domain = a_job.domain;
    next_req.epoch = a_job.epoch;
    next_req.cand = (a_job.kind == DUP_UNDO) ? '0 : reserve;
    next_req.confirm = confirm;
    next_req.arrival_set = (a_job.kind == DUP_END || a_job.kind == DUP_HDR) && a_job.arrival_set;
    next_req.arrival = port;
    next_req.tag = '0;
    if (a_job.node_seq) begin
      next_req.key.seq = node_seq;
    end

    next_ctx.ingress = port;
    next_ctx.handle = a_job.handle;
    next_ctx.cfg_set = a_job.cfg_set;
    next_ctx.last = a_job.last;
    next_ctx.hdr = a_job.kind == DUP_HDR;
    next_ctx.req = need_req;
    next_ctx.rsv = reserve;
    next_ctx.qclass = a_job.qclass;
    next_ctx.prio = a_job.prio;
    next_ctx.fmt_gmii = a_job.fmt_gmii;
    next_ctx.fmt_link = a_job.fmt_link;
    next_ctx.fmt_host = a_job.fmt_host;
    next_ctx.seq = a_job.node_seq ? node_seq : a_job.seq;
    next_ctx.path_fixed = a_job.path_fixed;
    next_ctx.path = a_job.path;
    next_ctx.cut_through = a_job.cut_through;
    next_ctx.ptp_event = a_job.ptp_event;
    next_ctx.ptp_convert = a_job.ptp_convert;
    next_ctx.len = a_job.len;
    next_ctx.count = a_job.count;
    next_ctx.hdr_unique = (confirm & a_job.count) != '0;
    next_ctx.hdr_credit = a_job.merge_hdr && (port_rsv & a_job.count) != '0;
    next_ctx.lookup.key = next_req.key;
    next_ctx.lookup.domain = a_job.domain;
    next_ctx.lookup.epoch = a_job.epoch;
    next_ctx.retry = a_job.held;
  end

  // TABLE REQUEST
  assign b_fire = b_valid && push_ready && (!b_need || req_ready);
  assign req_valid = b_valid && b_need && push_ready;
  assign push_valid = b_fire;
  assign push_ctx = b_ctx;

  always_comb begin
    req = b_req;
    req.tag = push_tag;
  end

  assign busy = a_valid || b_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid  <= 1'b0;
      b_valid  <= 1'b0;
      b_need   <= 1'b0;
      node_seq <= '0;
    end else begin
      if (job_ready) begin
        a_valid <= job_valid;
      end
      if (a_fire && produce) begin
        b_valid <= 1'b1;
        b_need  <= need_req;
      end else if (b_fire) begin
        b_valid <= 1'b0;
      end
      if (a_fire && a_job.node_seq && reserve != '0) begin
        node_seq <= node_seq + 16'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (job_ready && job_valid) begin
      a_job <= job;
    end
    if (a_fire && produce) begin
      b_req <= next_req;
      b_ctx <= next_ctx;
    end
  end

  // Grants and defers are cleared when the header job issues and written by
  // its response. The end job of the same frame waits while one is pending.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_pending <= '0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        hdr_grant[p] <= '0;
        hdr_defer[p] <= '0;
        hdr_rsv[p]   <= '0;
      end
    end else begin
      if (a_fire && a_job.kind == DUP_HDR) begin
        hdr_pending[port] <= need_req;
        hdr_grant[port]   <= '0;
        hdr_defer[port]   <= '0;
        hdr_rsv[port]     <= reserve;
      end
      if (wb_valid) begin
        hdr_pending[wb_port] <= 1'b0;
        hdr_grant[wb_port]   <= wb_grant;
        hdr_defer[wb_port]   <= wb_defer;
      end
    end
  end

endmodule
