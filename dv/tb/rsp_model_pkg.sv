package rsp_model_pkg;
  timeunit 1ns; timeprecision 1fs;
  import rsp_pkg::*;

  `include "rsp_model_frame.svh"
  `include "rsp_model_clock.svh"
  `include "rsp_model_servo.svh"
  `include "rsp_model_sup_frame.svh"
  `include "rsp_model_node.svh"
  `include "rsp_model_ptp.svh"
  `include "rsp_model_quadbox.svh"
  `include "rsp_model_prp.svh"
  `include "rsp_model_board.svh"
  `include "rsp_model_probe.svh"
  `include "rsp_ptp_peer.svh"
  `include "rsp_model_sup.svh"
  `include "rsp_model_reconfig.svh"
  `include "rsp_model_xg.svh"

endpackage
