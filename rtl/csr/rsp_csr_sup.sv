// Supervision registers: generator settings, host delivery and frame counts.
module rsp_csr_sup
  import rsp_pkg::*;
  import rsp_reg_pkg::*;
  import rsp_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [ 7:0] offset,  // within the block, decoded in the setup cycle
    input  logic        write,   // accepted write in the setup cycle
    input  logic [31:0] wdata,
    input  logic [31:0] wmask,   // byte strobes as a bit mask
    output logic        hit,
    output logic [31:0] rdata,

    output sup_cfg_t                sup_cfg,
    output logic     [NUM_GMII-1:0] to_host,  // received supervision frames reach the host
    input  sup_evt_t                sup_evt
);

  logic [31:0] ctrl_reg;
  logic [31:0] interval_reg;
  logic [31:0] dst_reg;
  logic [31:0] to_host_reg;
  logic [31:0] sent_count[NUM_PAIRS];
  logic [31:0] late_count;

  // READ
  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    unique case (offset)
      REG_SUP_CTRL[7:0]: rdata = ctrl_reg;
      REG_SUP_INTERVAL[7:0]: rdata = interval_reg;
      REG_SUP_DST[7:0]: rdata = dst_reg;
      REG_SUP_TO_HOST[7:0]: rdata = to_host_reg;
      REG_SUP_SENT0[7:0]: rdata = sent_count[0];
      REG_SUP_SENT1[7:0]: rdata = sent_count[1];
      REG_SUP_LATE[7:0]: rdata = late_count;
      default: hit = 1'b0;
    endcase
  end

  // SETTINGS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg     <= REG_SUP_CTRL_RESET;
      interval_reg <= REG_SUP_INTERVAL_RESET;
      dst_reg      <= REG_SUP_DST_RESET;
      to_host_reg  <= REG_SUP_TO_HOST_RESET;
    end else if (write) begin
      if (offset == REG_SUP_CTRL[7:0]) begin
        ctrl_reg <= merge(ctrl_reg, REG_SUP_CTRL_WMASK, wdata, wmask);
      end
      if (offset == REG_SUP_INTERVAL[7:0]) begin
        interval_reg <= merge(interval_reg, REG_SUP_INTERVAL_WMASK, wdata, wmask);
      end
      if (offset == REG_SUP_DST[7:0]) begin
        dst_reg <= merge(dst_reg, REG_SUP_DST_WMASK, wdata, wmask);
      end
      if (offset == REG_SUP_TO_HOST[7:0]) begin
        to_host_reg <= merge(to_host_reg, REG_SUP_TO_HOST_WMASK, wdata, wmask);
      end
    end
  end

  assign sup_cfg.enable[0]   = ctrl_reg[REG_SUP_CTRL_ENABLE0_LSB];
  assign sup_cfg.enable[1]   = ctrl_reg[REG_SUP_CTRL_ENABLE1_LSB];
  assign sup_cfg.interval_us = interval_reg[REG_SUP_INTERVAL_US_LSB+:SUP_INTERVAL_W];
  assign sup_cfg.dst_low     = dst_reg[REG_SUP_DST_LOW_LSB+:REG_SUP_DST_LOW_W];
  assign to_host             = to_host_reg[REG_SUP_TO_HOST_PORTS_LSB+:NUM_GMII];

  // COUNTERS
  for (genvar pair = 0; pair < NUM_PAIRS; pair++) begin : g_sent
    rsp_event_counter u_sent (
        .clk      (clk),
        .rst_n    (rst_n),
        .increment(sup_evt.sent[pair]),
        .value    (sent_count[pair])
    );
  end

  // Both pairs can drop a tick in the same cycle
  rsp_event_counter #(
      .INC_WIDTH(2)
  ) u_late (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(2'(sup_evt.late[0]) + 2'(sup_evt.late[1])),
      .value    (late_count)
  );

endmodule
