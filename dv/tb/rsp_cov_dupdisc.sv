// Cover points of the duplicate table: the state each request finds on its ports.
module rsp_cov_dupdisc
  import rsp_pkg::*;
  import rsp_dupdisc_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         cmp_valid,
    input logic         cmp_walk,
    input dup_kind_e    kind,
    input port_mask_t   cand,
    input port_mask_t   confirm,
    input logic         arrival_set,
    input port_t        arrival,
    input logic         hit,
    input port_states_t state
);

  // Request kind and old state of one port, as kind * 4 + state
  covergroup cg_dup_state with function sample (int unsigned met);
    option.per_instance = 0;
    cp_met: coverpoint met {
      bins hdr_clear = {0};
      bins hdr_prov = {1};
      bins hdr_firm = {2};
      bins hdr_err = {3};
      bins end_clear = {4};
      bins end_prov = {5};
      bins end_firm = {6};
      bins end_err = {7};
      bins reg_clear = {8};
      bins reg_prov = {9};
      bins reg_firm = {10};
      bins reg_err = {11};
      bins undo_clear = {12};
      bins undo_prov = {13};
      bins undo_firm = {14};
      bins undo_err = {15};
    }
  endgroup

  // Whether a copy found its key live
  covergroup cg_dup_hit with function sample (int unsigned kind_hit);
    option.per_instance = 0;
    cp_kind_hit: coverpoint kind_hit {
      bins hdr_new = {0};
      bins hdr_live = {1};
      bins end_new = {2};
      bins end_live = {3};
      bins reg_new = {4};
      bins reg_live = {5};
      bins undo_live = {7};
    }
  endgroup

  cg_dup_state state_cg = new();
  cg_dup_hit   hit_cg = new();

  // The simulator writes no coverage database, so every sample is also tallied and printed
  // at the end as COVER lines.
  int unsigned tally[string];

  function automatic void sample_state(int unsigned value);
    state_cg.sample(value);
    tally[$sformatf("cg_dup_state %0d", value)]++;
  endfunction

  function automatic void sample_hit(int unsigned value);
    hit_cg.sample(value);
    tally[$sformatf("cg_dup_hit %0d", value)]++;
  endfunction

  final begin
    foreach (tally[key]) $display("COVER %s %0d", key, tally[key]);
  end

  // A port is met when the request names it, as candidate, confirmed port or arrival port
  always @(posedge clk) begin
    if (rst_n && cmp_valid && !cmp_walk) begin
      sample_hit(int'(kind) * 2 + int'(hit));
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (cand[p] || confirm[p] || (arrival_set && arrival == port_t'(p))) begin
          sample_state(int'(kind) * 4 + int'(state[p]));
        end
      end
    end
  end

endmodule

bind rsp_dupdisc rsp_cov_dupdisc u_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .cmp_valid  (cmp_valid),
    .cmp_walk   (cmp_walk),
    .kind       (cmp_req.kind),
    .cand       (cmp_req.cand),
    .confirm    (cmp_req.confirm),
    .arrival_set(cmp_req.arrival_set),
    .arrival    (cmp_req.arrival),
    .hit        (any_hit),
    .state      (base.state)
);
