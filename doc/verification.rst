Verification
============

The switch is verified at the top level against the interface specification. The testbench drives every port of one or more ``rsp_top`` instances through behavioural models and checks what leaves them against expected values that the testbench computes itself or takes from the transaction-level reference model. Nothing in the testbench reads a signal inside ``rsp_top``.

Testbench
---------

The top module is ``tb_top``, built from the file list ``dv/tb/tb.f``. It instantiates ``rsp_switch_harness``, which holds ``NUM_NODES`` switches (a parameter of ``tb_top``, one by default), their clocks and resets, a PHY model on every GMII port, an APB master and a host source and sink on each switch. A test is picked with ``+test=NAME``, and its random choices follow ``+seed=N``.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - ``+test=NAME``
     - test to run
   * - ``+seed=N``
     - seed of every random choice in the test and the models
   * - ``+rundir=DIR``
     - folder for the pcap and expectation files, ``build/tests/NAME@SEED`` by default
   * - ``+cycles=N``
     - overrides the test's cycle budget

A failed check reports with ``$error`` and is counted. At its end a test prints ``TEST NAME PASSED`` or ``TEST NAME FAILED`` and, when it failed, ends with ``$fatal``. A watchdog on the core clock of node 0 fails every test that runs past its cycle budget. A bound assertion of the design that fails makes the simulator exit with an error even when the test's own checks pass, and the test then counts as failed.

The testbench also binds a generator time check (``rsp_gen_time_check``) into the host adapter of every switch. The host design note gives a generator frame the time at which the local mux took its first word, unless the generator hands over a receive time of its own, and only peer delay does (for a Pdelay_Resp). The check notes both counters of the time base in the cycle in which the mux takes the first word of an Announce, Sync, Follow_Up or supervision frame, and it fails the test when the frame reaches the host classifier with another receive time. It prints the number of frames it checked at the end of every run.

The testbench runs in the simulator and in Verilator (``--binary --timing --assert``). Verilator stops at the first ``$error`` unless the run gets ``+verilator+error+limit+N``, so in Verilator the verdict line is printed at the first failure.

Models and their use
~~~~~~~~~~~~~~~~~~~~

All models are classes in ``rsp_tb_pkg`` and are reached through ``rsp_tb_env`` by number, so a test never names a hierarchical path. The models start at time zero with every reset low. A test brings a switch up with ``rsp_tb_env::node(n).power_up()``. Each model file begins with a short list of its calls.

.. list-table::
   :header-rows: 1

   * - Handle
     - Class
     - Main calls and fields
   * - ``rsp_tb_env::node(n)``
     - ``rsp_node``
     - ``power_up()``, ``reset_core(cycles)``, ``reset_rx(port, cycles)``, ``reset_tx(port, cycles)``, ``cycles(n)``, ``clk_ppm``, ``cycle_count``, ``released_at``
   * - ``rsp_tb_env::phy(n, port)``
     - ``rsp_gmii_phy``
     - ``send(frame)``, ``abort()``, ``wait_idle(ns)``, ``wait_received(count, ns, ok)``, ``received[$]``, ``delivered[$]``, ``rx_ppm``, ``tx_ppm``, ``rx_phase``, ``tx_phase``, ``set_link(on, node, port)``, ``set_cable(delay)``, ``cut_link(on)``, ``tx_cycles(n)``, ``rx_cycles(n)``, ``clear()``
   * - ``rsp_tb_env::xphy(n)``
     - ``rsp_xgmii_phy``
     - ``send(frame)``, ``abort()``, ``fault(kind, columns [, spacing])``, ``fault_now(kind, columns)``, ``stop_fault()``, ``start_lane``, ``dic``, ``pcs_percent``, ``received[$]``, ``delivered[$]``, ``starts``, ``gap_min``, ``gap_max``, ``gap_average(side)``, ``sequences``, ``idle_words``, ``violations``, ``clear_stats()``
   * - ``rsp_tb_env::port(n, port)``
     - ``rsp_phy``
     - the model of the attachment a port runs on, with the calls both PHY models share
   * - ``rsp_tb_env::apb(n)``
     - ``rsp_apb_master``
     - ``write(addr, data, err [, strb])``, ``read(addr, data, err)``, ``write_ok``, ``read_ok``, ``last_cycles``, ``last_done``
   * - ``rsp_tb_env::host_tx(n)``
     - ``rsp_axis_source``
     - ``send(bytes, dest [, user])``, ``gap_pct``, ``wait_idle(ns)``, ``sent``, ``dropped``, ``accepted[$]``, ``accept_times[$]``
   * - ``rsp_tb_env::host_rx(n)``
     - ``rsp_axis_sink``
     - ``packets[$]``, ``ready_pct``, ``wait_packets(count, ns, ok)``, ``protocol_errors``, ``clear()``
   * - ``new(node, port, addr)``
     - ``rsp_ptp_peer``
     - ``cable``, ``two_step``, ``with_tag``, ``path``, ``silent``, ``request_every``, ``second_every``, ``stray_follow_up_every``, ``start()``, ``requests_seen``, ``answered``, ``ignored``, ``requests_sent``, ``doubled``, ``spoiled_seq``
   * - (static)
     - ``rsp_tb_log``
     - ``error(msg)`` counts a failure, ``errors``, ``test_name``

Frames are ``rsp_frame`` objects. ``rsp_frame::build(dst, src, ethertype, len)`` makes a frame of ``len`` bytes without FCS with a random payload, and ``build_ipv4`` makes an IPv4 packet, which lets tshark find a PRP trailer behind it. ``add_vlan``, ``add_hsr_tag``, ``add_prp_trailer`` and ``pad`` shape a frame as the frame formats of the interface specification describe. ``fcs_bad`` sends it with the complement of its FCS, ``er_at`` asserts ``gmii_rx_er`` on one data byte, and ``preamble`` and ``gap`` set the preamble length and the idle time after it.

GMII ports
  Each PHY model gives the switch its receive and transmit clocks at 125 MHz times (1 + ppm x 10^-6), starting after its phase delay. The offsets are read every half period, so a test can change them while traffic runs. The model records every frame on the receive lines of its port (``delivered``) and every frame the switch transmits (``received``), with the FCS removed and checked (``fcs_ok``, ``fcs_seen``). ``sfd_time`` is the timestamp point of the interface specification: for a delivered frame the rising edge at which the switch samples the SFD, for a received frame the rising edge at which the switch starts driving it. Both lists are also written as pcap files, ``n<node>_p<port>_in.pcap`` and ``n<node>_p<port>_out.pcap`` in the run folder, with link type Ethernet and nanosecond timestamps taken from ``sfd_time``.

XGMII port
  Every switch has an XGMII model on port 4 beside the GMII one. It gives the switch its receive and transmit clocks at 156.25 MHz times (1 + ppm x 10^-6) and drives a new word 1 ps after each receive edge, so a frame queued in the time step of an edge (such as the one that releases a reset) has its Start sampled at the next edge. A frame starts in lane 0 or 4 where its gap ends (``start_lane`` -1), in a fixed lane (0 or 4) or in a random one (8), and ``frame.lane`` overrides this per frame. ``frame.gap`` counts the Terminate and the idles up to the next Start, the deficit idle count keeps its average, and ``pcs_percent`` adds or removes four idles at random as a PCS does, never below a gap of five. ``er_at`` sends an Error character in place of a data byte and ``ctrl_at`` sends ``ctrl_char``. ``fault`` queues local (1) or remote (2) fault sequences behind the frames, with idle columns between them, and ``fault_now`` cuts the frame being sent at the next column. Both directions are parsed into ``delivered`` and ``received``, with the start lane, SFD lane, gap and a ``cut`` flag for a frame ended by a control character other than Terminate. ``sfd_time`` is the specification's reference point, the receive or transmit edge of the word holding the SFD plus 0.8 ns per lane. Start lanes, gaps, fault sequences, idle words and protocol violations are counted per direction (0 receive, 1 transmit). The pcap files are ``n<node>_xg_in.pcap`` and ``n<node>_xg_out.pcap``.

  ``xgmii_attach(node, on)`` takes port 4 out of service, waits for ``XG_STATUS.IDLE``, writes ``XG_CTRL.ATTACH`` and puts the port back as it was. From then on ``rsp_tb_env::port(node, 4)`` returns the XGMII model, and the probe, ``ring_phy_send``, ``ring_drain``, ``wait_quiet`` and the RedBox helpers use it. The reference model then times port 4 at 0.8 ns per byte (``byte_time``).

Cabling
  ``set_link(1, node, port)`` feeds the receive side of a port from the transmit side of any port of any switch, with the peer's transmit clock as receive clock. ``set_cable(delay)`` delays the peer's clock and lines together by a transport delay (zero by default), so the receiver samples what it would sample without a cable, that much later. It must be called while the port's resets are low. With ``RING`` set, the harness cables port 1 of node k to port 0 of node k+1 and port 3 to port 2, both ways, for the ports in ``RING_PORTS``, and the last node back to node 0. ``cut_link(1)`` shows an idle line to the receiver, which breaks a ring.

Resets
  Every reset task of ``rsp_node`` (``reset_xgmii_rx`` and ``reset_xgmii_tx`` for the XGMII) changes its reset on an edge of the reset's own clock and returns in the time step that releases it. A frame queued on a clock edge starts at that edge, so a frame sent right after ``reset_rx`` begins its preamble in the first cycle after the reset.

APB
  Requests change on the falling edge of the core clock, half a cycle ahead of the edge that samples them, so a test woken on a rising edge cannot race the switch. The setup phase starts on the first falling edge after the time step of the call, also when a delay of the caller ends on a falling edge. A transfer called right after a core reset is released has its setup phase sampled on the first edge with ``rst_n`` high.

Host port
  The source splits a frame into beats with byte 0 in ``TDATA[7:0]``. A frame starts on the first rising edge after the time step of its ``send()``. The source starts no frame in core reset and abandons a frame that a core reset hits, as a host in the same reset would. ``gap_pct`` inserts idle cycles at random. The sink draws ``TREADY`` every cycle with the chance ``ready_pct`` and fails a test when a beat it has not taken changes or is withdrawn. It keeps the status beat of each frame apart from the frame bytes.

PTP peer
  ``rsp_ptp_peer`` plays the PTP port of another clock behind the PHY model of a port that is not cabled to a switch. It answers every Pdelay_Req the switch sends, one-step or two-step, after a random turnaround of 1 to 4 µs, and can send Pdelay_Req of its own. It treats ``cable`` as the delay of both directions: its receive time is the switch's transmit SFD edge plus the cable, and it starts its response on a receive clock edge, so it knows the edge at which the switch will sample the SFD and writes the exact turnaround. Its link delay between the timestamp points of the two clocks is therefore the cable delay itself. A two-step peer writes whole nanoseconds of a PTP time that puts half the request receipts in the last microseconds of a second, and carries the remainders in its correctionFields. It checks that the switch sampled each response's SFD where it placed it. With ``second_every`` set, a second responder on the same link answers every so many requests after the peer, with a turnaround 1 µs off, and with ``stray_follow_up_every`` set a two-step answer's Follow_Up names that responder as its source. The peer keeps the sequenceIds of these exchanges in ``spoiled_seq``.

Registers
  ``rsp_tb_pkg`` holds the register addresses and fields of the register table as constants (``REG_*``, ``CTRL_*``, ``CNT_*``), with ``port_reg(port, offset)`` and ``counter_reg(port, counter)``. They are typed in from the table, not taken from the design.

pcap checks
  ``dv/tests/check_pcap.py DIR`` dissects every pcap file in DIR that has an expectation file beside it (``NAME.expect``) with tshark and compares the named fields frame by frame. Each line of an expectation file is a frame number, a tshark field name and the expected value, and integers match in any base. A field that occurs more than once in a frame is named with the occurrence in brackets (``hsr_prp_supervision.tlv.type[2]`` is the type of the second TLV), and a bare name means the first. A missing tshark, a field tshark does not know, an unparsed line, a missing frame or a value that differs is a failure. Tests that write expectations run the script at their end and fail with it.

Stimulus log
  Every model writes what it drives into ``stimulus.log`` in the run folder, one line per event with the simulation time: each frame handed to a PHY model or the host source (length and an FNV-1a hash of its bytes), each APB write, reset, cable, cut and clock setting, the idle cycles the host source drew before each frame it delivered, and the cycles the host sink held ``TREADY`` low up to each frame. Two runs of one test and seed must give the same file.

Stimulus determinism
  A test's stimulus must follow from its seed and plusargs alone. ``tb_top`` seeds its own thread from ``+seed`` (``$urandom(seed)``) before any model starts, and every thread that draws (the host sources and sinks, the PTP peer's answers and the test's own forks) is forked from that thread or from one of its children, in an order the test fixes. No model reads a path, an environment variable, a file of the run folder or the order of class handles, and ``+rundir`` only names the files written. The testbench has no ``$random``, no seed taken from the time and no associative array keyed by a handle, and the only ``$system`` call whose result a test reads runs ``check_pcap.py`` after the stimulus has ended. The runner takes tests in the order of their lists, sorts what it globs, and gives the simulator the test's seed as well. The runs below hold the testbench to this.

  A seed draws the same traffic only on the same testbench. Every object created and every process forked in the thread of ``tb_top`` takes a seed from it, so a model added to the start-up moves every later draw. The XGMII model of port 4 is set up for every node, with its two pcap files and five processes. Since it came in, seed 1 of ``quadbox_commit`` draws other destinations, lengths and payloads from the first host frame on, and the core reset is released 12.5 ns later, after an edge of each XGMII clock. With the thread's random state saved before that set-up and restored after it, a trial run drew the first round of host frames exactly as before.

  The new traffic of seed 1 let a 360-byte group frame of node 4 cross the box while it parted and come back round ring 1 to port 0 under an HSR node set. The box's host took it from port 0 as well as from ring 2, which the new epoch allows, and the model refused that copy until it left such copies open (section Reference model, Configuration changes). With that change ``make test-only NPROC=2`` passed ``quadbox_commit`` seeds 1 and 2, ``quadbox_ring``, ``quadbox_r3``, ``quadbox_r4``, ``quadbox_sync``, ``quadbox_gm``, ``quadbox_return``, ``xg_attach`` and ``redbox_smoke_xg`` in their CI forms (``10 passed, 0 failed``). Seed 1 then required 301 copies at the box and left 167 optional, and seed 2 required 247 and left 259 optional.

  The models change their counts on clock edges, and a poller can wake in the same time step as such an edge (``ring_drain`` every 200 ns, ``wait_quiet``, the waits of the PHY models and host ports, the PTP peer). The language leaves the order of the two processes open. The PHY model, the host source and the host sink therefore keep every count that a poller reads as it stood when the current time step began (``settled_queued()``, ``settled_sent()``, ``settled_packets()``, ``settled_received()``, ``settled_delivered()``, ``settled_sending()`` and ``settled_rx_edge()``), which is what a clocking block gives for its inputs, and the pollers read only these. A frame queued by ``send()`` and the lists emptied by ``clear()`` count at once, because the caller is the process that polls next. A model task that must act on a clock edge after its caller's delay (an APB transfer, a host frame, the probe's ``host_send``) takes the first such edge after the time step of the call. A signal of the switch sampled on an edge needs no such care, because the registers of the RTL change by nonblocking assignment, after every process woken by the edge has run.

  Some tests still wait for a clock edge of their own right after a delay (for example the receive-clock waits of the commit sweep tests), which meets the same open order when the delay ends on that edge. They were not changed.

Adding tests
  A test is a task in a file under ``dv/tb/tests/``. ``dv/tb/tests/rsp_tests.svh`` includes those files and lists every test with its cycle budget. CI runs the tests listed in ``dv/tests/cases/top_tests.txt`` with their seeds and plusargs. A test that would take minutes gets a count plusarg for a shorter CI form, and its full form goes into ``dv/tests/cases/top_full.txt`` (section Continuous integration).

Stimulus determinism runs
~~~~~~~~~~~~~~~~~~~~~~~~~

We compared the stimulus logs of runs that must draw alike. Where two folders are named, they held checkouts of one commit at paths of different length, each built from an empty simulator cache, and their two runs overlapped in time.

``python3 dv/tests/compare_checkouts.py NAME@SEED`` makes such a comparison for any row of the test lists. It clones the committed tree twice into a new temporary folder, at paths that differ by 74 characters, runs the test in both clones at once through ``make test-only`` with their own build folders, and compares ``stimulus.log`` line by line and every pcap file of the run byte by byte. It prints each test's verdict, the first line of ``stimulus.log`` that differs and each pcap file that differs, and it exits with 1 and keeps the clones when anything differs. The pcap files hold what every switch sent, so identical files also show that the switches behaved alike. Uncommitted changes are not part of the comparison.

.. list-table::
   :header-rows: 1

   * - Test and seed
     - Folders
     - Compared
     - Result
   * - ``quadbox_commit``, seed 1 (seven switches)
     - a worktree and a clone, paths of 13 and 79 characters
     - the first 566 lines (177.5 µs of simulated time), where the runner's limit of 1,800 s ended both runs on a machine loaded with about 90 runnable processes
     - identical. The first commit of the box finished at 133.5 µs in both
   * - ``host_backpressure``, seed 1 (one switch)
     - one folder, once with the cache of an earlier build and once with an empty one
     - all 202 lines
     - identical
   * - ``ring_host_traffic``, seed 1 (four switches)
     - two clones, paths of 12 and 80 characters
     - all 463 lines (96 host frames, 88 APB writes and the draws of every host source and sink), and the 48 pcap files of the run
     - identical, and both runs pass
   * - ``reconfig_short``, seed 1 (four switches, 10 changes)
     - two clones made by ``compare_checkouts.py``, paths of 25 and 99 characters, on a machine with a load average of 40 to 75
     - all 654 lines (15 ``COMMIT`` writes, 5 of them inside a frame on the line) and the 48 pcap files
     - identical, and both runs pass with the same ``MEASURE`` lines
   * - ``reconfig_short``, seed 1
     - one of those clones, run again with the simulator held to one thread
     - all 654 lines and the 48 pcap files
     - identical
   * - ``reconfig_short``, seed 1
     - one of those clones and the CI clone of an earlier commit, whose testbench differed by one line of the register test
     - all 654 lines and the 48 pcap files
     - identical
   * - ``reconfig_run``, seeds 12, 13, 19 and 20 (four switches, 125 changes)
     - one worktree, the run of ``make reconfig`` and a rerun after the delivery model and the load line had changed, at different loads of the machine
     - all lines (6,246 to 7,065 per seed) and the 48 pcap files of each seed
     - identical
   * - ``quadbox_commit``, seed 1, testbench with settled counts in the models and the first edge after the time step for APB transfers and host source frames
     - two clones made by ``compare_checkouts.py``, paths of 25 and 99 characters, on a machine with a load average of 36 to 60
     - all 934 lines and the 84 pcap files
     - identical, and both runs pass (622 s and 584 s). The first commit of the box finished at 133.5 µs, as in the runs before the change
   * - ``quadbox_commit``, seed 1, the final testbench, which also gives the probe's ``host_send`` the first edge after the time step, scans the PTP peer's requests by the settled count and counts a caller's own ``send()`` at once
     - two clones made by ``compare_checkouts.py``, paths of 25 and 99 characters, load average 36 to 60
     - all 934 lines and the 84 pcap files
     - identical, and both runs pass (1,648 s and 1,592 s on the loaded machine). The first commit of the box finished at 133.496 µs, 7.5 ns later than before, because a ``host_send`` whose call met a falling edge now takes the next one. A comparison in between, before a caller's own ``send()`` counted at once, was identical too

The earlier run in which the first commit of ``quadbox_commit`` finished at 142.7 µs was not reproduced. No part of the testbench draws from anything but the seed, and neither the path, the simulator cache, the load of the machine nor the number of simulator threads changed a run above. The places where the testbench met a clock edge in an order the language leaves open are removed (section Top-level testbench, Stimulus determinism), but every run above used one build of the simulator, whose order was fixed before too, so these comparisons cannot show whether one of those places caused that run. Its cause is therefore not known. With ``stimulus.log`` in every run folder, a run that departs from another can now be compared line by line to the first stimulus that differs.

After the change we ran these top-level tests on the final testbench, each with its seed of the test list: ``apb_regs``, ``host_ring_host``, ``ring_host_traffic``, ``ring_sync``, ``dup_close_copies``, ``quadbox_smoke``, ``redbox_san_ring``, ``commit_every_tx_cycle``, ``servo_time_set``, ``ptp_clock_id``, ``tc_sync_check``, ``oc_first_pair``, ``pdelay_peers``, ``pdelay_lost``, ``pdelay_two_responders``, ``host_backpressure``, ``host_errors``, ``reset_rx``, ``reset_tx``, ``reset_core``, ``ring_seq_wrap``, ``ring_corrupt_short``, ``ring_corrupt_header``, ``ring_line_rate``, ``ring_queue_credit``, ``latency_idle_quick``, ``latency_load_quick``, ``step_both_copies``, ``step_port_out``, ``step_lost_follow_up``, ``review_seq_counter``, ``review_reset_core``, ``review_host_rate``, ``review_commit_sweep``, ``redbox_smoke``, ``redbox_dr4``, ``sup_smoke``, ``sup_host_flood``, ``prp_basic``, ``gen_two_step_smoke``, ``bmc_storm``, ``quadbox_return``, ``quadbox_park`` and ``servo_bad_origin``, 44 in all (``make test-only`` with two and one job slots). All passed, and ``servo_regs`` failed only on ``SERVO_OFFSET`` (Known issues, section Failing tests). One run between the two comparisons above, in which a caller's own ``send()`` did not yet count at once, failed ``ptp_clock_id``: the PTP peer waited for its response to leave, saw the count from before its own ``send()`` and checked the response before it was on the line.

Top-level tests
---------------

These tests need one switch. Each runs in 2 to 5 s in the simulator.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Source
   * - ``apb_regs``
     - An ID read in the first cycle after reset. The reset value and access time of every register and counter (one cycle, two for counter reads), read and write of every RW field, whole and by random byte strobes, read-only registers and counters ignoring writes, 31 unmapped, misaligned and reserved addresses answering with ``PSLVERR`` and zero without side effects, ``IRQ_STATUS`` W1C with ``IRQ_MASK`` and the ``irq`` pin, and W1P registers reading zero.
     - Register access rules
   * - ``init_phase``
     - A host frame and three GMII frames wait from the first cycle after reset while the ports are configured during the init phase. ``STATUS.INIT_DONE`` rises within 4,352 cycles, ``s_axis_tready`` stays low until then, frames received during the init phase are neither delivered nor counted, and the waiting host frame then leaves whole and padded.
     - Init phase, DR3
   * - ``mac_errors``
     - Untagged group frames on ports 0 and 2, each followed by a good marker: good frames of 60 and 1,532 bytes and with 1 and 15 preamble bytes, bad FCS, ``gmii_rx_er``, runts of 63 and 12 bytes, oversize frames, and combinations that test the counting order. Only the frames expected reach the host and exactly the right receive counter moves. A tagged frame with a bad FCS leaves port 1 by cut-through with the complement of its FCS and counts ``TX_ERRORED``, the good copy with the same key still goes everywhere, and a third copy counts ``DUPLICATE``.
     - GMII receive, DR5
   * - ``ts_accuracy``
     - Ports 0 to 3 run at +100, -100, +100 and -100 ppm with random phases, ``FREQ_ADJ`` is +50 ppm and port 3 has an ``RX_LATENCY`` of 5.5 ns. The residence counter is modelled from the reset edge (zero after the last edge with ``rst_n`` low, 2.5 ns x (1 + ``FREQ_ADJ`` x 2^-40) a cycle). Two snapshots must match the model, and the ``rx_res`` of 64 status beats must be within ±1.25 ns of the SFD edges the PHY models saw. The worst error is printed.
     - Timestamps, time counters
   * - ``time_set_exact``
     - Sets of the PTP time at ``FREQ_ADJ`` 0, +2^30 and -54,975,581 (-50 ppm), two of them just below a second, each followed by a snapshot 3 to 7, about 200 and about 400 cycles after the set pulse. Every snapshot must hold exactly the value written plus the increments of the cycles since, in whole ns. The set pulse is taken to reach the time base one cycle after the first access-phase cycle of the ``TIME_SET`` write, which loads the value at the end of that cycle with a zero fraction and shows it for two cycles, and the snapshot holds the time of the first access-phase cycle of its write.
     - Ordinary clock (set), Time base design note
   * - ``time_seconds_wrap``
     - A set of 2^48 - 1 s and 999,999,900 ns, and a snapshot about 200 cycles later, must read 0 s and the exact nanoseconds that the set rule gives, with no bound assertion of the design failing on the way. After a second set to 999,999,901 ns with ``PULSE_WIDTH`` 100 ns, ``pps`` must rise once, within one cycle of the edge after the cycle in which the seconds wrapped, and stay high for exactly 40 cycles.
     - Time registers (48-bit seconds), Time base design note
   * - ``reset_core``
     - A core reset while port 1 transmits a host frame, port 0 receives and port 2 forwards tagged frames to port 3. ``pready`` and ``s_axis_tready`` are low from the first edge of the reset, an ID read in the first cycle after it answers at once, registers and counters are back at reset, ``s_axis_tready`` stays low through the init phase, and every frame on the wire or at the host is whole or cut with the complement of its FCS. Every host frame taken after the reset leaves whole, and new traffic afterwards is complete.
     - Core reset, DR3
   * - ``reset_rx``
     - Two receive resets of port 0 in mid-frame while tagged frames stream through it and port 2 streams to the host. The first lets the rest of the frame arrive after the reset. The second ends the frame and starts a new one in the first cycle after it. Cut frames reach neither the host nor port 1 whole, their cut-through copies end with the complement of the FCS of the bytes sent, and ``ERRORED`` counts both. The frame from the first cycle may be refused but never taken in part, and the next one is taken. A third reset falls a few bytes after the SFD of a 400-byte frame, before its first word has crossed. That frame reaches neither the host nor port 1, ``RX_RESET_LOST`` counts exactly it, and the frame after it is taken. Port 2 is unaffected.
     - Port receive reset
   * - ``reset_tx``
     - A transmit reset of port 1 in mid-frame while the host sends to it and port 0 streams to the host. The reset comes once every host frame has been taken on ``s_axis``, so frames are queued behind it. ``gmii_tx_en`` and ``gmii_tx_er`` are low from the first edge of the reset, at most one frame is cut, the frames that follow are whole and in host order, ``TX_FRAMES`` counts what was sent whole, nothing counts as an underrun, and the receive path is unaffected. At least one frame was neither sent whole nor cut, and ``TX_RESET_DROP`` counts every frame not sent whole, the cut one included.
     - Port transmit reset
   * - ``reset_tx_count``
     - Sixteen trials, each with a transmit reset of port 1 at a random point up to 3 µs into a stream of host frames for port 1 alone, 12 frames of 60 to 160 bytes (so that the transmit FIFO holds whole frames) or 6 frames of up to 1,500 bytes. Whole frames leave in host order with the lost ones left out, at most one is cut, and every frame counts exactly once in ``TX_FRAMES`` or ``TX_RESET_DROP``. ``TX_FRAMES`` equals the frames sent whole, less any whose FCS ended within 100 ns before the reset.
     - Port transmit reset
   * - ``tx_reset_sync``
     - Twelve bursts of at least six one-step Syncs (68 and 72 bytes with FCS, a third with VLAN) from port 0, cut through to port 1, each with three host frames of 60 to 300 bytes for port 1 alone. In the ten bursts between the first and the last, ``gmii_tx_rst_n[1]`` is held low for 4 to 400 transmit cycles, mostly while port 1 sends a frame, and Syncs go on until two have arrived after the reset. Every frame on port 1 is whole with a good FCS and at least 64 bytes long, or is the frame a reset cut on the wire. The first Sync into port 0 after each reset may leave port 1 idle for at most 3,728.5 ns between its SFD in and its SFD out: the 1 µs ring latency target, the 136.5 ns resume after the reset and the 2,592 ns it takes to drop one 300-byte frame that reached the port during the reset. Time the port spends sending other frames meanwhile does not count. The model checks every frame and the correctionField of every Sync, with copies queued in a burst before its reset ended left optional. ``TX_FRAMES`` counts the whole frames (those that ended within 100 ns before a reset may count in either), ``TX_FRAMES`` plus ``TX_RESET_DROP`` equals the frames the model queued for port 1, at least one frame was cut, and no underrun or drop counter moves.
     - Port transmit reset, Padding
   * - ``host_backpressure``
     - ``m_axis_tready`` high 20 % of the cycles and ``s_axis`` paced at random, with 40 frames to the host and 40 host frames of 14 to 1,518 bytes to ports 1 and 3. While the host is stalled completely, tagged frames are still forwarded from port 0 to port 1. Every frame arrives in order with a correct status beat, short host frames are padded, and ``m_axis`` keeps to the AXI4-Stream rules.
     - Host stream port, DR2
   * - ``host_errors``
     - Host frames discarded by ``TUSER``, shorter than 14 or longer than 1,518 bytes, or with an unknown ``TDEST``, each counted in its counter of port 6, while the frames between them, of 14, 59, 61 and 1,518 bytes, reach port 1 whole and padded.
     - Host to switch
   * - ``apb_commit``
     - Frames addressed to a second node address stream into port 0 while four commits swap port 0's node address. Each frame goes wholly to port 1 (old set) or to the host (new set, with the new set's index in its status beat), never both and never neither, and the destination changes at most once per commit. The epoch of domain 0 advances once per commit and every port of the domain carries it. A commit named during an epoch round stays pending, and a shadow write to that port is refused with ``PSLVERR`` and changes nothing.
     - Configuration and commit, DR1
   * - ``host_ring_host``
     - Pair 0 and pair 1 are cabled into a ring of two HSR nodes with different node addresses. Host frames sent on either pair come back to the host once, untagged, through the other pair, leave both ring ports tagged with consecutive sequence numbers, the path identifier and LSDU size, are removed by their sender when they return, and never leave a port twice. tshark checks the tags of ports 0 and 1.
     - HSR node forwarding, sequence counter
   * - ``host_prp_send``
     - Pair 0 in HSR and pair 1 in PRP mode, with host frames to both at random. Trailers carry LAN A on port 2 and LAN B on port 3, the sequence number is shared with the HSR tags of pair 0 and counts once per frame, padding goes before the trailer, and the LSDU size counts the trailer. tshark checks every tag and trailer.
     - Frame formats, sequence counter
   * - ``sup_smoke``
     - Pair 0 is an HSR-SAN RedBox with one proxy node learned from the interlink. One supervision round with ``SUP_DST`` 0x2A leaves both ring ports as the own frame and the proxy frame, byte for byte with their HSR tags and numbers, and reaches neither the interlink nor the host. A peer's tagged supervision frame goes to the other ring port, untagged to the interlink and once to the host, and its second copy is a duplicate. With its ``SUP_TO_HOST`` bit clear, port 0 keeps the next one from the host. The node's own supervision frame from the ring is removed. ``SUP_SENT0``, ``SUPERVISION_RX``, ``OWN`` and ``DUPLICATE`` move as expected.
     - Supervision frames

Assumptions of these tests
~~~~~~~~~~~~~~~~~~~~~~~~~~

- Outputs that must be low during a reset are checked from the first edge that samples the reset low. The cycle before that edge still belongs to normal operation.
- A frame with ``gmii_rx_er`` after the point where an oversize frame is truncated counts as oversize. Only ``gmii_rx_er`` within the first 1,536 bytes must count ``RX_GMII_ERR``.
- The last word of a frame cut by a reset may carry filler bytes. The FCS must still be the complement of the FCS of the bytes sent.
- A frame that the host gets shorter than 60 bytes after its tag was removed may also arrive padded with zeros to 60 bytes.
- The counter reads k x 2.5 ns after the k-th rising edge with ``rst_n`` high. A ``TIME_SNAP`` write samples the counter of the first cycle of its access phase, as the register table says, so a write whose access completes on the k-th edge holds (k - 1) x 163,840.

Design-review and duplicate-table tests
---------------------------------------

