`timescale 1ns / 1ps

module tb;
  import rsp_pkg::*;
  import rsp_mac_pkg::*;

  // SETTINGS
  localparam int Width = 32;
  localparam int DepthLog2 = 4;
  localparam int BoundCycles = 13;  // flush bound of the MAC notes, in cycles of each clock
  localparam int Rounds = 240;
  localparam int FrameRounds = 160;
  localparam int FrameWords = 8;  // a 64-byte frame

  int seed = 1;
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $realtime, what);
    end
  endfunction

  // CLOCKS
  real  wr_period = 8.0;
  real  rd_period = 2.5;
  real  port_period = 8.0;
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;
  logic port_clk = 1'b0;
  logic core_clk = 1'b0;

  initial begin
    #0.37;
    forever #(wr_period / 2) wr_clk = ~wr_clk;
  end

  initial begin
    #1.13;
    forever #(rd_period / 2) rd_clk = ~rd_clk;
  end

  initial begin
    #0.71;
    forever #(port_period / 2) port_clk = ~port_clk;
  end

  initial begin
    #0.29;
    forever #1.25 core_clk = ~core_clk;
  end

  rsp_unit_watchdog #(.CYCLES(8_000_000)) u_watchdog (.clk(core_clk));

  // FIFO UNDER TEST
  logic               wr_rst_n = 1'b0;
  logic               wr_valid = 1'b0;
  logic               wr_ready;
  logic [  Width-1:0] wr_data = '0;
  logic               wr_flush;
  logic [DepthLog2:0] wr_level;
  logic               rd_rst_n = 1'b0;
  logic               rd_valid;
  logic               rd_ready = 1'b0;
  logic [  Width-1:0] rd_data;
  logic               rd_flush;

  rsp_async_fifo #(
      .WIDTH     (Width),
      .DEPTH_LOG2(DepthLog2)
  ) u_fifo (
      .wr_clk  (wr_clk),
      .wr_rst_n(wr_rst_n),
      .wr_valid(wr_valid),
      .wr_ready(wr_ready),
      .wr_data (wr_data),
      .wr_flush(wr_flush),
      .wr_level(wr_level),
      .rd_clk  (rd_clk),
      .rd_rst_n(rd_rst_n),
      .rd_valid(rd_valid),
      .rd_ready(rd_ready),
      .rd_data (rd_data),
      .rd_flush(rd_flush)
  );

  // WRITER
  // Every pushed word carries its own number. The lap starts at the number
  // pushed first after the write side leaves a flush.
  int unsigned next_id = 0;
  int unsigned lap_start = 0;
  int write_percent = 70;
  bit wr_flush_q = 1'b1;
  bit level_checked = 1'b1;

  always @(posedge wr_clk) begin
    if (wr_flush_q && !wr_flush) begin
      lap_start = next_id;
      level_checked = 1'b0;
    end
    if (wr_valid && wr_ready) next_id++;
    if (!wr_flush && !level_checked) begin
      check(wr_level == '0 && wr_ready, $sformatf(
            "write side leaves the flush with level %0d, ready %0d", wr_level, wr_ready));
      level_checked = 1'b1;
    end
    wr_flush_q = wr_flush;
    wr_valid <= $urandom_range(99) < write_percent;
    wr_data  <= next_id;
  end

  // READER AND SCOREBOARD
  int unsigned last_popped = 0;
  bit flushed_since_pop = 1'b1;
  int read_percent = 70;
  int lap_pops = 0;

  always @(posedge rd_clk) begin
    if (rd_flush) flushed_since_pop = 1'b1;
    if (rd_valid && rd_ready) begin
      if (flushed_since_pop) begin
        check(rd_data >= lap_start && rd_data < next_id, $sformatf(
              "first word after a flush is %0d, lap starts at %0d, %0d pushed",
              rd_data,
              lap_start,
              next_id
              ));
      end else begin
        check(rd_data == last_popped + 1 && rd_data < next_id, $sformatf(
              "word %0d follows word %0d, %0d pushed", rd_data, last_popped, next_id));
      end
      last_popped = rd_data;
      flushed_since_pop = 1'b0;
      lap_pops++;
    end
    rd_ready <= $urandom_range(99) < read_percent;
  end

  // RESETS
  // Reset lengths of one to twelve cycles, also shorter than the four that the
  // integrator is asked for, and a second reset sometimes inside the handshake.
  realtime wr_reset_end = 0;
  realtime rd_reset_end = 0;

  task automatic pulse_wr_reset();
    @(posedge wr_clk);
    wr_rst_n <= 1'b0;
    repeat ($urandom_range(1, 12)) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
    @(posedge wr_clk);
    wr_reset_end = $realtime;
  endtask

  task automatic pulse_rd_reset();
    @(posedge rd_clk);
    rd_rst_n <= 1'b0;
    repeat ($urandom_range(1, 12)) @(posedge rd_clk);
    rd_rst_n <= 1'b1;
    @(posedge rd_clk);
    rd_reset_end = $realtime;
  endtask

  // Both flushes must end within the bound after the later reset end, each at
  // an edge of its own clock, and no earlier than that reset.
  task automatic check_restart(input string what);
    realtime start;
    realtime limit;
    realtime wr_done;
    realtime rd_done;
    start = (wr_reset_end > rd_reset_end) ? wr_reset_end : rd_reset_end;
    limit = BoundCycles * (wr_period + rd_period);
    fork
      begin
        do @(posedge wr_clk); while (wr_flush);
        wr_done = $realtime;
      end
      begin
        do @(posedge rd_clk); while (rd_flush);
        rd_done = $realtime;
      end
      #(2 * limit);
    join_any
    #(2 * limit);
    disable fork;
    check(
        wr_done > 0 && wr_done - start <= limit, $sformatf(
        "%s: write flush ends %.1f ns after the reset, bound %.1f ns", what, wr_done - start, limit
        ));
    check(rd_done > 0 && rd_done - start <= limit, $sformatf(
          "%s: read flush ends %.1f ns after the reset, bound %.1f ns", what, rd_done - start, limit
          ));
  endtask

  task automatic wait_traffic(input string what);
    fork
      wait (lap_pops > 0);
      #(100 * (wr_period + rd_period));
    join_any
    disable fork;
    check(lap_pops > 0, $sformatf("%s: traffic passes", what));
  endtask

  task automatic random_periods();
    // unrelated ratios on both sides of one
    wr_period = 2.0 + $urandom_range(0, 7000) / 1000.0;
    rd_period = 2.0 + $urandom_range(0, 7000) / 1000.0;
    write_percent = $urandom_range(20, 100);
    read_percent = $urandom_range(20, 100);
  endtask

  task automatic fifo_phase();
    int kind;
    random_periods();
    fork
      pulse_wr_reset();
      pulse_rd_reset();
    join
    check_restart("power-up");
    for (int round = 0; round < Rounds; round++) begin
      if (round % 20 == 0) random_periods();
      lap_pops = 0;
      repeat ($urandom_range(10, 120)) @(posedge wr_clk);
      wait_traffic($sformatf("round %0d", round));
      kind = $urandom_range(5);
      case (kind)
        0, 1: pulse_wr_reset();
        2, 3: pulse_rd_reset();
        4: begin
          fork
            pulse_wr_reset();
            begin
              repeat ($urandom_range(0, 6)) @(posedge wr_clk);
              pulse_rd_reset();
            end
          join
        end
        default: begin
          pulse_wr_reset();
          repeat ($urandom_range(0, 16)) @(posedge rd_clk);
          if ($urandom_range(1)) pulse_wr_reset();
          else pulse_rd_reset();
        end
      endcase
      check_restart($sformatf("round %0d, reset kind %0d", round, kind));
    end
    lap_pops = 0;
    wait_traffic("after the last reset");
  endtask

  // RECEIVE PATH
  // The receive FIFO of a MAC with its core side: frames of eight words are
  // written back to back and the port side is reset in mid-frame.
  logic                               port_rst_n = 1'b0;
  logic                               core_rst_n = 1'b0;
  logic                               rx_wr_valid = 1'b0;
  logic                               rx_wr_ready;
  rx_entry_t                          rx_wr_data;
  logic                               rx_wr_flush;
  logic        [RX_FIFO_DEPTH_LOG2:0] rx_wr_level;
  logic                               rx_rd_valid;
  logic                               rx_rd_ready;
  rx_entry_t                          rx_rd_data;
  logic                               rx_rd_flush;
  logic                               ts_valid = 1'b0;
  mac_rx_evt_t                        rx_evt;

  rsp_stream_if rx_bus ();
  rsp_ts_if rx_ts_bus ();

  rsp_async_fifo #(
      .WIDTH     ($bits(rx_entry_t)),
      .DEPTH_LOG2(RX_FIFO_DEPTH_LOG2)
  ) u_rx_fifo (
      .wr_clk  (port_clk),
      .wr_rst_n(port_rst_n),
      .wr_valid(rx_wr_valid),
      .wr_ready(rx_wr_ready),
      .wr_data (rx_wr_data),
      .wr_flush(rx_wr_flush),
      .wr_level(rx_wr_level),
      .rd_clk  (core_clk),
      .rd_rst_n(core_rst_n),
      .rd_valid(rx_rd_valid),
      .rd_ready(rx_rd_ready),
      .rd_data (rx_rd_data),
      .rd_flush(rx_rd_flush)
  );

  rsp_mac_rx_core u_rx_core (
      .clk       (core_clk),
      .rst_n     (core_rst_n),
      .fifo_valid(rx_rd_valid),
      .fifo_ready(rx_rd_ready),
      .fifo_data (rx_rd_data),
      .fifo_flush(rx_rd_flush),
      .ts_valid  (ts_valid),
      .ts        ('0),
      .drop_pulse(1'b0),
      .sfd_pulse (1'b0),
      .rx_o      (rx_bus),
      .rx_ts_o   (rx_ts_bus),
      .rx_evt    (rx_evt)
  );

  assign rx_bus.ready = 1'b1;

  // Frame writer as the port side: a flush drops the frame being written and
  // restarts the SFD count.
  int unsigned frame_next = 1;
  int word_index = 0;
  sfd_tag_t tag_next = '0;
  bit frames_on = 1'b1;

  always @(posedge port_clk) begin
    if (rx_wr_valid && rx_wr_ready) begin
      word_index++;
      if (word_index == FrameWords) begin
        word_index = 0;
        frame_next++;
        tag_next++;
      end
    end
    if (rx_wr_flush) begin
      if (word_index != 0) frame_next++;
      word_index = 0;
      tag_next   = '0;
    end
    rx_wr_valid <= !rx_wr_flush && (frames_on || word_index != 0);
    rx_wr_data <= '{
        data: {32'(frame_next), 32'(word_index)},
        sof: word_index == 0,
        eof: word_index == FrameWords - 1,
        last_bytes: LAST_W'(4),
        err: 1'b0,
        tag: tag_next,
        cause: '{good: 1'b1, default: 1'b0}
    };
  end

  // One timestamp for each sof word that reaches the head, as the timestamper
  // gives one for each SFD.
  sfd_tag_t ts_next = '0;

  always @(posedge core_clk) begin
    ts_valid <= 1'b0;
    if (rx_rd_flush || !core_rst_n) begin
      ts_next = '0;
    end else if (rx_rd_valid && rx_rd_data.sof && rx_rd_data.tag == ts_next && !ts_valid) begin
      ts_valid <= 1'b1;
      ts_next++;
    end
  end

  // Every frame on rx_o is a run of its own words from word 0. Only a frame
  // with all its words may end without err.
  int unsigned frame_seen = 0;
  int out_index = -1;
  bit out_own = 1'b0;  // every word so far belongs to the open frame
  int good_frames = 0;
  int errored_frames = 0;
  bit frame_checks = 1'b0;

  always @(posedge core_clk) begin
    if (rx_bus.valid && rx_bus.ready && frame_checks) begin
      word_t w;
      bit cut_word;
      w = rx_bus.word;
      cut_word = w.eof && w.err && w.data == '0;
      if (w.sof) begin
        check(out_index == -1, "sof inside an open frame");
        check(w.data[31:0] == 0 && w.data[63:32] > frame_seen, $sformatf(
              "frame %0d word %0d opens a frame after frame %0d",
              w.data[63:32],
              w.data[31:0],
              frame_seen
              ));
        frame_seen = w.data[63:32];
        out_index  = 0;
        out_own    = 1'b1;
      end else if (out_index < 0) begin
        check(1'b0, "word outside a frame");
      end else if (!cut_word) begin
        out_index++;
        if (w.data[63:32] != frame_seen || w.data[31:0] != out_index) out_own = 1'b0;
        check(w.data[63:32] == frame_seen && w.data[31:0] == out_index, $sformatf(
              "frame %0d word %0d carries frame %0d word %0d",
              frame_seen,
              out_index,
              w.data[63:32],
              w.data[31:0]
              ));
      end
      if (w.eof) begin
        if (w.err) begin
          errored_frames++;
        end else begin
          good_frames++;
          check(out_index == FrameWords - 1 && out_own, $sformatf(
                "frame %0d ends good after %0d words, %0s",
                frame_seen,
                out_index + 1,
                out_own ? "all its own" : "some of another frame"
                ));
        end
        out_index = -1;
      end
    end
  end

  task automatic frame_phase();
    port_period = 7.0 + $urandom_range(0, 2000) / 1000.0;
    fork
      begin
        @(posedge port_clk);
        port_rst_n <= 1'b1;
      end
      begin
        @(posedge core_clk);
        core_rst_n <= 1'b1;
      end
    join
    frame_checks = 1'b1;
    for (int round = 0; round < FrameRounds; round++) begin
      repeat ($urandom_range(20, 60)) @(posedge port_clk);
      @(posedge port_clk);
      port_rst_n <= 1'b0;
      repeat ($urandom_range(4, 8)) @(posedge port_clk);
      port_rst_n <= 1'b1;
    end
    frames_on = 1'b0;
    repeat (200) @(posedge core_clk);
    check(out_index == -1, "last frame closed");
    check(good_frames > FrameRounds && errored_frames > FrameRounds / 2, $sformatf(
          "%0d good and %0d errored frames", good_frames, errored_frames));
  endtask

  // SEQUENCE
  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
    end
    $display("seed %0d", seed);
    fifo_phase();
    frame_phase();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb: %0d checks failed", failed);
    $finish;
  end

endmodule
