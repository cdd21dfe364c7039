// Reference of the duplicate table, written from its specification.
package dupdisc_ref_pkg;
  import rsp_pkg::*;

  localparam int REF_WAYS = 4;
  localparam int REF_SET_W = 10;
  localparam int REF_SETS = 1 << REF_SET_W;
  localparam int KEY_BITS = 69;

  typedef struct {
    bit               valid;
    dup_key_t         key;
    bit               domain;
    bit [EPOCH_W-1:0] epoch;
    longint           stamp;             // age unit of the allocation, never wrapped
    port_state_e      state[NUM_PORTS];
  } ref_entry_t;

  typedef struct {
    dup_rsp_t rsp;
    bit       evicted;
    int       way;
    int       index;
  } ref_result_t;

  // H3 rows drawn from SplitMix64 with the specified seed, way by way and key bit by key bit.
  localparam longint unsigned H3_SEED = 64'h5253_5048_5352_0001;

  typedef bit [REF_SET_W-1:0] row_table_t[REF_WAYS][KEY_BITS];

  function automatic row_table_t draw_rows();
    row_table_t     rows;
    longint unsigned state = H3_SEED;
    longint unsigned value;
    for (int w = 0; w < REF_WAYS; w++) begin
      for (int i = 0; i < KEY_BITS; i++) begin
        rows[w][i] = '0;
        while (rows[w][i] == 0) begin
          state += 64'h9E37_79B9_7F4A_7C15;
          value = state;
          value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
          value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
          value = value ^ (value >> 31);
          rows[w][i] = value[REF_SET_W-1:0];
        end
      end
    end
    return rows;
  endfunction

  row_table_t h3_rows = draw_rows();

  function automatic int set_index(bit [1:0] way, dup_key_t key);
    logic [KEY_BITS-1:0] bits = key;
    bit [REF_SET_W-1:0] index = '0;
    for (int i = 0; i < KEY_BITS; i++) begin
      if (bits[i]) index ^= h3_rows[way][i];
    end
    return int'(index);
  endfunction

  /* verilator lint_off DECLFILENAME */  // the reference class lives in its package
  class dup_table_ref;
    ref_entry_t ways      [REF_WAYS][REF_SETS];
    int         forget;
    int         evictions;

    function new();
      clear();
      forget = 0;
    endfunction

    function void clear();
      foreach (ways[w, s]) begin
        ways[w][s].valid = 0;
      end
      evictions = 0;
    endfunction

    function bit live(const ref ref_entry_t entry, input longint now);
      return entry.valid && (now - entry.stamp) <= longint'(forget);
    endfunction

    function bit hits(const ref ref_entry_t entry, input dup_key_t key, input bit domain,
                      input bit [EPOCH_W-1:0] epoch, input longint now);
      return live(entry, now) && entry.key == key && entry.domain == domain && entry.epoch == epoch;
    endfunction

    function bit replaceable(const ref ref_entry_t entry, input bit domain,
                             input bit [EPOCH_W-1:0] epoch, input longint now);
      return !entry.valid || !live(entry, now) || (entry.domain == domain && entry.epoch != epoch);
    endfunction

    function ref_result_t process(dup_req_t req, longint now);
      ref_result_t result;
      int          way = -1;
      bit          hit = 0;
      ref_entry_t  entry;
      port_mask_t  grant = '0;
      port_mask_t  defer = '0;

      result.rsp = '0;
      result.rsp.tag = req.tag;
      result.evicted = 0;

      for (int w = 0; w < REF_WAYS && way < 0; w++) begin
        if (hits(ways[w][set_index(2'(w), req.key)], req.key, req.domain, req.epoch, now)) begin
          way = w;
          hit = 1;
        end
      end
      for (int w = 0; w < REF_WAYS && way < 0; w++) begin
        if (replaceable(ways[w][set_index(2'(w), req.key)], req.domain, req.epoch, now)) begin
          way = w;
        end
      end
      if (way < 0) begin
        longint oldest = -1;
        for (int w = 0; w < REF_WAYS; w++) begin
          longint age = now - ways[w][set_index(2'(w), req.key)].stamp;
          if (age > oldest) begin
            oldest = age;
            way = w;
          end
        end
        result.evicted = req.kind != DUP_UNDO;
      end
      result.way   = way;
      result.index = set_index(2'(way), req.key);

      if (hit) begin
        entry = ways[way][result.index];
      end else begin
        entry.valid = 1;
        entry.key = req.key;
        entry.domain = req.domain;
        entry.epoch = req.epoch;
        entry.stamp = now;
        foreach (entry.state[p]) entry.state[p] = PST_CLEAR;
      end

      case (req.kind)
        DUP_HDR: begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (req.cand[p] && entry.state[p] == PST_CLEAR) begin
              entry.state[p] = PST_PROV;
              grant[p] = 1;
            end else if (req.cand[p] && entry.state[p] inside {PST_PROV, PST_ERR}) begin
              defer[p] = 1;
            end
          end
          if (req.arrival_set && int'(req.arrival) < NUM_PORTS
              && entry.state[req.arrival] == PST_CLEAR) begin
            entry.state[req.arrival] = PST_PROV;
            grant[req.arrival] = 1;
          end
        end
        DUP_END: begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (req.confirm[p] && entry.state[p] == PST_PROV) entry.state[p] = PST_FIRM;
          end
          if (req.arrival_set && int'(req.arrival) < NUM_PORTS) entry.state[req.arrival] = PST_FIRM;
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (req.cand[p] && entry.state[p] inside {PST_CLEAR, PST_ERR}) begin
              entry.state[p] = PST_FIRM;
              grant[p] = 1;
            end else if (req.cand[p] && entry.state[p] == PST_PROV) begin
              defer[p] = 1;
            end
          end
        end
        DUP_REG: begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (req.cand[p] && entry.state[p] == PST_CLEAR) begin
              entry.state[p] = PST_FIRM;
              grant[p] = 1;
            end
          end
        end
        default: begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (req.confirm[p] && entry.state[p] == PST_PROV) entry.state[p] = PST_ERR;
          end
        end
      endcase

      if (hit || req.kind != DUP_UNDO) begin
        ways[way][result.index] = entry;
      end
      if (result.evicted) begin
        evictions++;
      end
      result.rsp.hit   = hit;
      result.rsp.grant = grant;
      result.rsp.defer = defer;
      return result;
    endfunction

    // Entries of the domain from another epoch are gone once the sweep is done.
    function void sweep(bit domain, bit [EPOCH_W-1:0] keep);
      foreach (ways[w, s]) begin
        if (ways[w][s].valid && ways[w][s].domain == domain && ways[w][s].epoch != keep) begin
          ways[w][s].valid = 0;
        end
      end
    endfunction
  endclass

endpackage