These tests turn the failing cases of the design review and the duplicate-discard rules of the interface specification into top-level checks. They live in ``dv/tb/tests/review_tests.svh`` and ``dv/tb/tests/dup_tests.svh`` and use the harness, the reference model and the ring helpers described above. Expected values come from the specification or the reference model, and every test also counts frames itself so that a failure names the frame, the node and the port.

The ring tests need ``tb_top`` elaborated with ``NUM_NODES=4`` and fail at once in a smaller build. Pair 1 of the ring is cabled straight. On pair 0 we replace the cables by testbench bridges: a bridge takes each frame that one switch sent and puts it on the receive lines of the next with the same bytes and FCS verdict. A bridge is store-and-forward, so it adds one frame time per hop, but it lets a test flip a bit in one copy on one link, or remove the frames of a node that the testbench plays itself.

.. list-table::
   :header-rows: 1

   * - Test
     - Nodes
     - What it checks
     - Source
   * - ``review_reset_core``
     - 1
     - The buffer and queues hold frames for a stalled host when a core reset hits in mid-traffic. A host frame waits on ``s_axis`` from the end of the reset and is taken when the init phase ends, then every GMII port and the host carry traffic. Every output after the init phase is checked against the model, and no good frame before or after the reset may carry bytes that never entered.
     - DR3
   * - ``review_corrupt_copy``
     - 4
     - Node s sends a frame on pair 0 and its copy into node s + 1 gets a bit error, first in the sequence number (which then equals the next frame of node s), then in the payload, for every s at once. Every other node must deliver every frame to its host exactly once, no frame may leave a ring port twice with a good FCS or twice with a bad one, and the model checks all ring ports.
     - DR5
   * - ``review_short_loop``
     - 4
     - A 64-byte tagged frame with a bad FCS and a source that no node owns is put into pair 0, later a 400-byte one. Neither may cross any link more than once per direction, the long one must cross each link of its direction exactly once (it surely starts cut-through), neither may leave with a good FCS and no host may see them.
     - R1
   * - ``review_seq_counter``
     - 1
     - Host frames alternate between pair 0 and pair 1, with a frame for port 0 alone now and then. The tags on the wire count up by one per redundant frame across both pairs, carry the path identifier of their port and the right LSDU size, and the single-port frame leaves untagged and does not advance the counter.
     - R4
   * - ``review_host_rate``
     - 1
     - Copies of 64-byte multicast frames arrive at line rate on both ports of both pairs, so the host must take a frame every 336 ns, and it reads at full rate. ``DROP_CREDIT`` and ``DROP_NOCELL`` of the ring ports and ``DROP_FULL`` of the host stay unchanged, ``TX_FRAMES`` of the host counts every frame and each frame reaches the host once.
     - DR9
   * - ``review_commit_sweep``
     - 1
     - Domain 0 is given a new node address while a maximum-size frame is being received on port 1. Port 0 copies at once and is committed again right away. That second commit must stay pending, and the epoch must not advance again, until ``IRQ_STATUS.SWEEP_DONE`` shows that the sweep of the first round has finished. Domain 1 carries ring and host traffic throughout and loses and duplicates nothing, and the maximum-size frame leaves once under the set it started with.
     - DR11
   * - ``dup_seq_wrap``
     - 4
     - A node played by the testbench sits on pair 0 between node 3 and node 0 and sends host frames whose sequence numbers pass from 0xFFFF to 0, while the switch hosts send their own frames. Every switch delivers each frame addressed to it exactly once and sends no frame twice out of one ring port, checked directly and against the model.
     - Sequence-number wrap (corner case of the requirements)
   * - ``dup_close_copies``
     - 4
     - Eight frames of a node outside the ring reach node 1 as two copies, one on each ring port of pair 0, the copy that starts first with a bad FCS and the other within 20 ns of it (checked on the wire). Every switch delivers each frame once, node 1 sends the good copy on out of its other ring port exactly once, no link carries a copy twice, and the model checks all ring ports. With HSR node rules no port is a candidate of both copies, so this test does not reach a parked decision (the forwarding unit test ``fwd_park`` does).
     - Duplicate-discard rules, copies that start together
   * - ``dup_forget_time``
     - 1
     - With ``FORGET_TIME`` = 2, copies repeated after a quarter of the forget time on either ring port are discarded for the host and for both ring ports. Copies repeated after three forget times are new frames and reach the host and the other ring port again.
     - Forget time of the duplicate table

Assumptions
~~~~~~~~~~~

The specification leaves these points open, and the tests assume the following:

- The sequence counter has no specified reset value and no register that sets it, so a switch would need 65,536 host frames to wrap its own counter, far beyond a test's budget. ``dup_seq_wrap`` therefore wraps the counter of a node played by the testbench, and ``review_seq_counter`` checks that a switch's own numbers are consecutive from whatever value they start at.
- A frame sent to one port alone (``TDEST`` 8 to 13) does not advance the sequence counter.
- Once the init phase is over, ``s_axis_tready`` rises without further delay, so a 25-beat host frame that waited from the end of a core reset is taken whole within 4,393 cycles of it (4,352 for the init phase, 25 beats and 16 cycles of margin).
- Entries age in whole units of 2^14 core cycles, so we place repeats well inside and well outside the forget time rather than at its edge.
- Which port counts a discarded duplicate in ``DUPLICATE`` is not stated. We only require the total over the ring ports to grow by at least one per discarded copy.
- Whether frames on ``m_axis`` are padded to 60 bytes is not stated. Our own checks accept trailing zero padding up to the minimum frame, while the reference model expects no padding.

Reference model
---------------

The reference model (``rsp_model_pkg``) predicts, for every frame that enters any port of any switch in a test network, every frame that must or may leave every port, with its bytes, its FCS verdict and its timing. It is written from the interface specification alone. A test builds one ``rsp_model_node`` per switch, configures it alike with the switch, and after the run hands the model everything the monitors saw through ``rsp_model_probe``:

- frames on the receive lines of every GMII port, with the SFD edge the switch sampled,
- host frames as the test queued them, timed by the edge at which ``s_axis`` took their last beat,
- frames on the transmit lines and on ``m_axis`` (with the ingress port of the status beat).

Each node then replays its inputs in time order. A received frame makes a header-time decision (SFD plus its header bytes at 8 ns each, 0.8 ns on the XGMII, plus 250 ns) and an end-time decision (last byte plus 150 ns). The end-time decision is never placed less than one core cycle after the header-time decision, because forwarding takes a port's end record only after its header record (Forwarding decisions note, section Records). Both delays were measured on GMII and are used unchanged on the XGMII, where without that rule a frame of up to about 140 bytes would end before its header and the model would drop it. The duplicate table keeps the four port states of the specification per key (source, sequence number, and for PTP frames the path identifier). A header-time request grants a ring port only when it is clear and sets it provisional. The good end confirms the grant, marks the arrival port (never for Sync and Announce) and grants deferred and store-and-forward ports that are clear or sent-errored. An errored end turns its provisional ports into sent-errored. A frame is errored when its FCS, its length or its HSR LSDU size is wrong.

The exact instants inside the switch are unknown, so when another copy of the same key acts on the same port within 400 ns, the outcome is marked as optional rather than required. Delivery to the host must still happen exactly once. Expected frames carry the HSR tag with the node's next sequence number and the path identifier of the egress port, the LSDU size, padding to 60 bytes on GMII ports, and the tag removed towards the host. A frame that gets a tag or a trailer is padded to 60 bytes first, so its LSDU size counts the padding.

The board groups outputs and expectations per node and port by their bytes (with the correctionField of an event message masked) and FCS verdict, and fails a test when:

- a required frame is missing, or a frame leaves that no expectation allows,
- a good frame leaves one port more than once, or a delivery does not happen exactly once,
- a frame leaves before its input arrived, or the status beat names another ingress port,
- the correctionField of an event message forwarded between GMII ports differs from the true residence time plus ``LINK_DELAY`` of its ingress port by more than 5 ns.

Two exceptions follow from the PTP key, which holds the path identifier. The host and an interlink may each get one copy of a PTP message per path identifier, and these copies look alike once the tag is removed, so the once-per-port rule is not applied to PTP frames there. Copies of an event message that look alike are paired with the expectation whose residence time best explains their correctionField.

Residence and latency are both taken between the timestamp points of the specification, which the PHY models record (the rising edge that samples the SFD on receive, the edge that starts driving it on transmit). The board also writes an expectation file for every transmit pcap, with the HSR tag fields, the PRP trailer fields, the VLAN identifier and the PTP header fields of each matched frame, for ``check_pcap.py``. Trailer fields are written only for IPv4 frames, because tshark finds a trailer only behind a payload whose length it knows.

The model covers HSR node mode, PRP node mode and both RedBox modes on both pairs, QuadBox mode, the proxy node table, one-step Syncs and Announces, two-step conversion on ring ports and RedBox interlinks, the supervision frames and the host port. It does not model supervision frames sent by a pair in QuadBox mode, the PTP generators (peer-delay frames are left out of the comparison and the peer delay tests check them with their own checks), queue limits, buffer exhaustion or the forget time of the duplicate table. Tests of those check counts directly.

PRP node mode
  A LAN port decides every frame at its end, and an errored frame reaches nobody. A good non-PTP frame with a valid trailer, for the node address or a group, goes through the duplicate table keyed by its source and trailer number with the host as the only candidate, so the first copy reaches the host without its trailer. Two copies that end within the race window may be served in either order, so either may be the one delivered, but exactly one is. Every other frame for the node or a group reaches the host once per copy received, a valid trailer removed, PTP frames only with ``PTP_TO_HOST``. Other unicasts reach nobody, and no LAN frame reaches a GMII port. ``WRONG_LAN`` counts every good frame whose valid trailer names the other LAN, and ``UNIQUE`` and ``DUPLICATE`` follow the rule of the interface specification with the host as the only port that matters. A host frame for the pair leaves both LAN ports padded to 60 bytes with a trailer of the port's LAN and the node's next number, and registers that key on both LAN ports. A PTP host frame leaves both ports padded but otherwise unchanged, is not registered, and still takes a number, because the interface specification advances the counter for every redundant host frame (section Forwarding in HSR node mode). The LAN of each port is kept in the model's set and taken at the frame's header time.

RedBox pairs
  Ring frames follow the HSR rules with the interlink as one more end-time candidate, keyed as in HSR node mode, so the interlink gets each key once. A ring frame from the node address or a proxy node of the pair is removed and counted per port, and a unicast to a proxy node goes to the interlink alone. Towards an HSR-PRP interlink the tag is replaced by a trailer of the interlink's LAN with the tag's sequence number, PTP frames leave without a trailer, and frames whose tag names the interlink's PRP network stay in the ring. A good interlink frame is learned and then decided at its end, and a unicast to a proxy node of the pair found at its header stays off the ring. In HSR-PRP mode a data frame with a valid trailer keeps the trailer's number and goes through the duplicate table like a ring frame, with the interlink as its arrival port. Every other frame takes the node's next sequence number, shared with the host, and is registered like a host frame. Ring copies of interlink frames carry the path identifier of the interlink's network and LAN in HSR-PRP mode. Redundant host frames of a RedBox pair also leave the interlink, untagged or with the trailer of the interlink's LAN and the ring copies' number.

QuadBox
  The QuadBox rules sit in ``rsp_model_quadbox`` (``dv/tb/rsp_model_quadbox.svh``, one per node), which the node model calls for every tagged ring frame of a QuadBox that is not the node's own. Untagged frames and own frames follow the HSR node rules. A host frame for a QuadBox pair leaves both ports of its pair and, while the other pair is in QuadBox mode, both ports of the other ring, all with one sequence number. The four ring ports share one table entry per key. A group frame or a unicast for another node goes to the other port of its ring and to both ports of the other ring, with the tag as received, while each of those ports is enabled and the other pair is in QuadBox mode. With ``CUT_THROUGH`` set all of them are granted at the header, otherwise at the good end. Sync and Announce follow the same path unless they are for the node address, and never mark their arrival port. A two-step Sync is released by the step converter model to the same ports. A header grant races with every other copy of the key whose header falls within 400 ns on another ring port, and an end-time decision races with every copy that ends within 400 ns, because every ring port of a QuadBox is a destination of the other three. A frame counts ``UNIQUE`` when a copy was granted to the host or to the other ring, and ``DUPLICATE`` when none was. A commit that changes QuadBox membership clears the model's table, as the epoch change does in the switch, and each key may then leave each port once more. Pair 1 has a duplicate domain of its own unless it is a QuadBox pair, so a frame that comes round the other ring after the box has parted reaches the host once more.

Proxy node table
  The model keeps the 32 sets of four ways with the hash of the interface specification, learns into the lowest free way and counts misses and overflows. An entry ages out between ``PROXY_FORGET`` - 1 and ``PROXY_FORGET`` ticks after its last learn plus 128 cycles, depending on where the tick boundaries fall. A lookup or register read inside that window cannot be decided and fails the test, so tests place them outside it. Register reads and ``PROXY_CTRL`` writes are handed to the model with their time (``note_proxy_read``), and the replay compares every entry read with its own table at that time, including the age within one tick.

Configuration changes
  A test that commits while the model is in use calls ``commit_at`` after each commit, the first included. The replay applies each set at its time, and a commit that changes the mode of a pair clears the pair's proxy entries. Tests keep traffic away from the commits, because the order of a commit and a frame in flight is not modelled. The one exception is a QuadBox commit during traffic, for which the test also hands the model the end of the ``COMMIT`` write (``quadbox.add_commit``). A ring port may hold either set from the time handed to ``commit_at``, just before the write, until 400 ns after the modelled end of the frame it was receiving at the write, or 400 ns after the write when it was idle. A frame whose SFD comes up to 400 ns after the write counts as received at the write, to cover the receive pipeline.

  A ring frame of the box meets the commit when its SFD comes before the last ring port has taken the new set and its end, with 400 ns for a decision, comes after the time handed to ``commit_at``. Its copies are decided under QuadBox rules but left optional, and may leave twice, because the epoch change lets a second copy pass. Every later copy of the same key is optional as well, since the model does not know which set the earlier copy took and so which ports it marked. This holds also for a copy that crossed into the other ring during a commit that parts the box and comes back round that ring after it. That copy is decided under an HSR node set, in a domain and epoch that the earlier copies may or may not have marked, so its copies to the host and to the other port of its pair are optional. Outside these windows ring frames follow the applied set, and a commit that changes the membership starts a new epoch in the model, in which each key may leave each port once more.

  Host frames of the box are held to the windows of the ports they use. A host frame makes its pair a QuadBox pair when port A may hold a QuadBox set at any time from its first beat to 400 ns after its last beat, because the specification does not say at which point of the frame the set is read. Its copies into the other ring then go to the ports that may hold a QuadBox set at the decision, and they are required only when port A and that port are QuadBox ports under the old set and the new one alike. Outside these windows the copies into the other ring are required or absent as the applied set says.

Counters
  The model counts ``OWN`` and ``WRONG_LAN`` per port exactly. For ``UNIQUE`` and ``DUPLICATE`` it keeps a lowest and a highest count per port, because a copy whose timing against another copy decides its grant may count either way. The counting follows the rules of the RedBox and QuadBox modes and is checked only on ports of RedBox pairs and QuadBoxes.

The sequence counter of a node with a RedBox pair is taken as zero after reset (``seq_from_reset``), because interlink frames also take numbers.

The step converter model (``rsp_model_stepconv`` in ``dv/tb/rsp_model_ptp.svh``, one per node) takes, at its end, every good two-step Sync that the node model would forward and whose PTP message is at least 44 bytes long, and every good Follow_Up of a port in service:

- Each GMII port has 4 holds. A Sync that finds them all taken is refused and counts ``STEP_NOSLOT``.
- A Follow_Up releases the held Sync of its own port with the same sourcePortIdentity, domainNumber and sequenceId. Otherwise it counts ``STEP_ORPHAN``.
- A held Sync expires between ``HOLD_TIME`` and ``HOLD_TIME`` + 1 ticks of 10.24 µs after its end and counts ``STEP_TIMEOUT``. Because the phase of the hold timer is unknown, a Follow_Up or a refused Sync within 2 µs of either bound leaves the outcome open: the copies become optional and the counters get a range.
- A released Sync is decided then, with its duplicate-table request, as a store-and-forward frame. Its copies to GMII ports leave one-step, with the preciseOriginTimestamp in the originTimestamp and the twoStep flag clear, and the board checks their correctionField against the Sync's and the Follow_Up's corrections, the true residence time from the Sync's SFD, and ``LINK_DELAY``. The host copy is the two-step Sync as received. Every converted copy must leave after the last byte of its Follow_Up.
- A two-step Sync from the interlink of a RedBox pair is held on the interlink in the same way, after its source has been learned. At its release it takes the node's next sequence number and is registered like a host frame, and its ring copies are tagged as every other interlink frame (with the path of the PRP network and LAN in HSR-PRP mode) and leave one-step. A Sync that expires or finds no hold takes no number and leaves no entry.

Two copies with equal bytes may leave one port when their duplicate keys differ, as the copies of a PTP message from the two directions of a ring do at the host. The board allows one per key.

Ring, latency and transparent-clock tests
-----------------------------------------

The tests with four nodes need ``tb_top`` elaborated with ``NUM_NODES=4``. Both pairs of every node are cabled straight into two rings of four (port 1 and 3 of node k to port 0 and 2 of node k+1). The other tests use one switch with a PHY model on every port, which plays the rest of the ring. ``+store_forward`` runs any of them with ``CUT_THROUGH`` clear.

