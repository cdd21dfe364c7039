Port MAC
========

Each GMII port has one ``rsp_mac``. Its receive side runs on ``gmii_rx_clk``, checks and strips the FCS and packs bytes into 64-bit words. Its transmit side runs on ``gmii_tx_clk``, unpacks words and sends them with preamble, SFD and a regenerated FCS. Words cross to and from the core through two asynchronous FIFOs, and the SFD and preamble events cross through toggle synchronizers to the timestamper, which runs in the core and samples the time base.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rsp_mac.sv``
     - the port: crossings, reset state, transmit core side, transmit events
   * - ``rsp_mac_rx.sv``
     - receive port side: SFD detection, FCS check and strip, packing
   * - ``rsp_mac_rx_core.sv``
     - receive core side: timestamp pairing, cut frames, receive events
   * - ``rsp_mac_tx.sv``
     - transmit port side: start threshold, preamble, FCS, gap
   * - ``rsp_mac_ts.sv``
     - timestamper, one for each direction
   * - ``rsp_mac_pkg.sv``
     - CRC-32, FIFO entries and timestamp constants
   * - ``rsp_mac_chk.sv``
     - bound assertions

The crossing wrappers ``rsp_async_fifo``, ``rsp_sync_level`` and ``rsp_sync_toggle`` are in ``rtl/common`` and are described at the end of this note.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Domain
     - Description
   * - ``gmii_rx_*``
     - receive
     - GMII receive, sampled on the rising edge of ``gmii_rx_clk``
   * - ``gmii_tx_*``
     - transmit
     - GMII transmit, driven from registers on the rising edge of ``gmii_tx_clk``
   * - ``rx_open``
     - core
     - the port may take frames, checked where a preamble begins
   * - ``time_i``
     - core
     - counters of the time base
   * - ``tcfg``
     - core
     - ``rx_latency`` and ``tx_latency``, signed ns x 2^16
   * - ``rx_o``
     - core
     - received words, no metadata word, FCS stripped, ``err`` on the eof word, ``act`` zero
   * - ``rx_ts_o``
     - core
     - receive timestamp, valid with the sof word on ``rx_o``
   * - ``tx_i``
     - core
     - words to send, no metadata word, ``err`` on the eof word asks for a bad FCS
   * - ``tx_ts_o``
     - core
     - one-cycle event per frame started, with the predicted egress SFD time
   * - ``rx_evt``, ``tx_evt``
     - core
     - one-cycle count events
   * - ``rx_in_reset``, ``tx_in_reset``
     - core
     - each side's reset state through a two-flop synchronizer, low for two cycles after a core reset
   * - ``idle``
     - core
     - registered level, high when the MAC holds no frame between the core and the wire in either direction

Receive
-------

The inputs are registered first. A frame starts when ``gmii_rx_dv`` rises with a preamble byte (0x55), and any number of further 0x55 bytes may follow before the SFD (0xD5). An SFD as the first byte is also taken. Any other byte before the SFD, or ``gmii_rx_dv`` falling, drops the frame without a trace. From the SFD on, every byte goes through the CRC and a four-byte delay line, so the last four bytes never reach the packer and are checked as the FCS (register value 0xDEBB20E3 after them). The word that fills up waits for the next byte, so the last word of the frame can carry ``eof`` and ``last_bytes``.

A frame ends in error for the first of these causes, which is the one reported in ``rx_evt``:

.. list-table::
   :header-rows: 1

   * - Cause
     - ``rx_evt`` bit
     - What is delivered
   * - ``gmii_rx_er`` high on any byte after the SFD
     - ``gmii_err``
     - the frame, ``err`` set
   * - fewer than 64 bytes after the SFD, FCS included
     - ``runt``
     - the frame, ``err`` set
   * - more than 1,536 bytes after the SFD
     - ``oversize``
     - the first 1,532 bytes, ``err`` set, rest of the frame ignored
   * - receive FIFO full when a word is ready
     - ``overflow``
     - the words already taken, ``err`` set on the last one
   * - FCS mismatch
     - ``fcs_err``
     - the frame, ``err`` set

