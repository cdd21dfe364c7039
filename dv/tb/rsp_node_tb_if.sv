// Clock, resets and side outputs of one switch in the testbench.
interface rsp_node_tb_if;
  timeunit 1ns; timeprecision 1fs;
  import rsp_pkg::*;

  logic                clk;
  logic                rst_n;
  logic [NUM_GMII-1:0] rx_rst_n;
  logic [NUM_GMII-1:0] tx_rst_n;
  logic                xgmii_rx_rst_n;
  logic                xgmii_tx_rst_n;
  logic                pps;
  logic                sample_pulse;
  logic                irq;
endinterface
