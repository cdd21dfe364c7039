// Cover points seen by forwarding: pair modes, QuadBox roles, PTP messages and queue credit.
module rsp_cov_fwd
  import rsp_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic       [ NUM_PORTS-1:0]                 hdr_valid,
    input logic       [ NUM_PORTS-1:0]                 hdr_ready,
    input hdr_rec_t                                    hdr_rec    [NUM_PORTS],
    input cfg_port_t                                   sets       [NUM_PORTS][2],
    input cfg_port_t                                   active     [NUM_PORTS],
    input logic       [ NUM_PORTS-1:0][NUM_QCLASS-1:0] credit,
    input logic                                        enq_valid,
    input logic                                        enq_ready,
    input enq_t                                        enq_entry,
    input logic                                        req_valid,
    input logic                                        req_ready,
    input dup_req_t                                    req
);

  localparam int KindRing = 0;
  localparam int KindLan = 1;
  localparam int KindInterlink = 2;
  localparam int KindHost = 3;

  // PAIR MODES
  // Mode of the pair at the header of a frame on one of its ports, as pair * 8 + mode
  covergroup cg_pair_mode with function sample (int unsigned pair_mode);
    option.per_instance = 0;
    cp_pair_mode: coverpoint pair_mode {
      bins pair0_hsr = {0};
      bins pair0_prp = {1};
      bins pair0_hsr_san = {2};
      bins pair0_hsr_prp = {3};
      bins pair0_quadbox = {4};
      bins pair1_hsr = {8};
      bins pair1_prp = {9};
      bins pair1_hsr_san = {10};
      bins pair1_hsr_prp = {11};
      bins pair1_quadbox = {12};
    }
  endgroup

  // QUADBOX ROLES
  // Copy queued in QuadBox mode, as ingress * 8 + egress
  covergroup cg_quadbox_role with function sample (int unsigned route);
    option.per_instance = 0;
    cp_route: coverpoint route {
      bins p0_same_ring = {1};
      bins p0_other_ring_a = {2};
      bins p0_other_ring_b = {3};
      bins p0_host = {6};
      bins p1_same_ring = {8};
      bins p1_other_ring_a = {10};
      bins p1_other_ring_b = {11};
      bins p1_host = {14};
      bins p2_other_ring_a = {16};
      bins p2_other_ring_b = {17};
      bins p2_same_ring = {19};
      bins p2_host = {22};
      bins p3_other_ring_a = {24};
      bins p3_other_ring_b = {25};
      bins p3_same_ring = {26};
      bins p3_host = {30};
    }
  endgroup

  // PTP MESSAGES
  // Message type at the header, as port kind * 16 + messageType
  covergroup cg_ptp_type with function sample (int unsigned kind_type);
    option.per_instance = 0;
    cp_kind_type: coverpoint kind_type {
      bins ring_sync = {0};
      bins ring_delay_req = {1};
      bins ring_pdelay_req = {2};
      bins ring_pdelay_resp = {3};
      bins ring_follow_up = {8};
      bins ring_delay_resp = {9};
      bins ring_pdelay_resp_fu = {10};
      bins ring_announce = {11};
      bins ring_signaling = {12};
      bins ring_management = {13};
      bins lan_sync = {16};
      bins lan_delay_req = {17};
      bins lan_pdelay_req = {18};
      bins lan_pdelay_resp = {19};
      bins lan_follow_up = {24};
      bins lan_delay_resp = {25};
      bins lan_pdelay_resp_fu = {26};
      bins lan_announce = {27};
      bins lan_signaling = {28};
      bins lan_management = {29};
      bins interlink_sync = {32};
      bins interlink_delay_req = {33};
      bins interlink_pdelay_req = {34};
      bins interlink_pdelay_resp = {35};
      bins interlink_follow_up = {40};
      bins interlink_delay_resp = {41};
      bins interlink_pdelay_resp_fu = {42};
      bins interlink_announce = {43};
      bins interlink_signaling = {44};
      bins interlink_management = {45};
      bins host_sync = {48};
      bins host_delay_req = {49};
      bins host_pdelay_req = {50};
      bins host_pdelay_resp = {51};
      bins host_follow_up = {56};
      bins host_delay_resp = {57};
      bins host_pdelay_resp_fu = {58};
      bins host_announce = {59};
      bins host_signaling = {60};
      bins host_management = {61};
    }
  endgroup

  // QUEUE CREDIT
  // Class whose credit ran out on a port in service
  covergroup cg_queue_full with function sample (int unsigned qclass);
    option.per_instance = 0;
    cp_class: coverpoint qclass {
      bins ring = {0};
      bins linklocal = {1};
      bins gen = {2};
      bins local_ = {3};
    }
  endgroup

  // CORNER CASES
  covergroup cg_corner_fwd with function sample (int unsigned corner);
    option.per_instance = 0;
    cp_corner: coverpoint corner {
      bins seq_wrap = {0};
      bins bad_fcs_after_cut = {1};
    }
  endgroup

  cg_pair_mode    mode_cg = new();
  cg_quadbox_role role_cg = new();
  cg_ptp_type     ptp_cg = new();
  cg_queue_full   full_cg = new();
  cg_corner_fwd   corner_cg = new();

  // The simulator writes no coverage database, so every sample is also tallied and printed
  // at the end as COVER lines.
  int unsigned tally[string];

  function automatic void sample_mode(int unsigned value);
    mode_cg.sample(value);
    tally[$sformatf("cg_pair_mode %0d", value)]++;
  endfunction

  function automatic void sample_role(int unsigned value);
    role_cg.sample(value);
    tally[$sformatf("cg_quadbox_role %0d", value)]++;
  endfunction

  function automatic void sample_ptp(int unsigned value);
    ptp_cg.sample(value);
    tally[$sformatf("cg_ptp_type %0d", value)]++;
  endfunction

  function automatic void sample_full(int unsigned value);
    full_cg.sample(value);
    tally[$sformatf("cg_queue_full %0d", value)]++;
  endfunction

  function automatic void sample_corner(int unsigned value);
    corner_cg.sample(value);
    tally[$sformatf("cg_corner_fwd %0d", value)]++;
  endfunction

  final begin
    foreach (tally[key]) $display("COVER %s %0d", key, tally[key]);
  end

  logic [NUM_PORTS-1:0][NUM_QCLASS-1:0] credit_q;
  logic [3:0]                           high_seq;

  function automatic int port_kind(int port, mode_e mode);
    if (port == HOST_PORT) return KindHost;
    if (port >= 4) return KindInterlink;
    return (mode == MODE_PRP) ? KindLan : KindRing;
  endfunction

  // HEADER SAMPLES
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (hdr_valid[p] && hdr_ready[p]) begin
          automatic mode_e mode = sets[p][hdr_rec[p].cfg_set].mode;
          if (p != HOST_PORT) begin
            sample_mode(((p < 4) ? p / 2 : p - 4) * 8 + int'(mode));
          end
          if (hdr_rec[p].ptp && !hdr_rec[p].gen) begin
            sample_ptp(port_kind(p, mode) * 16 + int'(hdr_rec[p].ptp_msg));
          end

          // A wrap is a low number after a high one on the same port; mid-range numbers forget it
          if (p < 4 && hdr_rec[p].hsr) begin
            if (hdr_rec[p].hsr_seq >= 16'hFFF0) begin
              high_seq[p] <= 1'b1;
            end else if (hdr_rec[p].hsr_seq <= 16'h000F) begin
              if (high_seq[p]) sample_corner(0);
            end else if (hdr_rec[p].hsr_seq >= 16'h4000 && hdr_rec[p].hsr_seq < 16'hC000) begin
              high_seq[p] <= 1'b0;
            end
          end
        end
      end
    end else begin
      high_seq <= '0;
    end
  end

  // QUEUED COPIES AND TABLE REQUESTS
  always @(posedge clk) begin
    if (rst_n) begin
      if (enq_valid && enq_ready && enq_entry.action.ingress < 4
          && active[enq_entry.action.ingress].mode == MODE_QUADBOX) begin
        sample_role(int'(enq_entry.action.ingress) * 8 + int'(enq_entry.egress));
      end
      if (req_valid && req_ready && req.kind == DUP_UNDO && req.confirm != '0) begin
        sample_corner(1);
      end
    end
  end

  // Credit that falls while the port is in service, so the reset value does not count
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < NUM_QCLASS; c++) begin
          if (credit_q[p][c] && !credit[p][c] && active[p].enable) sample_full(c);
        end
      end
      credit_q <= credit;
    end else begin
      credit_q <= '0;
    end
  end

endmodule

bind rsp_fwd rsp_cov_fwd u_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .hdr_valid(hdr_valid),
    .hdr_ready(hdr_ready),
    .hdr_rec  (hdr_rec),
    .sets     (sets),
    .active   (active),
    .credit   (credit),
    .enq_valid(enq_valid),
    .enq_ready(enq_ready),
    .enq_entry(enq_entry),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req      (req)
);