A good frame counts ``good``. Each frame that is delivered gives exactly one ``rx_evt`` pulse, in the cycle after its eof word is taken from the FIFO. Frames lost whole to a reset give one ``reset_lost`` pulse each, as described below. At most one bit of ``rx_evt`` is set in a cycle. A frame of four bytes or less after the SFD has no data left after the FCS. It is delivered as one errored word whose bytes mean nothing.

The receive side keeps one word in an output register in front of the FIFO. When a word is ready while that register still waits, the word is lost and the frame is marked as an overflow. At the end of such a frame the waiting word is turned into the errored eof word, or a new eof word is written when the register has drained. A frame whose SFD arrives while that end still waits for the FIFO is refused whole. It gives no timestamp and no words, but it is counted as an ``overflow`` through its own toggle synchronizer.

Frames that are ignored whole, with no words, no timestamp and no count:

- the preamble began while ``rx_open`` was low (it is checked at the first preamble byte);
- the preamble began while the receive side was in reset (after reset the receiver waits for ``gmii_rx_dv`` low);
- the FIFO was flushing when the SFD came, that is during a reset of either side or the flush handshake after it.

The flush handshake ends at most 13 port cycles plus 13 core cycles (18 port cycles) after the receive reset ends, so a frame with a full seven-byte preamble that starts 11 or more port cycles after the reset is taken. The MAC relies on ``rx_open`` being low during core reset and the init phase to ignore frames that begin while the core is in reset.

The core side reads the FIFO into an output register that drives ``rx_o``. The FIFO holds 16 words (128 bytes), which covers the buffer writer's one slot in 16 cycles with margin. If a reset of either side cuts a frame whose sof word has already left on ``rx_o``, the core side ends it with one extra eof word with ``err`` set and no ``rx_evt`` pulse. A cut frame whose sof word has not reached ``rx_o`` disappears with the flush, and so do whole frames still in the FIFO. With a reader that keeps up, that happens only when the reset comes within about 100 ns of the SFD.

The core side counts these frames. It keeps the number of frames whose SFD event has come and whose sof word has not been taken. SFD events are held one cycle and dropped when the FIFO shows a flush at either point, like the other events, because the reset can fake one. When a flush starts, that number is owed as ``reset_lost`` events and paid out one per cycle in cycles without another ``rx_evt`` pulse, and the number starts again from zero. A real SFD event reaches the core at least one port cycle before the flush of a reset, so it is counted. A reset sampled at the port edge right after the SFD clears the receiver before it starts the frame, and that frame gives no event at all.

Timestamps
----------

The receive timestamp is the time of the rising edge of ``gmii_rx_clk`` that samples the SFD byte, minus ``rx_latency``. The transmit timestamp is the time of the rising edge of ``gmii_tx_clk`` at which the output register starts to drive the SFD, plus ``tx_latency``. Both carry the residence counter and the PTP time.

The receive side flips its event toggle one port cycle after the SFD is sampled, and the transmit side on the edge that drives the first preamble byte. The toggle is synchronized by two core flops and the counters are sampled one core edge later. The sampled value is the time of the edge that follows the first synchronizer flop, so it runs late by the fixed delay plus between zero and one core period. We subtract the fixed part and half a period:

.. list-table::
   :header-rows: 1

   * - Direction
     - Correction, ns
   * - receive
     - -(8 + 2.5 + 1.25) - ``rx_latency`` = -11.75 - ``rx_latency``
   * - transmit
     - 56 - (2.5 + 1.25) + ``tx_latency`` = 52.25 + ``tx_latency``

The residence counter takes the correction in full (ns x 2^16). The timestamper takes its fixed correction as a parameter and can add one of several further offsets, chosen by the kind of each event, which only the 10 Gb/s MAC uses (10 Gb/s MAC note, section Timestamps). The PTP time has whole nanoseconds and truncates, so its correction is the residence correction plus 1 ns, rounded down to whole nanoseconds, and a second borrow or carry is handled. The 56 ns is seven port periods at the nominal rate. The timestamp pipeline takes four core cycles after the sample. ``tx_ts_o`` is valid 6 to 7 core cycles after the edge that drives the first preamble byte, long before the MAC needs the third data word.

