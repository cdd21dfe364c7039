// Sync samples for the servo from the PTP records of the slave ports.
module rsp_servo_sample
  import rsp_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic          [NUM_GMII-1:0] ports,
    input  logic          [         7:0] domain,
    input  logic                         any_gm,
    input  logic          [        63:0] gm,
    input  logic          [        63:0] clock_id,            // this node's clockIdentity
    input  logic                         time_set,            // set pulse to the time base
    input  logic          [        31:0] res_low,             // residence counter, low bits
           rsp_ptp_if.mon                ptp_i   [NUM_GMII],
    output logic                         valid_o,
    output servo_sample_t                sample_o,
    output logic                         bad_o,               // picked sample, origin refused
    output logic                         fu_lost
);

  localparam int PortW = $clog2(NUM_GMII);
  localparam int GuardCycles = 8192;
  localparam int GuardW = $clog2(GuardCycles + 1);
  localparam logic [NS_W-1:0] NsPerSec = NS_W'(1_000_000_000);

  // RECEIVE TIMES BEFORE A SET
  // A frame in reception at a set carries a stamp on the old scale. Its record is
  // recognized by the residence time, which a set never moves. The low 32 bits
  // compare correctly for 32.7 us either way, well past the guard.
  logic [GuardW-1:0] guard_left;
  logic              guard;
  logic [      31:0] set_res;

  assign guard = (guard_left != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_left <= '0;
    end else if (time_set) begin
      guard_left <= GuardW'(GuardCycles);
    end else if (guard) begin
      guard_left <= guard_left - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (time_set) set_res <= res_low;
  end

  // PENDING TWO-STEP SYNCS AND PER-PORT OUTPUT
  // The stale and own-clock checks reach only the valid flags. The data registers load
  // on every candidate record, which is safe because a port's stale records all come
  // before its first fresh one, and nothing is valid in between. For the same reason a
  // stale Sync never finds a pending one, so the lost count leaves the stale check out.
  logic          [NUM_GMII-1:0] out_valid;
  servo_sample_t                out_sample                  [NUM_GMII];
  logic          [NUM_GMII-1:0] out_bad;
  logic          [NUM_GMII-1:0] out_take;
  logic          [NUM_GMII-1:0] out_load;  // data registers
  logic          [NUM_GMII-1:0] out_arm;  // valid flag
  logic          [NUM_GMII-1:0] lost;

  for (genvar port = 0; port < NUM_GMII; port++) begin : g_port
    logic             take;
    logic             gm_ok;
    logic             own;
    logic             one_step;
    logic             two_step;
    logic             one_step_data;
    logic             two_step_data;
    logic             follow_up;
    logic             match;
    logic             stale;
    logic             sync;
    logic             sync_data;

    logic             pend_valid;
    logic      [15:0] pend_seq;
    logic      [79:0] pend_src;
    logic      [63:0] pend_corr;
    ptp_time_t        pend_rx;

    assign gm_ok = any_gm || (ptp_i[port].rec.src_port_id[79:16] == gm);
    assign own = ptp_i[port].rec.src_port_id[79:16] == clock_id;
    assign take = ptp_i[port].valid && ptp_i[port].ready && ports[port]
        && (ptp_i[port].rec.domain == domain) && gm_ok;
    assign stale = guard && $signed(ptp_i[port].rec.rx_ts.res[31:0] - set_res) <= 0;
    assign sync_data = take && (ptp_i[port].rec.msg_type == PTP_SYNC);
    assign sync = sync_data && !stale && !own;
    assign one_step_data = sync_data && !ptp_i[port].rec.two_step;
    assign two_step_data = sync_data && ptp_i[port].rec.two_step;
    assign one_step = sync && !ptp_i[port].rec.two_step;
    assign two_step = sync && ptp_i[port].rec.two_step;
    assign follow_up = take && (ptp_i[port].rec.msg_type == PTP_FOLLOW_UP) && !own;
    assign match = follow_up && pend_valid && (ptp_i[port].rec.seq_id == pend_seq)
        && (ptp_i[port].rec.src_port_id == pend_src);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pend_valid <= 1'b0;
      end else if (time_set) begin
        pend_valid <= 1'b0;
      end else if (two_step) begin
        pend_valid <= 1'b1;
      end else if (match) begin
        pend_valid <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (two_step_data) begin
        pend_seq  <= ptp_i[port].rec.seq_id;
        pend_src  <= ptp_i[port].rec.src_port_id;
        pend_corr <= ptp_i[port].rec.correction;
        pend_rx   <= ptp_i[port].rec.rx_ts.ptp;
      end
    end

    assign lost[port] = two_step_data && !own && pend_valid;
    assign out_load[port] = one_step_data || match;
    assign out_arm[port] = one_step || match;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        out_valid[port] <= 1'b0;
      end else if (time_set) begin
        out_valid[port] <= 1'b0;
      end else if (out_arm[port]) begin
        out_valid[port] <= 1'b1;
      end else if (out_take[port]) begin
        out_valid[port] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (out_load[port]) begin
        out_bad[port]                <= ptp_i[port].rec.timestamp[NS_W-1:0] >= NsPerSec;
        out_sample[port].port        <= port_t'(port);
        out_sample[port].seq_id      <= ptp_i[port].rec.seq_id;
        out_sample[port].gm          <= ptp_i[port].rec.src_port_id[79:16];
        out_sample[port].origin      <= ptp_i[port].rec.timestamp;
        out_sample[port].corr_sync   <= one_step_data ? ptp_i[port].rec.correction : pend_corr;
        out_sample[port].corr_follow <= one_step_data ? '0 : ptp_i[port].rec.correction;
        out_sample[port].rx          <= one_step_data ? ptp_i[port].rec.rx_ts.ptp : pend_rx;
      end
    end
  end

  // ROUND ROBIN
  logic [   PortW-1:0] last_port;
  logic [   PortW-1:0] pick;
  logic                pick_valid;
  logic [2**PortW-1:0] valid_padded;
  logic [2**PortW-1:0] bad_padded;

  assign valid_padded = (2 ** PortW)'(out_valid);
  assign bad_padded   = (2 ** PortW)'(out_bad);

  always_comb begin
    pick = '0;
    pick_valid = 1'b0;
    for (int step = 1; step <= NUM_GMII; step++) begin
      logic [PortW:0] candidate;
      candidate = {1'b0, last_port} + (PortW + 1)'(step);
      if (candidate >= (PortW + 1)'(NUM_GMII)) candidate = candidate - (PortW + 1)'(NUM_GMII);
      if (!pick_valid && valid_padded[candidate[PortW-1:0]]) begin
        pick = candidate[PortW-1:0];
        pick_valid = 1'b1;
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_GMII; port++) begin
      out_take[port] = pick_valid && (pick == PortW'(port));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_port <= PortW'(NUM_GMII - 1);
      valid_o   <= 1'b0;
      bad_o     <= 1'b0;
      fu_lost   <= 1'b0;
    end else begin
      if (pick_valid) last_port <= pick;
      valid_o <= pick_valid && !time_set && !bad_padded[pick];
      bad_o   <= pick_valid && !time_set && bad_padded[pick];
      fu_lost <= |lost;
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_GMII; port++) begin
      if (out_take[port]) sample_o <= out_sample[port];
    end
  end

endmodule
