// Enqueue sequencer that queues the granted copies of each decision.
module rsp_fwd_enq
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic head_valid,
    output logic head_pop,
    input ctx_t head_ctx,
    input port_mask_t head_grant,
    input port_mask_t head_defer,
    input cfg_port_t active[NUM_PORTS],
    output logic enq_valid,
    input logic enq_ready,
    output enq_t enq_entry,
    output logic unrsv_valid,
    output port_mask_t unrsv_mask,
    output qclass_e unrsv_class,
    output logic wb_valid,
    output port_t wb_port,
    output port_mask_t wb_grant,
    output port_mask_t wb_defer,
    output logic copy_valid,
    output handle_t copy_handle,
    output logic [PORT_W-1:0] copy_add,
    output logic copy_done,
    output logic close_valid,  // end-time decision of a frame completed
    output port_t close_port,
    output logic close_set,
    output logic host_valid,  // outcome of a host copy
    output port_t host_port,
    output logic host_unique,
    output logic host_dup,
    output logic park_valid,
    output ctx_t park_ctx,
    output logic wake,  // an end-time response of a record was taken
    output logic busy
);

  ctx_t                    job;
  port_mask_t              remain;
  logic       [PORT_W-1:0] added;
  port_mask_t              grant_now;
  port_mask_t              returns;
  port_mask_t              remain_next;
  logic                    enq_fire;
  logic                    finish;
  cfg_port_t               first_cfg;
  cfg_port_t               next_cfg;
  logic                    load;
  port_mask_t              waiting;
  logic                    parking;
  logic                    counted_grant;
  logic                    counted_credit;
  logic                    count_later;

  /* verilator lint_off UNUSEDSIGNAL */  // an entry takes only some fields of the context and the set
  function automatic enq_t build(input ctx_t ctx, input port_t egress, input cfg_port_t egress_cfg);
    enq_t entry;
    entry.egress = egress;
    entry.qclass = ctx.qclass;
    entry.prio   = ctx.prio;
    entry.handle = ctx.handle;
    if (egress == port_t'(HOST_PORT)) begin
      entry.action.fmt = ctx.fmt_host;
    end else if (is_interlink(egress)) begin
      entry.action.fmt = ctx.fmt_link;
    end else begin
      entry.action.fmt = ctx.fmt_gmii;
    end
    entry.action.seq = ctx.seq;
    unique case (entry.action.fmt)
      FMT_TAG_ADD, FMT_RCT2TAG:
      entry.action.path = ctx.path_fixed ? ctx.path : {egress_cfg.net_id, ring_side(egress)};
      FMT_RCT_ADD, FMT_TAG2RCT: entry.action.path = {3'b000, egress_cfg.lan};
      default: entry.action.path = '0;
    endcase
    entry.action.cut_through = ctx.cut_through;
    entry.action.ptp_event = ctx.ptp_event && egress != port_t'(HOST_PORT);
    entry.action.ptp_convert = ctx.ptp_convert && egress != port_t'(HOST_PORT);
    entry.action.ingress = ctx.ingress;
    entry.action.len = ctx.cut_through ? '0 : ctx.len;
    entry.action.err = 1'b0;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // GRANTS
  // End-time candidates that another copy still holds provisional keep their reservation and
  // wait in the parking slot of the ingress port.
  assign grant_now = head_ctx.req ? (head_grant & head_ctx.rsv) : head_ctx.rsv;
  assign waiting = (head_ctx.last && head_ctx.req) ? (head_defer & head_ctx.rsv) : '0;
  assign parking = waiting != '0;
  assign returns = head_ctx.rsv & ~grant_now & ~(parking ? waiting : '0);

  // Counted ports granted at the header count with the end. A decision that parks a counted
  // port without a counted grant yet is counted by its last retry instead.
  assign counted_grant = (grant_now & head_ctx.count) != '0 || head_ctx.hdr_unique;
  assign counted_credit = (head_ctx.rsv & head_ctx.count) != '0 || head_ctx.hdr_credit;
  assign count_later = parking && (waiting & head_ctx.count) != '0 && !counted_grant;

  always_comb begin
    first_cfg = '0;
    next_cfg  = '0;
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (port_of_mask(grant_now) == port_t'(q)) begin
        first_cfg = active[q];
      end
      if (port_of_mask(remain_next) == port_t'(q)) begin
        next_cfg = active[q];
      end
    end
  end

  // SEQUENCING
  assign enq_valid = busy && remain != '0;
  assign enq_fire = enq_valid && enq_ready;
  assign remain_next = remain & ~(port_mask_t'(1) << enq_entry.egress);
  assign finish = busy && (remain == '0 || (enq_fire && remain_next == '0));
  assign load = head_valid && (!busy || finish);
  assign head_pop = load;

  assign wb_valid = load && head_ctx.hdr;
  assign wb_port = head_ctx.ingress;
  // The ingress mark of a header request comes back as a grant of the ingress port. It is kept
  // with the header grants, so that the end confirms or undoes it, and is never queued.
  assign wb_grant = grant_now | (head_ctx.req ? head_grant & (port_mask_t'(1) << head_ctx.ingress) : '0);
  assign wb_defer = head_defer;

  // PARKING
  assign park_valid = load && parking;
  assign wake = load && head_ctx.last && head_ctx.req && !head_ctx.retry;

  always_comb begin
    park_ctx = head_ctx;
    park_ctx.rsv = waiting;
    park_ctx.count = count_later ? head_ctx.count : '0;
    park_ctx.hdr_unique = 1'b0;
    park_ctx.hdr_credit = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      remain <= '0;
    end else if (load) begin
      busy   <= 1'b1;
      remain <= grant_now;
    end else if (finish) begin
      busy   <= 1'b0;
      remain <= '0;
    end else if (enq_fire) begin
      remain <= remain_next;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      job <= head_ctx;
      job.last <= head_ctx.last && !parking;  // the frame stays open while it waits
      added <= popcount(grant_now);
      enq_entry <= build(head_ctx, port_of_mask(grant_now), first_cfg);
    end else if (enq_fire) begin
      enq_entry <= build(job, port_of_mask(remain_next), next_cfg);
    end
  end

  // RETURNS, COPIES AND EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unrsv_valid <= 1'b0;
      copy_valid  <= 1'b0;
      close_valid <= 1'b0;
      host_valid  <= 1'b0;
    end else begin
      unrsv_valid <= load && returns != '0;
      copy_valid  <= finish && (added != '0 || job.last);
      close_valid <= finish && job.last;
      host_valid  <= load && counted_credit && !count_later;
    end
  end

  always_ff @(posedge clk) begin
    unrsv_mask  <= returns;
    unrsv_class <= head_ctx.qclass;
    copy_handle <= job.handle;
    copy_add    <= added;
    copy_done   <= job.last;
    close_port  <= job.ingress;
    close_set   <= job.cfg_set;
    host_port   <= head_ctx.ingress;
    host_unique <= counted_grant;
    host_dup    <= !counted_grant && head_ctx.req;
  end

endmodule
