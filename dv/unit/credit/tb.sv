// Reservation counts and credits of the queue, and the round-robin arbiter, against models.
module tb;
  import rsp_pkg::*;

  localparam int CountW = QENTRY_W + 1;
  localparam int SumW = CountW + 2;
  localparam int PoolMargin = NUM_PORTS + 2;
  localparam int Cycles = 200_000;
  localparam int ArbMin = 2;
  localparam int ArbMax = 15;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   credit_bits;
  int   grants;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  rsp_unit_watchdog #(.CYCLES(Cycles + 1000)) u_watchdog (.clk(clk));

  // STIMULUS
  cfg_glb_t                                               glb;
  logic       [NUM_PORTS-1:0]                             port_up;
  logic       [   CountW-1:0]                             pool_free;
  logic                                                   rsv_valid;
  port_mask_t                                             rsv_mask;
  qclass_e                                                rsv_class;
  logic                                                   unrsv_valid;
  port_mask_t                                             unrsv_mask;
  qclass_e                                                unrsv_class;
  logic                                                   used_valid;
  port_t                                                  used_port;
  qclass_e                                                used_class;
  logic       [NUM_PORTS-1:0][NUM_QCLASS-1:0][CountW-1:0] depth;
  logic       [NUM_PORTS-1:0][NUM_QCLASS-1:0]             depth_up;
  logic       [NUM_PORTS-1:0][NUM_QCLASS-1:0]             depth_down;
  logic       [NUM_PORTS-1:0][NUM_QCLASS-1:0]             credit;
  logic                                                   rsv_underflow;

  rsp_queue_credit u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (1'b1),
      .glb          (glb),
      .port_up      (port_up),
      .pool_free    (pool_free),
      .rsv_valid    (rsv_valid),
      .rsv_mask     (rsv_mask),
      .rsv_class    (rsv_class),
      .unrsv_valid  (unrsv_valid),
      .unrsv_mask   (unrsv_mask),
      .unrsv_class  (unrsv_class),
      .used_valid   (used_valid),
      .used_port    (used_port),
      .used_class   (used_class),
      .depth        (depth),
      .depth_up     (depth_up),
      .depth_down   (depth_down),
      .credit       (credit),
      .rsv_underflow(rsv_underflow)
  );

  // CREDIT MODEL
  // The queue note, section Credits and reservations: counts per egress and
  // class that never go below zero, a list margin of two entries after the
  // counts of this cycle, and a pool margin over the total of the cycle before.
  int model_rsv[NUM_PORTS][NUM_QCLASS];
  int model_total;
  logic [NUM_PORTS-1:0][NUM_QCLASS-1:0] model_credit;
  logic model_underflow;

  task automatic model_step();
    int next[NUM_PORTS][NUM_QCLASS];
    int limit;
    logic underflow;
    underflow = 1'b0;
    for (int g = 0; g < NUM_PORTS; g++) begin
      for (int c = 0; c < NUM_QCLASS; c++) begin
        logic up;
        logic down_unrsv;
        logic down_used;
        up = rsv_valid && rsv_mask[g] && rsv_class == qclass_e'(c);
        down_unrsv = unrsv_valid && unrsv_mask[g] && unrsv_class == qclass_e'(c);
        down_used = used_valid && used_port == port_t'(g) && used_class == qclass_e'(c);
        if (down_unrsv && model_rsv[g][c] == 0 && !up) underflow = 1'b1;
        next[g][c] = model_rsv[g][c] + int'(up);
        if (down_unrsv && next[g][c] != 0) next[g][c]--;
        if (down_used && next[g][c] != 0) next[g][c]--;
      end
    end
    for (int g = 0; g < NUM_PORTS; g++) begin
      for (int c = 0; c < NUM_QCLASS; c++) begin
        int depth_next;
        limit = (c == int'(QC_RING)) ? int'(glb.ring_limit) : int'(glb.local_limit);
        depth_next = int'(depth[g][c]) + int'(depth_up[g][c]) - int'(depth_down[g][c]);
        model_credit[g][c] = port_up[g] && depth_next + next[g][c] + 2 <= limit &&
            model_total + PoolMargin <= int'(pool_free);
      end
    end
    model_total = 0;
    for (int g = 0; g < NUM_PORTS; g++) begin
      for (int c = 0; c < NUM_QCLASS; c++) begin
        model_rsv[g][c] = next[g][c];
        model_total += next[g][c];
      end
    end
    model_underflow = underflow;
  endtask

  // ARBITERS
  // Every width from 2 to 15 runs beside a model that grants the first
  // requester after the last grant, else the first requester.
  logic [ArbMax-ArbMin:0] arb_mismatch;

  for (genvar n = ArbMin; n <= ArbMax; n++) begin : g_arb
    logic         enable;
    logic [n-1:0] req;
    logic [n-1:0] gnt;
    int           last;

    rsp_bufmgr_arb #(
        .N(n)
    ) u_arb (
        .clk   (clk),
        .rst_n (rst_n),
        .enable(enable),
        .req   (req),
        .gnt   (gnt)
    );

    function automatic logic [n-1:0] expected(input logic [n-1:0] request, input int after);
      for (int step = 1; step <= n; step++) begin
        int index;
        index = (after + step) % n;
        if (request[index]) return n'(1) << index;
      end
      return '0;
    endfunction

    always @(negedge clk) begin
      enable <= $urandom_range(5, 0) != 0;
      req    <= n'($urandom) & n'($urandom | $urandom);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        last <= n - 1;
        arb_mismatch[n-ArbMin] <= 1'b0;
      end else begin
        logic [n-1:0] want;
        want = enable ? expected(req, last) : '0;
        arb_mismatch[n-ArbMin] <= gnt !== want;
        if (want != '0) begin
          last <= $clog2(want);
        end
      end
    end
  end

  // RUN
  initial begin
    passed = 0;
    failed = 0;
    credit_bits = 0;
    grants = 0;
    rst_n = 1'b0;
    glb = '0;
    glb.ring_limit = 12;
    glb.local_limit = 9;
    port_up = '1;
    pool_free = CountW'(60);
    {rsv_valid, unrsv_valid, used_valid} = '0;
    rsv_mask = '0;
    unrsv_mask = '0;
    rsv_class = QC_RING;
    unrsv_class = QC_RING;
    used_class = QC_RING;
    used_port = '0;
    depth = '0;
    depth_up = '0;
    depth_down = '0;
    model_total = 0;
    foreach (model_rsv[g, c]) model_rsv[g][c] = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // Inputs of this cycle
      if (cycle % 5000 == 0) begin
        glb.ring_limit  = QDEPTH_W'($urandom_range(20, 4));
        glb.local_limit = QDEPTH_W'($urandom_range(16, 3));
      end
      port_up     = NUM_PORTS'($urandom) | NUM_PORTS'($urandom);
      pool_free   = CountW'($urandom_range(80, 0));
      rsv_valid   = $urandom_range(3, 0) == 0;
      rsv_mask    = NUM_PORTS'($urandom) & NUM_PORTS'($urandom);
      rsv_class   = qclass_e'($urandom_range(3, 0));
      // Forwarding makes at most one reservation or return per cycle.
      unrsv_valid = !rsv_valid && $urandom_range(1, 0) == 0;
      unrsv_mask  = NUM_PORTS'($urandom) | NUM_PORTS'($urandom);
      unrsv_class = qclass_e'($urandom_range(3, 0));
      used_valid  = $urandom_range(2, 0) == 0;
      used_port   = port_t'($urandom_range(NUM_PORTS - 1, 0));
      used_class  = qclass_e'($urandom_range(3, 0));
      depth_up    = '0;
      depth_down  = '0;
      if ($urandom_range(1, 0) == 1) begin
        depth_up[$urandom_range(NUM_PORTS-1, 0)][$urandom_range(3, 0)] = 1'b1;
      end
      begin
        int g;
        int c;
        g = $urandom_range(NUM_PORTS - 1, 0);
        c = $urandom_range(3, 0);
        if ($urandom_range(1, 0) == 1 && depth[g][c] != '0 && !depth_up[g][c]) begin
          depth_down[g][c] = 1'b1;
        end
      end
      model_step();

      // Outputs of the edge
      @(posedge clk);
      #0.1;
      if (credit === model_credit && rsv_underflow === model_underflow &&
          int'(u_dut.rsv_total) == model_total) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 5) begin
          $display(
              "cycle %0d: credit %h, expected %h, underflow %b, expected %b, total %0d, expected %0d",
              cycle, credit, model_credit, rsv_underflow, model_underflow, u_dut.rsv_total,
              model_total);
        end
      end
      credit_bits += $countones(credit);
      for (int k = 0; k <= ArbMax - ArbMin; k++) begin
        if (arb_mismatch[k] === 1'b0) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 5)
            $display("cycle %0d: arbiter of width %0d granted wrongly", cycle, k + ArbMin);
        end
      end
      for (int g = 0; g < NUM_PORTS; g++) begin
        for (int c = 0; c < NUM_QCLASS; c++) begin
          depth[g][c] = depth[g][c] + CountW'(depth_up[g][c]) - CountW'(depth_down[g][c]);
        end
      end
      @(negedge clk);
    end

    // A run that never published a credit would prove little.
    if (credit_bits < Cycles) begin
      failed++;
      $display("only %0d credit bits were published", credit_bits);
    end
    $display("credit: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("credit test failed");
    $finish;
  end

endmodule
