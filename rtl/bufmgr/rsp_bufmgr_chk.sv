// Assertions on the shared buffer's handshakes, slots and cell use.
module rsp_bufmgr_chk
  import rsp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    input logic    [NUM_PORTS-1:0] wr_valid,
    input logic    [NUM_PORTS-1:0] wr_ready,
    input word_t                   wr_word       [NUM_PORTS],
    input logic    [NUM_PORTS-1:0] admit_valid,
    input logic    [NUM_PORTS-1:0] admit_admitted,
    input handle_t                 admit_handle  [NUM_PORTS],
    input logic    [NUM_PORTS-1:0] trunc_valid,
    input logic    [NUM_PORTS-1:0] truncated,
    input logic    [NUM_PORTS-1:0] bind_ok,
    input logic    [NUM_PORTS-1:0] deq_valid,
    input logic    [NUM_PORTS-1:0] deq_ready,
    input enq_t                    deq_entry     [NUM_PORTS],
    input logic    [NUM_PORTS-1:0] rd_valid,
    input logic    [NUM_PORTS-1:0] rd_ready,
    input word_t                   rd_word       [NUM_PORTS],
    input action_t                 rd_act        [NUM_PORTS],

    input logic       [          3:0] slot,
    input logic                       fast,
    input logic       [NUM_PORTS-1:0] wb_req,
    input logic       [NUM_PORTS-1:0] rb_req,
    input logic       [NUM_PORTS-1:0] wb_pair,
    input logic       [NUM_PORTS-1:0] rb_pair,
    input logic       [NUM_PORTS-1:0] wb_gnt,
    input logic       [NUM_PORTS-1:0] rb_gnt,
    input logic                       patch_gnt,
    input logic                       req_en,
    input logic                       req_pair,
    input logic       [          1:0] half_en,
    input buf_addr_t                  wb_addr      [NUM_PORTS],
    input buf_addr_t                  rb_addr      [NUM_PORTS],
    input logic       [NUM_PORTS-1:0] alloc_gnt,
    input cell_t                      alloc_cell,
    input logic       [     CELL_W:0] free_count,
    input logic       [     CELL_W:0] host_cells,
    input logic       [     CELL_W:0] il0_cells,
    input logic       [     CELL_W:0] il1_cells,
    input logic       [     CELL_W:0] rel_cells,
    input quota_src_e                 rel_source,
    input logic                       copy_overflow,
    input logic                       rel_valid,
    input logic                       rel_ready
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // WRITE STREAMS
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_closed_in_init :
    assert property (!init_done |-> !wr_ready[p])
    else $error("port %0d takes a word before the init phase ends", p);

    a_admit_with_sof :
    assert property (admit_valid[p] |-> wr_valid[p] && wr_ready[p] && wr_word[p].sof)
    else $error("port %0d: admission result without an accepted sof word", p);

    a_sof_admitted :
    assert property (wr_valid[p] && wr_ready[p] && wr_word[p].sof && init_done |-> admit_valid[p])
    else $error("port %0d: sof word taken without an admission result", p);

    a_no_admit_in_init :
    assert property (!init_done |-> !admit_valid[p])
    else $error("port %0d: frame admitted in the init phase", p);

    // TRUNCATION REPORTS
    logic report_due;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        report_due <= 1'b0;
      end else if (admit_valid[p] && admit_admitted[p]) begin
        report_due <= 1'b1;
      end else if (trunc_valid[p]) begin
        report_due <= 1'b0;
      end
    end

    a_report_due :
    assert property (trunc_valid[p] |-> report_due)
    else $error("port %0d: truncation report without an admitted frame", p);

    a_report_before_admit :
    assert property (admit_valid[p] && admit_admitted[p] |-> !report_due)
    else $error("port %0d: frame admitted before the last one was reported", p);

    a_truncated_reported :
    assert property (truncated[p] |-> trunc_valid[p])
    else $error("port %0d: truncation flag outside its report", p);

    // READ STREAMS
    word_t   out_word;
    word_t   out_word_q;
    action_t out_act;
    action_t out_act_q;
    assign out_word = rd_word[p];
    assign out_act  = rd_act[p];

    always_ff @(posedge clk) begin
      out_word_q <= out_word;
      out_act_q  <= out_act;
    end

    a_rd_hold :
    assert property (rd_valid[p] && !rd_ready[p] |=> rd_valid[p] && out_word === out_word_q)
    else $error("port %0d: read word changed before it was taken", p);

    a_rd_act_hold :
    assert property (rd_valid[p] && !rd_ready[p] && rd_word[p].sof |=> out_act === out_act_q)
    else $error("port %0d: egress action changed before the sof word was taken", p);

    a_rd_sof_meta :
    assert property (rd_valid[p] && rd_word[p].sof |-> rd_word[p].meta)
    else $error("port %0d: frame does not start with its metadata word", p);

    a_deq_entry_port :
    assert property (deq_valid[p] && deq_ready[p] |-> deq_entry[p].egress == port_t'(p))
    else $error("reader %0d took an entry for egress %0d", p, deq_entry[p].egress);

    a_late_bind :
    assert property (deq_valid[p] && deq_ready[p] && deq_entry[p].action.fmt != FMT_DISCARD
        |-> bind_ok[p])
    else $error("reader %0d took a frame while its MAC was busy", p);

    // SLOTS
    if (p < NUM_GMII) begin : g_gmii_slot
      a_write_slot :
      assert property (wb_gnt[p] && !(p == XGMII_PORT && fast) |-> slot == 4'(2 * p))
      else $error("writer %0d granted outside its slot", p);

      a_read_slot :
      assert property (rb_gnt[p] && !(p == XGMII_PORT && fast) |-> slot == 4'(2 * p + 1))
      else $error("reader %0d granted outside its slot", p);

      a_write_owner :
      assert property (init_done && slot == 4'(2 * p) && wb_req[p] |-> wb_gnt[p])
      else $error("writer %0d lost its own slot", p);

      a_read_owner :
      assert property (init_done && slot == 4'(2 * p + 1) && rb_req[p] |-> rb_gnt[p])
      else $error("reader %0d lost its own slot", p);

      a_narrow :
      assert property (!(p == XGMII_PORT && fast) |-> !(wb_gnt[p] && wb_pair[p]) &&
          !(rb_gnt[p] && rb_pair[p]))
      else $error("port %0d moved two words at 1 Gb/s", p);
    end
  end

  // SHARED SLOTS
  a_host_write_owner :
  assert property (init_done && slot == 4'(2 * NUM_GMII) && wb_req[HOST_PORT] |-> wb_gnt[HOST_PORT])
  else $error("host writer lost its own slot");

  a_host_read_owner :
  assert property (init_done && slot == 4'(2 * NUM_GMII + 1) && rb_req[HOST_PORT]
      |-> rb_gnt[HOST_PORT])
  else $error("host reader lost its own slot");

  a_fast_write_owner :
  assert property (init_done && fast && slot == 4'(2 * NUM_GMII + 2) && wb_req[XGMII_PORT]
      |-> wb_gnt[XGMII_PORT])
  else $error("port 4 writer lost its second slot");

  a_fast_read_owner :
  assert property (init_done && fast && slot == 4'(2 * NUM_GMII + 3) && rb_req[XGMII_PORT]
      |-> rb_gnt[XGMII_PORT])
  else $error("port 4 reader lost its second slot");

  // A pair stays inside one cell, so both halves address the same bank.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pair
    a_write_pair_cell :
    assert property (wb_gnt[p] && wb_pair[p] |-> wb_addr[p][CELL_WORD_W-1:0] != '1)
    else $error("writer %0d pair crosses a cell", p);

    a_read_pair_cell :
    assert property (rb_gnt[p] && rb_pair[p] |-> rb_addr[p][CELL_WORD_W-1:0] != '1)
    else $error("reader %0d pair crosses a cell", p);
  end

  a_one_access :
  assert property ($onehot0({wb_gnt, rb_gnt, patch_gnt}))
  else $error("two buffer accesses in one cycle");

  // HALF ENABLES
  a_half_single :
  assert property (req_en && !req_pair |-> $onehot(half_en))
  else $error("a single word enabled %b halves", half_en);

  a_half_pair :
  assert property (req_en && req_pair |-> half_en == 2'b11)
  else $error("a pair enabled halves %b", half_en);

  a_half_idle :
  assert property (!req_en |-> half_en == 2'b00)
  else $error("a half enabled without a grant");

  // CELLS
  a_free_count :
  assert property (free_count <= (CELL_W + 1)'(NUM_CELLS))
  else $error("free list holds %0d cells", free_count);

  // QUOTA COUNTS
  a_host_count :
  assert property (host_cells <= (CELL_W + 1)'(NUM_CELLS))
  else $error("host cell count out of range: %0d", host_cells);

  a_il0_count :
  assert property (il0_cells <= (CELL_W + 1)'(NUM_CELLS))
  else $error("port 4 cell count out of range: %0d", il0_cells);

  a_il1_count :
  assert property (il1_cells <= (CELL_W + 1)'(NUM_CELLS))
  else $error("port 5 cell count out of range: %0d", il1_cells);

  a_host_release :
  assert property (rel_source == QUOTA_HOST |-> rel_cells <= host_cells)
  else $error("host releases %0d cells of %0d counted", rel_cells, host_cells);

  a_il0_release :
  assert property (rel_source == QUOTA_IL0 |-> rel_cells <= il0_cells)
  else $error("port 4 releases %0d cells of %0d counted", rel_cells, il0_cells);

  a_il1_release :
  assert property (rel_source == QUOTA_IL1 |-> rel_cells <= il1_cells)
  else $error("port 5 releases %0d cells of %0d counted", rel_cells, il1_cells);

  a_copy_fifo :
  assert property (!copy_overflow)
  else $error("copy accounting event lost");

  a_release_taken :
  assert property (rel_valid |-> ##[0:16] rel_ready)
  else $error("a release waited more than 16 cycles");

  // Every read must find a word written since its cell was last allocated.
  // Words 1 to 3 of a head cell are written by the step converter, outside
  // this unit, so they are left out.
  logic      [CELL_WORDS-1:0] written        [NUM_CELLS];
  logic                       head_cell      [NUM_CELLS];
  logic                       read_unwritten;
  buf_addr_t                  read_addr;

  function automatic logic unwritten(input buf_addr_t addr);
    cell_t                   frame_cell;
    logic  [CELL_WORD_W-1:0] word_index;
    frame_cell = addr[BUF_ADDR_W-1:CELL_WORD_W];
    word_index = addr[CELL_WORD_W-1:0];
    return !written[frame_cell][word_index] &&
        !(head_cell[frame_cell] && word_index != '0 && word_index < CELL_WORD_W'(META_WORDS));
  endfunction

  always_comb begin
    read_unwritten = 1'b0;
    read_addr      = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rb_gnt[p]) begin
        read_addr = rb_addr[p];
        if (unwritten(rb_addr[p]) || (rb_pair[p] && unwritten(rb_addr[p] + 1'b1))) begin
          read_unwritten = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_CELLS; c++) begin
        written[c]   <= '0;
        head_cell[c] <= 1'b0;
      end
    end else begin
      if (|alloc_gnt) begin
        written[alloc_cell]   <= '0;
        head_cell[alloc_cell] <= 1'b0;
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (wb_gnt[p]) begin
          written[wb_addr[p][BUF_ADDR_W-1:CELL_WORD_W]][wb_addr[p][CELL_WORD_W-1:0]] <= 1'b1;
          if (wb_pair[p]) begin
            written[wb_addr[p][BUF_ADDR_W-1:CELL_WORD_W]][wb_addr[p][CELL_WORD_W-1:0]+1'b1] <= 1'b1;
          end
        end
        if (admit_valid[p] && admit_admitted[p]) begin
          head_cell[admit_handle[p]] <= 1'b1;
        end
      end
    end
  end

  a_read_written :
  assert property (!read_unwritten)
  else $error("read of buffer word %0h before it was written", read_addr);

endmodule

bind rsp_bufmgr rsp_bufmgr_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .wr_valid      (wr_valid),
    .wr_ready      (wr_ready),
    .wr_word       (wr_word),
    .admit_valid   (admit_valid),
    .admit_admitted(admit_admitted),
    .admit_handle  (admit_handle),
    .trunc_valid   (trunc_valid),
    .truncated     (truncated),
    .bind_ok       (bind_ok),
    .deq_valid     (deq_valid),
    .deq_ready     (deq_ready),
    .deq_entry     (deq_entry),
    .rd_valid      (rd_valid),
    .rd_ready      (rd_ready),
    .rd_word       (rd_word),
    .rd_act        (rd_act),
    .slot          (slot),
    .fast          (fast),
    .wb_req        (wb_req),
    .rb_req        (rb_req),
    .wb_pair       (wb_pair),
    .rb_pair       (rb_pair),
    .wb_gnt        (wb_gnt),
    .rb_gnt        (rb_gnt),
    .patch_gnt     (patch_gnt),
    .req_en        (req_en),
    .req_pair      (req_pair),
    .half_en       (u_ram.half_en),
    .wb_addr       (wb_addr),
    .rb_addr       (rb_addr),
    .alloc_gnt     (alloc_gnt),
    .alloc_cell    (alloc_cell),
    .free_count    (free_count),
    .host_cells    (host_cells),
    .il0_cells     (il0_cells),
    .il1_cells     (il1_cells),
    .rel_cells     (rel_cells),
    .rel_source    (rel_source),
    .copy_overflow (copy_overflow),
    .rel_valid     (rel_valid),
    .rel_ready     (rel_ready)
);
