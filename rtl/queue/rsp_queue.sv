// Egress queues: entry pool, linked lists per egress and class, schedulers.
module rsp_queue
  import rsp_pkg::*;
#(
    parameter int ENTRIES = QUEUE_ENTRIES  // pool entries, a power of two
) (
    input logic clk,
    input logic rst_n,

    rsp_enq_if.queue enq_i,
    rsp_deq_if.queue deq_o[NUM_PORTS],

    input  cfg_glb_t                 glb,
    input  logic     [NUM_PORTS-1:0] port_up,
    output logic                     init_done,
    output que_evt_t                 evt      [NUM_PORTS]
);

  // Lists of one egress in scheduling order: ring priorities 7 to 0, link-local,
  // generator, local priorities 7 to 0.
  localparam int LISTS = 18;
  localparam int LIST_W = $clog2(LISTS);
  localparam int NUM_LISTS = NUM_PORTS * LISTS;
  localparam int LID_W = $clog2(NUM_LISTS);
  localparam int LID_SLOTS = 2 ** LID_W;  // list state rounded up, the top slots stay empty
  localparam int CountW = QENTRY_W + 1;
  localparam int DROP_DEPTH = 2;
  localparam int IDX_W = $clog2(ENTRIES);

  typedef logic [IDX_W-1:0] qidx_t;
  typedef logic [LIST_W-1:0] list_t;
  typedef logic [LID_W-1:0] lid_t;

  function automatic list_t list_of(input qclass_e qclass, input logic [PRIO_W-1:0] prio);
    logic [PRIO_W-1:0] rank;
    rank = ~prio;
    unique case (qclass)
      QC_RING:      return list_t'(rank);
      QC_LINKLOCAL: return list_t'(8);
      QC_GEN:       return list_t'(9);
      default:      return list_t'(10) + list_t'(rank);
    endcase
  endfunction

  function automatic qclass_e class_of(input list_t list);
    if (list < list_t'(8)) begin
      return QC_RING;
    end else if (list == list_t'(8)) begin
      return QC_LINKLOCAL;
    end else if (list == list_t'(9)) begin
      return QC_GEN;
    end
    return QC_LOCAL;
  endfunction

  function automatic lid_t lid_of(input port_t egress, input list_t list);
    return lid_t'(egress) * lid_t'(LISTS) + lid_t'(list);
  endfunction

  // INIT AND PHASE
  logic init_busy;
  qidx_t init_idx;
  logic phase_d;  // dequeue half of the two-cycle round

  // LISTS
  qidx_t head[LID_SLOTS];
  qidx_t tail[LID_SLOTS];
  logic [LID_SLOTS-1:0] nonempty;
  logic [NUM_PORTS-1:0][NUM_QCLASS-1:0][CountW-1:0] depth;
  logic [NUM_PORTS-1:0][NUM_QCLASS-1:0][CountW-1:0] depth_next;
  logic [NUM_PORTS-1:0][NUM_QCLASS-1:0] depth_up;
  logic [NUM_PORTS-1:0][NUM_QCLASS-1:0] depth_down;

  // FREE ENTRIES
  qidx_t free_head;
  qidx_t free_tail;
  logic [CountW-1:0] free_count;
  logic free_wait;
  qidx_t alloc;
  logic alloc_valid;
  logic refill;

  // ENQUEUE STAGE
  logic in_valid;
  enq_t in_entry;
  logic in_under_limit;
  logic in_port_up;
  logic in_drop_ready;
  list_t in_list;
  lid_t in_lid;
  logic in_room;
  logic in_down;
  logic in_drop;
  logic in_stall;
  logic do_append;
  logic do_drop;
  logic in_done;

  // PRESENTATION PER EGRESS
  logic [NUM_PORTS-1:0] pres_valid;
  enq_t pres_entry[NUM_PORTS];
  list_t pres_list[NUM_PORTS];
  qidx_t pres_idx[NUM_PORTS];
  logic [NUM_PORTS-1:0] pend_take;
  logic [NUM_PORTS-1:0] head_wait;
  lid_t head_wait_lid;
  logic [NUM_PORTS-1:0] load_wait;
  list_t load_list;
  qidx_t load_idx;
  list_t best[NUM_PORTS];
  list_t load_best;
  logic [NUM_PORTS-1:0] has_any;
  logic [NUM_PORTS-1:0] need_load;
  logic [NUM_PORTS-1:0] take_sel;
  logic [NUM_PORTS-1:0] load_sel;

  // DROPPED ENTRIES PER EGRESS
  logic [NUM_PORTS-1:0] drop_push;
  logic [NUM_PORTS-1:0] drop_in_ready;
  logic [NUM_PORTS-1:0] drop_valid;
  logic [NUM_PORTS-1:0] drop_pop;
  enq_t drop_entry[NUM_PORTS];
  logic [NUM_PORTS-1:0][1:0] drop_count;

  // DEQUEUE PORTS
  logic [NUM_PORTS-1:0] deq_valid;
  logic [NUM_PORTS-1:0] deq_ready;
  enq_t deq_entry[NUM_PORTS];
  logic [NUM_PORTS-1:0] deq_take;
  logic [NUM_PORTS-1:0] pres_take;
  logic [NUM_PORTS-1:0] flush_take;

  // RAMS
  logic pool_en;
  logic pool_we;
  qidx_t pool_addr;
  enq_t pool_rdata;
  logic next_wr_en;
  qidx_t next_wr_addr;
  qidx_t next_wr_data;
  logic next_rd_en;
  qidx_t next_rd_addr;
  qidx_t next_rdata;

  // TAKE PROCESSING
  port_t take_port;
  list_t take_list;
  lid_t take_lid;
  qidx_t take_idx;
  logic take_last;
  logic take_any;
  port_t load_port;
  logic load_any;

  logic [NUM_PORTS-1:0][NUM_QCLASS-1:0] credit;
  logic rsv_underflow;

  // INIT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_idx  <= '0;
      init_done <= 1'b0;
      phase_d   <= 1'b0;
    end else begin
      if (init_busy) begin
        init_idx <= init_idx + 1'b1;
        if (init_idx == qidx_t'(ENTRIES - 1)) begin
          init_busy <= 1'b0;
          init_done <= 1'b1;
        end
      end else begin
        phase_d <= !phase_d;
      end
    end
  end

  // ENQUEUE STAGE
  // One enqueue is taken every other cycle and placed in the enqueue half.
  assign enq_i.ready = init_done && !in_valid;
  assign in_list = list_of(in_entry.qclass, in_entry.prio);
  assign in_lid = lid_of(in_entry.egress, in_list);

  // Every list class is compared with its limit from the registers, and the
  // entry only selects a flag, which keeps the compare off the entry's path.
  // Egress 7 does not exist. Its padded entries read as a full port that is
  // down, so no read passes the end of an array.
  localparam int PortSlots = 2 ** PORT_W;

  logic [PortSlots-1:0][NUM_QCLASS-1:0] under_limit;
  logic [PortSlots-1:0] port_up_pad;
  logic [PortSlots-1:0] drop_ready_pad;

  assign port_up_pad    = PortSlots'(port_up);
  assign drop_ready_pad = PortSlots'(drop_in_ready);
  assign in_under_limit = under_limit[in_entry.egress][in_entry.qclass];
  assign in_port_up     = port_up_pad[in_entry.egress];
  assign in_drop_ready  = drop_ready_pad[in_entry.egress];
  assign in_room        = alloc_valid && in_under_limit;

  always_comb begin
    under_limit = '0;
    for (int g = 0; g < NUM_PORTS; g++) begin
      for (int c = 0; c < NUM_QCLASS; c++) begin
        under_limit[g][c] = depth[g][c] <
            CountW'((c == int'(QC_RING)) ? glb.ring_limit : glb.local_limit);
      end
    end
  end

  assign in_down   = !in_port_up;
  assign in_drop   = in_down || !in_room;
  assign in_stall  = in_drop && !in_drop_ready;
  assign in_done   = !phase_d && in_valid && !in_stall;  // in_valid sets only after init
  assign do_append = in_done && !in_drop;
  assign do_drop   = in_done && in_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (enq_i.valid && enq_i.ready) begin
      in_valid <= 1'b1;
    end else if (in_done) begin
      in_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (enq_i.valid && enq_i.ready) begin
      in_entry <= enq_i.entry;
    end
  end

  // FREE ENTRIES
  // The pool's free list is a FIFO threaded through the next RAM. One entry is
  // kept popped so that an append needs no read.
  assign refill = init_done && !phase_d && !free_wait && free_count != '0 &&
      (!alloc_valid || do_append);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_head   <= '0;
      free_tail   <= '0;
      free_count  <= '0;
      free_wait   <= 1'b0;
      alloc       <= '0;
      alloc_valid <= 1'b0;
    end else begin
      free_wait <= refill && free_count > CountW'(1);
      if (free_wait) begin
        free_head <= next_rdata;
      end

      if (init_busy && init_idx == qidx_t'(ENTRIES - 1)) begin
        alloc       <= '0;
        alloc_valid <= 1'b1;
        free_head   <= qidx_t'(1);
        free_tail   <= qidx_t'(ENTRIES - 1);
        free_count  <= CountW'(ENTRIES - 1);
      end else begin
        if (refill) begin
          alloc       <= free_head;
          alloc_valid <= 1'b1;
        end else if (do_append) begin
          alloc_valid <= 1'b0;
        end

        if (take_any) begin
          free_tail <= take_idx;
          if (free_count == '0) begin
            free_head <= take_idx;
          end
        end
        free_count <= free_count - CountW'(refill) + CountW'(take_any);
      end
    end
  end

  // SCHEDULER
  for (genvar g = 0; g < NUM_PORTS; g++) begin : g_best
    always_comb begin
      best[g]    = '0;
      has_any[g] = 1'b0;
      for (int l = LISTS - 1; l >= 0; l--) begin
        if (nonempty[g*LISTS+l]) begin
          best[g]    = list_t'(l);
          has_any[g] = 1'b1;
        end
      end
    end
  end

  // DEQUEUE PORTS
  // Dropped entries go out first as discards, so the buffer can free them while
  // the egress is busy or stalled. A port taken down sees its lists as discards.
  for (genvar g = 0; g < NUM_PORTS; g++) begin : g_deq
    always_comb begin
      deq_entry[g] = pres_entry[g];
      if (drop_valid[g]) begin
        deq_valid[g] = 1'b1;
        deq_entry[g] = drop_entry[g];
        deq_entry[g].action.fmt = FMT_DISCARD;
      end else begin
        deq_valid[g] = pres_valid[g] && pres_list[g] == best[g];
        if (!port_up[g]) begin
          deq_entry[g].action.fmt = FMT_DISCARD;
        end
      end
    end

    assign deq_o[g].valid = deq_valid[g];
    assign deq_o[g].entry = deq_entry[g];
    assign deq_ready[g] = deq_o[g].ready;
    assign deq_take[g] = deq_valid[g] && deq_ready[g];
    assign drop_pop[g] = deq_take[g] && drop_valid[g];
    assign pres_take[g] = deq_take[g] && !drop_valid[g];
    assign flush_take[g] = pres_take[g] && !port_up[g];
    assign drop_push[g] = do_drop && in_entry.egress == port_t'(g);

    rsp_sync_fifo #(
        .WIDTH($bits(enq_t)),
        .DEPTH(DROP_DEPTH)
    ) u_drop (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (drop_push[g]),
        .in_ready (drop_in_ready[g]),
        .in_data  (in_entry),
        .out_valid(drop_valid[g]),
        .out_ready(drop_pop[g]),
        .out_data (drop_entry[g]),
        .count    (drop_count[g])
    );

    assign need_load[g] = !pres_valid[g] && !pend_take[g] && !head_wait[g] && !load_wait[g] &&
        has_any[g];
  end

  // TAKE AND LOAD ARBITERS
  rsp_bufmgr_arb #(
      .N(NUM_PORTS)
  ) u_take_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(init_done && phase_d),
      .req   (pend_take),
      .gnt   (take_sel)
  );

  rsp_bufmgr_arb #(
      .N(NUM_PORTS)
  ) u_load_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(init_done && phase_d),
      .req   (need_load),
      .gnt   (load_sel)
  );

  always_comb begin
    take_port = '0;
    take_list = '0;
    take_idx  = '0;
    load_port = '0;
    load_best = '0;
    for (int g = 0; g < NUM_PORTS; g++) begin
      if (take_sel[g]) begin
        take_port = port_t'(g);
        take_list = pres_list[g];
        take_idx  = pres_idx[g];
      end
      if (load_sel[g]) begin
        load_port = port_t'(g);
        load_best = best[g];
      end
    end
  end

  assign take_any  = |take_sel;
  assign load_any  = |load_sel;
  assign take_lid  = lid_of(take_port, take_list);
  assign take_last = head[take_lid] == tail[take_lid];

  // LIST STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nonempty      <= '0;
      pres_valid    <= '0;
      pend_take     <= '0;
      head_wait     <= '0;
      head_wait_lid <= '0;
      load_wait     <= '0;
      load_list     <= '0;
      load_idx      <= '0;
      for (int g = 0; g < NUM_PORTS; g++) begin
        pres_list[g] <= '0;
        pres_idx[g]  <= '0;
      end
    end else begin
      // Append in the enqueue half
      if (do_append) begin
        tail[in_lid] <= alloc;
        if (!nonempty[in_lid]) begin
          head[in_lid]     <= alloc;
          nonempty[in_lid] <= 1'b1;
        end
      end

      // Takes by the readers
      for (int g = 0; g < NUM_PORTS; g++) begin
        if (pres_take[g]) begin
          pend_take[g]  <= 1'b1;
          pres_valid[g] <= 1'b0;
        end else if (pres_valid[g] && pres_list[g] != best[g]) begin
          pres_valid[g] <= 1'b0;
        end
      end

      // Pop the taken head in the dequeue half
      head_wait <= '0;
      if (|head_wait) begin
        head[head_wait_lid] <= next_rdata;
      end
      if (take_any) begin
        pend_take[take_port] <= 1'b0;
        if (take_last) begin
          nonempty[take_lid] <= 1'b0;
        end else begin
          head_wait[take_port] <= 1'b1;
          head_wait_lid        <= take_lid;
        end
      end

      // Load the best head for presentation
      load_wait <= load_sel;
      if (load_any) begin
        load_list <= load_best;
        load_idx  <= head[lid_of(load_port, load_best)];
      end
      for (int g = 0; g < NUM_PORTS; g++) begin
        if (load_wait[g]) begin
          pres_valid[g] <= 1'b1;
          pres_list[g]  <= load_list;
          pres_idx[g]   <= load_idx;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_PORTS; g++) begin
      if (load_wait[g]) begin
        pres_entry[g] <= pool_rdata;
      end
    end
  end

  // DEPTH
  always_comb begin
    for (int g = 0; g < NUM_PORTS; g++) begin
      for (int c = 0; c < NUM_QCLASS; c++) begin
        depth_up[g][c] = do_append && in_entry.egress == port_t'(g) &&
            in_entry.qclass == qclass_e'(c);
        depth_down[g][c] = take_any && take_port == port_t'(g) &&
            class_of(take_list) == qclass_e'(c);
        depth_next[g][c] = depth[g][c] + CountW'(depth_up[g][c]) - CountW'(depth_down[g][c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      depth <= '0;
    end else begin
      depth <= depth_next;
    end
  end

  // POOL RAM
  assign pool_en   = do_append || load_any;
  assign pool_we   = do_append;
  assign pool_addr = do_append ? alloc : head[lid_of(load_port, load_best)];

  rsp_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH($bits(enq_t))
  ) u_pool (
      .clk  (clk),
      .en   (pool_en),
      .we   (pool_we),
      .addr (pool_addr),
      .wdata(in_entry),
      .rdata(pool_rdata)
  );

  // NEXT RAM
  // The enqueue half links the new tail and reads the next free entry. The
  // dequeue half returns the taken entry and reads the new head of its list.
  // The read address leaves init_busy out, because nothing is read during the
  // init phase and the address drives all 32 rows of the RAM.
  always_comb begin
    next_wr_en   = 1'b0;
    next_wr_addr = '0;
    next_wr_data = '0;
    next_rd_en   = 1'b0;
    next_rd_addr = phase_d ? take_idx : free_head;
    if (init_busy) begin
      next_wr_en   = 1'b1;
      next_wr_addr = init_idx;
      next_wr_data = init_idx + 1'b1;
    end else if (!phase_d) begin
      next_wr_en   = do_append && nonempty[in_lid];
      next_wr_addr = tail[in_lid];
      next_wr_data = alloc;
      next_rd_en   = refill && free_count > CountW'(1);
    end else begin
      next_wr_en   = take_any && free_count != '0;
      next_wr_addr = free_tail;
      next_wr_data = take_idx;
      next_rd_en   = take_any && !take_last;
    end
  end

  rsp_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(IDX_W)
  ) u_next (
      .clk    (clk),
      .wr_en  (next_wr_en),
      .wr_addr(next_wr_addr),
      .wr_data(next_wr_data),
      .rd_en  (next_rd_en),
      .rd_addr(next_rd_addr),
      .rd_data(next_rdata)
  );

  // CREDITS
  rsp_queue_credit u_credit (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (init_done),
      .glb          (glb),
      .port_up      (port_up),
      .pool_free    (free_count + CountW'(alloc_valid)),
      .rsv_valid    (enq_i.rsv_valid),
      .rsv_mask     (enq_i.rsv_mask),
      .rsv_class    (enq_i.rsv_class),
      .unrsv_valid  (enq_i.unrsv_valid),
      .unrsv_mask   (enq_i.unrsv_mask),
      .unrsv_class  (enq_i.unrsv_class),
      .used_valid   (in_done),
      .used_port    (in_entry.egress),
      .used_class   (in_entry.qclass),
      .depth        (depth),
      .depth_up     (depth_up),
      .depth_down   (depth_down),
      .credit       (credit),
      .rsv_underflow(rsv_underflow)
  );

  assign enq_i.credit = credit;

  /* verilator lint_off UNUSEDSIGNAL */  // drop FIFO levels, the checker's underflow flag, buffer settings
  logic unused_taps;
  assign unused_taps = ^{drop_count, rsv_underflow, glb.forget_time, glb.host_quota, glb.il0_quota, glb.il1_quota, glb.xgmii_attach,
                         glb.gen_reserve};
  /* verilator lint_on UNUSEDSIGNAL */

  // EVENTS
  // An enqueue for a port that is down and a flushed take can fall in one
  // cycle. The second flush is owed and pulsed in a later cycle, because the
  // counters count pulses.
  logic [NUM_PORTS-1:0][1:0] flush_owed;
  logic [NUM_PORTS-1:0][1:0] flush_due;

  always_comb begin
    for (int g = 0; g < NUM_PORTS; g++) begin
      flush_due[g] = flush_owed[g] + 2'(drop_push[g] && in_down) + 2'(flush_take[g]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int g = 0; g < NUM_PORTS; g++) begin
        evt[g] <= '0;
      end
      flush_owed <= '0;
    end else begin
      for (int g = 0; g < NUM_PORTS; g++) begin
        evt[g].drop_full  <= drop_push[g] && !in_down;
        evt[g].drop_flush <= flush_due[g] != '0;
        flush_owed[g]     <= flush_due[g] - 2'(flush_due[g] != '0);
      end
    end
  end

endmodule
