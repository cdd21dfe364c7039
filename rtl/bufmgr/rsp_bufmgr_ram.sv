// Shared frame buffer as banks of 128-bit rows with a registered read mux.
module rsp_bufmgr_ram
  import rsp_pkg::*;
#(
    parameter int BANK_ROWS = 2048
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   en,      // request of the grant cycle, taken at the next edge
    input  logic                   we,
    input  logic                   pair,    // words addr and addr + 1 of the same cell
    input  buf_addr_t              addr,
    input  logic      [WORD_W-1:0] wdata0,
    input  logic      [WORD_W-1:0] wdata1,
    output logic      [WORD_W-1:0] rdata0,  // word at addr
    output logic      [WORD_W-1:0] rdata1   // word at addr + 1
);

  localparam int RowAddrW = BUF_ADDR_W - 1;
  localparam int NumBanks = BUF_WORDS / 2 / BANK_ROWS;
  localparam int RowW = $clog2(BANK_ROWS);
  localparam int BankW = RowAddrW - RowW;
  localparam int CellRowW = CELL_WORD_W - 1;

  typedef logic [RowAddrW-1:0] row_addr_t;

  // HALF REQUESTS
  // Word 2r is the even half of row r and word 2r + 1 its odd half. A pair that
  // starts on an odd word ends in the even half of the next row of its cell.
  logic                   first_odd;
  row_addr_t              row_first;
  row_addr_t              row_next;
  logic      [       1:0] half_en;
  row_addr_t              half_row  [2];
  logic      [WORD_W-1:0] half_wdata[2];

  assign first_odd = addr[0];
  assign row_first = addr[BUF_ADDR_W-1:1];
  assign row_next = {row_first[RowAddrW-1:CellRowW], row_first[CellRowW-1:0] + 1'b1};

  assign half_en[0] = en && (!first_odd || pair);
  assign half_en[1] = en && (first_odd || pair);
  assign half_row[0] = first_odd ? row_next : row_first;
  assign half_row[1] = row_first;
  assign half_wdata[0] = first_odd ? wdata1 : wdata0;
  assign half_wdata[1] = first_odd ? wdata0 : wdata1;

  // REQUEST REGISTERS
  logic [       1:0] req_read;
  logic              req_swap;
  logic [ BankW-1:0] req_bank [2];
  logic [WORD_W-1:0] req_wdata[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_read <= '0;
    end else begin
      req_read <= we ? 2'b00 : half_en;
    end
  end

  always_ff @(posedge clk) begin
    req_swap <= first_odd;
    for (int h = 0; h < 2; h++) begin
      req_bank[h]  <= half_row[h][RowAddrW-1:RowW];
      req_wdata[h] <= half_wdata[h];
    end
  end

  // BANKS
  // Each half of each bank registers its own enable, write enable and row
  // address, so no register drives the pins of more than one macro column. The
  // keep attribute stops synthesis from joining the equal copies again.
  logic [WORD_W-1:0] bank_rdata[2][NumBanks];

  for (genvar h = 0; h < 2; h++) begin : g_half
    for (genvar b = 0; b < NumBanks; b++) begin : g_bank
      (* keep *)
      logic            bank_en;
      (* keep *)
      logic            bank_we;
      (* keep *)
      logic [RowW-1:0] bank_addr;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          bank_en <= 1'b0;
          bank_we <= 1'b0;
        end else begin
          bank_en <= half_en[h] && half_row[h][RowAddrW-1:RowW] == BankW'(b);
          bank_we <= we;
        end
      end

      always_ff @(posedge clk) begin
        bank_addr <= half_row[h][RowW-1:0];
      end

      rsp_ram_sp #(
          .DEPTH(BANK_ROWS),
          .WIDTH(WORD_W)
      ) u_bank (
          .clk  (clk),
          .en   (bank_en),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata(req_wdata[h]),
          .rdata(bank_rdata[h][b])
      );
    end
  end

  // READ MUX
  // The swap is folded into the bank mux so the read latency stays at 3.
  logic [BankW-1:0] read_bank [2];
  logic             read_swap;

  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      if (req_read[h]) begin
        read_bank[h] <= req_bank[h];
      end
    end
    if (|req_read) begin
      read_swap <= req_swap;
    end
    rdata0 <= read_swap ? bank_rdata[1][read_bank[1]] : bank_rdata[0][read_bank[0]];
    rdata1 <= read_swap ? bank_rdata[0][read_bank[0]] : bank_rdata[1][read_bank[1]];
  end

endmodule
