// Starts a netlist of rsp_top from unknown state and checks its control outputs after reset.
module rsp_netlist_reset_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int NumGmii = 6;
  localparam realtime CorePeriod = 2.5ns;
  localparam realtime GmiiPeriod = 8ns;
  localparam realtime XgmiiPeriod = 6.4ns;
  localparam int ResetCycles = 64;  // core cycles, over four cycles of every port clock
  localparam int CheckCycles = 6000;  // past the init phase of 4,352 cycles

  logic                    clk;
  logic                    rst_n;
  logic [NumGmii-1:0]      gmii_rx_clk;
  logic [NumGmii-1:0]      gmii_rx_rst_n;
  logic [NumGmii-1:0][7:0] gmii_rxd;
  logic [NumGmii-1:0]      gmii_rx_dv;
  logic [NumGmii-1:0]      gmii_rx_er;
  logic [NumGmii-1:0]      gmii_tx_clk;
  logic [NumGmii-1:0]      gmii_tx_rst_n;
  logic [NumGmii-1:0][7:0] gmii_txd;
  logic [NumGmii-1:0]      gmii_tx_en;
  logic [NumGmii-1:0]      gmii_tx_er;
  logic                    xgmii_rx_clk;
  logic                    xgmii_rx_rst_n;
  logic                    xgmii_tx_clk;
  logic                    xgmii_tx_rst_n;
  logic [       63:0]      xgmii_txd;
  logic [        7:0]      xgmii_txc;
  logic                    s_axis_tready;
  logic                    m_axis_tvalid;
  logic [       63:0]      m_axis_tdata;
  logic [        7:0]      m_axis_tkeep;
  logic                    m_axis_tlast;
  logic                    m_axis_tuser;
  logic [       31:0]      prdata;
  logic                    pready;
  logic                    pslverr;
  logic                    pps;
  logic                    sample_pulse;
  logic                    irq;
  logic                    checking;
  int                      errors;
  int                      checks;
  int                      unknown_count  [string];

  rsp_top dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .gmii_rx_clk   (gmii_rx_clk),
      .gmii_rx_rst_n (gmii_rx_rst_n),
      .gmii_rxd      (gmii_rxd),
      .gmii_rx_dv    (gmii_rx_dv),
      .gmii_rx_er    (gmii_rx_er),
      .gmii_tx_clk   (gmii_tx_clk),
      .gmii_tx_rst_n (gmii_tx_rst_n),
      .gmii_txd      (gmii_txd),
      .gmii_tx_en    (gmii_tx_en),
      .gmii_tx_er    (gmii_tx_er),
      .xgmii_rx_clk  (xgmii_rx_clk),
      .xgmii_rx_rst_n(xgmii_rx_rst_n),
      .xgmii_rxd     ({8{8'h07}}),
      .xgmii_rxc     (8'hFF),
      .xgmii_tx_clk  (xgmii_tx_clk),
      .xgmii_tx_rst_n(xgmii_tx_rst_n),
      .xgmii_txd     (xgmii_txd),
      .xgmii_txc     (xgmii_txc),
      .s_axis_tvalid (1'b0),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (64'd0),
      .s_axis_tkeep  (8'd0),
      .s_axis_tlast  (1'b0),
      .s_axis_tdest  (4'd0),
      .s_axis_tuser  (1'b0),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (1'b1),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tkeep  (m_axis_tkeep),
      .m_axis_tlast  (m_axis_tlast),
      .m_axis_tuser  (m_axis_tuser),
      .psel          (1'b0),
      .penable       (1'b0),
      .pwrite        (1'b0),
      .paddr         (16'd0),
      .pwdata        (32'd0),
      .pstrb         (4'd0),
      .pprot         (3'd0),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .pps           (pps),
      .sample_pulse  (sample_pulse),
      .irq           (irq)
  );

  // CLOCKS
  // The port clocks are spread in phase, as asynchronous PHYs would be.
  initial begin
    clk = 1'b0;
    forever #(CorePeriod / 2) clk = !clk;
  end

  for (genvar port = 0; port < NumGmii; port++) begin : g_port
    initial begin
      gmii_rx_clk[port] = 1'b0;
      gmii_tx_clk[port] = 1'b0;
      #(0.3ns * port);
      fork
        forever #(GmiiPeriod / 2) gmii_rx_clk[port] = !gmii_rx_clk[port];
        begin
          #(0.7ns);
          forever #(GmiiPeriod / 2) gmii_tx_clk[port] = !gmii_tx_clk[port];
        end
      join
    end
  end

  initial begin
    xgmii_rx_clk = 1'b0;
    xgmii_tx_clk = 1'b0;
    #(0.5ns);
    fork
      forever #(XgmiiPeriod / 2) xgmii_rx_clk = !xgmii_rx_clk;
      begin
        #(1.1ns);
        forever #(XgmiiPeriod / 2) xgmii_tx_clk = !xgmii_tx_clk;
      end
    join
  end

  assign gmii_rxd   = '0;
  assign gmii_rx_dv = '0;
  assign gmii_rx_er = '0;

  // RESET
  initial begin
    rst_n = 1'b0;
    gmii_rx_rst_n = '0;
    gmii_tx_rst_n = '0;
    xgmii_rx_rst_n = 1'b0;
    xgmii_tx_rst_n = 1'b0;
    checking = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    checking <= 1'b1;
    rst_n <= 1'b1;
    gmii_rx_rst_n <= '1;
    gmii_tx_rst_n <= '1;
    xgmii_rx_rst_n <= 1'b1;
    xgmii_tx_rst_n <= 1'b1;
  end

  // CHECKS
  // Outputs are sampled from the last reset cycle on, away from the clock edges.
  function automatic void check_known(string name, logic value);
    checks++;
    if ($isunknown(value)) begin
      errors++;
      if (!unknown_count.exists(name)) begin
        unknown_count[name] = 0;
        $error("%s unknown at %0t", name, $realtime);
      end
      unknown_count[name]++;
    end
  endfunction

  always @(negedge clk) begin
    if (checking) begin
      check_known("s_axis_tready", s_axis_tready);
      check_known("m_axis_tvalid", m_axis_tvalid);
      check_known("m_axis_tlast", m_axis_tlast);
      check_known("pready", pready);
      check_known("pslverr", pslverr);
      check_known("pps", pps);
      check_known("sample_pulse", sample_pulse);
      check_known("irq", irq);
    end
  end

  for (genvar port = 0; port < NumGmii; port++) begin : g_check
    always @(negedge gmii_tx_clk[port]) begin
      if (checking) begin
        check_known($sformatf("gmii_tx_en[%0d]", port), gmii_tx_en[port]);
        check_known($sformatf("gmii_tx_er[%0d]", port), gmii_tx_er[port]);
      end
    end
  end

  // The XGMII MAC is not selected after reset and must drive idle characters.
  always @(negedge xgmii_tx_clk) begin
    if (checking) begin
      check_known("xgmii_txc", ^xgmii_txc);
      check_known("xgmii_txd", ^xgmii_txd);
    end
  end

  initial begin
    wait (checking);
    repeat (CheckCycles) @(posedge clk);
    if (checks == 0) $error("no output was checked");
    if (errors == 0 && checks > 0) begin
      $display("%0d checks, every control output known after reset", checks);
      $display("1 passed, 0 failed");
    end else begin
      foreach (unknown_count[name]) begin
        $display("%s unknown in %0d checks", name, unknown_count[name]);
      end
      $display("%0d of %0d checks found an unknown output", errors, checks);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
