10 Gb/s MAC
===========

Port 4 can run at 10 Gb/s on XGMII through ``rsp_xmac``, which stands beside the port's GMII MAC and gives the core the same stream, timestamps and events. Its receive side runs on ``xgmii_rx_clk`` and its transmit side on ``xgmii_tx_clk`` (156.25 MHz each), and both move one 64-bit word a cycle. Words cross to and from the core through the same two asynchronous FIFOs as on GMII. The core side of the receive path is ``rsp_mac_rx_core`` unchanged, and the timestamps come from ``rsp_mac_ts`` with an offset chosen by each event's kind.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rsp_xmac.sv``
     - crossings, reset state, link state crossings, transmit core side, events, timestampers, status
   * - ``rsp_xmac_rx.sv``
     - start and SFD checks, lane alignment, FCS check and strip, length checks, output register
   * - ``rsp_xmac_fault.sv``
     - receive link-fault state
   * - ``rsp_xmac_tx.sv``
     - start lanes, deficit idle count, FCS, fault and idle sending, draining, timed starts
   * - ``rsp_xmac_crc.sv``
     - CRC-32 over 0 to 8 bytes a cycle, in two register stages
   * - ``rsp_xmac_pkg.sv``
     - transmit FIFO entry, link states, timestamp constants
   * - ``rsp_xmac_chk.sv``
     - bound assertions

Ports
-----

The core ports are those of ``rsp_mac`` and mean the same (Port MAC note, section Ports). These differ or are added:

.. list-table::
   :header-rows: 1

   * - Port
     - Domain
     - Description
   * - ``xgmii_rxd``, ``xgmii_rxc``
     - receive
     - XGMII receive, sampled on the rising edge of ``xgmii_rx_clk``, lane k in bits 8k+7:8k with control bit k
   * - ``xgmii_txd``, ``xgmii_txc``
     - transmit
     - XGMII transmit, driven from registers on the rising edge of ``xgmii_tx_clk``
   * - ``xgmii_rx_rst_n``, ``xgmii_tx_rst_n``
     - receive, transmit
     - synchronous active-low resets of the two XGMII domains
   * - ``tx_i``
     - core
     - as on GMII, and ``act.ptp_event`` on the sof word asks for a timed start
   * - ``selected``
     - core
     - XG_CTRL.ATTACH. While low the MAC takes no frame, sends idle and counts nothing
   * - ``idle``
     - core
     - no frame anywhere between the core and the wire in either direction, held for 4 cycles
   * - ``status``
     - core
     - receive link-fault state and the reset state of both sides
   * - ``xevt``
     - core
     - one-cycle pulses for entries into local and remote fault and for drained frames

Receive
-------

The input word is registered first. A frame begins with a start character (0xFB with its control bit) in lane 0 or lane 4, followed by six 0x55 bytes and the SFD (0xD5) as data. With the start in lane 0 the SFD is in lane 7 of the same word. With the start in lane 4 the SFD is in lane 3 of the next word, and the frame's first four bytes are in lanes 4 to 7 of that word. A frame whose preamble or SFD differs from this is ignored whole. ``rx_open`` (with ``selected``) is checked at the start character and the FIFO room at the SFD, as on GMII.

Inside a frame the first lane with its control bit set ends the frame. A terminate (0xFD) ends it normally. Any other control character, such as an error character (0xFE), a sequence ordered set or a new start, ends it as errored with the cause ``gmii_err``, and the receiver then waits for the next start. A start in lane 4 may follow a terminate in lanes 0 to 3 of the same word, and a start in lane 0 may cut a frame, so no idle is required between frames.

Frames that started in lane 4 are realigned with a four-byte hold register, so every word to the core has byte 0 in lane 0. When more than four lanes of the terminate word belong to such a frame, its last bytes go out one cycle later from the hold register. The aligned words pass the CRC and a one-word delay, which strips the FCS: the last word of the frame holds 0 to 8 bytes, and when it holds four or fewer, the word before it becomes the eof word.

The end causes, their order and what is delivered are those of the GMII MAC (Port MAC note, section Receive): runt under 64 bytes with FCS, oversize over 1,536 bytes with FCS and cut there with 1,532 bytes delivered, overflow and FCS error.

The output register in front of the FIFO works as on GMII. A word that finds it still waiting is lost and the frame becomes an overflow. An end that finds a word of its own frame waiting turns that word into the errored eof word. An end that finds the end of an earlier frame still waiting is queued in a four-entry end queue and written later as one sof and eof word with ``err`` set. A new frame is refused at its SFD while the register waits or the end queue holds an entry, and counts as an overflow. The end queue is needed because short frames already past their SFD can still be inside the receive pipeline when the FIFO fills.

