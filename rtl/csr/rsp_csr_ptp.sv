// Registers of the PTP units and the link delay each rewriter adds.
module rsp_csr_ptp
  import rsp_pkg::*;
  import rsp_reg_pkg::*;
  import rsp_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ACCESS FROM THE APB SLAVE
    input  logic [15:0] addr,
    input  logic        we,     // write in the setup cycle, address hit
    input  logic [31:0] wdata,
    input  logic [31:0] wmask,  // byte strobes as bits
    output logic        hit,
    output logic [31:0] rdata,

    // PEER DELAY
    output pdelay_cfg_t pdelay_cfg,
    input  pdelay_sts_t pdelay_sts,

    // LINK DELAY
    input  logic [NUM_GMII-1:0][31:0] link_reg,  // LINK_DELAY registers
    output logic [NUM_GMII-1:0][31:0] link_used  // value the rewriters add
);

  logic in_global;
  logic in_port;
  logic [2:0] port;
  logic [7:0] offset;
  pdelay_port_sts_t port_sts;
  logic [31:0] ctrl_now;
  /* verilator lint_off UNUSEDSIGNAL */  // only the field bits of the merged word are kept
  logic [31:0] ctrl_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // DECODE
  assign in_global = addr[15:8] == BLK_PDELAY_BASE[15:8];
  assign in_port = (addr[15:8] == BLK_PDELAY_PORT_BASE[15:8]) && (addr[7:5] < 3'(NUM_GMII));
  assign port = addr[7:5];
  assign offset = in_port ? {3'b000, addr[4:0]} : addr[7:0];

  always_comb begin
    port_sts = '0;
    for (int p = 0; p < NUM_GMII; p++) begin
      if (port == 3'(p)) begin
        port_sts = pdelay_sts.port[p];
      end
    end
  end

  // READ
  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    if (in_global) begin
      unique case (offset)
        REG_PD_CTRL[7:0]: rdata = ctrl_now;
        REG_PD_INTERVAL[7:0]: rdata[REG_PD_INTERVAL_US_W-1:0] = pdelay_cfg.interval_us;
        REG_PD_FILTER[7:0]: rdata[REG_PD_FILTER_SHIFT_W-1:0] = pdelay_cfg.shift;
        REG_PD_LOST_LIMIT[7:0]: rdata[REG_PD_LOST_LIMIT_LIMIT_W-1:0] = pdelay_cfg.lost_limit;
        REG_PD_VALID[7:0]: rdata[NUM_GMII-1:0] = pdelay_sts.valid;
        default: hit = 1'b0;
      endcase
    end else if (in_port) begin
      unique case (offset)
        REG_PD_DELAY[7:0]: rdata = port_sts.delay;
        REG_PD_SAMPLE[7:0]: rdata = port_sts.sample;
        REG_PD_REQ_SENT[7:0]: rdata = port_sts.req_sent;
        REG_PD_RESP_RCVD[7:0]: rdata = port_sts.resp_rcvd;
        REG_PD_RESP_MISSED[7:0]: rdata = port_sts.resp_missed;
        REG_PD_TWO_STEP[7:0]: rdata = port_sts.two_step;
        REG_PD_RESP_SENT[7:0]: rdata = port_sts.resp_sent;
        REG_PD_MULTI_RESP[7:0]: rdata = port_sts.multi_resp;
        default: hit = 1'b0;
      endcase
    end else begin
      hit = 1'b0;
    end
  end

  // PEER DELAY SETTINGS
  always_comb begin
    ctrl_now = '0;
    ctrl_now[REG_PD_CTRL_ENABLE_LSB+:NUM_GMII] = pdelay_cfg.enable;
    ctrl_now[REG_PD_CTRL_OVERRIDE_LSB+:NUM_GMII] = pdelay_cfg.link_override;
  end

  assign ctrl_next = merge(ctrl_now, REG_PD_CTRL_WMASK, wdata, wmask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pdelay_cfg.enable        <= REG_PD_CTRL_RESET[REG_PD_CTRL_ENABLE_LSB+:NUM_GMII];
      pdelay_cfg.link_override <= REG_PD_CTRL_RESET[REG_PD_CTRL_OVERRIDE_LSB+:NUM_GMII];
      pdelay_cfg.interval_us   <= REG_PD_INTERVAL_RESET[REG_PD_INTERVAL_US_W-1:0];
      pdelay_cfg.shift         <= REG_PD_FILTER_RESET[REG_PD_FILTER_SHIFT_W-1:0];
      pdelay_cfg.lost_limit    <= REG_PD_LOST_LIMIT_RESET[REG_PD_LOST_LIMIT_LIMIT_W-1:0];
    end else if (we && in_global) begin
      unique case (offset)
        REG_PD_CTRL[7:0]: begin
          pdelay_cfg.enable <= ctrl_next[REG_PD_CTRL_ENABLE_LSB+:NUM_GMII];
          pdelay_cfg.link_override <= ctrl_next[REG_PD_CTRL_OVERRIDE_LSB+:NUM_GMII];
        end
        REG_PD_INTERVAL[7:0]: begin
          pdelay_cfg.interval_us <= REG_PD_INTERVAL_US_W
              '(merge(32'(pdelay_cfg.interval_us), REG_PD_INTERVAL_WMASK, wdata, wmask));
        end
        REG_PD_FILTER[7:0]: begin
          pdelay_cfg.shift <= REG_PD_FILTER_SHIFT_W
              '(merge(32'(pdelay_cfg.shift), REG_PD_FILTER_WMASK, wdata, wmask));
        end
        REG_PD_LOST_LIMIT[7:0]: begin
          pdelay_cfg.lost_limit <= REG_PD_LOST_LIMIT_LIMIT_W
              '(merge(32'(pdelay_cfg.lost_limit), REG_PD_LOST_LIMIT_WMASK, wdata, wmask));
        end
        default: ;
      endcase
    end
  end

  // LINK DELAY SELECTION
  // Registered, so the rewriters see one stable value per cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_used <= '0;
    end else begin
      for (int p = 0; p < NUM_GMII; p++) begin
        link_used[p] <= (pdelay_cfg.link_override[p] || !pdelay_sts.valid[p]) ? link_reg[p] :
            pdelay_sts.port[p].delay;
      end
    end
  end

endmodule
