// XGMII registers: port 4 attachment with its change rule, link state and counts.
module rsp_csr_xg
  import rsp_pkg::*;
  import rsp_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [ 7:0] offset,      // within the block, decoded in the setup cycle
    input  logic        request,     // write request in the setup cycle, before refusal
    input  logic        write,       // accepted write in the setup cycle
    input  logic [31:0] wdata,
    input  logic [31:0] wmask,       // byte strobes as a bit mask
    output logic        hit,
    output logic [31:0] rdata,
    output logic        refused,     // the write would change ATTACH while that is not allowed
    output logic        attach_we,
    output logic        attach_next,

    input logic         attach,        // XG_CTRL.ATTACH as held in the global settings
    input logic         port_enabled,  // ENABLE in the active set of port 4
    input logic         port_pending,  // commit of port 4 pending
    input logic         idle,          // both MACs of port 4 idle
    input xmac_status_t status,
    input xmac_evt_t    xevt,

    output logic link_fault  // fault state changed, one cycle
);

  logic        ctrl_sel;
  logic        changes;
  logic        allowed;
  logic [31:0] local_count;
  logic [31:0] remote_count;
  logic [31:0] drained_count;

  // ATTACHMENT
  assign ctrl_sel = offset == REG_XG_CTRL[7:0];
  assign changes = ctrl_sel && wmask[REG_XG_CTRL_ATTACH_LSB] &&
      wdata[REG_XG_CTRL_ATTACH_LSB] != attach;
  assign allowed = !port_enabled && !port_pending && idle;
  assign refused = request && changes && !allowed;
  assign attach_we = write && ctrl_sel && wmask[REG_XG_CTRL_ATTACH_LSB];
  assign attach_next = wdata[REG_XG_CTRL_ATTACH_LSB];

  // READ
  always_comb begin
    hit   = 1'b1;
    rdata = '0;
    unique case (offset)
      REG_XG_CTRL[7:0]:          rdata[REG_XG_CTRL_ATTACH_LSB] = attach;
      REG_XG_STATUS[7:0]: begin
        rdata[REG_XG_STATUS_LOCAL_FAULT_LSB]  = status.local_fault;
        rdata[REG_XG_STATUS_REMOTE_FAULT_LSB] = status.remote_fault;
        rdata[REG_XG_STATUS_IDLE_LSB]         = idle;
        rdata[REG_XG_STATUS_RX_IN_RESET_LSB]  = status.rx_in_reset;
        rdata[REG_XG_STATUS_TX_IN_RESET_LSB]  = status.tx_in_reset;
      end
      REG_XG_LOCAL_FAULTS[7:0]:  rdata = local_count;
      REG_XG_REMOTE_FAULTS[7:0]: rdata = remote_count;
      REG_XG_TX_DRAINED[7:0]:    rdata = drained_count;
      default:                   hit = 1'b0;
    endcase
  end

  // LINK FAULT INTERRUPT
  logic [1:0] fault_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_q <= '0;
    end else begin
      fault_q <= {status.remote_fault, status.local_fault};
    end
  end

  assign link_fault = fault_q != {status.remote_fault, status.local_fault};

  // COUNTERS
  rsp_event_counter u_local_faults (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(attach && xevt.local_fault),
      .value    (local_count)
  );

  rsp_event_counter u_remote_faults (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(attach && xevt.remote_fault),
      .value    (remote_count)
  );

  rsp_event_counter u_tx_drained (
      .clk      (clk),
      .rst_n    (rst_n),
      .increment(attach && xevt.tx_drained),
      .value    (drained_count)
  );

endmodule
