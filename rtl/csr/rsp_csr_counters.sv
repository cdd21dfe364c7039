// Per-port event counters, kept in a RAM behind small accumulators.
module rsp_csr_counters
  import rsp_pkg::*;
  import rsp_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // EVENTS
    input mac_rx_evt_t [NUM_PORTS-1:0] mac_rx_evt,
    input mac_tx_evt_t [NUM_PORTS-1:0] mac_tx_evt,
    input fwd_evt_t    [NUM_PORTS-1:0] fwd_evt,
    input buf_evt_t    [NUM_PORTS-1:0] buf_evt,
    input que_evt_t    [NUM_PORTS-1:0] que_evt,
    input step_evt_t   [NUM_PORTS-1:0] step_evt,

    // READ PORT
    input  logic                  read_req,
    input  port_t                 read_port,
    input  logic  [          4:0] read_index,
    output logic                  read_valid,
    output logic  [COUNTER_W-1:0] read_data,

    output logic wrap
);

  // Every counter is visited at least once in NUM_SLOTS + NUM_SLOTS / 2 cycles,
  // because register reads take one slot in three at most. At one event per
  // cycle that is under 2^ACC_W, so an accumulator never overflows.
  localparam int ACC_W = $clog2(NUM_PORTS * NUM_COUNTERS * 3 / 2 + 2);
  localparam int INDEX_W = 5;
  localparam int ADDR_W = PORT_W + INDEX_W;
  localparam int RAM_DEPTH = NUM_PORTS * (2 ** INDEX_W);

  typedef logic [ADDR_W-1:0] addr_t;

  logic  [NUM_PORTS-1:0][NUM_COUNTERS-1:0]            event_bits;
  logic  [NUM_PORTS-1:0][NUM_COUNTERS-1:0]            event_bits_q;  // events of the slot cycle
  logic  [NUM_PORTS-1:0][NUM_COUNTERS-1:0]            slot_hit;  // counter of the previous slot
  logic  [NUM_PORTS-1:0][NUM_COUNTERS-1:0][ACC_W-1:0] acc;
  logic  [NUM_PORTS-1:0][NUM_COUNTERS-1:0]            live;  // RAM word written since reset

  port_t                                              rr_port;
  logic  [  INDEX_W-1:0]                              rr_index;
  port_t                                              sel_port;
  logic  [  INDEX_W-1:0]                              sel_index;

  logic                                               s1_valid;
  logic                                               s1_read;
  port_t                                              s1_port;
  logic  [  INDEX_W-1:0]                              s1_index;
  logic  [    ACC_W-1:0]                              s1_acc;
  logic                                               s1_event;
  logic                                               s1_live;

  logic                                               wr_valid_q;
  addr_t                                              wr_addr_q;
  logic  [COUNTER_W-1:0]                              wr_data_q;

  logic  [COUNTER_W-1:0]                              ram_rdata;
  logic  [COUNTER_W-1:0]                              base;
  logic  [  COUNTER_W:0]                              sum;

  // EVENT MAP
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      event_bits[p] = {
        fwd_evt[p].link_tagged,
        fwd_evt[p].sup_rx,
        step_evt[p].noslot,
        step_evt[p].orphan,
        step_evt[p].timeout,
        mac_tx_evt[p].reset_drop,
        mac_rx_evt[p].reset_lost,
        que_evt[p].drop_flush,
        que_evt[p].drop_full,
        buf_evt[p].truncated,
        buf_evt[p].drop_quota,
        buf_evt[p].drop_nocell,
        fwd_evt[p].drop_credit,
        fwd_evt[p].own_rx,
        fwd_evt[p].err_rx,
        fwd_evt[p].wrong_lan,
        fwd_evt[p].dup_rx,
        fwd_evt[p].unique_rx,
        mac_tx_evt[p].errored,
        mac_tx_evt[p].underrun,
        mac_tx_evt[p].frame,
        mac_rx_evt[p].overflow,
        mac_rx_evt[p].oversize,
        mac_rx_evt[p].runt,
        mac_rx_evt[p].gmii_err,
        mac_rx_evt[p].fcs_err,
        mac_rx_evt[p].good
      };
    end
  end

  // SLOT SELECT
  assign sel_port  = read_req ? read_port : rr_port;
  assign sel_index = read_req ? read_index : rr_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_port  <= '0;
      rr_index <= '0;
    end else if (!read_req) begin
      if (rr_index == INDEX_W'(NUM_COUNTERS - 1)) begin
        rr_index <= '0;
        rr_port  <= (rr_port == PORT_W'(NUM_PORTS - 1)) ? '0 : rr_port + 1'b1;
      end else begin
        rr_index <= rr_index + 1'b1;
      end
    end
  end

  // ACCUMULATORS
  // The slot is taken one cycle late from its register, so that the address
  // decode of a register read does not reach all 140 accumulators. The slot's
  // accumulator still holds the events of the slot cycle then. They are
  // subtracted from its value and kept as its new start.
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        slot_hit[p][k] = s1_valid && PORT_W'(p) == s1_port && INDEX_W'(k) == s1_index;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc          <= '0;
      event_bits_q <= '0;
    end else begin
      event_bits_q <= event_bits;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < NUM_COUNTERS; k++) begin
          if (slot_hit[p][k]) begin
            acc[p][k] <= ACC_W'(event_bits_q[p][k]) + ACC_W'(event_bits[p][k]);
          end else begin
            acc[p][k] <= acc[p][k] + ACC_W'(event_bits[p][k]);
          end
        end
      end
    end
  end

  always_comb begin
    s1_acc   = '0;
    s1_event = 1'b0;
    s1_live  = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_COUNTERS; k++) begin
        if (slot_hit[p][k]) begin
          s1_acc   = acc[p][k];
          s1_event = event_bits_q[p][k];
          s1_live  = live[p][k];
        end
      end
    end
  end

  // READ STAGE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_read  <= 1'b0;
    end else begin
      s1_valid <= 1'b1;
      s1_read  <= read_req;
    end
  end

  always_ff @(posedge clk) begin
    s1_port  <= sel_port;
    s1_index <= sel_index;
  end

  rsp_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(COUNTER_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (s1_valid),
      .wr_addr({s1_port, s1_index}),
      .wr_data(sum[COUNTER_W-1:0]),
      .rd_en  (1'b1),
      .rd_addr({sel_port, sel_index}),
      .rd_data(ram_rdata)
  );

  // UPDATE STAGE
  // The RAM returns the old word when the previous cycle wrote the same
  // address, so that word is taken from the write register instead.
  always_comb begin
    if (wr_valid_q && wr_addr_q == {s1_port, s1_index}) begin
      base = wr_data_q;
    end else if (s1_live) begin
      base = ram_rdata;
    end else begin
      base = '0;
    end
    sum = {1'b0, base} + (COUNTER_W + 1)'(s1_acc) - (COUNTER_W + 1)'(s1_event);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      live       <= '0;
    end else begin
      wr_valid_q <= s1_valid;
      if (s1_valid) begin
        live[s1_port][s1_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    wr_addr_q <= {s1_port, s1_index};
    wr_data_q <= sum[COUNTER_W-1:0];
  end

  assign read_valid = s1_read;
  assign read_data  = sum[COUNTER_W-1:0];
  assign wrap       = s1_valid && sum[COUNTER_W];

endmodule
