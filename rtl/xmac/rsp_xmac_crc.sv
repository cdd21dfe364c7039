// CRC-32 over up to eight bytes a cycle, split into a data stage and a state stage.
module rsp_xmac_crc
  import rsp_pkg::*;
  import rsp_mac_pkg::*;
  import rsp_xmac_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    input  logic                in_first,  // the word starts a frame
    input  logic   [WORD_W-1:0] in_data,
    input  count_t              in_bytes,  // low bytes of in_data taken, 0 to 8
    output logic   [      31:0] crc        // register after the word, two cycles after it entered
);

  // The register is linear in the state and the data, so the data's share is
  // formed a cycle ahead and only the state's share sits in the loop.
  function automatic logic [31:0] crc_bytes(input logic [31:0] state, input logic [WORD_W-1:0] data,
                                            input count_t count);
    logic [31:0] partial[WORD_BYTES+1];
    logic [31:0] next;
    partial[0] = state;
    for (int i = 0; i < WORD_BYTES; i++) begin
      partial[i+1] = crc32_byte(partial[i], data[8*i+:8]);
    end
    next = partial[WORD_BYTES];
    for (int i = 0; i < WORD_BYTES; i++) begin
      if (count == count_t'(i)) begin
        next = partial[i];
      end
    end
    return next;
  endfunction

  // DATA SHARE
  logic          valid_1;
  logic          first_1;
  count_t        bytes_1;
  logic   [31:0] data_share_1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_1 <= 1'b0;
    end else begin
      valid_1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    first_1      <= in_first;
    bytes_1      <= in_bytes;
    data_share_1 <= crc_bytes('0, in_data, in_bytes);
  end

  // STATE SHARE
  logic [31:0] state;

  assign state = first_1 ? CRC_INIT : crc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      crc <= CRC_INIT;
    end else if (valid_1) begin
      crc <= crc_bytes(state, '0, bytes_1) ^ data_share_1;
    end
  end

endmodule
