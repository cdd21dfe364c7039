// Shared frame buffer with its writers, readers, slot round and free list.
module rsp_bufmgr
  import rsp_pkg::*;
(
    input logic clk,
    input logic rst_n,

    rsp_stream_if.snk wr_i   [NUM_PORTS],
    rsp_admit_if.src  admit_o[NUM_PORTS],
    rsp_copy_if.buffer copy_i,
    rsp_patch_if.buffer patch_i,
    rsp_deq_if.reader deq_i  [NUM_PORTS],
    rsp_stream_if.src rd_o   [NUM_PORTS],

    input  cfg_glb_t  glb,
    input  tx_level_t tx_level [ NUM_GMII],
    output logic      host_room,
    output logic      init_done,
    output buf_evt_t  evt      [NUM_PORTS]
);

  localparam int POS_W = 8;
  localparam int MAX_CELLS = 13;  // 1,532 bytes and the metadata take 13 cells
  localparam int NCELL_W = $clog2(MAX_CELLS + 1);
  localparam int RD_LAT = 3;
  localparam int CountW = CELL_W + 1;
  localparam int SlotW = 4;
  localparam int Il0Port = XGMII_PORT;
  localparam int Il1Port = XGMII_PORT + 1;

  // A GMII reader takes its next entry only while its MAC holds at most this
  // many words, so that a ring frame queued during the tail of a frame is
  // bound first. The next frame's first words still arrive before the gap ends.
  localparam tx_level_t BindLevel = 3;

  // At 10 Gb/s port 4 binds on the words in its frame FIFO and its MAC. The
  // level is high because a long frame queued behind short ones must be read
  // while they leave. Its last reads then wait for room in the FIFO.
  localparam int FrameDepth = 256;
  localparam int LevelW = $clog2(FrameDepth + 1);
  localparam int XgBindLevel = 184;

  // FLAT PORTS
  logic       [NUM_PORTS-1:0]              wr_valid;
  logic       [NUM_PORTS-1:0]              wr_ready;
  word_t                                   wr_word                              [NUM_PORTS];
  logic       [NUM_PORTS-1:0]              admit_valid;
  handle_t                                 admit_handle                         [NUM_PORTS];
  logic       [NUM_PORTS-1:0]              admit_admitted;
  logic       [NUM_PORTS-1:0]              trunc_valid;
  logic       [NUM_PORTS-1:0]              truncated;
  logic       [NUM_PORTS-1:0]              deq_valid;
  logic       [NUM_PORTS-1:0]              deq_ready;
  enq_t                                    deq_entry                            [NUM_PORTS];
  logic       [NUM_PORTS-1:0]              rd_valid;
  logic       [NUM_PORTS-1:0]              rd_ready;
  word_t                                   rd_word                              [NUM_PORTS];
  action_t                                 rd_act                               [NUM_PORTS];

  // WRITERS
  logic       [NUM_PORTS-1:0]              alloc_req;
  logic       [NUM_PORTS-1:0]              alloc_gnt;
  cell_t                                   alloc_cell;
  logic       [NUM_PORTS-1:0]              cell_take;
  logic       [NUM_PORTS-1:0]              wl_req;
  logic       [NUM_PORTS-1:0]              wl_gnt;
  cell_t                                   wl_addr                              [NUM_PORTS];
  cell_t                                   wl_data                              [NUM_PORTS];
  logic       [NUM_PORTS-1:0]              wb_req;
  logic       [NUM_PORTS-1:0]              wb_pair;
  logic       [NUM_PORTS-1:0]              wb_gnt;
  buf_addr_t                               wb_addr                              [NUM_PORTS];
  logic       [NUM_PORTS-1:0][ WORD_W-1:0] wb_data0;
  logic       [NUM_PORTS-1:0][ WORD_W-1:0] wb_data1;
  logic       [NUM_PORTS-1:0]              live_active;
  handle_t                                 live_handle                          [NUM_PORTS];
  logic       [NUM_PORTS-1:0][  POS_W-1:0] live_pos;
  logic       [NUM_PORTS-1:0]              live_ended;
  flen_t                                   live_len                             [NUM_PORTS];
  logic       [NUM_PORTS-1:0]              live_err;
  logic       [NUM_PORTS-1:0]              end_req;
  logic       [NUM_PORTS-1:0]              end_gnt;
  handle_t                                 end_handle                           [NUM_PORTS];
  cell_t                                   end_tail                             [NUM_PORTS];
  logic       [NUM_PORTS-1:0][NCELL_W-1:0] end_ncells;
  flen_t                                   end_len                              [NUM_PORTS];
  logic       [NUM_PORTS-1:0]              end_err;
  quota_src_e                              end_source                           [NUM_PORTS];

  // READERS
  logic       [NUM_PORTS-1:0]              st_req;
  logic       [NUM_PORTS-1:0]              st_gnt;
  handle_t                                 st_handle                            [NUM_PORTS];
  logic                                    st_end;
  flen_t                                   st_len;
  logic                                    st_err;
  logic       [NUM_PORTS-1:0]              rl_req;
  logic       [NUM_PORTS-1:0]              rl_gnt;
  cell_t                                   rl_addr                              [NUM_PORTS];
  cell_t                                   link_rdata;
  logic       [NUM_PORTS-1:0]              rb_req;
  logic       [NUM_PORTS-1:0]              rb_pair;
  logic       [NUM_PORTS-1:0]              rb_gnt;
  buf_addr_t                               rb_addr                              [NUM_PORTS];
  logic       [NUM_PORTS-1:0]              done_req;
  logic       [NUM_PORTS-1:0]              done_gnt;
  handle_t                                 done_handle                          [NUM_PORTS];
  logic       [NUM_PORTS-1:0]              bind_ok;
  logic       [   LevelW-1:0]              frame_level                          [NUM_PORTS];

  // SHARED STATE
  logic                                    free_init_done;
  logic                                    spare_load;
  logic                                    acct_init_done;
  logic       [   CountW-1:0]              free_count;
  logic       [   CountW-1:0]              host_cells;
  logic       [   CountW-1:0]              il0_cells;
  logic       [   CountW-1:0]              il1_cells;
  logic       [   CountW-1:0]              rel_cells;
  logic                                    room_ok;
  logic       [NUM_PORTS-1:0]              quota_ok;
  logic                                    cell_free;
  logic                                    rel_valid;
  logic                                    rel_ready;
  cell_t                                   rel_head;
  cell_t                                   rel_tail;
  logic       [  NCELL_W-1:0]              rel_ncells;
  quota_src_e                              rel_source;
  logic                                    copy_overflow;

  // SLOT ROUND
  logic       [    SlotW-1:0]              slot;
  logic                                    owner_write;
  port_mask_t                              owner_mask;
  logic       [NUM_PORTS-1:0]              wide;
  logic                                    fast;  // port 4 on XGMII, registered
  logic                                    req_en;
  logic                                    req_we;
  logic                                    req_pair;
  buf_addr_t                               req_addr;
  logic       [   WORD_W-1:0]              req_wdata0;
  logic       [   WORD_W-1:0]              req_wdata1;
  logic       [   WORD_W-1:0]              ram_rdata0;
  logic       [   WORD_W-1:0]              ram_rdata1;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_flat
    assign wr_valid[p] = wr_i[p].valid;
    assign wr_word[p] = wr_i[p].word;
    assign wr_i[p].ready = wr_ready[p];
    assign admit_o[p].valid = admit_valid[p];
    assign admit_o[p].handle = admit_handle[p];
    assign admit_o[p].admitted = admit_admitted[p];
    assign admit_o[p].trunc_valid = trunc_valid[p];
    assign admit_o[p].truncated = truncated[p];
    assign deq_valid[p] = deq_i[p].valid;
    assign deq_entry[p] = deq_i[p].entry;
    assign deq_i[p].ready = deq_ready[p];
    assign rd_o[p].valid = rd_valid[p];
    assign rd_o[p].word = rd_word[p];
    assign rd_o[p].act = rd_act[p];
    assign rd_ready[p] = rd_o[p].ready;
  end

  /* verilator lint_off UNUSEDSIGNAL */  // ingress actions, ring cell takes and checker taps
  action_t unused_wr_act[NUM_PORTS];
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_unused
    assign unused_wr_act[p] = wr_i[p].act;
  end
  logic unused_taps;
  assign unused_taps = ^{cell_take[3:0], copy_overflow, glb.forget_time, glb.ring_limit,
                         glb.local_limit, glb.hold_time};
  /* verilator lint_on UNUSEDSIGNAL */

  // ADMISSION STATE
  assign init_done = free_init_done && acct_init_done;
  assign room_ok = free_count > CountW'(glb.gen_reserve);
  assign cell_free = free_count != '0;

  // QUOTAS
  // Each local source counts the cells of its own frames, from the cell taken
  // to the frame's release. Generator frames count nowhere.
  assign rel_cells = (rel_valid && rel_ready) ? CountW'(rel_ncells) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_cells <= '0;
      il0_cells  <= '0;
      il1_cells  <= '0;
      host_room  <= 1'b0;
    end else begin
      host_cells <= host_cells + CountW'(cell_take[HOST_PORT]) -
          ((rel_source == QUOTA_HOST) ? rel_cells : '0);
      il0_cells <= il0_cells + CountW'(cell_take[Il0Port]) -
          ((rel_source == QUOTA_IL0) ? rel_cells : '0);
      il1_cells <= il1_cells + CountW'(cell_take[Il1Port]) -
          ((rel_source == QUOTA_IL1) ? rel_cells : '0);
      host_room <= init_done && (host_cells + CountW'(MAX_CELLS) <= glb.host_quota) &&
          (free_count >= CountW'(glb.gen_reserve) + CountW'(MAX_CELLS));
    end
  end

  always_comb begin
    quota_ok = '1;
    quota_ok[HOST_PORT] = host_cells < glb.host_quota;
    quota_ok[Il0Port] = il0_cells < glb.il0_quota;
    quota_ok[Il1Port] = il1_cells < glb.il1_quota;
  end

  // LATE BINDING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bind_ok <= '0;
    end else begin
      for (int p = 0; p < NUM_GMII; p++) begin
        bind_ok[p] <= tx_level[p] <= BindLevel;
      end
      if (fast) begin
        bind_ok[XGMII_PORT] <= (LevelW + 1)'(frame_level[XGMII_PORT]) +
            (LevelW + 1)'(tx_level[XGMII_PORT]) <= (LevelW + 1)'(XgBindLevel);
      end
      bind_ok[HOST_PORT] <= 1'b1;
    end
  end

  // ATTACHMENT
  // The attachment is registered here, so that no path runs from the register
  // bank through the slot round to the outputs. It changes only while port 4
  // is idle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fast <= 1'b0;
    end else begin
      fast <= glb.xgmii_attach;
    end
  end

  // PAIR MOVES
  // The host always moves two words a slot, port 4 only at 10 Gb/s.
  always_comb begin
    wide = '0;
    wide[HOST_PORT] = 1'b1;
    wide[XGMII_PORT] = fast;
  end

  // WRITERS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_wr
    rsp_bufmgr_wr #(
        .PORT      (port_t'(p)),
        .POS_W     (POS_W),
        .MAX_CELLS (MAX_CELLS),
        .FIFO_DEPTH((p == HOST_PORT) ? 4 : (p == XGMII_PORT) ? 32 : 2)
    ) u_wr (
        .clk           (clk),
        .rst_n         (rst_n),
        .init_done     (init_done),
        .spare_load    (spare_load),
        .wide          (wide[p]),
        .in_valid      (wr_valid[p]),
        .in_ready      (wr_ready[p]),
        .in_word       (wr_word[p]),
        .admit_valid   (admit_valid[p]),
        .admit_handle  (admit_handle[p]),
        .admit_admitted(admit_admitted[p]),
        .trunc_valid   (trunc_valid[p]),
        .truncated     (truncated[p]),
        .room_ok       (room_ok),
        .quota_ok      (quota_ok[p]),
        .cell_free     (cell_free),
        .alloc_req     (alloc_req[p]),
        .alloc_gnt     (alloc_gnt[p]),
        .alloc_cell    (alloc_cell),
        .cell_take     (cell_take[p]),
        .link_req      (wl_req[p]),
        .link_gnt      (wl_gnt[p]),
        .link_addr     (wl_addr[p]),
        .link_data     (wl_data[p]),
        .buf_req       (wb_req[p]),
        .buf_pair      (wb_pair[p]),
        .buf_gnt       (wb_gnt[p]),
        .buf_addr      (wb_addr[p]),
        .buf_data0     (wb_data0[p]),
        .buf_data1     (wb_data1[p]),
        .live_active   (live_active[p]),
        .live_handle   (live_handle[p]),
        .live_pos      (live_pos[p]),
        .live_ended    (live_ended[p]),
        .live_len      (live_len[p]),
        .live_err      (live_err[p]),
        .end_req       (end_req[p]),
        .end_gnt       (end_gnt[p]),
        .end_handle    (end_handle[p]),
        .end_tail      (end_tail[p]),
        .end_ncells    (end_ncells[p]),
        .end_len       (end_len[p]),
        .end_err       (end_err[p]),
        .end_source    (end_source[p]),
        .evt           (evt[p])
    );
  end

  // READERS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rd
    rsp_bufmgr_rd #(
        .POS_W       (POS_W),
        .RD_LAT      (RD_LAT),
        .OUT_DEPTH   ((p == HOST_PORT) ? 8 : 4),
        .WHOLE_FRAMES(p == XGMII_PORT),
        .FRAME_DEPTH (FrameDepth)
    ) u_rd (
        .clk        (clk),
        .rst_n      (rst_n),
        .wide       (wide[p]),
        .frame_level(frame_level[p]),
        .bind_ok    (bind_ok[p]),
        .deq_valid  (deq_valid[p]),
        .deq_ready  (deq_ready[p]),
        .deq_entry  (deq_entry[p]),
        .out_valid  (rd_valid[p]),
        .out_ready  (rd_ready[p]),
        .out_word   (rd_word[p]),
        .out_act    (rd_act[p]),
        .st_req     (st_req[p]),
        .st_gnt     (st_gnt[p]),
        .st_handle  (st_handle[p]),
        .st_end     (st_end),
        .st_len     (st_len),
        .st_err     (st_err),
        .live_active(live_active),
        .live_handle(live_handle),
        .live_pos   (live_pos),
        .live_ended (live_ended),
        .live_len   (live_len),
        .live_err   (live_err),
        .link_req   (rl_req[p]),
        .link_gnt   (rl_gnt[p]),
        .link_addr  (rl_addr[p]),
        .link_rdata (link_rdata),
        .buf_req    (rb_req[p]),
        .buf_pair   (rb_pair[p]),
        .buf_gnt    (rb_gnt[p]),
        .buf_addr   (rb_addr[p]),
        .buf_rdata0 (ram_rdata0),
        .buf_rdata1 (ram_rdata1),
        .done_req   (done_req[p]),
        .done_gnt   (done_gnt[p]),
        .done_handle(done_handle[p])
    );
  end

  // FREE LIST AND LINKS
  rsp_bufmgr_free #(
      .NCELL_W(NCELL_W)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (free_init_done),
      .spare_load(spare_load),
      .free_count(free_count),
      .alloc_req (alloc_req),
      .alloc_gnt (alloc_gnt),
      .alloc_cell(alloc_cell),
      .rel_valid (rel_valid),
      .rel_ready (rel_ready),
      .rel_head  (rel_head),
      .rel_tail  (rel_tail),
      .rel_ncells(rel_ncells),
      .wl_req    (wl_req),
      .wl_gnt    (wl_gnt),
      .wl_addr   (wl_addr),
      .wl_data   (wl_data),
      .rl_req    (rl_req),
      .rl_gnt    (rl_gnt),
      .rl_addr   (rl_addr),
      .link_rdata(link_rdata)
  );

  // FRAME STATUS
  rsp_bufmgr_acct #(
      .NCELL_W(NCELL_W)
  ) u_acct (
      .clk          (clk),
      .rst_n        (rst_n),
      .init_done    (acct_init_done),
      .copy_valid   (copy_i.valid),
      .copy_handle  (copy_i.handle),
      .copy_add     (copy_i.add),
      .copy_done    (copy_i.done),
      .end_req      (end_req),
      .end_gnt      (end_gnt),
      .end_handle   (end_handle),
      .end_tail     (end_tail),
      .end_ncells   (end_ncells),
      .end_len      (end_len),
      .end_err      (end_err),
      .end_source   (end_source),
      .done_req     (done_req),
      .done_gnt     (done_gnt),
      .done_handle  (done_handle),
      .st_req       (st_req),
      .st_gnt       (st_gnt),
      .st_handle    (st_handle),
      .st_end       (st_end),
      .st_len       (st_len),
      .st_err       (st_err),
      .rel_valid    (rel_valid),
      .rel_ready    (rel_ready),
      .rel_head     (rel_head),
      .rel_tail     (rel_tail),
      .rel_ncells   (rel_ncells),
      .rel_source   (rel_source),
      .copy_overflow(copy_overflow)
  );

  // SLOT ROUND
  // Slot 2p writes and slot 2p + 1 reads for GMII port p. Slots 12 and 13 are
  // the host's, 14 and 15 port 4's second pair at 10 Gb/s and idle otherwise.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
    end else begin
      slot <= slot + 1'b1;
    end
  end

  assign owner_write = !slot[0];

  always_comb begin
    owner_mask = '0;
    if (slot < SlotW'(2 * NUM_GMII)) begin
      owner_mask = port_mask_t'(1) << (slot >> 1);
    end else if (slot < SlotW'(2 * NUM_GMII + 2)) begin
      owner_mask[HOST_PORT] = 1'b1;
    end else begin
      owner_mask[XGMII_PORT] = fast;
    end
  end

  // GRANT
  // An idle slot goes to a patch write, then to port 4 at 10 Gb/s, then to the
  // host reader and the host writer. Port 4's writer goes before its reader,
  // because its classifier cannot be held for long while the frame FIFO of its
  // reader can wait.
  logic patch_gnt;

  always_comb begin
    wb_gnt = '0;
    rb_gnt = '0;
    patch_gnt = 1'b0;
    if (init_done) begin
      if (owner_write && |(wb_req & owner_mask)) begin
        wb_gnt = owner_mask;
      end else if (!owner_write && |(rb_req & owner_mask)) begin
        rb_gnt = owner_mask;
      end else if (patch_i.valid) begin
        patch_gnt = 1'b1;
      end else if (fast && wb_req[XGMII_PORT]) begin
        wb_gnt[XGMII_PORT] = 1'b1;
      end else if (fast && rb_req[XGMII_PORT]) begin
        rb_gnt[XGMII_PORT] = 1'b1;
      end else if (rb_req[HOST_PORT]) begin
        rb_gnt[HOST_PORT] = 1'b1;
      end else if (wb_req[HOST_PORT]) begin
        wb_gnt[HOST_PORT] = 1'b1;
      end
    end
  end

  // The buffer RAM registers the request of the grant cycle in every bank.
  assign req_en = |{wb_gnt, rb_gnt, patch_gnt};
  assign req_we = |{wb_gnt, patch_gnt};
  assign req_pair = |{wb_gnt & wb_pair, rb_gnt & rb_pair};

  assign patch_i.ready = patch_gnt;

  always_comb begin
    req_addr   = '0;
    req_wdata0 = '0;
    req_wdata1 = '0;
    if (patch_gnt) begin
      req_addr   = patch_i.addr;
      req_wdata0 = patch_i.data;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (wb_gnt[p]) begin
        req_addr   = wb_addr[p];
        req_wdata0 = wb_data0[p];
        req_wdata1 = wb_data1[p];
      end
      if (rb_gnt[p]) begin
        req_addr = rb_addr[p];
      end
    end
  end

  rsp_bufmgr_ram u_ram (
      .clk   (clk),
      .rst_n (rst_n),
      .en    (req_en),
      .we    (req_we),
      .pair  (req_pair),
      .addr  (req_addr),
      .wdata0(req_wdata0),
      .wdata1(req_wdata1),
      .rdata0(ram_rdata0),
      .rdata1(ram_rdata1)
  );

endmodule
