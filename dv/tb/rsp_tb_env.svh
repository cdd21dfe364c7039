// API
//   rsp_tb_env::node(n), ::phy(n, port), ::apb(n), ::host_tx(n), ::host_rx(n)  handles by number
//   rsp_tb_env::xphy(n)          the XGMII model of port 4
//   rsp_tb_env::port(n, port)    the model of the attachment a port runs on, as tests last set it
//   rsp_tb_env::xgmii[n]         set while port 4 of node n runs on XGMII (see xgmii_attach)
//   rsp_tb_env::num_nodes, ::seed, ::run_dir (pcap files go here)
//   rsp_tb_env::budget          core cycles the watchdog allows this test (node 0 clock)
//   rsp_tb_env::check(cond, msg) reports a failed check through rsp_tb_log
//   rsp_tb_env::note(msg)        progress line with the time

class rsp_tb_env;
  static int             num_nodes;
  static int unsigned    seed          = 1;
  static string          run_dir       = ".";
  static longint         budget        = 200_000;

  static rsp_node        nodes[int];
  static rsp_gmii_phy    phys[int];
  static rsp_xgmii_phy   xphys[int];
  static bit             xgmii[int];
  static rsp_apb_master  apbs[int];
  static rsp_axis_source sources[int];
  static rsp_axis_sink   sinks[int];

  static function rsp_node node(int index);
    return nodes[index];
  endfunction

  static function rsp_gmii_phy phy(int index, int port);
    return phys[index*rsp_pkg::NUM_GMII+port];
  endfunction

  static function rsp_xgmii_phy xphy(int index);
    return xphys[index];
  endfunction

  static function rsp_phy port(int index, int number);
    if (number == rsp_pkg::XGMII_PORT && xgmii.exists(index) && xgmii[index]) return xphys[index];
    return phys[index*rsp_pkg::NUM_GMII+number];
  endfunction

  static function rsp_apb_master apb(int index);
    return apbs[index];
  endfunction

  static function rsp_axis_source host_tx(int index);
    return sources[index];
  endfunction

  static function rsp_axis_sink host_rx(int index);
    return sinks[index];
  endfunction

  static function void check(bit condition, string message);
    if (!condition) begin
      rsp_tb_log::error($sformatf("%s", message));
    end
  endfunction

  static function void note(string message);
    $display("[%0.3f ns] %s", $realtime, message);
  endfunction
endclass