On receive the timestamp waits in a four-entry queue until its frame's sof word leaves. Timestamps are numbered in event order, and the receive side writes the frame's SFD count into its sof word. A sof word is held until the timestamp with its number has been made (a frame of a few bytes can reach the core side before its timestamp), then it takes that timestamp if the queue still has it. The queue can only be full when frames shorter than 64 bytes pile up behind a stalled reader. Such a frame leaves with ``rx_ts_o.valid`` low, and frames never take another frame's timestamp.

Accuracy in simulation, with the error taken against the time base's own count of core edges:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound
     - Measured (directed testbench, both simulators)
   * - residence counter timestamp
     - ±1.25 ns, plus the port clock offset over 56 ns on transmit (5.6 ps at 100 ppm)
     - -1.253 ns to +1.249 ns
   * - PTP time timestamp
     - ±2.25 ns (1 ns of it from the whole-nanosecond field), plus the same 5.6 ps
     - -1.50 ns to +2.245 ns

Note that the transmit residence timestamp can pass ±1.25 ns by a few picoseconds at the extreme port clock offsets. The event is taken at the preamble start, as the transparent clock needs it early, and the seven port periods to the SFD are assumed nominal. In silicon the first synchronizer flop adds up to one core period.

Transmit
--------

The core side takes ``tx_i`` into a register and writes it into a 16-word FIFO in the next cycle, so that the output logic of the transparent clock ends at a register. The transmit side moves words into a two-word stage and starts a frame when the stage holds two words or a frame's only word. A plain PTP frame has its correctionField in data words 2 and 3, which the transparent clock holds until the egress event, so the threshold must not wait for word 2. Two words cover 64 ns of preamble and 128 ns of data, against a word every 40 ns from the buffer reader.

A frame is sent as seven 0x55 bytes, the SFD, the data and the FCS, followed by at least 12 idle byte times before the next preamble. The FCS is the complement of the correct one when the eof word has ``err`` set, when the stage is empty as the next word is needed (underrun), or when a core reset arrives in mid-frame. In the last two cases the complemented FCS follows the last byte already sent, and the rest of the frame's words are dropped as they arrive. ``gmii_tx_er`` is never asserted.

The core side also gives ``tx_level``, the number of words the transmit FIFO holds as its write side sees them (zero while it flushes). The buffer reader of the port takes its next frame only when this level is low, so that a ring frame never waits behind a local frame that was chosen long before the wire was free.

``tx_evt`` reports ``frame`` for every frame that reaches its FCS, ``errored`` for those with a complemented FCS, and ``underrun``. A frame cut by a core reset reports neither ``frame`` nor ``errored``, because its end would reach counters that the reset has just cleared. The events cross through toggle synchronizers and are delayed one core cycle.

``reset_drop`` counts the frames that a transmit reset keeps from finishing, and is raised on the core side. A frame is pending from the cycle its sof word enters the FIFO until its ``frame`` event. The first cycle of a flush moves every pending frame to a lost count, and a sof word taken from ``tx_i`` and dropped while ``tx_in_reset`` is high adds one more. The lost count gives one ``reset_drop`` per cycle until it is empty. Since ``frame`` events are dropped during the flush, a frame whose FCS ended just before the reset counts as lost instead, and every frame taken from ``tx_i`` since the last core reset counts once in ``frame`` or ``reset_drop``. Both counts are five bits wide, enough for 16 one-word frames in the FIFO, two in the stage and one on the wire. The bound checker asserts that neither count overflows, that no ``frame`` event finds nothing pending, and that the lost count is empty within 40 cycles of the flush.

Idle state
----------

``idle`` is high when all of these hold:

- ``rx_open`` has been low for 96 core cycles (240 ns);
- the receive FIFO is empty, no word waits on ``rx_o`` and no frame is open there;
- the transmit input register and FIFO are empty, ``tx_pending`` is zero and no lost frame is still being counted.

It is registered once and is low during core reset and for 97 cycles after it. Every instance drives it, and the top uses only that of port 4, where it gates a change of ``XG_CTRL.ATTACH``.

The wait on ``rx_open`` is there because a frame on the receive pins is seen only when its first word reaches the FIFO, up to about 20 port cycles (160 ns) after its preamble began. A frame whose preamble started just before ``rx_open`` fell is still taken, and without the wait the MAC could report idle before that frame appears.

