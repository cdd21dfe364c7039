// APB4 slave with the global, time and port registers and the interrupt.
module rsp_csr_apb
  import rsp_pkg::*;
  import rsp_reg_pkg::*;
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
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // SHADOW SETS AND COMMIT
    output logic               shadow_we,
    output port_t              shadow_port,
    output shadow_reg_e        shadow_sel,
    output logic        [31:0] shadow_wdata,
    output logic        [31:0] shadow_wmask,
    output logic               commit_we,
    output port_mask_t         commit_mask,

    input cfg_port_t                               set           [NUM_PORTS][2],
    input logic                                    idx           [NUM_PORTS],
    input cfg_port_t                               shadow        [NUM_PORTS],
    input port_mask_t                              pending,
    input port_mask_t                              retiring,
    input logic       [NUM_PAIRS-1:0][EPOCH_W-1:0] epoch,
    input logic       [NUM_PAIRS-1:0]              round,
    input logic                                    commit_done,
    input logic                                    sweep_finished,

    // COUNTERS
    output logic                  counter_req,
    output port_t                 counter_port,
    output logic  [          4:0] counter_index,
    input  logic                  counter_valid,
    input  logic  [COUNTER_W-1:0] counter_data,
    input  logic                  counter_wrap,

    // GLOBAL SETTINGS
    output cfg_glb_t       glb,
    output cfg_time_port_t tport[NUM_GMII],

    // TIME BASE
    input  logic      init_done,
    input  res_t      time_res,
    input  ptp_time_t time_ptp,
    input  time_sts_t time_sts,
    output time_ctl_t time_ctl,

    // STATUS
    input logic                table_evict,
    input logic [NUM_GMII-1:0] rx_in_reset,
    input logic [NUM_GMII-1:0] tx_in_reset,
    input logic [NUM_GMII-1:0] pd_valid,

    // XGMII OF PORT 4
    input logic         xg_idle,
    input xmac_status_t xg_status,
    input xmac_evt_t    xg_evt,

    // PTP UNIT REGISTERS
    output logic        ptp_we,
    input  logic        ptp_hit,
    input  logic [31:0] ptp_rdata,

    // PROXY NODE TABLE
    rsp_proxy_if.csr proxy,

    // SUPERVISION
    output sup_cfg_t                sup_cfg,
    output logic     [NUM_GMII-1:0] sup_to_host,
    input  sup_evt_t                sup_evt,

    output logic irq
);

  localparam int IrqW = 6;

  typedef enum logic [3:0] {
    AREA_NONE,
    AREA_GLB,
    AREA_TIME,
    AREA_PORT,
    AREA_CNT,
    AREA_PTP,
    AREA_PROXY,
    AREA_SUP,
    AREA_XG
  } area_e;

  // REQUEST
  logic                 setup;
  logic                 access_done;
  logic      [    31:0] wmask;
  area_e                area;
  logic      [     7:0] offset;
  port_t                port;
  logic      [     4:0] cnt_index;
  logic                 hit;
  logic                 refused;
  logic      [    31:0] rdata;
  logic                 proxy_hit;
  logic      [    31:0] proxy_rdata;
  logic                 sup_hit;
  logic      [    31:0] sup_rdata;
  logic                 xg_hit;
  logic      [    31:0] xg_rdata;
  logic                 xg_refused;
  logic                 xg_attach_we;
  logic                 xg_attach_next;
  logic                 xg_link_fault;

  // STATE
  logic                 ready_q;
  logic                 error_q;
  logic      [    31:0] rdata_q;
  logic                 counter_wait_q;
  logic      [    31:0] evict_count;
  logic      [IrqW-1:0] irq_status;
  logic      [IrqW-1:0] irq_mask;
  logic                 init_done_q;
  logic                 slewing_q;
  logic                 snap_q;
  res_t                 snap_res;
  ptp_time_t            snap_ptp;
  cfg_port_t            active         [NUM_PORTS];

  assign setup       = psel && !penable && !ready_q && !counter_wait_q;
  assign access_done = psel && penable && ready_q;
  assign wmask       = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      active[p] = set[p][idx[p]];
    end
  end

  // SELECTED PORT
  // The per-port arrays are widened to eight entries, the last reading as
  // zero, so port number 7 reads no entry past the end.
  localparam int PortSlots = 2 ** PORT_W;

  cfg_port_t                      shadow_pad      [PortSlots];
  cfg_port_t                      active_pad      [PortSlots];
  logic           [PortSlots-1:0] idx_pad;
  logic           [PortSlots-1:0] pending_pad;
  cfg_time_port_t                 tport_pad       [PortSlots];
  logic           [PortSlots-1:0] rx_in_reset_pad;
  logic           [PortSlots-1:0] tx_in_reset_pad;
  logic           [PortSlots-1:0] pd_valid_pad;
  cfg_port_t                      shadow_at;
  cfg_port_t                      active_at;
  logic                           idx_at;
  logic                           pending_at;
  cfg_time_port_t                 tport_at;
  logic                           rx_in_reset_at;
  logic                           tx_in_reset_at;
  logic                           pd_valid_at;

  always_comb begin
    idx_pad         = '0;
    pending_pad     = PortSlots'(pending);
    rx_in_reset_pad = PortSlots'(rx_in_reset);
    tx_in_reset_pad = PortSlots'(tx_in_reset);
    pd_valid_pad    = PortSlots'(pd_valid);
    for (int p = 0; p < PortSlots; p++) begin
      shadow_pad[p] = '0;
      active_pad[p] = '0;
      tport_pad[p]  = '0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      shadow_pad[p] = shadow[p];
      active_pad[p] = active[p];
      idx_pad[p]    = idx[p];
    end
    for (int p = 0; p < NUM_GMII; p++) begin
      tport_pad[p] = tport[p];
    end
  end

  assign shadow_at      = shadow_pad[port];
  assign active_at      = active_pad[port];
  assign idx_at         = idx_pad[port];
  assign pending_at     = pending_pad[port];
  assign tport_at       = tport_pad[port];
  assign rx_in_reset_at = rx_in_reset_pad[port];
  assign tx_in_reset_at = tx_in_reset_pad[port];
  assign pd_valid_at    = pd_valid_pad[port];

  // DECODE
  always_comb begin
    area      = AREA_NONE;
    offset    = paddr[7:0];
    port      = '0;
    cnt_index = '0;
    if (paddr[1:0] == 2'b00) begin
      if (paddr[15:8] == BLK_GLB_BASE[15:8]) begin
        area = AREA_GLB;
      end else if (paddr[15:8] == BLK_TIME_BASE[15:8]) begin
        area = AREA_TIME;
      end else if (paddr[15:8] == BLK_XG_BASE[15:8]) begin
        area = AREA_XG;
      end else if (paddr[15:12] == BLK_PORT_BASE[15:12] && paddr[11:9] == '0 &&
                   paddr[8:6] != 3'd7) begin
        area   = AREA_PORT;
        port   = paddr[8:6];
        offset = {2'b00, paddr[5:0]};
      end else if (paddr[15:12] == BLK_CNT_BASE[15:12] && paddr[11:10] == '0 &&
                   paddr[9:7] != 3'd7 && paddr[6:2] < 5'(NUM_COUNTERS)) begin
        area      = AREA_CNT;
        port      = paddr[9:7];
        cnt_index = paddr[6:2];
      end else if (paddr[15:12] == BLK_PTP_BASE[15:12]) begin
        area = AREA_PTP;
      end else if (paddr[15:8] == BLK_PROXY_BASE[15:8]) begin
        area = AREA_PROXY;
      end else if (paddr[15:8] == BLK_SUP_BASE[15:8]) begin
        area = AREA_SUP;
      end
    end
  end

  // READ MUX
  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    unique case (area)
      AREA_GLB: begin
        unique case (offset)
          REG_ID[7:0]: rdata = REG_ID_RESET;
          REG_VERSION[7:0]: rdata = REG_VERSION_RESET;
          REG_STATUS[7:0]: begin
            rdata[REG_STATUS_INIT_DONE_LSB] = init_done;
            rdata[REG_STATUS_COMMIT_PENDING_LSB] = |pending;
            rdata[REG_STATUS_SWEEP_BUSY_LSB] = |round;
            rdata[REG_STATUS_RETIRING_LSB+:REG_STATUS_RETIRING_W] = retiring;
          end
          REG_IRQ_STATUS[7:0]: rdata[IrqW-1:0] = irq_status;
          REG_IRQ_MASK[7:0]: rdata[IrqW-1:0] = irq_mask;
          REG_COMMIT[7:0]: rdata[REG_COMMIT_PORTS_W-1:0] = pending;
          REG_DOMAIN[7:0]: begin
            rdata[REG_DOMAIN_EPOCH0_LSB+:EPOCH_W] = epoch[0];
            rdata[REG_DOMAIN_EPOCH1_LSB+:EPOCH_W] = epoch[1];
            rdata[REG_DOMAIN_ROUND0_LSB] = round[0];
            rdata[REG_DOMAIN_ROUND1_LSB] = round[1];
          end
          REG_FORGET_TIME[7:0]: rdata[AGE_W-1:0] = glb.forget_time;
          REG_HOST_QUOTA[7:0]: rdata[CELL_W:0] = glb.host_quota;
          REG_IL0_QUOTA[7:0]: rdata[CELL_W:0] = glb.il0_quota;
          REG_IL1_QUOTA[7:0]: rdata[CELL_W:0] = glb.il1_quota;
          REG_GEN_RESERVE[7:0]: rdata[7:0] = glb.gen_reserve;
          REG_RING_LIMIT[7:0]: rdata[QDEPTH_W-1:0] = glb.ring_limit;
          REG_LOCAL_LIMIT[7:0]: rdata[QDEPTH_W-1:0] = glb.local_limit;
          REG_HOLD_TIME[7:0]: rdata[HOLD_TIME_W-1:0] = glb.hold_time;
          REG_TABLE_EVICT[7:0]: rdata = evict_count;
          default: hit = 1'b0;
        endcase
      end
      AREA_TIME: begin
        unique case (offset)
          REG_TIME_STATUS[7:0]: begin
            rdata[REG_TIME_STATUS_SLEWING_LSB]  = time_sts.slewing;
            rdata[REG_TIME_STATUS_ACQUIRED_LSB] = time_sts.acquired;
          end
          REG_TIME_SNAP[7:0], REG_TIME_SET[7:0], REG_TIME_SLEW[7:0]: rdata = '0;
          REG_SET_SEC_HI[7:0]: rdata[15:0] = time_ctl.set_time.sec[47:32];
          REG_SET_SEC_LO[7:0]: rdata = time_ctl.set_time.sec[31:0];
          REG_SET_NS[7:0]: rdata = time_ctl.set_time.ns;
          REG_FREQ_ADJ[7:0]: rdata = time_ctl.freq_adj;
          REG_SLEW_OFFSET[7:0]: rdata = time_ctl.slew_offset;
          REG_SLEW_RATE[7:0]: rdata[15:0] = time_ctl.slew_rate;
          REG_SAMPLE_PERIOD[7:0]: rdata = time_ctl.sample_period;
          REG_PULSE_WIDTH[7:0]: rdata = time_ctl.pulse_width;
          REG_SNAP_RES_HI[7:0]: rdata = snap_res[63:32];
          REG_SNAP_RES_LO[7:0]: rdata = snap_res[31:0];
          REG_SNAP_SEC_HI[7:0]: rdata[15:0] = snap_ptp.sec[47:32];
          REG_SNAP_SEC_LO[7:0]: rdata = snap_ptp.sec[31:0];
          REG_SNAP_NS[7:0]: rdata = snap_ptp.ns;
          default: hit = 1'b0;
        endcase
      end
      AREA_PORT: begin
        unique case (offset)
          REG_PORT_CTRL[7:0]: rdata = ctrl_word(shadow_at);
          REG_NODE_ADDR_HI[7:0]: rdata = {16'h0, shadow_at.node_addr[47:32]};
          REG_NODE_ADDR_LO[7:0]: rdata = shadow_at.node_addr[31:0];
          REG_ACTIVE_CTRL[7:0]: begin
            rdata = ctrl_word(active_at);
            rdata[REG_ACTIVE_CTRL_EPOCH_LSB+:EPOCH_W] = active_at.epoch;
            rdata[REG_ACTIVE_CTRL_SET_INDEX_LSB] = idx_at;
          end
          REG_ACTIVE_ADDR_HI[7:0]: rdata = {16'h0, active_at.node_addr[47:32]};
          REG_ACTIVE_ADDR_LO[7:0]: rdata = active_at.node_addr[31:0];
          REG_RX_LATENCY[7:0]: begin
            hit = port < PORT_W'(NUM_GMII);
            if (hit) rdata = tport_at.rx_latency;
          end
          REG_TX_LATENCY[7:0]: begin
            hit = port < PORT_W'(NUM_GMII);
            if (hit) rdata = tport_at.tx_latency;
          end
          REG_LINK_DELAY[7:0]: begin
            hit = port < PORT_W'(NUM_GMII);
            if (hit) rdata = tport_at.link_delay;
          end
          REG_PORT_STATUS[7:0]: begin
            hit = port < PORT_W'(NUM_GMII);
            if (hit) begin
              rdata[REG_PORT_STATUS_RX_RESET_LSB] = rx_in_reset_at;
              rdata[REG_PORT_STATUS_TX_RESET_LSB] = tx_in_reset_at;
              rdata[REG_PORT_STATUS_LINK_DELAY_VALID_LSB] = pd_valid_at;
            end
          end
          default: hit = 1'b0;
        endcase
      end
      AREA_CNT: hit = 1'b1;
      AREA_PTP: begin
        hit   = ptp_hit;
        rdata = ptp_rdata;
      end
      AREA_PROXY: begin
        hit   = proxy_hit;
        rdata = proxy_rdata;
      end
      AREA_SUP: begin
        hit   = sup_hit;
        rdata = sup_rdata;
      end
      AREA_XG: begin
        hit   = xg_hit;
        rdata = xg_rdata;
      end
      default:  hit = 1'b0;
    endcase
  end

  // A shadow write to a port with a pending commit is refused, and so is an attachment change
  // while port 4 is in service.
  assign refused = (pwrite && area == AREA_PORT && pending_at &&
      (offset == REG_PORT_CTRL[7:0] || offset == REG_NODE_ADDR_HI[7:0] ||
       offset == REG_NODE_ADDR_LO[7:0])) || xg_refused;

  // RESPONSE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q        <= 1'b0;
      error_q        <= 1'b0;
      counter_wait_q <= 1'b0;
    end else if (access_done) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
    end else if (counter_wait_q) begin
      if (counter_valid) begin
        ready_q        <= 1'b1;
        counter_wait_q <= 1'b0;
      end
    end else if (setup) begin
      if (hit && !refused && area == AREA_CNT && !pwrite) begin
        counter_wait_q <= 1'b1;
      end else begin
        ready_q <= 1'b1;
        error_q <= !hit || refused;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (counter_wait_q && counter_valid) begin
      rdata_q <= counter_data;
    end else if (setup) begin
      rdata_q <= (pwrite || !hit) ? '0 : rdata;
    end
  end

  assign pready = ready_q;
  assign prdata = rdata_q;
  assign pslverr = ready_q && error_q;

  assign counter_req = setup && area == AREA_CNT && !pwrite;
  assign counter_port = port;
  assign counter_index = cnt_index;

  // WRITES TO OTHER UNITS
  logic write;
  assign write = setup && pwrite && hit && !refused;

  assign shadow_we    = write && area == AREA_PORT && offset inside {REG_PORT_CTRL[7:0],
                                                                    REG_NODE_ADDR_HI[7:0],
                                                                    REG_NODE_ADDR_LO[7:0]};
  assign shadow_port = port;
  assign shadow_wdata = pwdata;
  assign shadow_wmask = wmask;
  always_comb begin
    unique case (offset)
      REG_NODE_ADDR_HI[7:0]: shadow_sel = SHADOW_ADDR_HI;
      REG_NODE_ADDR_LO[7:0]: shadow_sel = SHADOW_ADDR_LO;
      default: shadow_sel = SHADOW_CTRL;
    endcase
  end

  assign commit_we   = write && area == AREA_GLB && offset == REG_COMMIT[7:0];
  assign ptp_we      = write && area == AREA_PTP;
  assign commit_mask = pwdata[NUM_PORTS-1:0] & wmask[NUM_PORTS-1:0];

  // GLOBAL REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      glb.forget_time <= REG_FORGET_TIME_RESET[AGE_W-1:0];
      glb.host_quota  <= REG_HOST_QUOTA_RESET[CELL_W:0];
      glb.il0_quota   <= REG_IL0_QUOTA_RESET[CELL_W:0];
      glb.il1_quota   <= REG_IL1_QUOTA_RESET[CELL_W:0];
      glb.xgmii_attach <= REG_XG_CTRL_RESET[REG_XG_CTRL_ATTACH_LSB];
      glb.gen_reserve <= REG_GEN_RESERVE_RESET[7:0];
      glb.ring_limit  <= REG_RING_LIMIT_RESET[QDEPTH_W-1:0];
      glb.local_limit <= REG_LOCAL_LIMIT_RESET[QDEPTH_W-1:0];
      glb.hold_time   <= REG_HOLD_TIME_RESET[HOLD_TIME_W-1:0];
      irq_mask        <= REG_IRQ_MASK_RESET[IrqW-1:0];
    end else if (xg_attach_we) begin
      glb.xgmii_attach <= xg_attach_next;
    end else if (write && area == AREA_GLB) begin
      unique case (offset)
        REG_FORGET_TIME[7:0]: begin
          glb.forget_time <=
              AGE_W'(merge(32'(glb.forget_time), REG_FORGET_TIME_WMASK, pwdata, wmask));
        end
        REG_HOST_QUOTA[7:0]: begin
          glb.host_quota <=
              (CELL_W + 1)'(merge(32'(glb.host_quota), REG_HOST_QUOTA_WMASK, pwdata, wmask));
        end
        REG_IL0_QUOTA[7:0]: begin
          glb.il0_quota <=
              (CELL_W + 1)'(merge(32'(glb.il0_quota), REG_IL0_QUOTA_WMASK, pwdata, wmask));
        end
        REG_IL1_QUOTA[7:0]: begin
          glb.il1_quota <=
              (CELL_W + 1)'(merge(32'(glb.il1_quota), REG_IL1_QUOTA_WMASK, pwdata, wmask));
        end
        REG_GEN_RESERVE[7:0]: begin
          glb.gen_reserve <= 8'(merge(32'(glb.gen_reserve), REG_GEN_RESERVE_WMASK, pwdata, wmask));
        end
        REG_RING_LIMIT[7:0]: begin
          glb.ring_limit <=
              QDEPTH_W'(merge(32'(glb.ring_limit), REG_RING_LIMIT_WMASK, pwdata, wmask));
        end
        REG_LOCAL_LIMIT[7:0]: begin
          glb.local_limit <=
              QDEPTH_W'(merge(32'(glb.local_limit), REG_LOCAL_LIMIT_WMASK, pwdata, wmask));
        end
        REG_HOLD_TIME[7:0]: begin
          glb.hold_time <=
              HOLD_TIME_W'(merge(32'(glb.hold_time), REG_HOLD_TIME_WMASK, pwdata, wmask));
        end
        REG_IRQ_MASK[7:0]: begin
          irq_mask <= IrqW'(merge(32'(irq_mask), REG_IRQ_MASK_WMASK, pwdata, wmask));
        end
        default: ;
      endcase
    end
  end

  // TIME REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_ctl.set_time      <= '0;
      time_ctl.freq_adj      <= REG_FREQ_ADJ_RESET;
      time_ctl.slew_offset   <= REG_SLEW_OFFSET_RESET;
      time_ctl.slew_rate     <= REG_SLEW_RATE_RESET[15:0];
      time_ctl.sample_period <= REG_SAMPLE_PERIOD_RESET;
      time_ctl.pulse_width   <= REG_PULSE_WIDTH_RESET;
    end else if (write && area == AREA_TIME) begin
      unique case (offset)
        REG_SET_SEC_HI[7:0]: begin
          time_ctl.set_time.sec[47:32] <=
              16'(merge(32'(time_ctl.set_time.sec[47:32]), REG_SET_SEC_HI_WMASK, pwdata, wmask));
        end
        REG_SET_SEC_LO[7:0]: begin
          time_ctl.set_time.sec[31:0] <=
              merge(time_ctl.set_time.sec[31:0], REG_SET_SEC_LO_WMASK, pwdata, wmask);
        end
        REG_SET_NS[7:0]: begin
          time_ctl.set_time.ns <= merge(time_ctl.set_time.ns, REG_SET_NS_WMASK, pwdata, wmask);
        end
        REG_FREQ_ADJ[7:0]: begin
          time_ctl.freq_adj <= merge(time_ctl.freq_adj, REG_FREQ_ADJ_WMASK, pwdata, wmask);
        end
        REG_SLEW_OFFSET[7:0]: begin
          time_ctl.slew_offset <= merge(time_ctl.slew_offset, REG_SLEW_OFFSET_WMASK, pwdata, wmask);
        end
        REG_SLEW_RATE[7:0]: begin
          time_ctl.slew_rate <=
              16'(merge(32'(time_ctl.slew_rate), REG_SLEW_RATE_WMASK, pwdata, wmask));
        end
        REG_SAMPLE_PERIOD[7:0]: begin
          time_ctl.sample_period <=
              merge(time_ctl.sample_period, REG_SAMPLE_PERIOD_WMASK, pwdata, wmask);
        end
        REG_PULSE_WIDTH[7:0]: begin
          time_ctl.pulse_width <= merge(time_ctl.pulse_width, REG_PULSE_WIDTH_WMASK, pwdata, wmask);
        end
        default: ;
      endcase
    end
  end

  // TIME STROBES AND SNAPSHOT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_ctl.set  <= 1'b0;
      time_ctl.slew <= 1'b0;
      snap_q        <= 1'b0;
    end else begin
      time_ctl.set  <= write && area == AREA_TIME && offset == REG_TIME_SET[7:0] &&
          pwdata[REG_TIME_SET_SET_LSB] && pstrb[0];
      time_ctl.slew <= write && area == AREA_TIME && offset == REG_TIME_SLEW[7:0] &&
          pwdata[REG_TIME_SLEW_SLEW_LSB] && pstrb[0];
      snap_q        <= write && area == AREA_TIME && offset == REG_TIME_SNAP[7:0] &&
          pwdata[REG_TIME_SNAP_SNAP_LSB] && pstrb[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_res <= '0;
      snap_ptp <= '0;
    end else if (snap_q) begin
      snap_res <= time_res;
      snap_ptp <= time_ptp;
    end
  end

  // PORT TIME CORRECTIONS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_GMII; p++) begin
        tport[p] <= '0;
      end
    end else if (write && area == AREA_PORT && port < PORT_W'(NUM_GMII)) begin
      unique case (offset)
        REG_RX_LATENCY[7:0]: begin
          tport[port].rx_latency <= merge(tport_at.rx_latency, REG_RX_LATENCY_WMASK, pwdata, wmask);
        end
        REG_TX_LATENCY[7:0]: begin
          tport[port].tx_latency <= merge(tport_at.tx_latency, REG_TX_LATENCY_WMASK, pwdata, wmask);
        end
        REG_LINK_DELAY[7:0]: begin
          tport[port].link_delay <= merge(tport_at.link_delay, REG_LINK_DELAY_WMASK, pwdata, wmask);
        end
        default: ;
      endcase
    end
  end

  // PROXY NODE TABLE
  rsp_csr_proxy u_proxy (
      .clk   (clk),
      .rst_n (rst_n),
      .offset(offset),
      .write (write && area == AREA_PROXY),
      .wdata (pwdata),
      .wmask (wmask),
      .hit   (proxy_hit),
      .rdata (proxy_rdata),
      .proxy (proxy)
  );

  // SUPERVISION
  rsp_csr_sup u_sup (
      .clk    (clk),
      .rst_n  (rst_n),
      .offset (offset),
      .write  (write && area == AREA_SUP),
      .wdata  (pwdata),
      .wmask  (wmask),
      .hit    (sup_hit),
      .rdata  (sup_rdata),
      .sup_cfg(sup_cfg),
      .to_host(sup_to_host),
      .sup_evt(sup_evt)
  );

  // XGMII OF PORT 4
  rsp_csr_xg u_xg (
      .clk         (clk),
      .rst_n       (rst_n),
      .offset      (offset),
      .request     (setup && pwrite && area == AREA_XG),
      .write       (write && area == AREA_XG),
      .wdata       (pwdata),
      .wmask       (wmask),
      .hit         (xg_hit),
      .rdata       (xg_rdata),
      .refused     (xg_refused),
      .attach_we   (xg_attach_we),
      .attach_next (xg_attach_next),
      .attach      (glb.xgmii_attach),
      .port_enabled(active[XGMII_PORT].enable),
      .port_pending(pending[XGMII_PORT]),
      .idle        (xg_idle),
      .status      (xg_status),
      .xevt        (xg_evt),
      .link_fault  (xg_link_fault)
  );

  // TABLE EVICTIONS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evict_count <= '0;
    end else if (table_evict) begin
      evict_count <= evict_count + 1'b1;
    end
  end

  // INTERRUPTS
  logic [IrqW-1:0] irq_events;
  logic [IrqW-1:0] irq_clear;

  always_comb begin
    irq_events = '0;
    irq_events[REG_IRQ_STATUS_INIT_DONE_LSB] = init_done && !init_done_q;
    irq_events[REG_IRQ_STATUS_COMMIT_DONE_LSB] = commit_done;
    irq_events[REG_IRQ_STATUS_SWEEP_DONE_LSB] = sweep_finished;
    irq_events[REG_IRQ_STATUS_COUNTER_WRAP_LSB] = counter_wrap;
    irq_events[REG_IRQ_STATUS_SLEW_DONE_LSB] = slewing_q && !time_sts.slewing;
    irq_events[REG_IRQ_STATUS_LINK_FAULT_LSB] = xg_link_fault;
    irq_clear = '0;
    if (write && area == AREA_GLB && offset == REG_IRQ_STATUS[7:0]) begin
      irq_clear = IrqW'(pwdata & wmask & REG_IRQ_STATUS_WMASK);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status  <= '0;
      init_done_q <= 1'b0;
      slewing_q   <= 1'b0;
      irq         <= 1'b0;
    end else begin
      irq_status  <= (irq_status & ~irq_clear) | irq_events;
      init_done_q <= init_done;
      slewing_q   <= time_sts.slewing;
      irq         <= |(irq_status & irq_mask);
    end
  end

endmodule
