// Parking slots of end-time decisions that wait for another copy of their frame to end.
module rsp_fwd_park
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic park_valid,
    input  ctx_t park_ctx,
    input  logic wake,
    output logic retry_valid,
    input  logic retry_ready,
    output job_t retry_job,
    output logic busy
);

  typedef logic [$clog2(PARK_SLOTS)-1:0] slot_t;

  logic  [PARK_SLOTS-1:0] valid;
  logic  [PARK_SLOTS-1:0] woken;
  ctx_t                   slot_ctx   [PARK_SLOTS];
  slot_t                  park_slot;
  slot_t                  retry_slot;
  /* verilator lint_off UNUSEDSIGNAL */  // a retry takes only some fields of the context
  ctx_t                   retry_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  // SLOT CHOICE
  // Every GMII port has its own slot. Forwarding takes a port's next end record only once the
  // port's previous decision is done, so the slot is free whenever a decision parks.
  assign park_slot = slot_t'(park_ctx.ingress);

  always_comb begin
    retry_valid = 1'b0;
    retry_slot  = '0;
    for (int s = PARK_SLOTS - 1; s >= 0; s--) begin
      if (valid[s] && woken[s]) begin
        retry_valid = 1'b1;
        retry_slot  = slot_t'(s);
      end
    end
  end

  assign busy = valid != '0;

  // SLOTS
  // A wake marks only decisions already parked. The response that wakes them left the table
  // after theirs, so their retries follow the request that woke them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      woken <= '0;
    end else begin
      if (wake) begin
        woken <= woken | valid;
      end
      if (retry_valid && retry_ready) begin
        valid[retry_slot] <= 1'b0;
        woken[retry_slot] <= 1'b0;
      end
      if (park_valid) begin
        valid[park_slot] <= 1'b1;
        woken[park_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (park_valid) begin
      slot_ctx[park_slot] <= park_ctx;
    end
  end

  // RETRY JOB
  always_comb begin
    retry_ctx = '0;
    for (int s = 0; s < PARK_SLOTS; s++) begin
      if (retry_slot == slot_t'(s)) begin
        retry_ctx = slot_ctx[s];
      end
    end

    retry_job.ingress = retry_ctx.ingress;
    retry_job.handle = retry_ctx.handle;
    retry_job.cfg_set = retry_ctx.cfg_set;
    retry_job.last = 1'b1;
    retry_job.merge_hdr = 1'b0;
    retry_job.req = 1'b1;
    retry_job.kind = DUP_END;
    retry_job.key = retry_ctx.lookup.key;
    retry_job.domain = retry_ctx.lookup.domain;
    retry_job.epoch = retry_ctx.lookup.epoch;
    retry_job.arrival_set = 1'b0;
    retry_job.cand = retry_ctx.rsv;
    retry_job.qclass = retry_ctx.qclass;
    retry_job.prio = retry_ctx.prio;
    retry_job.fmt_gmii = retry_ctx.fmt_gmii;
    retry_job.fmt_link = retry_ctx.fmt_link;
    retry_job.fmt_host = retry_ctx.fmt_host;
    retry_job.node_seq = 1'b0;
    retry_job.seq = retry_ctx.seq;
    retry_job.path_fixed = retry_ctx.path_fixed;
    retry_job.path = retry_ctx.path;
    retry_job.cut_through = 1'b0;
    retry_job.ptp_event = retry_ctx.ptp_event;
    retry_job.ptp_convert = retry_ctx.ptp_convert;
    retry_job.len = retry_ctx.len;
    retry_job.count = retry_ctx.count;
    retry_job.held = 1'b1;
  end

endmodule