Link fault
----------

``rsp_xmac_fault`` looks at both columns (lanes 0 to 3 and 4 to 7) of every received word, in order. A fault sequence is 0x9C with its control bit in the first lane of the column and data 0x00, 0x00 and 0x01 (local fault) or 0x02 (remote fault) in the other three.

- A fault sequence clears the column count. When its type differs from the last one seen, the sequence count restarts at 1, else it counts up.
- The fourth sequence of one type sets the link state to that type.
- Any other column counts up. At the 128th column without a fault sequence the state returns to OK and both counts clear.

The state crosses to the core and to the transmit domain as a two-bit level. Since both bits can change together, a value is taken only when two samples in a row agree. Entries into local and remote fault cross as pulses, are held one cycle and are dropped during the receive FIFO's flush, because a receive reset can fake one.

Transmit
--------

The core side is the GMII one with the timed bit added to the FIFO entry. The transmit side moves words into a two-word stage. An untimed frame starts when the stage holds two words or the frame's only word and the gap allows. Each cycle the issue stage decides one output word, which is a start word, a data word, a tail word with the FCS bytes and terminate that did not fit behind the last data, or idle. Three more cycles follow before the output register. The first two compute the CRC and the third merges the FCS and terminate into the last word and shifts frames that start in lane 4.

The gap is counted from the terminate, which is part of it, to the start character. The target is 12 bytes. A start that would fall in lanes 1 to 3 of a column moves back to the column start while the deficit idle count stays within 3 bytes, else forward to the next column, and the count changes by the lanes moved. A frame that starts later than its earliest position, because it was not ready, clears the count. Back-to-back gaps are therefore 9 to 15 bytes and average 12 bytes. A start in lane 0 or lane 4 follows from the position of the terminate.

The FCS is the complement of the correct one when the eof word has ``err`` set, when the stage is empty as the next word is needed (underrun) or when a core reset reaches the MAC in mid-frame. An underrun or a core reset puts the complemented FCS of the bytes sent so far behind the last byte, and the rest of the frame's words are dropped as they arrive. In the top a core reset also returns port 4 to the GMII, and that change reaches the transmit side before the complemented FCS does, so there the frame is cut by idle characters without a Terminate. ``tx_evt`` and ``reset_drop`` behave as on GMII (Port MAC note, section Transmit), with a drained frame taking the place of a sent one in the pending count.

Fault sending and draining
--------------------------

While the receive state is local fault the transmitter sends remote fault sequences in both columns (``xgmii_txc`` 0x11). While it is remote fault, or while ``selected`` is low, it sends idle.

Frames keep passing the issue stage as if they were sent, with the same start lanes, gaps and deficit idle count, and the output register takes the fault or idle word in their place. They are therefore discarded whole at line rate, and each gives its start event (with its timestamp) and its end event. The end event counts in ``xevt.tx_drained`` instead of ``tx_evt.frame``. A frame on the wire when the fault begins is cut without a terminate and drained to its end. The next frame is sent again only if the fault has ended when its start word reaches the output register.

Timed start
-----------

A frame whose sof word has ``act.ptp_event`` set gives its start event as soon as it is at the head of the stage and the gap allows. Its start word is driven exactly ``XGMII_START_DELAY`` (16) transmit cycles after the edge at which the event toggle flips, and idle is sent meanwhile. By then the gap is always long past, so a timed frame starts in lane 0 and clears the deficit idle count. The other frames give their event on the edge that drives their start character. The event carries its kind and lane as a level, which is written with the toggle and read a core cycle after the toggle is seen.

Timestamps
----------

The receive timestamp is the time of the rising ``xgmii_rx_clk`` edge that samples the word holding the SFD, plus 0.8 ns times the SFD lane, minus ``rx_latency``. The transmit timestamp is the time of the rising ``xgmii_tx_clk`` edge that drives the word holding the SFD, plus 0.8 ns times the SFD lane, plus ``tx_latency``.

The receive event toggles one cycle after the SFD word is sampled and the transmit event as described above. Each toggle passes two core flops, is delayed one more core cycle and then samples the counters, so the correction holds one core period more than on GMII:

.. list-table::
   :header-rows: 1

   * - Event
     - Correction, ns
   * - receive, SFD in lane 7 (start in lane 0)
     - -(6.4 + 5 + 1.25) + 5.6 - ``rx_latency``
   * - receive, SFD in lane 3 (start in lane 4)
     - -(6.4 + 5 + 1.25) + 2.4 - ``rx_latency``
   * - transmit, start in lane 0
     - -(5 + 1.25) + 5.6 + ``tx_latency``
   * - transmit, start in lane 4
     - -(5 + 1.25) + 8.8 + ``tx_latency``
   * - transmit, timed start
     - -(5 + 1.25) + 102.4 + 5.6 + ``tx_latency``

