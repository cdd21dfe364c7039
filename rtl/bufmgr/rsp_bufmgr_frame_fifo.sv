// Output FIFO of port 4 at 10 Gb/s that releases only whole frames.
module rsp_bufmgr_frame_fifo
  import rsp_pkg::*;
#(
    parameter  int DEPTH  = 256,
    localparam int LevelW = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic  [1:0] push,      // words written, in_word0 first
    input word_t       in_word0,
    input word_t       in_word1,

    output logic               out_valid,
    input  logic               out_ready,
    output word_t              out_word,
    output logic  [LevelW-1:0] level       // words held, the output register included
);

  localparam int PtrW = $clog2(DEPTH);
  localparam int HalfDepth = DEPTH / 2;
  localparam int HalfW = PtrW - 1;
  localparam int FrameWordsW = $clog2(MAX_FRAME_BYTES / WORD_BYTES + META_WORDS + 2);

  logic  [       PtrW-1:0] wr_ptr;
  logic  [       PtrW-1:0] wr_ptr_next;
  logic  [       PtrW-1:0] rd_ptr;
  logic  [     LevelW-1:0] ram_count;  // words written and not yet read from the RAM
  logic  [     LevelW-1:0] ready_words;  // of those, the words of whole frames
  logic  [FrameWordsW-1:0] frame_words;  // words of the frame being written

  logic                    rd_en;
  logic                    rd_odd;
  logic                    pop;
  logic                    push_eof;
  logic  [FrameWordsW-1:0] frame_total;

  // WRITE SIDE
  // Word n sits in the even RAM for even n and in the odd RAM otherwise, so two
  // words a cycle are written with one port per RAM.
  logic  [            1:0] half_en;
  logic  [      HalfW-1:0] half_addr                                                 [2];
  word_t                   half_data                                                 [2];

  assign wr_ptr_next = wr_ptr + 1'b1;

  always_comb begin
    half_en = '0;
    half_addr[0] = '0;
    half_addr[1] = '0;
    half_data[0] = in_word0;
    half_data[1] = in_word0;
    if (push != '0) begin
      half_en[wr_ptr[0]]   = 1'b1;
      half_addr[wr_ptr[0]] = wr_ptr[PtrW-1:1];
      half_data[wr_ptr[0]] = in_word0;
    end
    if (push == 2'd2) begin
      half_en[wr_ptr_next[0]]   = 1'b1;
      half_addr[wr_ptr_next[0]] = wr_ptr_next[PtrW-1:1];
      half_data[wr_ptr_next[0]] = in_word1;
    end
  end

  // WHOLE FRAMES
  // A pair holds at most one eof word, and it is always the last word pushed.
  assign push_eof = (push == 2'd2) ? in_word1.eof : (push == 2'd1 && in_word0.eof);
  assign frame_total = frame_words + FrameWordsW'(push);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr      <= '0;
      frame_words <= '0;
    end else begin
      wr_ptr <= wr_ptr + PtrW'(push);
      if (push_eof) begin
        frame_words <= '0;
      end else begin
        frame_words <= frame_total;
      end
    end
  end

  // READ SIDE
  // The RAM output is the output register. A word is read when the register is
  // free or being taken, and only from a whole frame.
  word_t half_rdata[2];

  assign pop   = out_valid && out_ready;
  assign rd_en = ready_words != '0 && (!out_valid || out_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr      <= '0;
      rd_odd      <= 1'b0;
      out_valid   <= 1'b0;
      ram_count   <= '0;
      ready_words <= '0;
    end else begin
      if (rd_en) begin
        rd_ptr <= rd_ptr + 1'b1;
        rd_odd <= rd_ptr[0];
      end
      if (rd_en) begin
        out_valid <= 1'b1;
      end else if (pop) begin
        out_valid <= 1'b0;
      end
      ram_count   <= ram_count + LevelW'(push) - LevelW'(rd_en);
      ready_words <= ready_words + (push_eof ? LevelW'(frame_total) : '0) - LevelW'(rd_en);
    end
  end

  assign level = ram_count + LevelW'(out_valid);
  assign out_word = half_rdata[rd_odd];

  // STORAGE
  for (genvar h = 0; h < 2; h++) begin : g_half
    rsp_ram_1r1w #(
        .DEPTH(HalfDepth),
        .WIDTH($bits(word_t))
    ) u_ram (
        .clk    (clk),
        .wr_en  (half_en[h]),
        .wr_addr(half_addr[h]),
        .wr_data(half_data[h]),
        .rd_en  (rd_en && rd_ptr[0] == 1'(h)),
        .rd_addr(rd_ptr[PtrW-1:1]),
        .rd_data(half_rdata[h])
    );
  end

endmodule
