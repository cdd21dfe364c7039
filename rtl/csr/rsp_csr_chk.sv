// Protocol and commit invariants of the register block.
module rsp_csr_chk
  import rsp_pkg::*;
  import rsp_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,

    // COMMIT
    input logic                                    shadow_we,
    input port_t                                   shadow_port,
    input logic                                    commit_we,
    input port_mask_t                              commit_mask,
    input port_mask_t                              pending,
    input port_mask_t                              retiring,
    input cfg_port_t                               set        [NUM_PORTS][2],
    input cfg_port_t                               shadow     [NUM_PORTS],
    input logic                                    idx        [NUM_PORTS],
    input logic       [NUM_PORTS-1:0]              busy,
    input logic       [NUM_PORTS-1:0][        1:0] inflight,
    input logic       [NUM_PAIRS-1:0][EPOCH_W-1:0] epoch,
    input logic       [NUM_PAIRS-1:0]              round,
    input logic       [NUM_PAIRS-1:0]              sweep_req,
    input logic       [NUM_PAIRS-1:0][EPOCH_W-1:0] sweep_epoch,
    input logic       [NUM_PAIRS-1:0]              sweep_done,

    // CLOCK IDENTITY
    input logic        ptp_we,
    input logic [15:0] paddr,
    input logic        commit_bit,  // pwdata[0] with its byte strobe
    input logic [63:0] clock_id,

    // ATTACHMENT OF PORT 4
    input logic pwrite,
    input logic attach_strobe,  // pstrb of the byte that holds XG_CTRL.ATTACH
    input logic attach_data,    // pwdata bit of XG_CTRL.ATTACH
    input logic attach,
    input logic xg_idle
);

  default clocking cb @(posedge clk);
  endclocking

  port_mask_t                      index;
  cfg_port_t  [ NUM_GMII-1:0]      active;
  cfg_port_t  [NUM_PORTS-1:0]      previous;
  cfg_port_t  [NUM_PORTS-1:0]      current;
  cfg_port_t  [NUM_PORTS-1:0][1:0] both;
  cfg_port_t  [NUM_PORTS-1:0]      current_bare;  // epoch cleared
  cfg_port_t  [NUM_PORTS-1:0]      shadow_bare;
  port_mask_t                      user_pending;  // named by a COMMIT write, not yet copied
  port_mask_t                      user_pending_q;
  port_mask_t                      index_q;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      index[p]    = idx[p];
      previous[p] = set[p][!idx[p]];
      current[p] = set[p][idx[p]];
      both[p][0] = set[p][0];
      both[p][1] = set[p][1];
      current_bare[p] = current[p];
      current_bare[p].epoch = '0;
      shadow_bare[p] = shadow[p];
      shadow_bare[p].epoch = '0;
    end
    for (int p = 0; p < NUM_GMII; p++) begin
      active[p] = set[p][idx[p]];
    end
  end

  default disable iff (!rst_n);

  // A copy serves only the COMMIT writes made before its own cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      user_pending   <= '0;
      user_pending_q <= '0;
      index_q        <= index;
    end else begin
      user_pending_q <= user_pending;
      index_q        <= index;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (index[p] != index_q[p] && user_pending_q[p]) begin
          user_pending[p] <= 1'b0;
        end
        if (commit_we && commit_mask[p]) begin
          user_pending[p] <= 1'b1;
        end
      end
    end
  end

  // APB
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !pready);
  a_ready_in_access :
  assert property (pready |-> psel && penable);
  a_error_with_ready :
  assert property (pslverr |-> pready);
  a_access_completes :
  assert property (psel && !penable |-> ##[1:2] pready);

  // SHADOW WRITES
  a_no_shadow_write_when_pending :
  assert property (shadow_we |-> !pending[shadow_port]);

  // PER-PORT COMMIT
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_copy_when_idle :
    assert property (index[p] != $past(index[p]) |-> $past(!busy[p] && !retiring[p]));
    // A COMMIT write in the copy's own cycle stays pending for the next copy.
    a_copy_clears_pending :
    assert property (index[p] != $past(
        index[p]
    ) |-> retiring[p] && (!pending[p] || $past(
        commit_we && commit_mask[p]
    )));
    a_retired_set_kept :
    assert property (retiring[p] && $past(retiring[p]) |-> $stable(previous[p]));
    a_active_held :
    assert property (index[p] == $past(index[p]) |-> $stable(current[p]));
    a_whole_set :
    assert property (index[p] != $past(
        index[p]
    ) |-> current_bare[p] == $past(
        user_pending[p] ? shadow_bare[p] : current_bare[p]
    ));
    for (genvar s = 0; s < 2; s++) begin : g_set
      a_frame_set_held :
      assert property ($past(inflight[p][s]) |-> $stable(both[p][s]));
    end
    a_commit_kept :
    assert property (user_pending[p] |-> pending[p] || (index[p] != $past(
        index[p]
    ) && user_pending_q[p]));
  end

  // EPOCHS AND SWEEPS
  for (genvar d = 0; d < NUM_PAIRS; d++) begin : g_domain
    a_epoch_steps_at_round_start :
    assert property (epoch[d] != $past(
        epoch[d]
    ) |-> round[d] && !$past(
        round[d]
    ) && epoch[d] == $past(
        epoch[d]
    ) + 1'b1);
    a_sweep_held :
    assert property (sweep_req[d] && !sweep_done[d] |=> sweep_req[d] && $stable(sweep_epoch[d]));
    a_sweep_in_round :
    assert property (sweep_req[d] |-> round[d]);
    a_sweep_done_answers_request :
    assert property (sweep_done[d] |-> sweep_req[d]);
  end

  // CLOCK IDENTITY
  logic clock_commit;

  assign clock_commit = ptp_we && (paddr == BLK_CLOCK_BASE + REG_CLOCK_COMMIT) && commit_bit;

  a_clock_id_by_commit :
  assert property (clock_id != $past(clock_id) |-> $past(clock_commit));

  // ATTACHMENT OF PORT 4
  logic attach_allowed;
  logic attach_change_req;

  assign attach_allowed = !active[XGMII_PORT].enable && !pending[XGMII_PORT] && xg_idle;
  assign attach_change_req = psel && !penable && pwrite && paddr == BLK_XG_BASE + REG_XG_CTRL &&
      attach_strobe && attach_data != attach;

  a_attach_changes_when_allowed :
  assert property (attach != $past(attach) |-> $past(attach_change_req && attach_allowed));
  a_attach_change_refused :
  assert property (attach_change_req && !attach_allowed |=> pslverr && $stable(attach));
  a_attach_change_taken :
  assert property (attach_change_req && attach_allowed |=> !pslverr && attach != $past(attach));

  // A domain leaves its round with one epoch on every port outside QuadBox mode.
  for (genvar p = 0; p < NUM_GMII; p++) begin : g_round_end
    localparam logic Home = pair_of(PORT_W'(p));
    a_round_end_epoch :
    assert property ($fell(
        round[Home]
    ) && active[p].mode != MODE_QUADBOX |-> active[p].epoch == epoch[Home]);
  end

endmodule

bind rsp_csr rsp_csr_chk u_rsp_csr_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .psel       (psel),
    .penable    (penable),
    .pready     (pready),
    .pslverr    (pslverr),
    .shadow_we  (shadow_we),
    .shadow_port(shadow_port),
    .commit_we  (commit_we),
    .commit_mask(commit_mask),
    .pending    (pending),
    .retiring   (retiring),
    .set        (set),
    .shadow     (shadow),
    .idx        (idx),
    .busy       (busy),
    .inflight   (inflight),
    .epoch      (epoch),
    .round      (round),
    .sweep_req  (sweep_req),
    .sweep_epoch(sweep_epoch),
    .sweep_done (sweep_done),
    .ptp_we     (ptp_we),
    .paddr      (paddr),
    .commit_bit (pwdata[0] && pstrb[0]),
    .clock_id   (clock_id),
    .pwrite     (pwrite),
    .attach_strobe(pstrb[0]),
    .attach_data(pwdata[0]),
    .attach     (glb.xgmii_attach),
    .xg_idle    (xg_idle)
);
