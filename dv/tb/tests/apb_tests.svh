// REGISTER TABLE
typedef struct {
  bit [15:0] addr;
  bit [31:0] reset;
  bit [31:0] compare;    // bits whose reset value is fixed
  bit [31:0] writable;
  bit        read_only;
} reg_desc_t;

function automatic void add_reg(ref reg_desc_t regs[$], input bit [15:0] addr,
                                input bit [31:0] reset, input bit [31:0] writable,
                                input bit read_only = 1'b0, input bit [31:0] compare = '1);
  reg_desc_t desc;
  desc.addr = addr;
  desc.reset = reset;
  desc.compare = compare;
  desc.writable = writable;
  desc.read_only = read_only;
  regs.push_back(desc);
endfunction

// Registers of fixed behaviour. W1C, W1S and W1P registers are tested on their own.
function automatic void register_table(ref reg_desc_t regs[$]);
  add_reg(regs, REG_ID, ID_VALUE, 0, 1'b1);
  add_reg(regs, REG_VERSION, VERSION_VALUE, 0, 1'b1);
  add_reg(regs, REG_STATUS, 0, 0, 1'b1, ~32'h1);
  add_reg(regs, REG_IRQ_MASK, 0, 32'h3F);
  add_reg(regs, REG_DOMAIN, 0, 0, 1'b1);
  add_reg(regs, REG_FORGET_TIME, 32'h2626, 32'hFFFF);
  add_reg(regs, REG_HOST_QUOTA, 32'h200, 32'hFFF);
  add_reg(regs, REG_IL0_QUOTA, 32'h200, 32'hFFF);
  add_reg(regs, REG_IL1_QUOTA, 32'h200, 32'hFFF);
  add_reg(regs, REG_GEN_RESERVE, 32'h10, 32'hFF);
  add_reg(regs, REG_RING_LIMIT, 32'h400, 32'hFFF);
  add_reg(regs, REG_LOCAL_LIMIT, 32'h200, 32'hFFF);
  add_reg(regs, REG_HOLD_TIME, 32'd977, 32'hFFF);
  add_reg(regs, REG_XG_CTRL, 0, XG_ATTACH);
  add_reg(regs, REG_TIME_STATUS, 0, 0, 1'b1);
  add_reg(regs, REG_XG_STATUS, 0, 0, 1'b1, 32'h3);
  add_reg(regs, REG_XG_LOCAL_FAULTS, 0, 0, 1'b1);
  add_reg(regs, REG_XG_REMOTE_FAULTS, 0, 0, 1'b1);
  add_reg(regs, REG_XG_TX_DRAINED, 0, 0, 1'b1);
  add_reg(regs, REG_SET_SEC_HI, 0, 32'hFFFF);
  add_reg(regs, REG_SET_SEC_LO, 0, '1);
  add_reg(regs, REG_SET_NS, 0, '1);
  add_reg(regs, REG_FREQ_ADJ, 0, '1);
  add_reg(regs, REG_SLEW_OFFSET, 0, '1);
  add_reg(regs, REG_SLEW_RATE, 32'h100, 32'hFFFF);
  add_reg(regs, REG_SAMPLE_PERIOD, 32'h3D090, '1);
  add_reg(regs, REG_PULSE_WIDTH, 32'h3E8, '1);
  add_reg(regs, REG_SNAP_RES_HI, 0, 0, 1'b1);
  add_reg(regs, REG_SNAP_RES_LO, 0, 0, 1'b1);
  add_reg(regs, REG_SNAP_SEC_HI, 0, 0, 1'b1);
  add_reg(regs, REG_SNAP_SEC_LO, 0, 0, 1'b1);
  add_reg(regs, REG_SNAP_NS, 0, 0, 1'b1);
  add_reg(regs, REG_PROXY_FORGET, PROXY_FORGET_RESET, 32'hFFFF);
  add_reg(regs, REG_PROXY_INDEX, 0, 32'h7F);
  add_reg(regs, REG_PROXY_ENTRY_HI, 0, 0, 1'b1);
  add_reg(regs, REG_PROXY_ENTRY_LO, 0, 0, 1'b1);
  add_reg(regs, REG_PROXY_ENTRY_AGE, 0, 0, 1'b1);
  add_reg(regs, REG_PROXY_LEARN_MISS, 0, 0, 1'b1);
  add_reg(regs, REG_PROXY_OVERFLOW, 0, 0, 1'b1);
  for (int port = 0; port < NUM_PORTS; port++) begin
    add_reg(regs, port_reg(port, REG_PORT_CTRL), CTRL_CUT_THROUGH, CTRL_MASK);
    add_reg(regs, port_reg(port, REG_NODE_ADDR_HI), 0, 32'hFFFF);
    add_reg(regs, port_reg(port, REG_NODE_ADDR_LO), 0, '1);
    add_reg(regs, port_reg(port, REG_ACTIVE_CTRL), CTRL_CUT_THROUGH, 0, 1'b1);
    add_reg(regs, port_reg(port, REG_ACTIVE_ADDR_HI), 0, 0, 1'b1);
    add_reg(regs, port_reg(port, REG_ACTIVE_ADDR_LO), 0, 0, 1'b1);
    if (port < NUM_GMII) begin
      add_reg(regs, port_reg(port, REG_RX_LATENCY), 0, '1);
      add_reg(regs, port_reg(port, REG_TX_LATENCY), 0, '1);
      add_reg(regs, port_reg(port, REG_LINK_DELAY), 0, '1);
      add_reg(regs, pd_port_reg(port, REG_PD_DELAY), 0, 0, 1'b1);
      add_reg(regs, pd_port_reg(port, REG_PD_REQ_SENT), 0, 0, 1'b1);
      add_reg(regs, pd_port_reg(port, REG_PD_RESP_MISSED), 0, 0, 1'b1);
    end
  end
  add_reg(regs, REG_PD_CTRL, 0, 32'h3F3F);
  add_reg(regs, REG_PD_INTERVAL, 32'd1_000_000, 32'h1F_FFFF);
  add_reg(regs, REG_PD_FILTER, 32'h3, 32'h7);
  add_reg(regs, REG_PD_LOST_LIMIT, 32'h3, 32'hFF);
  add_reg(regs, REG_PD_VALID, 0, 0, 1'b1);
  add_reg(regs, REG_CLOCK_ID_HI, 0, '1);
  add_reg(regs, REG_CLOCK_ID_LO, 0, '1);
  add_reg(regs, REG_ACTIVE_CLOCK_ID_HI, 0, 0, 1'b1);
  add_reg(regs, REG_ACTIVE_CLOCK_ID_LO, 0, 0, 1'b1);
  add_reg(regs, REG_SUP_CTRL, 0, 32'h3);
  add_reg(regs, REG_SUP_INTERVAL, 32'd2_000_000, 32'hFF_FFFF);
  add_reg(regs, REG_SUP_DST, 0, 32'hFF);
  add_reg(regs, REG_SUP_TO_HOST, 32'h3F, 32'h3F);
  add_reg(regs, REG_SUP_SENT0, 0, 0, 1'b1);
  add_reg(regs, REG_SUP_SENT1, 0, 0, 1'b1);
  add_reg(regs, REG_SUP_LATE, 0, 0, 1'b1);
endfunction

function automatic bit is_counter(bit [15:0] addr);
  return addr >= 16'h2000 && addr < 16'h2000 + 16'(NUM_PORTS * 'h80) &&
      addr[6:0] < 7'(NUM_COUNTERS * 4);
endfunction

// Addresses that must answer with PSLVERR
function automatic void error_addresses(ref bit [15:0] list[$]);
  list = '{
      16'h0001,
      16'h0002,
      16'h0003,
      16'h0011,
      16'h001C,
      16'h0038,
      16'h00FC,
      16'h0030 + 16'h0100,
      16'h0154,
      16'h01FC,
      16'h0208,
      16'h020C,
      16'h021C,
      16'h02FC,
      16'h100C,
      16'h101C,
      16'h11B0,
      16'h11B4,
      16'h11BC,
      16'h11A0,
      16'h11A4,
      16'h11A8,
      16'h11AC,
      16'h11C0,
      16'h1030,
      16'h1038,
      16'h117C,
      16'h003C,
      16'h206C,
      16'h207C,
      16'h2380,
      16'h3020,
      16'h3FFC,
      16'h4014,
      16'h40FC,
      16'h4904,
      16'h4B14,
      16'h4BFC,
      16'h41C0,
      16'h4200,
      16'h4FFC,
      16'h501C,
      16'h50FC,
      16'h5100,
      16'hFFFC
  };
endfunction

// APB_REGS
task automatic test_apb_regs();
  rsp_node              sw = rsp_tb_env::node(0);
  rsp_apb_master        apb = rsp_tb_env::apb(0);
  reg_desc_t            regs[$];
  bit            [15:0] bad[$];
  bit            [31:0] value;
  bit            [31:0] written;
  bit            [31:0] expected;
  bit            [31:0] previous;
  bit            [ 3:0] strb;
  bit            [31:0] byte_mask;
  bit                   err;
  longint               last_busy;
  longint               first_done;
  counters_t            counters;
  bit            [15:0] actions[5];

  register_table(regs);
  error_addresses(bad);

  // First access right after reset
  sw.power_up();
  apb.read(REG_ID, value, err);
  rsp_tb_env::check(!err && value == ID_VALUE,
                    $sformatf("ID read in the first cycle after reset: 0x%08x err %0d", value,
                              err));
  rsp_tb_env::check(apb.last_cycles == 1, $sformatf("ID read took %0d access cycles",
                                                    apb.last_cycles));

  // Reset values, during the init phase
  foreach (regs[i]) begin
    apb.read(regs[i].addr, value, err);
    rsp_tb_env::check(!err, $sformatf("read 0x%04x: PSLVERR", regs[i].addr));
    rsp_tb_env::check((value & regs[i].compare) == (regs[i].reset & regs[i].compare),
                      $sformatf("reset value of 0x%04x is 0x%08x, expected 0x%08x", regs[i].addr,
                                value, regs[i].reset));
    rsp_tb_env::check(apb.last_cycles == 1, $sformatf("read 0x%04x took %0d access cycles",
                                                      regs[i].addr, apb.last_cycles));
  end
  for (int port = 0; port < NUM_PORTS; port++) begin
    for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
      apb.read(counter_reg(port, counter), value, err);
      rsp_tb_env::check(!err && value == 0,
                        $sformatf("counter %s of port %0d reads 0x%08x after reset",
                                  COUNTER_NAMES[counter], port, value));
      rsp_tb_env::check(apb.last_cycles == 2,
                        $sformatf("counter read 0x%04x took %0d access cycles, expected 2",
                                  counter_reg(port, counter), apb.last_cycles));
    end
  end
  wait_init_done(0, last_busy, first_done);
  rsp_tb_env::note($sformatf("init phase ended between %0d and %0d cycles after reset", last_busy,
                             first_done));

  // Read and write, whole words and by byte strobes
  foreach (regs[i]) begin
    if (regs[i].read_only) continue;
    written = $urandom();
    apb.write(regs[i].addr, written, err);
    rsp_tb_env::check(!err && apb.last_cycles == 1,
                      $sformatf("write 0x%04x: err %0d, %0d access cycles", regs[i].addr, err,
                                apb.last_cycles));
    apb.read_ok(regs[i].addr, value);
    expected = written & regs[i].writable;
    rsp_tb_env::check(value == expected, $sformatf("0x%04x reads 0x%08x after writing 0x%08x",
                                                   regs[i].addr, value, written));
    previous = value;
    written = $urandom();
    strb = 4'($urandom_range(1, 14));
    for (int b = 0; b < 4; b++) byte_mask[8*b+:8] = {8{strb[b]}};
    apb.write(regs[i].addr, written, err, strb);
    apb.read_ok(regs[i].addr, value);
    expected = ((previous & ~byte_mask) | (written & byte_mask)) & regs[i].writable;
    rsp_tb_env::check(value == expected,
                      $sformatf("0x%04x reads 0x%08x after 0x%08x, strobes %04b, over 0x%08x",
                                regs[i].addr, value, written, strb, previous));
  end

  // Supervision back off, so the random settings send no frames
  apb.write(REG_SUP_CTRL, 0, err);
  rsp_tb_env::check(!err, "SUP_CTRL cleared");

  // Read-only registers ignore writes
  foreach (regs[i]) begin
    if (!regs[i].read_only) continue;
    apb.read_ok(regs[i].addr, previous);
    apb.write(regs[i].addr, ~previous, err);
    rsp_tb_env::check(!err, $sformatf("write to read-only 0x%04x: PSLVERR", regs[i].addr));
    apb.read_ok(regs[i].addr, value);
    if (regs[i].addr != REG_STATUS) begin
      rsp_tb_env::check(value == previous,
                        $sformatf("read-only 0x%04x changed from 0x%08x to 0x%08x", regs[i].addr,
                                  previous, value));
    end
  end
  read_counters(0, 2, counters);
  for (int counter = 0; counter < NUM_COUNTERS; counter++) begin
    apb.write(counter_reg(2, counter), 32'h5A5A_5A5A, err);
    rsp_tb_env::check(!err, $sformatf("write to counter %s: PSLVERR", COUNTER_NAMES[counter]));
    apb.read_ok(counter_reg(2, counter), value);
    rsp_tb_env::check(value == counters[counter], $sformatf("counter %s changed by a write",
                                                            COUNTER_NAMES[counter]));
  end

  // Unmapped, misaligned and reserved addresses
  apb.write_ok(REG_IRQ_MASK, 32'h0);
  foreach (bad[i]) begin
    apb.read(bad[i], value, err);
    rsp_tb_env::check(err && value == 0, $sformatf("read 0x%04x: err %0d data 0x%08x", bad[i], err,
                                                   value));
    apb.write(bad[i], 32'hFFFF_FFFF, err);
    rsp_tb_env::check(err, $sformatf("write 0x%04x completed without PSLVERR", bad[i]));
    rsp_tb_env::check(apb.last_cycles == 1, $sformatf("access 0x%04x took %0d access cycles",
                                                      bad[i], apb.last_cycles));
  end
  apb.read_ok(REG_IRQ_MASK, value);
  rsp_tb_env::check(value == 0, $sformatf("a misaligned write changed IRQ_MASK to 0x%08x", value));

  // Interrupt status, mask and pin
  apb.read_ok(REG_IRQ_STATUS, value);
  rsp_tb_env::check(value[IRQ_INIT_DONE], "IRQ_STATUS.INIT_DONE low after the init phase");
  rsp_tb_env::check(sw.vif.irq === 1'b0, "irq high with IRQ_MASK clear");
  apb.write_ok(REG_IRQ_MASK, 32'h1 << IRQ_INIT_DONE);
  sw.cycles(2);
  rsp_tb_env::check(sw.vif.irq === 1'b1, "irq low with INIT_DONE set and enabled");
  apb.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_INIT_DONE);
  apb.read_ok(REG_IRQ_STATUS, value);
  rsp_tb_env::check(!value[IRQ_INIT_DONE], "IRQ_STATUS.INIT_DONE not cleared by a written one");
  sw.cycles(2);
  rsp_tb_env::check(sw.vif.irq === 1'b0, "irq still high after its status bit was cleared");

  // Action registers read zero
  actions = '{REG_TIME_SNAP, REG_TIME_SET, REG_TIME_SLEW, REG_PROXY_CTRL, REG_CLOCK_COMMIT};
  foreach (actions[i]) begin
    apb.read_ok(actions[i], value);
    rsp_tb_env::check(value == 0, $sformatf("W1P register 0x%04x reads 0x%08x", actions[i], value));
  end
endtask
