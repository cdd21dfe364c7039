// Receive link-fault state from the sequence ordered sets of both columns.
module rsp_xmac_fault
  import rsp_pkg::*;
  import rsp_xmac_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic  [    XGMII_W-1:0] rxd,          // registered XGMII word
    input  logic  [XGMII_LANES-1:0] rxc,
    output link_e                   link,
    output logic                    local_entry,  // link became local fault
    output logic                    remote_entry  // link became remote fault
);

  localparam int SeqCountW = $clog2(FAULT_SEQUENCES + 1);
  localparam int ColCountW = $clog2(FAULT_COLUMNS);

  typedef struct packed {
    link_e                link;
    link_e                last_type;  // LINK_OK before any sequence
    logic [SeqCountW-1:0] seq_count;
    logic [ColCountW-1:0] col_count;  // columns since the last fault sequence
  } fault_state_t;

  localparam fault_state_t StateReset = '{
      link: LINK_OK,
      last_type: LINK_OK,
      seq_count: '0,
      col_count: '0
  };

  function automatic link_e column_type(input logic [HALF_W-1:0] data, input logic [3:0] ctrl);
    if (ctrl != 4'b0001 || data[7:0] != XGMII_SEQUENCE || data[23:8] != '0) begin
      return LINK_OK;
    end
    case (data[31:24])
      FAULT_LOCAL:  return LINK_LOCAL_FAULT;
      FAULT_REMOTE: return LINK_REMOTE_FAULT;
      default:      return LINK_OK;
    endcase
  endfunction

  function automatic fault_state_t column_step(input fault_state_t state, input link_e seen);
    fault_state_t next;
    next = state;
    if (seen == LINK_OK) begin
      if (state.col_count == ColCountW'(FAULT_COLUMNS - 1)) begin
        next = StateReset;
      end else begin
        next.col_count = state.col_count + 1'b1;
      end
    end else begin
      next.col_count = '0;
      if (seen != state.last_type) begin
        next.last_type = seen;
        next.seq_count = SeqCountW'(1);
      end else if (state.seq_count != SeqCountW'(FAULT_SEQUENCES)) begin
        next.seq_count = state.seq_count + 1'b1;
      end
      if (next.seq_count == SeqCountW'(FAULT_SEQUENCES)) begin
        next.link = seen;
      end
    end
    return next;
  endfunction

  // COLUMNS
  fault_state_t state;
  fault_state_t after_low;
  fault_state_t after_high;

  assign after_low  = column_step(state, column_type(rxd[HALF_W-1:0], rxc[3:0]));
  assign after_high = column_step(after_low, column_type(rxd[XGMII_W-1:HALF_W], rxc[7:4]));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state        <= StateReset;
      local_entry  <= 1'b0;
      remote_entry <= 1'b0;
    end else begin
      state        <= after_high;
      local_entry  <= after_high.link == LINK_LOCAL_FAULT && state.link != LINK_LOCAL_FAULT;
      remote_entry <= after_high.link == LINK_REMOTE_FAULT && state.link != LINK_REMOTE_FAULT;
    end
  end

  assign link = state.link;

endmodule
