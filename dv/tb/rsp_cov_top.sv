// Cover points at the switch's ports: commit timing, false trailers and clock corner cases.
module rsp_cov_top
  import rsp_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [NUM_GMII-1:0]       gmii_rx_clk,
    input logic [NUM_GMII-1:0][7:0]  gmii_rxd,
    input logic [NUM_GMII-1:0]       gmii_rx_dv,
    input logic [NUM_GMII-1:0]       gmii_tx_clk,
    input logic [NUM_GMII-1:0]       gmii_tx_en,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [15:0]               paddr,
    input logic [31:0]               pwdata,
    input logic                      pready,
    input logic                      pslverr,
    input logic [NUM_GMII-1:0][2:0]  mode,
    input logic [3:0]                follow_up,
    input logic [3:0]                step_timeout,
    input logic [NUM_GMII-1:0]       rate_drop
);

  localparam int HeaderBytes = 22;  // addresses, VLAN and HSR tags, EtherType
  localparam int RxTailCycles = 64;  // core cycles an end record may still be in flight
  localparam int TxGapCycles = 40;  // core cycles of the inter-frame gap
  localparam int PhaseIdle = 0;
  localparam int PhasePreamble = 1;
  localparam int PhaseHeader = 2;
  localparam int PhasePayload = 3;
  localparam int PhaseTail = 4;

  // COMMIT TIMING
  // Phase of each direction of a named port when a COMMIT write completes, as direction * 8 + phase
  covergroup cg_commit_phase with function sample (int unsigned dir_phase);
    option.per_instance = 0;
    cp_dir_phase: coverpoint dir_phase {
      bins rx_idle = {0};
      bins rx_preamble = {1};
      bins rx_header = {2};
      bins rx_payload = {3};
      bins rx_end = {4};
      bins tx_idle = {8};
      bins tx_preamble = {9};
      bins tx_header = {10};
      bins tx_payload = {11};
      bins tx_gap = {12};
    }
  endgroup

  // CORNER CASES
  covergroup cg_corner_top with function sample (int unsigned corner);
    option.per_instance = 0;
    cp_corner: coverpoint corner {
      bins follow_up_on_other_port = {0};
      bins false_trailer_on_lan = {1};
      bins commit_mid_transmission = {2};
      bins announce_storm = {3};
    }
  endgroup

  cg_commit_phase commit_cg = new();
  cg_corner_top   corner_cg = new();

  // The simulator writes no coverage database, so every sample is also tallied and printed
  // at the end as COVER lines.
  int unsigned tally[string];

  function automatic void sample_commit(int unsigned value);
    commit_cg.sample(value);
    tally[$sformatf("cg_commit_phase %0d", value)]++;
  endfunction

  function automatic void sample_corner(int unsigned value);
    corner_cg.sample(value);
    tally[$sformatf("cg_corner_top %0d", value)]++;
  endfunction

  final begin
    foreach (tally[key]) $display("COVER %s %0d", key, tally[key]);
  end

  longint                cycle;
  longint                rx_end_at    [NUM_GMII];
  longint                tx_end_at    [NUM_GMII];
  longint                follow_up_at [4];
  logic   [NUM_GMII-1:0] rx_dv_q;
  logic   [NUM_GMII-1:0] tx_en_q;
  int                    rx_line      [NUM_GMII];  // phase while the line is active
  int                    tx_line      [NUM_GMII];

  // LINE SIDE
  for (genvar p = 0; p < NUM_GMII; p++) begin : g_line
    logic        sfd;
    int          rx_bytes;
    int          tx_bytes;
    logic [79:0] last;  // last ten bytes, newest in [7:0]

    always @(posedge gmii_rx_clk[p]) begin
      if (!gmii_rx_dv[p]) begin
        if (sfd && rx_bytes >= 24 && mode[p] == MODE_PRP && p < 4) begin
          automatic logic [15:0] suffix = last[47:32];
          automatic logic [3:0] lan_id = last[63:60];
          automatic int lsdu = int'(last[59:48]);
          automatic int length = rx_bytes - 4;
          if (suffix == 16'h88FB && (lan_id == 4'hA || lan_id == 4'hB)
              && lsdu != length - 14 && lsdu != length - 18) begin
            sample_corner(1);
          end
        end
        sfd      <= 1'b0;
        rx_bytes <= 0;
      end else if (!sfd) begin
        if (gmii_rxd[p] == 8'hD5) sfd <= 1'b1;
      end else begin
        rx_bytes <= rx_bytes + 1;
        last     <= {last[71:0], gmii_rxd[p]};
      end
    end

    always @(posedge gmii_tx_clk[p]) begin
      tx_bytes <= gmii_tx_en[p] ? tx_bytes + 1 : 0;
    end

    // The preamble and SFD take the first eight bytes on the transmit side
    assign rx_line[p] = !sfd ? PhasePreamble
        : (rx_bytes < HeaderBytes) ? PhaseHeader : PhasePayload;
    assign tx_line[p] = (tx_bytes < 8) ? PhasePreamble
        : (tx_bytes < 8 + HeaderBytes) ? PhaseHeader : PhasePayload;
  end

  function automatic int rx_phase(int p);
    if (gmii_rx_dv[p]) return rx_line[p];
    return (rx_end_at[p] != 0 && cycle - rx_end_at[p] < RxTailCycles) ? PhaseTail : PhaseIdle;
  endfunction

  function automatic int tx_phase(int p);
    if (gmii_tx_en[p]) return tx_line[p];
    return (tx_end_at[p] != 0 && cycle - tx_end_at[p] < TxGapCycles) ? PhaseTail : PhaseIdle;
  endfunction

  // CORE SIDE
  always @(posedge clk) begin
    cycle   <= cycle + 1;
    rx_dv_q <= gmii_rx_dv;
    tx_en_q <= gmii_tx_en;
    for (int p = 0; p < NUM_GMII; p++) begin
      if (rx_dv_q[p] && !gmii_rx_dv[p]) rx_end_at[p] <= cycle;
      if (tx_en_q[p] && !gmii_tx_en[p]) tx_end_at[p] <= cycle;
    end

    if (rst_n) begin
      if (psel && penable && pwrite && pready && !pslverr && paddr == rsp_reg_pkg::REG_COMMIT) begin
        for (int p = 0; p < NUM_GMII; p++) begin
          if (pwdata[p]) begin
            sample_commit(rx_phase(p));
            sample_commit(8 + tx_phase(p));
            if (tx_phase(p) == PhasePayload) sample_corner(2);
          end
        end
      end

      // A Sync held on one ring port expires while its pair partner saw the later Follow_Up
      for (int p = 0; p < 4; p++) begin
        if (follow_up[p]) follow_up_at[p] <= cycle;
        if (step_timeout[p] && follow_up_at[p^1] > follow_up_at[p]) sample_corner(0);
      end

      if (rate_drop != '0) sample_corner(3);
    end
  end

endmodule

bind rsp_top rsp_cov_top u_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .gmii_rx_clk (gmii_rx_clk),
    .gmii_rxd    (gmii_rxd),
    .gmii_rx_dv  (gmii_rx_dv),
    .gmii_tx_clk (gmii_tx_clk),
    .gmii_tx_en  (gmii_tx_en),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .mode        ({active_set[5].mode, active_set[4].mode, active_set[3].mode,
                   active_set[2].mode, active_set[1].mode, active_set[0].mode}),
    .follow_up   ({
        hdr[3].valid && hdr[3].ready && hdr[3].rec.ptp && hdr[3].rec.ptp_msg == PTP_FOLLOW_UP,
        hdr[2].valid && hdr[2].ready && hdr[2].rec.ptp && hdr[2].rec.ptp_msg == PTP_FOLLOW_UP,
        hdr[1].valid && hdr[1].ready && hdr[1].rec.ptp && hdr[1].rec.ptp_msg == PTP_FOLLOW_UP,
        hdr[0].valid && hdr[0].ready && hdr[0].rec.ptp && hdr[0].rec.ptp_msg == PTP_FOLLOW_UP
    }),
    .step_timeout({step_evt[3].timeout, step_evt[2].timeout, step_evt[1].timeout,
                   step_evt[0].timeout}),
    .rate_drop   (bmc_evt.rate_drop)
);
