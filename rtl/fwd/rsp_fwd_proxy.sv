// Proxy node table: 32 sets of four ways in RAM, with its lookup pipeline on the record path.
module rsp_fwd_proxy
  import rsp_pkg::*;
  import rsp_fwd_pkg::*;
#(
    parameter int TICK_W = PROXY_TICK_W  // a tick is 2^TICK_W core cycles
) (
    input logic clk,
    input logic rst_n,

    // RECORDS
    input  logic in_valid,
    output logic in_ready,
    input  rec_t in_rec,
    output logic out_valid,
    input  logic out_ready,
    output rec_t out_rec,    // proxy_src and proxy_dst filled for header records

    // LEARNING
    input logic        learn_valid,
    input logic        learn_pair,
    input logic [47:0] learn_addr,

    // A change of a GMII port's active mode clears its pair.
    input mode_e mode[NUM_GMII],

    rsp_proxy_if.fwd acc,

    output logic busy  // a record is in the lookup pipeline
);

  localparam int Ways = PROXY_WAYS;
  localparam int Sets = PROXY_SETS;
  localparam int Entries = PROXY_ENTRIES;
  localparam int SetW = PROXY_SET_W;
  localparam int AgeW = PROXY_AGE_W;
  localparam int IndexW = PROXY_INDEX_W;
  localparam int WayW = $clog2(Ways);
  localparam int LearnDepth = 4;
  localparam int LearnPtrW = $clog2(LearnDepth);

  typedef logic [SetW-1:0] set_t;
  typedef logic [AgeW-1:0] age_t;
  typedef logic [WayW-1:0] way_t;

  typedef struct packed {
    logic [47:0] addr;
    age_t        stamp;
  } way_word_t;

  typedef way_word_t [Ways-1:0] set_word_t;

  // Every cycle has one use of the table's read port, in this order from reset.
  typedef enum logic [1:0] {
    SLOT_LEARN = 2'd0,  // read the set of the next learn
    SLOT_SRC   = 2'd1,  // write the learn, read the source set
    SLOT_DST   = 2'd2,  // read the destination set
    SLOT_SCRUB = 2'd3   // read the set due for ageing
  } slot_e;

  function automatic logic [IndexW-1:0] entry_of(input way_t way, input set_t set);
    return {way, set};
  endfunction

  // STATE IN FLOPS
  // Valid and pair bits stay in flops, so that every clear takes one cycle.
  logic  valid[Entries];
  logic  pair [Entries];

  // SLOT COUNTER
  slot_e slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= SLOT_LEARN;
    end else begin
      slot <= slot_e'(slot + 1'b1);
    end
  end

  // TICKS
  // now_ahead moves one cycle before now, so a decision registered this cycle
  // uses the tick of the cycle it takes effect in.
  logic [TICK_W-1:0] prescale;
  age_t              now;
  age_t              now_ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prescale  <= '0;
      now       <= '0;
      now_ahead <= '0;
    end else begin
      prescale <= prescale + 1'b1;
      if (prescale == '1) begin
        now <= now + 1'b1;
      end
      if (prescale == TICK_W'({{(TICK_W - 1) {1'b1}}, 1'b0})) begin
        now_ahead <= now_ahead + 1'b1;
      end
    end
  end

  // CLEARING
  mode_e                 mode_q      [NUM_GMII];
  logic  [NUM_PAIRS-1:0] mode_change;
  logic  [NUM_PAIRS-1:0] pair_clear;

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_GMII; p++) begin
      if (!rst_n) begin
        mode_q[p] <= MODE_HSR;
      end else begin
        mode_q[p] <= mode[p];
      end
    end
  end

  always_comb begin
    mode_change = '0;
    for (int p = 0; p < NUM_GMII; p++) begin
      if (mode_q[p] != mode[p]) begin
        mode_change[pair_of(port_t'(p))] = 1'b1;
      end
    end
  end

  assign pair_clear = mode_change | acc.clear_pair;

  // TABLE RAM
  logic      ram_rd_en;
  set_t      ram_rd_addr;
  set_word_t ram_rd_data;
  logic      ram_wr_en;
  set_t      ram_wr_addr;
  set_word_t ram_wr_data;

  rsp_ram_1r1w #(
      .DEPTH(Sets),
      .WIDTH($bits(set_word_t))
  ) u_table (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // LEARN QUEUE
  // Learns wait here for their slot. A learn whose pair or the whole table is
  // cleared while it waits is marked lost, so it never brings back an entry
  // of a mode that a commit has left.
  logic                 queue_lost  [LearnDepth];
  logic                 queue_pair  [LearnDepth];
  logic [         47:0] queue_addr  [LearnDepth];
  set_t                 queue_set   [LearnDepth];
  logic [LearnPtrW-1:0] queue_head;
  logic [LearnPtrW-1:0] queue_tail;
  logic [  LearnPtrW:0] queue_count;
  logic                 queue_push;
  logic                 queue_pop;

  assign queue_push = learn_valid && queue_count != (LearnPtrW + 1)'(LearnDepth);
  assign queue_pop  = slot == SLOT_LEARN && queue_count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (queue_push) begin
        queue_tail <= queue_tail + 1'b1;
      end
      if (queue_pop) begin
        queue_head <= queue_head + 1'b1;
      end
      queue_count <= queue_count + (LearnPtrW + 1)'(queue_push) - (LearnPtrW + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < LearnDepth; i++) begin
      if (!rst_n) begin
        queue_lost[i] <= 1'b0;
      end else if (queue_push && queue_tail == LearnPtrW'(i)) begin
        queue_lost[i] <= acc.clear_all || pair_clear[learn_pair];
      end else if (acc.clear_all || pair_clear[queue_pair[i]]) begin
        queue_lost[i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_pair[queue_tail] <= learn_pair;
      queue_addr[queue_tail] <= learn_addr;
      queue_set[queue_tail]  <= proxy_hash(learn_addr);
    end
  end

  // LEARN STAGE
  // The set is read in the learn slot and written in the next cycle, before
  // any other learn reads it, so one address never takes two ways.
  logic            learn_busy;
  logic            learn_lost;
  logic            learn_pair_q;
  logic [    47:0] learn_addr_q;
  set_t            learn_set;
  logic [Ways-1:0] way_hit;
  logic [Ways-1:0] way_free;
  way_t            write_way;
  logic            learn_miss;
  logic            learn_full;
  logic            learn_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      learn_busy <= 1'b0;
      learn_lost <= 1'b0;
    end else if (queue_pop) begin
      learn_busy <= 1'b1;
      learn_lost <= queue_lost[queue_head] || acc.clear_all || pair_clear[queue_pair[queue_head]];
    end else begin
      learn_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_pop) begin
      learn_pair_q <= queue_pair[queue_head];
      learn_addr_q <= queue_addr[queue_head];
      learn_set    <= queue_set[queue_head];
    end
  end

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      way_hit[w] = valid[entry_of(way_t'(w), learn_set)] && pair[entry_of(way_t'(w), learn_set)] ==
          learn_pair_q && ram_rd_data[w].addr == learn_addr_q;
      way_free[w] = !valid[entry_of(way_t'(w), learn_set)];
    end
  end

  // A hit refreshes its way, otherwise the lowest free way takes the address.
  always_comb begin
    write_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (way_free[w]) begin
        write_way = way_t'(w);
      end
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (way_hit[w]) begin
        write_way = way_t'(w);
      end
    end
  end

  assign learn_miss  = learn_busy && way_hit == '0;
  assign learn_full  = learn_miss && way_free == '0;
  assign learn_write = learn_busy && !learn_full;

  always_comb begin
    ram_wr_data = ram_rd_data;
    ram_wr_data[write_way].addr = learn_addr_q;
    ram_wr_data[write_way].stamp = now;
  end

  assign ram_wr_en   = learn_write;
  assign ram_wr_addr = learn_set;

  // LOOKUP PIPELINE
  // A record enters in the learn slot, reads its source and destination sets
  // in the next two slots and leaves in the learn slot after.
  logic             look_valid;
  logic             look_done;
  rec_t             look_rec;
  logic             look_pair;
  set_t             look_src_set;
  set_t             look_dst_set;
  logic             look_src_hit;
  logic             look_dst_hit;
  logic  [Ways-1:0] snap_valid;
  logic  [Ways-1:0] snap_pair;
  logic             set_hit;
  logic  [    47:0] look_key;
  port_t            in_port;

  assign in_port  = in_rec.last ? in_rec.fin.port : in_rec.hdr.port;
  assign in_ready = slot == SLOT_LEARN && (!look_valid || out_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_valid <= 1'b0;
      look_done  <= 1'b0;
    end else if (in_ready) begin
      look_valid <= in_valid;
      look_done  <= 1'b0;
    end else if (out_valid && out_ready) begin
      look_valid <= 1'b0;
    end else if (slot == SLOT_SCRUB && look_valid) begin
      look_done <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_ready) begin
      look_rec     <= in_rec;
      look_pair    <= pair_of(in_port);
      look_src_set <= proxy_hash(in_rec.hdr.src);
      look_dst_set <= proxy_hash(in_rec.hdr.dst);
    end
  end

  // The valid and pair bits are taken in the cycle of the read, so they match
  // the words the RAM returns.
  always_ff @(posedge clk) begin
    for (int w = 0; w < Ways; w++) begin
      if (slot == SLOT_SRC) begin
        snap_valid[w] <= valid[entry_of(way_t'(w), look_src_set)];
        snap_pair[w]  <= pair[entry_of(way_t'(w), look_src_set)];
      end else if (slot == SLOT_DST) begin
        snap_valid[w] <= valid[entry_of(way_t'(w), look_dst_set)];
        snap_pair[w]  <= pair[entry_of(way_t'(w), look_dst_set)];
      end
    end
  end

  assign look_key = slot == SLOT_DST ? look_rec.hdr.src : look_rec.hdr.dst;

  always_comb begin
    set_hit = 1'b0;
    for (int w = 0; w < Ways; w++) begin
      if (snap_valid[w] && snap_pair[w] == look_pair && ram_rd_data[w].addr == look_key) begin
        set_hit = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (look_valid && !look_done) begin
      if (slot == SLOT_DST) begin
        look_src_hit <= !look_rec.last && set_hit;
      end
      if (slot == SLOT_SCRUB) begin
        look_dst_hit <= !look_rec.last && set_hit;
      end
    end
  end

  always_comb begin
    out_rec = look_rec;
    out_rec.proxy_src = look_src_hit;
    out_rec.proxy_dst = look_dst_hit;
  end

  assign out_valid = look_valid && look_done;
  assign busy      = look_valid;

  // SCRUBBER
  // One set every four cycles, so every entry is visited once every 128
  // cycles. The expiry is decided in the learn slot and takes effect in the
  // next one, where a learn of the same way wins.
  set_t            scrub_set;
  set_t            scrub_set_q;
  logic [Ways-1:0] scrub_expired;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_set <= '0;
    end else if (slot == SLOT_SCRUB) begin
      scrub_set <= scrub_set + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scrub_expired <= '0;
    end else if (slot == SLOT_LEARN) begin
      for (int w = 0; w < Ways; w++) begin
        scrub_expired[w] <= acc.forget != '0 &&
            age_t'(now_ahead - ram_rd_data[w].stamp) >= age_t'(acc.forget);
      end
    end else begin
      scrub_expired <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (slot == SLOT_SCRUB) begin
      scrub_set_q <= scrub_set;
    end
  end

  // READ PORT
  always_comb begin
    ram_rd_en   = 1'b0;
    ram_rd_addr = scrub_set;
    unique case (slot)
      SLOT_LEARN: begin
        ram_rd_en   = queue_count != '0;
        ram_rd_addr = queue_set[queue_head];
      end
      SLOT_SRC: begin
        ram_rd_en   = look_valid && !look_done;
        ram_rd_addr = look_src_set;
      end
      SLOT_DST: begin
        ram_rd_en   = look_valid && !look_done;
        ram_rd_addr = look_dst_set;
      end
      SLOT_SCRUB: begin
        ram_rd_en   = 1'b1;
        ram_rd_addr = scrub_set;
      end
      default: ;
    endcase
  end

  // ENTRY UPDATE
  // Removal wins over a learn of the same pair, and a learn over the
  // scrubber. The learned pair decides, so a way taken from another pair in
  // the cycle of its clear still keeps the new address.
  logic [Entries-1:0] write_entry;
  logic [Entries-1:0] scrub_entry;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      for (int s = 0; s < Sets; s++) begin
        write_entry[entry_of(way_t'(w), set_t'(s))] = learn_write && learn_set == set_t'(s) &&
            write_way == way_t'(w);
        scrub_entry[entry_of(way_t'(w), set_t'(s))] = scrub_expired[w] && scrub_set_q == set_t'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < Entries; e++) begin
      if (!rst_n) begin
        valid[e] <= 1'b0;
      end else if (acc.clear_all || (acc.clear_entry && acc.index == IndexW'(e))) begin
        valid[e] <= 1'b0;
      end else if (write_entry[e]) begin
        valid[e] <= !learn_lost && !pair_clear[learn_pair_q];
      end else if (valid[e] && pair_clear[pair[e]]) begin
        valid[e] <= 1'b0;
      end else if (scrub_entry[e]) begin
        valid[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < Entries; e++) begin
      if (write_entry[e]) begin
        pair[e] <= learn_pair_q;
      end
    end
  end

  // REGISTER VIEW
  // A copy of every entry's address and stamp, read at PROXY_INDEX each cycle.
  way_word_t   view_word;
  way_word_t   view_wr_data;
  logic        view_valid;
  logic        view_pair;
  age_t        view_now;
  proxy_view_t view_next;

  assign view_wr_data = '{addr: learn_addr_q, stamp: now};

  rsp_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH($bits(way_word_t))
  ) u_view (
      .clk    (clk),
      .wr_en  (learn_write),
      .wr_addr(entry_of(write_way, learn_set)),
      .wr_data(view_wr_data),
      .rd_en  (1'b1),
      .rd_addr(acc.index),
      .rd_data(view_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      view_valid <= 1'b0;
    end else begin
      view_valid <= valid[acc.index];
    end
  end

  always_ff @(posedge clk) begin
    view_pair <= pair[acc.index];
    view_now  <= now;
  end

  always_comb begin
    view_next = '0;
    if (view_valid) begin
      view_next.valid = 1'b1;
      view_next.pair  = view_pair;
      view_next.addr  = view_word.addr;
      view_next.age   = view_now - view_word.stamp;
    end
  end

  assign acc.view = view_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc.learn_miss <= 1'b0;
      acc.overflow   <= 1'b0;
    end else begin
      acc.learn_miss <= learn_miss;
      acc.overflow   <= learn_full;
    end
  end

  // SUPERVISION WALK
  // A second copy of the addresses, read at walk_index each cycle, so the
  // walk never takes a slot from the record path.
  logic [47:0] walk_word;

  rsp_ram_1r1w #(
      .DEPTH(Entries),
      .WIDTH(48)
  ) u_walk (
      .clk    (clk),
      .wr_en  (learn_write),
      .wr_addr(entry_of(write_way, learn_set)),
      .wr_data(learn_addr_q),
      .rd_en  (1'b1),
      .rd_addr(acc.walk_index),
      .rd_data(walk_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc.walk_valid <= 1'b0;
    end else begin
      acc.walk_valid <= valid[acc.walk_index];
    end
  end

  always_ff @(posedge clk) begin
    acc.walk_pair <= pair[acc.walk_index];
  end

  assign acc.walk_addr = walk_word;

endmodule
