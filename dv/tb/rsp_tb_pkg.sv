// Testbench classes: frames, pcap writer, PHY, APB and AXI4-Stream models.
package rsp_tb_pkg;
  timeunit 1ns; timeprecision 1fs;

  `include "rsp_tb_regs.svh"
  `include "rsp_tb_log.svh"
  `include "rsp_frame.svh"
  `include "rsp_tb_stimulus.svh"
  `include "rsp_pcap.svh"
  `include "rsp_phy.svh"
  `include "rsp_gmii_phy.svh"
  `include "rsp_xgmii_phy.svh"
  `include "rsp_apb_master.svh"
  `include "rsp_axis_packet.svh"
  `include "rsp_axis_source.svh"
  `include "rsp_axis_sink.svh"
  `include "rsp_node.svh"
  `include "rsp_tb_env.svh"
endpackage
