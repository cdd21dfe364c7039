`timescale 1ns / 1ps

// Register block test: access rules, reset values, commit and epochs, counters, time.
module tb;
  import rsp_pkg::*;
  import rsp_reg_pkg::*;

  localparam int NumCounters = 27;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.25 clk = !clk;

  // APB
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  // UNIT INPUTS
  logic [NUM_PORTS-1:0]              busy = '0;
  logic [NUM_PORTS-1:0][1:0]         inflight = '0;
  logic                              init_done = 1'b0;
  time_sts_t                         time_sts = '0;
  time_ctl_t                         time_ctl;
  logic [NUM_PAIRS-1:0]              sweep_req;
  logic [NUM_PAIRS-1:0][EPOCH_W-1:0] sweep_epoch;
  logic [NUM_PAIRS-1:0]              sweep_done = '0;
  mac_rx_evt_t [NUM_PORTS-1:0]       mac_rx_evt = '0;
  mac_tx_evt_t [NUM_PORTS-1:0]       mac_tx_evt = '0;
  fwd_evt_t    [NUM_PORTS-1:0]       fwd_evt = '0;
  buf_evt_t    [NUM_PORTS-1:0]       buf_evt = '0;
  que_evt_t    [NUM_PORTS-1:0]       que_evt = '0;
  step_evt_t   [NUM_PORTS-1:0]       step_evt = '0;
  logic                              irq;

  rsp_cfg_if cfg ();
  pdelay_cfg_t pdelay_cfg;
  pdelay_sts_t pdelay_sts = '0;
  rsp_time_if time_if ();
  rsp_proxy_if proxy ();

  // Clock units, driven by the test
  servo_cfg_t         servo_cfg;
  logic               servo_from_bmc;
  logic signed [31:0] servo_offset = '0;
  logic signed [31:0] servo_freq = '0;
  servo_evt_t         servo_evt = '0;
  bmc_cfg_t           bmc_cfg;
  ptp_port_state_e    bmc_state[NUM_GMII];
  logic               grandmaster = 1'b0;
  logic        [63:0] bmc_gm = '0;
  bmc_evt_t           bmc_evt = '0;
  ptpgen_cfg_t        gen_cfg;
  ptpgen_evt_t        gen_evt = '0;
  logic        [63:0] clock_id;

  // Supervision generator side, driven by the test
  sup_cfg_t           sup_cfg;
  sup_evt_t           sup_evt = '0;

  // Both MACs of port 4, driven by the test
  logic               xg_idle = 1'b0;
  xmac_status_t       xg_status = '0;
  xmac_evt_t          xg_evt = '0;

  initial begin
    for (int p = 0; p < NUM_GMII; p++) bmc_state[p] = PS_DISABLED;
  end

  // Proxy table side, driven by the test
  initial begin
    proxy.view = '0;
    proxy.learn_miss = 1'b0;
    proxy.overflow = 1'b0;
  end

  // Time source: residence counter and PTP time step every cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      time_if.res <= '0;
      time_if.ptp <= '0;
    end else begin
      time_if.res <= time_if.res + 64'd163840;
      time_if.ptp.ns <= time_if.ptp.ns + 32'd3;
      time_if.ptp.sec <= time_if.ptp.sec + 48'd1;
    end
  end

  rsp_csr dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .cfg        (cfg),
      .busy       (busy),
      .inflight   (inflight),
      .init_done  (init_done),
      .time_i     (time_if),
      .time_sts   (time_sts),
      .time_ctl   (time_ctl),
      .sweep_req  (sweep_req),
      .sweep_epoch(sweep_epoch),
      .sweep_done (sweep_done),
      .mac_rx_evt (mac_rx_evt),
      .mac_tx_evt (mac_tx_evt),
      .fwd_evt    (fwd_evt),
      .buf_evt    (buf_evt),
      .que_evt    (que_evt),
      .pdelay_cfg (pdelay_cfg),
      .pdelay_sts (pdelay_sts),
      .proxy      (proxy),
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
      .clock_id      (clock_id),
      .step_evt   (step_evt),
      .sup_cfg       (sup_cfg),
      .sup_evt       (sup_evt),
      .xg_idle       (xg_idle),
      .xg_status     (xg_status),
      .xg_evt        (xg_evt),
      .irq        (irq)
  );

  // CHECKING
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // APB MASTER
  // Requests change on the falling edge and pready is sampled there, so the
  // test does not depend on the order of processes at the rising edge.
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                     output int wait_cycles);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = write ? strb : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    wait_cycles = 1;
    while (pready !== 1'b1 && wait_cycles < 20) begin
      @(negedge clk);
      wait_cycles++;
    end
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, output bit err,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    int waits;
    apb(1'b1, addr, data, strb, unused, err, waits);
    check(waits == 1, $sformatf("write 0x%04x took %0d access cycles", addr, waits));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, output bit err);
    int waits;
    apb(1'b0, addr, '0, '0, data, err, waits);
    check(waits >= 1 && waits <= 2, $sformatf("read 0x%04x took %0d access cycles", addr, waits));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] value, input string what);
    logic [31:0] data;
    bit err;
    rd(addr, data, err);
    check(!err && data === value,
          $sformatf("%s: read 0x%04x = 0x%08x err %0d, expected 0x%08x", what, addr, data, err,
                    value));
  endtask

  task automatic expect_error(input bit write, input logic [15:0] addr, input string what);
    logic [31:0] data;
    bit err;
    if (write) wr(addr, 32'hFFFF_FFFF, err);
    else rd(addr, data, err);
    check(err && (write || data == '0), $sformatf("%s: 0x%04x gave no PSLVERR", what, addr));
  endtask

  function automatic logic [15:0] port_reg(input int port, input logic [15:0] offset);
    return BLK_PORT_BASE + 16'(port) * BLK_PORT_STRIDE + offset;
  endfunction

  function automatic logic [15:0] pd_reg(input int port, input logic [15:0] offset);
    return BLK_PDELAY_PORT_BASE + 16'(port) * BLK_PDELAY_PORT_STRIDE + offset;
  endfunction

  function automatic logic [15:0] cnt_reg(input int port, input int index);
    return BLK_CNT_BASE + 16'(port) * BLK_CNT_STRIDE + 16'(4 * index);
  endfunction

  // EVENT SOURCE AND COUNTER MODEL
  // Events change at the rising edge and are counted at the next one. A read
  // must return model_prev as seen in its setup cycle.
  int unsigned model[NUM_PORTS][NumCounters];
  int unsigned model_prev[NUM_PORTS][NumCounters];
  int          event_percent = 0;

  always @(posedge clk) begin
    logic [NumCounters-1:0] bits;
    model_prev = model;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NumCounters; k++) begin
        bits[k] = rst_n && ($urandom_range(99) < event_percent);
        if (!rst_n) model[p][k] = 0;
        else if (bits[k]) model[p][k]++;
      end
      mac_rx_evt[p] <= {bits[20], bits[5:0]};
      mac_tx_evt[p] <= {bits[21], bits[6], bits[7], bits[8]};
      fwd_evt[p]    <= {bits[9], bits[10], bits[11], bits[12], bits[13], bits[14], bits[25], bits[26]};
      buf_evt[p]    <= {bits[15], bits[17], bits[16]};
      que_evt[p]    <= {bits[18], bits[19]};
      step_evt[p]   <= {bits[22], bits[23], bits[24]};
    end
  end

  // The model index k follows the register order; the struct fields above are
  // listed most significant first, so reverse the rx fields accordingly.
  function automatic int model_index(input int k);
    return (k < 6) ? 5 - k : k;
  endfunction

  // DUPLICATE TABLE SWEEP RESPONDER
  int sweeps_seen[NUM_PAIRS];
  int sweep_delay = 5;

  for (genvar d = 0; d < NUM_PAIRS; d++) begin : g_sweep
    int count;
    always @(posedge clk) begin
      if (!rst_n || !sweep_req[d] || sweep_done[d]) begin
        count <= 0;
        sweep_done[d] <= 1'b0;
      end else begin
        count <= count + 1;
        sweep_done[d] <= (count == sweep_delay);
        if (count == sweep_delay) sweeps_seen[d]++;
      end
    end
  end

  // TESTS
  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check(pready !== 1'b1, "pready high in reset");
    end
    rst_n = 1'b1;
  endtask

  task automatic test_reset_values();
    logic [31:0] data;
    bit err;
    // first access right after reset
    rd(REG_ID, data, err);
    check(!err && data == 32'h5253_5048, "ID after reset");
    expect_read(REG_VERSION, REG_VERSION_RESET, "VERSION");
    expect_read(REG_STATUS, 32'h0, "STATUS before init");
    expect_read(REG_FORGET_TIME, 32'd9766, "FORGET_TIME reset");
    expect_read(REG_HOST_QUOTA, 32'h200, "HOST_QUOTA reset");
    expect_read(REG_IL0_QUOTA, 32'h200, "IL0_QUOTA reset");
    expect_read(REG_IL1_QUOTA, 32'h200, "IL1_QUOTA reset");
    expect_read(REG_IRQ_MASK, 32'h0, "IRQ_MASK reset");
    expect_read(BLK_XG_BASE + REG_XG_CTRL, 32'h0, "XG_CTRL reset");
    expect_read(BLK_XG_BASE + REG_XG_LOCAL_FAULTS, 32'h0, "XG_LOCAL_FAULTS reset");
    expect_read(BLK_XG_BASE + REG_XG_REMOTE_FAULTS, 32'h0, "XG_REMOTE_FAULTS reset");
    expect_read(BLK_XG_BASE + REG_XG_TX_DRAINED, 32'h0, "XG_TX_DRAINED reset");
    check(!cfg.glb.xgmii_attach, "glb.xgmii_attach reset");
    expect_read(REG_GEN_RESERVE, REG_GEN_RESERVE_RESET, "GEN_RESERVE reset");
    expect_read(REG_RING_LIMIT, REG_RING_LIMIT_RESET, "RING_LIMIT reset");
    expect_read(REG_LOCAL_LIMIT, REG_LOCAL_LIMIT_RESET, "LOCAL_LIMIT reset");
    expect_read(REG_HOLD_TIME, 32'd977, "HOLD_TIME reset");
    expect_read(BLK_TIME_BASE + REG_SAMPLE_PERIOD, 32'd250000, "SAMPLE_PERIOD reset");
    expect_read(BLK_TIME_BASE + REG_SLEW_RATE, REG_SLEW_RATE_RESET, "SLEW_RATE reset");
    for (int p = 0; p < NUM_PORTS; p++) begin
      expect_read(port_reg(p, REG_PORT_CTRL), 32'h2, "PORT_CTRL reset");
      expect_read(port_reg(p, REG_ACTIVE_CTRL), 32'h2, "ACTIVE_CTRL reset");
      expect_read(port_reg(p, REG_NODE_ADDR_LO), 32'h0, "NODE_ADDR_LO reset");
      check(cfg.idx[p] == 1'b0 && cfg.set[p][0].cut_through && !cfg.set[p][0].enable,
            "active set reset");
    end
    for (int k = 0; k < NumCounters; k++) begin
      expect_read(cnt_reg(3, k), 32'h0, "counter reset");
    end
  endtask

  task automatic test_rw_and_strobes();
    logic [15:0] addrs[$];
    logic [31:0] masks[$];
    logic [31:0] shadow[$];
    addrs = '{REG_FORGET_TIME, REG_HOST_QUOTA, REG_GEN_RESERVE, REG_RING_LIMIT, REG_LOCAL_LIMIT,
              REG_IRQ_MASK, BLK_TIME_BASE + REG_SET_SEC_HI, BLK_TIME_BASE + REG_SET_SEC_LO,
              BLK_TIME_BASE + REG_SET_NS, BLK_TIME_BASE + REG_FREQ_ADJ,
              BLK_TIME_BASE + REG_SLEW_OFFSET, BLK_TIME_BASE + REG_SLEW_RATE,
              BLK_TIME_BASE + REG_SAMPLE_PERIOD, BLK_TIME_BASE + REG_PULSE_WIDTH,
              port_reg(5, REG_RX_LATENCY), port_reg(0, REG_TX_LATENCY),
              port_reg(2, REG_LINK_DELAY), port_reg(6, REG_PORT_CTRL),
              port_reg(4, REG_NODE_ADDR_HI), port_reg(1, REG_NODE_ADDR_LO), REG_HOLD_TIME,
              REG_IL0_QUOTA, REG_IL1_QUOTA};
    masks = '{32'hFFFF, 32'hFFF, 32'hFF, 32'hFFF, 32'hFFF, 32'h3F, 32'hFFFF, 32'hFFFF_FFFF,
              32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF,
              32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h777F, 32'hFFFF, 32'hFFFF_FFFF,
              32'hFFF, 32'hFFF, 32'hFFF};
    for (int i = 0; i < addrs.size(); i++) begin
      logic [31:0] data;
      bit err;
      rd(addrs[i], data, err);
      shadow.push_back(data);
    end
    repeat (200) begin
      int i;
      logic [31:0] value;
      logic [ 3:0] strb;
      logic [31:0] bytes;
      bit err;
      i = $urandom_range(addrs.size() - 1);
      value = $urandom();
      strb = 4'($urandom());
      bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      wr(addrs[i], value, err, strb);
      check(!err, "RW write error");
      shadow[i] = (shadow[i] & ~(bytes & masks[i])) | (value & bytes & masks[i]);
      expect_read(addrs[i], shadow[i], "RW readback with strobes");
    end
    // settings reach the configuration interface
    check(cfg.glb.forget_time == shadow[0][15:0], "glb.forget_time follows FORGET_TIME");
    check(cfg.glb.hold_time == shadow[20][11:0], "glb.hold_time follows HOLD_TIME");
    check(cfg.glb.host_quota == shadow[1][11:0], "glb.host_quota follows HOST_QUOTA");
    check(cfg.glb.il0_quota == shadow[21][11:0], "glb.il0_quota follows IL0_QUOTA");
    check(cfg.glb.il1_quota == shadow[22][11:0], "glb.il1_quota follows IL1_QUOTA");
    check(cfg.tport[5].rx_latency == shadow[14], "tport rx_latency follows RX_LATENCY");
    check(time_ctl.pulse_width == shadow[13], "time_ctl pulse_width follows PULSE_WIDTH");
  endtask

  task automatic test_errors();
    bit err;
    logic [31:0] data;
    expect_error(0, 16'h0038, "hole in global block");
    expect_error(0, 16'h0001, "unaligned");
    expect_error(1, 16'h0002, "unaligned write");
    expect_error(0, BLK_TIME_BASE + 16'h0030, "hole in time block");
    expect_error(0, BLK_TIME_BASE + 16'h0054, "past time block");
    expect_error(0, port_reg(6, REG_RX_LATENCY), "host port latency");
    expect_error(1, port_reg(6, REG_LINK_DELAY), "host port link delay write");
    expect_error(0, port_reg(6, REG_PORT_STATUS), "host port status");
    expect_error(0, port_reg(0, 16'h0030), "former CLOCK_ID_HI of port 0");
    expect_error(1, port_reg(5, 16'h0034), "former CLOCK_ID_LO write of port 5");
    expect_error(0, port_reg(3, 16'h003C), "former ACTIVE_CLOCK_ID_LO of port 3");
    expect_error(1, port_reg(6, 16'h0030), "host port clock identity write");
    expect_error(0, BLK_CLOCK_BASE + 16'h0014, "past the clock identity block");
    expect_error(0, port_reg(7, REG_PORT_CTRL), "port 7");
    expect_error(0, port_reg(2, 16'h000C), "hole in port block");
    expect_error(0, cnt_reg(0, 27), "counter index 27");
    expect_error(0, 16'h003C, "hole before HOLD_TIME");
    expect_error(0, BLK_CNT_BASE + 16'h0380, "counter port 7");
    expect_error(0, 16'h3020, "past the proxy table registers");
    expect_error(1, 16'h3FFC, "proxy table write");
    expect_error(0, 16'h4200, "other PTP units");
    expect_error(0, 16'h4FFC, "PTP units end");
    expect_error(0, 16'h4014, "hole in peer delay block");
    expect_error(1, 16'h40FC, "past peer delay block");
    expect_error(0, pd_reg(6, 16'h001C), "past the last peer delay port");
    expect_error(0, pd_reg(6, REG_PD_DELAY), "peer delay port 6");
    expect_error(0, 16'hFFFC, "top of space");
    expect_error(0, BLK_XG_BASE + 16'h0008, "hole in XG block");
    expect_error(1, BLK_XG_BASE + 16'h000C, "hole write in XG block");
    expect_error(0, BLK_XG_BASE + 16'h001C, "past XG block");
    expect_error(0, BLK_XG_BASE + 16'h00FC, "end of XG block");
    // writes to read-only registers are ignored without error
    wr(REG_ID, 32'h0, err);
    check(!err, "write to ID gives no error");
    expect_read(REG_ID, 32'h5253_5048, "ID after write");
    wr(cnt_reg(0, 0), 32'h1234, err);
    check(!err, "write to counter gives no error");
    rd(REG_VERSION, data, err);
    check(!err, "VERSION readable");
  endtask

  task automatic test_irq();
    bit err;
    wr(REG_IRQ_MASK, 32'h0, err);
    wait_cycles(2);
    check(!irq, "irq low while masked");
    init_done = 1'b1;
    wait_cycles(2);
    expect_read(REG_STATUS, 32'h1, "STATUS.INIT_DONE");
    expect_read(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS.INIT_DONE");
    check(!irq, "irq masked");
    wr(REG_IRQ_MASK, 32'h1, err);
    wait_cycles(2);
    check(irq, "irq raised by unmasked status");
    wr(REG_IRQ_STATUS, 32'h1, err, 4'h0);
    expect_read(REG_IRQ_STATUS, 32'h1, "W1C without strobe keeps the bit");
    wr(REG_IRQ_STATUS, 32'h1, err);
    expect_read(REG_IRQ_STATUS, 32'h0, "W1C clears");
    wait_cycles(2);
    check(!irq, "irq falls after clear");
    // slew done
    time_sts.slewing = 1'b1;
    wait_cycles(1);
    time_sts.slewing = 1'b0;
    wait_cycles(2);
    expect_read(REG_IRQ_STATUS, 32'h10, "IRQ_STATUS.SLEW_DONE");
    wr(REG_IRQ_STATUS, 32'h10, err);
    wr(REG_IRQ_MASK, 32'h0, err);
  endtask

  task automatic test_time();
    bit err;
    logic [31:0] data;
    wr(BLK_TIME_BASE + REG_SET_SEC_HI, 32'h1234, err);
    wr(BLK_TIME_BASE + REG_SET_SEC_LO, 32'h89AB_CDEF, err);
    wr(BLK_TIME_BASE + REG_SET_NS, 32'd999_999_999, err);
    fork
      wr(BLK_TIME_BASE + REG_TIME_SET, 32'h1, err);
      begin
        bit seen;
        seen = 0;
        repeat (5) begin
          @(negedge clk);
          if (time_ctl.set) begin
            check(!seen, "set pulse lasts one cycle");
            seen = 1;
            check(time_ctl.set_time == {48'h1234_89AB_CDEF, 32'd999_999_999}, "set_time value");
          end
        end
        check(seen, "set pulse seen");
      end
    join
    expect_read(BLK_TIME_BASE + REG_TIME_SET, 32'h0, "TIME_SET reads zero");

    // Snapshot: the counters advance every cycle, so the sample cycle is visible.
    begin
      logic [31:0] expected_sec;
      logic [31:0] res_lo;
      logic [31:0] res_hi;
      logic [31:0] sec_lo;
      fork
        wr(BLK_TIME_BASE + REG_TIME_SNAP, 32'h1, err);
        begin
          @(negedge clk);
          @(negedge clk);
          expected_sec = time_if.ptp.sec[31:0];
        end
      join
      rd(BLK_TIME_BASE + REG_SNAP_RES_LO, res_lo, err);
      rd(BLK_TIME_BASE + REG_SNAP_RES_HI, res_hi, err);
      rd(BLK_TIME_BASE + REG_SNAP_SEC_LO, sec_lo, err);
      rd(BLK_TIME_BASE + REG_SNAP_NS, data, err);
      check(sec_lo == expected_sec,
            $sformatf("snapshot taken in the first access cycle (%0d, expected %0d)", sec_lo,
                      expected_sec));
      check({res_hi, res_lo} == 64'(sec_lo) * 64'd163840, "snapshot counters from one cycle");
      check(data == sec_lo * 3, "snapshot ns from the same cycle");
    end
  endtask

  // Proxy node table registers, at the addresses of the register table
  int clear_all_pulses = 0;
  int clear_pair_pulses[2] = '{0, 0};
  int clear_entry_pulses = 0;

  always @(posedge clk) begin
    if (proxy.clear_all === 1'b1) clear_all_pulses++;
    if (proxy.clear_pair[0] === 1'b1) clear_pair_pulses[0]++;
    if (proxy.clear_pair[1] === 1'b1) clear_pair_pulses[1]++;
    if (proxy.clear_entry === 1'b1) clear_entry_pulses++;
  end

  task automatic test_proxy();
    bit err;
    proxy_view_t view;
    expect_read(16'h3004, 32'h0000_5968, "PROXY_FORGET reset");
    expect_read(16'h3008, 32'h0, "PROXY_INDEX reset");
    wr(16'h3004, 32'hABCD_1234, err, 4'h1);
    expect_read(16'h3004, 32'h0000_5934, "PROXY_FORGET low byte");
    check(proxy.forget == 16'h5934, "forget time reaches the table");
    wr(16'h3008, 32'hFFFF_FFFF, err);
    expect_read(16'h3008, 32'h0000_007F, "PROXY_INDEX");
    check(proxy.index == 7'h7F, "index reaches the table");

    view.valid = 1'b1;
    view.pair = 1'b1;
    view.addr = 48'h0015_4E12_3456;
    view.age = 17'h1_2345;
    @(negedge clk);
    proxy.view = view;
    expect_read(16'h300C, 32'h8001_0015, "PROXY_ENTRY_HI");
    expect_read(16'h3010, 32'h4E12_3456, "PROXY_ENTRY_LO");
    expect_read(16'h3014, 32'h0001_2345, "PROXY_ENTRY_AGE");
    proxy.view = '0;
    expect_read(16'h300C, 32'h0, "PROXY_ENTRY_HI of an empty entry");

    expect_read(16'h3000, 32'h0, "PROXY_CTRL reads zero");
    clear_all_pulses = 0;
    clear_pair_pulses = '{0, 0};
    clear_entry_pulses = 0;
    wr(16'h3000, 32'h0000_0005, err);
    wr(16'h3000, 32'h0000_000A, err);
    wr(16'h3000, 32'h0000_000F, err, 4'h0);
    wait_cycles(3);
    check(clear_all_pulses == 1 && clear_pair_pulses[1] == 1, "clear all and pair 1 once each");
    check(clear_pair_pulses[0] == 1 && clear_entry_pulses == 1, "clear pair 0 and entry once each");

    for (int i = 0; i < 5; i++) begin
      @(negedge clk);
      proxy.learn_miss = 1'b1;
      proxy.overflow = i < 2;
    end
    @(negedge clk);
    proxy.learn_miss = 1'b0;
    proxy.overflow = 1'b0;
    expect_read(16'h3018, 32'd5, "PROXY_LEARN_MISS");
    expect_read(16'h301C, 32'd2, "PROXY_OVERFLOW");
    wr(16'h3018, 32'h0, err);
    expect_read(16'h3018, 32'd5, "PROXY_LEARN_MISS after a write");
    wr(16'h3004, 32'h0000_5968, err);
  endtask

  // Supervision block, addresses and resets typed from the register table
  task automatic test_sup();
    bit err;
    expect_read(16'h5000, 32'h0, "SUP_CTRL reset");
    expect_read(16'h5004, 32'd2_000_000, "SUP_INTERVAL reset");
    expect_read(16'h5008, 32'h0, "SUP_DST reset");
    expect_read(16'h500C, 32'h3F, "SUP_TO_HOST reset");
    check(sup_cfg.enable == 2'b00 && sup_cfg.interval_us == 24'd2_000_000 &&
          sup_cfg.dst_low == 8'h00 && cfg.sup_to_host == 6'h3F, "supervision settings after reset");
    for (int r = 4; r < 7; r++) expect_read(16'h5000 + 16'(4 * r), 32'h0, "SUP counter reset");

    wr(16'h5000, 32'hFFFF_FFFE, err);
    expect_read(16'h5000, 32'h2, "SUP_CTRL");
    check(sup_cfg.enable == 2'b10, "enable reaches the generator");
    wr(16'h5004, 32'hFFFF_FFFF, err, 4'h6);
    expect_read(16'h5004, 32'h00FF_FF80, "SUP_INTERVAL by strobes");
    check(sup_cfg.interval_us == 24'hFF_FF80, "interval reaches the generator");
    wr(16'h5008, 32'h1234_56A5, err);
    expect_read(16'h5008, 32'hA5, "SUP_DST");
    check(sup_cfg.dst_low == 8'hA5, "destination byte reaches the generator");
    wr(16'h500C, 32'hFFFF_FF96, err);
    expect_read(16'h500C, 32'h16, "SUP_TO_HOST");
    check(cfg.sup_to_host == 6'h16, "host delivery mask reaches forwarding");

    for (int i = 0; i < 7; i++) begin
      @(negedge clk);
      sup_evt.sent = (i < 3) ? 2'b01 : (i < 5) ? 2'b10 : 2'b00;
      sup_evt.late = (i == 1) ? 2'b11 : (i == 6) ? 2'b10 : 2'b00;
    end
    @(negedge clk);
    sup_evt = '0;
    expect_read(16'h5010, 32'd3, "SUP_SENT0");
    expect_read(16'h5014, 32'd2, "SUP_SENT1");
    expect_read(16'h5018, 32'd3, "SUP_LATE");
    wr(16'h5010, 32'h0, err);
    check(!err, "write to SUP_SENT0 gives no error");
    expect_read(16'h5010, 32'd3, "SUP_SENT0 after a write");
    expect_error(0, 16'h501C, "hole in supervision block");
    expect_error(1, 16'h50FC, "end of supervision block");
    expect_error(0, 16'h5100, "past the supervision block");
    wr(16'h5000, 32'h0, err);
    wr(16'h500C, 32'h3F, err);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // XGMII OF PORT 4
  task automatic pulse_xg_events(input int local_faults, input int remote_faults,
                                 input int drained);
    int cycles;
    cycles = local_faults > remote_faults ? local_faults : remote_faults;
    cycles = drained > cycles ? drained : cycles;
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      xg_evt = '{
          local_fault: i < local_faults, remote_fault: i < remote_faults, tx_drained: i < drained
      };
    end
    @(negedge clk);
    xg_evt = '0;
  endtask

  task automatic expect_attach(input logic [31:0] value, input bit refuse, input string what);
    logic [31:0] held;
    bit err;
    held = 32'(cfg.glb.xgmii_attach);
    wr(BLK_XG_BASE + REG_XG_CTRL, value, err);
    check(err == refuse, $sformatf("%s: PSLVERR %0d, expected %0d", what, err, refuse));
    expect_read(BLK_XG_BASE + REG_XG_CTRL, refuse ? held : (value & 32'h1), what);
    check(cfg.glb.xgmii_attach == (refuse ? held[0] : value[0]),
          $sformatf("%s: glb.xgmii_attach", what));
  endtask

  task automatic test_xg();
    bit err;

    // Status bits
    xg_status = '{local_fault: 1'b1, remote_fault: 1'b0, rx_in_reset: 1'b1, tx_in_reset: 1'b0};
    xg_idle = 1'b1;
    expect_read(BLK_XG_BASE + REG_XG_STATUS, 32'h0000_0105, "XG_STATUS local fault, rx reset");
    xg_status = '{local_fault: 1'b0, remote_fault: 1'b1, rx_in_reset: 1'b0, tx_in_reset: 1'b1};
    xg_idle = 1'b0;
    expect_read(BLK_XG_BASE + REG_XG_STATUS, 32'h0000_0202, "XG_STATUS remote fault, tx reset");
    xg_status = '0;
    wait_cycles(2);

    // Link fault interrupt on every change of either fault bit
    wr(REG_IRQ_STATUS, 32'h3F, err);
    expect_read(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS clear before link fault");
    wr(REG_IRQ_MASK, 32'h20, err);
    wait_cycles(2);
    check(!irq, "irq low before link fault");
    @(negedge clk);
    xg_status.local_fault = 1'b1;
    wait_cycles(3);
    check(irq, "irq raised by LINK_FAULT");
    expect_read(REG_IRQ_STATUS, 32'h20, "IRQ_STATUS.LINK_FAULT on local fault");
    wr(REG_IRQ_STATUS, 32'h20, err);
    expect_read(REG_IRQ_STATUS, 32'h0, "LINK_FAULT cleared");
    wait_cycles(4);
    expect_read(REG_IRQ_STATUS, 32'h0, "a steady fault raises no second event");
    @(negedge clk);
    xg_status.local_fault = 1'b0;
    xg_status.remote_fault = 1'b1;
    wait_cycles(2);
    expect_read(REG_IRQ_STATUS, 32'h20, "LINK_FAULT on local to remote fault");
    wr(REG_IRQ_STATUS, 32'h20, err);
    @(negedge clk);
    xg_status.remote_fault = 1'b0;
    wait_cycles(2);
    expect_read(REG_IRQ_STATUS, 32'h20, "LINK_FAULT on return to OK");
    wr(REG_IRQ_STATUS, 32'h20, err);
    xg_status.rx_in_reset = 1'b1;
    wait_cycles(2);
    expect_read(REG_IRQ_STATUS, 32'h0, "reset state raises no LINK_FAULT");
    xg_status = '0;
    wr(REG_IRQ_MASK, 32'h0, err);
    wait_cycles(2);
    check(!irq, "irq low with LINK_FAULT masked");

    // Counters count only while ATTACH is set
    pulse_xg_events(5, 3, 7);
    expect_read(BLK_XG_BASE + REG_XG_LOCAL_FAULTS, 32'd0, "XG_LOCAL_FAULTS on GMII");
    expect_read(BLK_XG_BASE + REG_XG_REMOTE_FAULTS, 32'd0, "XG_REMOTE_FAULTS on GMII");
    expect_read(BLK_XG_BASE + REG_XG_TX_DRAINED, 32'd0, "XG_TX_DRAINED on GMII");

    // Attachment changes: port 4 out of service, nothing pending, both MACs idle
    wr(port_reg(4, REG_PORT_CTRL), 32'h0000_0002, err);
    wr(REG_COMMIT, 32'h10, err);
    wait_cycles(4);
    expect_read(REG_COMMIT, 32'h0, "port 4 taken out of service");
    check(!cfg.set[4][cfg.idx[4]].enable, "port 4 out of service");
    xg_idle = 1'b1;
    expect_attach(32'h0, 1'b0, "write of the held value");
    expect_attach(32'hFFFF_FFFF, 1'b0, "ATTACH set while port 4 is out of service");
    wr(BLK_XG_BASE + REG_XG_CTRL, 32'h0, err, 4'h2);
    check(!err && cfg.glb.xgmii_attach, "ATTACH kept without its byte strobe");

    pulse_xg_events(5, 3, 7);
    expect_read(BLK_XG_BASE + REG_XG_LOCAL_FAULTS, 32'd5, "XG_LOCAL_FAULTS");
    expect_read(BLK_XG_BASE + REG_XG_REMOTE_FAULTS, 32'd3, "XG_REMOTE_FAULTS");
    expect_read(BLK_XG_BASE + REG_XG_TX_DRAINED, 32'd7, "XG_TX_DRAINED");
    wr(BLK_XG_BASE + REG_XG_TX_DRAINED, 32'h0, err);
    check(!err, "counter write ignored without error");
    expect_read(BLK_XG_BASE + REG_XG_TX_DRAINED, 32'd7, "XG_TX_DRAINED kept");

    // Refused while not idle
    xg_idle = 1'b0;
    expect_attach(32'h0, 1'b1, "ATTACH change refused while a MAC holds a frame");
    expect_attach(32'h1, 1'b0, "write of the held value while not idle");
    xg_idle = 1'b1;

    // Refused while a commit of port 4 is pending
    busy[4] = 1'b1;
    wr(port_reg(4, REG_PORT_CTRL), 32'h0000_0002, err);
    wr(REG_COMMIT, 32'h10, err);
    wait_cycles(2);
    expect_read(REG_COMMIT, 32'h10, "port 4 pending while busy");
    expect_attach(32'h0, 1'b1, "ATTACH change refused while port 4 commit is pending");
    busy[4] = 1'b0;
    wait_cycles(4);
    expect_read(REG_COMMIT, 32'h0, "port 4 commit done");

    // Refused while port 4 is in service
    wr(port_reg(4, REG_PORT_CTRL), 32'h0000_0003, err);
    wr(REG_COMMIT, 32'h10, err);
    wait_cycles(4);
    check(cfg.set[4][cfg.idx[4]].enable, "port 4 in service");
    expect_attach(32'h0, 1'b1, "ATTACH change refused while port 4 is in service");
    wr(port_reg(4, REG_PORT_CTRL), 32'h0000_0002, err);
    wr(REG_COMMIT, 32'h10, err);
    wait_cycles(4);
    expect_read(REG_COMMIT, 32'h0, "port 4 out of service again");
    expect_attach(32'h0, 1'b0, "ATTACH cleared once port 4 is out of service");
    pulse_xg_events(2, 2, 2);
    expect_read(BLK_XG_BASE + REG_XG_LOCAL_FAULTS, 32'd5, "XG_LOCAL_FAULTS held on GMII");
    expect_read(BLK_XG_BASE + REG_XG_TX_DRAINED, 32'd7, "XG_TX_DRAINED held on GMII");
    xg_idle = 1'b0;
    wait_cycles(2);
    begin
      logic [31:0] data;
      rd(REG_IRQ_STATUS, data, err);
      check(!err && !data[5], "no LINK_FAULT from attachment changes");
      wr(REG_IRQ_STATUS, 32'h3F, err);
    end
  endtask

  task automatic test_commit();
    bit err;
    logic [31:0] data;

    // Plain commit of port 6 while busy: stays pending until idle.
    busy[6] = 1'b1;
    wr(port_reg(6, REG_PORT_CTRL), 32'h0000_0105, err);  // enable, ptp_to_host, prio 1
    check(!err, "shadow write accepted");
    wr(REG_COMMIT, 32'h40, err);
    wait_cycles(5);
    expect_read(REG_COMMIT, 32'h40, "port 6 pending while busy");
    wr(port_reg(6, REG_PORT_CTRL), 32'h0, err);
    check(err, "shadow write refused while pending");
    expect_read(port_reg(6, REG_PORT_CTRL), 32'h105, "refused write changed nothing");
    wr(REG_COMMIT, 32'h40, err);
    check(!err && cfg.idx[6] == 1'b0, "second commit merges");
    busy[6] = 1'b0;
    wait_cycles(2);
    check(cfg.idx[6] == 1'b1, "port 6 flipped when idle");
    check(cfg.set[6][1].enable && cfg.set[6][1].ptp_to_host && cfg.set[6][1].default_prio == 3'd1,
          "port 6 new set");
    check(cfg.set[6][1].epoch == 2'd0, "host port epoch zero");
    expect_read(port_reg(6, REG_ACTIVE_CTRL), 32'h0100_0105, "ACTIVE_CTRL after commit");
    expect_read(REG_COMMIT, 32'h0, "nothing pending");

    // Retire waits for in-flight frames of the old set.
    inflight[6][1] = 1'b1;
    wr(port_reg(6, REG_PORT_CTRL), 32'h0000_0003, err);
    wr(REG_COMMIT, 32'h40, err);
    wait_cycles(2);
    check(cfg.idx[6] == 1'b0 && cfg.set[6][0].cut_through && !cfg.set[6][0].ptp_to_host,
          "idle port copies at once");
    wr(port_reg(6, REG_PORT_CTRL), 32'h0000_0001, err);
    check(!err, "shadow free again after the copy");
    wr(REG_COMMIT, 32'h40, err);
    wait_cycles(4);
    expect_read(REG_STATUS, 32'h4003, "port 6 retiring and pending");
    check(cfg.idx[6] == 1'b0, "no flip while old set not retired");
    check(cfg.set[6][1].ptp_to_host, "previous set kept while retiring");
    inflight[6][1] = 1'b0;
    wait_cycles(4);
    check(cfg.idx[6] == 1'b1 && !cfg.set[6][1].cut_through, "flip after retire");
    wait_cycles(2);
    expect_read(REG_STATUS, 32'h1, "all retired");

    // Same on a ring port, where the copy also waits for the epoch rules.
    inflight[2][0] = 1'b1;
    wr(port_reg(2, REG_PORT_CTRL), 32'h0000_0002, err);
    wr(REG_COMMIT, 32'h04, err);
    wait_cycles(2);
    check(cfg.idx[2] == 1'b1, "port 2 copies at once");
    wr(port_reg(2, REG_PORT_CTRL), 32'h0000_0102, err);
    wr(REG_COMMIT, 32'h04, err);
    wait_cycles(4);
    expect_read(REG_STATUS, 32'h0403, "port 2 retiring and pending");
    check(cfg.idx[2] == 1'b1, "port 2 holds while its old set is in use");
    inflight[2][0] = 1'b0;
    wait_cycles(3);
    check(cfg.idx[2] == 1'b0 && cfg.set[2][0].default_prio == 3'd1, "port 2 copies after retire");
    check(dut.round == '0, "no round for a priority change");
    wait_cycles(2);
    expect_read(REG_IRQ_STATUS, 32'h2, "COMMIT_DONE");
    wr(REG_IRQ_STATUS, 32'h2, err);
  endtask

  task automatic test_epoch_round();
    bit err;
    logic [31:0] data;
    int sweeps;

    // Enable pair 0 without an epoch change: no round.
    for (int p = 0; p < NUM_GMII; p++) begin
      wr(port_reg(p, REG_NODE_ADDR_HI), 32'h0, err);
      wr(port_reg(p, REG_NODE_ADDR_LO), 32'h0, err);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (p == 0 || p == 1 || p == 4) wr(port_reg(p, REG_PORT_CTRL), 32'h3, err);
    end
    wr(REG_COMMIT, 32'h13, err);
    wait_cycles(6);
    expect_read(REG_DOMAIN, 32'h0, "no epoch change for enable");
    check(cfg.set[0][cfg.idx[0]].enable && cfg.set[4][cfg.idx[4]].enable, "pair 0 enabled");

    // Node address change on port 0 while port 1 is busy: round in domain 0.
    sweeps = sweeps_seen[0];
    busy[1] = 1'b1;
    inflight[0][cfg.idx[0]] = 1'b1;
    wr(port_reg(0, REG_NODE_ADDR_HI), 32'h0015, err);
    wr(port_reg(0, REG_NODE_ADDR_LO), 32'h4E12_3456, err);
    wr(REG_COMMIT, 32'h01, err);
    wait_cycles(3);
    expect_read(REG_DOMAIN, 32'h0001_0001, "epoch 0 advanced, round 0");
    check(cfg.set[0][cfg.idx[0]].epoch == 2'd1 &&
              cfg.set[0][cfg.idx[0]].node_addr == 48'h0015_4E12_3456,
          "port 0 new set with epoch 1");
    expect_read(REG_COMMIT, 32'h02, "port 1 pending in round, port 4 copied at once");
    check(cfg.set[4][cfg.idx[4]].epoch == 2'd1 && !cfg.set[4][cfg.idx[4]].node_addr,
          "port 4 recommitted with active settings");
    check(cfg.set[2][cfg.idx[2]].epoch == 2'd0, "domain 1 untouched");

    // Port 4 named again during the round waits for the sweep.
    wr(port_reg(4, REG_PORT_CTRL), 32'h7, err);
    check(!err, "port 4 shadow free after its copy");
    wr(REG_COMMIT, 32'h10, err);
    busy[1] = 1'b0;
    wait_cycles(3);
    check(cfg.set[1][cfg.idx[1]].epoch == 2'd1, "port 1 joined with epoch 1");
    expect_read(REG_COMMIT, 32'h10, "port 4 waits for round end");
    check(sweep_req == 2'b00, "no sweep while port 0 retires");
    inflight[0] = '0;
    wait(sweep_req[0]);
    check(sweep_epoch[0] == 2'd1, "sweep keeps epoch 1");
    wait(sweeps_seen[0] == sweeps + 1);
    wait_cycles(4);
    expect_read(REG_DOMAIN, 32'h0000_0001, "round 0 over");
    expect_read(REG_COMMIT, 32'h0, "port 4 copied after the sweep");
    check(cfg.set[4][cfg.idx[4]].ptp_to_host && cfg.set[4][cfg.idx[4]].epoch == 2'd1,
          "port 4 shadow applied in epoch 1");
    rd(REG_IRQ_STATUS, data, err);
    check(data[2], "SWEEP_DONE raised");
    wr(REG_IRQ_STATUS, 32'h1F, err);

    // QuadBox on pair 1 starts rounds in both domains.
    for (int p = 2; p < NUM_GMII; p++) begin
      if (p != 4) wr(port_reg(p, REG_PORT_CTRL), 32'h0000_0043, err);
    end
    wr(REG_COMMIT, 32'h2C, err);
    wait_cycles(3);
    rd(REG_DOMAIN, data, err);
    check(data[1:0] == 2'd2 && data[9:8] == 2'd1, "both epochs advanced");
    wait(sweep_req == 2'b00 && !dut.round);
    wait_cycles(3);
    for (int p = 0; p < NUM_GMII; p++) begin
      check(cfg.set[p][cfg.idx[p]].epoch == 2'd2, $sformatf("port %0d epoch after QuadBox round", p));
    end
    check(sweeps_seen[1] == 1, "domain 1 swept once");
  endtask

  // A COMMIT write in the very cycle a port makes its round copy must stay pending and copy
  // the shadow set once the round is over.
  task automatic test_commit_meets_round();
    bit err;

    wr(port_reg(1, REG_PORT_CTRL), 32'h0000_0503, err);  // enable, cut-through, prio 5
    check(!err, "port 1 shadow written before the round");
    busy[1] = 1'b1;
    wr(port_reg(0, REG_NODE_ADDR_LO), 32'h0000_1234, err);
    wr(REG_COMMIT, 32'h01, err);
    wait_cycles(3);
    check(dut.round[0], "address change starts a round in domain 0");
    expect_read(REG_COMMIT, 32'h02, "port 1 pending in the round");

    fork
      wr(REG_COMMIT, 32'h02, err);
      begin
        @(negedge clk);
        busy[1] = 1'b0;
      end
    join
    check(!err, "COMMIT of port 1 accepted");
    wait(!dut.round[0]);
    wait_cycles(4);
    expect_read(REG_COMMIT, 32'h0, "nothing left pending");
    check(cfg.set[1][cfg.idx[1]].default_prio == 3'd5, "port 1 shadow applied after the round");
  endtask

  task automatic test_counters(input int reads, input int percent);
    event_percent = percent;
    repeat (reads) begin
      int p;
      int k;
      int unsigned expected;
      logic [31:0] data;
      bit err;
      wait_cycles($urandom_range(40));
      p = $urandom_range(NUM_PORTS - 1);
      k = $urandom_range(NumCounters - 1);
      // the expected value is taken at the setup edge inside apb()
      fork
        rd(cnt_reg(p, k), data, err);
        begin
          @(negedge clk);
          expected = model_prev[p][model_index(k)];
        end
      join
      check(!err && data == expected,
            $sformatf("counter port %0d index %0d = %0d, model %0d", p, k, data, expected));
    end
    event_percent = 0;
  endtask

  // The counter RAM is preloaded near the top so that the wrap is reached. The
  // word is written on two falling edges in a row, because a slot that read it
  // just before the first write would otherwise put the old value back.
  task automatic test_counter_wrap();
    bit err;
    logic [31:0] data;
    wait_cycles(300);
    repeat (2) begin
      dut.u_counters.u_ram.g_flops.mem[{3'd2, 5'd0}] = 32'hFFFF_FFF0;
      model[2][model_index(0)] = 32'hFFFF_FFF0;
      model_prev[2][model_index(0)] = 32'hFFFF_FFF0;
      wait_cycles(1);
    end
    expect_read(cnt_reg(2, 0), 32'hFFFF_FFF0, "preloaded counter");
    wr(REG_IRQ_STATUS, 32'h1F, err);
    expect_read(REG_IRQ_STATUS, 32'h0, "no interrupt before the wrap");
    test_counters(60, 100);
    expect_read(REG_IRQ_STATUS, 32'h8, "COUNTER_WRAP");
    rd(cnt_reg(2, 0), data, err);
    check(data < 32'h1000, $sformatf("counter wrapped to %0d", data));
  endtask

  // PEER DELAY REGISTERS
  // Settings go out as pdelay_cfg, results come in on pdelay_sts, and the
  // rewriters get LINK_DELAY unless the port's measurement is valid and not
  // overridden.
  task automatic test_pdelay();
    bit err;
    logic [31:0] delay_reg[NUM_GMII];
    pdelay_sts_t sts;
    expect_read(BLK_PDELAY_BASE + REG_PD_CTRL, 32'h0, "PD_CTRL reset");
    expect_read(BLK_PDELAY_BASE + REG_PD_INTERVAL, 32'd1_000_000, "PD_INTERVAL reset");
    expect_read(BLK_PDELAY_BASE + REG_PD_FILTER, 32'h3, "PD_FILTER reset");
    expect_read(BLK_PDELAY_BASE + REG_PD_LOST_LIMIT, 32'h3, "PD_LOST_LIMIT reset");
    expect_read(BLK_PDELAY_BASE + REG_PD_VALID, 32'h0, "PD_VALID reset");
    check(pdelay_cfg == '{enable: '0, link_override: '0, interval_us: 21'd1_000_000, shift: 3'd3,
                          lost_limit: 8'd3}, "pdelay_cfg after reset");

    wr(BLK_PDELAY_BASE + REG_PD_CTRL, 32'hFFFF_FFFF, err);
    expect_read(BLK_PDELAY_BASE + REG_PD_CTRL, 32'h3F3F, "PD_CTRL all ones");
    wr(BLK_PDELAY_BASE + REG_PD_CTRL, 32'h0000_1200, err, 4'b0010);
    expect_read(BLK_PDELAY_BASE + REG_PD_CTRL, 32'h123F, "PD_CTRL byte 1 only");
    check(pdelay_cfg.enable == 6'h3F && pdelay_cfg.link_override == 6'h12, "pdelay_cfg enable and override");
    wr(BLK_PDELAY_BASE + REG_PD_INTERVAL, 32'hFFFF_FFFF, err);
    expect_read(BLK_PDELAY_BASE + REG_PD_INTERVAL, 32'h1F_FFFF, "PD_INTERVAL all ones");
    wr(BLK_PDELAY_BASE + REG_PD_INTERVAL, 32'd50, err);
    wr(BLK_PDELAY_BASE + REG_PD_FILTER, 32'hFF, err);
    wr(BLK_PDELAY_BASE + REG_PD_LOST_LIMIT, 32'h1_0005, err);
    expect_read(BLK_PDELAY_BASE + REG_PD_FILTER, 32'h7, "PD_FILTER all ones");
    expect_read(BLK_PDELAY_BASE + REG_PD_LOST_LIMIT, 32'h5, "PD_LOST_LIMIT");
    check(pdelay_cfg.interval_us == 21'd50 && pdelay_cfg.shift == 3'd7 &&
          pdelay_cfg.lost_limit == 8'd5, "pdelay_cfg settings");
    wr(BLK_PDELAY_BASE + REG_PD_CTRL, 32'h0, err);

    // results
    sts = '0;
    sts.valid = 6'b10_0101;
    for (int p = 0; p < NUM_GMII; p++) begin
      sts.port[p] = '{delay: $urandom, sample: $urandom, req_sent: $urandom, resp_rcvd: $urandom,
                      resp_missed: $urandom, two_step: $urandom, resp_sent: $urandom,
                      multi_resp: $urandom};
    end
    pdelay_sts = sts;
    expect_read(BLK_PDELAY_BASE + REG_PD_VALID, 32'h25, "PD_VALID");
    for (int p = 0; p < NUM_GMII; p++) begin
      expect_read(pd_reg(p, REG_PD_DELAY), sts.port[p].delay, "PD_DELAY");
      expect_read(pd_reg(p, REG_PD_SAMPLE), sts.port[p].sample, "PD_SAMPLE");
      expect_read(pd_reg(p, REG_PD_REQ_SENT), sts.port[p].req_sent, "PD_REQ_SENT");
      expect_read(pd_reg(p, REG_PD_RESP_RCVD), sts.port[p].resp_rcvd, "PD_RESP_RCVD");
      expect_read(pd_reg(p, REG_PD_RESP_MISSED), sts.port[p].resp_missed, "PD_RESP_MISSED");
      expect_read(pd_reg(p, REG_PD_TWO_STEP), sts.port[p].two_step, "PD_TWO_STEP");
      expect_read(pd_reg(p, REG_PD_RESP_SENT), sts.port[p].resp_sent, "PD_RESP_SENT");
      expect_read(pd_reg(p, REG_PD_MULTI_RESP), sts.port[p].multi_resp, "PD_MULTI_RESP");
      begin
        logic [31:0] data;
        rd(port_reg(p, REG_PORT_STATUS), data, err);
        check(!err && data[REG_PORT_STATUS_LINK_DELAY_VALID_LSB] === sts.valid[p],
              $sformatf("PORT_STATUS.LINK_DELAY_VALID of port %0d", p));
      end
      wr(pd_reg(p, REG_PD_DELAY), 32'h0, err);
      check(!err, "write to PD_DELAY ignored without error");
    end

    // link delay selection
    for (int p = 0; p < NUM_GMII; p++) begin
      delay_reg[p] = $urandom;
      wr(port_reg(p, REG_LINK_DELAY), delay_reg[p], err);
    end
    wait_cycles(2);
    for (int p = 0; p < NUM_GMII; p++) begin
      check(cfg.tport[p].link_delay == (sts.valid[p] ? sts.port[p].delay : delay_reg[p]),
            $sformatf("port %0d link delay, measured valid %0d", p, sts.valid[p]));
      expect_read(port_reg(p, REG_LINK_DELAY), delay_reg[p], "LINK_DELAY reads the register");
    end
    wr(BLK_PDELAY_BASE + REG_PD_CTRL, 32'h0100, err);
    wait_cycles(2);
    check(cfg.tport[0].link_delay == delay_reg[0], "override of port 0");
    check(cfg.tport[2].link_delay == sts.port[2].delay, "no override of port 2");
    sts.valid = '0;
    pdelay_sts = sts;
    wait_cycles(2);
    check(cfg.tport[2].link_delay == delay_reg[2], "invalid measurement of port 2");
    wr(BLK_PDELAY_BASE + REG_PD_CTRL, 32'h0, err);
  endtask

  // Servo, best-master and generator registers: reset values from the register table,
  // writable fields, the settings the units see, status and counters.
  // Shadow writes stay off clock_id until CLOCK_COMMIT, which moves both words in the cycle
  // after its setup phase
  task automatic test_clock_id();
    bit err;
    logic [63:0] seen;
    check(clock_id == 64'h0, "clock identity zero after reset");
    expect_read(BLK_CLOCK_BASE + REG_ACTIVE_CLOCK_ID_HI, 32'h0, "ACTIVE_CLOCK_ID_HI reset");
    expect_read(BLK_CLOCK_BASE + REG_CLOCK_ID_LO, 32'h0, "CLOCK_ID_LO reset");
    wr(BLK_CLOCK_BASE + REG_CLOCK_ID_HI, 32'hAABB_CCDD, err);
    wr(BLK_CLOCK_BASE + REG_CLOCK_ID_LO, 32'h1122_3344, err);
    expect_read(BLK_CLOCK_BASE + REG_CLOCK_ID_HI, 32'hAABB_CCDD, "CLOCK_ID_HI shadow");
    expect_read(BLK_CLOCK_BASE + REG_ACTIVE_CLOCK_ID_LO, 32'h0, "ACTIVE_CLOCK_ID_LO before commit");
    check(clock_id == 64'h0, "clock identity moved by a shadow write");

    // The commit, followed cycle by cycle
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = BLK_CLOCK_BASE + REG_CLOCK_COMMIT;
    pwdata  = 32'h1;
    pstrb   = 4'hF;
    seen    = clock_id;
    check(seen == 64'h0, "clock identity changed before the commit's setup edge");
    @(negedge clk);
    penable = 1'b1;
    seen    = clock_id;
    check(seen == 64'hAABB_CCDD_1122_3344, $sformatf(
          "clock identity %016h in the access cycle of CLOCK_COMMIT", seen));
    check(pready && !pslverr, "CLOCK_COMMIT completes without error in one access cycle");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    expect_read(BLK_CLOCK_BASE + REG_ACTIVE_CLOCK_ID_HI, 32'hAABB_CCDD, "ACTIVE_CLOCK_ID_HI");
    expect_read(BLK_CLOCK_BASE + REG_ACTIVE_CLOCK_ID_LO, 32'h1122_3344, "ACTIVE_CLOCK_ID_LO");
    expect_read(BLK_CLOCK_BASE + REG_CLOCK_COMMIT, 32'h0, "CLOCK_COMMIT reads zero");

    // Strobes on the shadow pair, a commit without bit 0, read-only active words
    wr(BLK_CLOCK_BASE + REG_CLOCK_ID_LO, 32'h5566_7788, err, 4'b0010);
    expect_read(BLK_CLOCK_BASE + REG_CLOCK_ID_LO, 32'h1122_7744, "CLOCK_ID_LO byte strobe");
    wr(BLK_CLOCK_BASE + REG_CLOCK_COMMIT, 32'hFFFF_FFFE, err);
    check(clock_id == 64'hAABB_CCDD_1122_3344, "a commit write without bit 0 moved the identity");
    wr(BLK_CLOCK_BASE + REG_ACTIVE_CLOCK_ID_HI, 32'h0, err);
    check(!err && clock_id == 64'hAABB_CCDD_1122_3344, "write to ACTIVE_CLOCK_ID_HI took effect");
    wr(BLK_CLOCK_BASE + REG_CLOCK_COMMIT, 32'h1, err, 4'b0001);
    check(!err && clock_id == 64'hAABB_CCDD_1122_7744, "second commit");
  endtask

  task automatic test_clock();
    bit err;
    logic [31:0] data;
    expect_read(BLK_SERVO_BASE + REG_SERVO_CTRL, REG_SERVO_CTRL_RESET, "SERVO_CTRL reset");
    expect_read(BLK_SERVO_BASE + REG_SERVO_WINDOW, REG_SERVO_WINDOW_RESET, "SERVO_WINDOW reset");
    expect_read(BLK_SERVO_BASE + REG_SERVO_KP, 32'h100, "SERVO_KP reset");
    expect_read(BLK_SERVO_BASE + REG_SERVO_FREQ_LIMIT, REG_SERVO_FREQ_LIMIT_RESET,
                "SERVO_FREQ_LIMIT reset");
    expect_read(BLK_BMC_BASE + REG_BMC_DATASET, 32'h80FE_F880, "BMC_DATASET reset");
    expect_read(BLK_BMC_BASE + REG_BMC_TICK, 32'h9C3F, "BMC_TICK reset");
    expect_read(BLK_GEN_BASE + REG_GEN_SYNC_PERIOD, 32'd400_000_000, "GEN_SYNC_PERIOD reset");
    expect_read(BLK_GEN_BASE + REG_GEN_DST_MAC_HI, 32'h011B, "GEN_DST_MAC_HI reset");
    check(servo_cfg.step && !servo_cfg.enable && servo_cfg.kp == 16'h100 && servo_cfg.ki == 16'd110,
          "servo settings after reset");
    check(!bmc_cfg.enable && bmc_cfg.priority1 == 8'd128 && bmc_cfg.clock_class == 8'd248,
          "best-master settings after reset");
    check(!gen_cfg.enable && gen_cfg.dst_mac == 48'h011B_1900_0000 && gen_cfg.utc_offset == 16'd37,
          "generator settings after reset");

    wr(BLK_SERVO_BASE + REG_SERVO_CTRL, 32'hFFFF_FFFF, err);
    expect_read(BLK_SERVO_BASE + REG_SERVO_CTRL, 32'h00FF_3F0F, "SERVO_CTRL all ones");
    check(servo_cfg.enable && servo_cfg.any_gm && servo_from_bmc && servo_cfg.ports == 6'h3F &&
          servo_cfg.domain == 8'hFF, "servo settings written");
    wr(BLK_SERVO_BASE + REG_SERVO_KI, 32'h000A_1234, err);
    check(servo_cfg.ki == 16'h1234 && servo_cfg.ki_shift == 4'hA, "servo rate gain and shift");
    wr(BLK_SERVO_BASE + REG_SERVO_GM_HI, 32'h0011_2233, err);
    wr(BLK_SERVO_BASE + REG_SERVO_GM_LO, 32'h4455_6677, err, 4'b0001);
    check(servo_cfg.gm == 64'h0011_2233_0000_0077, "servo grandmaster, byte strobes");
    wr(BLK_BMC_BASE + REG_BMC_BUCKET, 32'hFFFF_FFFF, err);
    expect_read(BLK_BMC_BASE + REG_BMC_BUCKET, 32'hFFFF_00FF, "BMC_BUCKET all ones");
    expect_error(0, BLK_BMC_BASE + 16'h0004, "former BMC_CLOCK_ID_HI");
    test_clock_id();
    wr(BLK_GEN_BASE + REG_GEN_CTRL, 32'h0201_00F1, err);
    check(gen_cfg.enable && gen_cfg.transport_specific == 4'hF && gen_cfg.announce_log_interval == 8'h01
          && gen_cfg.domain == 8'h02 && !gen_cfg.two_step, "generator control");
    wr(BLK_GEN_BASE + REG_GEN_CTRL, 32'h0201_00FF, err);
    expect_read(BLK_GEN_BASE + REG_GEN_CTRL, 32'h0201_00F3, "GEN_CTRL, bits 3:2 unused");
    check(gen_cfg.enable && gen_cfg.two_step && gen_cfg.transport_specific == 4'hF,
          "generator two-step setting");

    // status and counters
    servo_offset = -32'sd1234;
    servo_freq = 32'sd5678;
    bmc_gm = 64'h0102_0304_0506_0708;
    grandmaster = 1'b1;
    for (int p = 0; p < NUM_GMII; p++) bmc_state[p] = ptp_port_state_e'(p % 5);
    expect_read(BLK_SERVO_BASE + REG_SERVO_OFFSET, 32'hFFFF_FB2E, "SERVO_OFFSET");
    expect_read(BLK_SERVO_BASE + REG_SERVO_FREQ, 32'd5678, "SERVO_FREQ");
    expect_read(BLK_BMC_BASE + REG_BMC_GM_LO, 32'h0506_0708, "BMC_GM_LO");
    expect_read(BLK_BMC_BASE + REG_BMC_STATE, 32'h0100_4688, "BMC_STATE");
    @(negedge clk);
    servo_evt = '{
        sample: 1'b1, pair: 1'b1, fu_lost: 1'b0, large_offset: 1'b1, step: 1'b0, bad_origin: 1'b0
    };
    bmc_evt = '{taken: 6'b10_1101, rate_drop: 6'b00_0011, changed: 6'b00_0100, gm_change: 1'b1};
    gen_evt = '{sync_sent: 1'b1, follow_up_sent: 1'b1, announce_sent: 1'b0, late: 1'b1};
    repeat (3) @(negedge clk);
    servo_evt = '0;
    bmc_evt = '0;
    gen_evt = '0;
    expect_read(BLK_SERVO_BASE + REG_SERVO_SAMPLES, 32'd3, "SERVO_SAMPLES");
    expect_read(BLK_SERVO_BASE + REG_SERVO_STEPS, 32'd0, "SERVO_STEPS");
    expect_read(BLK_BMC_BASE + REG_BMC_TAKEN, 32'd12, "BMC_TAKEN counts every port");
    expect_read(BLK_BMC_BASE + REG_BMC_RATE_DROPS, 32'd6, "BMC_RATE_DROPS");
    expect_read(BLK_BMC_BASE + REG_BMC_GM_CHANGES, 32'd3, "BMC_GM_CHANGES");
    expect_read(BLK_GEN_BASE + REG_GEN_LATE, 32'd3, "GEN_LATE");
    wr(BLK_GEN_BASE + REG_GEN_LATE, 32'h0, err);
    check(!err, "write to a counter ignored without error");
    expect_read(BLK_GEN_BASE + REG_GEN_LATE, 32'd3, "GEN_LATE kept");
    expect_read(BLK_GEN_BASE + REG_GEN_FOLLOW_UP_SENT, 32'd3, "GEN_FOLLOW_UP_SENT");
    expect_read(BLK_GEN_BASE + REG_GEN_ANNOUNCE_SENT, 32'd0, "GEN_ANNOUNCE_SENT");
    expect_error(1'b0, BLK_GEN_BASE + 16'h0034, "address past the generator counters");
    expect_error(1'b0, BLK_SERVO_BASE + 16'h00FC, "hole in the servo block");
    expect_error(1'b0, 16'h4C00, "address past the generator block");
    wr(BLK_SERVO_BASE + REG_SERVO_CTRL, REG_SERVO_CTRL_RESET, err);
    wr(BLK_GEN_BASE + REG_GEN_CTRL, 32'h0, err);
  endtask

  initial begin
    do_reset(5);
    test_reset_values();
    test_pdelay();
    test_clock();
    do_reset(5);
    test_reset_values();
    test_rw_and_strobes();
    test_errors();
    test_irq();
    test_time();
    test_commit();
    test_epoch_round();
    test_counters(400, 30);
    test_counters(200, 100);
    test_counter_wrap();
    test_proxy();
    test_sup();
    test_xg();

    // Core reset in mid-traffic, then an access in the first cycle after reset.
    event_percent = 50;
    wait_cycles(50);
    do_reset(4);
    event_percent = 0;
    test_reset_values();
    test_counters(100, 60);
    test_commit_meets_round();

    $display("csr: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("csr test failed");
    $finish;
  end

  initial begin
    #2ms;
    $display("csr: timeout");
    $error("csr test timed out");
    $finish;
  end

endmodule
