// Forwarding rules of each pair mode, evaluated on one header or end record.
module rsp_fwd_rules
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;
(
    input rec_t rec,
    input frame_t frame,  // context of the record's port, left by its header record
    input cfg_port_t cfg_in,  // set the frame started under
    input cfg_port_t active[NUM_PORTS],  // active set of every port
    input logic [NUM_GMII-1:0] sup_to_host,  // supervision frames of the port reach the host
    output logic job_valid,
    output job_t job,
    output logic hold_valid,  // good two-step Sync, handed to the step converter instead
    output frame_t frame_next,  // context left for the end record
    output fwd_evt_t evt,  // ingress events of this record
    output logic learn_valid,  // source to learn in the proxy node table
    output logic learn_pair,
    output logic [47:0] learn_addr
);

  port_t      port;
  port_t      other;
  port_t      pair_a;
  port_t      pair_b;
  port_t      single;
  logic       admitted;
  logic       sole;
  logic       ptp_ring;
  logic       errored;
  logic       host_up;
  logic       other_up;
  port_mask_t other_bit;
  logic       host_domain;
  mode_e      pair_mode;
  logic       pair_a_up;
  logic       pair_b_up;
  logic       single_up;
  mode_e      single_mode;
  logic       single_tagged;  // a generator frame to this port gets an HSR tag
  logic       sup_host;  // the ingress port lets supervision frames reach the host
  logic       peer_delay;
  port_t      link;
  logic       link_up;
  port_t      ring_a;
  port_t      ring_b;
  logic       ring_a_up;
  logic       ring_b_up;
  port_mask_t link_bit;
  port_t      pair_link;
  logic       pair_link_up;
  logic       redbox_in;
  logic       redbox_pair;
  logic       redbox_link;
  mode_e      link_mode;
  logic       from_prp;
  logic       strip_rct;
  fmt_e       ring_to_link;
  logic       hold_kind;
  flen_t      hold_len;
  logic       quad_in;  // ring frame under a QuadBox set
  port_t      cross_a;  // ports of the other ring
  port_t      cross_b;
  logic       cross_a_up;
  logic       cross_b_up;
  port_mask_t cross_bits;
  port_mask_t cross_cand;
  port_mask_t hdr_cand;

  assign port = rec.last ? rec.fin.port : rec.hdr.port;
  assign admitted = rec.last ? rec.fin.admitted : rec.hdr.admitted;
  assign other = port ^ port_t'(1);
  assign pair_a = {1'b0, frame.host_dest[0], 1'b0};
  assign pair_b = {1'b0, frame.host_dest[0], 1'b1};
  assign single = frame.host_dest[PORT_W-1:0];
  assign host_up = active[HOST_PORT].enable;
  assign pair_mode = frame.host_dest[0] ? active[2].mode : active[0].mode;
  assign pair_a_up = frame.host_dest[0] ? active[2].enable : active[0].enable;
  assign pair_b_up = frame.host_dest[0] ? active[3].enable : active[1].enable;

  // Port-indexed reads go through explicit selects, so a port number past
  // the last port reads as disabled.
  always_comb begin
    other_up    = 1'b0;
    single_up   = 1'b0;
    single_mode = MODE_HSR;
    sup_host    = 1'b1;
    for (int q = 0; q < NUM_GMII; q++) begin
      if (port == port_t'(q)) begin
        sup_host = sup_to_host[q];
      end
    end
    for (int q = 0; q < NUM_PORTS; q++) begin
      if (other == port_t'(q)) begin
        other_up = active[q].enable;
      end
      if (single == port_t'(q)) begin
        single_up   = active[q].enable;
        single_mode = active[q].mode;
      end
    end
  end
  assign single_tagged = is_ring_port(single) && single_mode != MODE_PRP;
  assign other_bit = port_mask_t'(1) << other;
  assign host_domain = (pair_mode == MODE_QUADBOX) ? 1'b0 : frame.host_dest[0];

  // Interlink of the ingress port's pair and of a host frame's pair
  assign link = pair_of(port) ? 3'd5 : 3'd4;
  assign link_up = pair_of(port) ? active[5].enable : active[4].enable;
  assign link_bit = port_mask_t'(1) << link;
  assign ring_a = {1'b0, pair_of(port), 1'b0};
  assign ring_b = {1'b0, pair_of(port), 1'b1};
  assign ring_a_up = pair_of(port) ? active[2].enable : active[0].enable;
  assign ring_b_up = pair_of(port) ? active[3].enable : active[1].enable;
  assign pair_link = frame.host_dest[0] ? 3'd5 : 3'd4;
  assign pair_link_up = frame.host_dest[0] ? active[5].enable : active[4].enable;
  assign redbox_in = cfg_in.mode == MODE_HSR_SAN || cfg_in.mode == MODE_HSR_PRP;
  assign redbox_pair = pair_mode == MODE_HSR_SAN || pair_mode == MODE_HSR_PRP;
  assign link_mode = pair_of(port) ? active[5].mode : active[4].mode;
  assign redbox_link = link_mode == MODE_HSR_SAN || link_mode == MODE_HSR_PRP;

  // Other ring of a QuadBox, whose ports take the frame only while they are QuadBox ports
  logic                other_pair;
  logic [NUM_RING-1:0] quad_up;

  always_comb begin
    for (int q = 0; q < NUM_RING; q++) begin
      quad_up[q] = active[q].enable && active[q].mode == MODE_QUADBOX;
    end
  end

  assign quad_in = cfg_in.mode == MODE_QUADBOX && is_ring_port(port);
  assign other_pair = !pair_of(port);
  assign cross_a = {1'b0, other_pair, 1'b0};
  assign cross_b = {1'b0, other_pair, 1'b1};
  assign cross_a_up = other_pair ? quad_up[2] : quad_up[0];
  assign cross_b_up = other_pair ? quad_up[3] : quad_up[1];
  assign cross_bits = quad_in ? (port_mask_t'(1) << cross_a) | (port_mask_t'(1) << cross_b) : '0;
  assign cross_cand = cross_bits & ((cross_a_up ? port_mask_t'(1) << cross_a : '0)
      | (cross_b_up ? port_mask_t'(1) << cross_b : '0));

  // Other ring of a host frame's QuadBox pair
  port_mask_t host_cross;

  assign host_cross = (pair_mode != MODE_QUADBOX) ? '0 : frame.host_dest[0]
      ? {5'b0, quad_up[1:0]} : {3'b0, quad_up[3:2], 2'b0};

  // HEADER RECORD
  logic link_net;  // the tag's network identifier is that of the PRP interlink

  assign sole = rec.hdr.dst == cfg_in.node_addr;
  assign ptp_ring = rec.hdr.ptp && (rec.hdr.ptp_msg == PTP_SYNC || rec.hdr.ptp_msg == PTP_ANNOUNCE);
  assign peer_delay = rec.hdr.ptp && (rec.hdr.ptp_msg == PTP_PDELAY_REQ ||
      rec.hdr.ptp_msg == PTP_PDELAY_RESP || rec.hdr.ptp_msg == PTP_PDELAY_RESP_FU);
  assign link_net = rec.hdr.hsr_path[3:1] == (pair_of(port) ? active[5].net_id : active[4].net_id);

  always_comb begin
    frame_next.kind = FR_DROP;
    frame_next.hsr = rec.hdr.hsr;
    frame_next.for_host = (sole || rec.hdr.dst[40]) && (!rec.hdr.ptp || cfg_in.ptp_to_host)
        && (!rec.hdr.supervision || sup_host);
    frame_next.ring_fwd = !sole && !(redbox_in && rec.proxy_dst) && (!rec.hdr.ptp || ptp_ring);
    frame_next.link_fwd = redbox_in && !sole && (!rec.hdr.ptp || ptp_ring)
        && !(cfg_in.mode == MODE_HSR_PRP && link_net);
    frame_next.use_hdr = 1'b0;
    frame_next.hdr_cut = 1'b0;
    frame_next.ptp = rec.hdr.ptp;
    frame_next.ptp_event = rec.hdr.ptp && rec.hdr.ptp_msg == PTP_SYNC && !rec.hdr.ptp_two_step;
    frame_next.gen = rec.hdr.gen && port == port_t'(HOST_PORT);
    frame_next.link_local = peer_delay;
    // The rewriter completes a generated Pdelay_Resp and every generated
    // Sync, also a two-step one, and reports the egress time of a generated
    // Pdelay_Req.
    if (frame_next.gen && rec.hdr.ptp && (rec.hdr.ptp_msg == PTP_PDELAY_REQ ||
                                          rec.hdr.ptp_msg == PTP_PDELAY_RESP ||
                                          rec.hdr.ptp_msg == PTP_SYNC)) begin
      frame_next.ptp_event = 1'b1;
    end
    frame_next.hold_sync = rec.hdr.ptp && rec.hdr.ptp_msg == PTP_SYNC && rec.hdr.ptp_two_step
        && port < port_t'(NUM_GMII);
    frame_next.vlan = rec.hdr.vlan;
    frame_next.arrival_set = !ptp_ring || quad_in;
    frame_next.key.src = rec.hdr.src;
    frame_next.key.seq = rec.hdr.hsr_seq;
    frame_next.key.ptp = rec.hdr.ptp;
    frame_next.key.path = rec.hdr.ptp ? rec.hdr.hsr_path : '0;
    frame_next.domain = (cfg_in.mode == MODE_QUADBOX) ? 1'b0 : pair_of(port);
    frame_next.prio = rec.hdr.vlan ? rec.hdr.pcp : cfg_in.default_prio;
    frame_next.host_dest = rec.hdr.host_dest;

    // Mode table by ingress role. QuadBox ring ports take the HSR node column
    // and add the other ring as destinations.
    // A GMII frame too short to parse is always a runt, and its header
    // fields carry nothing, so it is dropped whatever its end says.
    if (!cfg_in.enable || (!rec.hdr.complete && port != port_t'(HOST_PORT))) begin
      frame_next.kind = FR_DROP;
    end else if (is_ring_port(port)) begin
      if (cfg_in.mode == MODE_PRP) begin
        frame_next.kind = FR_LAN;
      end else if (!rec.hdr.hsr) begin
        frame_next.kind = FR_RING_BARE;
      end else if (rec.hdr.src == cfg_in.node_addr || (redbox_in && rec.proxy_src)) begin
        frame_next.kind = FR_OWN;
      end else begin
        frame_next.kind = FR_RING_TAG;
      end
    end else if (is_interlink(port)) begin
      frame_next.kind = (redbox_in && !rec.hdr.hsr) ? FR_LINK : FR_DROP;
    end else if (rec.hdr.host_dest[3:1] == 3'b000) begin
      frame_next.kind = FR_HOST_PAIR;
    end else if (rec.hdr.host_dest[3] && rec.hdr.host_dest[2:0] < 3'(NUM_GMII)) begin
      frame_next.kind = FR_HOST_PORT;
    end else begin
      frame_next.kind = FR_BAD_DEST;
    end

    // A QuadBox frame marks its ingress port at the header, so that a copy coming back round
    // the other ring before this one ends is held for that port instead of cut through to it.
    frame_next.hdr_cut = admitted && frame_next.kind == FR_RING_TAG && rec.hdr.complete
        && cfg_in.cut_through && frame_next.ring_fwd && hdr_cand != '0 && !frame_next.hold_sync;
    frame_next.use_hdr = frame_next.hdr_cut || (admitted && quad_in
        && frame_next.kind == FR_RING_TAG && rec.hdr.complete && frame_next.ring_fwd
        && !frame_next.hold_sync);
  end

  assign hdr_cand = (other_up ? other_bit : '0) | cross_cand;

  // The context of a released Sync reaches this module as frame.
  logic unused_ctx;
  assign unused_ctx = ^rec.ctx;

  // END RECORD
  assign errored = rec.fin.err || (frame.hsr && !rec.fin.hsr_lsdu_ok);

  // A PRP interlink frame keeps its trailer's number unless it is PTP.
  assign strip_rct = cfg_in.mode == MODE_HSR_PRP && rec.fin.prp;
  assign from_prp = strip_rct && !frame.ptp;
  assign ring_to_link = (cfg_in.mode == MODE_HSR_PRP && !frame.ptp) ? FMT_TAG2RCT : FMT_TAG_DEL;

  assign learn_valid = rec.last && admitted && !errored && frame.kind == FR_LINK &&
      redbox_link && !frame.key.src[40];
  assign learn_pair = pair_of(port);
  assign learn_addr = frame.key.src;
  // A Sync is held only when the classifier wrote a PTP record for it, which
  // needs 44 bytes from the PTP header on.
  assign hold_kind = frame.kind == FR_RING_TAG || (is_interlink(port) && frame.kind != FR_DROP);
  assign hold_len = flen_t'(14 + 44) + (frame.vlan ? flen_t'(VLAN_TAG_BYTES) : '0)
      + (frame.hsr ? flen_t'(HSR_TAG_BYTES) : '0);
  assign hold_valid = rec.last && !rec.released && admitted && !errored && frame.hold_sync
      && hold_kind && rec.fin.len >= hold_len;

  always_comb begin
    job.ingress = port;
    job.handle = rec.last ? rec.fin.handle : rec.hdr.handle;
    job.cfg_set = rec.last ? rec.fin.cfg_set : rec.hdr.cfg_set;
    job.last = rec.last;
    job.merge_hdr = 1'b0;
    job.req = 1'b0;
    job.kind = DUP_END;
    job.key = frame.key;
    job.domain = frame.domain;
    job.epoch = cfg_in.epoch;
    job.arrival_set = frame.arrival_set;
    job.cand = '0;
    job.qclass = QC_RING;
    job.prio = frame.prio;
    job.fmt_gmii = FMT_ASIS;
    job.fmt_link = FMT_ASIS;
    job.fmt_host = FMT_ASIS;
    job.node_seq = 1'b0;
    job.seq = frame.key.seq;
    job.path_fixed = 1'b0;
    job.path = {cfg_in.net_id, cfg_in.lan};
    job.cut_through = 1'b0;
    job.ptp_event = frame.ptp_event || rec.released;
    job.ptp_convert = rec.released;
    job.len = rec.fin.len;
    job.count = '0;
    job.held = 1'b0;
    evt = '0;
    job_valid = admitted && (rec.last || frame_next.use_hdr) && !hold_valid;

    if (!rec.last) begin
      // Cut-through copy to the other ring port, and the ingress mark of a QuadBox
      job.kind = DUP_HDR;
      job.req = 1'b1;
      job.key = frame_next.key;
      job.domain = frame_next.domain;
      job.arrival_set = quad_in;
      job.cand = frame_next.hdr_cut ? hdr_cand : '0;
      job.prio = frame_next.prio;
      job.seq = frame_next.key.seq;
      job.cut_through = 1'b1;
      job.ptp_event = frame_next.ptp_event;
      job.len = '0;
    end else if (rec.released && !rec.convert) begin
      // Held Sync dropped: close the frame without copies or table state
      job.req = 1'b0;
    end else begin
      evt.err_rx = admitted && !rec.released && (errored || frame.kind == FR_BAD_DEST);
      evt.sup_rx = admitted && !rec.released && !errored && rec.fin.supervision
          && port != port_t'(HOST_PORT);
      evt.link_tagged = admitted && !errored && is_interlink(port) && cfg_in.enable && redbox_in &&
          frame.hsr;

      unique case (frame.kind)
        FR_RING_TAG: begin
          job.merge_hdr = frame.use_hdr;
          if (errored) begin
            job.kind = DUP_UNDO;
            job.req  = frame.use_hdr;
          end else begin
            job.req = !frame.link_local;
            job.cand[other] = !frame.hdr_cut && frame.ring_fwd && other_up;
            job.cand[HOST_PORT] = frame.for_host && host_up;
            if (!frame.hdr_cut && frame.ring_fwd) begin
              job.cand = job.cand | cross_cand;
            end
            job.fmt_host = FMT_TAG_DEL;
            job.count[HOST_PORT] = 1'b1;
            job.count = job.count | cross_bits;
            if (frame.link_fwd && link_up) begin
              job.cand = job.cand | link_bit;
            end
            job.fmt_link = ring_to_link;
            if (redbox_in) begin
              job.count = job.count | link_bit;
            end
          end
        end

        FR_RING_BARE: begin
          job.cand[HOST_PORT]  = !errored && frame.for_host && host_up;
          job.count[HOST_PORT] = 1'b1;
        end

        FR_LINK: begin
          // Frames for the node alone go to the host without a number.
          job.qclass = QC_LOCAL;
          job.fmt_gmii = strip_rct ? FMT_RCT2TAG : FMT_TAG_ADD;
          job.fmt_host = strip_rct ? FMT_RCT_DEL : FMT_ASIS;
          job.path_fixed = cfg_in.mode == MODE_HSR_PRP;
          job.count = '1;
          if (!errored) begin
            job.cand[ring_a] = frame.ring_fwd && ring_a_up;
            job.cand[ring_b] = frame.ring_fwd && ring_b_up;
            job.cand[HOST_PORT] = frame.for_host && host_up;
            job.req = frame.ring_fwd;
            job.arrival_set = 1'b1;
            job.node_seq = frame.ring_fwd && !from_prp;
            job.seq = rec.fin.prp_seq;
            job.key.seq = rec.fin.prp_seq;
            job.key.path = '0;
            evt.wrong_lan = admitted && strip_rct && rec.fin.prp_path != (cfg_in.lan ? 4'hB : 4'hA);
          end
        end

        FR_LAN: begin
          // PTP frames and frames without a trailer bypass the table.
          if (!errored) begin
            job.cand[HOST_PORT] = frame.for_host && host_up;
            job.fmt_host = rec.fin.prp ? FMT_RCT_DEL : FMT_ASIS;
            job.count[HOST_PORT] = 1'b1;
            job.req = rec.fin.prp && !frame.ptp && frame.for_host && host_up;
            job.key.seq = rec.fin.prp_seq;
            job.key.ptp = 1'b0;
            job.key.path = '0;
            job.arrival_set = 1'b1;
            evt.wrong_lan = admitted && rec.fin.prp && rec.fin.prp_path != (cfg_in.lan ? 4'hB : 4'hA);
          end
        end

        FR_OWN: begin
          evt.own_rx = admitted && !errored;
        end

        FR_HOST_PAIR: begin
          // Generator Syncs are completed by the rewriter, and a generator
          // sends to a MASTER interlink with a frame of its own.
          job.qclass = frame.gen ? QC_GEN : QC_LOCAL;
          job.ptp_event = frame.gen && frame.ptp_event;
          job.domain = host_domain;
          job.epoch = frame.host_dest[0] ? active[2].epoch : active[0].epoch;
          job.key.path = '0;
          if (!errored) begin
            job.cand[pair_a] = pair_a_up;
            job.cand[pair_b] = pair_b_up;
            if (redbox_pair && pair_link_up && !frame.gen) begin
              job.cand = job.cand | (port_mask_t'(1) << pair_link);
            end
            if (!frame.gen) begin
              job.cand = job.cand | host_cross;
            end
            job.fmt_link = (pair_mode == MODE_HSR_PRP && !frame.ptp) ? FMT_RCT_ADD : FMT_ASIS;
            if (pair_mode == MODE_PRP && frame.ptp) begin
              job.fmt_gmii = FMT_ASIS;
            end else begin
              job.kind = DUP_REG;
              job.req = 1'b1;
              job.node_seq = 1'b1;
              job.fmt_gmii = (pair_mode == MODE_PRP) ? FMT_RCT_ADD : FMT_TAG_ADD;
            end
          end
        end

        FR_HOST_PORT: begin
          job.qclass = QC_LOCAL;
          job.ptp_event = 1'b0;
          job.cand[single] = !errored && single_up;
          // Generator frames to one port: no table request, tagged on a ring
          // port of an HSR pair
          if (frame.gen) begin
            job.qclass = frame.link_local ? QC_LINKLOCAL : QC_GEN;
            job.ptp_event = frame.ptp_event;
            job.node_seq = single_tagged;
            job.fmt_gmii = single_tagged ? FMT_TAG_ADD : FMT_ASIS;
          end
        end

        default: begin
        end
      endcase
    end
  end

endmodule
