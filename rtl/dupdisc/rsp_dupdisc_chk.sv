// Assertions on the duplicate table's handshakes, pipeline and delivery rules.
module rsp_dupdisc_chk
  import rsp_pkg::*;
  import rsp_dupdisc_pkg::*;
#(
    parameter int SET_W = 10,
    parameter int WALK_STARVE = 16
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    req_valid,
    input logic                                    req_ready,
    input dup_req_t                                req,
    input logic                                    rsp_valid,
    input dup_rsp_t                                rsp,
    input logic       [      AGE_W-1:0]            forget_time,
    input logic       [NUM_DOMAINS-1:0]            sweep_req,
    input logic       [NUM_DOMAINS-1:0]            sweep_done,
    input logic                                    init_done,
    input logic                                    evict,
    input logic                                    phase,
    input logic                                    hold_valid,
    input logic                                    client_issue,
    input logic                                    walk_issue,
    input logic                                    walk_active,
    input logic                                    rd_valid,
    input logic       [   NUM_WAYS-1:0][SET_W-1:0] rd_index,
    input logic                                    cmp_valid,
    input dup_kind_e                               cmp_kind,
    input dup_key_t                                cmp_key,
    input logic                                    cmp_domain,
    input logic       [    EPOCH_W-1:0]            cmp_epoch,
    input port_mask_t                              cmp_cand,
    input logic                                    cmp_arrival_set,
    input port_t                                   cmp_arrival,
    input stamp_t                                  cmp_now,
    input logic                                    wb_valid,
    input logic                                    wb_walk,
    input logic       [   NUM_WAYS-1:0]            wb_we,
    input logic       [   NUM_WAYS-1:0][SET_W-1:0] wb_index,
    input logic                                    wb_entry_valid,
    input dup_key_t                                wb_entry_key,
    input logic                                    wb_entry_domain,
    input logic       [    EPOCH_W-1:0]            wb_entry_epoch,
    input stamp_t                                  wb_entry_stamp
);

  localparam int NUM_SETS = 1 << SET_W;
  localparam int INIT_CYCLES = NUM_SETS;
  localparam int ISSUE_WAIT_MAX = 7;
  localparam int WALK_CYCLES_MAX = NUM_SETS * 2 * (WALK_STARVE + 2);
  localparam int TAG_DEPTH = 8;

  // INIT LENGTH
  logic [$clog2(INIT_CYCLES+2)-1:0] init_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_count <= '0;
    end else if (!init_done) begin
      init_count <= init_count + 1'b1;
    end
  end

  // RESPONSE ORDER
  logic [TAG_DEPTH-1:0][DUP_TAG_W-1:0] tag_fifo;
  logic [$clog2(TAG_DEPTH+1)-1:0] tag_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_count <= '0;
    end else begin
      tag_count <= tag_count + $bits(tag_count)'(req_valid && req_ready) -
          $bits(tag_count)'(rsp_valid);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < TAG_DEPTH; i++) begin
      automatic int slot = i + (rsp_valid ? 1 : 0);
      if (slot < TAG_DEPTH) begin
        tag_fifo[i] <= tag_fifo[slot];
      end
    end
    if (req_valid && req_ready) begin
      tag_fifo[32'(tag_count)-(rsp_valid?1 : 0)] <= req.tag;
    end
  end

  // WAITING BOUNDS
  logic [3:0] hold_wait;
  logic [3:0] offer_wait;
  logic [$clog2(WALK_CYCLES_MAX+2)-1:0] walk_time;

  always_ff @(posedge clk) begin
    if (!rst_n || !hold_valid || client_issue) begin
      hold_wait <= '0;
    end else if (hold_wait != '1) begin
      hold_wait <= hold_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !init_done || !req_valid || req_ready) begin
      offer_wait <= '0;
    end else if (offer_wait != '1) begin
      offer_wait <= offer_wait + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !walk_active) begin
      walk_time <= '0;
    end else if (walk_time != '1) begin
      walk_time <= walk_time + 1'b1;
    end
  end

  // WATCHED KEY
  // One key at a time is followed through its allocations and removals, from the
  // write-back stage where both the request and the written entry are known.
  localparam int REARM_CYCLES = 4096;

  dup_kind_e                wb_kind;
  dup_key_t                 wb_key;
  logic                     wb_domain;
  logic       [EPOCH_W-1:0] wb_epoch;
  port_mask_t               wb_cand;
  logic                     wb_arrival_set;
  port_t                    wb_arrival;
  stamp_t                   wb_now;
  logic                     watch_on;
  dup_key_t                 watch_key;
  logic                     watch_domain;
  logic       [EPOCH_W-1:0] watch_epoch;
  logic                     watch_present;
  logic       [  WAY_W-1:0] watch_way;
  logic       [  SET_W-1:0] watch_index;
  stamp_t                   watch_stamp;
  logic                     watch_host;  // host granted since the entry was allocated
  logic       [       12:0] watch_idle;

  always_ff @(posedge clk) begin
    if (cmp_valid) begin
      wb_kind <= cmp_kind;
      wb_key <= cmp_key;
      wb_domain <= cmp_domain;
      wb_epoch <= cmp_epoch;
      wb_cand <= cmp_cand;
      wb_arrival_set <= cmp_arrival_set;
      wb_arrival <= cmp_arrival;
      wb_now <= cmp_now;
    end
  end

  logic       client_wb;
  logic       watched;
  logic       watch_live;
  port_mask_t fresh_grant;
  port_mask_t fresh_defer;
  logic       first_check;
  logic       first_ok;
  logic       once_check;
  logic       once_ok;
  logic       live_check;
  logic       live_ok;

  assign client_wb = wb_valid && !wb_walk;
  assign watched = watch_on && client_wb && wb_key == watch_key
      && wb_domain == watch_domain && wb_epoch == watch_epoch;
  assign watch_live = watch_present && stamp_t'(wb_now - watch_stamp) <= stamp_t'(forget_time);

  // What a request gets from an entry that is not there.
  always_comb begin
    automatic port_mask_t arrival_mask = '0;
    if (wb_arrival_set && 32'(wb_arrival) < NUM_PORTS) begin
      arrival_mask[wb_arrival] = 1'b1;
    end
    fresh_defer = '0;
    unique case (wb_kind)
      DUP_HDR: fresh_grant = wb_cand | arrival_mask;
      DUP_REG: fresh_grant = wb_cand;
      DUP_END: fresh_grant = wb_cand & ~arrival_mask;
      default: fresh_grant = '0;
    endcase
  end

  assign first_check = watched && !watch_live;
  assign first_ok = !rsp.hit && rsp.grant == fresh_grant && rsp.defer == fresh_defer;
  assign live_check = watched && watch_live;
  assign live_ok = rsp.hit;
  assign once_check = watched && watch_live && watch_host;
  assign once_ok = !rsp.grant[HOST_PORT];

  // Proof forms, one expression each.
  a_first_copy_kept_proof :
  assert property (@(posedge clk) !(rst_n && first_check) || first_ok);

  a_host_once_proof :
  assert property (@(posedge clk) !(rst_n && once_check) || once_ok);

  logic             overwritten;
  logic             written_here;
  logic [WAY_W-1:0] written_way;
  logic [WAY_W-1:0] client_way;

  always_comb begin
    overwritten  = 1'b0;
    written_here = 1'b0;
    written_way  = '0;
    client_way   = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (wb_we[w]) begin
        client_way = WAY_W'(w);
      end
      if (wb_valid && wb_we[w]) begin
        if (watch_on && watch_present && WAY_W'(w) == watch_way && wb_index[w] == watch_index) begin
          overwritten = 1'b1;
        end
        if (watch_on && !wb_walk && wb_entry_valid && wb_entry_key == watch_key
            && wb_entry_domain == watch_domain && wb_entry_epoch == watch_epoch) begin
          written_here = 1'b1;
          written_way  = WAY_W'(w);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_on <= 1'b0;
      watch_present <= 1'b0;
      watch_host <= 1'b0;
      watch_idle <= '0;
    end else begin
      watch_idle <= watched ? '0 : watch_idle + (watch_idle != '1);

      if (client_wb && !rsp.hit && wb_kind != DUP_UNDO
          && (!watch_on || (!watch_live && 32'(watch_idle) >= REARM_CYCLES))) begin
        // Arm on a fresh allocation, whose place is known from its write-back.
        watch_on <= 1'b1;
        watch_key <= wb_key;
        watch_domain <= wb_domain;
        watch_epoch <= wb_epoch;
        watch_present <= 1'b1;
        watch_way <= client_way;
        watch_index <= wb_index[client_way];
        watch_stamp <= wb_entry_stamp;
        watch_host <= rsp.grant[HOST_PORT];
        watch_idle <= '0;
      end else if (written_here) begin
        watch_present <= 1'b1;
        watch_way <= written_way;
        watch_index <= wb_index[written_way];
        watch_stamp <= wb_entry_stamp;
        watch_host <= (rsp.hit && watch_host) || rsp.grant[HOST_PORT];
      end else if (overwritten) begin
        watch_present <= 1'b0;
        watch_host <= 1'b0;
      end
    end
  end

  // CONCURRENT PROPERTIES
  // The proofs read only the one-expression forms above, so these stay out of them.
`ifndef FORMAL
  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // HANDSHAKE
  a_no_ready_before_init :
  assert property (!init_done |-> !req_ready);

  a_request_held :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req));

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_sweep
    a_sweep_done_with_request :
    assert property (sweep_done[d] |-> sweep_req[d]);
  end

  // INIT LENGTH
  a_init_length :
  assert property (!init_done |-> 32'(init_count) < INIT_CYCLES);

  a_init_ends :
  assert property (32'(init_count) == INIT_CYCLES |-> init_done);

  a_init_stays :
  assert property (init_done |=> init_done);

  // RESPONSE ORDER
  a_response_expected :
  assert property (rsp_valid |-> tag_count != 0);

  a_response_in_order :
  assert property (rsp_valid |-> rsp.tag == tag_fifo[0]);

  a_outstanding_bounded :
  assert property (32'(tag_count) <= 4);

  a_evict_with_response :
  assert property (evict |-> rsp_valid);

  // PIPELINE
  a_issue_in_read_slot :
  assert property (client_issue || walk_issue |-> init_done && !phase);

  a_one_issue :
  assert property (!(client_issue && walk_issue));

  a_write_back_in_write_slot :
  assert property (wb_valid |-> phase);

  a_read_in_write_slot :
  assert property (rd_valid |-> phase);

  a_compare_in_read_slot :
  assert property (cmp_valid |-> !phase);

  a_one_in_flight :
  assert property (!(rd_valid && cmp_valid));

  a_response_latency :
  assert property (client_issue |-> ##3 rsp_valid);

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way_hazard
    a_index_distinct :
    assert property (rd_valid && wb_valid |-> rd_index[w] != wb_index[w]);
  end

  // WAITING BOUNDS
  a_issue_wait :
  assert property (32'(hold_wait) < ISSUE_WAIT_MAX);

  a_accept_wait :
  assert property (32'(offer_wait) < ISSUE_WAIT_MAX);

  a_walk_time :
  assert property (32'(walk_time) <= WALK_CYCLES_MAX);

  // DELIVERY RULES
  a_first_copy_kept :
  assert property (first_check |-> !rsp.hit && rsp.grant == fresh_grant && rsp.defer == '0);

  a_live_entry_found :
  assert property (live_check |-> live_ok);

  a_host_once :
  assert property (once_check |-> !rsp.grant[HOST_PORT]);
`endif

endmodule

bind rsp_dupdisc rsp_dupdisc_chk #(
    .SET_W      (SET_W),
    .WALK_STARVE(WALK_STARVE)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (dup_i.req_valid),
    .req_ready      (dup_i.req_ready),
    .req            (dup_i.req),
    .rsp_valid      (dup_i.rsp_valid),
    .rsp            (dup_i.rsp),
    .forget_time    (forget_time),
    .sweep_req      (sweep_req),
    .sweep_done     (sweep_done),
    .init_done      (init_done),
    .evict          (evict),
    .phase          (phase),
    .hold_valid     (hold_valid),
    .client_issue   (client_issue),
    .walk_issue     (walk_issue),
    .walk_active    (walk_active),
    .rd_valid       (rd_valid),
    .rd_index       (rd_index),
    .cmp_valid      (cmp_valid),
    .cmp_kind       (cmp_req.kind),
    .cmp_key        (cmp_req.key),
    .cmp_domain     (cmp_req.domain),
    .cmp_epoch      (cmp_req.epoch),
    .cmp_cand       (cmp_req.cand),
    .cmp_arrival_set(cmp_req.arrival_set),
    .cmp_arrival    (cmp_req.arrival),
    .cmp_now        (cmp_now),
    .wb_valid       (wb_valid),
    .wb_walk        (wb_walk),
    .wb_we          (wb_we),
    .wb_index       (wb_index),
    .wb_entry_valid (wb_entry.valid),
    .wb_entry_key   (wb_entry.key),
    .wb_entry_domain(wb_entry.domain),
    .wb_entry_epoch (wb_entry.epoch),
    .wb_entry_stamp (wb_entry.stamp)
);