Port 4 attachment
-----------------

Port 4 has two MACs, this one on GMII and ``rsp_xmac`` on XGMII, and ``rsp_attach_mux`` in the top connects one of them to the core. ``XG_CTRL.ATTACH`` selects, and the register block lets it change only while port 4 is out of service and both MACs are idle. The selected MAC gets the port's ``rx_open`` and transmit stream, and its receive stream, timestamps, events, reset levels and ``tx_level`` go to the core, so the classifier, the rewriter, peer delay, the buffer reader and the counters all see the one port 4. The other MAC gets ``rx_open`` low and no transmit word, its receive stream is drained, and its events are dropped. ``XG_STATUS.IDLE`` is the AND of both ``idle`` outputs.

The select is a register that follows ``ATTACH`` only at a frame boundary of both core streams and only when no word is stalled on either of them. In the cycle before it flips, neither MAC is connected. This matters because ``idle`` is registered and reaches the register block a few cycles after a word has passed, so a frame offered in that window could otherwise be split between the two MACs. The events of such a last frame still come from the old MAC after the flip and are dropped, which is the only loss the window can cause. ``rsp_attach_mux_chk`` asserts that the select changes only after a quiet cycle at a frame boundary, that nothing is handed over in the quiet cycle, and that the unselected MAC gets no transmit word and no ``rx_open``.

Resets
------

Each side of each FIFO has its own reset. The FIFO flushes both sides when either is reset, as described under crossing wrappers.

.. list-table::
   :header-rows: 1

   * - Reset
     - Receive path
     - Transmit path
   * - receive
     - frame cut, ended on ``rx_o`` with an errored eof word if its sof had left, restart at the next preamble
     - none
   * - transmit
     - none
     - ``gmii_tx_en`` low at once, frame cut without FCS, words taken from ``tx_i`` and dropped while ``tx_in_reset`` is high, the first frame offered after that is sent whole
   * - core
     - frame in the FIFO lost, never delivered
     - frame on the wire ends with the complemented FCS of the bytes sent

While ``tx_in_reset`` is high (the reset itself, one port cycle and up to three core cycles), ``tx_i.ready`` is high and every word is dropped, so queued frames drain. A frame that was partly written when the transmit side went into reset is dropped up to its eof word. After the reset the flush handshake holds ``tx_i.ready`` low for a few cycles. A frame whose sof word is dropped this way gives one ``reset_drop`` event and nothing else. The frame cut on the wire and the frames in the FIFO give one ``reset_drop`` each. Dropped frames give no ``tx_ts_o`` event. ``tx_i.ready`` is low during core reset.

A reset of a port side flips that side's toggles back to zero, which can make one false event in the core. The core side holds every event for a cycle and drops it when the FIFO shows a flush, because the flush crosses with the same two flops.

Decisions
---------

Where the specification is silent we chose:

- An SFD as the first byte of a frame is taken, and ``gmii_rx_er`` counts only from the SFD on.
- Oversize frames are cut at the 1,537th byte and deliver 1,532 data bytes.
- A frame refused because the end of an overflowed frame still waits is counted as an overflow.
- A frame cut by a reset gives no ``rx_evt`` pulse. It still arrives as an errored frame, which is counted downstream.
- The PTP nanosecond correction is rounded to centre the error of the truncated nanosecond field.
- A frame cut by a transmit reset ends without an FCS, because the transmit side is in reset.

Crossing wrappers
-----------------

``rsp_sync_level`` is a chain of ``STAGES`` flops (two by default) with a synchronous reset to zero. A value of several bits must be gray-coded or quasi-static.

``rsp_sync_toggle`` flips a source flop on each source pulse and detects the change after a two-flop synchronizer. The destination pulse comes two or three destination cycles after the source edge. Source pulses must be at least three destination cycles apart. A reset of either side alone can give one false pulse, which users gate with the flush or reset state they already track.

``rsp_async_fifo`` has gray-coded pointers, a storage of flops written in the write domain and a combinational read. Each side has its own reset, and a reset of either side flushes both. The sides agree on the flush through a flag and an acknowledgement in each direction, each crossing through ``rsp_sync_level``:

