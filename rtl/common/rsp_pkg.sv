// Types and constants shared by every unit of the switch core.
package rsp_pkg;

  // PORTS
  localparam int NUM_PORTS = 7;
  localparam int NUM_GMII = 6;
  localparam int NUM_RING = 4;
  localparam int NUM_PAIRS = 2;
  localparam int HOST_PORT = 6;
  localparam int PORT_W = 3;

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [NUM_PORTS-1:0] port_mask_t;

  // Pair 0 is ports 0, 1 and interlink 4; pair 1 is ports 2, 3 and interlink 5.
  function automatic logic pair_of(input port_t port);
    return (port == 3'd2) || (port == 3'd3) || (port == 3'd5);
  endfunction

  function automatic logic is_ring_port(input port_t port);
    return port < 3'(NUM_RING);
  endfunction

  function automatic logic is_interlink(input port_t port);
    return (port == 3'd4) || (port == 3'd5);
  endfunction

  // Ring port A (0) or B (1) of its pair.
  function automatic logic ring_side(input port_t port);
    return port[0];
  endfunction

  // STREAM WORD
  localparam int WORD_W = 64;
  localparam int WORD_BYTES = 8;
  localparam int LAST_W = 3;

  // Byte 0 of a word is data[7:0], the first byte of the frame on the wire.
  typedef struct packed {
    logic [WORD_W-1:0] data;
    logic              sof;         // first word of the frame (the metadata word when present)
    logic              eof;         // last word of the frame
    logic              meta;        // metadata word ahead of the frame data
    logic [LAST_W-1:0] last_bytes;  // bytes valid in the eof word, 0 means 8
    logic              err;         // frame is errored, valid on the eof word
  } word_t;

  // FRAME SIZES
  localparam int LEN_W = 11;
  localparam int MIN_FRAME_BYTES = 60;  // without FCS
  localparam int MAX_FRAME_BYTES = 1532;  // without FCS
  localparam int FCS_BYTES = 4;
  localparam int HSR_TAG_BYTES = 6;
  localparam int PRP_RCT_BYTES = 6;
  localparam int VLAN_TAG_BYTES = 4;

  typedef logic [LEN_W-1:0] flen_t;

  // ETHERTYPES
  localparam logic [15:0] ETH_HSR = 16'h892F;
  localparam logic [15:0] ETH_VLAN = 16'h8100;
  localparam logic [15:0] ETH_PTP = 16'h88F7;
  localparam logic [15:0] ETH_PRP_SUFFIX = 16'h88FB;
  localparam logic [15:0] ETH_SUPERVISION = 16'h88FB;

  // SHARED BUFFER
  localparam int CELL_BYTES = 128;
  localparam int CELL_WORDS = 16;
  localparam int NUM_CELLS = 2048;
  localparam int CELL_W = 11;
  localparam int CELL_WORD_W = 4;
  localparam int BUF_WORDS = NUM_CELLS * CELL_WORDS;
  localparam int BUF_ADDR_W = CELL_W + CELL_WORD_W;
  localparam int META_WORDS = 4;

  typedef logic [CELL_W-1:0] cell_t;
  typedef cell_t handle_t;  // a frame is named by its head cell
  typedef logic [BUF_ADDR_W-1:0] buf_addr_t;

  // MAC TRANSMIT FIFO
  localparam int TX_LEVEL_W = 5;  // fill level of a 16-word FIFO
  typedef logic [TX_LEVEL_W-1:0] tx_level_t;

  // XGMII (port 4 at 10 Gb/s)
  localparam int XGMII_PORT = 4;
  localparam int XGMII_W = 64;
  localparam int XGMII_LANES = 8;
  localparam logic [7:0] XGMII_IDLE = 8'h07;
  localparam logic [7:0] XGMII_START = 8'hFB;
  localparam logic [7:0] XGMII_TERMINATE = 8'hFD;
  localparam logic [7:0] XGMII_ERROR = 8'hFE;
  localparam logic [7:0] XGMII_SEQUENCE = 8'h9C;
  localparam int XGMII_START_DELAY = 16;  // transmit cycles from a timed frame's event to its start

  typedef logic [XGMII_W-1:0] xgmii_data_t;
  typedef logic [XGMII_LANES-1:0] xgmii_ctrl_t;

  // TIME
  localparam int RES_W = 64;  // residence counter, ns * 2^16
  localparam int RES_FRAC_W = 32;  // fraction below the residence counter
  localparam int SEC_W = 48;
  localparam int NS_W = 32;
  localparam int PTP_TS_W = SEC_W + NS_W;
  localparam int META_TS_W = 48;  // residence counter bits kept in metadata word 0

  typedef logic [RES_W-1:0] res_t;

  typedef struct packed {
    logic [SEC_W-1:0] sec;
    logic [NS_W-1:0]  ns;
  } ptp_time_t;

  typedef struct packed {
    res_t      res;
    ptp_time_t ptp;
  } ts_t;

  // Time base control from the register block (later also from the servo).
  typedef struct packed {
    logic               set;            // one cycle: step the PTP time to set_time
    ptp_time_t          set_time;
    logic signed [31:0] freq_adj;       // fractional rate offset of both counters, units of 2^-40
    logic               slew;           // one cycle: start a phase slew of slew_offset
    logic signed [31:0] slew_offset;    // ns
    logic [15:0]        slew_rate;      // largest slew, fraction of elapsed time in units of 2^-16
    logic [31:0]        sample_period;  // ns between sample pulses, aligned to the second
    logic [31:0]        pulse_width;    // ns, for 1PPS and the sample pulse
  } time_ctl_t;

  typedef struct packed {
    logic slewing;     // a phase slew is in progress
    logic acquired;    // the PTP time was set since reset
  } time_sts_t;

  // CONFIGURATION
  typedef enum logic [2:0] {
    MODE_HSR     = 3'd0,
    MODE_PRP     = 3'd1,
    MODE_HSR_SAN = 3'd2,
    MODE_HSR_PRP = 3'd3,
    MODE_QUADBOX = 3'd4
  } mode_e;

  localparam int EPOCH_W = 2;
  localparam int PRIO_W = 3;
  localparam int NUM_PRIO = 8;

  // One port's configuration set. Software writes the shadow copy and commits it.
  typedef struct packed {
    logic               enable;        // port in service
    mode_e              mode;          // mode of the pair (or domain) the port belongs to
    logic [47:0]        node_addr;     // this node's address in the domain
    logic [EPOCH_W-1:0] epoch;         // set by the register block, not by software
    logic [2:0]         net_id;        // HSR network or PRP network identifier
    logic               lan;           // PRP LAN of the port, 0 is LAN A
    logic [PRIO_W-1:0]  default_prio;  // priority of frames without a VLAN tag
    logic               cut_through;   // ring to ring cut-through allowed
    logic               ptp_to_host;   // copy PTP frames to the host as well
  } cfg_port_t;

  // Node clock identity: the active register pair, or the EUI-64 of a node address while it is zero.
  function automatic logic [63:0] clock_identity(input logic [63:0] clock_id,
                                                 input logic [47:0] node_addr);
    if (clock_id != '0) return clock_id;
    return {node_addr[47:24], 16'hFFFE, node_addr[23:0]};
  endfunction

  localparam int AGE_W = 16;
  localparam int QDEPTH_W = 12;
  localparam int HOLD_TIME_W = 12;
  localparam int HOLD_TICK_W = 12;

  typedef struct packed {
    logic [AGE_W-1:0]    forget_time;   // duplicate forget time, units of 2^14 core cycles
    logic [CELL_W:0]     host_quota;    // cells held by host frames at most
    logic [CELL_W:0]     il0_quota;     // cells held by frames from port 4 at most
    logic [CELL_W:0]     il1_quota;     // cells held by frames from port 5 at most
    logic [7:0]          gen_reserve;   // cells kept for the internal generators
    logic [QDEPTH_W-1:0] ring_limit;    // ring entries per egress at most
    logic [QDEPTH_W-1:0] local_limit;   // local entries per egress at most
    logic [HOLD_TIME_W-1:0] hold_time;  // two-step Sync hold, units of 2^HOLD_TICK_W core cycles
    logic                xgmii_attach;  // port 4 runs on XGMII at 10 Gb/s
  } cfg_glb_t;

  // Per GMII port time corrections, ns * 2^16, signed.
  typedef struct packed {
    logic [31:0] rx_latency;
    logic [31:0] tx_latency;
    logic [31:0] link_delay;
  } cfg_time_port_t;

  // FRAME RECORDS (classifier to forwarding)
  typedef struct packed {
    port_t               port;
    handle_t             handle;
    logic                admitted;      // the buffer took the frame
    logic                cfg_set;       // configuration set index captured at frame start
    logic                complete;      // header seen in full; 0 for a frame too short to parse
    logic [47:0]         dst;
    logic [47:0]         src;
    logic                vlan;
    logic [PRIO_W-1:0]   pcp;
    logic [11:0]         vid;
    logic                hsr;           // HSR tag present
    logic [3:0]          hsr_path;
    logic [11:0]         hsr_lsdu;
    logic [15:0]         hsr_seq;
    logic [15:0]         ethertype;     // EtherType after VLAN and HSR tags
    logic                ptp;
    logic [3:0]          ptp_msg;
    logic                ptp_two_step;
    logic                supervision;
    logic [3:0]          host_dest;     // TDEST of a host frame
    logic                gen;           // generator frame, port 6 only
  } hdr_rec_t;

  typedef struct packed {
    port_t       port;
    handle_t     handle;
    logic        admitted;
    logic        cfg_set;
    logic        err;          // FCS, GMII error, runt, oversize or truncation
    flen_t       len;          // bytes without FCS
    logic        hsr_lsdu_ok;  // HSR tag's LSDU size matches the frame
    logic        prp;          // valid PRP trailer, LSDU size checked
    logic [15:0] prp_seq;
    logic [3:0]  prp_path;     // trailer's LAN field
    logic        supervision;
  } end_rec_t;

  // PTP messageType values
  localparam logic [3:0] PTP_SYNC = 4'h0;
  localparam logic [3:0] PTP_DELAY_REQ = 4'h1;
  localparam logic [3:0] PTP_PDELAY_REQ = 4'h2;
  localparam logic [3:0] PTP_PDELAY_RESP = 4'h3;
  localparam logic [3:0] PTP_FOLLOW_UP = 4'h8;
  localparam logic [3:0] PTP_DELAY_RESP = 4'h9;
  localparam logic [3:0] PTP_PDELAY_RESP_FU = 4'hA;
  localparam logic [3:0] PTP_ANNOUNCE = 4'hB;
  localparam logic [3:0] PTP_SIGNALING = 4'hC;
  localparam logic [3:0] PTP_MANAGEMENT = 4'hD;

  typedef struct packed {
    logic [15:0] utc_offset;     // currentUtcOffset
    logic [7:0]  priority1;
    logic [7:0]  clock_class;
    logic [7:0]  clock_accuracy;
    logic [15:0] clock_variance;
    logic [7:0]  priority2;
    logic [63:0] gm_identity;
    logic [15:0] steps_removed;
    logic [7:0]  time_source;
  } announce_t;

  // One record per good PTP frame and port, straight to the PTP units.
  typedef struct packed {
    port_t       port;
    handle_t     handle;
    logic [3:0]  msg_type;
    logic        two_step;
    logic [7:0]  domain;
    logic [15:0] flags;         // flagField, first octet in bits 15:8
    logic [7:0]  log_interval;  // logMessageInterval
    logic [15:0] seq_id;
    logic [79:0] src_port_id;
    logic [63:0] correction;
    logic [79:0] timestamp;    // origin, preciseOrigin or request receipt timestamp
    logic [79:0] req_port_id;  // requestingPortIdentity of Pdelay responses
    announce_t   announce;
    ts_t         rx_ts;
  } ptp_rec_t;

  // PEER DELAY
  typedef struct packed {
    logic [NUM_GMII-1:0] enable;       // request, answer and measure on the port
    logic [NUM_GMII-1:0] link_override;  // the rewriter takes LINK_DELAY, not the measurement
    logic [20:0]         interval_us;  // between requests, 0 acts as 1
    logic [2:0]          shift;        // filter weight 2^-shift
    logic [7:0]          lost_limit;   // missed exchanges in a row that invalidate, 0 acts as 1
  } pdelay_cfg_t;

  typedef struct packed {
    logic [31:0] delay;        // filtered link delay, signed ns * 2^16
    logic [31:0] sample;       // last good sample
    logic [31:0] req_sent;
    logic [31:0] resp_rcvd;
    logic [31:0] resp_missed;
    logic [31:0] two_step;
    logic [31:0] resp_sent;
    logic [31:0] multi_resp;   // exchanges with a second matching Pdelay_Resp
  } pdelay_port_sts_t;

  typedef struct packed {
    logic [NUM_GMII-1:0]                   valid;
    pdelay_port_sts_t [NUM_GMII-1:0]       port;
  } pdelay_sts_t;

  // DUPLICATE TABLE
  typedef enum logic [1:0] {
    DUP_HDR  = 2'd0,  // header time: grant cut-through ports, provisionally
    DUP_END  = 2'd1,  // good end: confirm, set arrival bit, grant store-and-forward ports
    DUP_REG  = 2'd2,  // local frame registration
    DUP_UNDO = 2'd3   // errored end: mark the header-time grants as sent errored
  } dup_kind_e;

  // Port state in an entry
  typedef enum logic [1:0] {
    PST_CLEAR = 2'd0,
    PST_PROV  = 2'd1,  // granted at header time, frame not yet ended
    PST_FIRM  = 2'd2,  // sent or received good
    PST_ERR   = 2'd3   // sent with an errored end
  } port_state_e;

  localparam int DUP_TAG_W = 4;

  typedef struct packed {
    logic [47:0] src;
    logic [15:0] seq;
    logic        ptp;   // PTP frames never share a key with data frames
    logic [3:0]  path;  // HSR path identifier for PTP keys, zero otherwise
  } dup_key_t;

  typedef struct packed {
    dup_kind_e              kind;
    dup_key_t               key;
    logic                   domain;
    logic [EPOCH_W-1:0]     epoch;
    port_mask_t             cand;         // ports wanted now
    port_mask_t             confirm;      // ports granted at header time (END, UNDO)
    logic                   arrival_set;  // END: set the arrival port firm
    port_t                  arrival;
    logic [DUP_TAG_W-1:0]   tag;
  } dup_req_t;

  typedef struct packed {
    logic [DUP_TAG_W-1:0] tag;
    logic                 hit;    // key found live in this domain and epoch
    port_mask_t           grant;  // ports granted by this request
    port_mask_t           defer;  // HDR: held by provisional or errored bits, retry at end
  } dup_rsp_t;

  // QUEUES AND EGRESS ACTIONS
  typedef enum logic [1:0] {
    QC_RING      = 2'd0,
    QC_LINKLOCAL = 2'd1,
    QC_GEN       = 2'd2,
    QC_LOCAL     = 2'd3
  } qclass_e;

  localparam int NUM_QCLASS = 4;
  localparam int QUEUE_ENTRIES = 4096;
  localparam int QENTRY_W = 12;

  typedef enum logic [2:0] {
    FMT_ASIS     = 3'd0,  // send as stored
    FMT_TAG_ADD  = 3'd1,  // insert an HSR tag
    FMT_TAG_DEL  = 3'd2,  // strip the HSR tag
    FMT_RCT_ADD  = 3'd3,  // append a PRP trailer
    FMT_RCT_DEL  = 3'd4,  // strip the PRP trailer
    FMT_TAG2RCT  = 3'd5,  // HSR tag replaced by a trailer
    FMT_RCT2TAG  = 3'd6,  // trailer replaced by an HSR tag
    FMT_DISCARD  = 3'd7   // release the copy without sending it
  } fmt_e;

  typedef struct packed {
    fmt_e        fmt;
    logic [15:0] seq;          // sequence number for an inserted tag or trailer
    logic [3:0]  path;         // path identifier of an inserted tag, LAN of a trailer in [0]
    logic        cut_through;  // read behind the ingress writer
    logic        ptp_event;    // transparent clock rewrites the correctionField
    logic        ptp_convert;  // two-step Sync folded with metadata words 1 to 3
    port_t       ingress;
    flen_t       len;          // stored length without FCS, zero for cut-through copies
    logic        err;          // send with a bad FCS
  } action_t;

  typedef struct packed {
    port_t             egress;
    qclass_e           qclass;
    logic [PRIO_W-1:0] prio;
    handle_t           handle;
    action_t           action;
  } enq_t;

  // METADATA WORD 0
  typedef struct packed {
    logic [1:0]           rsvd;
    logic                 lan;
    logic                 cfg_set;
    logic                 vlan;
    logic                 hsr;
    logic                 prp;
    logic                 ptp;
    logic [3:0]           host_dest;
    port_t                port;
    logic                 rx_valid;  // rx_res holds an ingress SFD time
    logic [META_TS_W-1:0] rx_res;
  } meta0_t;

  // PROXY NODE TABLE
  localparam int PROXY_SETS = 32;
  localparam int PROXY_WAYS = 4;
  localparam int PROXY_ENTRIES = PROXY_SETS * PROXY_WAYS;
  localparam int PROXY_SET_W = 5;
  localparam int PROXY_INDEX_W = 7;
  localparam int PROXY_FORGET_W = 16;  // node forget time in ticks
  localparam int PROXY_AGE_W = 17;  // age stamps, twice the forget range
  localparam int PROXY_TICK_W = 20;  // a tick is 2^20 core cycles

  typedef struct packed {
    logic                   valid;
    logic                   pair;
    logic [47:0]            addr;
    logic [PROXY_AGE_W-1:0] age;    // ticks started since the last learn
  } proxy_view_t;

  // Set of an address: bit i folds every address bit j with j mod 5 = i.
  function automatic logic [PROXY_SET_W-1:0] proxy_hash(input logic [47:0] addr);
    logic [PROXY_SET_W-1:0] set;
    set = '0;
    for (int j = 0; j < 48; j++) begin
      set[j%PROXY_SET_W] = set[j%PROXY_SET_W] ^ addr[j];
    end
    return set;
  endfunction

  // EVENT COUNTS
  typedef struct packed {
    logic reset_lost;  // lost whole to a receive reset, never a frame end
    logic good;
    logic fcs_err;
    logic gmii_err;
    logic runt;
    logic oversize;
    logic overflow;
  } mac_rx_evt_t;

  typedef struct packed {
    logic reset_drop;  // taken from the queue and dropped in a transmit reset
    logic frame;
    logic underrun;
    logic errored;
  } mac_tx_evt_t;

  typedef struct packed {
    logic unique_rx;    // first copy delivered or forwarded
    logic dup_rx;       // duplicate discarded
    logic wrong_lan;
    logic err_rx;       // errored frame
    logic own_rx;       // originator removal
    logic drop_credit;  // destination refused for lack of queue credit
    logic sup_rx;       // good supervision frame taken from a GMII port
    logic link_tagged;  // good HSR-tagged frame dropped on a RedBox interlink
  } fwd_evt_t;

  // Levels in the core domain
  typedef struct packed {
    logic local_fault;   // receive link-fault state is local fault
    logic remote_fault;  // receive link-fault state is remote fault
    logic rx_in_reset;
    logic tx_in_reset;
  } xmac_status_t;

  // One-cycle pulses in the core domain
  typedef struct packed {
    logic local_fault;   // receive link-fault state became local fault
    logic remote_fault;  // receive link-fault state became remote fault
    logic tx_drained;    // a frame was discarded while fault or idle was sent
  } xmac_evt_t;

  typedef struct packed {
    logic drop_nocell;
    logic truncated;
    logic drop_quota;
  } buf_evt_t;

  // Local source whose quota a frame's cells count against
  typedef enum logic [1:0] {
    QUOTA_NONE,
    QUOTA_HOST,
    QUOTA_IL0,  // port 4
    QUOTA_IL1   // port 5
  } quota_src_e;

  typedef struct packed {
    logic drop_full;
    logic drop_flush;
  } que_evt_t;

  // SERVO
  localparam int SERVO_WINDOW_W = 24;

  typedef struct packed {
    logic                      enable;       // servo drives freq_adj and slews
    logic                      step;         // first acquisition steps the PTP time
    logic                      any_gm;       // take Syncs of any grandmaster
    logic [NUM_GMII-1:0]       ports;        // slave ports whose Syncs are used
    logic [7:0]                domain;
    logic [63:0]               gm;           // grandmaster clockIdentity
    logic [SERVO_WINDOW_W-1:0] window;       // core cycles a sample waits for its partner
    logic [15:0]               kp;           // phase gain, units of 2^-8
    logic [15:0]               ki;           // rate gain, 2^-40 per ns of offset
    logic [3:0]                ki_shift;     // rate gain scale, 2^ki_shift
    logic [14:0]               phase_limit;  // ns, larger offsets are slewed whole
    logic [30:0]               freq_limit;   // largest freq_adj magnitude
  } servo_cfg_t;

  // One Sync turned into origin, correction and receive time.
  typedef struct packed {
    port_t       port;
    logic [15:0] seq_id;
    logic [63:0] gm;
    ptp_time_t   origin;
    logic [63:0] corr_sync;    // Sync correctionField
    logic [63:0] corr_follow;  // Follow_Up correctionField, zero for one-step
    ptp_time_t   rx;
  } servo_sample_t;

  typedef struct packed {
    logic sample;
    logic pair;
    logic fu_lost;
    logic large_offset;
    logic step;
    logic bad_origin;
  } servo_evt_t;

  // BEST MASTER
  typedef enum logic [2:0] {
    PS_DISABLED  = 3'd0,
    PS_LISTENING = 3'd1,
    PS_MASTER    = 3'd2,
    PS_SLAVE     = 3'd3,
    PS_PASSIVE   = 3'd4
  } ptp_port_state_e;

  localparam int BMC_TICK_W = 16;

  typedef struct packed {
    logic                  enable;
    logic                  slave_only;
    logic [NUM_GMII-1:0]   ports;           // ports that take part
    logic [7:0]            domain;
    logic [7:0]            priority1;
    logic [7:0]            clock_class;
    logic [7:0]            clock_accuracy;
    logic [15:0]           variance;        // offsetScaledLogVariance
    logic [7:0]            priority2;
    logic [BMC_TICK_W-1:0] tick;            // core cycles per tick, minus one
    logic [BMC_TICK_W-1:0] qual_ticks;      // qualification window
    logic [BMC_TICK_W-1:0] timeout_ticks;   // Announce receipt timeout
    logic [BMC_TICK_W-1:0] holdoff_ticks;
    logic [7:0]            sweep;           // ticks between sweeps, minus one
    logic [7:0]            bucket_size;
    logic [BMC_TICK_W-1:0] bucket_ticks;    // ticks per token
  } bmc_cfg_t;

  localparam int BMC_GM_KEY_W = 112;  // priority1 to grandmasterIdentity

  // Ranking key of an Announce, lowest best
  typedef struct packed {
    logic [BMC_GM_KEY_W-1:0] gm_key;
    logic [15:0]             steps;
    logic [79:0]             sender;
    port_t                   port;
  } bmc_key_t;

  typedef struct packed {
    logic                  valid;
    bmc_key_t              key;
    logic [1:0]            count;
    logic [BMC_TICK_W-1:0] heard;
  } bmc_entry_t;

  typedef struct packed {
    logic [NUM_GMII-1:0] taken;       // Announce entered the comparison
    logic [NUM_GMII-1:0] rate_drop;   // Announce dropped by the token bucket
    logic [NUM_GMII-1:0] changed;     // port state changed
    logic                gm_change;
  } bmc_evt_t;

  // PTP GENERATOR
  typedef struct packed {
    logic        enable;
    logic        two_step;               // Syncs with a Follow_Up
    logic [31:0] sync_period;            // core cycles, zero for none
    logic [31:0] announce_period;        // core cycles, zero for none
    logic [7:0]  domain;
    logic [3:0]  transport_specific;
    logic [7:0]  sync_log_interval;
    logic [7:0]  announce_log_interval;
    logic [47:0] dst_mac;
    logic [47:0] src_mac;
    logic [15:0] announce_flags;
    logic [15:0] utc_offset;
    logic [7:0]  time_source;
    logic [7:0]  priority1;
    logic [7:0]  clock_class;
    logic [7:0]  clock_accuracy;
    logic [15:0] variance;
    logic [7:0]  priority2;
  } ptpgen_cfg_t;

  typedef struct packed {
    logic sync_sent;
    logic follow_up_sent;
    logic announce_sent;
    logic late;
  } ptpgen_evt_t;
  typedef struct packed {
    logic timeout;  // held Sync dropped, no Follow_Up in time
    logic orphan;   // Follow_Up matched no held Sync
    logic noslot;   // two-step Sync dropped, no free hold
  } step_evt_t;

  // STEP CONVERTER
  localparam int HOLD_CTX_W = 128;  // forwarding's frame context, stored and returned unread

  // SUPERVISION
  localparam int SUP_INTERVAL_W = 24;  // microseconds

  typedef struct packed {
    logic [NUM_PAIRS-1:0]      enable;
    logic [SUP_INTERVAL_W-1:0] interval_us;  // between rounds, 0 acts as 1
    logic [7:0]                dst_low;      // last byte of 01-15-4E-00-01-xx
  } sup_cfg_t;

  typedef struct packed {
    logic [NUM_PAIRS-1:0] sent;  // last word of a pair's frame taken by the mux
    logic [NUM_PAIRS-1:0] late;  // tick dropped for a pair
  } sup_evt_t;

endpackage