.. list-table::
   :header-rows: 1

   * - Test
     - Nodes
     - What it checks
     - Source
   * - ``ring_host_traffic``
     - 4
     - Random host frames from every node on both pairs (group, unicast to another node and to an unknown address, 20 to 1,518 bytes, a quarter with VLAN). Every port of every node against the model, and the sequence numbers of each node count once per frame across both pairs. tshark checks the tags.
     - HSR node forwarding, sequence counter
   * - ``ring_own_sole``
     - 4
     - Unicasts to the node opposite and next door stop at their destination, and Syncs and frames that come round to their sender are removed there. ``OWN`` of each node equals the removals the model counted.
     - Originator removal, sole destination
   * - ``ring_link_break``
     - 4
     - One link of each ring is cut for the first part of the traffic and restored between frames. Every node still delivers every frame once.
     - Zero recovery time
   * - ``ring_bad_fcs_cut``
     - 4
     - One frame on each ring is cut short on a link after 300 and 400 bytes. Its cut-through copies downstream end with a bad FCS, the receiving port counts one ``RX_FCS_ERR``, and every node still delivers the good copy once.
     - Bad FCS after cut-through began, DR5
   * - ``ring_sync``
     - 4
     - One-step Syncs from node 0 (half with VLAN) go round both rings in both directions beside host traffic, with a different ``LINK_DELAY`` on every ring port. Each hop adds its residence time and link delay within 5 ns. tshark checks the PTP fields.
     - Transparent clock, Annex A
   * - ``ring_two_step``
     - 4
     - Node 0's host sends six two-step Syncs on pair 0 (half with VLAN, one with a large negative Follow_Up correction, one with a preciseOriginTimestamp at a whole second), each followed by its Follow_Up. Nodes 1 and 3 each send exactly one copy onwards, with the twoStep flag clear, the preciseOriginTimestamp as originTimestamp and a correctionField above the sum of both corrections and the ingress ``LINK_DELAY`` by less than 20 µs of residence. Node 2 passes one converted copy on. No Follow_Up leaves nodes 1 to 3, and their step converter counters stay zero. The run does not use the reference model.
     - Step converter smoke test
   * - ``ring_corrupt_short``
     - 1
     - A 64-byte and a 600-byte copy with a bad FCS and a source nobody owns enter port 0 twice, as after a trip round the ring. The second pass is never forwarded, the long one's first pass leaves with a bad FCS, and the good copies then reach port 0 and the host once.
     - Ring review case
   * - ``ring_corrupt_header``
     - 1
     - A copy whose sequence number took a bit error (it now names the next frame) and a copy with a corrupt destination. The good copies pass, and the real frame with the hit number is deferred until its own good end and then sent.
     - DR5
   * - ``lsdu_cut_through``
     - 1
     - 48 tagged frames of 60 to 460 bytes (half with VLAN, group, other unicast or for the node) enter port 0 in each of four phases: HSR node mode with and without cut-through, HSR-SAN RedBox mode and QuadBox mode. Two in three have an LSDU size 1 to 20 too large or too small and a good FCS. With cut-through on, each such frame that has a ring destination must leave every ring port it goes to once, with its bytes and the complement of its correct FCS. None leaves without cut-through, none reaches the host or port 4, ``ERRORED`` of port 0 counts each, and ``TX_ERRORED`` of each egress port counts its complemented copies. The good copy of each bad frame then enters port 1 and must reach every destination once. Everything else against the model.
     - HSR tag, GMII receive
   * - ``ring_seq_wrap``
     - 1
     - Another node's sequence numbers pass from 0xFFFF to 0 with copies on both ports of both pairs, while host frames alternate between the pairs.
     - Sequence-number wrap
   * - ``ring_host_backpressure``
     - 1
     - The host takes 3 % of beats while copies of 60 frames arrive on both ring ports, a quarter at once. Each frame reaches the host exactly once.
     - DR2
   * - ``ring_queue_credit``
     - 1
     - With ``RING_LIMIT`` = 4 and the host stalled, 12 frames from port 0 are all forwarded to port 1, the host takes 4 (or 5, counting the one it is sending) and ``DROP_CREDIT`` counts the rest. The second copies on port 1 then reach the host for exactly the refused frames and nothing goes back to port 0.
     - Queue credits, DR2
   * - ``ring_buffer_exhaust``
     - 1
     - With the host stalled, 45 frames of 1,500 bytes on each ring port fill the buffer. For each port, frames forwarded whole plus ``DROP_NOCELL`` plus ``TRUNCATED`` equal frames sent, and at least one frame is lost. The host then gets exactly the frames forwarded whole, and a second round passes the model check.
     - Admission
   * - ``ring_line_rate``
     - 1
     - 100 minimum-size frames at line rate into each GMII port (host only on pair 0, forwarded both ways on pair 1, dropped by the disabled interlinks) while the host sends to pair 0 as fast as it is let. All outputs against the model.
     - Line rate on seven ports
   * - ``latency_idle_quick``, ``latency_idle``
     - 1
     - Tagged frames of every size from 64 to 1,522 bytes with FCS (every 97th size in the quick run) from port 0 to port 1, the same with VLAN from port 2 to port 3, and one-step Syncs with and without VLAN. Every cut-through copy must leave under 1 µs from SFD to SFD.
     - Cut-through latency
   * - ``latency_load_quick``, ``latency_load``
     - 1
     - The host keeps port 1 busy with 1,518-byte frames while ring frames from port 0 cross it, each sent after the one before it has left and at a random phase to the local frames. Each must leave within 1 µs plus the 12,384 ns of one maximum-size local frame with tag, preamble and gap.
     - Latency under load
   * - ``latency_quadbox_idle``, ``latency_quadbox_load``
     - 1
     - One QuadBox with a PHY model on each port (``dv/tb/tests/latency_quadbox_tests.svh``). Idle: tagged unicasts to a node elsewhere of every seventh size from 64 to 1,522 bytes with FCS, each size into a port of ring 1 and with VLAN into a port of ring 2, then 40 one-step Syncs into each ring port in turn, one frame at a time. Every copy, to the other port of the ring and to both ports of the other ring, must leave unchanged (but for a Sync's correctionField) under 1 µs from SFD to SFD. Load: the host floods both pairs with 1,518-byte frames while 100 ring frames of 60 to 1,518 bytes enter random ring ports, each after the one before has left, and each copy must leave within 1 µs plus the 12,384 ns of one maximum-size local frame.
     - Cut-through latency in QuadBox mode
   * - ``tc_sync_bad_fcs``
     - 1
     - Three long Syncs with a bad FCS among nine good ones. The bad ones leave with a bad FCS, the good ones within 5 ns.
     - Transparent clock, bad FCS
   * - ``tc_sync_check``, ``tc_accuracy``
     - 1
     - 300 (10,000) one-step Syncs both ways between ports 0 and 1, a third with VLAN, with the receive and transmit clocks of the two ports at +100 and -100 ppm, link delays of 50.5 and 16.25 ns, and bursts of 1,518-byte host frames that Syncs must wait behind. Then 8 (40) two-step Syncs whose Follow_Ups come up to 100 µs (1 ms) later, with the core clock 37.3 ppm fast and ``FREQ_ADJ`` correcting it, so that a coarse rate of the residence counter would show over the hold. Every Sync is checked, and the run fails unless all of them are.
     - Transparent clock accuracy
   * - ``tc_quadbox_check``, ``tc_accuracy_quadbox``
     - 1
     - The switch is a QuadBox with a PHY model on each ring port, the receive and transmit clocks of every ring port at +100 or -100 ppm and a different ``LINK_DELAY`` on each. 200 (2,000) one-step Syncs, a third with VLAN, enter random ring ports behind bursts of 1,518-byte host frames to both pairs. Then 8 (40) two-step Syncs enter the four ring ports in turn, with Follow_Ups up to 100 µs (1 ms) later and the core clock 37.3 ppm fast with ``FREQ_ADJ`` correcting it. Every Sync leaves the other port of its ring and both ports of the other ring, and the correctionField of every copy is held to the model's residence time within ±5 ns. The run fails unless every Sync crossed into the other ring with its correctionField checked.
     - Transparent clock across a QuadBox

Measurements
~~~~~~~~~~~~

``make latency`` and ``make tc-accuracy`` run the tests of ``dv/tests/cases/top_measure.txt``. ``make oc-accuracy`` and ``make failover`` run ``oc_accuracy`` and ``oc_failover`` from the same list, which print ``MEASURE`` lines and are described under *Ordinary clock tests*. Each prints ``WORST`` lines: the worst SFD-to-SFD latency per frame type (``data``, ``data_vlan``, ``sync``, ``sync_vlan``, and for a QuadBox ``same_ring``, ``other_ring``, ``sync_same_ring``, ``sync_other_ring``) with its frame size and count, and the worst correctionField error over all Syncs. A run fails when a figure misses its target or when fewer frames or Syncs were measured than were sent.

.. list-table::
   :header-rows: 1

   * - Run
     - Target
     - Result
   * - ``latency_idle``
     - under 1 µs for every size, with and without VLAN
     - worst 520 ns (``data``) and 552 ns (``data_vlan``), 1,459 sizes each, 600 ns (``sync``) and 592 ns (``sync_vlan``), 200 Syncs each
   * - ``latency_load``
     - under 1 µs plus one maximum-size local frame (13,384 ns)
     - worst 13,112 ns (``data``) and 12,968 ns (``data_vlan``) over 100 ring frames each
   * - ``latency_quadbox_idle``
     - under 1 µs for every copy of a QuadBox
     - worst 536 ns into the other ring (``other_ring``, 836 copies) and 536 ns into the same ring (``same_ring``, 418 copies), 592 ns for one-step Syncs into either ring (80 and 40 copies)
   * - ``latency_quadbox_load``
     - under 1 µs plus one maximum-size local frame (13,384 ns)
     - worst 13,144 ns into the other ring (200 copies) and 13,104 ns into the same ring (100 copies)
   * - ``tc_accuracy``
     - within ±5 ns over 10,000 one-step Syncs and 40 two-step Syncs held up to 1 ms, at ±100 ppm
     - worst 2.569 ns over 10,040 Syncs (2.455 ns over 6,694 without VLAN, 2.569 ns over 3,346 with), 2.569 ns over the 40 two-step Syncs held up to 1 ms
   * - ``tc_accuracy_quadbox``
     - within ±5 ns over 2,000 one-step Syncs and 40 two-step Syncs crossing a QuadBox, at ±100 ppm
     - worst 2.573 ns over the 4,080 copies into the other ring (every one of the 2,040 Syncs, both ports) and the 2,040 copies into the same ring

Every run passed. The figures come from one run of each at seed 1 in the simulator, on this tree's RTL with the 10 Gb/s interlink. ``make latency`` (its six tests, the 10 Gb/s forms among them) and ``make tc-accuracy`` (its three tests) ran on three job slots each, one after the other, and ``make oc-accuracy`` and ``make failover`` ran side by side, while layout and other simulations kept the machine loaded past its eight cores. Wall times were 102 s (``latency_idle``), 66 s (``latency_load``), 42 s and 49 s (the QuadBox latency runs), 133 s (``tc_accuracy``), 59 s (``tc_accuracy_quadbox``), 308 s (``oc_accuracy``) and 78 s (``oc_failover``). The latency and transparent-clock runs on the tree before the last forwarding fix, on the branch of the PTP tests, had given the same figures to the last digit. The figures of release 1.0 differ by up to 88 ps and 88 ns, because the buffer's 128-bit rows changed the slot timing.

In the run before the proxy node table moved into RAM, the one-step Syncs through a QuadBox took 568 ns, 40 ns less than now. The cause was not looked into, and the figure stays well inside its target.

Assumptions
~~~~~~~~~~~

The specification leaves these points open to the model and the tests above:

- A cut-through copy of an errored frame of 200 bytes or more has surely started before the error is known and must leave with a bad FCS. A shorter one may also be dropped.
- PTP frames from the host are sent as they are. Only forwarded event messages get a new correctionField.
- The sequence counter has no specified start, so the model takes it from the first redundant host frame and checks every number after it.
- A frame that a stalled host is already being offered may sit outside the queue limit, so ``ring_queue_credit`` accepts one frame more than ``RING_LIMIT``.

QuadBox tests
-------------

These tests live in ``dv/tb/tests/quadbox_tests.svh``. Their networks are cabled by ``qb_cable`` at time zero, so the harness keeps its default cabling for every other test. In the network of one QuadBox (``NUM_NODES=7``), ring 1 runs through pair 0 of node 0 and pair 0 of nodes 1 to 3, and ring 2 through pair 1 of node 0 and pair 0 of nodes 4 to 6. In the network of two QuadBoxes (``NUM_NODES=6``), nodes 0 and 1 are both boxes, ring 1 runs 0, 2, 1, 3 and ring 2 runs 0, 4, 1, 5. Every test checks every port of every node against the model, and counts each host frame at every host itself: a frame must reach each host it is meant for exactly once and no other host. tshark checks the HSR tag fields on every transmit pcap, the box ports included, so a copy into the other ring is seen with its original path identifier and sequence number. ``quadbox_return``, ``quadbox_park`` and ``quadbox_host_both`` run one box with a PHY model on each port, check each port's frames directly without the model, and live in ``dv/tb/tests/quadbox_return_tests.svh``.

.. list-table::
   :header-rows: 1

   * - Test
     - Nodes
     - What it checks
     - Source
   * - ``quadbox_ring``
     - 7
     - Random group, unicast and foreign frames from every host at moderate load, the box's own host on a random pair (its frames go into both rings), and one frame for the box from every node. No tagged frame leaves a ring port twice. ``OWN``, ``UNIQUE`` and ``DUPLICATE`` of the box's ring ports lie within the model's bounds.
     - QuadBox forwarding, own and sole destination
   * - ``quadbox_r3``
     - 7
     - Node 1 sends a 1,500-byte group frame three times, and each time its copy into port 1 of the box is cut after 200, 700 or 1,300 bytes. The good copy that comes round to port 0 leaves ports 2 and 3 of the box exactly once, only after its own good end, and reaches every host of ring 2 once. Port 1 counts three ``RX_FCS_ERR``.
     - R3
   * - ``quadbox_r4``
     - 6
     - Traffic between the rings in both directions through two boxes, whose own hosts send on both pairs. Both directions of the link from node 0 to node 2 in ring 1 are then cut during traffic and mended after a drain. Every host gets every frame once, node 2 behind the break included, since each box sends its host frames into both rings.
     - R4, zero recovery time across two boxes
   * - ``quadbox_sync``
     - 7
     - Node 1's host sends 16 one-step Syncs on ring 1 (a third with VLAN) beside data, then six two-step Syncs with their Follow_Ups. Every cable is 25 ns long and ``LINK_DELAY`` of every ring port says so. Each hop, the box among them, adds its residence time and link delay within 5 ns. The box converts each two-step Sync it takes from node 1 and sends the one-step copies into ring 2 only after the Follow_Up. Both ring ports of nodes 4 to 6 take every Sync in.
     - Transparent clock across the box
   * - ``quadbox_commit``
     - 7
     - The box is committed to HSR node mode on all its ports during traffic, and back to QuadBox mode. Ring copies at the box of frames that meet a commit are optional (section Reference model, Configuration changes), and the box's host may take such a frame up to three times, once in each epoch of domain 0 and once in domain 1, since an entry of another domain or an earlier epoch never discards a frame. The box's own host frames must leave both ports of their pair, and their copies into the other ring are optional only while port A of their pair or the egress port may still hold either set (section Reference model, Configuration changes). The log gives the time by which each ring port may take each set and the number of host frames left open. Every frame sent by a node other than the box reaches every other host of its own ring, the box aside, exactly once.
     - Commit of QuadBox membership
   * - ``quadbox_gm``
     - 7
     - The network of one QuadBox with the link from node 2 to node 3 of ring 1 replaced by a grandmaster model (priority1 50), which sends a Sync every 10 µs and an Announce every 20 µs into both ends. The box has priority1 90 and ``BMC_PORTS`` on its four ring ports, every other node is slave-only on its ring ports, every servo follows its best-master unit, and the seven core clocks run between -25 and +20 ppm. The receipt timeout is 30 ticks and the holdoff 15, half those of the other best-master tests, to keep the run of seven switches short. Once every servo has acquired, 6 more Syncs go out and the grandmaster stops. The box must send nothing of its own before, claim master no earlier than the timeout and holdoff less two sweeps after the last Announce, and then have all four ring ports MASTER. Its Syncs and Announces must leave ports 0 and 1 with portNumber 1 and ports 2 and 3 with portNumber 2, each HSR-tagged with the port's path, byte for byte and with gapless sequenceIds, and tshark reads the PTP fields and tags. Over 22 intervals after the failure every slave of both rings must name the box as grandmaster, use at least one of its Syncs per interval once the claim can have been qualified, and stay within 1 µs of the box's PTP time (snapshots taken together). No node's time moves back, every node steps once, and no port changes state twice within the holdoff.
     - QuadBox grandmaster
   * - ``quadbox_return``
     - 1
     - A 1,400-byte group frame on port 0 and the same frame back round ring 2 on port 3, 3 µs later while the first copy is still being received. With a good first copy, ports 1 to 3 get the first copy by cut-through, port 0 gets nothing and the host gets the frame once. With a first copy whose FCS is bad, ports 1 to 3 get its cut-through copy with a bad FCS, ports 0 to 2 then get the good second copy whole, port 3 gets no good copy, and ``ERRORED`` of port 0 counts one. A one-step Sync, an Announce and a two-step Sync with its Follow_Up on port 0 leave ports 1 to 3, and the copy that left port 2, sent back into port 3, leaves no port. No ``DROP_CREDIT``.
     - QuadBox ingress mark, DR5, R3
   * - ``quadbox_park``
     - 1
     - Eight trials, the long copy on each ring port in turn, good or with a bad FCS. A 1,500-byte tagged frame starts on one ring port, and a 200-byte frame with the same key starts on each of the three others 0.6 to 0.9 µs apart and ends before the long one, so that three decisions wait for the long copy's end at once. With a good long copy the other three ports get it by cut-through and its own port gets nothing. With a bad one the other three get only its cut-through copy with a bad FCS, and its own port gets exactly one short copy. The host gets the short frame once in every trial. No ``DROP_CREDIT``.
     - Waiting decisions, the forwarding design note, section Credits, grants and copies
   * - ``quadbox_host_both``
     - 1
     - A host frame for either pair leaves all four ring ports with one sequence number and the path identifier of each port. With port 3 out of service it leaves ports 0 to 2. With pair 1 committed back to HSR node mode, a frame for pair 0 stays in ring 1 and one for pair 1 leaves ports 2 and 3 alone, each frame with the next number.
     - QuadBox host frames

Ordinary clock tests
--------------------

These tests check the servo, the best-master unit and the PTP generator through the ports and registers alone. They live in ``dv/tb/tests/clock_tests.svh``, ``dv/tb/tests/bmc_tests.svh``, ``dv/tb/tests/bmc_id_tests.svh`` and ``dv/tb/tests/gm_tests.svh``. The clock network is modelled in ``rsp_model_clock.svh`` of the reference model: grandmaster models with a true time, transparent-clock hops with their own noise, Announce frames, the frames the generator must send, and the port states that the best-master rules give for a set of heard Announces.

Ring of transparent clocks
~~~~~~~~~~~~~~~~~~~~~~~~~~

One switch sits in a ring with eight testbench transparent clocks. The ring runs from port 1 of the switch through hops 0 to 7 back to port 0. A grandmaster between hops 3 and 4 therefore reaches each ring port of the switch through four hops, and a Sync it sends reaches the switch in both directions. The switch forwards each copy on to the other ring port, as a ring node must.

- The grandmaster's true time is the simulation time plus an epoch of 1,000.3 s. It sends a one-step Sync at a whole nanosecond, so the originTimestamp is exact, and tags it as an HSR node does.
- Each hop holds the Sync for a residence drawn evenly from 2 to 3 µs, and every link takes 100 ns. ``LINK_DELAY`` of both ring ports is 100 ns.
- Each hop adds its residence and its ingress link delay to the correctionField with an error drawn from its own Gaussian generator (20 ns standard deviation, xorshift64* and Box-Muller). The generators are seeded from the test seed and the hop number, so every run of a seed sees the same noise, whatever else draws random numbers.
- The PHY models of ports 0 and 1 run at the nominal rate, so the edge at which the switch samples the SFD is known when the frame is queued. The correctionField is computed for that edge, and the test fails when a Sync lands on another edge.
- The core clock of the switch runs 20 ppm fast, so the servo must find the rate.

The offset is read once per Sync interval, 24 µs after the grandmaster sent the Sync, after the servo has used it. A ``TIME_SNAP`` write samples the PTP time of the first cycle of its access phase, and the offset is that time minus the grandmaster's true time at the same instant. No signal inside the switch is read.

Scaling and servo settings
~~~~~~~~~~~~~~~~~~~~~~~~~~

We scale the Sync interval from 1 s down to 25 µs (10,000 core cycles). The servo settings for that interval are:

.. list-table::
   :header-rows: 1

   * - Register
     - Value
     - Reason
   * - ``SERVO_KP``
     - 128
     - half the phase error is slewed at each Sync
   * - ``SERVO_KI``, ``KI_SHIFT``
     - 42,950 and 6
     - KI x 2^SHIFT = 2^40 / (16 x 25,000 ns), so each Sync corrects a sixteenth of the rate error it shows, and both poles of the loop lie at 0.75
   * - ``SERVO_WINDOW``
     - 3,200 cycles (8 µs)
     - above the largest skew of the two copies (four hops of 2 to 3 µs each way)
   * - ``SLEW_RATE``
     - 0x1000
     - a slew of 100 ns ends within 1.6 µs, well inside the interval

Prediction
~~~~~~~~~~

``dv/tests/oc_predict.py``, which ``make oc-accuracy`` runs first, applies the servo rules of the servo note (integer phase and rate terms, the window delay of a lone sample) on the same noise model for 200 runs of 1,000 Syncs. It predicts a standard deviation of 17.9 ns with both directions and 24.7 ns with one, a ratio of 0.725, and a ratio between 0.677 and 0.772 in 90 % of runs (0.5 % of runs above 0.8). With a perfect average of two independent paths the ratio would be 0.707. The lone samples wait out the window before they are used, which moves it up a little.

Tests
~~~~~

The best-master tests count in ticks of 1 µs, with a qualification window of 100 ticks, a receipt timeout of 60, a holdoff of 30, a sweep every 5 ticks and buckets of 8 tokens refilled every 2 ticks. Generators send a Sync every 10 µs and an Announce every 20 µs, and the grandmaster models keep the same pace.

.. list-table::
   :header-rows: 1

   * - Test
     - Nodes
     - What it checks
     - Source
   * - ``oc_sync_pairs``
     - 1
     - The ring above with 30 Syncs to settle and 15 measured, then the path to port 0 broken and the same again. With both directions ``SERVO_PAIRS`` grows by one per Sync, and with one direction it does not grow while ``SERVO_SAMPLES`` grows by one per Sync. The time is stepped once, never moves back, and stays within 1 µs. Every Sync arrives on its predicted edge and is forwarded to the other ring port.
     - DR6
   * - ``oc_accuracy``
     - 1
     - The same run with 80 Syncs to settle and 1,000 measured in each case. The standard deviation of the offset with both directions must be at most 0.8 times that with one direction.
     - Ordinary clock accuracy
   * - ``oc_failover_quick``, ``oc_failover``
     - 1
     - Two grandmasters in the ring, the primary (priority1 100) between hops 3 and 4 and the backup (priority1 110) between hops 2 and 3, each sending a Sync every 25 µs and an Announce every 50 µs. The backup's true time runs 150 ns ahead. The best-master unit runs with 1 µs ticks, a qualification window of 200 ticks, a receipt timeout of 150 and a holdoff of 50, and the servo follows it (``FROM_BMC``). After 10 (100) settled Syncs the primary stops. Over 24 (100) Syncs from then on the offset against the primary's true time must stay below 1 µs, the PTP time must rise at every snapshot (and the bound checker of the time base runs throughout), the unit must name the backup with both ring ports SLAVE after exactly one change of grandmaster, and the time must have been stepped once.
     - Ordinary clock accuracy, failover
   * - ``bmc_storm``
     - 1
     - A grandmaster on both ports of pair 0 is taken as the slave side. It stops, and eight backup masters send Announces in random order back to back on all four ring ports for 200 µs, then each one every 20 µs. No port may change state twice within the holdoff (``BMC_STATE`` read every 500 ns), the buckets must drop part of the storm, every Announce that came in must leave the other ring port, no drop counter may move, and the best backup must end as the grandmaster with both ports of pair 0 SLAVE.
     - Backup-master Announce storm (corner case of the requirements)
   * - ``bmc_storm_live_gm``
     - 1
     - The unit runs on all six ports in ticks of 100 ns, with a receipt timeout of 6 µs, a holdoff of 2 µs and buckets of 2 tokens refilled every 2 µs. A better master (priority1 5) sends an Announce every 2.5 µs on both ports of pair 0, which must become SLAVE with no Announce dropped. For 60 µs four worse senders (priority1 50 to 149, a new identity from a pool of 32 on every Announce) add one Announce every 6 µs each on the same ports, a third above the refill rate, while the better master goes on. At every read of ``BMC_STATE`` (every 500 ns) pair 0 must be SLAVE, the other ports PASSIVE, and ``BMC_GM`` must name the better master. ``BMC_RATE_DROPS`` must move, ``BMC_TAKEN`` must grow by at least the better master's Announces, and with the better master alone again nothing more may be dropped.
     - Best master design note, section Foreign masters; backup-master Announce storm
   * - ``bmc_bucket_resize``
     - 1
     - The unit runs on all six ports in ticks of 100 ns with buckets of 8 tokens refilled every tick, while four senders put an Announce every 2 µs on each ring port, and nothing may be dropped. After 5 µs ``BMC_BUCKET`` falls to 1 token while those Announces go on, and no bound assertion of the design may fail. With one token every 20 µs and 50 µs of quiet, a burst of 6 Announces on port 0 within 6 µs must then have 4 or 5 dropped, where a bucket of 8 would drop none.
     - Registers (a write to a setting applies from the next cycle), Best master design note
   * - ``bmc_bucket_rate``
     - 1
     - Five runs of the unit, each restarted with a bucket of 8 tokens: ticks of 1 µs with ``TICKS`` 1, 4 and 0, ticks of 100 ns with ``TICKS`` 20, and ticks of one cycle with the reset value 2,500. Two better senders enter port 0's table first, which must take both and drop neither. Then 400 Announces, each from a sender not heard before, arrive back to back on port 0, so each needs a token. ``BMC_RATE_DROPS`` must grow by the 400 less the 8 tokens less the refills between the first and the last SFD at one token every max(``TICKS``, 1) ticks, within one token for the phase of the refill.
     - Registers (``BMC_BUCKET``), Best master design note, section Rate limit
   * - ``bmc_reenable``
     - 1
     - The unit runs on all six ports in ticks of 100 ns with a holdoff of 2 µs and hears no Announce. ``ENABLE`` is cleared and set again four times, 1 µs apart. After each restart every port must read LISTENING once the next sweep has passed, and no bound assertion of the design may fail.
     - Best master design note, section Port states
   * - ``bmc_gm_id_commit``
     - 1
     - One node with no Announce heard becomes grandmaster on all six ports with a zero clock identity pair, so the EUI-64 of port 0's node address is in use, and ``BMC_GM_CHANGES`` must read 1. Commits of that identity and of zero must leave the count as it was, a commit of identity A must add exactly one and a second commit of A nothing, and a commit of zero while A is in use must add one. Each commit lands at a random point of the sweep period. After every commit ``BMC_GM`` must read the identity in use. While the node is grandmaster, every Sync and Announce that leaves a port from 3 µs after a change must carry the new identity as sourcePortIdentity and, in an Announce, as grandmasterIdentity, byte for byte, with at least four Syncs and two Announces per port in 60 µs and tshark reading the PTP fields. A grandmaster model (priority1 50) on pair 0 then makes both ports of pair 0 SLAVE, which must add one, and a commit of identity B while slave must add nothing. With ``SLAVE_ONLY`` set the model stops, and every port must turn LISTENING 59 to 72 µs after its last Announce, with ``BMC_GM`` reading zero and one change counted. The model returns, and both ports of pair 0 must be SLAVE again 28 to 42 µs after LISTENING was read, with one more change counted. With ``SLAVE_ONLY`` clear the model stops again, and the node must claim with B 89 to 102 µs after its last Announce, adding exactly one and putting B on the wire. ``BMC_STATE``, ``BMC_GM`` and the count are read every 500 ns after each loss and return, and every read must give either the states, identity and count of the decision the ports hold or those of the next one. Until the ports follow, the lost grandmaster therefore stays in ``BMC_GM`` and the count does not move. The expected values come from the rule of the register description and the reference model (``rsp_model_bmc::in_use``). The first form of the test expected ``BMC_GM`` to fall to zero, counted once, as soon as the lost grandmaster's entry timed out while the ports were still SLAVE in their holdoff, and it failed there. That expectation was found at odds with the port-state rules of the Best-master design note, and the rule in the register description was corrected to follow them.
     - Best-master registers, Clock identity
   * - ``bmc_ring``
     - 4
     - Pair 1 is a ring of four, and on pair 0 a grandmaster model (priority1 50) stands between node 3 and node 0. Every node must take both ports of pair 0 as slaves and the others as passive. The grandmaster stops. No node may claim master before the receipt timeout and the holdoff, less two sweeps, have passed since its last Announce. Node 2 (priority1 90, the best node) must become grandmaster, MASTER on all six ports, and the other nodes must take the states the model gives for node 2's Announces. Over 150 µs every Sync and Announce of node 2 must leave each of its six ports byte for byte as the generator description gives it (HSR-tagged on both ring ports of both pairs, untagged and padded on the interlinks, portNumber 1 to 4 by group), with consecutive sequenceIds that are the same on every port. tshark checks the message type, sequenceId, sourcePortIdentity, priority1 and the HSR tag of every one. No port changes state twice within the holdoff.
     - DR7
   * - ``gen_flood``
     - 1
     - A node with no Announce heard becomes grandmaster on all six ports, and its host then sends 40 frames of 1,518 bytes to both pairs as fast as it is let. Every Sync and Announce must still leave every port with the same consecutive sequenceIds, ``GEN_LATE`` must stay zero, every host frame must leave, and a Sync on a ring port may leave at most one maximum-size local frame (12,384 ns) plus 1 µs after its copy on the idle interlink of its pair. tshark checks the PTP fields and tags.
     - DR8
   * - ``gen_two_step_smoke``
     - 1
     - A node with no Announce heard becomes grandmaster on all six ports, with pair 0 an HSR-SAN RedBox and pair 1 an HSR-PRP RedBox. It sends one-step Syncs for 60 µs and two-step Syncs for 120 µs after ``GEN_CTRL.TWO_STEP`` is set. On every port each Sync and Follow_Up must match the generator description in the port's format byte for byte, a two-step Sync must be followed by its Follow_Up before the next Sync, the Follow_Up must carry the next HSR sequence number on a ring port, and origin plus the corrections must lie within -2.25 ns to +1.25 ns of the PTP time of the Sync's SFD, which the test takes from the time since core reset. ``GEN_FOLLOW_UP_SENT`` must follow ``GEN_SYNC_SENT`` and ``GEN_LATE`` must stay zero.
     - DR7, two-step generation
   * - ``gen_two_step_slave``
     - 4
     - Both pairs cabled as a ring of four with peer delay on every ring port. Node 0 (priority1 90) has its PTP time set to 1,000 s and sends two-step Syncs, and the servos of the other nodes follow the best-master unit. Each other node must have two slave ports, step once, lose no Follow_Up, combine pairs and hold its PTP time within 10 ns of node 0's at four snapshots.
     - two-step master, slave servo
   * - ``oc_first_pair``
     - 1
     - A grandmaster model sends 12 Syncs into both ring ports at once, so both copies of the first Sync reach the servo within one line clock of each other. The PTP time must be stepped once, never move back, and stay within 1 µs.
     - Servo, first acquisition
   * - ``bmc_redbox_gm``, ``bmc_redbox_gm_prp``
     - 4
     - Pair 0 of nodes 0 to 2 is a ring whose link from node 2 to node 0 is a grandmaster model (priority1 50). It sends a one-step Sync every 10 µs and an Announce every 20 µs, with a correctionField that makes the true time at the sampled SFD edge exact. Node 1 is the RedBox (HSR-SAN, or HSR-PRP on LAN A of network 5) with ``BMC_PORTS`` on its ring ports and interlink and priority1 90. Node 3 stands behind the interlink with pair 0 in PRP node mode and only port A cabled. Nodes 0, 2 and 3 are slave-only. Every servo follows its best-master unit, and the four core clocks run at +20, -15, +8 and -25 ppm. Once every servo has acquired, 35 more Syncs go out and the grandmaster stops. The RedBox must claim master no earlier than the timeout and holdoff, less two sweeps, after the last Announce and send nothing of its own before. Then every node must take the states the model gives for the RedBox's Announces, naming it as grandmaster, and every slave must use at least one RedBox Sync per interval. The RedBox's Syncs and Announces must leave both ring ports tagged with the pair's portNumber and the interlink untagged with the interlink's portNumber, byte for byte, with gapless sequenceIds and tshark reading the PTP fields and tags. Over the whole run the offset of each slave against the stopped grandmaster's true time stays below 1 µs, its time never moves back, and every node has stepped once. No port changes state twice within the holdoff.
     - DR7
   * - ``gen_two_step``
     - 4
     - Pair 0 of four nodes is a ring, and pair 1 of nodes 0 and 1 a PRP pair with both LANs cabled. Node 0 is master on its ring and LAN ports, node 1 a slave on its LAN ports and nodes 2 and 3 on the ring, all slave-only with their servos following the best-master unit. After 20 measured one-step Syncs ``GEN_CTRL.TWO_STEP`` is set. Every two-step Sync must leave each of node 0's four ports followed by its Follow_Up before the next Sync, byte for byte as the generator description gives them (tagged on the ring, unchanged on the LANs, preciseOriginTimestamp equal to the Sync's originTimestamp, zero correctionField in the Follow_Up). Nodes 1 and 3 convert the Syncs into the ring, and the model checks every port of nodes 1 to 3, with the exact correctionField of every converted copy and the step converter counters of every node. Each slave's offset against node 0 must stay within 20 ns in both modes, with one step and no Follow_Up lost in its servo. tshark reads messageType, twoStep, controlField and the preciseOriginTimestamp.
     - Two-step generation
   * - ``servo_bad_origin``
     - 1
     - A grandmaster model's first Sync reaches both ring ports with originTimestamp nanoseconds of 1,000,000,007, and its second is two-step on port 0 with a Follow_Up whose preciseOriginTimestamp nanoseconds are 0xFFFFFF00. After each, ``SERVO_BAD_ORIGIN`` reads 2 and then 3, ``SERVO_SAMPLES`` and ``SERVO_STEPS`` read 0 and the time is not acquired. The next good Sync steps the time, and over 8 more Syncs the time steps once, never moves back and stays within 1 µs of the grandmaster.
     - Servo, refused origin
   * - ``servo_time_set``
     - 1
     - The servo follows a grandmaster model on both ring ports. One Sync carries an origin 10 µs early, which starts a long slew, and the next reaches port 0 alone and is held for its partner. 2 µs later, with the slew still running, software writes ``TIME_SET``, and no Sync follows. The PTP time right after the set lies within 200 ns above the value written, ``TIME_STATUS`` shows no slew, and over five snapshots up to 120 µs later the PTP time keeps its distance to the residence counter within ±1 ns, so no slew or held sample from before the set moves it. Then, with ``SERVO_WINDOW`` 0, a Sync on the old time scale (a slew of seconds) comes in 80 times, and each time the set lands 0 to 79 core cycles after the Sync ended on the wire, so that over the sweep the set meets the sample at every stage of the servo. After every set the PTP time keeps its distance to the residence counter within ±1 ns over 20 µs and no slew is running.
     - Servo, time set
   * - ``servo_regs``
     - 1
     - A grandmaster model sends one Sync every 25 µs into a switch whose core clock runs at the nominal rate, and the test moves the origin of single Syncs to make offsets that it knows to within 4 ns from a snapshot taken 3 µs before. Each setting is changed in turn, and the loop rules of the servo note in the reference model (``rsp_model_servo``) predict the slew (the PTP time against the residence counter over the Sync), ``SERVO_OFFSET``, ``SERVO_FREQ`` and ``SERVO_LARGE`` at both ends of that range. The settings are ``STEP`` clear (an out-of-range first Sync is slewed, not stepped, and counted as large) and then set (the next Sync steps to within 4 ns), ``SERVO_KP`` 64, 512 and 256 with offsets of 4,000, -1,000 and 1,000 ns, ``SERVO_KI`` 5,000 and 3,000 with shifts 3 and 2 and no phase term, ``SERVO_FREQ_LIMIT`` 20,000,000 reached from both sides (exactly, and the residence counter then gains 20,000,000 x 2^-40 of the elapsed time within 0.01 ns, 0.728 ns over the 40 µs between two snapshots), ``SERVO_PHASE_LIMIT`` 500 ns (800 ns slewed whole either way with the rate left alone, 300 ns through the loop) and 1,000 ns (800 ns through the loop), ``SLEW_RATE`` 0xFFFF and 0x1000 (the slope of a running slew within 0.002 and 0.0001 ns per cycle), and ``SERVO_WINDOW`` 800 cycles (copies on both ring ports 1.2 µs apart are combined, 3.2 µs apart are used alone), 2,000 cycles (3.2 µs apart combined) and 0 (2 µs apart used alone). Port 1's copy carries 600 ns more correction, so a pair shows half of it and two lone copies show all of it.
     - Servo, Loop and Pairing; Registers, Servo registers
   * - ``ptp_clock_id``
     - 1
     - The four words at offsets 0x030 to 0x03C of every port, where revision 2.0 had the clock identity, answer reads and writes with ``PSLVERR`` and read zero. A write of the shadow pair leaves ``ACTIVE_CLOCK_ID`` at zero until ``CLOCK_COMMIT``. A peer on every port (one-step on even, two-step on odd ports, with requests of their own) and peer delay every 20 µs. The node starts with a zero identity, so every port uses the EUI-64 of port 0's node address, and then identity 00-11-22-33-44-55-66-77 and later 88-99-AA-BB-CC-DD-EE-F0 are committed, each once every port has sent its Pdelay_Req and before the answers come back. Every Pdelay_Req and Pdelay_Resp of every port carries the identity of its period with portNumber port + 1 (frames within 2 µs after a commit are not checked), no exchange is lost (``PD_RESP_MISSED`` stays at zero on every port), every peer request is answered and every link delay is valid at the end. With the second identity the node becomes grandmaster on all six ports, ``BMC_GM`` reads that identity, and its Syncs and Announces carry it as sourcePortIdentity and grandmasterIdentity, byte for byte. With ``ANY_GM`` set, three Syncs that carry the node's own identity leave ``SERVO_SAMPLES`` unchanged, and three of another clock add three.
     - Clock identity


.. list-table::
   :header-rows: 1

   * - Run
     - Target
     - Result
   * - ``oc_accuracy``, seed 1
     - std with both directions at most 0.8 x std with one
     - 17.90 ns with both directions, 23.94 ns with one, ratio 0.748 (1,000 Syncs each)
   * - ``oc_failover``, seed 1
     - offset below 1 µs, time never back
     - worst 48.4 ns over 101 Syncs before the failure, worst 183.6 ns and last 142.6 ns over 100 Syncs from the failure on (the backup leads by 150 ns), 201 snapshots all rising
   * - ``quadbox_gm``, seed 1
     - slaves of both rings within 1 µs of the box, time never back, one step per node
     - box master 51.3 µs after the last Announce, worst offset to the box 3.26 ns (ring 1) and 3.53 ns (ring 2), worst offset to the grandmaster before it stopped 3.20 ns, the generator frames on each ring port of the box checked byte for byte, time rising at every snapshot of every node

   * - ``bmc_redbox_gm``, seed 1
     - offset below 1 µs, time never back, one step per node
     - worst 4.67, 1.94 and 5.48 ns at nodes 0, 2 and 3 (5.48 ns behind the interlink), 20 RedBox Syncs used by each slave, one step per node. An earlier run failed because the RedBox stepped twice (see below).

We also ran the new servo and peer delay tests on a copy of the tree with the RTL from before the clock identity, second-responder and set-flush changes. ``servo_time_set`` failed there: at 6 of the 80 set cycles of its sweep (20 to 33 cycles after the Sync ended) a slew issued before the set still reached the time base and moved the PTP time by 1,251 ns in 20 µs. ``pdelay_two_responders`` failed on ``PD_MULTI_RESP`` and ``PD_RESP_MISSED``, which stayed at zero, and the per-port form of ``ptp_clock_id`` of that time, run on an intermediate RTL whose peer delay unit did not yet take the register, failed because every peer delay frame carried the identity of the node address. All three pass on the current RTL.

The first two figures come from one run each in the simulator on this tree, with the tests of ``make oc-accuracy`` and ``make failover`` run in the one test runner described under Measurements (``oc_accuracy`` took 551 s and ``oc_failover`` 126 s of wall time). The prediction of ``dv/tests/oc_predict.py`` in that run was 17.90 ns and 24.69 ns, a ratio of 0.725, and the measured ratio of 0.748 lies inside its 90 % range. The QuadBox and RedBox figures come from one run each of ``quadbox_gm`` and ``bmc_redbox_gm`` on the tree with the one clock identity of the ``CLOCK`` block (479 s and 447 s of wall time on a machine loaded about six times over). Both differ from the runs before (node 3 of ``bmc_redbox_gm`` reached 3.72 ns there). The identity commit of this tree no longer waits for a port commit, which shifts the stimulus of both tests in time, and no other cause was looked for. ``bmc_redbox_gm_prp`` was not run again. ``bmc_redbox_gm`` found that a servo steps twice when both copies of its first Sync arrive within a few cycles of each other, as they do at the RedBox, which sits as far from the grandmaster model on one side of the ring as on the other. By the step latency of the servo note, a sample formed before the time base has loaded the first step still finds the time not acquired. ``SERVO_STEPS`` reads 2 and the servo's bound checker (``a_step_unacquired``) fails, while the servo note allows one step only. ``oc_first_pair`` shows the same on one switch in about 30 s. ``gen_flood`` first failed here because the forwarding unit queued generator frames to a pair in the local class, behind the queued host frames. Forwarding now queues them in the generator class, and the test passes.

Assumptions
~~~~~~~~~~~

- A Sync sample whose grandmaster is not the one in use is dropped before pairing, so the Syncs of a second grandmaster never end the wait of a held sample.
- Whether ``SERVO_SAMPLES`` counts a combined pair as one sample or two is not stated. The tests check it only where no pair is formed.
- A sample whose partner does not come within ``SERVO_WINDOW`` is used alone when the window ends, as the servo note says, and is neither dropped nor counted apart. ``servo_regs`` checks this through ``SERVO_PAIRS``, ``SERVO_OFFSET`` and the two slews.
- The register table does not say whether a new ``SLEW_RATE`` applies to a slew already running, so ``servo_regs`` writes it before the Sync that starts the slew it measures.
- ``GEN_SYNC_SENT`` and ``GEN_ANNOUNCE_SENT`` are printed but not checked, because the register table does not say whether they count messages or frames per group.
- The offset is measured against the primary grandmaster's true time throughout the failover, so the 150 ns lead of the backup counts as offset.
- The ordinary clock section of the interface specification sends a pair's generator frames like host frames with ``TDEST`` of the pair, which in RedBox modes also go to the interlink. We follow the fix of DR7 instead, one frame per MASTER port in that port's format: ``bmc_redbox_gm`` requires the interlink group's frames on the interlink and none of the pair's. The specification should say so.
- The RedBox's time free-runs on its last rate for the timeout and holdoff before it claims, and so do the slaves until they take its Announces. With the rates found by the servos this drift is far below the bound, so the offset alone would not show a slave behind the interlink that never follows the RedBox. ``bmc_redbox_gm`` therefore also requires its best-master unit to name the RedBox and its servo to use RedBox Syncs. With the interlink left out of the RedBox's ``BMC_PORTS`` in a copy of the test, node 3 stayed LISTENING and used no Sync after the failure, while its offset drifted to 8.93 ns only.

Step converter tests
--------------------

These tests live in ``dv/tb/tests/step_tests.svh`` and ``dv/tb/tests/step_interlink_tests.svh``. Each checks every port against the reference model, the time order of every converted copy against its Follow_Up, and ``STEP_TIMEOUT``, ``STEP_ORPHAN`` and ``STEP_NOSLOT`` of every GMII port against the counts the model predicts. The grandmasters' correctionFields are large, of either sign, with their low 32 bits next to a carry, and the preciseOriginTimestamps sit on either side of a seconds rollover with seconds above 2^32.

