// Internal types of the forwarding unit.
package rsp_fwd_pkg;
  import rsp_pkg::*;

  localparam int CTX_DEPTH = 2 ** DUP_TAG_W;
  localparam int INFLIGHT_W = 5;
  localparam int OWED_W = 3;
  localparam int PARK_SLOTS = NUM_GMII;  // one waiting end-time decision per GMII port

  // How a frame is handled, fixed at its header record
  typedef enum logic [3:0] {
    FR_DROP      = 4'd0,  // port out of service or interlink of a node pair
    FR_BAD_DEST  = 4'd1,  // host frame with an unknown TDEST
    FR_OWN       = 4'd2,  // ring frame sent by this node or a proxy node
    FR_RING_TAG  = 4'd3,  // HSR-tagged ring frame
    FR_RING_BARE = 4'd4,  // untagged ring frame
    FR_LAN       = 4'd5,  // frame from a PRP LAN port
    FR_HOST_PAIR = 4'd6,  // redundant host send
    FR_HOST_PORT = 4'd7,  // host frame to one GMII port
    FR_LINK      = 4'd8   // untagged frame from a RedBox interlink
  } frame_kind_e;

  // Per ingress port, from the header record to the end record.
  typedef struct packed {
    frame_kind_e       kind;
    logic              hsr;
    logic              for_host;     // unicast to this node or a group address, PTP allowed
    logic              ring_fwd;     // the other ring port is a candidate
    logic              link_fwd;     // the pair's interlink is a candidate
    logic              use_hdr;      // a header-time job was issued
    logic              hdr_cut;      // that job cut the frame through
    logic              ptp;
    logic              ptp_event;    // one-step Sync, rewritten on ring egress
    logic              hold_sync;    // two-step Sync, handed to the step converter at its end
    logic              vlan;
    logic              arrival_set;
    dup_key_t          key;
    logic              domain;
    logic [PRIO_W-1:0] prio;
    logic [3:0]        host_dest;
    logic              gen;          // generator frame from the host adapter
    logic              link_local;   // peer delay message, never in the table
  } frame_t;

  // One record from a classifier, header or end, or a held Sync released
  // by the step converter with the context it was handed over with.
  typedef struct packed {
    logic     last;      // end record
    logic     released;  // end record of a held Sync, context in ctx
    logic     convert;   // release after the Follow_Up, else a drop
    hdr_rec_t hdr;
    end_rec_t fin;
    frame_t   ctx;
    logic     proxy_src;  // header source is a proxy node of the port's pair
    logic     proxy_dst;  // header destination is a proxy node of the port's pair
  } rec_t;

  // Decision job from rule evaluation to the issue stage
  typedef struct packed {
    port_t              ingress;
    handle_t            handle;
    logic               cfg_set;
    logic               last;         // end-time decision, closes the frame
    logic               merge_hdr;    // confirm and defer come from the header-time response
    logic               req;          // wants a table request
    dup_kind_e          kind;
    dup_key_t           key;
    logic               domain;
    logic [EPOCH_W-1:0] epoch;
    logic               arrival_set;
    port_mask_t         cand;
    qclass_e            qclass;
    logic [PRIO_W-1:0]  prio;
    fmt_e               fmt_gmii;     // copies to ring ports
    fmt_e               fmt_link;     // copies to interlinks
    fmt_e               fmt_host;     // copy to the host
    logic               node_seq;     // copies carry the node's sequence number
    logic [15:0]        seq;          // sequence number of conversions otherwise
    logic               path_fixed;   // inserted tags carry path, not the egress port's own
    logic [3:0]         path;
    logic               cut_through;
    logic               ptp_event;
    logic               ptp_convert;
    flen_t              len;
    port_mask_t         count;        // ports whose copies count unique or duplicate
    logic               held;         // retry of a parked decision, candidates already reserved
  } job_t;

  // Table lookup of a decision, kept for its retry
  typedef struct packed {
    dup_key_t           key;
    logic               domain;
    logic [EPOCH_W-1:0] epoch;
  } lookup_t;

  // Request context, from the issue stage to the enqueue sequencer
  typedef struct packed {
    port_t             ingress;
    handle_t           handle;
    logic              cfg_set;
    logic              last;
    logic              hdr;          // header-time request, its grant and defer are kept
    logic              req;          // a table response belongs to this context
    port_mask_t        rsv;          // reserved ports
    qclass_e           qclass;
    logic [PRIO_W-1:0] prio;
    fmt_e              fmt_gmii;
    fmt_e              fmt_link;
    fmt_e              fmt_host;
    logic [15:0]       seq;
    logic              path_fixed;
    logic [3:0]        path;
    logic              cut_through;
    logic              ptp_event;
    logic              ptp_convert;
    flen_t             len;
    port_mask_t        count;
    logic              hdr_unique;   // a counted port was granted at the header
    logic              hdr_credit;   // a counted port had credit at the header
    lookup_t           lookup;
    logic              retry;        // a parked decision asking again
  } ctx_t;

  function automatic port_t port_of_mask(input port_mask_t mask);
    port_t port;
    port = '0;
    for (int i = NUM_PORTS - 1; i >= 0; i--) begin
      if (mask[i]) begin
        port = port_t'(i);
      end
    end
    return port;
  endfunction

  function automatic logic [PORT_W-1:0] popcount(input port_mask_t mask);
    logic [PORT_W-1:0] count;
    count = '0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      count = count + PORT_W'(mask[i]);
    end
    return count;
  endfunction

endpackage
