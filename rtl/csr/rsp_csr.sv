// Register block: APB registers, configuration sets with commit, counters.
module rsp_csr
  import rsp_pkg::*;
  import rsp_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [15:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // CONFIGURATION
          rsp_cfg_if.csr                      cfg,
    input logic          [NUM_PORTS-1:0]      busy,
    input logic          [NUM_PORTS-1:0][1:0] inflight,
    input logic                               init_done,

    // TIME BASE
           rsp_time_if.snk time_i,
    input  time_sts_t      time_sts,
    output time_ctl_t      time_ctl,

    // DUPLICATE TABLE SWEEP
    output logic [NUM_PAIRS-1:0]              sweep_req,
    output logic [NUM_PAIRS-1:0][EPOCH_W-1:0] sweep_epoch,
    input  logic [NUM_PAIRS-1:0]              sweep_done,

    // EVENTS
    input mac_rx_evt_t [NUM_PORTS-1:0] mac_rx_evt,
    input mac_tx_evt_t [NUM_PORTS-1:0] mac_tx_evt,
    input fwd_evt_t    [NUM_PORTS-1:0] fwd_evt,
    input buf_evt_t    [NUM_PORTS-1:0] buf_evt,
    input que_evt_t    [NUM_PORTS-1:0] que_evt,
    input step_evt_t   [NUM_PORTS-1:0] step_evt,
    input logic                        table_evict,

    // PORT RESETS
    input logic [NUM_GMII-1:0] rx_in_reset,
    input logic [NUM_GMII-1:0] tx_in_reset,

    // XGMII OF PORT 4
    input logic         xg_idle,    // both MACs of port 4 hold no frame
    input xmac_status_t xg_status,
    input xmac_evt_t    xg_evt,

    // CLOCK UNITS
    output servo_cfg_t             servo_cfg,
    output logic                   servo_from_bmc,
    input  logic signed     [31:0] servo_offset,
    input  logic signed     [31:0] servo_freq,
    input  servo_evt_t             servo_evt,
    output bmc_cfg_t               bmc_cfg,
    input  ptp_port_state_e        bmc_state     [NUM_GMII],
    input  logic                   grandmaster,
    input  logic            [63:0] bmc_gm,
    input  bmc_evt_t               bmc_evt,
    output ptpgen_cfg_t            gen_cfg,
    input  ptpgen_evt_t            gen_evt,
    output logic            [63:0] clock_id,
    // PEER DELAY
    output pdelay_cfg_t pdelay_cfg,
    input  pdelay_sts_t pdelay_sts,
    // PROXY NODE TABLE
    rsp_proxy_if.csr proxy,

    // SUPERVISION
    output sup_cfg_t sup_cfg,
    input  sup_evt_t sup_evt,

    output logic irq
);

  logic                                        shadow_we;
  port_t                                       shadow_port;
  shadow_reg_e                                 shadow_sel;
  logic           [         31:0]              shadow_wdata;
  logic           [         31:0]              shadow_wmask;
  logic                                        commit_we;
  port_mask_t                                  commit_mask;
  cfg_port_t                                   set            [NUM_PORTS] [2];
  logic                                        idx            [NUM_PORTS];
  cfg_port_t                                   shadow         [NUM_PORTS];
  port_mask_t                                  pending;
  port_mask_t                                  retiring;
  logic           [NUM_PAIRS-1:0][EPOCH_W-1:0] epoch;
  logic           [NUM_PAIRS-1:0]              round;
  logic                                        commit_done;
  logic                                        sweep_finished;
  logic                                        counter_req;
  port_t                                       counter_port;
  logic           [          4:0]              counter_index;
  logic                                        counter_valid;
  logic           [COUNTER_W-1:0]              counter_data;
  logic                                        counter_wrap;
  cfg_glb_t                                    glb;
  cfg_time_port_t                              tport          [ NUM_GMII];
  logic                                        ptp_we;
  logic                                        ptp_hit;
  logic           [         31:0]              ptp_rdata;
  logic           [ NUM_GMII-1:0][       31:0] link_reg;
  logic           [ NUM_GMII-1:0][       31:0] link_used;
  logic                                        pdelay_hit;
  logic           [         31:0]              pdelay_rdata;
  logic                                        clock_hit;
  logic           [         31:0]              clock_rdata;

  /* verilator lint_off UNUSEDSIGNAL */  // pprot is accepted and ignored
  logic           [          2:0]              pprot_unused;
  assign pprot_unused = pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // REGISTERS
  rsp_csr_apb u_apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .shadow_we     (shadow_we),
      .shadow_port   (shadow_port),
      .shadow_sel    (shadow_sel),
      .shadow_wdata  (shadow_wdata),
      .shadow_wmask  (shadow_wmask),
      .commit_we     (commit_we),
      .commit_mask   (commit_mask),
      .set           (set),
      .idx           (idx),
      .shadow        (shadow),
      .pending       (pending),
      .retiring      (retiring),
      .epoch         (epoch),
      .round         (round),
      .commit_done   (commit_done),
      .sweep_finished(sweep_finished),
      .counter_req   (counter_req),
      .counter_port  (counter_port),
      .counter_index (counter_index),
      .counter_valid (counter_valid),
      .counter_data  (counter_data),
      .counter_wrap  (counter_wrap),
      .glb           (glb),
      .tport         (tport),
      .init_done     (init_done),
      .time_res      (time_i.res),
      .time_ptp      (time_i.ptp),
      .time_sts      (time_sts),
      .time_ctl      (time_ctl),
      .table_evict   (table_evict),
      .rx_in_reset   (rx_in_reset),
      .tx_in_reset   (tx_in_reset),
      .pd_valid      (pdelay_sts.valid),
      .xg_idle       (xg_idle),
      .xg_status     (xg_status),
      .xg_evt        (xg_evt),
      .ptp_we        (ptp_we),
      .ptp_hit       (ptp_hit),
      .ptp_rdata     (ptp_rdata),
      .proxy         (proxy),
      .sup_cfg       (sup_cfg),
      .sup_to_host   (cfg.sup_to_host),
      .sup_evt       (sup_evt),
      .irq           (irq)
  );

  // PTP UNIT REGISTERS
  for (genvar p = 0; p < NUM_GMII; p++) begin : g_link
    assign link_reg[p] = tport[p].link_delay;
  end

  rsp_csr_ptp u_ptp (
      .clk       (clk),
      .rst_n     (rst_n),
      .addr      (paddr),
      .we        (ptp_we),
      .wdata     (pwdata),
      .wmask     ({{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}}),
      .hit       (pdelay_hit),
      .rdata     (pdelay_rdata),
      .pdelay_cfg(pdelay_cfg),
      .pdelay_sts(pdelay_sts),
      .link_reg  (link_reg),
      .link_used (link_used)
  );

  rsp_csr_clock u_clock (
      .clk           (clk),
      .rst_n         (rst_n),
      .addr          (paddr),
      .we            (ptp_we),
      .wdata         (pwdata),
      .wmask         ({{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}}),
      .hit           (clock_hit),
      .rdata         (clock_rdata),
      .servo_cfg     (servo_cfg),
      .servo_from_bmc(servo_from_bmc),
      .servo_offset  (servo_offset),
      .servo_freq    (servo_freq),
      .servo_evt     (servo_evt),
      .bmc_cfg       (bmc_cfg),
      .bmc_state     (bmc_state),
      .grandmaster   (grandmaster),
      .bmc_gm        (bmc_gm),
      .bmc_evt       (bmc_evt),
      .gen_cfg       (gen_cfg),
      .gen_evt       (gen_evt),
      .clock_id      (clock_id)
  );

  // Each block answers only its own addresses, with zero read data elsewhere.
  assign ptp_hit   = pdelay_hit || clock_hit;
  assign ptp_rdata = pdelay_rdata | clock_rdata;

  // COMMIT
  rsp_csr_commit u_commit (
      .clk           (clk),
      .rst_n         (rst_n),
      .shadow_we     (shadow_we),
      .shadow_port   (shadow_port),
      .shadow_sel    (shadow_sel),
      .shadow_wdata  (shadow_wdata),
      .shadow_wmask  (shadow_wmask),
      .commit_we     (commit_we),
      .commit_mask   (commit_mask),
      .busy          (busy),
      .inflight      (inflight),
      .sweep_req     (sweep_req),
      .sweep_epoch   (sweep_epoch),
      .sweep_done    (sweep_done),
      .set           (set),
      .idx           (idx),
      .shadow        (shadow),
      .pending       (pending),
      .retiring      (retiring),
      .epoch         (epoch),
      .round         (round),
      .commit_done   (commit_done),
      .sweep_finished(sweep_finished)
  );

  // COUNTERS
  rsp_csr_counters u_counters (
      .clk       (clk),
      .rst_n     (rst_n),
      .mac_rx_evt(mac_rx_evt),
      .mac_tx_evt(mac_tx_evt),
      .fwd_evt   (fwd_evt),
      .buf_evt   (buf_evt),
      .que_evt   (que_evt),
      .step_evt  (step_evt),
      .read_req  (counter_req),
      .read_port (counter_port),
      .read_index(counter_index),
      .read_valid(counter_valid),
      .read_data (counter_data),
      .wrap      (counter_wrap)
  );

  // CONFIGURATION OUT
  assign cfg.set = set;
  assign cfg.idx = idx;
  assign cfg.glb = glb;
  // The rewriters add the link delay chosen by the PTP registers.
  for (genvar p = 0; p < NUM_GMII; p++) begin : g_tport
    assign cfg.tport[p].rx_latency = tport[p].rx_latency;
    assign cfg.tport[p].tx_latency = tport[p].tx_latency;
    assign cfg.tport[p].link_delay = link_used[p];
  end

endmodule