.. list-table::
   :header-rows: 1

   * - Test
     - Nodes
     - What it checks
     - Source
   * - ``step_ring``
     - 4
     - Every node's host sends two-step Syncs and Follow_Ups on both pairs (a third with VLAN) beside host traffic, with ``PTP_TO_HOST`` set and a different ``LINK_DELAY`` on every ring port. Each neighbour converts them on its ring port, and they travel on one-step round both rings. The host of every node gets the two-step Syncs and Follow_Ups of its neighbours as received and the one-step copies from both directions.
     - Step converter, DR10
   * - ``step_both_copies``
     - 1
     - Both copies of 24 Syncs, one on each ring port of both pairs, each with its Follow_Up after 0.1 to 3 µs. Every copy is converted on its own port and forwarded to the other, and the host gets both copies and both Follow_Ups. Then a Follow_Up with nothing held on each ring port counts ``STEP_ORPHAN`` on that port alone.
     - DR6
   * - ``step_lost_follow_up``
     - 1
     - The requirements' corner case, 10 times on alternate pairs: a grandmaster's Sync arrives on port A (in some rounds up to 40 µs before the copy on B), its Follow_Up only on port B. The copy from B is converted and reaches port A and the host. The copy held on A reaches nobody and counts ``STEP_TIMEOUT`` after a ``HOLD_TIME`` of 6 ticks.
     - R6
   * - ``step_timeouts``
     - 1
     - ``HOLD_TIME`` reads 0x3D1 after reset and is set to 8 ticks. A Follow_Up after 2 ticks releases, one after 12 ticks finds its Sync expired and is an orphan. Follow_Ups with no Sync, the wrong sequenceId, the wrong domain and another grandmaster's identity are orphans and their Syncs expire. Five grandmasters at once on one port fill the four holds and the fifth counts ``STEP_NOSLOT``. With the core clock 37.3 ppm fast and ``FREQ_ADJ`` correcting it, and ``HOLD_TIME`` at 100 ticks, a Sync held 0.98 ms is converted within 5 ns, and at 90 ticks the same hold expires.
     - Step converter, DR12
   * - ``step_port_out``
     - 1
     - A Sync held while its egress port is taken out is released to the host alone. A Sync held while its own port is taken out gets no Follow_Up (the port receives none while out of service), reaches nobody and counts one ``STEP_TIMEOUT`` and no orphan. The commit that puts that port back stays pending until the hold time has passed. Checked directly, because the model keeps one configuration per run.
     - Step converter, special cases
   * - ``step_interlink``
     - 4
     - Both pairs are rings of four. Pair 0 of node 0 is an HSR-SAN RedBox and pair 1 of node 2 an HSR-PRP RedBox, each with a two-step master on its interlink that sends 10 Syncs (a third with VLAN), each followed by its Follow_Up after 0.5 to 23 µs, and on alternate rounds a data frame of its network between the two. ``PTP_TO_HOST`` is set. Each RedBox holds the Sync, converts it at the Follow_Up and sends it into its ring tagged with the number it takes at the release, so the data frame before it has the lower number. Every port of every node against the model, with the exact correctionField of every converted copy on the ring.
     - Step converter, R6
   * - ``step_interlink_lost``
     - 1
     - Pair 0 as an HSR-SAN and pair 1 as an HSR-PRP RedBox, ``HOLD_TIME`` 6 ticks. On each interlink a Sync loses its Follow_Up while a data frame of its network goes into the ring. The Sync reaches nobody, counts ``STEP_TIMEOUT`` at the interlink and takes no number, and the same Sync sent again with its Follow_Up converts, and so does the next one. A Follow_Up of an interlink Sync that arrives on a ring port counts ``STEP_ORPHAN`` there and releases nothing, and a Follow_Up after the hold time is an orphan of the interlink. Then, four times, a ring Sync arrives on port A first (up to 20 µs before its copy on B) and its Follow_Up only on B. The interlink gets the copy converted on B exactly once, and the copy held on A reaches nobody and counts ``STEP_TIMEOUT``. Every port against the model.
     - R6

Peer delay tests
----------------

These tests live in ``dv/tb/tests/pdelay_tests.svh``, and ``pdelay_miss_orders`` in ``dv/tb/tests/pdelay_miss_tests.svh``. Peer delay frames are checked on the wire by their own checks rather than by the board:

- Every Pdelay_Req and Pdelay_Resp a port sends is compared byte for byte with the layout of the interface specification (correctionField and HSR tag taken from the frame), requests are numbered from 0, and every tagged one has the port's path identifier, the right LSDU size and a sequence number no other frame of the node used.
- Every Pdelay_Req that reached an enabled port is answered once, with the request's sequenceId, domainNumber and sourcePortIdentity, and a correctionField that exceeds the request's by the turnaround between the two SFD edges within ±2.5 ns.
- A peer delay frame that a switch sends must come from its own address, so none is forwarded.
- ``PD_REQ_SENT``, ``PD_RESP_SENT``, ``PD_RESP_RCVD``, ``PD_TWO_STEP`` and ``PD_RESP_MISSED`` equal what crossed the wire, after the interval has been raised to 1 s so that the last exchange completes and none is left open.
- tshark reads messageType, sequenceId, portNumber, domainNumber, controlField, logMessageInterval, the twoStep flag and requestingPortIdentity of every peer delay frame sent.

.. list-table::
   :header-rows: 1

   * - Test
     - Nodes
     - What it checks
     - Source
   * - ``pdelay_peers``
     - 1
     - A peer on every GMII port, with cables of 3 to 300 ns, port clocks at ±100 ppm, one-step peers on even and two-step peers on odd ports, HSR tags on the ring ports and none on the interlinks, and requests of the peers' own. After 14 intervals of 20 µs every link delay is valid and the last sample and the filtered value are within ±2.5 ns (±3 ns for a two-step peer) of the cable, plus the filter's truncation. One-step Syncs then get the measured link delay of their ingress port, or ``LINK_DELAY`` where ``OVERRIDE`` is set. Clearing ``ENABLE`` makes every link delay invalid at once, in ``PD_VALID`` and ``PORT_STATUS``.
     - Peer delay
   * - ``pdelay_lost``
     - 1
     - With ``PD_LOST_LIMIT`` 3, port 0 loses five answers in a row and becomes invalid after the third, port 1 loses two and stays valid. Syncs from port 0 while it is invalid get ``LINK_DELAY``. Port 0 is valid again after the next answer, seeded with that sample. A receive reset of port 1 while its request waits costs exactly that exchange. ``PD_RESP_MISSED`` counts 5 and 3.
     - Peer delay, lost responses
   * - ``pdelay_rx_reset_late``
     - 1
     - Port 2 measures a one-step peer that answers 1 µs after each request every 20 µs, over a cable of 23.5 ns, with a filter shift of 0. For one exchange the peer's cable is 323.5 ns, and the port's receive reset is held for 8 receive cycles 4 µs after that request, once its response is in. At the next tick ``PD_RESP_MISSED`` must move by one, and ``PD_SAMPLE``, ``PD_DELAY`` and the valid flag must keep the sample of the exchange before. A later exchange at 323.5 ns without a reset must show in ``PD_SAMPLE``, and move no miss.
     - Peer delay, Link delay (receive reset during an exchange)
   * - ``pdelay_miss_orders``
     - 1
     - Port 2 measures a one-step peer every 20 µs over a cable of 23.5 ns, with ``PD_LOST_LIMIT`` 2 and a filter shift of 0. In five phases one exchange is missed for one or more causes in turn: (a) a sample refused at about 40 µs, a second responder's Pdelay_Resp and a receive reset, (b) a receive reset 1.5 µs after the request and a good answer at a cable of 323.5 ns 5 µs later, (c) a two-step answer whose Follow_Up puts the sample at about -40 µs, then a receive reset, (d) a refused sample and a receive reset in each of two exchanges in a row, (e) a refused sample alone. The test writes the answers that must give no sample, and the peer answers the rest. The counts are read after each refused sample, second response and receive reset of phases a, c, d and e, and in every phase after the closing tick and after the next good exchange. ``PD_RESP_MISSED`` must have moved by one for each missed exchange, from the refusal on, and the valid flag in ``PD_VALID`` and ``PORT_STATUS`` must stay set. In phase d the flag must fall with the second refused sample and not before, and the next good exchange must set it again. ``PD_MULTI_RESP`` moves by one in phase a and ``PD_TWO_STEP`` in phase c, and ``PD_SAMPLE`` and ``PD_DELAY`` stay within ±2.5 ns of 23.5 ns throughout.
     - Peer delay, Link delay (missed exchanges)
   * - ``pdelay_refused``
     - 1
     - Port 2 measures a one-step peer that answers 1 µs after each request every 20 µs, over a cable of 23.5 ns. With ``PD_LOST_LIMIT`` 2, one answer reports a turnaround 80 µs short, so its sample of about 40 µs is refused. ``PD_RESP_MISSED`` must have moved by one 3 µs after that request, and by one in all at the tick that ends the exchange, with the link delay still valid in ``PD_VALID`` and ``PORT_STATUS`` and neither ``PD_SAMPLE`` nor ``PD_DELAY`` touched. The next good exchange keeps it valid within ±2.5 ns of the cable.
     - Peer delay, Link delay (refused sample)
   * - ``pdelay_refused_reset``
     - 1
     - The exchange of ``pdelay_refused`` with the port's receive reset held for 8 receive cycles 4 µs after its request, once the refused sample has been counted. With ``PD_LOST_LIMIT`` 2 the exchange must count one miss and leave the link delay valid. With the reset value 3 the same exchange followed by two unanswered ones must leave it valid after the second miss and make it invalid at the tick that ends the third. Syncs from port 2 to port 3 must then gain ``LINK_DELAY`` (777 ns) beyond their residence time, within 5 ns, where Syncs sent while it was valid gained ``PD_DELAY``. The next good exchange makes it valid again.
     - Peer delay, Link delay and Lost exchanges
   * - ``pdelay_ring``
     - 4
     - Every ring port of the ring of four measures its link, with cables of 1 to 200 ns and transmit clocks at ±100 ppm. The link delay is compared with the mean time between the timestamp points of the two nodes taken from the PHY monitors. No peer delay frame is forwarded or reaches a host, ``UNIQUE`` and ``DUPLICATE`` of the ring ports stay still, and the counters equal the totals on the wire since reset (the first requests may find the neighbour not yet enabled).
     - Peer delay, Pdelay frames never forwarded
   * - ``ptp_both_units``
     - 1
     - Peer delay on all four ring ports while both copies of two-step Syncs and their Follow_Ups arrive on every ring port, and an orphan Follow_Up on each. Every copy is converted on its own port, every port counts its own orphan, answers and measures. It needs the step converter and peer delay in one tree.
     - DR6
   * - ``pdelay_two_responders``
     - 1
     - Peers on ports 0 (one-step), 1 (two-step) and 2 (one-step). On ports 0 and 1 a second responder answers every third or fourth request after the peer, with a turnaround 1 µs off, and on port 1 every fifth two-step answer gets a Follow_Up that names the second responder. Port 2 has its peer alone. Read between the ticks of 16 intervals, every last sample and filtered link delay stays within the bound of its cable. At the end ``PD_MULTI_RESP`` equals the exchanges answered twice, and ``PD_RESP_MISSED`` equals the exchanges answered twice or given a stray Follow_Up, on each port.
     - Peer delay, second responder

Assumptions
~~~~~~~~~~~

The specification leaves these points open to the step converter and peer delay tests:

- The bound on the link delay is stated against "the cable delay of the link (the time from the SFD edge on one node's transmit lines to the same edge on the other's receive lines)". Between two switches the receive timestamp is taken one GMII clock period after the edge at which the sender drives the SFD, so the time between the two timestamp points is the cable plus about 8 ns. We read the bound as applying to the time between the timestamp points, which is what the transparent clock must add, and ``pdelay_ring`` takes that time from the PHY monitors. The peer model places its own timestamp points so that this time equals its cable delay.
- Whether ``PD_RESP_RCVD`` counts a matching response that arrives after a receive reset has already lost its exchange is not stated, so ``pdelay_lost`` accepts either count for that port.
- Whether Pdelay frames reach the host when ``PTP_TO_HOST`` is set is not stated. The peer delay tests leave it clear, and ``pdelay_ring`` requires that no host gets any frame.
- A port taken out of service receives no Follow_Up, and we take it to count no ``STEP_ORPHAN`` for one either.
- HSR-tagged peer delay frames take numbers from the node's sequence counter in an order the model does not know, so no model-checked test mixes peer delay with redundant host frames.

Planned tests
-------------

These cases of the design review belong to parts that are not built yet. Their rules are in the interface specification, and each becomes a top-level test when its part lands.

.. list-table::
   :header-rows: 1

   * - Case
     - Planned test
   * - R3
     - A QuadBox whose first copy of a 1,500-byte multicast ends errored. The good copy from the other port of the same ring reaches both ports of the other ring.

PRP node tests
--------------

These tests run one switch with pair 0 in PRP node mode (``PORT_CTRL.MODE`` = 1 on ports 0, 1 and 4, ``LAN`` set on port 1) and pair 1 as an HSR node. The PHY models on port 0 and port 1 play LAN A and LAN B, and the frames from the PRP source are IPv4 packets so that tshark finds their trailers. Apart from ``prp_pair_model``, which runs two switches against the reference model, these tests count frames and compare bytes directly. They live in ``dv/tb/tests/prp_tests.svh``.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Source
   * - ``prp_basic``
     - 30 frames with valid trailers, with both copies in most cases and the LAN A or LAN B copy alone in about 20 % each. Every copy has its own random gap, so the skew between the LANs drifts in both directions. Short frames are sent padded to 60 bytes ahead of the trailer and also padded to 54 bytes, as older senders do. The host gets each frame once with the trailer removed, from the port of the sole copy where there was one, and ``DUPLICATE`` over ports 0 and 1 grows by the number of second copies. A frame without a trailer and a frame whose last six bytes carry the suffix and LAN identifier but a wrong LSDU size arrive on each LAN and reach the host once with their bytes intact. A LAN B trailer on LAN A counts one ``WRONG_LAN`` on port 0 and still reaches the host once. No LAN frame leaves any GMII port. Then 10 host frames with ``TDEST`` 0, at least two of them shorter than 60 bytes, leave port 0 with LAN A and port 1 with LAN B trailers, the first carrying sequence number 0 and each the next, short ones padded to 60 bytes before the trailer, and tshark reads every trailer.
     - PRP node forwarding, PRP trailer, sequence counter
   * - ``prp_host_stalled``
     - ``RING_LIMIT`` is 4 and the host takes nothing while 16 LAN A copies and the LAN B copies of the first 6 arrive, each B copy within one frame time of its A copy. The host then drains and gets 4 or 5 frames. The LAN B copies of the last 10 frames follow, and each of these 10 frames must now reach the host exactly once. No frame arrives twice. ``DROP_CREDIT`` of port 0 equals the A copies that did not reach the host, and on port 1 ``DROP_CREDIT`` plus ``DUPLICATE`` equals the B copies that did not.
     - DR2
   * - ``prp_pair_model``
     - Two switches with both pairs in PRP node mode, LAN A between the ports 0 and LAN B between the ports 1, and ``PTP_TO_HOST`` set. Both hosts send random frames to each other, to a group and to nobody, 40 to 1,500 bytes with a quarter shorter than 60, some with a VLAN tag, one-step Syncs, and IPv4 frames whose payload ends in a false trailer (wrong LSDU size, LAN identifier 0xC or suffix 0x88FA). The receive cables are 100 ns and 900 ns long, so the copies of each direction arrive in one order, and the lengths are swapped for the last phase. In the middle phase LAN B is cut both ways for 25 to 40 µs. At the end a doubly attached node outside the test sends on pair 1 of node 1: a group frame whose first copy carries the wrong LAN, a unicast for node 1 and one for node 0, frames with false trailers on both LANs, a Sync with a trailer and a frame on the interlink. Every port of both switches against the model, tshark on the trailer fields of every LAN transmit pcap, and ``UNIQUE``, ``DUPLICATE`` and ``WRONG_LAN`` of ports 0 to 3 of both switches against the model. Each LAN port of each switch must have delivered and discarded at least five frames surely, so both orders were met. The test needs ``NUM_NODES=2`` and lives in ``dv/tb/tests/prp_model_tests.svh``.
     - PRP node forwarding, PRP trailer, sequence counter
   * - ``prp_commit_end``
     - Pair 0 starts as an HSR node. In each of 53 steps a 300-byte tagged group frame arrives on port 0, its copy arrives on port 1 200 ns later, and the write to ``COMMIT`` of ports 0, 1 and 4 (shadow sets in PRP node mode) completes one core cycle later than in the step before, from 30 ns before the last byte on port 0 to 100 ns after it. The host must get the frame once, untagged, from port 0 and under the old set, never with its tag. A PRP frame pair sent after the commit must reach the host once, and pair 0 then returns to HSR for the next step.
     - DR1

The last word of a frame and its end record are inside the switch, so ``prp_commit_end`` cannot place the commit between them directly. A write that completes before the last byte on the line leaves the port busy, and the port copies its shadow set at the boundary of that very frame. The steps after the last byte move the commit across the receive pipeline in steps of one core cycle. Port 1 is still receiving its copy at every step, so it copies its set after that copy, and the copy is handled under HSR rules and must be discarded.

Assumptions
~~~~~~~~~~~

- The interface specification does not say what happens to a frame whose trailer names the other LAN. We follow the forwarding design note, which delivers it and counts ``WRONG_LAN``.
- ``RING_LIMIT`` is taken to bound the host queue for frames from PRP LAN ports as it does for ring ports. The register table names only ring queues.

Peer delay test
---------------

``pdelay_loop`` (``dv/tb/tests/pdelay_tests.svh``) cables ring port 0 of one switch to its ring port 1, with the transmit clocks at +100 and -100 ppm, and runs peer delay on both ports with ``PD_INTERVAL`` = 50 µs for 12 intervals. It checks:

- ``PD_VALID`` and ``PORT_STATUS.LINK_DELAY_VALID`` of both ports while peer delay runs, and neither once it is off,
- one request per interval and port, every one answered and none missed (the request in flight when peer delay is turned off may go unanswered),
- every frame on the wire is an HSR-tagged peer delay message to 01-80-C2-00-00-0E with a good FCS, and none reaches the host,
- the correctionField of every Pdelay_Resp against the turnaround between the SFD times of the request and the response on the wire, within ±2.5 ns,
- the link delay of both ports against the mean of the cable delays of both directions, taken from the SFD times on the wire, within ±2.5 ns (the bound of the interface specification).

The link in the harness has no cable delay of its own, so the delay measured is the one line clock cycle between the SFD leaving one port and the edge that samples it at the other (8 ns). The test prints the measured value on a ``MEASURE`` line. The reference model leaves peer delay frames out, so the test compares counters and wire times directly.

Unit testbenches of the ordinary clock
--------------------------------------

The servo, the best-master unit and the PTP generator each have a unit testbench with its own reference, described in their unit notes (sections Verification of *Servo*, *Best master* and *PTP generator*): ``dv/unit/servo`` closes the loop through the time base against a grandmaster model and predicts every slew and rate update, ``dv/unit/bmc`` follows a model of the foreign-master table and the state decision, and ``dv/unit/ptpgen`` checks every generated frame byte by byte. ``make servo-model`` holds the servo's fixed-point loop to the NumPy model of its floating-point loop. They run in ``make test`` with the other unit testbenches.
RedBox tests
------------

These tests put pairs in HSR-SAN and HSR-PRP RedBox mode and check every port of every switch against the reference model, and tshark reads the tags and trailers in every transmit pcap. The PHY model on an interlink plays what lies behind it: the nodes of a SAN, or one LAN of a PRP network. In the PRP tests node 0 is the RedBox of LAN A and node 2 that of LAN B, both of PRP network 5, and a doubly attached node is played by sending its two copies into the two interlinks. The tests live in ``dv/tb/tests/redbox_net_tests.svh``, and the ring tests need ``NUM_NODES=4``.