The offsets are whole steps of 0.8 ns (52,428.8 in ns x 2^16, rounded per entry) and stand in two constant tables, by start lane on receive and by start kind and lane on transmit. The receive side carries its start lane as one bit beside the event toggle, and the transmit side its kind and lane as two bits. ``rsp_mac_ts`` keeps the nanoseconds of every entry added to the static correction ahead of any event, rounded once together with it, and an event only picks its entry. The residence time takes the entry in full. The timed start assumes 16 nominal transmit periods, so a port clock offset of 100 ppm moves its timestamp by 11 ps.

Resets
------

Each XGMII domain has its own reset with the rules of a GMII domain (Port MAC note, section Resets). During a transmit reset the output register holds idle (0x07 in every lane, all control bits set). A receive reset returns the link state to OK, and the receiver then waits for the next start character.

Decisions
---------

Where the plan is silent we chose:

- A start character in lane 0 inside a frame ends that frame as errored and begins the next.
- A frame whose SFD arrives while the end of an earlier frame waits is refused whole and counted as an overflow, as on GMII.
- While ``selected`` is low, frames reaching the transmitter are drained like fault frames and are not counted, and the timestamps of their start events are still given.
- An underrun of a drained frame is not counted, because nothing reached the wire.

Verification
------------

``rsp_xmac_chk`` checks the stream handshakes, one sof before any other word, the timestamp on the sof word, one-hot ``rx_evt``, that no drained frame is also counted as sent, no write to a full FIFO or end queue, at most one write a cycle into the receive output register, start characters in lane 0 or 4 only, at least five idle lanes after every terminate, a timed start past its gap, and the transmit loss counts. It covers the end queue being used.

The testbench in ``dv/unit/xmac`` drives one MAC and the time base with the receive and transmit clocks at +87 and -93 ppm, then -100 and +100 ppm. It writes the receive side as a stream of lanes, so frames start in lane 0 or 4 behind random gaps of at least five idle lanes, and checks the FCS with its own bytewise CRC and the timestamps against the simulation time. It runs 140 receive frames of random length and kind (good, error character, runt, oversize, FCS error, fault sequence inside the frame, one to four bytes after the SFD, bad preamble) with 100 transmit frames at the same time, then 30 receive frames behind gaps of 0 to 4 idle lanes, 120 transmit frames back to back for the gaps, 12 frames of which 6 are timed, an underrun and an errored frame. A local fault arrives while a 1,500-byte frame is on the wire, and the 22 frames behind it are drained, 20 of them back to back for the line rate. A remote fault follows, then a phase with ``selected`` low, an overflow of four frames behind a stalled reader, and a reset of each XGMII domain in mid-frame with traffic on the other side. At the end it checks that every frame taken from ``tx_i`` counted once as sent, drained, dropped by the reset or drained while not selected. It ends with the line ``N passed, M failed``, and ``+seed=N`` picks another random sequence than the default 11.

.. list-table::
   :header-rows: 1

   * - Run
     - Checks
     - Result
   * - ``make test-only ONLY=unit_xmac`` (simulator)
     - 10,106
     - 0 failed
   * - ``make test-unit-verilator ONLY=unit_xmac``
     - 11,046
     - 0 failed

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound
     - Simulator
     - Verilator
   * - residence counter timestamp
     - ±1.25 ns, plus the port clock offset over at most 111.2 ns on transmit (11.2 ps at 100 ppm)
     - -1.246 to +1.222 ns
     - -1.246 to +1.244 ns
   * - PTP time timestamp
     - ±2.25 ns, plus the same
     - -1.203 to +2.058 ns
     - -1.138 to +2.143 ns
   * - back-to-back gap, terminate included
     - 9 to 15 bytes, sum within 3 bytes of 12 per gap
     - 9 to 15, mean 11.983 over 119 gaps
     - 9 to 15, mean 11.975 over 119 gaps
   * - drain of 20 frames of 200 bytes
     - 20 x 224 byte times, within one port and two core periods
     - passed
     - passed

Synthesis lint reads ``rsp_xmac`` as its own top without a warning (``make elab`` flow with ``--top rsp_xmac`` and ``rtl/xmac/xmac.f``). The unit is not yet in ``rtl/rsp_top.f``, so ``make lint``, ``make elab`` and synthesis of the whole top do not see it, and it has not been synthesized or laid out by the project flow.
