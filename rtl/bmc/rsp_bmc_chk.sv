// Assertions of the best-master unit.
module rsp_bmc_chk
  import rsp_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        enable,
    input logic       [  NUM_GMII-1:0] ports,
    input logic       [BMC_TICK_W-1:0] holdoff_ticks,
    input logic       [           7:0] bucket_size,
    input logic       [BMC_TICK_W-1:0] bucket_ticks,
    input logic                        tick,
    input logic                        refill,
    input logic       [  NUM_GMII-1:0] changed,
    input logic       [  NUM_GMII-1:0] slave_ports,
    input logic                        grandmaster,
    input logic       [           7:0] tokens       [NUM_GMII],
    input bmc_key_t                    announce_key [NUM_GMII],
    input bmc_entry_t                  entry        [NUM_GMII][2],
    input logic       [  NUM_GMII-1:0] taken,
    input logic       [  NUM_GMII-1:0] rate_drop
);

  // STATE CHANGES AT MOST ONCE PER HOLDOFF
  for (genvar port = 0; port < NUM_GMII; port++) begin : g_port
    logic [BMC_TICK_W:0] ticks_since;
    logic                seen;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        ticks_since <= '0;
        seen        <= 1'b0;
      end else if (!enable || !ports[port]) begin
        ticks_since <= '0;
        seen        <= 1'b0;
      end else if (changed[port]) begin
        ticks_since <= '0;
        seen        <= 1'b1;
      end else if (tick && !ticks_since[BMC_TICK_W]) begin
        ticks_since <= ticks_since + 1'b1;
      end
    end

    // A port leaving service changes at once, and one put back in service leaves DISABLED at
    // the next sweep, so only changes within one spell of service are limited.
    a_holdoff :
    assert property (@(posedge clk) disable iff (!rst_n)
        (changed[port] && seen && enable && ports[port] && $stable(
        ports
    )) |-> (ticks_since >= {1'b0, holdoff_ticks}));

    // The register that a new size reaches was updated against the old one, so a bucket is held
    // to its size only from the cycle after the size settled.
    a_bucket_limit :
    assert property (@(posedge clk) disable iff (!rst_n || !enable) $stable(
        bucket_size
    ) |-> tokens[port] <= bucket_size);
  end

  // REFILL PERIOD
  // Ticks since the last refill, counted only while TICKS has not changed since then. With
  // BMC_TICK 0 a tick can come in the cycle of the refill, and it opens the next period.
  logic [BMC_TICK_W-1:0] ticks_before;
  logic [  BMC_TICK_W:0] refill_ticks;
  logic                  refill_seen;

  always_ff @(posedge clk) begin
    ticks_before <= bucket_ticks;
    if (!rst_n || (bucket_ticks != ticks_before)) begin
      refill_ticks <= '0;
      refill_seen  <= 1'b0;
    end else if (refill) begin
      refill_ticks <= (BMC_TICK_W + 1)'(tick);
      refill_seen  <= 1'b1;
    end else if (tick && !refill_ticks[BMC_TICK_W]) begin
      refill_ticks <= refill_ticks + 1'b1;
    end
  end

  a_refill_period :
  assert property (@(posedge clk) disable iff (!rst_n) (refill && refill_seen && (bucket_ticks
      == ticks_before)) |-> (refill_ticks == ((bucket_ticks == '0) ? 1 : {1'b0, bucket_ticks})));

  // RATE LIMIT
  for (genvar port = 0; port < NUM_GMII; port++) begin : g_limit
    logic known;
    logic leads;

    assign known = (entry[port][0].valid
        && (entry[port][0].key.sender == announce_key[port].sender))
        || (entry[port][1].valid && (entry[port][1].key.sender == announce_key[port].sender));
    assign leads = (!entry[port][0].valid || (announce_key[port] < entry[port][0].key))
        && (!entry[port][1].valid || (announce_key[port] < entry[port][1].key));

    a_known_sender_taken :
    assert property (@(posedge clk) disable iff (!rst_n) rate_drop[port] |-> !known);

    a_leader_taken :
    assert property (@(posedge clk) disable iff (!rst_n) rate_drop[port] |-> !leads);

    a_newcomer_needs_token :
    assert property (@(posedge clk) disable iff (!rst_n)
        (taken[port] && !known && !leads) |-> (tokens[port] != '0));
  end

  // SLAVES AND MASTER
  a_slaves_in_service :
  assert property (@(posedge clk) disable iff (!rst_n) (slave_ports & ~ports) == '0);

  a_master_or_slave :
  assert property (@(posedge clk) disable iff (!rst_n) !(grandmaster && (slave_ports != '0)));

endmodule

bind rsp_bmc rsp_bmc_chk u_bmc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .enable       (cfg.enable),
    .ports        (cfg.ports),
    .holdoff_ticks(cfg.holdoff_ticks),
    .bucket_size  (cfg.bucket_size),
    .bucket_ticks (cfg.bucket_ticks),
    .tick         (tick),
    .refill       (refill),
    .changed      (changed),
    .slave_ports  (slave_ports),
    .grandmaster  (grandmaster),
    .tokens       (tokens),
    .announce_key (announce_key),
    .entry        (entry),
    .taken        (evt_taken),
    .rate_drop    (evt_drop)
);