.. list-table::
   :header-rows: 1

   * - Test
     - Nodes
     - What it checks
     - Source
   * - ``redbox_san_ring``
     - 4
     - Node 0 is an HSR-SAN RedBox for six SAN nodes on pair 0, and node 2 one for three SAN nodes on pair 1. Their group frames and unicasts to ring nodes, to the RedBox and to nobody enter the ring, and two Syncs from the SAN come back round to the RedBox on both ring ports. Then ring hosts send to SAN nodes, to the group and to each other, short frames among them, and the RedBox host sends on its pair. Every port against the model, each frame for the SAN leaves the interlink exactly once, no unicast to a proxy node passes the RedBox, ``OWN`` of every ring port equals the model's removals, ``UNIQUE`` and ``DUPLICATE`` of the RedBox ports lie within the model's bounds, and all 128 proxy entries and both proxy counters match the model after learning.
     - HSR-SAN RedBox, proxy node table, R5
   * - ``redbox_prp_pair``
     - 4
     - Doubly attached nodes send 16 IPv4 frames with both copies at a skew of up to 2 µs either way, or with one copy alone, short ones padded to 60 bytes before the trailer and one padded to 54 bytes. A node on LAN A alone sends without a trailer, a LAN B trailer arrives on LAN A, and a Sync comes from both LANs. Ring hosts then send 16 IPv4 frames and a Sync to the PRP network, and both RedBox hosts send on their pairs. Every port against the model (trailers converted to tags with their number and the LAN's path identifier, tags to trailers with the tag's number and the RedBox's LAN, LSDU sizes with the padding, PTP frames without trailer), each ring frame leaves each LAN exactly once, no frame of the PRP network goes back into it, ``WRONG_LAN`` of the LAN A interlink counts one, and ``OWN``, ``UNIQUE`` and ``DUPLICATE`` of both RedBoxes agree with the model.
     - HSR-PRP RedBox, padding
   * - ``redbox_r2_sv``
     - 4
     - A PRP grandmaster sends 12 rounds of a one-step Sync without trailer and a sampled value (EtherType 0x88BA) with a trailer through both RedBoxes, the LAN copies up to 3 µs apart with either LAN first. Each RedBox gives Sync k the number k, which the test checks on the wire, and sampled value k carries k in its trailer. Every host gets every sampled value exactly once, and every port matches the model, including the correctionField of the Syncs through the RedBoxes.
     - R2
   * - ``redbox_host_interlink``
     - 1
     - Pair 0 is an HSR-SAN RedBox and pair 1 an HSR-PRP RedBox on LAN B. Twenty host frames (GOOSE, IPv4 and Syncs, short and long) go to both pairs. Each leaves both ring ports tagged and its interlink once, at least 60 bytes before any trailer, untagged on the SAN and with a LAN B trailer holding the ring copies' sequence number on the PRP LAN (Syncs without trailer).
     - R5
   * - ``redbox_link_other_commit``
     - 1
     - Pair 0 is an HSR-SAN RedBox, then an HSR-PRP RedBox. In each phase 80 host frames of 40 to 1,400 bytes go to pair 0 while ports 2, 3 and 5 are committed 10 times between a ring of two and a PRP pair, each time with a new node address. Every frame leaves ports 0 and 1 tagged once with one sequence number and port 4 once, untagged or with a LAN A trailer of that number, and no port of pair 1. No drop counter moves, and ``DROP_FLUSH`` moves only on pair 1. This test does not use the reference model.
     - R5 under commits of the other pair
   * - ``redbox_dr4``
     - 1
     - Pair 0 as an HSR-SAN RedBox learns two SAN nodes, removes a ring frame from one and sends a unicast to it to the interlink alone. After a commit to HSR node mode the proxy entries are gone, and frames from the former proxy node on both ring ports are forwarded and delivered and never counted in ``OWN``, as are unicasts to it.
     - DR4
   * - ``redbox_proxy_table``
     - 1
     - Five sources of one set on the interlink of pair 0 fill the four ways, and the fifth counts in ``PROXY_OVERFLOW`` and is not a proxy node for the ring ports. ``CLEAR_ENTRY`` and ``CLEAR_PAIR1`` remove what they name, and a new source takes the freed way. With ``PROXY_FORGET`` = 2 an entry is still used half a tick after its last learn and is gone two ticks later, after which its ring frames pass. Every register read is compared with the model at its time.
     - Proxy node table
   * - ``redbox_link_proxy``
     - 1
     - Both pairs are HSR-SAN RedBoxes, and two SAN nodes are learned on pair 0. A unicast from one to the other on the interlink leaves no ring port. A unicast from the same node to an outside node leaves ports 0 and 1 once each, and the same unicast on the interlink of pair 1, which never learned the destination, leaves ports 2 and 3. After ``CLEAR_PAIR0`` the first unicast enters ring 0. Every port against the model, ``OWN``, ``UNIQUE``, ``DUPLICATE`` and all proxy entries as well.
     - Proxy node table, interlink unicast between proxy nodes
   * - ``redbox_link_tagged``
     - 1
     - HSR-tagged frames on the interlink of pair 0 as an HSR-SAN and an HSR-PRP RedBox, and of pair 1 as an HSR-SAN RedBox, among them frames with a bad FCS. No tagged frame leaves any port or reaches the host, ``LINK_TAGGED`` of the interlink counts the good ones, ``ERRORED`` the bad ones, and ``LINK_TAGGED`` of every other port stays at zero. An interlink taken out and the interlink of an HSR node pair count nothing.
     - Rules of both RedBox modes, counters

Assumptions
~~~~~~~~~~~

- ``PROXY_ENTRY_HI``, ``PROXY_ENTRY_LO`` and ``PROXY_ENTRY_AGE`` sample ``PROXY_INDEX`` two cycles before the read's access phase. We wait four core cycles after writing ``PROXY_INDEX`` so that a read never sees the index before the write.
- The proxy counters ``PROXY_LEARN_MISS`` and ``PROXY_OVERFLOW`` are read in one access cycle like the other proxy registers. The register table gives two cycles only to the port counters.
- The ticks of the proxy node table are taken to run from core reset on the core clock, so the model allows an entry to age out anywhere between ``PROXY_FORGET`` - 1 and ``PROXY_FORGET`` ticks after its last learn.

10 Gb/s interlink tests
-----------------------

These tests run port 4 on the XGMII at 10 Gb/s. Expected frames come from the forwarding tables of the interface specification, computed in the test, and each egress is matched against them with the frames of one source in order and sources free to interleave. Ring copies are matched without their tags, and both copies of a frame must carry one sequence number. The tests live in ``dv/tb/tests/xgmii_traffic_tests.svh`` and the model check of the XGMII model in ``dv/tb/tests/xgmii_tests.svh``.

.. list-table::
   :header-rows: 1

   * - Test
     - Nodes
     - What it checks
     - Source
   * - ``xgmii_phy_loop``
     - 1
     - The XGMII model on its own receive lines: 60 frames back to back with the deficit idle count (gap 9 to 15 bytes, 12 on average), fixed lanes with PCS idle insertion and deletion (gap five or more), an Error character, an idle in a frame, a bad FCS, local and remote fault sequences and a fault that cuts a frame. Each SFD time lies on a receive edge plus 0.8 ns per lane. With port 4 on GMII the XGMII transmit lines carry idle only.
     - the XGMII model, unselected MAC idle
   * - ``xg_line_rate``
     - 1
     - Pair 0 is an HSR-SAN RedBox. Port 4 receives at 10 Gb/s line rate every length from 64 to 128 bytes and a spread up to 1,522 (1 round and 8 spread lengths in CI, 4 and 40 in full), one frame in eight for the host, one in 32 for the ring and the rest for other SAN nodes. Ports 0 and 1 send ring frames for SAN nodes at line rate, which go to the interlink alone, ports 2 and 3 send ring traffic round pair 1 at line rate, port 5 sends at line rate into its HSR pair, which drops it, and the host sends to pair 0 at about 0.25 Gb/s. Every frame reaches its ports whole with good FCS, the XGMII frames are well formed with gaps of 9 bytes or more, ``RX_GOOD`` counts every frame sent, ``TX_FRAMES`` every frame seen, and no error, drop, underrun or reset counter moves.
     - DR15 (interlink to host, host to interlink, ring to interlink)
   * - ``xg_quota_flood``
     - 1
     - Both pairs are HSR-SAN RedBoxes. Port 4 floods pair 0 at 10 Gb/s (600 frames in CI, 3,000 in full) while the host and port 5 send to pair 1 at about 0.3 and 0.4 Gb/s. Every host and port 5 frame arrives, the host waits at most 2 µs for ``s_axis``, no counter of ports 2, 3, 5 and 6 moves, ``DROP_QUOTA`` of port 4 moves, and the copies of port 4 that did not arrive equal twice ``DROP_QUOTA`` plus ``DROP_NOCELL`` plus ``DROP_CREDIT`` of port 4 and ``DROP_FULL`` of ports 0 and 1. After the ring drains a new frame from port 4 is taken.
     - DR16
   * - ``xg_reset_rx``
     - 1
     - A local fault is cleared by a receive reset before 128 quiet columns have passed. ``XG_STATUS.RX_IN_RESET`` shows a long reset. A reset 400 bytes into a frame of 650 to 900 bytes, with the rest arriving after it, so that the next frame starts after the flush, and one in the last frame of a stream, followed by a Start in the first cycle after it. The cut frames reach no port and count ``ERRORED``, the first frame after the reset is taken whole or not at all, and every other frame arrives.
     - XGMII receive reset, link fault
   * - ``xg_reset_tx``
     - 1
     - A transmit reset while port 4 sends a frame, with a register read in the first cycle after it, then a long one. Every lane is idle while the reset is sampled low, a frame is cut, ``TX_FRAMES`` counts the whole frames seen and with ``TX_RESET_DROP`` accounts for every frame handed over, and the last frame leaves whole.
     - XGMII transmit reset
   * - ``tx_reset_sync_xg``
     - 1
     - ``tx_reset_sync`` with port 4 on the XGMII as the egress port. Pair 0 is an HSR-SAN RedBox, so the Syncs go to port 1 by cut-through and to port 4 whole with a timed start, the host frames go to port 4 alone, and ``xgmii_tx_rst_n`` is held low for 4 to 400 XGMII transmit cycles. The first Sync after each reset may leave port 4 idle for at most its own receive time, 1 µs, the 2.4 µs read-ahead wait of the Speed section, the 102.4 ns timed start and the time to drop one 300-byte frame at 10 Gb/s. Port 1 must send every Sync.
     - XGMII transmit reset, Speed
   * - ``xg_attach``
     - 1
     - A change of ``ATTACH`` is refused with ``pslverr`` while port 4 is in service and while a commit of port 4 waits for an epoch round, and a write of the value held completes. Out of service it is accepted while ring traffic crosses pair 1, which arrives unchanged. On XGMII the GMII MAC of port 4 takes and sends nothing. Back on GMII the XGMII MAC takes nothing, drives idle while it receives a local fault, and the XG counters stay at zero.
     - Attachment, Where requests meet
   * - ``xg_commit_midframe``
     - 1
     - A commit that moves the node address of port 4 while a 1,518-byte frame for the old address arrives on the XGMII. The commit waits for the frame's end, the frame reaches the host alone under its old set, and the next frame for the old address goes round the ring.
     - Where requests meet
   * - ``redbox_smoke_xg``
     - 1
     - ``redbox_smoke`` with port 4 on XGMII.
     - HSR-SAN RedBox
   * - ``redbox_san_ring_xg``
     - 4
     - ``redbox_san_ring`` with port 4 of node 0 on XGMII. The RedBox of node 2 is pair 1, so its interlink stays on GMII port 5.
     - HSR-SAN RedBox, proxy node table
   * - ``redbox_prp_pair_xg``
     - 4
     - ``redbox_prp_pair`` with port 4 of nodes 0 and 2 on XGMII.
     - HSR-PRP RedBox

Both RedBox tests of several switches passed in the simulator at seeds 1 to 4 in their CI forms (``make test-only`` with a list of those seeds), and the model matched 280 to 305 frames of ``redbox_san_ring_xg`` and 177 to 184 of ``redbox_prp_pair_xg`` with no disagreement. They had failed before the model kept each frame's end-time decision after its header-time decision (section Reference model).

Assumptions
~~~~~~~~~~~

- The gap of the transmit rule is counted from the Terminate to the next Start, Terminate included. We check the lower bound of 9 bytes on every gap. The average and the upper bound of 15 bytes hold only while port 4 has a frame waiting, which the test can't see from the pins, so we do not check them on the switch.
- Port 4 can only be offered about 3 Gb/s to send (two ring ports and the host), so ``xg_line_rate`` checks transmission at line rate frame by frame and by the absence of underruns and drops, not by a full wire.
- An interlink frame for another node behind the same interlink goes nowhere and counts nothing but ``RX_GOOD``. A frame dropped by the interlink of an HSR pair counts in no drop counter.
- In ``xg_attach`` a commit of port 4 is held pending by naming the port again after it copied its set in an epoch round, which the round's sweep keeps open for many APB accesses.

Commit sweep tests
------------------

These tests place one ``COMMIT`` write in every core cycle of a frame's reception or transmission, one trial per cycle and no cycle skipped, and check that the frame is handled wholly under one set. They run one switch, take one to two minutes each in the simulator, and live in ``dv/tb/tests/commit_sweep_tests.svh``. The reference model keeps one configuration per pair and does not order a commit against a frame in flight, so for each trial the tests work out the copies that the forwarding tables of the interface specification give under the old set and under the new set, and the copies seen must match exactly one of the two.

A write lands on the core edge that completes its access phase, and it lands in cycle k of a trial when that edge falls from k to k + 1 core periods after the receive edge that samples the SFD, or after the transmit edge that starts driving the SFD. The clocks of the testbench have fixed phases, so a trial can place its write exactly, and it checks afterwards the cycle in which the write landed. The transmit trials start at the same phase of the 40 ns period in which every clock repeats, take the transmit SFD from a calibration trial, and check that their frame left at that time again.

Receive sweeps
  A 64-byte tagged frame enters port 0, and the write lands from cycle -36, 26 ns before the preamble starts on the line, to cycle 224, about 20 cycles after the last FCS byte, which is 261 trials per variant. When the commit and its epoch sweep are done, a copy with the same key enters port 1, and a microsecond later a new frame enters port 0. The copy is the first frame of its key in the new epoch when the trial frame was handled under the old set, and a duplicate when it was handled under the new one. Each trial commits the other set, so the next trial restores it.

  .. list-table::
     :header-rows: 1

     * - Variant (test)
       - Commit
       - Under the old set
       - Under the new set
     * - HSR node, new node address (``commit_every_rx_cycle``)
       - ports 0 and 1, node address swapped between two values, unicast frame to the new one
       - the frame leaves port 1 alone, and the copy from port 1 reaches the host once
       - the frame reaches the host once, and the copy is discarded
     * - HSR node to HSR-SAN RedBox and back (``commit_every_rx_cycle``)
       - ports 0, 1 and 4, group frame
       - port 1 and the host, the interlink only for a RedBox set, and the copy from port 1 goes to port 0, the host and, in a RedBox, the interlink
       - port 1, the host and, in a RedBox, the interlink, and the copy is discarded everywhere
     * - HSR-SAN RedBox, new node address (``commit_rx_other_copy``)
       - ports 0, 1 and 4, unicast frame to the new address
       - port 1 and the interlink untagged, and the copy reaches the host once
       - the host once, and the copy is discarded
     * - HSR node, other copy in flight (``commit_rx_other_copy``)
       - port 0 alone, node address, group frame whose copy starts on port 1 300 ns after its SFD
       - the host gets exactly one of the two copies, and each ring port carries at most one
       - the same

  Every trial also checks that no errored or unknown frame leaves ports 0, 1 and 4 or reaches the host, that the new frame is handled under the new set (with its index in the status beat), and that the epoch of domain 0 advanced by one and its round ended. Over a sweep the outcome must change exactly once, from new to old, at a cycle from 1 to 60.

Transmit sweeps
  The write lands from cycle -30, about 8 cycles before the preamble starts, to about 8 cycles after the last FCS byte of the frame on the wire. ``commit_every_tx_cycle`` sweeps 64-byte frames in three cases, and ``commit_every_tx_cycle_256`` and ``commit_tx_cut_256`` sweep the two cases that take a port out with 256-byte frames:

  - Store-and-forward: two host frames for port 1 alone (``TDEST`` 9), the second of 64 bytes, while the commit clears ``ENABLE`` of port 1. Port 1 is put back in service after each trial while idle.
  - Cut-through: a tagged group frame from port 0 leaves port 1 by cut-through (the 256-byte copy starts before its last byte has arrived) with a 64-byte host frame for port 1 queued behind it, while the commit clears ``ENABLE`` of port 1. The host gets the ring frame once.
  - Format: a redundant 60-byte host frame leaves ports 0 and 1 while the commit of ports 0, 1 and 4 switches pair 0 between HSR node and PRP node mode, one direction per trial. Both copies leave whole, in one format (tag or trailer) with one sequence number, and the next host frame leaves in the format of the new set with the next number.

  For the cases that take port 1 out, every frame on port 1 must be whole and in order, the frames sent whole plus ``DROP_FLUSH`` of port 1 must equal the two frames, the number sent must never fall as the cycle grows, and a frame whose preamble is on the line when the write lands must finish.

Port-disable window
  ``commit_tx_window`` runs the store-and-forward case with first frames of 60, 500 and 1,514 bytes and places the write every second cycle from 490 ns to 210 ns before the end of the first frame's last FCS byte on the wire, 60 ns past each edge of the window of the interface specification. A write more than 430 ns before that end must drop the frame behind (one frame sent, ``DROP_FLUSH`` one), and one less than 270 ns before it must let the frame behind leave whole (two frames sent, ``DROP_FLUSH`` zero). Inside the window either outcome is allowed, and over the sweep the outcome must change once. The test prints the last write that dropped the frame behind and the first that let it leave, per length, on ``MEASURE commit_tx_window`` lines.

A maximum-size frame is not swept. Its transmission would take about 4,900 trials, and one trial of the format case waits for an epoch sweep, so the format case is swept with the 64-byte frame only.

.. list-table::
   :header-rows: 1

   * - Test
     - Trials
     - Result (``make test-only``)
   * - ``commit_every_rx_cycle``
     - 522
     - both variants new for cycles -36 to 50 (87 trials) and old from cycle 51 (127.5 ns after the SFD) to 224 (174 trials), no trial between the sets
   * - ``commit_rx_other_copy``
     - 522
     - both variants switch at cycle 51, and the host gets the frame exactly once in all 261 trials of the other-copy run
   * - ``commit_every_tx_cycle``
     - 749
     - the frame on the wire finishes in every trial. The frame behind it is still sent whole when the write lands at cycle 58 or later (the last 367 ns of the first frame), and ``DROP_FLUSH`` counts it in the other trials. All 263 format trials leave in the old format, which was decided before the preamble
   * - ``commit_every_tx_cycle_256``, ``commit_tx_cut_256``
     - 858 each
     - as for 64 bytes, with the frame behind sent from cycle 698 (the last 303 ns of the first frame)
   * - ``commit_tx_window``
     - 168
     - the frame behind is dropped when the write lands up to 369.5 ns (60 bytes), 304.5 ns (500 bytes) and 289.0 ns (1,514 bytes) before the end of the first frame, and sent whole from 364.5, 299.5 and 284.0 ns on, all inside the window of 270 to 430 ns
   * - ``redbox_ends_together``
     - 16 pairs
     - pass

``redbox_ends_together`` sends pairs of group frames with different keys on both ring ports of an HSR-SAN RedBox at the same receive edge, so that their ends are decided together. Both interlink copies of a pair leave one after the other on the 1 Gb/s interlink, so the test counts the copies 5 µs after the ends, when the second copy of a 200-byte pair has left.

Assumptions
~~~~~~~~~~~

- The specification puts the change of set where the first word of a frame reaches the classifier but gives no time for it at the ports. We take the receive reset rule, which has the first word cross within about 100 ns after the SFD, and allow up to 150 ns (cycle 60).
- A copy that arrives after the commit with the key of a frame handled under the old set is delivered again, because an entry of an earlier epoch never discards a frame. So the host gets such a frame twice across the epoch change, once per epoch.
- At the ports the specification says only that ``DROP_FLUSH`` counts queued copies dropped because the egress port was taken out, and not when a frame stops being queued. The switch still sends the frame behind the one on the wire when the commit lands in the last 367 ns of a 64-byte frame or the last 303 ns of a 256-byte frame. We accept this because that frame leaves whole and is not counted, and we require that no frame is cut and that the count is exact. If the rule is meant at the wire, these trials fail it.

Coverage
--------

``make coverage`` measures line and branch coverage of the shipped RTL and the cover points of the test plan in Verilator, because the simulator counts no line or branch coverage. The script ``dv/coverage/run_coverage.py`` builds the top-level testbench once for each ``NUM_NODES`` that the chosen tests need and each chosen unit testbench, all with ``--coverage-line --coverage-user`` and the bound checkers, runs the tests of ``dv/coverage/cov_tests.txt`` with their seeds, merges the databases with ``verilator_coverage --write`` and reports each RTL folder and the total. Only the files of ``rtl/rsp_top.f`` are counted. ``dv/coverage/coverage.vlt`` turns the coverage points of the testbench and the bound checkers off, and the collectors keep theirs for the cover points. The report says that bound checkers and testbench code are not counted.

The figures are taken from the merged database itself:

- A line counts once per source file. Verilator places line points on the statement blocks of procedural code, so continuous assignments have none. A line is hit when any block that spans it ran in any instance or parameter set.
- A branch is one arm of an ``if``, ``case`` or conditional operator, again summed over instances.
- A line listed in ``dv/coverage/exclusions.txt`` (``FILE:LINE`` and a reason) is removed from both counts. An entry without a reason, or one that names a line with no coverage point, fails the run.

The run fails below 90 % of lines or of branches, on a build that fails, on any test that fails, crashes or writes no coverage data (unless it is listed in ``dv/tests/known_issues.txt``), on a shipped file with code but no data, on a line of the database it cannot parse and on a cover point that was neither hit nor listed. ``build/coverage/missed.txt`` lists every missed line and branch arm.

Build
~~~~~

Verilator inlines every task and function into its caller. With all tests in ``tb_top`` this made one function of the initial process of 347,000 lines, 349 MB of C++ in all, and that build did not finish. The top-level testbench is therefore built with ``-fno-inline-funcs``, which keeps every task and function a C++ function of its own, and the C++ shrinks to 45 MB. Verilator then warns (``IMPURE``) about every function that reads or writes a variable outside itself, because its scheduler does not look into functions that are not inlined. The warning is turned off with ``-Wno-IMPURE``. The testbench tasks run in timed processes, for which Verilator follows the variables such a function writes, and every top-level test of the coverage list passes in both simulators (see Results). Two RTL functions draw the warning as well. The frame builder of the supervision generator does so for a temporary of Verilator's own. The frame builder of the PTP generator also reads the generator's settings and clock identity beside its arguments. It is called only in the clocked block that latches a frame, so only a change of those settings in the cycle a frame is latched could be read differently than in the simulator. No testbench code had to change for this, and ``make test-verilator`` builds with the same two options.

The evaluation code is compiled at ``-O1`` and the rest of the generated C++ at ``-O0`` (``COV_CXX_FAST`` and ``COV_CXX_SLOW`` change this). At ``-O0`` throughout, the top-level build took 4 minutes and ``apb_regs`` took 9.2 s of processor time. With ``-O1`` the build took 6 minutes and the test 1.6 s. Both builds ran on a machine loaded about five times over. The top-level builds go first, one at a time on every core of ``NPROC``. Then the top-level tests and the unit testbenches, each built on one core and then run, share ``NPROC`` cores.

Test subset
~~~~~~~~~~~

``make coverage`` runs the rows of ``dv/coverage/cov_tests.txt``, in the format of ``dv/tests/cases/top_tests.txt``: 67 single-switch tests of the test list and every unit testbench. Twenty-six single-switch tests joined the test list after the coverage list was made and are not in it (``reset_tx_count``, ``quadbox_return``, ``quadbox_park``, ``quadbox_host_both``, ``redbox_link_proxy``, ``redbox_link_tagged``, ``commit_tx_window``, ``tc_quadbox_check``, ``ptp_clock_id``, ``pdelay_two_responders``, ``servo_bad_origin``, ``servo_time_set``, ``servo_regs``, ``lsdu_cut_through``, ``tx_reset_sync``, ``tx_reset_sync_xg``, ``bmc_storm_live_gm``, ``bmc_bucket_resize``, ``bmc_bucket_rate``, ``bmc_reenable``, ``pdelay_rx_reset_late``, ``pdelay_refused``, ``pdelay_refused_reset``, ``pdelay_miss_orders``, ``time_set_exact`` and ``time_seconds_wrap``). A row ``unit_NAME`` runs the unit testbench ``dv/unit/NAME``. The tests of several switches are left out, so the top-level testbench is built once. ``make coverage COV_LIST=FILE`` measures another list, and the report names the list its figures come from.

Three tests of the list were written for the cover points and the duplicate table (``dv/tb/tests/cov_tests.svh``, one switch each):

- ``queue_full`` sets ``LOCAL_LIMIT`` to 4 and sends bursts from the host to port 0 alone and to pair 0, then maximum-size frames to pair 0 with a supervision round every microsecond. Every destination must be delivered whole and in order or counted in ``DROP_CREDIT`` of port 6, and each burst must lose some. It fills the local and generator queues.
- ``redbox_prp_repeat`` runs pair 1 as an HSR-PRP RedBox. An interlink frame with a trailer makes its table request under the key of its source and trailer number, which a ring frame of the same source and tag number shares. The request meets the ring ports firm after the same frame came in before, sent-errored after an errored ring copy was cut through, and, while a long ring copy is still cut through, the egress provisional and the ingress clear. Only the sent-errored and clear ports and the host (once) may be sent the frame, and the repeats count ``DUPLICATE`` of the interlink.
- ``quadbox_roles`` makes every GMII port of one switch a QuadBox port and sends a tagged group frame from each ring port in turn, which must leave every other ring port with its tag and reach the host once. Then two copies of one frame come in on ports 0 and 2, the second while the first is still cut through, and ports 1, 2 and 3 must send the first copy once. It reaches every role of the ring ports with one switch, where the tests of the test list need seven.

Cover points
~~~~~~~~~~~~

The cover points are covergroups in three collectors that ``dv/tb/tb.f`` binds into every switch, so they run in both simulators. ``rsp_cov_top`` samples the ports of ``rsp_top`` and the step converter and best-master events, ``rsp_cov_fwd`` the records and grants at the ports of forwarding, and ``rsp_cov_dupdisc`` the entry that each request of the duplicate table finds. Every bin is named and holds one value, so no cross or ``binsof`` is needed (Verilator ignores ``binsof``). ``get_coverage()`` returns 0 in Verilator, so ``make coverage`` reads each bin from the database. The simulator writes no coverage database, so each collector also tallies every value it samples and prints the tallies at the end of the run as ``COVER`` lines. ``make cover-points`` runs the tests of ``dv/coverage/cover_tests.txt`` in the simulator and maps the tallies to the same bins, by the bin values in the collectors' source. Both targets take the bins that no test of their list reaches from ``dv/coverage/cover_waivers.txt``, one bin and its reason a line, and fail on a bin that is neither hit nor listed.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Covergroup
     - Sampled
   * - every mode of each pair
     - ``cg_pair_mode``
     - mode of the pair at the header record of each frame on its ring, LAN or interlink port
   * - each role of the four ring ports in QuadBox mode
     - ``cg_quadbox_role``
     - each copy queued from a ring port of a QuadBox, by ingress and egress (same ring, each port of the other ring, host)
   * - commits in each phase of a frame's reception and transmission
     - ``cg_commit_phase``
     - the receive and transmit phase of every GMII port named by a completed ``COMMIT`` write: idle, preamble, header (first 22 bytes), payload, the 64 cycles after the last received byte, the gap after a sent frame
   * - each duplicate-table state met by a copy
     - ``cg_dup_state``, ``cg_dup_hit``
     - request kind against the old state of every port the request names, and whether the key was live
   * - full queues of each class
     - ``cg_queue_full``
     - a queue credit of a class that falls to zero on a port in service
   * - each PTP message type on each port kind
     - ``cg_ptp_type``
     - messageType of every PTP header record on a ring port, a PRP LAN port, an interlink and the host port
   * - corner cases of the requirements
     - ``cg_corner_top``, ``cg_corner_fwd``
     - a Sync held on one ring port that expires after its pair partner saw the later Follow_Up, a frame on a PRP LAN port whose last bytes carry the suffix and a LAN identifier but a wrong LSDU size, an HSR sequence number of 0 to 15 after one of 0xFFF0 or more on the same port, an errored end that turns header-time grants into sent-errored ones, a ``COMMIT`` write while a named port sends payload, and an Announce dropped by the rate limit

``ptp_port_kinds`` (``dv/tb/tests/cov_tests.svh``, one switch) was written for the PTP cover point. Pair 0 is a PRP node and pair 1 an HSR-SAN RedBox, and all ten message types arrive once on LAN port 0, ring port 2, interlink 5 and from the host. Each of these ports must count ten good frames in ``RX_GOOD``, and no peer delay message of another clock may leave a GMII port. The pairs then change to an HSR-PRP RedBox and a PRP node, and one Sync on each of the three ports must be counted, so the test also reaches the remaining modes of both pairs.

Results
~~~~~~~

``make coverage NPROC=3`` ran the 85 rows of ``dv/coverage/cov_tests.txt`` (67 single-switch tests and 18 unit testbenches) on a clean clone of this tree in 1,640 s of wall time, beside a run of ``make test-full`` on three more slots and, at its end, a CI run. The top-level build took 137 s. All 85 runs passed in Verilator, and the full list reached 3,024 of 3,074 lines (98.4 %) and 1,612 of 1,646 branches (97.9 %), with 101 of the 109 cover-point bins hit and the other eight listed. The table gives each folder. No line is excluded, and ``dv/coverage/exclusions.txt`` is empty. The CI subset ``dv/coverage/cov_ci.txt``, with the CI forms of its two commit sweeps (``+stride=4``), is measured in every ``make ci``, and its figures of the last run are given in the README. ``bmc_gm_id_commit`` is among the rows of this run, and the line, branch and bin totals are those of the run before it joined. It passes in the simulator at seeds 1 and 2, and built alone by ``make test-verilator`` it passes at seed 1 in Verilator.

.. list-table::
   :header-rows: 1

   * - RTL folder
     - Lines
     - Branches
   * - ``rtl/bmc``
     - 87 of 88 (98.9 %)
     - 72 of 74 (97.3 %)
   * - ``rtl/bufmgr``
     - 174 of 176 (98.9 %)
     - 159 of 166 (95.8 %)
   * - ``rtl/classifier``
     - 148 of 148 (100.0 %)
     - 69 of 70 (98.6 %)
   * - ``rtl/common``
     - 45 of 45 (100.0 %)
     - 39 of 40 (97.5 %)
   * - ``rtl/csr``
     - 663 of 675 (98.2 %)
     - 127 of 128 (99.2 %)
   * - ``rtl/dupdisc``
     - 92 of 92 (100.0 %)
     - 71 of 71 (100.0 %)
   * - ``rtl/fwd``
     - 469 of 470 (99.8 %)
     - 281 of 285 (98.6 %)
   * - ``rtl/host``
     - 96 of 96 (100.0 %)
     - 56 of 56 (100.0 %)
   * - ``rtl/mac``
     - 125 of 137 (91.2 %)
     - 123 of 124 (99.2 %)
   * - ``rtl/pdelay``
     - 161 of 161 (100.0 %)
     - 102 of 104 (98.1 %)
   * - ``rtl/ptpgen``
     - 78 of 79 (98.7 %)
     - 49 of 50 (98.0 %)
   * - ``rtl/queue``
     - 150 of 158 (94.9 %)
     - 65 of 68 (95.6 %)
   * - ``rtl/servo``
     - 221 of 231 (95.7 %)
     - 90 of 96 (93.8 %)
   * - ``rtl/stepconv``
     - 118 of 118 (100.0 %)
     - 60 of 60 (100.0 %)
   * - ``rtl/supgen``
     - 63 of 64 (98.4 %)
     - 45 of 46 (97.8 %)
   * - ``rtl/tagger``
     - 163 of 163 (100.0 %)
     - 81 of 82 (98.8 %)
   * - ``rtl/tc``
     - 133 of 133 (100.0 %)
     - 77 of 78 (98.7 %)
   * - ``rtl/timebase``
     - 30 of 30 (100.0 %)
     - 42 of 44 (95.5 %)
   * - ``rtl/top``
     - 8 of 10 (80.0 %)
     - 4 of 4 (100.0 %)
   * - total
     - 3,024 of 3,074 (98.4 %)
     - 1,612 of 1,646 (97.9 %)

Both figures are above the 90 % target. ``build/coverage/missed.txt`` holds the 50 lines and 34 branch arms that no run reached.

The table gives each cover point as read from the same database.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins hit
     - Not reached
   * - Every mode of each pair
     - 10 of 10
     - none
   * - Each role of the four ring ports in QuadBox mode
     - 16 of 16
     - none
   * - Commits in each phase of reception and transmission
     - 10 of 10
     - none
   * - Each duplicate-table state met by a copy
     - 10 of 16
     - ``reg_err``, ``reg_firm``, ``reg_prov``, ``undo_clear``, ``undo_err``, ``undo_firm``
   * - New and live keys for each request kind
     - 6 of 7
     - ``reg_live``
   * - Full queues of each class
     - 3 of 4
     - ``linklocal``
   * - Each PTP message type on each port kind
     - 40 of 40
     - none
   * - Corner cases seen by forwarding
     - 2 of 2
     - none
   * - Corner cases seen at the ports
     - 4 of 4
     - none

The bins that are not reached are listed in ``dv/coverage/cover_waivers.txt`` with their reasons.

``make cover-points NPROC=3`` ran the 29 tests of ``dv/coverage/cover_tests.txt`` in the simulator on this tree, and all 29 passed. It found the same 101 of 109 bins hit as the table above, bin for bin, and the other eight are the listed ones, so the target passes. The run took 236 s of wall time on three job slots, beside a coverage run on three more.

Both simulators
  ``make test-unit-verilator`` builds every unit testbench in Verilator with ``VERILATOR_FLAGS`` of the Makefile, runs it and fails on a failed check, a failed assertion or a build that fails (``ONLY`` picks testbenches, ``VERILATOR_SEED`` sets ``+verilator+seed``). All 18 unit testbenches pass in it and in the simulator (``make test-unit``). From empty build folders it took 14 minutes with two jobs (``NPROC=2``) on a machine with a load of about 25 on eight cores, nearly all of it in the builds, and it is not part of ``make ci``. The two simulators draw different random values from one seed, so only the verdicts compare, not the figures. Six testbenches had passed in one simulator only, at the default seed or another, and each cause lay in a testbench or a checker, not in the RTL:

  - ``unit_pdelay`` flipped a random bit of a requestingPortIdentity or a sourcePortIdentity with ``x[$urandom_range(79)] ^= 1``. Verilator evaluates the index of a compound assignment twice, so it copied one bit onto another, and some wrong identities stayed right. The index is now drawn into a variable first, which keeps the simulator's draws as they were. ``unit_stepconv`` had the same line, which no check had caught.
  - ``unit_proxy`` kept an entry in its reference for a whole scrubber round after the entry's age reached the forget time, while the table may remove it earlier in that round, so a learn in that round could find a free way in the table where the reference found the set full, and the learn counts ended apart. The reference now follows the scrubber's order of sets and slots of the proxy table note, which also makes the lookups near an expiry exact.
  - ``unit_csr`` did not build in Verilator, because two assignment patterns left out a member (``multi_resp`` and ``bad_origin``). The simulator accepted them.
  - ``unit_stepconv`` with ``+seed=2`` failed ``a_patch_fifo_room`` in Verilator. The assertion required the patch FIFO never to be full, but the record in flight when records stop fills its fourth entry by design. It now requires that no Follow_Up match finds the FIFO full, and seeds 1 to 8 pass in both simulators.
  - ``unit_tc`` with ``+verilator+seed+7`` dereferenced a null frame. The frame that the test cuts with a reset was not in the model's queue, but its first words left before the reset, and its transmit event came during the reset. The cut frame is now expected too, and seeds 1 to 12 pass in Verilator and 1 to 7 in the simulator.
  - ``unit_classifier`` failed in the simulator at seeds 3 and 4 in the same way: the header record of the frame cut by its reset left before the reset and met an empty queue. That record is now expected too, and seeds 1 to 10 pass in the simulator and 1 to 12 in Verilator.

  With ``VERILATOR_SEED`` 1 to 12 every unit testbench passes, and so it does in the simulator at its seeds 1 to 6. Runs of ``unit_pdelay`` and ``unit_proxy`` with ``--x-initial 0`` and with ``+verilator+seed`` 0, 1, 5 and 99 all passed, and seed 1 of both and seed 5 of ``unit_proxy`` gave the same figures with ``--x-initial 0`` as with ``unique``, so neither result depends on initial values. Before the fixes both failed with ``--x-initial 0`` as well, ``unit_pdelay`` at every seed tried and ``unit_proxy`` at seed 1 only, as the failures came from the stimulus that a seed draws. Two tests did not elaborate in Verilator before: ``ring_two_step`` waited on a clock reached through a function call, and the QuadBox tests passed an associative array by reference to a function. Both are fixed, and ``ring_two_step`` still passes in the simulator.
  Of the top-level tests, all 66 that ``dv/coverage/cov_tests.txt`` then held passed in Verilator in ``make coverage``, and the new ``queue_full``, ``quadbox_roles`` and ``redbox_prp_repeat`` also passed in the simulator. The tests of several switches were not run in Verilator.

In CI
  The full list took 100 minutes of processor time. Its unit builds and its runs took 7,745 s together, which three cores shared after the top-level build, and the six tests with budgets of 2.5 to 4 million cycles (``redbox_proxy_table`` and five commit sweeps) took 8 to 11 minutes each. ``dv/coverage/cov_ci.txt`` is a subset for CI: 33 top-level tests and 9 unit testbenches, chosen from the runs of the full list so that it reaches every cover point that the full list reaches and comes within half a point of its line and branch figures. Merged from the same runs, the subset reaches 2,999 of 3,062 lines (97.9 %) and 1,605 of 1,652 branches (97.2 %). Its builds and runs took 2,730 s of the full run, which gives about 21 minutes on three cores with the top-level build. ``make coverage COV_LIST=dv/coverage/cov_ci.txt NPROC=3`` then ran in 7 min 47 s with every build already up to date and gave the same figures, with ``unit_pdelay`` and ``unit_proxy`` failing before their testbench fixes above. ``make ci`` runs ``make coverage COV_LIST=dv/coverage/cov_ci.txt NPROC=3`` as a step of the test runner on three job slots, beside the proofs and the simulations.

Protocol models
---------------

``make model`` checks the two Murphi models of duplicate discard, which the duplicate-discard design note describes in its section Models, with rumur. Each model must finish with no error and no deadlock. Each of the four variants drops one rule of the design, or asks for more than the design gives, and must stop on a failed property, not on a crash or a time-out, which shows that the checks can fail. Every run is limited to 300 s, and the checker runs on ``NPROC`` threads.

.. list-table::
   :header-rows: 1

   * - Run
     - States
     - Time
     - Result
   * - ``dup_msg``
     - 1,465,697
     - 106.1 s
     - no error, no deadlock
   * - ``dup_msg`` asking for one host delivery across the commit (``STRICT_ONCE``)
     - 5,541
     - 0.2 s
     - fails on "host gets a frame at most once"
   * - ``dup_msg`` with an UNDO that clears the port (``UNDO_MARKS_ERR`` false)
     - 1,263
     - 0.0 s
     - fails on "never twice out one port"
   * - ``dup_pipe``
     - 17,820,728
     - 202.8 s
     - no error, no deadlock
   * - ``dup_pipe`` without the index stall (``INDEX_STALL`` false)
     - 95,437
     - 0.4 s
     - fails on "hit differs from the atomic table"
   * - ``dup_pipe`` with a walk that does not yield (``SCRUB_YIELDS`` false)
     - 993,950
     - 8.2 s
     - fails on "request waited too long"

These figures come from ``make model NPROC=1`` on this tree, on one thread, on a machine with a load of about 6 on eight cores. An earlier run on a machine loaded about 35 on eight cores gave the same states, in 105 s and 218 s for the two clean models.

Formal proofs
-------------

The five properties that the requirements ask to prove formally (duplicate discard, forwarding, commit and the queues) are checked with SymbiYosys by ``make formal`` (``make formal ONLY="commit queue:once"`` runs a part). ``make ci`` runs it as a step beside the tests (see Continuous integration). Each unit has a proof harness in ``dv/formal/<unit>/``: a module that instantiates the unit at a small size, drives every input freely except where an environment rule of the specification constrains it, follows one frame, key or port chosen as a free constant, and states the property. One SymbiYosys task checks one property.

Yosys reads the design through its ``read_slang`` front end, which takes immediate assertions and assumptions and a clocked ``assert property`` of one expression, but no implication or sequence. Every property in a harness is therefore written as ``assert property (@(posedge clk) !condition || expected)``, with the history it needs kept in harness registers. The same property is also written as concurrent SVA in the unit's bound checker, so it is checked in every simulation that binds the checkers. The checker follows the frames that the tests send, where the harness follows any frame the prover chooses.

A proof fails the target unless it passes. A property that fails, an engine error, a proof that is undecided and a task that runs past its time limit all make ``make formal`` exit non-zero and name the task. Six planted faults, each applied to a copy of the RTL under the build folder, must make their task fail, which shows that those tasks can fail:

.. list-table::
   :header-rows: 1

   * - Task
     - Planted fault
   * - ``dupdisc:first_copy``
     - the compare stage ignores the key, so any valid entry of the domain and epoch hits
   * - ``fwd:originator``
     - a ring frame's end-time candidate is its own ingress port instead of the other ring port
   * - ``fwd:once_per_port``
     - the other ring port stays an end-time candidate after a cut-through copy
   * - ``queue:once``
     - a taken entry stays presented
   * - ``commit:commit_kept``
     - every copy clears the user pending bit, as before the fix below
   * - ``commit:boundary``
     - a ring port copies while its receive side is busy

The run needs ``sby`` and a ``yosys`` with the ``read_slang`` front end, and each engine named in the ``[engines]`` sections of the proof scripts: ``yosys-abc`` for ``abc``, ``yosys-smtbmc`` for ``smtbmc``, and the solver it names (``yices-smt2`` and ``bitwuzla`` today). The driver reads that list from the scripts and fails when a program is missing (``run_formal.py --check-tools`` makes only this check). Debian packages no SymbiYosys, no Yices and no ``read_slang`` for its Yosys, so ``.ci/run`` installs none of them. It makes the check before the other targets start, so a machine without the tools fails at once.

``make formal`` runs three tasks at once (``FORMAL_JOBS``), the tasks with the longest time limits first. Each task has a time limit in ``dv/formal/run_formal.py``, set so that it holds with the machine busy with other jobs. When the proofs ran on top of the eight simulations of ``make test``, the bounded forwarding tasks and ``queue:drained`` took more than four times their time on a quiet machine and ran past the earlier limits of 420 s and 600 s. The limits are now about eight times the quiet-machine times (600 s to 1,800 s). In ``make ci`` the proofs now hold three of the test runner's slots, so the machine is no longer loaded past its cores by CI itself.

Sizes and assumptions
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Harness
     - Size
     - Assumptions
   * - ``fv_dupdisc``
     - four ways of two sets (``SET_W`` = 1), an age unit of one cycle (``AGE_SHIFT`` = 0), the walk forced after two client issues, keys that differ from the followed key in their three lowest bits only
     - reset in the first cycle only, a request held until it is taken, ``sweep_epoch`` stable while ``sweep_req`` is high, no header-time request names the host as a candidate or as its arrival port, ``forget_time`` constant
   * - ``fv_fwd``
     - all seven ports, records only on ports 0, 1 and 6, a duplicate table that holds at most four requests
     - reset in the first cycle only, both configuration sets and the active index constant, each record held until taken, a header and then the end record of the same frame per port (the next header may be offered early), a buffer handle used by one frame at a time, table responses in request order with their tags, granting candidates and the arrival port a header request marks, deferring candidates only, never granting and deferring one port, and deferring only at header time
   * - ``fv_commit``
     - the unit as shipped (seven ports, two pairs)
     - reset in the first cycle only, a frame's ``inflight`` bit rises only while its port is busy and only for the active set, no frame in flight at reset, ``sweep_done`` only while ``sweep_req`` is high
   * - ``fv_queue``
     - four pool entries (``ENTRIES`` = 4), copies for egress ports 0 and 1
     - reset in the first cycle only, an enqueue held until taken, one reservation or return per cycle, a handle used by one copy at a time, ring and local limits constant, and for the drain check every reader ready in every cycle

The parameters ``ENTRIES`` of ``rsp_queue`` and ``SET_W``, ``AGE_SHIFT`` and ``WALK_STARVE`` of ``rsp_dupdisc`` default to the shipped values. The limits on keys, ports and egress ports only keep the search small. They narrow what each proof covers, by induction as well as bounded, and are not rules of the specification.

Abstractions
~~~~~~~~~~~~

Two harnesses read a stand-in module from their own folder in place of a unit file. A stand-in has the module name and ports of the unit file and leaves some signals undriven, and the harness's proof script turns those signals into free values with ``setundef`` before ``prep``. Each stand-in allows every behaviour of the module it replaces, so a safety property proved with it also holds for the real module. A property that fails with a stand-in may still hold for the real module, and such a counterexample must be checked against it.

* ``fv_fwd`` reads a stand-in for the proxy node table (``rsp_fwd_proxy``). It keeps the record handshake of the table in RAM but not its slots. The stand-in is ready in the cycles that a free input picks, but never within three cycles after its last ready, and only when no record is inside or the one at its output is taken in that cycle. A record it takes is offered four cycles later and held until it is taken, as in the real table. The real table is ready in slot 0 only, which is one choice of the free input, so the stand-in also covers waiting on the table at any phase. ``proxy_src`` and ``proxy_dst`` of a header record are free values taken with the record, and the register view, the learn events and the supervision walk outputs are free as well. The harness sends no interlink records, so the real table never learns, and its RAMs and 128 valid and pair bits would only make the model large. The table's checker asserts the three rules of the handshake on the real table (``a_ready_spacing``, ``a_lookup_latency``, ``a_one_in_flight``), so a change of the table that breaks them fails its unit testbench and the top-level tests.
* ``fv_dupdisc`` reads a stand-in for the set hash (``rsp_dupdisc_hash``). Each way's set index is looked up in a table of eight set indices, indexed by the three lowest key bits, whose contents are a free constant per way. The harness holds every higher key bit at the followed key's value, so on the keys it offers the real H3 hash of each way is one of these tables, and a safety property proved with the stand-in holds for the real hash. The stand-in drops the XOR tree over every key bit from each request.

Proofs
~~~~~~

A bounded proof with depth N checks every run of N cycles from reset, and the first cycle holds the reset. An induction proof holds for every reachable state. The commit logic and the first-copy rule of the duplicate table are proved by k-induction, and the other properties only up to the depths given.

The depths were set by an earlier time limit of 420 s per task with several tasks running at once on a loaded machine. Each step of a bounded run costs several times the one before it near these depths. ``queue:once`` was lowered from 16 to 13 cycles with ABC, because the last steps no longer finished in time. It now runs 15 cycles with Bitwuzla, which took 33 s on a loaded machine, where 16 cycles took 240 s. Its planted fault shows in cycle 13.

The forwarding depths were set again when the stand-in for the proxy node table took the table's rate of one record in four cycles. Both planted forwarding faults then first showed in cycle 17 after reset, where the fault of ``fwd:once_per_port`` had shown in cycle 15, and fewer records fit into a run of a given length, so every step cost less. At depth 17 each task took 45 s in ``sby`` runs by hand, two at once, on a machine loaded about 18 on eight cores. We raised the depths as far as the tasks stayed near the 89 s to 188 s of the earlier stand-in's runs: ``fwd:originator`` to 21 cycles and ``fwd:once_per_port`` to 22. Each step past 19 cycles took about three times the one before. In ABC runs by hand on the same models, with the machine loaded about 40 to 50, the first 21 cycles of ``fwd:originator`` took 94 s and cycle 22 had not finished four minutes later, and the 22 cycles of ``fwd:once_per_port`` took 102 s. At the table's rate at most four records leave the table in 21 cycles and five in 22. ``fwd:reach`` went from 13 to 14 cycles, because two copies of the watched frame are now first reached in cycle 14. For one run by hand we made that cover also ask for an earlier record that the stand-in had kept waiting while it was empty, and it was reached in cycle 14 as well.

We tried Bitwuzla on the slower tasks and use it where it was faster: the first-copy induction, ``queue:once`` and the forwarding cover. On ``fwd:once_per_port`` with the earlier stand-in it took 194 s, against 89 s to 188 s with ABC in our runs, so the bounded forwarding and host-once tasks keep ABC. The cover task ``fwd:reach`` searches with Bitwuzla and keeps its trace in the Yosys witness format only (``vcd off``). On a loaded machine Yices took 374 s to reach it, where Bitwuzla took 36 s and writing the VCD trace another two minutes. Its 54 steps of ``queue:drained`` took 206 s with three tasks at once on a loaded machine.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit
     - Harness assertion
     - Checker property
     - Method
     - Result
   * - a first copy is never discarded: the first request of a key gets no hit, every candidate it asks for (at header time also its arrival mark) and no defer
     - ``rsp_dupdisc``
     - ``p_first_copy_kept``
     - ``a_first_copy_kept``
     - induction, k = 3
     - pass, 41 s
   * - the host is granted a key at most once within the forget time, unless an eviction, a sweep of another epoch or a request of another epoch of its domain intervened
     - ``rsp_dupdisc``
     - ``p_host_once``
     - ``a_host_once``
     - bounded, depth 18
     - pass, 39 s
   * - no copy of a frame goes back out its ingress port, and a ring frame from this node gets no ring copy
     - ``rsp_fwd``
     - ``p_not_to_ingress``, ``p_not_back_on_ring``
     - ``a_never_ingress``, ``a_never_originator``
     - bounded, depth 21
     - pass, 118 s
   * - no frame is queued twice for one egress port
     - ``rsp_fwd``
     - ``p_once_per_port``
     - ``a_once_per_port``
     - bounded, depth 22
     - pass, 194 s
   * - a port copies its set only when its receive side is not busy
     - ``rsp_csr_commit``
     - ``p_copy_at_boundary``
     - ``a_copy_when_idle``
     - induction
     - pass, 3 s
   * - the active set changes only when the index flips, and then to the whole shadow set (for a commit named before the copy) or to the whole previous active set (a round copy), the epoch aside
     - ``rsp_csr_commit``
     - ``p_whole_set``, ``p_active_held``
     - ``a_whole_set``, ``a_active_held``
     - induction
     - pass, 5 s
   * - a set is never written while a frame that started under it is in flight
     - ``rsp_csr_commit``
     - ``p_frame_set_held``, ``p_frame_set_held_1``
     - ``a_frame_set_held``
     - induction
     - pass, 4 s
   * - a port named by ``COMMIT`` stays pending until a copy that began after the write
     - ``rsp_csr_commit``
     - ``p_commit_kept``
     - ``a_commit_kept``
     - induction
     - pass, 3 s
   * - a queued copy leaves at most once, only after it came in, and only at its own egress
     - ``rsp_queue``
     - ``p_taken_once``, ``p_taken_at_egress``
     - ``a_taken_once``, ``a_deq_egress``
     - bounded, depth 15
     - pass, 37 s
   * - a queued copy leaves within 40 cycles after the last enqueue when every reader is ready
     - ``rsp_queue``
     - ``p_nothing_lost``
     - none
     - bounded, depth 54
     - pass, 208 s

The duplicate-table tasks also assert that at most four requests are outstanding and that no response comes without a request. Each harness also has a cover task (``reach``) that must reach a case where the property bites: a second host grant offered for a live key, two copies queued for the watched frame, a shadow copy that changes the node address, a watched copy taken several cycles after it came in. The induction proofs of the commit logic hold with two helper assertions, which are proved with them: the harness's pending bit of the watched port follows the design's user pending bit, and a frame in flight under the previous set keeps the port retiring.

The table gives the results of one run of ``make formal FORMAL_JOBS=2`` on this tree, two tasks at once. The four cover tasks were reached (in 5 s, 72 s, 3 s and 44 s), the six planted faults each made their task fail, and the whole run took 480 s on a machine that other jobs kept loaded about 45 on eight cores. In a run of ``make formal ONLY=fwd FORMAL_JOBS=2`` just before it, ``fwd:originator`` took 139 s, ``fwd:once_per_port`` 138 s and ``fwd:reach`` 68 s, and both planted forwarding faults failed their tasks. In the ``.ci/run`` of this tree the proofs ran three at once beside the tests and passed 20 of 20 in 161 s, the planted faults of ``fwd:originator`` and ``fwd:once_per_port`` failing their tasks in 32 s and 28 s.

Induction
~~~~~~~~~

An induction task runs a base case from reset and an induction step to the depth of its script. The step starts from any state in which the assertions held for k cycles, so a true property often needs helper assertions that rule out states reset never reaches. The helpers are asserted with the property and are proved with it.

``dupdisc:first_copy`` closes at k = 3 with Bitwuzla. Yices did not finish the three-cycle step within five minutes, so the task names ``smtbmc bitwuzla``. Its helpers (``i_*`` in ``fv_dupdisc``) state that:

* the client requests in the holding register and the read, compare and write-back stages are, oldest first, the requests the harness tracks, with the same count, kind, candidates and arrival;
* the read and write-back stages fall in the write half of the slot and the compare stage in the read half, and every way's init copy follows the init state;
* until the watched key's first answer, no word of a way RAM that init has cleared, no entry in the read or compare stage and no hit of the compare stage holds the key, and a write-back of the key is that first answer itself.

The slot rules are also in the table's checker (``a_read_in_write_slot``, ``a_compare_in_read_slot`` beside ``a_write_back_in_write_slot``). The other helpers name the harness's tracked requests and watched key, so they have no checker form.

The RAM words are read through ``fv_ram_view`` (``dv/formal/common``), which the harness binds into ``rsp_ram_sp`` and which hands the flop array over as a port. The view only reads the words, so the unit is proved as shipped. We use it because ``read_slang`` reads no memory through a hierarchical name. The base case runs 14 cycles, so that the planted fault of this task fails it on a real trace (in cycle 12 through the helper ``i_cmp_no_hit``, one cycle before the property itself).

The other properties stay bounded:

* ``dupdisc:host_once`` needs, besides the helpers above, that the watched entry stays in its way with the host bit firm and a stamp that follows the harness's age count, and that no other copy of the key is live. The last holds because the walk removes every expired entry before the age clock wraps. That is a bound over the walk's period rather than a fact of one state, and we have not written it as an invariant.
* ``queue:once`` needs the invariants of the linked lists: every pool entry lies in exactly one list, in the free list or in the allocation register, the next RAM links each list from its head to its tail, and every presented or pending entry is the head of its list. ``abc pdr`` on the harness without helpers ran for 720 s and reached frame 10 without a result.
* ``fwd:originator`` and ``fwd:once_per_port`` need invariants over the frame contexts, the parked decisions and the requests waiting for the duplicate table. ``abc pdr`` on ``fwd:once_per_port`` with the earlier stand-in ran for 720 s and reached frame 9 without a result.
* ``queue:drained`` bounds the time to drain after the last enqueue, which a bounded run states directly.

Findings
~~~~~~~~

The commit proof found that a ``COMMIT`` write in the very cycle that a port makes its copy for an epoch round was lost. The round copy takes the active set and cleared the user pending bit, so the shadow set named by the write was never copied, and ``COMMIT`` read as done. The pending logic now keeps the user bit set when the write meets a copy that it did not take part in. The unit test ``test_commit_meets_round`` of the register block's testbench drives this case, and the checker property ``a_commit_kept`` flags it.

The first runs of the other harnesses failed on environments that the specification rules out, which is how the assumptions above were found: a header-time request that named the host, a request of another epoch of the watched key's domain taking its way (which the duplicate table's design note allows during a commit), and a table that granted and deferred one port at once.

