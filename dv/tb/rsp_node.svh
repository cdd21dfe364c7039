// API
//   sw = rsp_tb_env::node(node)
//   sw.clk_ppm                  offset of the core clock (400 MHz) in ppm
//   sw.power_up()               all resets low for a while, then released, each on its own clock
//   sw.reset_core(cycles)       core reset alone, released on a core clock edge
//   sw.reset_rx(port, cycles)   one port's receive reset alone, on its receive clock
//   sw.reset_tx(port, cycles)   one port's transmit reset alone, on its transmit clock
//   sw.reset_xgmii_rx(cycles), sw.reset_xgmii_tx(cycles)  the same for the XGMII of port 4
//   sw.cycles(n)                wait n core clock edges
//   sw.cycle_count              core clock edges since time 0
//   sw.released_at              the edge on which the last core reset was released
// A reset task returns in the time step that releases its reset, so a transfer or frame
// started right after the call is sampled on the first clock edge that sees the reset high.

class rsp_node;
  virtual rsp_node_tb_if vif;
  int                    node;
  real                   clk_ppm;
  longint                cycle_count;
  realtime               released_at;  // edge that released the last core reset
  rsp_gmii_phy           phys                                                   [rsp_pkg::NUM_GMII];
  rsp_xgmii_phy          xphy;

  function new(virtual rsp_node_tb_if vif, int node);
    this.vif = vif;
    this.node = node;
    vif.clk = 1'b0;
    vif.rst_n = 1'b0;
    vif.rx_rst_n = '0;
    vif.tx_rst_n = '0;
    vif.xgmii_rx_rst_n = 1'b0;
    vif.xgmii_tx_rst_n = 1'b0;
  endfunction

  task start();
    fork
      run_clock();
    join_none
  endtask

  task run_clock();
    forever begin
      #(1.25 / (1.0 + clk_ppm * 1.0e-6));
      vif.clk = ~vif.clk;
      if (vif.clk) cycle_count++;
    end
  endtask

  task cycles(int count);
    repeat (count) @(posedge vif.clk);
  endtask

  task power_up(int hold = 16);
    rsp_tb_stimulus::line($sformatf("n%0d power up, core clock %0.3f ppm", node, clk_ppm));
    vif.rst_n <= 1'b0;
    vif.rx_rst_n <= '0;
    vif.tx_rst_n <= '0;
    vif.xgmii_rx_rst_n <= 1'b0;
    vif.xgmii_tx_rst_n <= 1'b0;
    cycles(hold);
    for (int port = 0; port < rsp_pkg::NUM_GMII; port++) begin
      @(posedge phys[port].vif.line_clk);
      vif.rx_rst_n[port] <= 1'b1;
      @(posedge phys[port].vif.tx_clk);
      vif.tx_rst_n[port] <= 1'b1;
    end
    @(posedge xphy.vif.rx_clk);
    vif.xgmii_rx_rst_n <= 1'b1;
    @(posedge xphy.vif.tx_clk);
    vif.xgmii_tx_rst_n <= 1'b1;
    @(posedge vif.clk);
    vif.rst_n <= 1'b1;
    released_at = $realtime;
  endtask

  task reset_core(int hold = 8);
    rsp_tb_stimulus::line($sformatf("n%0d core reset %0d cycles", node, hold));
    @(posedge vif.clk);
    vif.rst_n <= 1'b0;
    cycles(hold);
    vif.rst_n <= 1'b1;
    released_at = $realtime;
  endtask

  task reset_rx(int port, int hold = 8);
    rsp_tb_stimulus::line($sformatf("n%0d p%0d receive reset %0d cycles", node, port, hold));
    @(posedge phys[port].vif.line_clk);
    vif.rx_rst_n[port] <= 1'b0;
    repeat (hold) @(posedge phys[port].vif.line_clk);
    vif.rx_rst_n[port] <= 1'b1;
  endtask

  task reset_tx(int port, int hold = 8);
    rsp_tb_stimulus::line($sformatf("n%0d p%0d transmit reset %0d cycles", node, port, hold));
    @(posedge phys[port].vif.tx_clk);
    vif.tx_rst_n[port] <= 1'b0;
    repeat (hold) @(posedge phys[port].vif.tx_clk);
    vif.tx_rst_n[port] <= 1'b1;
  endtask

  task reset_xgmii_rx(int hold = 8);
    rsp_tb_stimulus::line($sformatf("n%0d xg receive reset %0d cycles", node, hold));
    @(posedge xphy.vif.rx_clk);
    vif.xgmii_rx_rst_n <= 1'b0;
    repeat (hold) @(posedge xphy.vif.rx_clk);
    vif.xgmii_rx_rst_n <= 1'b1;
  endtask

  task reset_xgmii_tx(int hold = 8);
    rsp_tb_stimulus::line($sformatf("n%0d xg transmit reset %0d cycles", node, hold));
    @(posedge xphy.vif.tx_clk);
    vif.xgmii_tx_rst_n <= 1'b0;
    repeat (hold) @(posedge xphy.vif.tx_clk);
    vif.xgmii_tx_rst_n <= 1'b1;
  endtask
endclass
