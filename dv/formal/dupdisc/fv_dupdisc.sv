// Proof harness of the duplicate table's two delivery rules.
module fv_dupdisc
  import rsp_pkg::*;
  import rsp_dupdisc_pkg::*;
#(
    parameter int SET_W = 1,
    parameter int FREE_KEY_W = 3
) (
    input logic                                      clk,
    input logic                                      req_valid,
    input dup_req_t                                  req,
    input logic     [NUM_DOMAINS-1:0]                sweep_req,
    input logic     [NUM_DOMAINS-1:0][EPOCH_W-1:0]   sweep_epoch
);

  localparam int TRACK_DEPTH = 8;
  localparam int AGE_COUNT_W = AGE_W + 1;

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // FREE CONSTANTS
  // Registers without reset that hold their start value form the arbitrary constants.
  dup_key_t               watch_key;
  logic                   watch_domain;
  logic     [EPOCH_W-1:0] watch_epoch;
  logic     [  AGE_W-1:0] forget_time;

  always_ff @(posedge clk) begin
    watch_key    <= watch_key;
    watch_domain <= watch_domain;
    watch_epoch  <= watch_epoch;
    forget_time  <= forget_time;
  end

  // DESIGN
  rsp_dup_if dup_if ();
  logic [NUM_DOMAINS-1:0] sweep_done;
  logic                   init_done;
  logic                   evict;

  assign dup_if.req_valid = req_valid;
  assign dup_if.req = req;

  rsp_dupdisc #(
      .SET_W      (SET_W),
      .AGE_SHIFT  (0),
      .WALK_STARVE(2)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .dup_i      (dup_if),
      .forget_time(forget_time),
      .sweep_req  (sweep_req),
      .sweep_epoch(sweep_epoch),
      .sweep_done (sweep_done),
      .init_done  (init_done),
      .evict      (evict)
  );

  // ENVIRONMENT
  // A request is held until it is taken, and a sweep's epoch is stable while it is asked for.
  // The host is never a cut-through candidate, so header-time requests never name it.
  logic                                  stalled;
  dup_req_t                              stalled_req;
  logic     [NUM_DOMAINS-1:0]            sweep_req_q;
  logic     [NUM_DOMAINS-1:0][EPOCH_W-1:0] sweep_epoch_q;

  always_ff @(posedge clk) begin
    stalled       <= rst_n && req_valid && !dup_if.req_ready;
    stalled_req   <= req;
    sweep_req_q   <= rst_n ? sweep_req : '0;
    sweep_epoch_q <= sweep_epoch;
  end

  // The hash stand-in covers the three lowest key bits only.
  if (FREE_KEY_W > 3) begin : g_free_key_check
    $error("FREE_KEY_W is larger than the hash stand-in covers");
  end

  // Keys differ from the watched key in their low bits only, which keeps the search small.
  always_comb begin
    if (req_valid) begin
      assume (req.key[KEY_W-1:FREE_KEY_W] == watch_key[KEY_W-1:FREE_KEY_W]);
    end
    // Forwarding never cuts through to the host, and marks only a ring port at the header.
    if (req_valid && req.kind == DUP_HDR) begin
      assume (!req.cand[HOST_PORT]);
      assume (!req.arrival_set || req.arrival != port_t'(HOST_PORT));
    end
    if (stalled) begin
      assume (req_valid && req == stalled_req);
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (sweep_req_q[d] && sweep_req[d]) begin
        assume (sweep_epoch[d] == sweep_epoch_q[d]);
      end
    end
  end

  // REQUESTS IN FLIGHT
  typedef struct packed {
    logic       watched;
    dup_kind_e  kind;
    port_mask_t cand;
    logic       arrival_set;
    port_t      arrival;
  } track_t;

  track_t [TRACK_DEPTH-1:0] track;
  logic [$clog2(TRACK_DEPTH+1)-1:0] track_count;
  logic accept;
  track_t head;
  track_t incoming;

  assign accept = req_valid && dup_if.req_ready;
  assign head = track[0];
  assign incoming = '{
          watched: req.key == watch_key && req.domain == watch_domain && req.epoch == watch_epoch,
          kind: req.kind,
          cand: req.cand,
          arrival_set: req.arrival_set,
          arrival: req.arrival
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_count <= '0;
    end else begin
      for (int i = 0; i < TRACK_DEPTH; i++) begin
        automatic int slot = i + (dup_if.rsp_valid ? 1 : 0);
        if (slot < TRACK_DEPTH) begin
          track[i] <= track[slot];
        end
      end
      if (accept) begin
        track[32'(track_count)-(dup_if.rsp_valid ? 1 : 0)] <= incoming;
      end
      track_count <= track_count + $bits(track_count)'(accept)
          - $bits(track_count)'(dup_if.rsp_valid);
    end
  end

  // WATCHED KEY
  logic                   watch_seen;  // a request of the key that allocates has answered
  logic                   host_given;  // host granted since the key's entry was made
  logic [AGE_COUNT_W-1:0] watch_age;  // cycles since that allocation answered, so issue to issue
  logic                   disturbed;  // an eviction, a sweep or another epoch of the domain could remove it
  logic                   watch_rsp;
  port_mask_t             fresh_grant;

  assign watch_rsp = rst_n && dup_if.rsp_valid && track_count != 0 && head.watched;

  always_comb begin
    port_mask_t arrival_mask;
    arrival_mask = '0;
    if (head.arrival_set && 32'(head.arrival) < NUM_PORTS) begin
      arrival_mask[head.arrival] = 1'b1;
    end
    unique case (head.kind)
      DUP_HDR: fresh_grant = head.cand | arrival_mask;
      DUP_REG: fresh_grant = head.cand;
      DUP_END: fresh_grant = head.cand & ~arrival_mask;
      default: fresh_grant = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_seen <= 1'b0;
      host_given <= 1'b0;
      watch_age  <= '0;
      disturbed  <= 1'b0;
    end else begin
      if (watch_age != '1) begin
        watch_age <= watch_age + 1'b1;
      end
      if (evict || (sweep_req[watch_domain] && sweep_epoch[watch_domain] != watch_epoch)
          || (accept && req.domain == watch_domain && req.epoch != watch_epoch)) begin
        disturbed <= 1'b1;
      end
      if (watch_rsp && head.kind != DUP_UNDO) begin
        watch_seen <= 1'b1;
        if (!dup_if.rsp.hit) begin
          host_given <= dup_if.rsp.grant[HOST_PORT];
          watch_age  <= AGE_COUNT_W'(1);
        end else begin
          host_given <= host_given || dup_if.rsp.grant[HOST_PORT];
        end
      end
    end
  end

  // PROPERTIES
  logic first_check;
  logic first_ok;
  logic once_check;
  logic once_ok;

  assign first_check = watch_rsp && !watch_seen;
  assign first_ok = !dup_if.rsp.hit && dup_if.rsp.grant == fresh_grant && dup_if.rsp.defer == '0;
  assign once_check = watch_rsp && watch_seen && host_given && !disturbed
      && watch_age <= AGE_COUNT_W'(forget_time);
  assign once_ok = !dup_if.rsp.grant[HOST_PORT];

`ifdef CHECK_FIRST_COPY
  p_first_copy_kept :
  assert property (@(posedge clk) !first_check || first_ok);
`endif

`ifdef CHECK_HOST_ONCE
  p_host_once :
  assert property (@(posedge clk) !once_check || once_ok);
`endif

  p_track_bounded :
  assert property (@(posedge clk) !rst_n || 32'(track_count) <= 4);

  p_response_expected :
  assert property (@(posedge clk) !(rst_n && dup_if.rsp_valid) || track_count != 0);

  // REACH
  c_host_twice_offered :
  cover property (@(posedge clk) watch_rsp && watch_seen && host_given && head.kind == DUP_END
      && head.cand[HOST_PORT]);

endmodule