Mutants
-------

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs: one-line RTL faults drawn with ``shuf`` across the units, half of them in control logic, each with its old text, its new text and the test that should catch it. The faults live only in the table and in the copies that the runner makes, not in the product. ``make mutants`` applies each row whose unit is listed in ``dv/mutants/enabled.txt`` to a copy of the tree under the build folder, checks that the copy elaborates (slang on the shipped build with the checkers), and runs the row's test there, or the later test named for the row. A row counts when its test fails on the copy, and a failure of the testbench's cycle watchdog counts. A copy that does not elaborate and a test that runs out of wall time are not kills. A row that no test can catch, because the fault changes no output, is instead proved equivalent to the original RTL with eqy, and the run then calls the prover in place of the test. A proof that fails or is undecided fails the row. At most two surviving rows may be waived, each with its reason in ``dv/mutants/waivers.txt``.

The table is committed before a row runs. A row leaves it only when its line is gone or the copy does not build, and later draws only add rows. ``make mutants-relocate`` follows a row whose line moved.

Runs
~~~~

The tests and the proofs of the rows share one pool of ``NPROC`` jobs, and each row runs in a worker process of its own, so that the report gives its CPU seconds beside its wall time. A proof takes one job and runs eqy with one job inside it. The rows start longest first, in the order of their times in the last run (``mutants/times.tsv`` in the build folder). Without an earlier run the proofs go first, then the top-level tests by switch count, then the unit tests. A test run has 600 s and a proof 7,200 s, and a row that runs out of time fails.

``ONLY`` picks rows by number or by unit, whether enabled or not::

   make mutants ONLY="44 bufmgr_rd"

The runner also works alone, from any folder and with a relative or absolute ``BUILD``. It asks make for the simulator command of each copy, so every copy has its own simulator cache::

   python3 dv/mutants/run_mutants.py --only 50 --jobs 1

Later tests
~~~~~~~~~~~

A row keeps the test that the draw gave it, and the table is never edited by hand. When that test cannot reach the fault, a later top-level test that does is named in ``dv/mutants/new_tests.txt``, one line per row with the row number, the test and the reason. The runner then runs the row against that test, and the report shows it with the drawn test in parentheses. The runner stops before any row runs if a listed row is not in the table, is listed twice, has no reason, or names a test that is not in ``dv/tests/cases/top_tests.txt``.

.. list-table::
   :header-rows: 1

   * - Row
     - Drawn test
     - Test run
     - Why
   * - 61
     - ``host_ring_host``
     - ``reset_rx``
     - The drawn test resets neither side of a MAC's FIFO while the other runs. Each receive reset of ``reset_rx`` comes under traffic and flushes the read side of port 0's receive FIFO.
   * - 63
     - ``host_ring_host``
     - ``sup_smoke``
     - The drawn test sends no supervision frame. ``sup_smoke`` does, and the generator time check (section Testbench) fails when a supervision frame reaches the host classifier with a receive time other than the time at which the mux took its first word.

Row 63 changes no output of the switch. Its fault gives supervision frames a receive time of zero, which only the transparent clock (for PTP event frames) and the host (for frames delivered to it) would read, and a node's own supervision frames are neither. The test catches it at the host adapter's output, whose receive time the host design note specifies.

