// Gray-pointer asynchronous FIFO whose two sides flush together after a reset of either.
module rsp_async_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH_LOG2 = 4
) (
    input  logic                wr_clk,
    input  logic                wr_rst_n,
    input  logic                wr_valid,
    output logic                wr_ready,
    input  logic [   WIDTH-1:0] wr_data,
    output logic                wr_flush,
    output logic [DEPTH_LOG2:0] wr_level,  // words held, as the write side sees them
    input  logic                rd_clk,
    input  logic                rd_rst_n,
    output logic                rd_valid,
    input  logic                rd_ready,
    output logic [   WIDTH-1:0] rd_data,
    output logic                rd_flush
);

  localparam int Depth = 1 << DEPTH_LOG2;
  localparam int PtrW = DEPTH_LOG2 + 1;
  localparam int StepW = $clog2(PtrW + 1);

  typedef logic [PtrW-1:0] ptr_t;
  typedef logic [StepW-1:0] step_t;

  function automatic ptr_t bin2gray(input ptr_t bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic ptr_t gray2bin(input ptr_t gray);
    ptr_t bin;
    bin[PtrW-1] = gray[PtrW-1];
    for (int i = PtrW - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  logic [WIDTH-1:0] mem[Depth];

  // Each side raises its flag in reset and holds it until the other side has
  // acknowledged it. A side acknowledges a flag once it sees it and its own
  // gray pointer is zero, and flushes until the flag and its acknowledgement
  // have both fallen again. The acknowledgement is registered, so it also
  // keeps the flush one cycle past the fall of the other flag, by which time
  // the last pointer bit launched before that fall has landed.
  logic wr_flag;
  logic wr_ack;
  logic wr_sees_rd_flag;
  logic wr_echo;  // the read side has acknowledged wr_flag
  logic wr_quiet;  // the read side is known to be flushing
  logic wr_walk;
  logic wr_cleared;
  step_t wr_step;
  logic rd_flag;
  logic rd_ack;
  logic rd_sees_wr_flag;
  logic rd_echo;  // the write side has acknowledged rd_flag
  logic rd_quiet;  // the write side is known to be flushing
  logic rd_walk;
  logic rd_cleared;
  step_t rd_step;

  ptr_t wr_bin;
  ptr_t wr_gray;
  ptr_t wr_gray_at_rd;
  ptr_t rd_bin;
  ptr_t rd_gray;
  ptr_t rd_gray_at_wr;
  logic full;
  logic push;
  logic pop;

  // RESET HANDSHAKE
  rsp_sync_level #(
      .WIDTH (2),
      .STAGES(2)
  ) u_sync_to_wr (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    ({rd_flag, rd_ack}),
      .q    ({wr_sees_rd_flag, wr_echo})
  );

  rsp_sync_level #(
      .WIDTH (2),
      .STAGES(2)
  ) u_sync_to_rd (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    ({wr_flag, wr_ack}),
      .q    ({rd_sees_wr_flag, rd_echo})
  );

  assign wr_quiet   = wr_sees_rd_flag || wr_echo;
  assign rd_quiet   = rd_sees_wr_flag || rd_echo;
  assign wr_cleared = wr_step == step_t'(PtrW);
  assign rd_cleared = rd_step == step_t'(PtrW);

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n) begin
      wr_flag <= 1'b1;
      wr_ack  <= 1'b0;
    end else begin
      if (wr_echo && wr_cleared) begin
        wr_flag <= 1'b0;
      end
      wr_ack <= wr_sees_rd_flag && wr_cleared;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      rd_flag <= 1'b1;
      rd_ack  <= 1'b0;
    end else begin
      if (rd_echo && rd_cleared) begin
        rd_flag <= 1'b0;
      end
      rd_ack <= rd_sees_wr_flag && rd_cleared;
    end
  end

  assign wr_flush = !wr_rst_n || wr_flag || wr_ack || wr_sees_rd_flag || wr_echo;
  assign rd_flush = !rd_rst_n || rd_flag || rd_ack || rd_sees_wr_flag || rd_echo;

  // POINTER CLEARING
  // The reset leaves the gray pointers alone, because the other side may still
  // be reading them. Once the other side is known to be flushing, a pointer is
  // cleared one bit per clock, so the other side never samples a jump of
  // several bits. The walk also gives the pointers their value after power-up.
  assign wr_walk  = wr_rst_n && wr_flush && wr_quiet && !wr_cleared;
  assign rd_walk  = rd_rst_n && rd_flush && rd_quiet && !rd_cleared;

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n || !wr_flush) begin
      wr_step <= '0;
    end else if (wr_walk) begin
      wr_step <= wr_step + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n || !rd_flush) begin
      rd_step <= '0;
    end else if (rd_walk) begin
      rd_step <= rd_step + 1'b1;
    end
  end

  // WRITE SIDE
  rsp_sync_level #(
      .WIDTH (PtrW),
      .STAGES(2)
  ) u_sync_rd_ptr (
      .clk  (wr_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray),
      .q    (rd_gray_at_wr)
  );

  assign full = wr_gray == {~rd_gray_at_wr[PtrW-1-:2], rd_gray_at_wr[PtrW-3:0]};
  assign wr_level = wr_flush ? '0 : wr_bin - gray2bin(rd_gray_at_wr);
  assign wr_ready = !wr_flush && !full;
  assign push = wr_valid && wr_ready;

  always_ff @(posedge wr_clk) begin
    if (!wr_rst_n || wr_flush) begin
      wr_bin <= '0;
    end else if (push) begin
      wr_bin <= wr_bin + 1'b1;
    end
  end

  always_ff @(posedge wr_clk) begin
    if (wr_walk) begin
      wr_gray <= wr_gray & ~(ptr_t'(1) << wr_step);
    end else if (push) begin
      wr_gray <= bin2gray(wr_bin + 1'b1);
    end
  end

  always_ff @(posedge wr_clk) begin
    if (push) begin
      mem[wr_bin[DEPTH_LOG2-1:0]] <= wr_data;
    end
  end

  // READ SIDE
  rsp_sync_level #(
      .WIDTH (PtrW),
      .STAGES(2)
  ) u_sync_wr_ptr (
      .clk  (rd_clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray),
      .q    (wr_gray_at_rd)
  );

  assign rd_valid = !rd_flush && (rd_gray != wr_gray_at_rd);
  assign rd_data = mem[rd_bin[DEPTH_LOG2-1:0]];
  assign pop = rd_valid && rd_ready;

  always_ff @(posedge rd_clk) begin
    if (!rd_rst_n || rd_flush) begin
      rd_bin <= '0;
    end else if (pop) begin
      rd_bin <= rd_bin + 1'b1;
    end
  end

  always_ff @(posedge rd_clk) begin
    if (rd_walk) begin
      rd_gray <= rd_gray & ~(ptr_t'(1) << rd_step);
    end else if (pop) begin
      rd_gray <= bin2gray(rd_bin + 1'b1);
    end
  end

endmodule
