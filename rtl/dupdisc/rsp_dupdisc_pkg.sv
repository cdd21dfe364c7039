// Entry layout and port-state rules of the duplicate table.
package rsp_dupdisc_pkg;
  import rsp_pkg::*;

  localparam int NUM_WAYS = 4;
  localparam int WAY_W = 2;
  localparam int NUM_DOMAINS = 2;
  localparam int KEY_W = $bits(dup_key_t);
  localparam int STAMP_W = AGE_W + 1;  // largest forget time stays under half the wrap

  typedef logic [STAMP_W-1:0] stamp_t;
  typedef port_state_e [NUM_PORTS-1:0] port_states_t;

  typedef struct packed {
    logic               valid;
    dup_key_t           key;
    logic               domain;
    logic [EPOCH_W-1:0] epoch;
    stamp_t             stamp;   // age unit of the allocation
    port_states_t       state;
  } entry_t;

  localparam int ENTRY_W = $bits(entry_t);

  typedef struct packed {
    port_states_t state;
    port_mask_t   grant;
    port_mask_t   defer;
  } update_t;

  // One request applied to the port states of its entry.
  function automatic update_t update_states(input dup_kind_e kind, input port_mask_t cand,
                                            input port_mask_t confirm, input logic arrival_set,
                                            input port_t arrival, input port_states_t old);
    update_t result;
    result.state = old;
    result.grant = '0;
    result.defer = '0;

    unique case (kind)
      DUP_HDR: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (cand[p]) begin
            if (old[p] == PST_CLEAR) begin
              result.state[p] = PST_PROV;
              result.grant[p] = 1'b1;
            end else if (old[p] == PST_PROV || old[p] == PST_ERR) begin
              result.defer[p] = 1'b1;
            end
          end
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (arrival_set && arrival == port_t'(p) && old[p] == PST_CLEAR) begin
            result.state[p] = PST_PROV;
            result.grant[p] = 1'b1;
          end
        end
      end

      DUP_END: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (confirm[p] && old[p] == PST_PROV) begin
            result.state[p] = PST_FIRM;
          end
        end
        if (arrival_set && 32'(arrival) < NUM_PORTS) begin
          result.state[arrival] = PST_FIRM;
        end
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (cand[p] && (result.state[p] == PST_CLEAR || result.state[p] == PST_ERR)) begin
            result.state[p] = PST_FIRM;
            result.grant[p] = 1'b1;
          end
        end
      end

      DUP_REG: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (cand[p] && old[p] == PST_CLEAR) begin
            result.state[p] = PST_FIRM;
            result.grant[p] = 1'b1;
          end
        end
      end

      default: begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (confirm[p] && old[p] == PST_PROV) begin
            result.state[p] = PST_ERR;
          end
        end
      end
    endcase

    // An END candidate still provisional for another copy is deferred, so that forwarding can
    // ask again once that copy has ended.
    if (kind == DUP_END) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (cand[p] && result.state[p] == PST_PROV) begin
          result.defer[p] = 1'b1;
        end
      end
    end

    return result;
  endfunction

endpackage
