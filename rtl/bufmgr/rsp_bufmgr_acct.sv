// Frame status by head cell: copy accounting, frame ends and release.
module rsp_bufmgr_acct
  import rsp_pkg::*;
#(
    parameter int NCELL_W = 4,
    parameter int COPY_DEPTH = 8,
    parameter int REL_DEPTH = 4
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // COPY ACCOUNTING
    input logic                 copy_valid,
    input handle_t              copy_handle,
    input logic    [PORT_W-1:0] copy_add,
    input logic                 copy_done,

    // WRITER ENDS
    input  logic       [NUM_PORTS-1:0]              end_req,
    output logic       [NUM_PORTS-1:0]              end_gnt,
    input  handle_t                                 end_handle[NUM_PORTS],
    input  cell_t                                   end_tail  [NUM_PORTS],
    input  logic       [NUM_PORTS-1:0][NCELL_W-1:0] end_ncells,
    input  flen_t                                   end_len   [NUM_PORTS],
    input  logic       [NUM_PORTS-1:0]              end_err,
    input  quota_src_e                              end_source[NUM_PORTS],

    // READER DONES
    input  logic    [NUM_PORTS-1:0] done_req,
    output logic    [NUM_PORTS-1:0] done_gnt,
    input  handle_t                 done_handle[NUM_PORTS],

    // STATUS READS
    input  logic    [NUM_PORTS-1:0] st_req,
    output logic    [NUM_PORTS-1:0] st_gnt,
    input  handle_t                 st_handle[NUM_PORTS],
    output logic                    st_end,
    output flen_t                   st_len,
    output logic                    st_err,

    // RELEASE
    output logic                     rel_valid,
    input  logic                     rel_ready,
    output cell_t                    rel_head,
    output cell_t                    rel_tail,
    output logic       [NCELL_W-1:0] rel_ncells,
    output quota_src_e               rel_source,

    output logic copy_overflow
);

  localparam int CopyCountW = 5;
  localparam int NumSrc = 1 + 2 * NUM_PORTS;
  localparam int RelCountW = $clog2(REL_DEPTH + 1);
  localparam int CopyLevelW = $clog2(COPY_DEPTH + 1);

  typedef struct packed {
    logic                  ended;
    logic                  decided;  // last decision made
    logic [CopyCountW-1:0] queued;
    logic [CopyCountW-1:0] read;
    cell_t                 tail;
    logic [NCELL_W-1:0]    ncells;
    quota_src_e            source;
  } count_t;

  typedef struct packed {
    logic  ended;
    logic  err;
    flen_t len;
  } end_t;

  typedef enum logic [1:0] {
    EV_COPY,
    EV_END,
    EV_DONE
  } ev_kind_e;

  typedef struct packed {
    ev_kind_e           kind;
    handle_t            handle;
    logic [PORT_W-1:0]  add;
    logic               decided;
    cell_t              tail;
    logic [NCELL_W-1:0] ncells;
    quota_src_e         source;
  } event_t;

  typedef struct packed {
    cell_t              head;
    cell_t              tail;
    logic [NCELL_W-1:0] ncells;
    quota_src_e         source;
  } rel_t;

  logic                              init_busy;
  cell_t                             init_idx;

  logic                              copy_in_ready;
  logic                              copy_out_valid;
  logic                              copy_pop;
  logic   [$bits(handle_t)+PORT_W:0] copy_out_data;
  logic   [          CopyLevelW-1:0] copy_count;

  logic   [              NumSrc-1:0] src_req;
  logic   [              NumSrc-1:0] arb_gnt;
  logic                              copy_urgent;
  logic   [              NumSrc-1:0] src_gnt;
  logic                              issue_ok;
  logic                              stage_b;
  event_t                            ev_a;
  event_t                            ev_b;

  logic                              cnt_rd_en;
  logic                              cnt_wr_en;
  cell_t                             cnt_wr_addr;
  count_t                            cnt_wr_data;
  count_t                            cnt_rdata;
  count_t                            cnt_next;
  logic                              release_now;

  logic                              end_wr_en;
  cell_t                             end_wr_addr;
  end_t                              end_wr_data;
  end_t                              end_rdata;

  logic                              rel_push;
  logic                              rel_in_ready;
  rel_t                              rel_in;
  rel_t                              rel_out;
  logic   [           RelCountW-1:0] rel_count;

  // INIT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_busy <= 1'b1;
      init_idx  <= '0;
      init_done <= 1'b0;
    end else if (init_busy) begin
      init_idx <= init_idx + 1'b1;
      if (init_idx == cell_t'(NUM_CELLS - 1)) begin
        init_busy <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  // COPY EVENTS
  rsp_sync_fifo #(
      .WIDTH($bits(handle_t) + PORT_W + 1),
      .DEPTH(COPY_DEPTH)
  ) u_copy (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (copy_valid && (copy_add != '0 || copy_done)),
      .in_ready (copy_in_ready),
      .in_data  ({copy_handle, copy_add, copy_done}),
      .out_valid(copy_out_valid),
      .out_ready(copy_pop),
      .out_data (copy_out_data),
      .count    (copy_count)
  );

  assign copy_overflow = copy_valid && (copy_add != '0 || copy_done) && !copy_in_ready;

  // EVENT SELECT
  // One event every other cycle: read the count in the first, write it back in
  // the second, so that back-to-back events on one frame need no bypass.
  assign issue_ok = init_done && !stage_b && rel_count < RelCountW'(REL_DEPTH);
  assign src_req = {done_req, end_req, copy_out_valid};

  // The copy events have no backpressure, so a half-full FIFO goes first. The
  // level compare is registered to keep it off the grant path. The FIFO loses
  // at most one entry a cycle, so it still holds events when the flag is seen.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_urgent <= 1'b0;
    end else begin
      copy_urgent <= copy_count >= CopyLevelW'(COPY_DEPTH / 2);
    end
  end

  rsp_bufmgr_arb #(
      .N(NumSrc)
  ) u_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(issue_ok && !copy_urgent),
      .req   (src_req),
      .gnt   (arb_gnt)
  );

  assign src_gnt  = (issue_ok && copy_urgent) ? NumSrc'(1) : arb_gnt;
  assign copy_pop = src_gnt[0];
  assign end_gnt  = src_gnt[NUM_PORTS:1];
  assign done_gnt = src_gnt[2*NUM_PORTS:NUM_PORTS+1];

  always_comb begin
    ev_a = '0;
    if (copy_pop) begin
      ev_a.kind = EV_COPY;
      {ev_a.handle, ev_a.add, ev_a.decided} = copy_out_data;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (end_gnt[p]) begin
        ev_a.kind   = EV_END;
        ev_a.handle = end_handle[p];
        ev_a.tail   = end_tail[p];
        ev_a.ncells = end_ncells[p];
        ev_a.source = end_source[p];
      end
      if (done_gnt[p]) begin
        ev_a.kind   = EV_DONE;
        ev_a.handle = done_handle[p];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_b <= 1'b0;
      ev_b    <= '0;
    end else begin
      stage_b <= |src_gnt;
      ev_b    <= ev_a;
    end
  end

  // COUNT UPDATE
  always_comb begin
    cnt_next = cnt_rdata;
    unique case (ev_b.kind)
      EV_COPY: begin
        cnt_next.queued  = cnt_rdata.queued + CopyCountW'(ev_b.add);
        cnt_next.decided = cnt_rdata.decided || ev_b.decided;
      end
      EV_END: begin
        cnt_next.ended  = 1'b1;
        cnt_next.tail   = ev_b.tail;
        cnt_next.ncells = ev_b.ncells;
        cnt_next.source = ev_b.source;
      end
      default: begin
        cnt_next.read = cnt_rdata.read + 1'b1;
      end
    endcase
  end

  assign release_now = stage_b && cnt_next.ended && cnt_next.decided &&
      cnt_next.queued == cnt_next.read;

  assign cnt_rd_en = |src_gnt;
  assign cnt_wr_en = init_busy || stage_b;
  assign cnt_wr_addr = init_busy ? init_idx : ev_b.handle;
  assign cnt_wr_data = (init_busy || release_now) ? '0 : cnt_next;

  rsp_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(count_t))
  ) u_count (
      .clk    (clk),
      .wr_en  (cnt_wr_en),
      .wr_addr(cnt_wr_addr),
      .wr_data(cnt_wr_data),
      .rd_en  (cnt_rd_en),
      .rd_addr(ev_a.handle),
      .rd_data(cnt_rdata)
  );

  // END STATUS
  // Ends are written in the issue cycle and releases clear the entry in the
  // following one, so the two never meet on the write port.
  always_comb begin
    end_wr_en   = 1'b0;
    end_wr_addr = ev_a.handle;
    end_wr_data = '0;
    if (init_busy) begin
      end_wr_en   = 1'b1;
      end_wr_addr = init_idx;
    end else if (release_now) begin
      end_wr_en   = 1'b1;
      end_wr_addr = ev_b.handle;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (end_gnt[p]) begin
          end_wr_en   = 1'b1;
          end_wr_data = '{ended: 1'b1, err: end_err[p], len: end_len[p]};
        end
      end
    end
  end

  handle_t st_read_addr;

  rsp_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(end_t))
  ) u_end (
      .clk    (clk),
      .wr_en  (end_wr_en),
      .wr_addr(end_wr_addr),
      .wr_data(end_wr_data),
      .rd_en  (|st_gnt),
      .rd_addr(st_read_addr),
      .rd_data(end_rdata)
  );

  rsp_bufmgr_arb #(
      .N(NUM_PORTS)
  ) u_st_arb (
      .clk   (clk),
      .rst_n (rst_n),
      .enable(1'b1),
      .req   (st_req),
      .gnt   (st_gnt)
  );

  always_comb begin
    st_read_addr = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (st_gnt[p]) begin
        st_read_addr = st_handle[p];
      end
    end
  end

  assign st_end = end_rdata.ended;
  assign st_len = end_rdata.len;
  assign st_err = end_rdata.err;

  // RELEASE QUEUE
  assign rel_push = release_now;
  assign rel_in = '{
          head: ev_b.handle,
          tail: cnt_next.tail,
          ncells: cnt_next.ncells,
          source: cnt_next.source
      };

  rsp_sync_fifo #(
      .WIDTH($bits(rel_t)),
      .DEPTH(REL_DEPTH)
  ) u_rel (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_push),
      .in_ready (rel_in_ready),
      .in_data  (rel_in),
      .out_valid(rel_valid),
      .out_ready(rel_ready),
      .out_data (rel_out),
      .count    (rel_count)
  );

  assign rel_head   = rel_out.head;
  assign rel_tail   = rel_out.tail;
  assign rel_ncells = rel_out.ncells;
  assign rel_source = rel_out.source;

  /* verilator lint_off UNUSEDSIGNAL */  // the release FIFO always has room, see issue_ok
  logic unused_levels;
  assign unused_levels = rel_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