- A side in reset raises its flag and freezes its gray pointer. The reset does not clear the pointer, because the other side may still be reading it.
- A side that sees the other flag flushes. A flushing side clears its gray pointer one bit per clock, starting when it sees the other flag or its own flag acknowledged, since either way the other side is known to flush. The walk takes one cycle per pointer bit (five for a depth of 16).
- A side acknowledges the other flag once its own pointer is zero, and drops its own flag once that flag is acknowledged and its pointer is zero.
- A side ends its flush when its own flag, the other flag, its acknowledgement and the acknowledgement of its flag have all fallen. The acknowledgement is registered, so a side stops flushing at least one cycle after it sees the other flag fall, by which time the last pointer bit cleared before that fall has landed.

Both sides then start from zero pointers, which is the empty state. ``wr_flush`` and ``rd_flush`` are high from the reset to the end of the handshake, and on both sides if either side was reset. While a side flushes, its binary pointer is zero and ``wr_ready`` or ``rd_valid`` is low. A reset as short as one cycle of either clock is still seen by the other side.

As a result, a gray pointer never changes in more than one bit per clock, also across a reset, and it changes by a reset only while the other side flushes. The reading side never takes an entry written before the flush, whatever the relative delay of the synchronized bits. Both flushes end at most 13 write clock cycles plus 13 read clock cycles after the later reset ends, and the first word is written at the first write edge without ``wr_flush``. The pointers get their first value from the same walk after power-up, so the design needs no reset value for them.

The testbench in ``dv/unit/afifo`` replaces ``rsp_sync_level`` by a model in which every bit that changed at the latest source edge is taken one destination cycle late at random, so the flag, the acknowledgement and each pointer bit can arrive in any order that the crossing constraints allow. It runs the FIFO with both clocks at random periods from 2 ns to 9 ns, random traffic and 240 resets of either side alone, of both, and of one side again during the handshake. A scoreboard checks that every word read was written in the current lap, in order and once, that the write side leaves each flush with zero level, that both flushes end within the bound above and that traffic passes after each reset. A second phase runs the receive FIFO of a MAC with ``rsp_mac_rx_core``, writes 64-byte frames back to back from a port clock of 7 ns to 9 ns and resets the write side 160 times in mid-frame. It checks that every frame on ``rx_o`` carries only its own words and that only a whole frame ends without ``err``. ``+seed=N`` picks another sequence. The bound checker ``rsp_async_fifo_chk`` asserts the one-bit pointer steps, the frozen pointers in reset, that a pointer is cleared only while the other side flushes, and that neither side sees more than 16 words held.

Verification
------------

``rsp_mac_chk`` checks the stream handshakes, one sof before any other word, the timestamp on the sof word, a one-cycle transmit event, one-hot ``rx_evt``, no FIFO write when full, that a sof word waits less than 16 cycles for its timestamp and the 12-byte gap. It covers the timestamp queue filling up.

The directed testbench in ``dv/unit/mac`` drives one MAC and the time base with port clocks at +87 ppm and -93 ppm, then -100 ppm and +100 ppm. It computes the FCS with its own CRC and the true edge times from the simulation time. It sends 120 receive frames of random length and kind with 90 transmit frames at the same time, then an overflow, a runt storm behind a stalled reader, a closed port, an underrun, a receive and a transmit reset in mid-frame, a transmit reset with one frame on the wire, one whole in the FIFO and one taken during the reset (three ``reset_drop`` events, no ``frame`` event), each reset on an idle line with a frame after it (its preamble 11 port cycles after a receive reset), and a core reset in mid-frame on both paths with a transmit frame offered in the first cycle after it. The time base is checked at the end. Before the core reset it checks that every frame taken from ``tx_i`` counted once in ``frame`` or ``reset_drop``. It runs in the simulator and in Verilator (``verilator --binary --timing --assert``) and ends with the line ``N passed, N failed``.

.. list-table::
   :header-rows: 1

   * - Run
     - Checks
     - Result
   * - simulator, seed as committed
     - 35,876
     - 0 failed
   * - Verilator
     - 26,702
     - 0 failed

Synthesis of one MAC with the time base at the slow ASAP7 corner met the 2.5 ns core clock with 46 ps to spare at the area-oriented setting, 19,710 cells of which 5,776 are flops.
