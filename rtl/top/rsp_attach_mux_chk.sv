// Assertions bound to the port 4 attachment mux.
module rsp_attach_mux_chk (
    input logic clk,
    input logic rst_n,
    input logic attach,
    input logic selected,
    input logic quiet,
    input logic tx_frame_open,
    input logic rx_frame_open,
    input logic core_rx_valid,
    input logic core_tx_ready,
    input logic gmii_tx_valid,
    input logic xg_tx_valid,
    input logic gmii_rx_open,
    input logic xg_rx_open
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SELECTION
  a_select_after_quiet :
  assert property (selected != $past(selected) |-> $past(quiet) && selected == $past(attach));
  a_select_at_frame_boundary :
  assert property (selected != $past(selected) |-> !$past(tx_frame_open) && !$past(rx_frame_open));

  // QUIET CYCLE
  a_quiet_no_receive :
  assert property (quiet |-> !core_rx_valid);
  a_quiet_no_transmit :
  assert property (quiet |-> !core_tx_ready && !gmii_tx_valid && !xg_tx_valid);

  // UNSELECTED MAC
  a_one_transmitter :
  assert property (!(gmii_tx_valid && xg_tx_valid));
  a_gmii_idle_when_unselected :
  assert property (selected |-> !gmii_tx_valid && !gmii_rx_open);
  a_xgmii_idle_when_unselected :
  assert property (!selected |-> !xg_tx_valid && !xg_rx_open);

endmodule

bind rsp_attach_mux rsp_attach_mux_chk u_attach_mux_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .attach       (attach),
    .selected     (selected),
    .quiet        (quiet),
    .tx_frame_open(tx_frame_open),
    .rx_frame_open(rx_frame_open),
    .core_rx_valid(rx_o.valid),
    .core_tx_ready(tx_i.ready),
    .gmii_tx_valid(gmii_tx.valid),
    .xg_tx_valid  (xg_tx.valid),
    .gmii_rx_open (gmii_rx_open),
    .xg_rx_open   (xg_rx_open)
);
