// The XGMII of port 4 as the testbench sees it, both directions.
interface rsp_xgmii_tb_if;
  timeunit 1ns; timeprecision 1fs;

  // DRIVEN BY THE PHY MODEL
  logic        rx_clk;
  logic [63:0] rxd;
  logic [ 7:0] rxc;
  logic        tx_clk;

  // TRANSMIT LINES FROM THE SWITCH
  logic [63:0] txd;
  logic [ 7:0] txc;
endinterface