With the fixes of the faults of release 1.1, ``make mutants-relocate`` followed eleven rows whose lines moved (rows 4, 6, 7, 8, 11, 12, 33, 38, 61, 62 and 63), and ``make mutants ONLY="4 6 7 8 11 12 33 38 61 62 63" NPROC=2`` killed all eleven on their drawn tests. Row 34 left the table, because its line (the best-master accept rule ``assign accept = announce && (tokens[port] != '0);``) is gone. No rows were drawn for the changed lines.

Equivalence proofs
~~~~~~~~~~~~~~~~~~

The proofs are in ``dv/mutants/equiv/``. The prover applies the row to a copy of its one file and reads the original and the mutated sources with ``read_slang`` at the parameters of the top. It maps the memories to flops and runs ``opt -fast`` before eqy partitions the design. The loops that write arrays at constant addresses then fold, which takes the proxy table from 255,279 cells to 6,887. A unit with an interface port is proved inside a shell with flat ports. One row is proved with::

   python3 dv/mutants/equiv/prove_equiv.py 56

The proofs use these strategies:

- The classifier parser holds no state, so its partitions are merged into one and proved with the ``sat`` strategy.
- The counter block and the proxy table keep the partitions that eqy cuts at their matched registers, merged net by net so that the bits of one vector are proved together. Each partition is tried first with the ``sat`` strategy (induction at depth 2 in one Yosys process) and then, if that gives no answer, with ``sby`` at depth 2. ``sat`` proves every partition of both. The proxy table has 676 partitions and the counter block 288, and one ``sby`` run per partition took 20 to 40 minutes for the proxy table.
- The buffer reader is proved in one merged partition with ``abc pdr``, from a reset on the first edge that its shell (``eq_bufmgr_rd.sv``) applies. The nets of the writer chase differ between the two designs and are left out of the matching, so only the outputs and the other matched nets are compared.
- The tagger is proved in its shell ``eq_tagger.sv``, which also resets it on the first edge, with every flop of both designs starting at zero because the frame plan has no reset. The VLAN LSDU size register itself differs, so it is left out of the matching together with the frame plan, the tag and trailer bounds and the output word count. These then stay inside the partition of the output lanes, where ``abc pdr`` (without X modelling) finds that no tag or trailer byte leaves while the size differs. The other 75 partitions are proved by ``sat``.

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Fault
     - Why no output can change
   * - 42
     - tagger
     - ``plan_lsdu_vlan`` of the length less a tag subtracts 18 from the tag size
     - that length is picked only for ``FMT_TAG_DEL`` and ``FMT_RCT_DEL``, which insert no tag and whose trailer range is empty, so the VLAN LSDU size of such a frame is never sent
   * - 44
     - proxy
     - the ``queue_lost`` loop runs to ``LearnDepth``
     - the extra pass writes ``queue_lost[4]``, which does not exist, and its value is read nowhere
   * - 50
     - bufmgr_rd
     - ``writer_active`` is 1 when the ingress names no writer
     - the ingress value 7 then starts a chase of writer 0's defaults, which loads ``limit`` with the zero that the take already put there and never ends the frame
   * - 56
     - classifier_ptp
     - the correction field loop runs to 8
     - the extra pass writes bits 0 down to -7 of the correction field, which are outside it
   * - 58
     - csr_counters
     - the read select loop runs to ``NUM_COUNTERS``
     - the extra pass tests ``slot_hit`` one past its last counter, which does not exist, so it never selects

To see that a proof can fail, row 56 was also run with the loop bound cut to 7, and eqy reported the designs different. Row 50 failed in its first cycle, before any reset, while ``writer_active`` and ``chase`` were still matched, because the two designs may differ there before the reader is reset. Row 42's setup was run with a fault that does reach the wire planted in place of the row (the VLAN LSDU size of a frame that gets a tag less 17 instead of 18), and ``sat`` found the output lanes different within seconds.

Results
~~~~~~~

The last full ``make mutants NPROC=3`` ran all 59 enabled rows, among them rows 2 and 9, which are back at their current lines, the tagger's rows and row 63. It killed 52 rows, proved 5 equivalent and found only the two waived rows surviving. It took 1,288 s of wall time on a machine that other jobs kept at a load average of 30 to 50 on eight cores, and the rows used 1,769 CPU seconds. That is under 600 s of work for each of the three slots, and the longest row took 390 CPU seconds, so the step should fit in about ten minutes when each of its slots has a core to itself. On the loaded one most rows took two to three times their CPU time. In an earlier ``.ci/run``, with no other load on the machine, ``make mutants NPROC=3`` ran the same 59 rows beside the tests in 563 s (1,428 CPU seconds), and in the ``.ci/run`` of this tree, beside a coverage run for part of the time, in 715 s (1,378 CPU seconds), both with the same result.

.. list-table::
   :header-rows: 1

   * - Rows
     - Count
     - Wall time
     - CPU time
   * - equivalence proofs (rows 42, 44, 50, 56, 58)
     - 5
     - 2,711 s
     - 1,089 s
   * - tests
     - 54
     - 1,109 s
     - 681 s
   * - all
     - 59
     - 1,288 s on three slots
     - 1,769 s

.. list-table:: Proofs in that run
   :header-rows: 1

   * - Row
     - Partitions
     - Wall time
     - CPU time
     - Before
   * - 42
     - 76 (PDR on 5 of them)
     - 906 s
     - 357 s
     - no proof
   * - 44
     - 676 (all by ``sat``)
     - 963 s
     - 390 s
     - 1,305 to 2,371 s with ``sby`` on each partition
   * - 50
     - 1
     - 581 s
     - 230 s
     - 259 to 456 s
   * - 56
     - 1
     - 9 s
     - 4 s
     - 10 s
   * - 58
     - 288 (all by ``sat``)
     - 252 s
     - 108 s
     - 451 to 772 s with ``sby`` on each partition

Three changes brought the step down from the 1,486 s it took in CI beside the tests, while it now runs five more rows and one more proof:

- The copy of each row is checked with slang, which elaborates the top in under a second, in place of Verilator's lint, which took 12 CPU seconds a row.
- Each partition of the proxy table and the counter block is tried with ``sat`` before ``sby``, and ``sat`` proves them all.
- The nets are merged with one pattern rule in a single eqy run, where the prover used to run eqy twice to list them, and each run read the 255,279-cell proxy table.

The median test row takes 4 CPU seconds, and row 17 is the longest at 89 s. A row's copy keeps only its test logs after the row, because each simulator cache takes about 300 MB.

Rows 2 and 9 had been taken out of the table while their lines still existed (the timestamp and tagger rewrites had moved them). They are back with their old numbers and texts, at ``rsp_mac_ts.sv`` line 170 and ``rsp_tagger.sv`` line 290, and ``make mutants ONLY="2 9" NPROC=2`` killed both with their drawn tests (``unit_mac`` in 12 s, ``unit_tagger`` in 50 s). Row 10's line, which set ``last_word`` from ``plan_out_len``, is gone, because the tagger now takes ``last_word`` from ``plan_last_word``, so row 10 stays out.

Supervision tests
-----------------

The reference model predicts the supervision generator in ``rsp_model_sup`` (``dv/tb/rsp_model_sup.svh``, with the frame bytes in ``dv/tb/rsp_model_sup_frame.svh``). From the edge that completes the ``SUP_CTRL`` write, it places a tick every ``SUP_INTERVAL`` x 400 core cycles. At each tick it lists the own frame of every enabled pair and, in RedBox modes, one proxy frame for every proxy node of the pair in table index order, pair 0 first. Each frame carries the next supervision count and the TLVs of the frame layout in the interface specification. The model places proxy nodes in its copy of the table by the learning rule of the proxy node table (set hash, lowest free way), so the order of the proxy frames is known.

A frame of a pair in HSR node mode is handed to the forwarding model as a redundant host frame of the pair at its tick, which gives both ring copies, the sequence number and the duplicate-table entry. Frames of PRP and RedBox pairs are formatted by ``on_wire`` with the tag or trailer of the pair. On reception the forwarding model treats a supervision frame as any tagged group frame, and it delivers the frame to the host only when the ingress port's bit of ``SUP_TO_HOST`` is set.

Every test checks that each predicted frame leaves each ring port of its pair exactly once, in order, byte for byte with a good FCS, and within a bound after its tick. It compares ``SUP_SENT0``, ``SUP_SENT1`` and ``SUP_LATE`` with the model, and ``SUPERVISION_RX`` of every port with the good supervision frames seen on its receive lines. tshark checks the path, version, sequence number, TLV types and addresses of every supervision frame sent, with its HSR tag or PRP trailer. The tests live in ``dv/tb/tests/supervision_tests.svh``.

.. list-table::
   :header-rows: 1

   * - Test
     - Nodes
     - What it checks
     - Source
   * - ``sup_ring``
     - 4
     - Both pairs of every node supervise with a 12 µs interval for three rounds, with starts 3 µs apart and a random destination byte per node. Host frames go out before and between the rounds, so supervision and host frames share each sequence counter. Node 2 sends supervision to the host from pair 0 only and node 3 from neither pair. The model checks every port of every node. Each host gets every other node's frames of each allowed pair exactly once, three per pair, and never its own. Own frames leave within 5 µs of their tick.
     - Supervision frames, HSR node forwarding
   * - ``sup_prp_pair``
     - 2
     - Pair 0 of two switches in PRP node mode, cabled port 0 to port 0 (LAN A) and port 1 to port 1 (LAN B). Node 0 supervises both pairs every 12 µs (pair 1 as an HSR node on PHY models) with ``SUP_TO_HOST`` clear, and node 1 supervises pair 0 every 14 µs. PRP frames carry TLV1 type 20 and a trailer of the port's LAN with the shared sequence number, and HSR frames the tag. Node 1 delivers each frame of node 0 once without its trailer, node 0 delivers none, and ``SUPERVISION_RX`` counts both copies on each LAN port.
     - Supervision frames, PRP node forwarding
   * - ``sup_redbox``
     - 1
     - Pair 0 as an HSR-SAN RedBox with three proxy nodes and pair 1 as an HSR-PRP RedBox with two, learned from interlink frames. Four rounds every 20 µs. A fourth proxy node of pair 0 is learned between the first and second tick, and ``PROXY_CTRL`` removes the entries of pair 1 between the second and third. Each round sends the own frame without TLV2 and then one frame per proxy node of the pair in table index order, TLV1 type 23 with the proxy address and TLV2 type 30 with the RedBox address. The late proxy node appears from the second round on and its learning frame takes a sequence number between the rounds. Pair 1 sends only its own frame from the third round on, and no supervision frame leaves an interlink or reaches the host.
     - Supervision frames, proxy node table
   * - ``sup_host_flood``
     - 1
     - ``LOCAL_QUOTA`` is 40 cells and the host sends 18 frames of 1,518 bytes to pair 0 as fast as it is let, while both pairs supervise every 20 µs for six rounds. At every tick the host still has frames waiting. No supervision frame is missing or late, each leaves within one maximum-size local frame on the wire (12,384 ns) plus 1.5 µs of its tick, the host frames leave whole and in order, and the sequence numbers on ports 0 and 2 together use every number from zero once.
     - Supervision frames, generator reserve, DR8

Assumptions
~~~~~~~~~~~

- A write applies from the cycle after the edge that completes it, so the model's ticks may lie one cycle ahead of the switch's. The tests accept a frame from the model's tick on and turn supervision off half an interval after the last tick, so this cycle never decides a round.
- The specification gives no bound from a tick to the wire. We allow 5 µs on an idle ring of four, 3 µs on the PRP pair, 8 µs for a RedBox round of up to five frames per pair, and one maximum-size local frame plus 1.5 µs under a host flood.
- The tests set the ``SUP_TO_HOST`` bits of both ports of a pair alike. The specification does not say whether a copy kept from the host on one port leaves the host free for the other copy of the same frame.
- The sequence counter and the supervision count are zero after core reset. ``sup_prp_pair`` and ``sup_redbox`` count every other frame that takes a sequence number, so they expect exact numbers from the first frame on.

Reconfiguration run
-------------------

The run holds the switch to the requirement that no frame is lost or duplicated on any port untouched by a change, over 1,000 random run-time reconfigurations at 80 % load. It is the test ``reconfig_run`` in ``dv/tb/tests/reconfig_tests.svh``, checked by the delivery model ``rsp_model_reconfig`` (``dv/tb/rsp_model_reconfig.svh``), and it needs ``NUM_NODES=4``. ``make reconfig`` runs the seeds of ``dv/tests/cases/reconfig_seeds.txt`` with 125 changes each, in parallel up to ``NPROC``, and prints the sums of the figures on a ``TOTAL reconfig`` line. Seeds 11 to 20 keep port 4 on GMII, and seeds 21 to 24 run with ``+reconfig_xg=1``, which puts port 4 of every node on its XGMII. Seeds 19, 20 and 24 add QuadBox changes. ``reconfig_short`` is the same run with 10 changes, and ``make test`` runs it with seeds 1 and 2, and with seed 3 and ``+reconfig_xg=1``. ``+changes=N`` sets the number of changes of either test, and ``+reconfig_stop_us=N`` starts no change later than N µs after the traffic starts, for a run that must fit a time limit. Such a run reports the changes it made and is not failed for making fewer.

Topology and configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~

Pair 0 of the four switches is a ring of four (port 1 of node k to port 0 of node k + 1). Pair 1 forms two networks of two nodes, {0, 1} and {2, 3}, cabled port 2 to port 2 and port 3 to port 3. The same cables serve as an HSR ring of two and as a PRP pair with LAN A on port 2 and LAN B on port 3. The interlink of pair 0 is a PHY model that plays four SAN nodes while its pair is a RedBox, and the interlink of pair 1 stays idle.

Every node starts as an HSR node on both pairs with every port enabled and cut-through on. The node address of node k is 00-15-4E-00-00-1k on pair 0 and 00-15-4E-00-00-2k on pair 1, and a change of address toggles bit 7 of the last byte. ``NET_ID`` is 0 on ring ports and k + 1 on the interlink of node k, so the ring frames of every HSR-PRP RedBox go to the interlinks of the others. ``LAN`` is set on port B.

Load
~~~~

Each node offers a share of the line time on each pair. The line time of a frame counts its bytes with the HSR tag, the FCS, 8 bytes of preamble and SFD and 12 bytes of gap, and the time to the next frame is drawn between 0.5 and 1.5 times the line time divided by the share. Frames are 40 to 600 bytes long, and one in 20 is 1,000 to 1,500 bytes long. On the ring of four, while another node's pair 0 is a RedBox, half the frames go to the node address of such a RedBox, which keeps them off its interlink. The other frames go 85 % to a group address (one in eight of them to the broadcast address) and 15 % to the node address of another node of the network.

.. list-table::
   :header-rows: 1

   * - Network
     - Share offered by each node
     - Bound
   * - ring of four
     - 35 %
     - A RedBox interlink gets every frame of the ring once except those for its own node address and those from its own SAN. With every node a RedBox that is 2.7 shares (five sixths of three other nodes' frames and a fifth of its own), or 95 % of its line rate with the tag counted.
   * - ring of two
     - 52 %
     - Each link carries the frames of both nodes, 96 % of its line rate with the unicasts of one.
   * - PRP pair
     - 93 %
     - Each LAN carries every frame of one node.

A ring link carries less than the sum of the shares, because the two copies of a frame stop where they meet, a ring port taken out breaks the ring for a while, and a network of two spends part of the time half converted. Two rules raise the offer where that costs nothing:

- While a ring port of pair 0 is out and no node of pair 0 is a RedBox, every node offers a third more on pair 0. The busiest link of the broken ring then carries three nodes' frames at four thirds of the share, as a link of the whole ring carries four.
- While a QuadBox joins networks, every node of the joined networks offers 0.95 times its share divided by the number of networks joined, because each ring then carries the other's frames. A node that is about to become a QuadBox lowers the offer of both its networks 5 µs ahead of its commit, so that frames queued at the old rate have left, and raises it again when the change that takes the QuadBox apart is done.

A RedBox sends 80 % of its share from the SAN nodes behind its interlink, untagged, with a proxy address as source and padded to 60 bytes, since those frames never come back to its own interlink. The run measures the busy share of each directed link from the transmit monitors over the whole time with traffic and prints the lowest, mean and highest of each pair, and the mean over the ring links of both pairs, on a ``MEASURE reconfig_load`` line. The same line gives the mean share that each node offered on each pair (``offered_pair0``, ``offered_pair1``), as the line time of the frames it handed over divided by the time with traffic. The transmit lines of the interlinks are measured in the same way and printed on the same line: the share of the interlink of pair 0 of each node over the whole time with traffic (``link_n0`` to ``link_n3``, and their lowest, mean and highest after ``link``), its share over the time its pair was recorded as a RedBox (``redbox_n0`` to ``redbox_n3``, with that time in ``redbox_us_n0`` to ``redbox_us_n3``), that share and time pooled over the four nodes (``redbox``, ``redbox_us``), and the highest share of the interlinks of pair 1 (``link_pair1_max``), which never carry traffic because pair 1 is never a RedBox. An interlink carries nothing while its pair is not a RedBox, so its share over the RedBox time shows how close to its line rate it runs. ``make reconfig`` sums the runs up on a ``TOTAL reconfig_load`` line, with the lowest and highest over all runs, the times summed, the means weighted by each run's time with traffic, and the RedBox shares weighted by their RedBox time.

Ring frames go ahead of local frames and every link is offered less than its line rate (but see the overload after a PRP pair becomes a ring of two, under Results), so the rules of the specification drop nothing, and the host sink is always ready. At the end ``DROP_CREDIT``, ``DROP_NOCELL``, ``DROP_QUOTA``, ``DROP_FULL``, ``TRUNCATED``, ``RX_OVERFLOW`` and ``TX_UNDERRUN`` of every port of every node must be zero. ``DROP_FLUSH`` counts copies dropped at a port taken out, which the change allows, and is printed.

Changes
~~~~~~~

Three loops make the changes at once: one on the ring of four and one on each network of two. Each waits 6 to 24 µs, draws a change and applies it, until the run has started its number of changes. So up to three changes overlap, always on different nodes or pairs.

.. list-table::
   :header-rows: 1

   * - Loop
     - Change
     - Share
   * - ring of four, node drawn at random
     - an HSR node becomes an HSR-SAN or HSR-PRP RedBox (ports 0, 1 and 4 alike), a RedBox becomes an HSR node or swaps to the other RedBox mode
     - 45 %
   * -
     - node address of pair 0 toggled
     - 25 %
   * -
     - port 0, 1 or 4 taken out, and put back by the next change of the loop
     - 30 %
   * - network of two
     - a ring of two becomes a PRP pair or back, both nodes committed at once
     - 45 %
   * -
     - node address of pair 1 of one node toggled
     - 25 %
   * -
     - port 2 or 3 of one node taken out, and put back by the next change of the loop
     - 30 %
   * - ring of four, with ``+reconfig_quadbox=1``
     - an HSR node on both pairs becomes a QuadBox (ports 0 to 5), or a QuadBox goes back to HSR, in one commit of both pairs
     - 40 %, drawn ahead of the others, and the network of two of that node then pauses

The shares are those of a draw. A port taken out is put back by the next change of its loop without a draw, so about a quarter of the changes take a port out and another quarter put one back, and a ring is broken for one wait and one change at a time.

A QuadBox change takes the lock of the node's network of two before it reads the configuration of pair 1, and it gives a QuadBox only when both nodes of that network are HSR nodes and the node has every port in service. Otherwise it toggles the node address of pair 0 instead. A QuadBox gives pair 1 the node address of pair 0, and taking it apart keeps that address. A network of two with a QuadBox gives its turns back to the ring loop, and once the ring loop has ended it takes the QuadBox apart itself.

A change writes ``PORT_CTRL``, ``NODE_ADDR_HI`` and ``NODE_ADDR_LO`` of the three ports of the pair as software would, then ``COMMIT`` with those three ports, and polls ``COMMIT`` and ``DOMAIN.ROUND0`` or ``ROUND1`` until both are clear. It then reads from the receive lines when each port took its new set (section Touched ports and the rule), and the next change of the pair waits 1 µs more. In 35 % of the changes the ``COMMIT`` write of the first node waits for a frame to start on a ring port of the pair and comes 100 to 500 ns after it, inside the frame, since every frame lasts at least 624 ns on the line. The run counts the commits that found a frame on those lines when the write was done (``mid_frame``). The other commits fall wherever the load puts them.

Touched ports and the rule
~~~~~~~~~~~~~~~~~~~~~~~~~~

A change touches the pair of each node it writes, and nothing else, and only while a port it names may still hold either set. Each port takes its new set at its first ingress frame boundary after the ``COMMIT`` write (interface specification, section Configuration and commit). The test reads that boundary from the frames on the port's receive lines once they are idle. A frame that starts before the write has ended, or up to 400 ns after it, may hold the old set until its end, and the port has taken the new set 400 ns after that end, or 400 ns after the write when no frame held it. The 400 ns cover the way from an SFD to the classifier and a decision after a frame's end. A change is open from the start of its ``COMMIT`` write to the last such time of the ports it names. A network of two that turns from HSR to PRP or back is open from the first of its two writes to the last port of either node, because it is half converted in between. Shadow writes are not included, since a shadow set changes nothing that forwarding sees. The rings of a QuadBox are joined from the ``COMMIT`` write that gives it until the last port has taken the set that takes it apart.

Each frame is judged at each node over two spans. The node decides the frame within its span, which runs from the frame's first copy on a receive line of the node to 1 µs after its last copy on a receive line or at its host. At the source the span starts when the frame was taken in (its first beat at the host port, or its SFD on the receive lines of the interlink), and the frame is decided within 400 ns after its last beat or end, as the reference model takes it for host frames. A copy queued after the decision leaves as it was decided unless a change takes its port out and flushes it (``DROP_FLUSH``). The held span therefore goes on to the frame's last copy out of the node, or to the time by which a copy the node owes would have left (below). A change touches the frame at a node when the span meets the time the change is open, or when the held span meets it and the change takes a port out of service. A QuadBox stands over a span when its rings are joined for the whole span and no change of its node is open within it. A node that saw no copy takes the held span of the node before it on a path as both its spans, or the frame's window when no path reaches it. The window runs from the time the test handed the frame over to 2 µs after its last good copy anywhere, and is at least 5 µs long, or 30 µs for a frame seen nowhere. It also bounds the networks that a frame may reach through a QuadBox. The paths of a frame start from the source's spans without the copies that come back to it, so that a change of the source after the frame has left does not make its paths unclean. The copies that come back to the source are judged over its whole span.

A port may still have held a copy that it never sent at these places:

- The copies of a host or interlink frame into the ring ports of its own pair are local traffic, which waits behind every ring copy and leaves each port in the order it was queued. Such a copy was queued at the latest until the next frame of the same stream (the node's host frames, or the frames of its interlink) left that port.
- The copy of a host frame to its own node's interlink is local traffic too. It is judged over at least 30 µs and until the next host frame of that node left the interlink.
- A ring copy is owed by the ring port opposite the one it came in on, unless a copy also came in on that port, the port is out of service or the frame is for the node alone. An interlink is owed the frames that its RedBox passes to it. Ring copies leave a port in about the order their frames reached the node, so an owed copy that never left counts as held until the first departure from that port of a ring copy that reached the node more than one longest frame (12.5 µs) after this frame did.

The destinations of a frame are the host of every node, for frames received on a port of each pair, and the interlink of every node. The host of a standing QuadBox is one destination for both rings.

For every frame and every destination whose pair is untouched at its node:

- it gets at most one copy,
- it gets none when it does not take the frame under its own configuration (a host takes a group frame and one for its node address, an interlink takes frames not for the node address when its pair is a RedBox and the interlink is enabled),
- it gets exactly one when the source's pair is untouched and a clean path exists. On the ring of four a path is clean when, in one direction, every node from the source to the destination is untouched, the ports on the path are enabled at both ends of each cable, and no node between them takes the frame as its own unicast. On a network of two a path is clean when both nodes are HSR nodes or QuadBoxes, or both PRP nodes, and one cable has both its ports enabled. A standing QuadBox on a clean path sends the frame on into both ports of its other ring, unless the frame is for its node address, and the paths go on from there. The host frames of a standing QuadBox start into both rings. No path passes a node whose node address is the frame's source. A RedBox's host frame to its own interlink and a SAN frame to the RedBox's own host need no path,
- otherwise it may get the frame or not.

Besides, no good copy of a frame leaves a GMII port of an untouched pair more than once (a port of the other pair is left out while a QuadBox joins or parts within the frame's window), and no frame reaches a host or interlink of another network unless a QuadBox joined that network to the frame's own, directly or through the ring of four, during its window. The configuration of each node is taken at the start of its span, so any number of ports may be out at once. The loops still keep at most one port out per network and put it back soon, so that most frames keep a path.

Two cases leave a destination open although its pair is untouched, because a change of another node decided the frame's fate there:

- A frame between an HSR node and a PRP node of a network of two carries no tag or trailer that the other node can use, so each of its copies may be delivered. The source's modes are taken at both ends of its span and after every change of its pair open within the span, and the destination's at both ends of its own span. A node whose network has just turned from PRP into a ring of two can decide a frame as an HSR node and send it tens of microseconds later (see the overload under Results), when the network may be a PRP pair again.
- The test sends from a node's new address only when the change is done. A host frame sent in between comes back to its own node as another node's frame and may reach its host.

A destination of a touched pair may lose the frame. It must still get at most one copy, and the pair's GMII ports must still send at most one good copy, unless a change open within its span gave the pair a new mode, node address or QuadBox membership. Only those changes advance the epoch, so a port taken out or put back leaves the duplicate table's entries in force. After a change of epoch the run only counts the destinations that got a frame more than once (``touched_twice``), which the specification allows in two ways: an entry of an earlier epoch never discards a frame, so a node whose address or mode has just changed can deliver a frame again, and while a network of two is half HSR and half PRP, each node gets both copies of the other's frames without a usable tag or trailer and delivers both. A frame that a node sent on pair 1 just before it became a QuadBox comes back with a source that is no longer the node address and an entry of the old epoch, so it crosses into the ring of four and reaches the hosts there.

Checks and figures
~~~~~~~~~~~~~~~~~~

The test fails on any lost, duplicated or stray frame, a frame seen that was never sent, a copy with a bad FCS, a drop counter above zero, fewer changes than asked, no commit inside a frame in a run of ten changes or more, or when fewer than a quarter of the destinations that may take a frame were held to the exactly-once rule. Every run prints ``MEASURE reconfig`` with the changes, frames, frames with at least one destination held to the rule (``frames_held``), destinations held to it (``checked``), ``lost``, ``duplicated``, ``stray``, destinations left open by a change (``open``), ``touched_twice``, ``mid_frame``, the drops and ``DROP_FLUSH``. A note in the log splits the open destinations into those at a touched node or in a half converted network, those of a touched source, and those without a clean path.

Results
~~~~~~~

``make reconfig NPROC=3`` ran the ten seeds on this tree, three at a time beside the jobs of other worktrees, at machine load averages of about 20 to 45 on eight cores. Every seed passed.

.. list-table::
   :header-rows: 1

   * - Seed
     - Verdict
     - Changes
     - Frames (held)
     - Destinations held to the rule
     - Lost, duplicated, stray
     - ``DROP_FLUSH``
     - Extra copies after a change of epoch
     - Commits inside a frame
     - Wall time (s)
   * - 11
     - passed
     - 125
     - 1,525 (1,079)
     - 2,321 of 3,683 (63 %)
     - 0, 0, 0
     - 36
     - 164
     - 43
     - 237
   * - 12
     - passed
     - 125
     - 1,508 (1,050)
     - 2,125 of 3,455 (62 %)
     - 0, 0, 0
     - 41
     - 149
     - 44
     - 216
   * - 13
     - passed
     - 125
     - 1,475 (938)
     - 1,618 of 2,946 (55 %)
     - 0, 0, 0
     - 50
     - 238
     - 51
     - 243
   * - 14
     - passed
     - 125
     - 1,507 (1,001)
     - 1,678 of 2,931 (57 %)
     - 0, 0, 0
     - 54
     - 196
     - 47
     - 253
   * - 15
     - passed
     - 125
     - 1,461 (964)
     - 1,629 of 2,980 (55 %)
     - 0, 0, 0
     - 42
     - 241
     - 33
     - 232
   * - 16
     - passed
     - 125
     - 1,465 (1,021)
     - 1,879 of 3,092 (61 %)
     - 0, 0, 0
     - 31
     - 189
     - 42
     - 250
   * - 17
     - passed
     - 125
     - 1,384 (884)
     - 1,678 of 3,135 (54 %)
     - 0, 0, 0
     - 28
     - 154
     - 39
     - 212
   * - 18
     - passed
     - 125
     - 1,504 (966)
     - 1,618 of 2,966 (55 %)
     - 0, 0, 0
     - 50
     - 173
     - 43
     - 196
   * - 19 (QuadBox)
     - passed
     - 125
     - 1,424 (1,009)
     - 2,098 of 3,536 (59 %)
     - 0, 0, 0
     - 23
     - 189
     - 48
     - 257
   * - 20 (QuadBox)
     - passed
     - 125
     - 1,426 (958)
     - 1,726 of 3,053 (57 %)
     - 0, 0, 0
     - 22
     - 193
     - 52
     - 195

Over the ten seeds the run made 1,250 changes (1,000 on seeds 11 to 18 without QuadBox changes) and sent 14,679 frames, of which 9,870 had a destination held to the rule. It held 18,370 of 31,777 destinations (58 %, 54 to 63 % per seed) to the exactly-once rule and found no frame lost, duplicated or stray, no drop counter above zero and 377 copies flushed. 442 commits fell inside a frame. Of the 13,407 destinations left open, 8,942 were at a node touched by a change or in a half converted network of two, 2,325 belonged to frames whose source was touched, and 2,140 had no clean path. The busy share of the links, as the mean over each pair's eight directed ring links over the time with traffic, the share of the interlinks of pair 0 over the whole time and over their RedBox time, and the share that each node offered, were:

.. list-table::
   :header-rows: 1

   * - Seed
     - Ring of four
     - Networks of two
     - All ring links
     - Interlinks of pair 0 over the run
     - Interlinks of pair 0 as RedBoxes
     - Offered per node, pair 0 and pair 1
   * - 11
     - 0.858 (0.827 to 0.923)
     - 0.836 (0.768 to 0.924)
     - 0.847
     - 0.622 (0.513 to 0.701)
     - 0.934 (0.886 to 0.966)
     - 0.360 and 0.721
   * - 12
     - 0.809 (0.750 to 0.876)
     - 0.840 (0.763 to 0.888)
     - 0.824
     - 0.608 (0.324 to 0.800)
     - 0.840 (0.794 to 0.933)
     - 0.349 and 0.710
   * - 13
     - 0.815 (0.719 to 0.960)
     - 0.828 (0.774 to 0.914)
     - 0.821
     - 0.300 (0.215 to 0.418)
     - 0.742 (0.632 to 0.998)
     - 0.350 and 0.670
   * - 14
     - 0.826 (0.765 to 0.883)
     - 0.858 (0.815 to 0.920)
     - 0.842
     - 0.288 (0.096 to 0.414)
     - 0.711 (0.615 to 0.802)
     - 0.346 and 0.704
   * - 15
     - 0.848 (0.778 to 0.918)
     - 0.827 (0.779 to 0.904)
     - 0.837
     - 0.418 (0.000 to 0.761)
     - 0.841 (0.796 to 0.885)
     - 0.360 and 0.704
   * - 16
     - 0.839 (0.720 to 0.944)
     - 0.855 (0.800 to 0.911)
     - 0.847
     - 0.436 (0.149 to 0.627)
     - 0.883 (0.774 to 0.960)
     - 0.357 and 0.703
   * - 17
     - 0.825 (0.658 to 0.936)
     - 0.841 (0.761 to 0.900)
     - 0.833
     - 0.466 (0.341 to 0.709)
     - 0.844 (0.770 to 0.963)
     - 0.364 and 0.683
   * - 18
     - 0.818 (0.737 to 0.881)
     - 0.867 (0.809 to 0.910)
     - 0.843
     - 0.358 (0.253 to 0.517)
     - 0.776 (0.696 to 0.860)
     - 0.356 and 0.756
   * - 19 (QuadBox)
     - 0.791 (0.672 to 0.858)
     - 0.830 (0.759 to 0.889)
     - 0.811
     - 0.437 (0.211 to 0.657)
     - 0.861 (0.742 to 0.982)
     - 0.261 and 0.553
   * - 20 (QuadBox)
     - 0.780 (0.699 to 0.905)
     - 0.844 (0.727 to 0.928)
     - 0.812
     - 0.260 (0.100 to 0.524)
     - 0.824 (0.805 to 0.907)
     - 0.262 and 0.618

``make reconfig`` summed the run up on these lines:

.. code-block:: text

   TOTAL reconfig runs=10 changes=1250 frames=14679 frames_held=9870 checked=18370 lost=0 duplicated=0 stray=0 open=13407 touched_twice=1886 mid_frame=442 drops=0 flushed=377 wall_s=860
   TOTAL reconfig_load runs=10 pair0 min=0.658 mean=0.819 max=0.960 pair1 min=0.727 mean=0.842 max=0.928 all_mean=0.831 time_us=11564.9 offered_pair0=0.333 offered_pair1=0.678 link min=0.000 mean=0.416 max=0.800 link_n0=0.387 link_n1=0.355 link_n2=0.431 link_n3=0.491 link_pair1_max=0.000 redbox=0.835 redbox_us=22725.0 redbox_n0=0.848 redbox_us_n0=5225.7 redbox_n1=0.860 redbox_us_n1=4687.0 redbox_n2=0.819 redbox_us_n2=6007.3 redbox_n3=0.820 redbox_us_n3=6805.1

Weighted by each run's time with traffic, the ring of four was 81.9 % busy on average, the networks of two 84.2 % and all ring links together 83.1 %, so the requirement of links at least 80 % busy on average over the run is met on every network. The two seeds with QuadBox changes stay just below 80 % on the ring of four (79.1 and 78.0 %), because each node offers a little less than half its share while a QuadBox stands. The interlinks of pair 0 were 83.5 % busy over the time their pair was a RedBox and 41.6 % over the whole time with traffic, and the interlinks of pair 1 carried nothing.

Forwarding sends every tagged ring frame that is not for a RedBox's node address to its interlink, and a unicast passes every node of the ring in one of its two directions. At the earlier offer (a share of 27.5 %, the frames of the ring addressed as on the other networks and 55 % of a RedBox's share from its SAN) the interlinks therefore ran near their line rate before the ring links did, and the ring of four reached only 77.7 %. Frames for a RedBox's own node address and frames from its own SAN stay off its interlink, which lets the present offer load the ring further. With the earlier delivery model, which counted a node's pair as touched over a frame's whole window, this offer held only 21.5 to 37.2 % of the destinations per seed and failed the check of a quarter on seeds 17 and 18.

A first run of these seeds on this tree failed seed 20. Node 1 sent two group frames on pair 1 while its network turned from a PRP pair into a ring of two. It decided them as an HSR node, held them for 37 µs in the overload described below, and sent them with their HSR tags after the network had turned back into a PRP pair, so node 0 delivered both copies of each as frames without a trailer. The specification allows this, and the model has left such frames open since (section Touched ports and the rule). The run above was made after that change. The other nine seeds had passed the first run with the same figures.

The test sets each node's offer from the configuration it has recorded, and a change of a network of two records the new mode only when its last commit and epoch round are done. When a PRP pair turns into a ring of two, both nodes are HSR nodes before that and still offer the PRP share of 93 %, so the links of the new ring are offered up to about 1.8 times their line rate for several microseconds. The queues absorb this without a drop, but the local copies of that ring then wait for tens of microseconds, and the busy shares of the networks of two include these bursts.

``reconfig_short`` seeds 1 and 2 (``make test-only ONLY=reconfig_short``) on this tree made 20 changes with 253 frames, held 349 of 486 destinations to the rule and found none lost, duplicated or stray. Their links were 0.946 and 0.836 busy on the ring of four, 0.815 and 0.831 on the networks of two, and 0.881 and 0.833 over all ring links, with 0.41 offered per node on pair 0. Seed 1 had one RedBox, whose interlink was 95.2 % busy over its RedBox time of 72 µs.

Assumptions
~~~~~~~~~~~

- The specification gives no bound on how long a commit takes. The run allows 200,000 core cycles for a commit and its epoch round.
- The specification gives no time from a frame's SFD on the receive lines to its first word at the classifier, which decides the set it is handled under, nor from a frame's end to its last decision. The run allows 400 ns for each, as the reference model does, and takes a local frame as decided by 400 ns after its last beat or its end.
- A copy queued for a port is taken to leave as it was decided whatever the port adopts later, unless the new set takes the port out. The specification says so for the frame's own handling and for the flush, not in as many words for a queued copy whose port changes its mode or node address.
- Unicasts to proxy nodes are not sent. Whether the ring copy of such a frame goes on past the RedBox depends on whether the RedBox has learned the proxy yet, which the delivery model does not follow.

PTP across the 10 Gb/s interlink
--------------------------------

These tests run port 4 on its XGMII and live in ``dv/tb/tests/xg_ptp_tests.svh`` and ``dv/tb/tests/xg_link_tests.svh``. Each switch is brought up as ``ring_start`` does, with ``XG_CTRL.ATTACH`` set between the init phase and the first commit, and the model times port 4 at 0.8 ns a byte. The XGMII PHY model stands in for the 10 Gb/s network behind port 4, and the PTP peer model can answer behind it. Its responses start in lane 0 of the word after a receive edge, so the peer knows the edge and lane at which the switch samples the SFD.

The interlink drops every frame in HSR node mode, so every test that needs frames through port 4 makes pair 0 an HSR-SAN RedBox. The load on port 4 is built as follows:

- Two proxy nodes behind port 4 are learned first, and frames between them fill the receive side at line rate, 60 % of them 64 to 69 bytes long with FCS (the worst length for the buffer slots), 30 % up to 404 bytes and 10 % up to 1,518 bytes. The RedBox takes them into the buffer and sends them nowhere.
- The host sends to port 4 alone (``TDEST`` 12) as fast as ``s_axis`` takes frames, and ring frames add to that.

The host writer takes idle buffer slots after port 4, so the host alone can keep the transmit side of port 4 near line rate while the GMII ports leave their slots idle. Each run prints the busy share of both directions of port 4 (preamble and a 12-byte gap counted with every frame) and fails when the receive side fell below 90 %. The transmit side is printed and not held to a figure, because it depends on the other ports' traffic.

Every run with load also requires ``TX_UNDERRUN``, ``RX_OVERFLOW``, ``DROP_NOCELL``, ``DROP_QUOTA``, ``TRUNCATED``, ``DROP_FULL`` and ``DROP_CREDIT`` to be zero on every port, and every frame on every transmit line to end with a good FCS.

.. list-table::
   :header-rows: 1

   * - Test
     - CI form (full form)
     - What it checks
     - Source
   * - ``tc_xg_phase``
     - ``+syncs=160 +held=8`` (600 and 24)
     - One-step and two-step Syncs cross from port 0 to port 1 and back by cut-through while port 4 runs under the load above and ring frames cross pair 1 at line rate both ways, so that only port 5 leaves its buffer slots idle. The receive clocks of ports 0 and 1 are 100 ppm off the core clock in opposite senses, so their edges drift 0.1 ns per µs through the 16-cycle round (40 ns). Each Sync starts at whichever of the next five receive edges puts its SFD into the 0.5 ns bin of the round hit least so far, counted from the core clock edge that released reset. The run fails unless every one of the 80 bins holds a Sync SFD, every Sync leaves both the other ring port and port 4 with its correctionField within ±5 ns of the model's residence time, and nothing underruns.
     - DR14
   * - ``tc_xg_check``, ``tc_accuracy_xg``
     - 300 (10,000)
     - One-step Syncs from the ring on ports 0 and 1 leave on the other ring port and on port 4, and one-step Syncs of a master behind port 4 leave on both ring ports, half of all Syncs each way and a third with VLAN. Syncs are 0.7 to 1.4 µs apart, so the ring ports stay below line rate. Ring and XGMII clocks are at +100 and -100 ppm, ports 0, 1 and 4 have different ``LINK_DELAY``, and bursts of 1,514-byte host frames to each of ports 0, 1 and 4 alone come in between. They take no sequence number, because the order in which a host frame and an interlink Sync decided close together take theirs is not specified. Then 8 (40) two-step Syncs from behind port 4 are held for Follow_Ups 0.5 to 30 µs later. Every copy is held to the model's residence time within ±5 ns, and the worst error is printed for each direction (``ring_to_ring``, ``ring_to_xg``, ``xg_to_ring``).
     - Transparent clock across the 10 Gb/s interlink
   * - ``xg_sync_burst``
     - as the full form
     - 300 Syncs, half from a master behind port 4 at 10 Gb/s with no spacing and half from the ring ports, with 1,514-byte host frames to ports 0, 1 and 4 alone every 25 Syncs. Queue limits may drop copies here, so the model is not used. Every frame on ports 0 and 1 must have a good FCS, every copy bound for them must have left or been counted in ``DROP_FULL`` there or ``DROP_QUOTA`` of port 4, and every interlink Sync on a ring port must carry its wire residence time within ±5 ns.
     - Transparent clock and egress under an interlink Sync burst
   * - ``latency_xg_idle_quick``, ``latency_xg_idle``
     - every 97th size (every size)
     - The sweep of ``latency_idle`` from 64 to 1,522 bytes on ports 0 to 1 and 2 to 3, and one-step Syncs the other way, while port 4 runs under the load above. Every cut-through copy must be under 1 µs SFD to SFD.
     - Cut-through latency with port 4 at 10 Gb/s
   * - ``latency_xg_load_quick``, ``latency_xg_load``
     - 12 ring frames (200)
     - The run of ``latency_load``, with host frames to port 4 alone between the maximum-size host frames to the ring and the receive side of port 4 at line rate. A ring frame may wait behind one maximum-size local frame and no longer.
     - Ring frame under local load with port 4 at 10 Gb/s
   * - ``pdelay_xg``, ``pdelay_xg_two_step``
     - as the full form
     - Peer delay on port 4 against a one-step (two-step) peer behind the XGMII, with a cable of 5 to 200 ns and the XGMII clocks at +100 and -100 ppm. The peer also sends requests every 9 µs. After 14 intervals of 20 µs the link delay is valid and within ±2.5 ns (±3 ns for the two-step peer) of the cable. Every response of the switch carries its turnaround within ±2.5 ns of the wire times, and the counters equal what crossed the wire.
     - Peer delay on the 10 Gb/s link
   * - ``xg_fault``
     - ``+long_us=40`` (300)
     - Described below.
     - DR17
   * - ``reconfig_short`` seed 3, ``reconfig_run`` seeds 21 to 24
     - 10 changes (125 each)
     - The reconfiguration run with ``+reconfig_xg=1``: port 4 of every node is on its XGMII, and the SAN frames of a RedBox come in at 10 Gb/s. Seed 24 adds the QuadBox changes.
     - Reconfiguration with port 4 at 10 Gb/s

Link faults
~~~~~~~~~~~

``xg_fault`` runs one switch with pair 0 as an HSR-SAN RedBox, peer delay on port 4 every 50 µs against a one-step peer behind the XGMII, ``IRQ_MASK`` enabling ``LINK_FAULT`` alone, and ring Syncs and host frames queued for port 4 throughout. The faults come in this order, each once the state is back to OK:

- 3 local fault sequences, which make no fault, and 12 remote fault sequences 40 idle columns apart, which make one,
- a local and a remote fault of 7 columns between frames,
- a long local and a long remote fault that start 200 ns into a 1,514-byte frame on the transmit lines,
- a local and a remote fault of 12 µs that start 400 ns into a 1,500-byte frame on the receive lines,
- a long local fault between frames,
- 20 µs of local fault followed at once by 20 µs of remote fault.

For each fault the test checks ``XG_STATUS`` inside and after it, one count in ``XG_LOCAL_FAULTS`` or ``XG_REMOTE_FAULTS``, ``IRQ_STATUS.LINK_FAULT`` and the ``irq`` pin at entry and at exit (cleared by its W1C write each time), one ``RX_GMII_ERR`` for a received frame cut by the fault, and that a host frame queued after the fault leaves port 4 within 30 µs. Inside a long fault, from 2 µs after its start to 2 µs before its end, the transmit lines must carry a remote fault sequence in every column while local fault is received, idle in every word while remote fault is received, and no start in either case. At the end every frame handed to port 4 (the ring Syncs, the host frames to port 4 and the Pdelay frames the switch sent there) must have left it whole or been drained: ``TX_FRAMES`` equals the good frames on the wire, ``XG_TX_DRAINED`` equals the rest, and the frames seen on the wire without a terminate are at least the two cut on purpose and at most one for each entry into a fault state. Every Sync that left port 4 is held to its wire residence time within ±5 ns, and the link delay of port 4 is within ±2.5 ns of the cable.

Measurements
~~~~~~~~~~~~

``make latency`` runs ``latency_xg_idle`` and ``latency_xg_load`` with the other latency runs, ``make tc-accuracy`` runs ``tc_accuracy_xg``, and ``make reconfig`` runs seeds 21 to 24 with the others.

.. list-table::
   :header-rows: 1

   * - Run
     - Target
     - Result
   * - ``latency_xg_idle``
     - under 1 µs for every size, with and without VLAN, port 4 at 10 Gb/s
     - worst 528 ns (``data``) and 544 ns (``data_vlan``), 1,459 sizes each, 568 ns (``sync``) and 592 ns (``sync_vlan``), 200 Syncs each, with port 4 busy 1.000 of the time receiving and 0.999 sending
   * - ``latency_xg_load``
     - under 1 µs plus one maximum-size local frame (13,384 ns)
     - worst 13,096 ns (``data``) and 12,888 ns (``data_vlan``) over 100 ring frames each, port 4 busy 1.000 receiving and 0.151 sending
   * - ``tc_accuracy_xg``
     - within ±5 ns in both directions through port 4, at ±100 ppm
     - worst 2.487 ns over 20,080 copies: 2.455 ns ring to ring (5,010), 2.487 ns ring to port 4 (5,010), 2.464 ns port 4 to ring (10,060), and 2.314 ns over the 80 copies of two-step Syncs held up to 29.3 µs

Every run passed. The figures come from one run of each at seed 1 on this tree's RTL: ``make latency`` and ``make tc-accuracy`` on two job slots, on a machine shared with other jobs. ``latency_xg_idle`` took 673 s of wall time, ``latency_xg_load`` 161 s and ``tc_accuracy_xg`` 244 s. The full form of ``tc_xg_phase`` (``make test-only ONLY=tc_xg_phase LIST=dv/tests/cases/top_full.txt``) hit all 80 bins with 600 one-step and 24 two-step Syncs, and its worst error was 2.442 ns over 1,248 copies (2.428 ns over the 624 copies to port 4), with port 4 busy 1.000 receiving and 0.884 sending.

Other runs on this tree, each once with ``make test-only``:

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``pdelay_xg`` (seed 1)
     - link delay 84.214 ns against a cable of 83.873 ns, last sample 83.908 ns
   * - ``pdelay_xg_two_step`` (seed 2)
     - link delay 117.819 ns against a cable of 117.641 ns, last sample 118.017 ns
   * - ``xg_fault``, CI form
     - Of 421 frames handed to port 4, 238 were sent and 183 drained, 2 of them cut on the wire. The 149 Syncs on port 4 were within 2.229 ns, and the link delay was 43.821 ns against a cable of 43.700 ns.
   * - ``xg_fault``, full form
     - Of 1,138 frames handed to port 4, 242 were sent and 896 drained, 3 of them cut on the wire. The 150 Syncs on port 4 were within 2.225 ns, and the link delay was 43.269 ns against a cable of 43.700 ns.
   * - ``reconfig_run`` seeds 21 to 24
     - 500 changes, 5,859 frames and 7,508 destinations held to the rule, none lost, duplicated or stray, no drop, and 181 copies flushed at ports taken out (855 s of wall time on two slots). Pooled over the four runs, the interlink of a RedBox was busy 0.086 of its 10 Gb/s line over 9,575 µs of RedBox time, since the ring paces its traffic.
   * - ``xg_sync_burst``
     - passes, worst error 2.463 ns over 300 Syncs, no copy dropped at a full queue and no Sync over the quota. It had failed on the hold check at port 0's tagger input until cut-through copies carried their own sequence number (Forwarding decisions, section Egress actions).

Assumptions
~~~~~~~~~~~

The specification leaves these points open to the tests above:

- The link-fault state follows four sequences "within 128 columns". The state diagram of IEEE 802.3 clause 46 restarts its column count at every sequence instead, so four sequences with gaps under 128 columns are enough there. The test uses only runs that both readings decide alike.
- The time the receive link-fault state and the transmitter take to follow the line is not given. The test reads ``XG_STATUS`` 150 ns into a fault of 7 columns, and leaves 2 µs at each end of a long fault out of the check of the transmit lines.
- A fault of 7 columns changes the state twice between two reads, so the test expects ``LINK_FAULT`` set once for both changes.
- "No frame waits for a timeout" is read as: a frame queued for port 4 after a fault leaves within 30 µs, which is more than the queue ahead of it needs at 10 Gb/s.
- A Pdelay_Req drained by a fault gets no answer, so ``PD_RESP_MISSED`` is not checked in ``xg_fault``.

Tests of the faults of release 1.1
----------------------------------

Each fault found in release 1.1 (Design review, section Faults found in release 1.1) has a test that was run on the RTL of release 1.1 and failed, and passes on this tree. The top-level tests were written from the interface specification without reading the RTL, and the unit cases beside the fix. A test whose unit port changed (``unit_tc``) ran against release 1.1 in a copy of its testbench without the new connection.

.. list-table::
   :header-rows: 1

   * - Test
     - Release 1.1
     - This tree
   * - ``lsdu_cut_through``
     - every cut-through copy of a frame with a wrong LSDU size left with a good FCS (29 of 29 in HSR node mode, 26 of 26 in HSR-SAN RedBox mode and on each of ports 1 to 3 of the QuadBox)
     - passes at seeds 1 to 3, every such copy with the complement of its FCS
   * - ``unit_classifier``
     - 468 failed checks, the eof assertion fired 437 times
     - passes, 437 frames ended errored for their LSDU size alone
   * - ``bmc_storm_live_gm``
     - pair 0 left SLAVE at 56 of 115 samples (worse senders every 6 µs), and at 6 to 23 of 115 in the first form of the test (every 8 µs)
     - passes, SLAVE at all 115 samples with 16 Announces of the storm dropped
   * - ``bmc_bucket_resize``, ``bmc_bucket_rate``, ``bmc_reenable``
     - the bucket limit assertion on every port, 221 drops where 50 or 51 were due at ``TICKS`` 1, and 24 holdoff assertions
     - pass
   * - ``unit_bmc``
     - 8 failed checks of the storm cases (230 of 240 Announces of known or leading senders dropped), the resize assertion, and 7 failed refill settings with 500 refill period assertions
     - passes
   * - ``tx_reset_sync``, ``tx_reset_sync_xg``
     - port 1 idle 5.5 to 20.0 µs after 8 of 10 resets and a 36-byte runt, port 4 idle 4.5 to 20.2 µs after 6 of 10 and a 20-byte runt
     - pass, worst idle after a reset 832 ns and 883 ns, correctionField error at most 2.2 ns
   * - ``unit_tc``
     - 22 underruns and 304 stalled frames in the transmit reset phase
     - passes, 5,239 checks
   * - ``unit_afifo``
     - 64 to 101 failures at each of seeds 1 to 5, stale words of the previous lap read, and 4 to 10 cut frames a seed ending good with a stale tail
     - passes at seeds 1 to 12
   * - ``pdelay_rx_reset_late``, ``unit_pdelay``
     - ``PD_RESP_MISSED`` +0 and a 323 ns sample in the filter, and 578 failed unit checks
     - pass, the exchange missed and its sample dropped
   * - ``time_set_exact``
     - 16 of 35 snapshots 1 ns low (1,004 ns where 1,005 ns was due 4 cycles after the set)
     - passes, 0 of 35 off
   * - ``time_seconds_wrap``
     - the time base checker's ``a_ptp_never_back`` failed at the wrap
     - passes, 0.000000402 s read 203 cycles after the set

The servo testbench took its rate check from a single reading of ``freq_adj`` after 158 Sync pairs. With the exact set, the servo's step lands half a nanosecond nearer, the loop takes another path and that reading missed 3 % of 30 ppm. The check now takes the rate of the residence counter, which runs at ``freq_adj`` and is never slewed, over 2,000 Sync pairs after the lock, within the same 3 % (servo note, section Verification). With the integrator gain zeroed, its sign reversed or its shift ignored in a copy of the servo, the check fails.

Tests of the faults of release 1.1.1
------------------------------------

The fault found in release 1.1.1 (Design review, section Faults found in release 1.1.1) has tests that were run on the RTL of release 1.1.1 and failed, and pass on this tree. The top-level tests were written from the interface specification without reading the RTL, and the unit cases beside the fix.

.. list-table::
   :header-rows: 1

   * - Test
     - Release 1.1.1
     - This tree
   * - ``pdelay_refused_reset``
     - 4 errors: ``PD_RESP_MISSED`` +2 and the link delay invalid at the tick that ends the refused exchange with ``PD_LOST_LIMIT`` 2, and with the reset value 3 the link delay invalid after two missed exchanges
     - passes, one miss for the exchange and the link delay invalid only at the third
   * - ``pdelay_miss_orders``
     - 12 errors at each of seeds 1 to 3, in phases a, c and d (+2 after one refused and reset exchange, +4 after two)
     - passes at seeds 1 to 3
   * - ``unit_pdelay``
     - 40 failed checks in the directed exchanges (refusal then reset, refusal and reset in one cycle, refusal, second response and reset). With the new gate taken off a copy of the mended unit, ``a_one_miss`` fired at each of their three ticks
     - passes in the simulator and in Verilator

``pdelay_refused``, the same exchange without the reset, passes on both. In a sweep by hand of the reset time from 0.9 µs to 15 µs after the refused request in 8 ns steps, release 1.1.1 counted the exchange twice at every point from 1,760 ns on, and this tree counted it once at all 112 points.

Continuous integration
----------------------

``.ci/run`` calls ``make ci``. It runs ``make lint`` and ``make elab`` first (about 35 s together, one after the other), so that a lint error stops the run at once. Then ``make ci-long`` hands everything else to the test runner, ``dv/run_tests.py``, which keeps ``NPROC`` job slots busy (one per core by default). Each unit testbench and top-level test takes one slot. Four make targets run as steps of the same runner, each in the slots it keeps busy:

.. list-table::
   :header-rows: 1

   * - Step
     - Slots
     - Runs
   * - ``formal``
     - ``FORMAL_JOBS`` (3)
     - ``make formal``, three proof tasks at once
   * - ``servo-model``
     - 1
     - ``make servo-model``
   * - ``mutants``
     - ``MUTANT_JOBS`` (3)
     - ``make mutants`` with ``NPROC`` set to ``MUTANT_JOBS``
   * - ``coverage``
     - ``COV_JOBS`` (3)
     - ``make coverage`` over the subset ``dv/coverage/cov_ci.txt``, with ``NPROC`` set to ``COV_JOBS``

The runner never starts more jobs than it has slots, and no step waits for the tests to end. Note that the equivalence proof of mutant row 58 runs two solver jobs in one of the mutants' slots.

CI forms of long tests
~~~~~~~~~~~~~~~~~~~~~~

CI runs the longest tests in a shorter form. Such a test takes a frame, round or trial count from a plusarg in its row of ``dv/tests/cases/top_tests.txt`` (``test_count`` in ``dv/tb/tests/rsp_test_util.svh``) and runs its full count without one. The CI form makes the same checks on less stimulus, and a check on the number of frames, cuts or trials counts those of the run. The full forms are the rows of ``dv/tests/cases/top_full.txt``, which ``make test-full`` runs outside CI. Both ``make ci`` and ``make test-full`` must pass before a release. ``make test-only ONLY=NAME LIST=dv/tests/cases/top_full.txt`` runs one full form.

.. list-table::
   :header-rows: 1

   * - Test
     - CI plusargs
     - CI form, with the full form in parentheses
   * - ``quadbox_ring``
     - ``+rounds=4``
     - 4 rounds of traffic from every host (16)
   * - ``quadbox_r3``
     - ``+cuts=1``
     - one frame cut after 200 bytes (three, cut after 200, 700 and 1,300 bytes)
   * - ``quadbox_r4``
     - ``+rounds=3``
     - 3 rounds before the break and 2 after it is mended (10 and 6), with the 10 rounds across the break kept
   * - ``quadbox_sync``
     - ``+syncs=6 +two_step=2 +rounds=1``
     - 6 one-step and 2 two-step Syncs after one round of traffic (16, 6 and 4 rounds)
   * - ``quadbox_commit``
     - ``+rounds=1``
     - one round before and after the two commits (4), with the 8 rounds across each commit kept
   * - ``gen_two_step``
     - ``+measured=8``
     - 8 Sync intervals measured in each mode (20), with the 30 settling intervals kept
   * - ``dup_close_copies``
     - ``+frames=4``
     - 4 frames, with the copies 0 and 2 ns apart (8 frames, 0 to 6 ns)
   * - ``tc_xg_phase``
     - ``+syncs=160 +held=8``
     - 160 one-step and 8 two-step Syncs over about 160 µs, which covers every phase bin of the round (600 and 24)
   * - ``xg_fault``
     - ``+long_us=40``
     - the three long faults last 40 µs (300 µs)
   * - ``commit_every_rx_cycle``, ``commit_rx_other_copy``, ``commit_every_tx_cycle``, ``commit_every_tx_cycle_256``, ``commit_tx_cut_256``
     - ``+stride=4``
     - a commit at every fourth cycle of the span (every cycle), so the switch to the old set is found to within four cycles
   * - ``step_interlink``
     - ``+syncs=4``
     - 4 two-step Syncs on each interlink (10)
   * - ``prp_pair_model``
     - ``+frames=20``
     - 20 frames in the first and last phase and 10 while LAN B is broken (40 and 20)
   * - ``redbox_prp_pair``
     - ``+frames=8``
     - 8 frames from the PRP network and 8 into it (16 each)
   * - ``redbox_prp_pair_xg``
     - ``+frames=8``
     - as ``redbox_prp_pair``
   * - ``xg_line_rate``
     - ``+rounds=1 +spread=8``
     - one round of 74 lengths on the ring ports and ten on the interlink (4 rounds of 106)
   * - ``xg_quota_flood``
     - ``+frames=600``
     - 600 flood frames from port 4 (3,000)
   * - ``redbox_r2_sv``
     - ``+rounds=4``
     - 4 Syncs and sampled values (12)
   * - ``ring_host_traffic``
     - ``+rounds=8``
     - 8 rounds of traffic (24)
   * - ``ring_link_break``
     - ``+rounds=4``
     - 4 rounds with the links cut and 3 after (12 and 8)
   * - ``ring_sync``
     - ``+syncs=8 +rounds=2``
     - 8 Syncs after 2 rounds of traffic (24 after 6)
   * - ``bmc_redbox_gm``, ``bmc_redbox_gm_prp``
     - ``+settle=15 +held=2 +following=26``
     - 15 Sync intervals of settling after every servo acquired, 2 checked intervals before the grandmaster stops and 26 from its stop (30, 5 and 36), so the claim and 11 intervals after it are kept
   * - ``quadbox_gm``
     - ``+settle=4 +following=18``
     - 4 intervals after acquisition before the grandmaster stops and 18 from its stop (6 and 22), with the claim after 8
   * - ``gen_two_step_slave``
     - ``+settle_us=90 +reads=2``
     - 90 µs for the servos after the timeout, holdoffs and sweeps, and two offset snapshots per slave (150 µs and four)
   * - ``bmc_ring``
     - ``+intervals=6``
     - node 2's frames checked over 90 µs, with at least 4 Syncs and 2 Announces on every port (150 µs, 10 and 4)
   * - ``pdelay_ring``
     - ``+intervals=8``
     - 8 request intervals of 25 µs before the link delays are read (14)

The coverage subset ``dv/coverage/cov_ci.txt`` runs the CI forms of ``commit_rx_other_copy`` and ``commit_every_tx_cycle_256``, and with them reached the same line, branch and cover-point figures as with the full forms (Coverage, section Results). The full coverage list and the cover-point list run the full forms.

The best-master and servo tests must still pass through the grandmaster's stop, the timeout and holdoff before the claim and the settling after it, so their CI forms only shorten the intervals before the stop and after the settling. In ``bmc_ring`` the least numbers of Syncs and Announces follow the intervals waited (two fewer Syncs than intervals, and one Announce for every three).

These long tests keep their full length in CI:

- ``reconfig_short``, because fewer than 10 changes would drop its check that a commit landed inside a frame.
- ``redbox_proxy_table``, whose span is the ageing of the proxy node table, two ticks of 2^20 cycles.
- ``redbox_san_ring``, whose four rounds each send a different kind of frame.
- ``review_corrupt_copy``, ``review_short_loop``, ``sup_ring``, ``ring_bad_fcs_cut``, ``ring_own_sole``, ``step_timeouts`` and ``dup_seq_wrap``, whose time goes into the start of the ring, the drains and fixed waits (the step converter's hold ticks in ``step_timeouts``), not into a count of frames or rounds.
- ``step_ring`` and ``ring_two_step``, whose forms with half their rounds or Syncs took 93 % and 101 % of the processor time of their full forms under the same load.

Full forms of long tests
~~~~~~~~~~~~~~~~~~~~~~~~

``make test-full`` runs the 25 rows of ``dv/tests/cases/top_full.txt`` through the same runner, which keeps ``NPROC`` slots busy with them, longest first by the durations table. On a machine shared with other work a full form can take longer than the 1,800 s limit of CI, so ``TEST_TIMEOUT`` sets the limit per test in seconds. The pcap checks need tshark, which ``.ci/run`` installs and ``make test-full`` does not.

We ran ``make test-full NPROC=3 TEST_TIMEOUT=7200`` from an empty simulator cache while other simulations and layout jobs kept the machine's one-minute load average between 15 and 56 on eight cores (36 to 52 for most of the run). All 25 tests passed, and the runner closed with ``25 passed, 0 failed`` after 2,202 s of wall time on three slots. The tests took 6,539 s of wall time and 6,554 processor-seconds together. The longest was ``quadbox_commit`` at 617 s, well inside the limit. The nine full forms that had not run since their tests took count plusargs (``quadbox_ring``, ``quadbox_r4``, ``quadbox_sync``, ``gen_two_step``, ``commit_rx_other_copy``, ``commit_every_tx_cycle_256``, ``commit_tx_cut_256``, ``ring_host_traffic`` and ``ring_link_break``) all passed, and no test log holds a count plusarg note.

.. list-table::
   :header-rows: 1

   * - Job
     - Wall (s)
     - Processor (s)
   * - ``bmc_ring@1``
     - 288
     - 330
   * - ``quadbox_r4@1``
     - 374
     - 415
   * - ``quadbox_gm@1``
     - 452
     - 483
   * - ``pdelay_ring@1``
     - 227
     - 195
   * - ``bmc_redbox_gm_prp@1``
     - 313
     - 284
   * - ``step_interlink@1``
     - 229
     - 255
   * - ``dup_close_copies@1``
     - 240
     - 266
   * - ``quadbox_commit@1``
     - 617
     - 586
   * - ``gen_two_step_slave@1``
     - 321
     - 283
   * - ``ring_link_break@3``
     - 164
     - 140
   * - ``gen_two_step@1``
     - 453
     - 406
   * - ``quadbox_r3@1``
     - 424
     - 469
   * - ``quadbox_sync@1``
     - 403
     - 439
   * - ``prp_pair_model@1``
     - 172
     - 138
   * - ``redbox_prp_pair@1``
     - 241
     - 189
   * - ``quadbox_ring@1``
     - 549
     - 546
   * - ``ring_host_traffic@1``
     - 128
     - 129
   * - ``ring_sync@1``
     - 117
     - 121
   * - ``commit_every_rx_cycle@1``
     - 84
     - 94
   * - ``redbox_r2_sv@1``
     - 123
     - 148
   * - ``bmc_redbox_gm@1``
     - 277
     - 297
   * - ``commit_tx_cut_256@1``
     - 88
     - 91
   * - ``commit_every_tx_cycle@1``
     - 91
     - 87
   * - ``commit_rx_other_copy@1``
     - 95
     - 92
   * - ``commit_every_tx_cycle_256@1``
     - 69
     - 71

The runner named ten jobs that took half again as long as ``dv/tests/test_durations.txt`` lists: six QuadBox tests, ``gen_two_step``, ``gen_two_step_slave``, ``bmc_redbox_gm`` and ``redbox_prp_pair``. The table holds the CI forms on a quiet machine, so it was not rewritten from this run.

A first start of the same run was stopped after eight tests had ended. Six of them (``bmc_ring``, ``quadbox_r4``, ``quadbox_gm``, ``bmc_redbox_gm_prp``, ``pdelay_ring`` and ``step_interlink``) failed on ``check_pcap: tshark not found``, because tshark was not yet installed on the machine when they ended. The pcap check was the only error in each, and all six passed in the run above.

The delivery model of the reconfiguration run changed after that run (section Reconfiguration run), and with it the duplicate domains of the shared node model. We therefore ran ``make test-full NPROC=3 TEST_TIMEOUT=5400`` once more, on a clean clone of the merged tree with tshark installed, while a coverage run kept three more cores busy. All 25 tests passed again, and the runner closed with ``25 passed, 0 failed`` after 950 s of wall time on three slots. The tests took 2,813 s of wall time and 5,927 processor-seconds together, and the longest was ``quadbox_commit`` at 288 s.

The full forms reported these figures in the first of the two runs:

.. list-table::
   :header-rows: 1

   * - Test
     - Figure
   * - ``bmc_ring``
     - Node 2 sent 14 Syncs and 5 Announces to every port in 150 µs, against minimums of 10 and 4.
   * - ``quadbox_ring``
     - 118 frames were counted at every host with no wrong count, and the box had 349 copies required and 11 optional.
   * - ``quadbox_r4``
     - 156 frames were counted at every host with no wrong count.
   * - ``quadbox_sync``
     - The transparent-clock error was at most 2.0 ns over 308 hops of Syncs without a VLAN tag and 176 hops of Syncs with one.
   * - ``gen_two_step``
     - The worst slave offset was 3.87 ns in one-step and 4.10 ns in two-step mode, with 48 two-step samples per slave.

Order
~~~~~

The runner starts the jobs longest first, by the expected wall time of each in ``dv/tests/test_durations.txt``. A job that is missing from the table is taken as longer than every listed one and starts first, so a new or renamed test is never started last. A job starts once it has all its slots, and no job is started out of turn. With today's table the mutants and the coverage subset start at once, beside the two longest tests (``quadbox_commit`` and ``gen_two_step``). The proofs start once every test listed as longer has started (at about 1,010 s in the plan), and the servo model near the end.

``dv/tests/make_durations.py`` writes the table from the output of one or more runs, keeping the longest time seen for each job, and its header says which run it comes from. At its end the runner names every job listed at 60 s or more that took half again as long as the table says. After a full run that changed the test list or the machine, or that named such jobs, we rewrite the table with::

   python3 dv/tests/make_durations.py ci.log --note "make ci, 8 slots, quiet machine"

``--update`` keeps the table's figures for the jobs that the logs do not time (the steps of a ``make test`` log, for example), and ``--only`` takes some tests of a log. The runner prints each job's processor time beside its wall time. ``--cpu`` takes the processor time instead, for a run on a machine loaded past its cores, where a job's wall time says more about the load than about the job. Note that the simulator's cache holds the runs it has made, so a test repeated with the same stimulus takes a fraction of its first time. A run for the table must start from an empty cache (``SIM_CACHE=DIR`` with a new folder), as CI does on a clean clone.

The same script plans a run from the table (``--plan SLOTS``, with ``--step NAME SLOTS SECONDS`` for each step and ``--only`` for a part of the list), in the runner's order, and prints the expected wall time and the idle slot time.

Failures and limits
~~~~~~~~~~~~~~~~~~~

Any failed test or step fails ``make ci``. A test listed in ``dv/tests/known_issues.txt`` is reported and does not fail the run, and a step has no such list. A job that cannot be started (a missing simulator, for example) counts as failed, and the runner then exits with code 2 rather than 1, so that the mutant runner never takes it for a test that ran and caught its mutant. A test is ended after 1,800 s of wall time (``TEST_TIMEOUT`` in ``make test-full``) and a step after 5,400 s, and either then fails. The step limit holds the mutant step, whose longest proof (row 44) took up to about 2,400 s on a loaded machine. Every job runs in its own process group, and the whole group is ended. The runner prints a step's output when the step ends, so the proof and mutant tables appear in the CI log, and keeps it in ``build/ci/NAME.log``.

Time and plan
~~~~~~~~~~~~~

The first ``.ci/run`` with the CI forms, on a clean clone of this tree with an empty HOME and no other load on the developers' machine, passed in 1,407 s (23 min 27 s). Lint and synthesis lint took about 19 s, and the runner 1,388 s on eight slots for the 129 tests and the four steps: the proofs 166 s, the servo model 3 s, the coverage subset 707 s and the mutants 563 s. The plan below, made before that run from processor times on a loaded machine, was about 540 s high. ``dv/tests/test_durations.txt`` is now written from this run. The next ``.ci/run``, with the durations table of that run, passed in 1,298 s, with the runner at 1,280 s (the coverage subset 663 s, the mutants 508 s and the proofs 165 s). The ``.ci/run`` of this tree, with the deeper forwarding proofs and ``bmc_gm_id_commit``, passed in 1,355 s (22 min 35 s) on a clean clone with an empty HOME, while a full coverage run held three more cores for its first 15 minutes. The runner took 1,332 s on eight slots for the 130 tests and the four steps: the proofs 161 s, the servo model 3 s, the coverage subset 775 s and the mutants 715 s.

The ``.ci/run`` of the tree with the 10 Gb/s interlink passed in 1,392 s (23 min 12 s) on a clean clone with an empty HOME, while an equivalence check of the layout held one or two more cores. The runner took 1,372 s on eight slots for the 150 tests (19 unit testbenches and 131 top-level tests) and the four steps: 20 of 20 proofs in 155 s, the servo model, the coverage subset at 97.8 % of lines and 97.5 % of branches, and 72 of the 74 enabled mutant rows killed or proved with the 2 waived rows surviving, in 741 s. ``dv/tests/test_durations.txt`` is now written from this run. The ``.ci/run`` with that table, on the commit whose later changes touch documents only, passed in 1,407 s (23 min 27 s) while the whole top was laid out beside it, the runner at 1,392 s with 154 of 154 jobs.

The ``.ci/run`` of release 1.1.1, with the fixes of the faults of release 1.1 and their tests, passed in 1,343 s (22 min 23 s) on a clean clone with an empty HOME. The runner took 1,329 s on eight slots for the 161 tests (20 unit testbenches and 141 top-level tests) and the four steps: 20 of 20 proofs in 156 s, the servo model, the coverage subset at 97.7 % of lines and 97.8 % of branches in 621 s, and 71 of the 73 enabled mutant rows killed or proved with the 2 waived rows surviving, in 661 s. Two runs before it failed the coverage step alone: the Verilator build refused a function of the transmit reset tests that called a task, and then ``xg_reset_rx`` lost a frame that began inside the longer FIFO flush after a receive reset, which the specification allows. Both were mended in the testbench. ``dv/tests/test_durations.txt`` was not written again.

The ``.ci/run`` of release 1.1.2, with the peer delay fix and its three top-level tests, passed in 2,707 s (45 min 7 s) on a clean clone with an empty HOME and no other job on the machine. The runner took 2,686 s on eight slots for the 164 tests (20 unit testbenches and 144 top-level tests) and the four steps: 20 of 20 proofs in 239 s, the servo model, the coverage subset at 97.7 % of lines and 97.8 % of branches in 1,171 s, and 71 of 73 mutant rows killed or proved in 1,123 s with the two waived rows surviving. That is above the half hour. The run used 339 minutes of user processor time, and the load average reached 52 on eight cores, because every simulation runs on about three threads of its own. The tests took 2 to 2.5 times their durations-table times (``step_timeouts`` 114 s against 47 s, and 40 s when run alone afterwards), and the mutants used 3,108 processor seconds where the run of release 1.1 used 1,769. The cause of the rise against the run of release 1.1.1 was not found, and the simulator's version is the same.

Before the CI forms, the last ``.ci/run`` on a clean clone with an empty HOME took 35 min 12 s on the developers' machine. Its runner took 2,086 s on eight slots for the 128 tests and the four steps (the proofs 213 s, the coverage subset 912 s and the mutants 1,305 s).

No ``.ci/run`` has been made with the CI forms, so the figures below are a plan from the durations table (``make_durations.py --plan 8``), not a measured run. The table keeps the wall times of the first CI run with the steps for every job whose form did not change. The 19 CI forms were run by ``make test-only NPROC=3`` from an empty simulator cache while other work kept the machine's load at 40 to 80 on eight cores, and the table takes the processor time of each (``--cpu``). All of them passed except ``quadbox_commit``, whose model did not yet follow the window in which the box's host frames may take either set.

With that window in the model (section Reference model, Configuration changes), ``make test-only`` passed both forms of ``quadbox_commit`` seed 1 at load averages of 28 to 61 on eight cores: the CI form in 350 s (353 processor seconds, 204 copies at the box required and 545 optional, 4 host frames left open) and the full form of ``dv/tests/cases/top_full.txt`` in 336 s (433 processor seconds, 342 required, 514 optional and 4 host frames left open). ``quadbox_smoke``, ``quadbox_return``, ``quadbox_host_both`` and ``quadbox_ring`` passed with it. In the CI form the box sent sequence number 7 (``TDEST`` pair 1, last beat 56 ns after the ``COMMIT`` write) into both rings, and numbers 15 and 16 (``TDEST`` pair 0, last beats 56 ns and 1.25 µs after the write back to QuadBox mode) into ring 1 only, while ports 2 and 3 were still receiving frames that ended about 201 µs and 205 µs. A copy of the model that let every port take the set 400 ns after the write, whatever it was receiving, failed the same run, because it required number 16 on ports 2 and 3.

With the box's ring frames held to the same window in place of 5 µs either side of the commit, ``make test-only`` passed both forms of ``quadbox_commit`` seed 1 again, at load averages of 20 to 45 on eight cores (285 s for the CI form and 380 s for the full form). The CI form then required 279 copies at the box and left 204 optional, against 204 and 545 before. The narrower window showed that the model kept one duplicate domain for both pairs of the box after it had parted, so it missed the second host copy that the switch gives a frame coming back round the other ring. The model now keeps pair 1 in a domain of its own unless it is a QuadBox pair. ``quadbox_ring``, ``quadbox_sync``, ``quadbox_host_both``, ``step_interlink`` and ``redbox_prp_pair`` passed with that change.

.. list-table::
   :header-rows: 1

   * - Job
     - Table before (s)
     - CI form (processor s)
   * - ``quadbox_commit@1``
     - 672
     - 643
   * - ``gen_two_step@1``
     - 573
     - 442
   * - ``quadbox_r3@1``
     - 519
     - 421
   * - ``quadbox_ring@1``
     - 502
     - 324
   * - ``quadbox_r4@1``
     - 480
     - 369
   * - ``quadbox_sync@1``
     - 433
     - 271
   * - ``dup_close_copies@1``
     - 342
     - 99
   * - ``commit_every_rx_cycle@1``
     - 234
     - 58
   * - ``commit_rx_other_copy@1``
     - 231
     - 50
   * - ``step_interlink@1``
     - 228
     - 44
   * - ``prp_pair_model@1``
     - 222
     - 102
   * - ``redbox_r2_sv@1``
     - 195
     - 31
   * - ``redbox_prp_pair@1``
     - 192
     - 44
   * - ``commit_every_tx_cycle@1``
     - 172
     - 52
   * - ``commit_tx_cut_256@1``
     - 155
     - 26
   * - ``ring_host_traffic@1``
     - 154
     - 35
   * - ``ring_link_break@3``
     - 152
     - 40
   * - ``commit_every_tx_cycle_256@1``
     - 146
     - 28
   * - ``ring_sync@1``
     - 144
     - 31

The full forms of ``commit_every_rx_cycle``, ``commit_every_tx_cycle``, ``dup_close_copies``, ``prp_pair_model``, ``redbox_prp_pair``, ``redbox_r2_sv``, ``ring_sync`` and ``step_interlink`` ran after the change and passed (``make test-only LIST=dv/tests/cases/top_full.txt``), taking 1.4 to 4.2 times the processor time of their CI forms. The full forms of ``quadbox_r3`` and ``quadbox_commit`` passed before the change, whose code path without a plusarg is the same, and the other nine full forms were not run after it. All 19 passed later in a whole run of ``make test-full`` (section Full forms of long tests).

The 19 tests took 5,746 s in the table before and 3,110 processor-seconds in their CI forms, and all tests together now take 9,899 slot-seconds of the table instead of 12,535. The QuadBox tests gained least, because starting and configuring seven switches and draining the network between phases cost the same whatever the frame count.

Six more tests got CI forms afterwards, ``bmc_redbox_gm`` to ``pdelay_ring`` in the table of CI forms (section CI forms of long tests). Their CI forms ran by ``make test-only NPROC=3`` from an empty simulator cache while the machine's load was 36 to 74 on eight cores, and all passed. The table takes their processor times. Their full forms then ran by ``make test-only LIST=dv/tests/cases/top_full.txt`` with one or two job slots, each from a new empty cache at a load of 13 to 55, and all passed as well.

.. list-table::
   :header-rows: 1

   * - Job
     - Table before (s)
     - CI form (processor s)
     - Full form (processor s)
   * - ``bmc_redbox_gm@1``
     - 519
     - 272
     - 290
   * - ``quadbox_gm@1``
     - 445
     - 403
     - 448
   * - ``bmc_redbox_gm_prp@1``
     - 430
     - 218
     - 264
   * - ``gen_two_step_slave@1``
     - 401
     - 240
     - 302
   * - ``bmc_ring@1``
     - 372
     - 231
     - 299
   * - ``pdelay_ring@1``
     - 350
     - 169
     - 218

The six tests took 2,517 s in the table before and 1,533 processor-seconds in their CI forms, and all tests together now take 8,915 slot-seconds of the table. Against their full forms the CI forms save 21 to 23 % of the processor time of ``bmc_ring``, ``gen_two_step_slave`` and ``pdelay_ring``, 10 % of ``quadbox_gm`` and 6 % and 17 % of the two RedBox tests, although the grandmaster of ``bmc_redbox_gm_prp`` stops at 294 µs in the CI form and at 474 µs in the full form. Most of the fall from the table's figures therefore comes from taking processor time on a loaded machine in place of the wall time of a CI run, not from the shorter stimulus. These runs do not show where the part of a test's time that does not follow its simulated time goes.

.. list-table::
   :header-rows: 1

   * - Plan on eight slots
     - Runner
   * - the table before, with the proofs at 264 s, the servo model at 3 s, the coverage subset at 1,012 s and the mutants at 900 s
     - 2,389 s
   * - the table of the CI forms, with the same steps
     - 2,059 s
   * - as above, with one more single-switch test of 120 s
     - 2,074 s
   * - the table with the six later CI forms, with the same steps
     - 1,931 s

With lint and synthesis lint (about 35 s) before the runner, the plan comes to about 33 minutes. That is above the 25 minutes that would leave room for a loaded machine, and above the half hour. A runner time of 1,650 s would leave the tests 6,669 slot-seconds beside the 6,531 of the steps, which is 2,246 fewer than the table holds now. The plan is uncertain both ways:

- ``ring_own_sole@2``, whose form did not change, took 30.5 processor-seconds in the same run against 111 s in the table, and the eight full forms above took 0.4 to 0.8 times their table figures in processor time. So the processor times of the CI forms are likely low against the wall times of the rest of the table, most of all for the tests of one to four switches.
- In the same runs ``step_ring`` and ``ring_two_step`` took 171 and 136 processor-seconds in their full forms, against 141 s and 120 s of wall time in the table, so processor time on the loaded machine is not below the CI run's wall time for every test.
- The table's figures come from a run whose runner took 2,618 s, while the next ``.ci/run`` took 2,086 s, so the rest of the table is likely high.
- The coverage subset with the CI forms of two commit sweeps ran in 1,012 s on three cores of the loaded machine, which is also its figure in the table. On the footing of the CI run it should be shorter, because the two sweeps took 8 to 11 minutes each in their full forms and 109 s and 162 s now.

The steps take 6,531 of the 15,446 slot-seconds of the plan. Most of the remaining test time is in the QuadBox tests, in the best-master and servo tests, whose CI forms still wait for the acquisition, the timeouts and holdoffs and the settling after a claim, in ``reconfig_short`` and ``redbox_proxy_table``, and in the fixed start of the network tests. ``ring_start`` configures and commits one switch after another, about 5.3 µs each, and every ``ring_drain`` waits 20 µs with the network quiet.

The simulator's cache holds the elaborated design of each configuration, which takes a few seconds to make (about 7 CPU-seconds for seven switches) and is shared by every test of that configuration. It also lets a run that repeats an earlier run of the same configuration skip most of its work. On a loaded machine ``ring_own_sole`` (four switches) took 212 CPU-seconds with an empty cache, 214 after a run of itself with another seed and 28 when repeated, and ``init_phase`` took 95 CPU-seconds at first and 12 to 24 when repeated with another ``+rundir``, an extra plusarg, another ``+seed`` or another simulator seed, which left its run unchanged. CI runs each test once, so only the design is shared, and the rest of a test's time is its own simulation. No build is repeated per test that one per configuration would save. The number of simulation threads made no difference on one core (75 and 76 CPU-seconds for the same test), so it is left at the simulator's default, which lets the last long tests use the cores that come free at the end of a run.
