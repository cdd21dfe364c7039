// Registers of the servo, the best-master unit, the PTP generator and the clock identity.
module rsp_csr_clock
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

    // SERVO
    output servo_cfg_t         servo_cfg,
    output logic               servo_from_bmc,
    input  logic signed [31:0] servo_offset,
    input  logic signed [31:0] servo_freq,
    input  servo_evt_t         servo_evt,

    // BEST MASTER
    output bmc_cfg_t               bmc_cfg,
    input  ptp_port_state_e        bmc_state  [NUM_GMII],
    input  logic                   grandmaster,
    input  logic            [63:0] bmc_gm,
    input  bmc_evt_t               bmc_evt,

    // GENERATOR
    output ptpgen_cfg_t gen_cfg,
    input  ptpgen_evt_t gen_evt,

    // CLOCK IDENTITY
    output logic [63:0] clock_id  // active pair, zero while the node address gives it
);

  localparam int CountW = 32;

  typedef enum logic [3:0] {
    CNT_SAMPLES,
    CNT_PAIRS,
    CNT_FU_LOST,
    CNT_LARGE,
    CNT_STEPS,
    CNT_BAD_ORIGIN,
    CNT_TAKEN,
    CNT_RATE_DROPS,
    CNT_CHANGES,
    CNT_GM_CHANGES,
    CNT_SYNC_SENT,
    CNT_ANNOUNCE_SENT,
    CNT_LATE,
    CNT_FOLLOW_UP_SENT,
    CNT_NUM
  } count_e;

  // DECODE
  logic       in_servo;
  logic       in_bmc;
  logic       in_gen;
  logic       in_clock;
  logic [7:0] offset;

  assign in_servo = addr[15:8] == BLK_SERVO_BASE[15:8];
  assign in_bmc   = addr[15:8] == BLK_BMC_BASE[15:8];
  assign in_gen   = addr[15:8] == BLK_GEN_BASE[15:8];
  assign in_clock = addr[15:8] == BLK_CLOCK_BASE[15:8];
  assign offset   = addr[7:0];

  // SETTINGS
  logic [31:0] servo_ctrl;
  logic [31:0] servo_gm_hi;
  logic [31:0] servo_gm_lo;
  logic [31:0] servo_window;
  logic [31:0] servo_kp;
  logic [31:0] servo_ki;
  logic [31:0] servo_phase_limit;
  logic [31:0] servo_freq_limit;
  logic [31:0] bmc_ctrl;
  logic [31:0] bmc_dataset;
  logic [31:0] bmc_variance;
  logic [31:0] bmc_tick;
  logic [31:0] bmc_qual;
  logic [31:0] bmc_timeout;
  logic [31:0] bmc_holdoff;
  logic [31:0] bmc_sweep;
  logic [31:0] bmc_bucket;
  logic [31:0] gen_ctrl;
  logic [31:0] gen_sync_period;
  logic [31:0] gen_announce_period;
  logic [31:0] gen_dst_hi;
  logic [31:0] gen_dst_lo;
  logic [31:0] gen_src_hi;
  logic [31:0] gen_src_lo;
  logic [31:0] gen_announce;
  logic [31:0] gen_time_source;
  logic [31:0] clock_shadow_hi;
  logic [31:0] clock_shadow_lo;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      servo_ctrl          <= REG_SERVO_CTRL_RESET;
      servo_gm_hi         <= REG_SERVO_GM_HI_RESET;
      servo_gm_lo         <= REG_SERVO_GM_LO_RESET;
      servo_window        <= REG_SERVO_WINDOW_RESET;
      servo_kp            <= REG_SERVO_KP_RESET;
      servo_ki            <= REG_SERVO_KI_RESET;
      servo_phase_limit   <= REG_SERVO_PHASE_LIMIT_RESET;
      servo_freq_limit    <= REG_SERVO_FREQ_LIMIT_RESET;
      bmc_ctrl            <= REG_BMC_CTRL_RESET;
      bmc_dataset         <= REG_BMC_DATASET_RESET;
      bmc_variance        <= REG_BMC_VARIANCE_RESET;
      bmc_tick            <= REG_BMC_TICK_RESET;
      bmc_qual            <= REG_BMC_QUAL_RESET;
      bmc_timeout         <= REG_BMC_TIMEOUT_RESET;
      bmc_holdoff         <= REG_BMC_HOLDOFF_RESET;
      bmc_sweep           <= REG_BMC_SWEEP_RESET;
      bmc_bucket          <= REG_BMC_BUCKET_RESET;
      gen_ctrl            <= REG_GEN_CTRL_RESET;
      gen_sync_period     <= REG_GEN_SYNC_PERIOD_RESET;
      gen_announce_period <= REG_GEN_ANNOUNCE_PERIOD_RESET;
      gen_dst_hi          <= REG_GEN_DST_MAC_HI_RESET;
      gen_dst_lo          <= REG_GEN_DST_MAC_LO_RESET;
      gen_src_hi          <= REG_GEN_SRC_MAC_HI_RESET;
      gen_src_lo          <= REG_GEN_SRC_MAC_LO_RESET;
      gen_announce        <= REG_GEN_ANNOUNCE_RESET;
      gen_time_source     <= REG_GEN_TIME_SOURCE_RESET;
      clock_shadow_hi     <= REG_CLOCK_ID_HI_RESET;
      clock_shadow_lo     <= REG_CLOCK_ID_LO_RESET;
    end else if (we && in_servo) begin
      unique case (offset)
        REG_SERVO_CTRL[7:0]: servo_ctrl <= merge(servo_ctrl, REG_SERVO_CTRL_WMASK, wdata, wmask);
        REG_SERVO_GM_HI[7:0]:
        servo_gm_hi <= merge(servo_gm_hi, REG_SERVO_GM_HI_WMASK, wdata, wmask);
        REG_SERVO_GM_LO[7:0]:
        servo_gm_lo <= merge(servo_gm_lo, REG_SERVO_GM_LO_WMASK, wdata, wmask);
        REG_SERVO_WINDOW[7:0]:
        servo_window <= merge(servo_window, REG_SERVO_WINDOW_WMASK, wdata, wmask);
        REG_SERVO_KP[7:0]: servo_kp <= merge(servo_kp, REG_SERVO_KP_WMASK, wdata, wmask);
        REG_SERVO_KI[7:0]: servo_ki <= merge(servo_ki, REG_SERVO_KI_WMASK, wdata, wmask);
        REG_SERVO_PHASE_LIMIT[7:0]: begin
          servo_phase_limit <= merge(servo_phase_limit, REG_SERVO_PHASE_LIMIT_WMASK, wdata, wmask);
        end
        REG_SERVO_FREQ_LIMIT[7:0]: begin
          servo_freq_limit <= merge(servo_freq_limit, REG_SERVO_FREQ_LIMIT_WMASK, wdata, wmask);
        end
        default: ;
      endcase
    end else if (we && in_bmc) begin
      unique case (offset)
        REG_BMC_CTRL[7:0]: bmc_ctrl <= merge(bmc_ctrl, REG_BMC_CTRL_WMASK, wdata, wmask);
        REG_BMC_DATASET[7:0]:
        bmc_dataset <= merge(bmc_dataset, REG_BMC_DATASET_WMASK, wdata, wmask);
        REG_BMC_VARIANCE[7:0]:
        bmc_variance <= merge(bmc_variance, REG_BMC_VARIANCE_WMASK, wdata, wmask);
        REG_BMC_TICK[7:0]: bmc_tick <= merge(bmc_tick, REG_BMC_TICK_WMASK, wdata, wmask);
        REG_BMC_QUAL[7:0]: bmc_qual <= merge(bmc_qual, REG_BMC_QUAL_WMASK, wdata, wmask);
        REG_BMC_TIMEOUT[7:0]:
        bmc_timeout <= merge(bmc_timeout, REG_BMC_TIMEOUT_WMASK, wdata, wmask);
        REG_BMC_HOLDOFF[7:0]:
        bmc_holdoff <= merge(bmc_holdoff, REG_BMC_HOLDOFF_WMASK, wdata, wmask);
        REG_BMC_SWEEP[7:0]: bmc_sweep <= merge(bmc_sweep, REG_BMC_SWEEP_WMASK, wdata, wmask);
        REG_BMC_BUCKET[7:0]: bmc_bucket <= merge(bmc_bucket, REG_BMC_BUCKET_WMASK, wdata, wmask);
        default: ;
      endcase
    end else if (we && in_gen) begin
      unique case (offset)
        REG_GEN_CTRL[7:0]: gen_ctrl <= merge(gen_ctrl, REG_GEN_CTRL_WMASK, wdata, wmask);
        REG_GEN_SYNC_PERIOD[7:0]: begin
          gen_sync_period <= merge(gen_sync_period, REG_GEN_SYNC_PERIOD_WMASK, wdata, wmask);
        end
        REG_GEN_ANNOUNCE_PERIOD[7:0]: begin
          gen_announce_period <=
              merge(gen_announce_period, REG_GEN_ANNOUNCE_PERIOD_WMASK, wdata, wmask);
        end
        REG_GEN_DST_MAC_HI[7:0]:
        gen_dst_hi <= merge(gen_dst_hi, REG_GEN_DST_MAC_HI_WMASK, wdata, wmask);
        REG_GEN_DST_MAC_LO[7:0]:
        gen_dst_lo <= merge(gen_dst_lo, REG_GEN_DST_MAC_LO_WMASK, wdata, wmask);
        REG_GEN_SRC_MAC_HI[7:0]:
        gen_src_hi <= merge(gen_src_hi, REG_GEN_SRC_MAC_HI_WMASK, wdata, wmask);
        REG_GEN_SRC_MAC_LO[7:0]:
        gen_src_lo <= merge(gen_src_lo, REG_GEN_SRC_MAC_LO_WMASK, wdata, wmask);
        REG_GEN_ANNOUNCE[7:0]:
        gen_announce <= merge(gen_announce, REG_GEN_ANNOUNCE_WMASK, wdata, wmask);
        REG_GEN_TIME_SOURCE[7:0]: begin
          gen_time_source <= merge(gen_time_source, REG_GEN_TIME_SOURCE_WMASK, wdata, wmask);
        end
        default: ;
      endcase
    end else if (we && in_clock) begin
      unique case (offset)
        REG_CLOCK_ID_HI[7:0]:
        clock_shadow_hi <= merge(clock_shadow_hi, REG_CLOCK_ID_HI_WMASK, wdata, wmask);
        REG_CLOCK_ID_LO[7:0]:
        clock_shadow_lo <= merge(clock_shadow_lo, REG_CLOCK_ID_LO_WMASK, wdata, wmask);
        default: ;
      endcase
    end
  end

  // CLOCK IDENTITY COMMIT
  logic clock_commit;

  assign clock_commit = we && in_clock && (offset == REG_CLOCK_COMMIT[7:0]) &&
      wdata[REG_CLOCK_COMMIT_COMMIT_LSB] && wmask[REG_CLOCK_COMMIT_COMMIT_LSB];

  always_ff @(posedge clk) begin
    if (!rst_n) clock_id <= {REG_ACTIVE_CLOCK_ID_HI_RESET, REG_ACTIVE_CLOCK_ID_LO_RESET};
    else if (clock_commit) clock_id <= {clock_shadow_hi, clock_shadow_lo};
  end

  // UNIT SETTINGS
  always_comb begin
    servo_cfg             = '0;
    servo_cfg.enable      = servo_ctrl[REG_SERVO_CTRL_ENABLE_LSB];
    servo_cfg.step        = servo_ctrl[REG_SERVO_CTRL_STEP_LSB];
    servo_cfg.any_gm      = servo_ctrl[REG_SERVO_CTRL_ANY_GM_LSB];
    servo_cfg.ports       = servo_ctrl[REG_SERVO_CTRL_PORTS_LSB+:NUM_GMII];
    servo_cfg.domain      = servo_ctrl[REG_SERVO_CTRL_DOMAIN_LSB+:8];
    servo_cfg.gm          = {servo_gm_hi, servo_gm_lo};
    servo_cfg.window      = servo_window[SERVO_WINDOW_W-1:0];
    servo_cfg.kp          = servo_kp[15:0];
    servo_cfg.ki          = servo_ki[REG_SERVO_KI_GAIN_LSB+:16];
    servo_cfg.ki_shift    = servo_ki[REG_SERVO_KI_SHIFT_LSB+:4];
    servo_cfg.phase_limit = servo_phase_limit[14:0];
    servo_cfg.freq_limit  = servo_freq_limit[30:0];
  end

  assign servo_from_bmc = servo_ctrl[REG_SERVO_CTRL_FROM_BMC_LSB];

  always_comb begin
    bmc_cfg                = '0;
    bmc_cfg.enable         = bmc_ctrl[REG_BMC_CTRL_ENABLE_LSB];
    bmc_cfg.slave_only     = bmc_ctrl[REG_BMC_CTRL_SLAVE_ONLY_LSB];
    bmc_cfg.ports          = bmc_ctrl[REG_BMC_CTRL_PORTS_LSB+:NUM_GMII];
    bmc_cfg.domain         = bmc_ctrl[REG_BMC_CTRL_DOMAIN_LSB+:8];
    bmc_cfg.priority1      = bmc_dataset[REG_BMC_DATASET_PRIORITY1_LSB+:8];
    bmc_cfg.clock_class    = bmc_dataset[REG_BMC_DATASET_CLOCK_CLASS_LSB+:8];
    bmc_cfg.clock_accuracy = bmc_dataset[REG_BMC_DATASET_CLOCK_ACCURACY_LSB+:8];
    bmc_cfg.priority2      = bmc_dataset[REG_BMC_DATASET_PRIORITY2_LSB+:8];
    bmc_cfg.variance       = bmc_variance[15:0];
    bmc_cfg.tick           = bmc_tick[BMC_TICK_W-1:0];
    bmc_cfg.qual_ticks     = bmc_qual[BMC_TICK_W-1:0];
    bmc_cfg.timeout_ticks  = bmc_timeout[BMC_TICK_W-1:0];
    bmc_cfg.holdoff_ticks  = bmc_holdoff[BMC_TICK_W-1:0];
    bmc_cfg.sweep          = bmc_sweep[7:0];
    bmc_cfg.bucket_size    = bmc_bucket[REG_BMC_BUCKET_SIZE_LSB+:8];
    bmc_cfg.bucket_ticks   = bmc_bucket[REG_BMC_BUCKET_TICKS_LSB+:BMC_TICK_W];
  end

  always_comb begin
    gen_cfg                       = '0;
    gen_cfg.enable                = gen_ctrl[REG_GEN_CTRL_ENABLE_LSB];
    gen_cfg.two_step              = gen_ctrl[REG_GEN_CTRL_TWO_STEP_LSB];
    gen_cfg.transport_specific    = gen_ctrl[REG_GEN_CTRL_TRANSPORT_LSB+:4];
    gen_cfg.sync_log_interval     = gen_ctrl[REG_GEN_CTRL_SYNC_LOG_LSB+:8];
    gen_cfg.announce_log_interval = gen_ctrl[REG_GEN_CTRL_ANNOUNCE_LOG_LSB+:8];
    gen_cfg.domain                = gen_ctrl[REG_GEN_CTRL_DOMAIN_LSB+:8];
    gen_cfg.sync_period           = gen_sync_period;
    gen_cfg.announce_period       = gen_announce_period;
    gen_cfg.dst_mac               = {gen_dst_hi[15:0], gen_dst_lo};
    gen_cfg.src_mac               = {gen_src_hi[15:0], gen_src_lo};
    gen_cfg.announce_flags        = gen_announce[REG_GEN_ANNOUNCE_FLAGS_LSB+:16];
    gen_cfg.utc_offset            = gen_announce[REG_GEN_ANNOUNCE_UTC_OFFSET_LSB+:16];
    gen_cfg.time_source           = gen_time_source[7:0];
    gen_cfg.priority1             = bmc_cfg.priority1;
    gen_cfg.clock_class           = bmc_cfg.clock_class;
    gen_cfg.clock_accuracy        = bmc_cfg.clock_accuracy;
    gen_cfg.variance              = bmc_cfg.variance;
    gen_cfg.priority2             = bmc_cfg.priority2;
  end

  // COUNTERS
  logic [CountW-1:0] count    [CNT_NUM];
  logic [       2:0] increment[CNT_NUM];

  always_comb begin
    increment[CNT_SAMPLES]        = 3'(servo_evt.sample);
    increment[CNT_PAIRS]          = 3'(servo_evt.pair);
    increment[CNT_FU_LOST]        = 3'(servo_evt.fu_lost);
    increment[CNT_LARGE]          = 3'(servo_evt.large_offset);
    increment[CNT_STEPS]          = 3'(servo_evt.step);
    increment[CNT_BAD_ORIGIN]     = 3'(servo_evt.bad_origin);
    increment[CNT_TAKEN]          = 3'($countones(bmc_evt.taken));
    increment[CNT_RATE_DROPS]     = 3'($countones(bmc_evt.rate_drop));
    increment[CNT_CHANGES]        = 3'($countones(bmc_evt.changed));
    increment[CNT_GM_CHANGES]     = 3'(bmc_evt.gm_change);
    increment[CNT_SYNC_SENT]      = 3'(gen_evt.sync_sent);
    increment[CNT_ANNOUNCE_SENT]  = 3'(gen_evt.announce_sent);
    increment[CNT_LATE]           = 3'(gen_evt.late);
    increment[CNT_FOLLOW_UP_SENT] = 3'(gen_evt.follow_up_sent);
  end

  // Best-master counters take up to six ports in one cycle
  for (genvar index = 0; index < CNT_NUM; index++) begin : g_count
    rsp_event_counter #(
        .WIDTH    (CountW),
        .INC_WIDTH(3)
    ) u_count (
        .clk      (clk),
        .rst_n    (rst_n),
        .increment(increment[index]),
        .value    (count[index])
    );
  end

  // READ
  logic [17:0] state_word;

  always_comb begin
    for (int port = 0; port < NUM_GMII; port++) state_word[port*3+:3] = bmc_state[port];
  end

  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    if (in_servo) begin
      unique case (offset)
        REG_SERVO_CTRL[7:0]: rdata = servo_ctrl;
        REG_SERVO_GM_HI[7:0]: rdata = servo_gm_hi;
        REG_SERVO_GM_LO[7:0]: rdata = servo_gm_lo;
        REG_SERVO_WINDOW[7:0]: rdata = servo_window;
        REG_SERVO_KP[7:0]: rdata = servo_kp;
        REG_SERVO_KI[7:0]: rdata = servo_ki;
        REG_SERVO_PHASE_LIMIT[7:0]: rdata = servo_phase_limit;
        REG_SERVO_FREQ_LIMIT[7:0]: rdata = servo_freq_limit;
        REG_SERVO_OFFSET[7:0]: rdata = servo_offset;
        REG_SERVO_FREQ[7:0]: rdata = servo_freq;
        REG_SERVO_SAMPLES[7:0]: rdata = count[CNT_SAMPLES];
        REG_SERVO_PAIRS[7:0]: rdata = count[CNT_PAIRS];
        REG_SERVO_FU_LOST[7:0]: rdata = count[CNT_FU_LOST];
        REG_SERVO_LARGE[7:0]: rdata = count[CNT_LARGE];
        REG_SERVO_STEPS[7:0]: rdata = count[CNT_STEPS];
        REG_SERVO_BAD_ORIGIN[7:0]: rdata = count[CNT_BAD_ORIGIN];
        default: hit = 1'b0;
      endcase
    end else if (in_bmc) begin
      unique case (offset)
        REG_BMC_CTRL[7:0]: rdata = bmc_ctrl;
        REG_BMC_DATASET[7:0]: rdata = bmc_dataset;
        REG_BMC_VARIANCE[7:0]: rdata = bmc_variance;
        REG_BMC_TICK[7:0]: rdata = bmc_tick;
        REG_BMC_QUAL[7:0]: rdata = bmc_qual;
        REG_BMC_TIMEOUT[7:0]: rdata = bmc_timeout;
        REG_BMC_HOLDOFF[7:0]: rdata = bmc_holdoff;
        REG_BMC_SWEEP[7:0]: rdata = bmc_sweep;
        REG_BMC_BUCKET[7:0]: rdata = bmc_bucket;
        REG_BMC_STATE[7:0]: begin
          rdata[REG_BMC_STATE_PORTS_LSB+:18]   = state_word;
          rdata[REG_BMC_STATE_GRANDMASTER_LSB] = grandmaster;
        end
        REG_BMC_GM_HI[7:0]: rdata = bmc_gm[63:32];
        REG_BMC_GM_LO[7:0]: rdata = bmc_gm[31:0];
        REG_BMC_TAKEN[7:0]: rdata = count[CNT_TAKEN];
        REG_BMC_RATE_DROPS[7:0]: rdata = count[CNT_RATE_DROPS];
        REG_BMC_CHANGES[7:0]: rdata = count[CNT_CHANGES];
        REG_BMC_GM_CHANGES[7:0]: rdata = count[CNT_GM_CHANGES];
        default: hit = 1'b0;
      endcase
    end else if (in_gen) begin
      unique case (offset)
        REG_GEN_CTRL[7:0]: rdata = gen_ctrl;
        REG_GEN_SYNC_PERIOD[7:0]: rdata = gen_sync_period;
        REG_GEN_ANNOUNCE_PERIOD[7:0]: rdata = gen_announce_period;
        REG_GEN_DST_MAC_HI[7:0]: rdata = gen_dst_hi;
        REG_GEN_DST_MAC_LO[7:0]: rdata = gen_dst_lo;
        REG_GEN_SRC_MAC_HI[7:0]: rdata = gen_src_hi;
        REG_GEN_SRC_MAC_LO[7:0]: rdata = gen_src_lo;
        REG_GEN_ANNOUNCE[7:0]: rdata = gen_announce;
        REG_GEN_TIME_SOURCE[7:0]: rdata = gen_time_source;
        REG_GEN_SYNC_SENT[7:0]: rdata = count[CNT_SYNC_SENT];
        REG_GEN_ANNOUNCE_SENT[7:0]: rdata = count[CNT_ANNOUNCE_SENT];
        REG_GEN_LATE[7:0]: rdata = count[CNT_LATE];
        REG_GEN_FOLLOW_UP_SENT[7:0]: rdata = count[CNT_FOLLOW_UP_SENT];
        default: hit = 1'b0;
      endcase
    end else if (in_clock) begin
      unique case (offset)
        REG_CLOCK_ID_HI[7:0]: rdata = clock_shadow_hi;
        REG_CLOCK_ID_LO[7:0]: rdata = clock_shadow_lo;
        REG_ACTIVE_CLOCK_ID_HI[7:0]: rdata = clock_id[63:32];
        REG_ACTIVE_CLOCK_ID_LO[7:0]: rdata = clock_id[31:0];
        REG_CLOCK_COMMIT[7:0]: ;
        default: hit = 1'b0;
      endcase
    end else begin
      hit = 1'b0;
    end
  end

endmodule
