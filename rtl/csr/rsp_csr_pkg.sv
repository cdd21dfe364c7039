// Packing of a port's configuration set into its register words.
package rsp_csr_pkg;
  import rsp_pkg::*;
  import rsp_reg_pkg::*;

  localparam int NUM_COUNTERS = 27;  // counters per port
  localparam int COUNTER_W = 32;

  typedef enum logic [1:0] {
    SHADOW_CTRL    = 2'd0,
    SHADOW_ADDR_HI = 2'd1,
    SHADOW_ADDR_LO = 2'd2
  } shadow_reg_e;

  // Register write: the writable bits of the register that the byte strobes select.
  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] wmask_reg,
                                        input logic [31:0] data, input logic [31:0] strobes);
    logic [31:0] bits;
    bits = wmask_reg & strobes;
    return (old & ~bits) | (data & bits);
  endfunction

  function automatic cfg_port_t reset_set();
    cfg_port_t value;
    value = '0;
    value.mode = MODE_HSR;
    value.cut_through = REG_PORT_CTRL_RESET[REG_PORT_CTRL_CUT_THROUGH_LSB];
    value.enable = REG_PORT_CTRL_RESET[REG_PORT_CTRL_ENABLE_LSB];
    return value;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the word holds only the control fields of the set
  function automatic logic [31:0] ctrl_word(input cfg_port_t value);
    logic [31:0] word;
    word = '0;
    word[REG_PORT_CTRL_ENABLE_LSB] = value.enable;
    word[REG_PORT_CTRL_CUT_THROUGH_LSB] = value.cut_through;
    word[REG_PORT_CTRL_PTP_TO_HOST_LSB] = value.ptp_to_host;
    word[REG_PORT_CTRL_LAN_LSB] = value.lan;
    word[REG_PORT_CTRL_MODE_LSB+:REG_PORT_CTRL_MODE_W] = value.mode;
    word[REG_PORT_CTRL_DEFAULT_PRIO_LSB+:REG_PORT_CTRL_DEFAULT_PRIO_W] = value.default_prio;
    word[REG_PORT_CTRL_NET_ID_LSB+:REG_PORT_CTRL_NET_ID_W] = value.net_id;
    return word;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Unknown mode codes are kept as written and read back unchanged.
  function automatic cfg_port_t apply_write(input cfg_port_t value, input shadow_reg_e sel,
                                            input logic [31:0] wdata, input logic [31:0] wmask);
    logic [31:0] ctrl;
    logic [31:0] addr_hi;
    logic [31:0] addr_lo;
    cfg_port_t result;
    ctrl    = ctrl_word(value);
    addr_hi = {16'h0, value.node_addr[47:32]};
    addr_lo = value.node_addr[31:0];
    unique case (sel)
      SHADOW_CTRL: ctrl = (ctrl & ~wmask) | (wdata & wmask & REG_PORT_CTRL_WMASK);
      SHADOW_ADDR_HI: addr_hi = (addr_hi & ~wmask) | (wdata & wmask & REG_NODE_ADDR_HI_WMASK);
      default: addr_lo = (addr_lo & ~wmask) | (wdata & wmask & REG_NODE_ADDR_LO_WMASK);
    endcase
    result              = value;
    result.enable       = ctrl[REG_PORT_CTRL_ENABLE_LSB];
    result.cut_through  = ctrl[REG_PORT_CTRL_CUT_THROUGH_LSB];
    result.ptp_to_host  = ctrl[REG_PORT_CTRL_PTP_TO_HOST_LSB];
    result.lan          = ctrl[REG_PORT_CTRL_LAN_LSB];
    result.mode         = mode_e'(ctrl[REG_PORT_CTRL_MODE_LSB+:REG_PORT_CTRL_MODE_W]);
    result.default_prio = ctrl[REG_PORT_CTRL_DEFAULT_PRIO_LSB+:REG_PORT_CTRL_DEFAULT_PRIO_W];
    result.net_id       = ctrl[REG_PORT_CTRL_NET_ID_LSB+:REG_PORT_CTRL_NET_ID_W];
    result.node_addr    = {addr_hi[15:0], addr_lo};
    return result;
  endfunction

endpackage
