// Top-level testbench: one or more switches, a test chosen by +test and +seed.
module tb_top;
  timeunit 1ns; timeprecision 1fs;
  import rsp_pkg::*;
  import rsp_tb_pkg::*;

  parameter int NUM_NODES = 1;
  parameter bit RING = 1'b0;

  rsp_switch_harness #(
      .NUM_NODES(NUM_NODES),
      .RING     (RING)
  ) harness ();

  rsp_watchdog watchdog (.clk(harness.gen_node[0].node_if.clk));

  `include "tests/rsp_tests.svh"

  task automatic end_test();
    rsp_tb_stimulus::close();
    for (int k = 0; k < rsp_tb_env::num_nodes; k++) begin
      for (int p = 0; p < NUM_GMII; p++) rsp_tb_env::phy(k, p).close_pcap();
      rsp_tb_env::xphy(k).close_pcap();
    end
    if (rsp_tb_log::errors == 0) begin
      $display("TEST %s PASSED", rsp_tb_log::test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", rsp_tb_log::test_name, rsp_tb_log::errors);
      $fatal(1, "test failed");
    end
  endtask

  initial begin
    string       name;
    string       dir;
    int unsigned seed;
    longint      cycles;
    bit          found;

    if (!$value$plusargs("test=%s", name)) begin
      $display("TEST none FAILED: no +test=NAME given");
      $fatal(1, "no test");
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rsp_tb_log::test_name = name;
    rsp_tb_env::seed = seed;
    if (!$value$plusargs("rundir=%s", dir)) dir = $sformatf("build/tests/%s@%0d", name, seed);
    rsp_tb_env::run_dir = dir;
    void'($system({"mkdir -p ", dir}));
    rsp_tb_stimulus::open(dir);
    rsp_tb_stimulus::line($sformatf("test %s seed %0d", name, seed));
    void'($urandom(seed));

    // Models register themselves at time zero
    #1ns;
    harness.start();
    found = select_test(name);
    if ($value$plusargs("cycles=%d", cycles)) rsp_tb_env::budget = cycles;
    if (!found) rsp_tb_log::error($sformatf("no test named %s", name));
    else run_test(name);
    end_test();
  end
endmodule
