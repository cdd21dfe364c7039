// API
//   rsp_tb_stimulus::open(dir)      start stimulus.log in the run folder
//   rsp_tb_stimulus::line(text)     one line, after the simulation time in ns
//   rsp_tb_stimulus::digest(bytes)  FNV-1a hash of a byte string
//   rsp_tb_stimulus::close()
// Every model logs what it drives and every random draw that shapes it, so two runs of one seed
// can be compared line by line.

class rsp_tb_stimulus;
  static int fd;

  static function void open(string dir);
    fd = $fopen({dir, "/stimulus.log"}, "w");
    if (fd == 0) rsp_tb_log::error($sformatf("cannot write %s/stimulus.log", dir));
  endfunction

  static function void line(string text);
    if (fd != 0) $fdisplay(fd, "%0.3f %s", $realtime, text);
  endfunction

  static function bit [31:0] digest(const ref bytes_t bytes);
    bit [31:0] hash = 32'h811C_9DC5;
    foreach (bytes[i]) hash = (hash ^ 32'(bytes[i])) * 32'h0100_0193;
    return hash;
  endfunction

  static function void close();
    if (fd != 0) $fclose(fd);
    fd = 0;
  endfunction
endclass
