// Proof harness of forwarding: no copy back to the originator, none twice out one port.
module fv_fwd
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;
#(
    parameter int TABLE_DEPTH = 4
) (
    input logic                                     clk,
    input logic     [NUM_PORTS-1:0]                 hdr_valid,
    input hdr_rec_t                                 hdr_rec  [NUM_PORTS],
    input logic     [NUM_PORTS-1:0]                 end_valid,
    input end_rec_t                                 end_rec  [NUM_PORTS],
    input logic                                     req_ready,
    input logic                                     rsp_valid,
    input dup_rsp_t                                 rsp,
    input logic     [NUM_PORTS-1:0][NUM_QCLASS-1:0] credit,
    input logic                                     enq_ready
);

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // FREE CONSTANTS
  // The configuration is held for the whole run; commits have a proof of their own.
  handle_t   watch_handle;
  cfg_port_t sets         [NUM_PORTS] [2];
  logic      idx          [NUM_PORTS];

  always_ff @(posedge clk) begin
    watch_handle <= watch_handle;
    for (int p = 0; p < NUM_PORTS; p++) begin
      sets[p][0] <= sets[p][0];
      sets[p][1] <= sets[p][1];
      idx[p]     <= idx[p];
    end
  end

  // DESIGN
  rsp_hdr_if hdr_if[NUM_PORTS] ();
  rsp_end_if end_if[NUM_PORTS] ();
  rsp_dup_if dup_if ();
  rsp_enq_if enq_if ();
  rsp_copy_if copy_if ();
  rsp_cfg_if cfg_if ();
  rsp_proxy_if proxy_if ();
  rsp_hold_if hold_if ();

  // The proxy table stays empty (no interlink records), and a held two-step Sync is taken
  // by the converter side and never released, so it leaves no copy.
  assign proxy_if.forget      = '0;
  assign proxy_if.index       = '0;
  assign proxy_if.clear_all   = 1'b0;
  assign proxy_if.clear_pair  = '0;
  assign proxy_if.clear_entry = 1'b0;
  assign hold_if.hold_ready   = 1'b1;
  assign hold_if.rel_valid    = 1'b0;
  assign hold_if.rel_fin      = '0;
  assign hold_if.rel_ctx      = '0;
  assign hold_if.rel_convert  = 1'b0;
  logic     [NUM_PORTS-1:0][1:0] inflight;
  fwd_evt_t                      evt       [NUM_PORTS];
  logic     [NUM_PORTS-1:0]      hdr_ready;
  logic     [NUM_PORTS-1:0]      end_ready;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign hdr_if[p].valid = hdr_valid[p];
    assign hdr_if[p].rec   = hdr_rec[p];
    assign hdr_ready[p]    = hdr_if[p].ready;
    assign end_if[p].valid = end_valid[p];
    assign end_if[p].rec   = end_rec[p];
    assign end_ready[p]    = end_if[p].ready;
    assign cfg_if.set[p]   = sets[p];
    assign cfg_if.idx[p]   = idx[p];
  end

  assign cfg_if.glb       = '0;
  assign dup_if.req_ready = req_ready;
  assign dup_if.rsp_valid = rsp_valid;
  assign dup_if.rsp       = rsp;
  assign enq_if.credit    = credit;
  assign enq_if.ready     = enq_ready;

  for (genvar p = 0; p < NUM_GMII; p++) begin : g_time
    assign cfg_if.tport[p] = '0;
  end

  rsp_fwd u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .hdr_i   (hdr_if),
      .end_i   (end_if),
      .dup_o   (dup_if),
      .enq_o   (enq_if),
      .copy_o  (copy_if),
      .cfg     (cfg_if),
      .inflight(inflight),
      .proxy   (proxy_if),
      .hold_o  (hold_if),
      .evt     (evt)
  );

  // RECORD ENVIRONMENT
  // Each classifier offers a header and then the end record of the same frame, holds an offered
  // record until it is taken, and may offer the next header before the end record is taken.
  // A buffer handle names one frame at a time, so the watched handle comes once.
  logic     [NUM_PORTS-1:0] hdr_stalled;
  logic     [NUM_PORTS-1:0] end_stalled;
  hdr_rec_t                 hdr_held                                              [NUM_PORTS];
  end_rec_t                 end_held                                              [NUM_PORTS];
  logic     [NUM_PORTS-1:0] open;  // header taken, end record not yet
  hdr_rec_t                 open_hdr                                              [NUM_PORTS];
  logic     [NUM_PORTS-1:0] hdr_take;
  logic     [NUM_PORTS-1:0] end_take;
  logic                     watch_seen;
  port_t                    watch_port;
  logic                     watch_own;  // came back on a ring port from this node

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      hdr_take[p] = rst_n && hdr_valid[p] && hdr_ready[p];
      end_take[p] = rst_n && end_valid[p] && end_ready[p];
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      hdr_stalled[p] <= rst_n && hdr_valid[p] && !hdr_ready[p];
      end_stalled[p] <= rst_n && end_valid[p] && !end_ready[p];
      hdr_held[p]    <= hdr_rec[p];
      end_held[p]    <= end_rec[p];
      if (!rst_n) begin
        open[p] <= 1'b0;
      end else if (hdr_take[p]) begin
        open[p]     <= 1'b1;
        open_hdr[p] <= hdr_rec[p];
      end else if (end_take[p]) begin
        open[p] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      hdr_rec_t owner;
      owner = open[p] ? open_hdr[p] : hdr_rec[p];
      if (hdr_stalled[p]) begin
        assume (hdr_valid[p] && hdr_rec[p] == hdr_held[p]);
      end
      if (end_stalled[p]) begin
        assume (end_valid[p] && end_rec[p] == end_held[p]);
      end
      if (hdr_valid[p]) begin
        assume (hdr_rec[p].port == port_t'(p));
      end
      // Records come from ring pair 0 and the host only, which keeps the search small.
      if (p != 0 && p != 1 && p != HOST_PORT) begin
        assume (!hdr_valid[p] && !end_valid[p]);
      end
      if (end_valid[p]) begin
        assume (open[p] || hdr_valid[p]);
        assume (end_rec[p].port == port_t'(p) && end_rec[p].handle == owner.handle
                && end_rec[p].admitted == owner.admitted && end_rec[p].cfg_set == owner.cfg_set);
      end
      if (hdr_take[p] && watch_seen) begin
        assume (hdr_rec[p].handle != watch_handle);
      end
    end
  end

  // A header whose handle is the watched one names the watched frame.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_seen <= 1'b0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (hdr_take[p] && hdr_rec[p].handle == watch_handle && hdr_rec[p].admitted) begin
          watch_seen <= 1'b1;
          watch_port <= port_t'(p);
          watch_own <= is_ring_port(
              port_t'(p)
          ) && hdr_rec[p].src == sets[p][hdr_rec[p].cfg_set].node_addr;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (hdr_take[p] && hdr_rec[p].handle == watch_handle) begin
        assume (hdr_rec[p].admitted);
      end
    end
  end

  // TABLE ENVIRONMENT
  // The duplicate table answers every request once, in order and with its tag, and holds at
  // most four requests. It grants and defers only candidates, never one port both ways, and
  // defers only at header time. A header request that names its arrival port may also be
  // granted that port, which is how the table reports the ingress mark.
  typedef struct packed {
    logic [DUP_TAG_W-1:0] tag;
    port_mask_t           cand;
    port_mask_t           mark;
    logic                 header;
  } asked_t;

  asked_t [TABLE_DEPTH-1:0] tags;
  logic [$clog2(TABLE_DEPTH+1)-1:0] tag_count;
  logic req_fire;

  assign req_fire = rst_n && dup_if.req_valid && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_count <= '0;
    end else begin
      for (int i = 0; i < TABLE_DEPTH; i++) begin
        automatic int slot = i + (rsp_valid ? 1 : 0);
        if (slot < TABLE_DEPTH) begin
          tags[i] <= tags[slot];
        end
      end
      if (req_fire) begin
        tags[32'(tag_count)-(rsp_valid?1 : 0)] <= '{
            tag: dup_if.req.tag,
            cand: dup_if.req.cand,
            mark: (dup_if.req.kind == DUP_HDR && dup_if.req.arrival_set)
                ? port_mask_t'(1) << dup_if.req.arrival : '0,
            header: dup_if.req.kind == DUP_HDR
        };
      end
      tag_count <= tag_count + $bits(tag_count)'(req_fire) - $bits(tag_count)'(rsp_valid);
    end
  end

  always_comb begin
    if (rsp_valid) begin
      assume (rst_n && tag_count != 0 && rsp.tag == tags[0].tag);
      assume ((rsp.grant & ~(tags[0].cand | tags[0].mark)) == '0);
      assume ((rsp.defer & ~tags[0].cand) == '0);
      assume ((rsp.grant & rsp.defer) == '0 && (tags[0].header || rsp.defer == '0));
    end
    if (32'(tag_count) >= TABLE_DEPTH) begin
      assume (!req_ready);
    end
  end

  // WATCHED FRAME
  logic       enq_fire;
  logic       enq_watched;
  port_mask_t sent;
  port_t      egress;

  assign enq_fire    = rst_n && enq_if.valid && enq_ready;
  assign egress      = enq_if.entry.egress;
  assign enq_watched = enq_fire && enq_if.entry.handle == watch_handle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent <= '0;
    end else if (enq_watched && 32'(egress) < NUM_PORTS) begin
      sent[egress] <= 1'b1;
    end
  end

  // PROPERTIES
`ifdef CHECK_ORIGINATOR
  p_not_to_ingress :
  assert property (@(posedge clk) !enq_watched || (watch_seen && egress != watch_port));

  p_not_back_on_ring :
  assert property (@(posedge clk) !(enq_watched && watch_own) || !is_ring_port(egress));
`endif

`ifdef CHECK_ONCE_PER_PORT
  p_once_per_port :
  assert property (@(posedge clk) !enq_watched || (32'(egress) < NUM_PORTS && !sent[egress]));
`endif

  // REACH
  c_two_copies :
  cover property (@(posedge clk) enq_watched && sent != '0);

endmodule
