// Proxy node table registers: control, entry view and learn counters.
module rsp_csr_proxy
  import rsp_pkg::*;
  import rsp_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [ 7:0] offset,  // within the block, decoded in the setup cycle
    input  logic        write,   // accepted write in the setup cycle
    input  logic [31:0] wdata,
    input  logic [31:0] wmask,   // byte strobes as a bit mask
    output logic        hit,
    output logic [31:0] rdata,

    rsp_proxy_if.csr proxy
);

  logic [PROXY_FORGET_W-1:0] forget;
  logic [ PROXY_INDEX_W-1:0] index;
  logic [              31:0] miss_count;
  logic [              31:0] overflow_count;
  logic [              31:0] ctrl_bits;

  // READ
  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    unique case (offset)
      REG_PROXY_CTRL[7:0]: rdata = '0;
      REG_PROXY_FORGET[7:0]: rdata[PROXY_FORGET_W-1:0] = forget;
      REG_PROXY_INDEX[7:0]: rdata[PROXY_INDEX_W-1:0] = index;
      REG_PROXY_ENTRY_HI[7:0]: begin
        rdata[REG_PROXY_ENTRY_HI_ADDR_LSB+:REG_PROXY_ENTRY_HI_ADDR_W] = proxy.view.addr[47:32];
        rdata[REG_PROXY_ENTRY_HI_PAIR_LSB] = proxy.view.pair;
        rdata[REG_PROXY_ENTRY_HI_VALID_LSB] = proxy.view.valid;
      end
      REG_PROXY_ENTRY_LO[7:0]: rdata = proxy.view.addr[31:0];
      REG_PROXY_ENTRY_AGE[7:0]: rdata[PROXY_AGE_W-1:0] = proxy.view.age;
      REG_PROXY_LEARN_MISS[7:0]: rdata = miss_count;
      REG_PROXY_OVERFLOW[7:0]: rdata = overflow_count;
      default: hit = 1'b0;
    endcase
  end

  // SETTINGS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      forget <= REG_PROXY_FORGET_RESET[PROXY_FORGET_W-1:0];
      index  <= REG_PROXY_INDEX_RESET[PROXY_INDEX_W-1:0];
    end else if (write) begin
      if (offset == REG_PROXY_FORGET[7:0]) begin
        forget <= PROXY_FORGET_W'((32'(forget) & ~(REG_PROXY_FORGET_WMASK & wmask)) |
                                  (wdata & REG_PROXY_FORGET_WMASK & wmask));
      end
      if (offset == REG_PROXY_INDEX[7:0]) begin
        index <= PROXY_INDEX_W'((32'(index) & ~(REG_PROXY_INDEX_WMASK & wmask)) |
                                (wdata & REG_PROXY_INDEX_WMASK & wmask));
      end
    end
  end

  // CLEAR STROBES
  assign ctrl_bits = (write && offset == REG_PROXY_CTRL[7:0]) ?
      (wdata & wmask & REG_PROXY_CTRL_WMASK) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      proxy.clear_all   <= 1'b0;
      proxy.clear_pair  <= '0;
      proxy.clear_entry <= 1'b0;
    end else begin
      proxy.clear_all     <= ctrl_bits[REG_PROXY_CTRL_CLEAR_ALL_LSB];
      proxy.clear_pair[0] <= ctrl_bits[REG_PROXY_CTRL_CLEAR_PAIR0_LSB];
      proxy.clear_pair[1] <= ctrl_bits[REG_PROXY_CTRL_CLEAR_PAIR1_LSB];
      proxy.clear_entry   <= ctrl_bits[REG_PROXY_CTRL_CLEAR_ENTRY_LSB];
    end
  end

  assign proxy.forget = forget;
  assign proxy.index  = index;

  // COUNTERS
  rsp_event_counter u_miss_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .increment(proxy.learn_miss),
      .value   (miss_count)
  );

  rsp_event_counter u_overflow_count (
      .clk     (clk),
      .rst_n   (rst_n),
      .increment(proxy.overflow),
      .value   (overflow_count)
  );

endmodule
