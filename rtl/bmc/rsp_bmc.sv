// Best-master selection over the Announces of the GMII ports, with port states.
module rsp_bmc
  import rsp_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  bmc_cfg_t                       cfg,
    input  logic            [        63:0] clock_id,               // this node's clockIdentity
           rsp_ptp_if.mon                  ptp_i      [NUM_GMII],
    output ptp_port_state_e                state      [NUM_GMII],
    output logic            [NUM_GMII-1:0] slave_ports,
    output logic            [        63:0] gm_id,
    output logic                           grandmaster,
    output bmc_evt_t                       evt
);

  localparam int Slots = 2;
  localparam int Entries = NUM_GMII * Slots;
  localparam int EntryW = $clog2(Entries);
  localparam int ChunkW = 71;  // three chunks cover the key

  typedef logic [BMC_TICK_W-1:0] tick_t;
  typedef bmc_key_t key_t;
  typedef bmc_entry_t entry_t;

  // TICKS
  tick_t tick_count;
  tick_t now;
  logic  tick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_count <= '0;
      now        <= '0;
      tick       <= 1'b0;
    end else if (tick_count >= cfg.tick) begin
      tick_count <= '0;
      now        <= now + 1'b1;
      tick       <= 1'b1;
    end else begin
      tick_count <= tick_count + 1'b1;
      tick       <= 1'b0;
    end
  end

  // TOKEN BUCKETS
  tick_t       refill_count;
  logic        refill;
  logic  [7:0] tokens       [NUM_GMII];

  // The count starts at 1 after each refill, so a refill comes every TICKS ticks and TICKS 0
  // refills at every tick, as TICKS 1 does.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refill_count <= tick_t'(1);
      refill       <= 1'b0;
    end else begin
      refill <= 1'b0;
      if (tick) begin
        if (refill_count >= cfg.bucket_ticks) begin
          refill_count <= tick_t'(1);
          refill       <= 1'b1;
        end else begin
          refill_count <= refill_count + 1'b1;
        end
      end
    end
  end

  // FOREIGN MASTER TABLE
  entry_t entry[NUM_GMII][Slots];
  key_t announce_key[NUM_GMII];
  logic [NUM_GMII-1:0][Slots-1:0] sweep_clear;
  logic [NUM_GMII-1:0] evt_taken;
  logic [NUM_GMII-1:0] evt_drop;

  for (genvar port = 0; port < NUM_GMII; port++) begin : g_port
    logic announce;
    logic known;
    logic leads;
    logic accept;
    logic spend;
    logic store;
    logic [Slots-1:0] hit;
    logic [Slots-1:0] target;
    tick_t age_0;
    tick_t age_1;
    logic worse_0;
    logic beats_0;
    logic beats_1;

    assign announce = cfg.enable && ptp_i[port].valid && ptp_i[port].ready
        && cfg.ports[port] && (ptp_i[port].rec.msg_type == PTP_ANNOUNCE)
        && (ptp_i[port].rec.domain == cfg.domain)
        && (ptp_i[port].rec.src_port_id[79:16] != clock_id);

    assign announce_key[port].gm_key = {
      ptp_i[port].rec.announce.priority1,
      ptp_i[port].rec.announce.clock_class,
      ptp_i[port].rec.announce.clock_accuracy,
      ptp_i[port].rec.announce.clock_variance,
      ptp_i[port].rec.announce.priority2,
      ptp_i[port].rec.announce.gm_identity
    };
    assign announce_key[port].steps = ptp_i[port].rec.announce.steps_removed;
    assign announce_key[port].sender = ptp_i[port].rec.src_port_id;
    assign announce_key[port].port = port_t'(port);

    for (genvar slot = 0; slot < Slots; slot++) begin : g_hit
      assign hit[slot] = entry[port][slot].valid
          && (entry[port][slot].key.sender == ptp_i[port].rec.src_port_id);
    end

    assign age_0   = now - entry[port][0].heard;
    assign age_1   = now - entry[port][1].heard;

    // A full table keeps its better entry and lets a new sender replace the worse one
    // only when the newcomer ranks above it.
    assign worse_0 = entry[port][1].key < entry[port][0].key;
    assign beats_0 = announce_key[port] < entry[port][0].key;
    assign beats_1 = announce_key[port] < entry[port][1].key;

    // Only a new sender that would not lead the port's table needs a token. Senders already in
    // the table pass without one, so a storm of worse senders cannot starve the best entry.
    assign known   = |hit;
    assign leads   = (!entry[port][0].valid || beats_0) && (!entry[port][1].valid || beats_1);
    assign accept  = announce && (known || leads || (tokens[port] != '0));
    assign spend   = accept && !known && !leads;
    assign store   = accept && (target != '0);

    always_comb begin
      target = '0;
      if (hit[0]) target[0] = 1'b1;
      else if (hit[1]) target[1] = 1'b1;
      else if (!entry[port][0].valid) target[0] = 1'b1;
      else if (!entry[port][1].valid) target[1] = 1'b1;
      else if (worse_0 && beats_0) target[0] = 1'b1;
      else if (!worse_0 && beats_1) target[1] = 1'b1;
    end

    for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
      tick_t age;
      assign age = (slot == 0) ? age_0 : age_1;

      always_ff @(posedge clk) begin
        if (!rst_n || !cfg.enable) begin
          entry[port][slot].valid <= 1'b0;
        end else if (store && target[slot]) begin
          entry[port][slot].valid <= 1'b1;
        end else if (sweep_clear[port][slot]) begin
          entry[port][slot].valid <= 1'b0;
        end
      end

      always_ff @(posedge clk) begin
        if (store && target[slot]) begin
          entry[port][slot].key   <= announce_key[port];
          entry[port][slot].heard <= now;
          if (hit[slot] && (age <= cfg.qual_ticks)) begin
            entry[port][slot].count <= (entry[port][slot].count == 2'd3)
                ? 2'd3 : entry[port][slot].count + 1'b1;
          end else begin
            entry[port][slot].count <= 2'd1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !cfg.enable) begin
        tokens[port] <= cfg.bucket_size;
      end else if (tokens[port] > cfg.bucket_size) begin
        tokens[port] <= cfg.bucket_size;
      end else if (spend && !refill) begin
        tokens[port] <= tokens[port] - 1'b1;
      end else if (refill && !spend && (tokens[port] < cfg.bucket_size)) begin
        tokens[port] <= tokens[port] + 1'b1;
      end
    end

    assign evt_taken[port] = accept;
    assign evt_drop[port]  = announce && !accept;
  end

  // SWEEP
  typedef enum logic [2:0] {
    SW_IDLE,
    SW_BEST,
    SW_BEST_LAST,
    SW_MARK,
    SW_DECIDE,
    SW_APPLY
  } sweep_e;

  sweep_e                sweep_state;
  logic   [         7:0] sweep_count;
  logic   [  EntryW-1:0] index;
  logic                  phase;  // second cycle of a compare
  entry_t                read_entry;
  logic                  read_qualified;
  logic   [         2:0] chunk_lt;
  logic   [         2:1] chunk_eq;
  logic                  cand_valid;
  key_t                  cand_key;
  logic                  best_valid;
  key_t                  best_key;
  logic   [NUM_GMII-1:0] marked;
  tick_t                 read_age;

  // Entry index i is port i / 2, slot i % 2.
  always_comb begin
    read_entry = '0;
    for (int port = 0; port < NUM_GMII; port++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (index == EntryW'(port * Slots + slot)) read_entry = entry[port][slot];
      end
    end
  end

  assign read_age = now - read_entry.heard;
  assign read_qualified = read_entry.valid && (read_entry.count >= 2'd2)
      && (read_age <= cfg.timeout_ticks);

  always_comb begin
    sweep_clear = '0;
    if ((sweep_state == SW_BEST) && !phase && read_entry.valid
        && (read_age > cfg.timeout_ticks)) begin
      for (int port = 0; port < NUM_GMII; port++) begin
        for (int slot = 0; slot < Slots; slot++) begin
          if (index == EntryW'(port * Slots + slot)) sweep_clear[port][slot] = 1'b1;
        end
      end
    end
  end

  // The key compare is split in three chunks, registered before they are combined.
  logic [3*ChunkW-1:0] cand_wide;
  logic [3*ChunkW-1:0] best_wide;

  assign cand_wide = (3 * ChunkW)'(read_entry.key);
  assign best_wide = (3 * ChunkW)'(best_key);

  always_ff @(posedge clk) begin
    for (int chunk = 0; chunk < 3; chunk++) begin
      chunk_lt[chunk] <= cand_wide[chunk*ChunkW+:ChunkW] < best_wide[chunk*ChunkW+:ChunkW];
    end
    for (int chunk = 1; chunk < 3; chunk++) begin
      chunk_eq[chunk] <= cand_wide[chunk*ChunkW+:ChunkW] == best_wide[chunk*ChunkW+:ChunkW];
    end
    cand_valid <= read_qualified;
    cand_key   <= read_entry.key;
  end

  logic cand_better;
  assign cand_better = chunk_lt[2] || (chunk_eq[2] && (chunk_lt[1] || (chunk_eq[1] && chunk_lt[0])));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_state <= SW_IDLE;
      sweep_count <= '0;
      index       <= '0;
      phase       <= 1'b0;
      best_valid  <= 1'b0;
      marked      <= '0;
    end else begin
      unique case (sweep_state)
        SW_IDLE: begin
          if (tick) begin
            if (sweep_count >= cfg.sweep) begin
              sweep_count <= '0;
              sweep_state <= SW_BEST;
              index       <= '0;
              phase       <= 1'b0;
              best_valid  <= 1'b0;
              marked      <= '0;
            end else begin
              sweep_count <= sweep_count + 1'b1;
            end
          end
        end
        SW_BEST: begin
          phase <= !phase;
          if (phase) begin
            if (cand_valid && (!best_valid || cand_better)) begin
              best_valid <= 1'b1;
              best_key   <= cand_key;
            end
            if (index == EntryW'(Entries - 1)) begin
              index       <= '0;
              sweep_state <= SW_MARK;
            end else begin
              index <= index + 1'b1;
            end
          end
        end
        SW_MARK: begin
          if (read_qualified && best_valid
              && (read_entry.key.gm_key[63:0] == best_key.gm_key[63:0])) begin
            for (int port = 0; port < NUM_GMII; port++) begin
              if (read_entry.key.port == port_t'(port)) marked[port] <= 1'b1;
            end
          end
          if (index == EntryW'(Entries - 1)) begin
            index       <= '0;
            sweep_state <= SW_DECIDE;
          end else begin
            index <= index + 1'b1;
          end
        end
        SW_DECIDE: sweep_state <= SW_APPLY;
        SW_APPLY:  sweep_state <= SW_IDLE;
        default:   sweep_state <= SW_IDLE;
      endcase
    end
  end

  // DECISION
  logic  [BMC_GM_KEY_W-1:0] own_key;
  logic                     own_better;
  logic                     foreign_best;
  logic                     decide_foreign;
  port_t                    best_port;
  logic                     started;
  tick_t                    listen_ticks;
  tick_t                    claim_ticks;
  logic                     claim_ready;

  assign own_key = {
    cfg.priority1, cfg.clock_class, cfg.clock_accuracy, cfg.variance, cfg.priority2, clock_id
  };

  always_ff @(posedge clk) begin
    if (sweep_state == SW_DECIDE) begin
      own_better <= own_key < best_key.gm_key;
    end
  end

  assign foreign_best = best_valid && !own_better;
  assign best_port = best_key.port;

  // The node claims master only after its own dataset has been best for the holdoff.
  always_ff @(posedge clk) begin
    if (!rst_n || !cfg.enable) begin
      started      <= 1'b0;
      listen_ticks <= '0;
      claim_ticks  <= '0;
    end else if (tick) begin
      if (!started) begin
        if (listen_ticks >= cfg.timeout_ticks) started <= 1'b1;
        else listen_ticks <= listen_ticks + 1'b1;
      end
      if (decide_foreign || cfg.slave_only) claim_ticks <= '0;
      else if (claim_ticks != '1) claim_ticks <= claim_ticks + 1'b1;
    end
  end

  logic [63:0] decided_gm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decide_foreign <= 1'b1;
      decided_gm     <= '0;
    end else if (sweep_state == SW_APPLY) begin
      decide_foreign <= foreign_best;
      decided_gm     <= best_key.gm_key[63:0];
    end
  end

  assign claim_ready = claim_ticks >= cfg.holdoff_ticks;

  // PORT STATES
  ptp_port_state_e                desired [NUM_GMII];
  tick_t                          since   [NUM_GMII];
  logic            [NUM_GMII-1:0] changed;

  for (genvar port = 0; port < NUM_GMII; port++) begin : g_state
    port_t partner;
    assign partner = port_t'(port ^ 1);

    always_comb begin
      desired[port] = state[port];
      if (!cfg.enable || !cfg.ports[port]) begin
        desired[port] = PS_DISABLED;
      end else if (!started) begin
        desired[port] = PS_LISTENING;
      end else if (foreign_best) begin
        if ((best_port == port_t'(port))
            || ((port < NUM_RING) && (best_port == partner) && marked[port])) begin
          desired[port] = PS_SLAVE;
        end else begin
          desired[port] = PS_PASSIVE;
        end
      end else if (cfg.slave_only) begin
        desired[port] = PS_LISTENING;
      end else if (claim_ready) begin
        desired[port] = PS_MASTER;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        state[port]   <= PS_DISABLED;
        since[port]   <= '1;
        changed[port] <= 1'b0;
      end else begin
        changed[port] <= 1'b0;
        if (tick && (since[port] != '1)) since[port] <= since[port] + 1'b1;
        if ((desired[port] == PS_DISABLED) && (state[port] != PS_DISABLED)) begin
          state[port]   <= PS_DISABLED;
          changed[port] <= 1'b1;
        end else if ((sweep_state == SW_APPLY) && (desired[port] != state[port])
            && ((state[port] == PS_DISABLED) || (since[port] >= cfg.holdoff_ticks))) begin
          state[port]   <= desired[port];
          since[port]   <= '0;
          changed[port] <= 1'b1;
        end
      end
    end

    assign slave_ports[port] = (state[port] == PS_SLAVE);
  end

  // OUTPUTS
  logic [63:0] gm_next;

  always_comb begin
    grandmaster = (cfg.ports != '0);
    for (int port = 0; port < NUM_GMII; port++) begin
      if (cfg.ports[port] && (state[port] != PS_MASTER)) grandmaster = 1'b0;
    end
  end

  assign gm_next = grandmaster ? clock_id : (|slave_ports ? decided_gm : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gm_id <= '0;
      evt   <= '0;
    end else begin
      gm_id         <= gm_next;
      evt.taken     <= evt_taken;
      evt.rate_drop <= evt_drop;
      evt.changed   <= changed;
      evt.gm_change <= (gm_next != gm_id);
    end
  end

endmodule
