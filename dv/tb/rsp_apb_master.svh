// API
//   apb = rsp_tb_env::apb(node)
//   apb.write(addr, data, err [, strb])   one transfer, err is PSLVERR
//   apb.read(addr, data, err)
//   apb.write_ok(addr, data) / apb.read_ok(addr, data)  also flag PSLVERR as a test error
//   apb.wait_limit                        cycles to wait for PREADY before a test error
//   apb.last_cycles, apb.last_done        access-phase cycles and completing edge of the last one
// Requests are driven on falling edges, from the first one after the time step of the call. A
// transfer called on a rising edge has its setup phase sampled on the next one, so a call right
// after a reset is released is the first access.

class rsp_apb_master;
  virtual rsp_apb_tb_if vif;
  int                   node;
  int                   wait_limit                                                = 1000;
  int                   transfers;
  int                   last_cycles;  // access-phase cycles of the last transfer
  realtime              last_done;  // clock edge that completed it

  function new(virtual rsp_apb_tb_if vif, int node);
    this.vif = vif;
    this.node = node;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
    vif.pprot = '0;
  endfunction

  // Requests change on the falling edge, half a cycle ahead of the edge that samples them, so
  // a caller woken on a rising edge cannot race the switch.
  task automatic transfer(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb,
                          output bit [31:0] rdata, output bit err);
    int cycles = 0;
    realtime called_at = $realtime;

    // Setup phase, never on a falling edge of the time step of the call, which the clock may
    // have passed or not when a caller woken by a delay runs
    do @(negedge vif.clk); while ($realtime == called_at);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = write ? wdata : 32'h0;
    vif.pstrb   = write ? strb : 4'h0;
    vif.pprot   = 3'b000;
    @(posedge vif.clk);

    // Access phase
    @(negedge vif.clk);
    vif.penable = 1'b1;
    do begin
      @(posedge vif.clk);
      cycles++;
    end while (vif.pready !== 1'b1 && cycles < wait_limit);

    rdata = vif.prdata;
    err = vif.pslverr === 1'b1;
    last_cycles = cycles;
    last_done = $realtime;
    if (vif.pready !== 1'b1) begin
      rsp_tb_log::error($sformatf("n%0d APB %s 0x%04x: no PREADY in %0d cycles", node,
                                  write ? "write" : "read", addr, wait_limit));
      err = 1'b1;
    end
    @(negedge vif.clk);
    vif.psel    = 1'b0;
    vif.penable = 1'b0;
    transfers++;
  endtask

  task automatic write(bit [15:0] addr, bit [31:0] data, output bit err,
                       input bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    rsp_tb_stimulus::line($sformatf("n%0d apb write 0x%04x 0x%08x strb %x", node, addr, data, strb));
    transfer(1'b1, addr, data, strb, unused, err);
  endtask

  task automatic read(bit [15:0] addr, output bit [31:0] data, output bit err);
    transfer(1'b0, addr, 32'h0, 4'h0, data, err);
  endtask

  task automatic write_ok(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    bit err;
    write(addr, data, err, strb);
    if (err)
      rsp_tb_log::error($sformatf("n%0d APB write 0x%04x = 0x%08x: PSLVERR", node, addr, data));
  endtask

  task automatic read_ok(bit [15:0] addr, output bit [31:0] data);
    bit err;
    read(addr, data, err);
    if (err) rsp_tb_log::error($sformatf("n%0d APB read 0x%04x: PSLVERR", node, addr));
  endtask
endclass
