Raspite-HSR interface specification
===================================

Raspite-HSR is a switch core with seven ports. Ports 0 to 5 are GMII ports, port 4 can be attached to an XGMII at 10 Gb/s instead, and port 6 is the host. The GMII ports form two pairs with an interlink each:

.. list-table::
   :header-rows: 1

   * - Port
     - Role
     - Pair (domain)
   * - 0
     - ring or LAN port A
     - 0
   * - 1
     - ring or LAN port B
     - 0
   * - 2
     - ring or LAN port A
     - 1
   * - 3
     - ring or LAN port B
     - 1
   * - 4
     - interlink
     - 0
   * - 5
     - interlink
     - 1
   * - 6
     - host stream port (AXI4-Stream both ways)
     - chosen per frame

The mode of each pair is set at run time: HSR node, PRP node, HSR-SAN RedBox or HSR-PRP RedBox, or both pairs together as an HSR-HSR QuadBox. This document gives everything that is seen at the ports and registers. The register table is in :doc:`registers`. Unit design notes sit beside this document.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - What runs there
   * - core
     - ``clk``, 400 MHz
     - ``rst_n``
     - everything but the GMII byte logic, including APB and both AXI4-Stream directions
   * - port p receive
     - ``gmii_rx_clk[p]``, 125 MHz from the PHY, within ±100 ppm
     - ``gmii_rx_rst_n[p]``
     - preamble and SFD detection, byte packing, FCS check
   * - port p transmit
     - ``gmii_tx_clk[p]``, 125 MHz, within ±100 ppm
     - ``gmii_tx_rst_n[p]``
     - byte unpacking, preamble, FCS generation
   * - XGMII receive
     - ``xgmii_rx_clk``, 156.25 MHz from the PHY, within ±100 ppm
     - ``xgmii_rx_rst_n``
     - lane alignment, link-fault detection, FCS check of port 4 at 10 Gb/s
   * - XGMII transmit
     - ``xgmii_tx_clk``, 156.25 MHz, within ±100 ppm
     - ``xgmii_tx_rst_n``
     - start lanes, idle count, fault sequences, FCS generation of port 4 at 10 Gb/s

Every reset is synchronous to its clock and active low. The integrator asserts each reset for at least four cycles of its own clock and releases it synchronously. Any reset may be asserted alone at any time.

Core reset
  All core state returns to its reset value: registers, counters, the shared buffer's free list, the queues, the duplicate table and the time counters. Frames held in the buffer are lost. ``pready`` and ``s_axis_tready`` are low during reset. A frame being received on a GMII port is cut and never delivered. A frame being transmitted on a GMII port ends at once with the complement of the correct FCS of the bytes already sent, and one on the XGMII is cut by idle characters without a Terminate, so every receiver sees it as errored. It counts in no counter.

Init phase
  After core reset the core runs an init phase that threads the buffer's free list and the queue pool and clears the duplicate table. It ends at most 4,352 core cycles after ``rst_n`` rises and is seen as ``STATUS.INIT_DONE``. Until it ends ``s_axis_tready`` is low and no GMII port takes a frame. Register accesses are served during the init phase, so ``pready`` answers from the first access after reset.

Port receive reset
  A frame being received is cut. When its first word has already crossed into the core, the frame is delivered to the core as errored, counted in ``ERRORED`` and never sent store-and-forward, and a cut-through copy already leaving another port ends with a bad FCS. A frame whose first word has not crossed yet is lost whole and counted in ``RX_RESET_LOST``, and so are whole frames still in the port FIFO. With a core that keeps up, this happens when the reset falls within about 100 ns after the SFD. A frame whose reset is first sampled at the receive clock edge right after its SFD edge is ignored and counted nowhere, and so is a frame whose preamble begins during the reset or whose SFD is sampled during the flush. The port takes no frame while its receive domain or the core is in reset, and starts again with a frame whose preamble begins after both are out of reset and whose SFD comes after the port FIFO has finished its flush (at most 13 receive clock cycles plus 13 core clock cycles after the reset ends).

Port transmit reset
  ``gmii_tx_en`` and ``gmii_tx_er`` are low. A frame being transmitted is cut, and the port's reader still reads the rest of it from the buffer (one word per slot, 40 ns) and drops it. While the transmit domain is in reset, frames queued for the port are then taken from the queue and discarded, so the buffer never fills behind a port in reset. A frame still at the head of its queue when the reset ends is sent. The first frame started after the reset ends is sent whole. On a GMII port the core takes frames again once it has seen the end of the reset and the transmit FIFO has flushed, at most 13 ``gmii_tx_clk`` cycles plus 13 core cycles after the reset ends (the first rising edge of ``gmii_tx_clk`` at which ``gmii_tx_rst_n`` is high). A frame queued for the port after the reset ends therefore starts on the wire at most that much later than on an idle port that was not reset, unless the port is still dropping a frame that it had started before the core saw the end of the reset (the frame cut on the wire, or one whose first word reached it during the reset).

  ``TX_RESET_DROP`` counts every frame that the core hands to the port and that the port does not finish because of a transmit reset: the frame cut on the wire, frames whole or in part in the port's transmit FIFO, and frames taken from the queue and discarded during the reset. The core counts a frame as handed over when its first word enters the transmit FIFO and as finished when the port reports the end of its FCS. At a transmit reset every frame handed over and not yet finished counts once, within 40 core cycles after the core sees the reset. So every frame handed to the port counts exactly once in ``TX_FRAMES`` or ``TX_RESET_DROP``. A frame whose FCS ended on the wire within 100 ns before the reset was asserted may be counted in either.

XGMII receive and transmit resets
  They follow the port receive and port transmit reset rules above, for port 4 while ``XG_CTRL.ATTACH`` is set, with ``xgmii_rx_clk`` and ``xgmii_tx_clk`` in place of the GMII clocks. During a transmit reset ``xgmii_txd`` and ``xgmii_txc`` carry idle characters in every lane. A reset of the unselected MAC's domains changes nothing that the core sees. ``XG_STATUS.RX_IN_RESET`` and ``XG_STATUS.TX_IN_RESET`` show each reset as the core sees it, and a receive reset returns the link-fault state to OK.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Description
   * - ``clk``
     - in
     - 1
     - 
     - core clock
   * - ``rst_n``
     - in
     - 1
     - ``clk``
     - core reset
   * - ``gmii_rx_clk``
     - in
     - 6
     - 
     - receive clock of each GMII port
   * - ``gmii_rx_rst_n``
     - in
     - 6
     - ``gmii_rx_clk[p]``
     - receive reset
   * - ``gmii_rxd``
     - in
     - 6 x 8
     - ``gmii_rx_clk[p]``
     - receive data
   * - ``gmii_rx_dv``
     - in
     - 6
     - ``gmii_rx_clk[p]``
     - receive data valid
   * - ``gmii_rx_er``
     - in
     - 6
     - ``gmii_rx_clk[p]``
     - receive error
   * - ``gmii_tx_clk``
     - in
     - 6
     - 
     - transmit clock of each GMII port
   * - ``gmii_tx_rst_n``
     - in
     - 6
     - ``gmii_tx_clk[p]``
     - transmit reset
   * - ``gmii_txd``
     - out
     - 6 x 8
     - ``gmii_tx_clk[p]``
     - transmit data
   * - ``gmii_tx_en``
     - out
     - 6
     - ``gmii_tx_clk[p]``
     - transmit enable
   * - ``gmii_tx_er``
     - out
     - 6
     - ``gmii_tx_clk[p]``
     - transmit error, never asserted
   * - ``xgmii_rx_clk``
     - in
     - 1
     - 
     - XGMII receive clock of port 4
   * - ``xgmii_rx_rst_n``
     - in
     - 1
     - ``xgmii_rx_clk``
     - XGMII receive reset
   * - ``xgmii_rxd``
     - in
     - 64
     - ``xgmii_rx_clk``
     - receive data, lane k in bits 8k+7:8k
   * - ``xgmii_rxc``
     - in
     - 8
     - ``xgmii_rx_clk``
     - receive control, bit k for lane k
   * - ``xgmii_tx_clk``
     - in
     - 1
     - 
     - XGMII transmit clock of port 4
   * - ``xgmii_tx_rst_n``
     - in
     - 1
     - ``xgmii_tx_clk``
     - XGMII transmit reset
   * - ``xgmii_txd``
     - out
     - 64
     - ``xgmii_tx_clk``
     - transmit data, lane k in bits 8k+7:8k
   * - ``xgmii_txc``
     - out
     - 8
     - ``xgmii_tx_clk``
     - transmit control, bit k for lane k
   * - ``s_axis_*``
     - in
     - 64 data
     - ``clk``
     - host to switch: TVALID, TREADY (out), TDATA, TKEEP, TLAST, TDEST (4), TUSER (1)
   * - ``m_axis_*``
     - out
     - 64 data
     - ``clk``
     - switch to host: TVALID, TREADY (in), TDATA, TKEEP, TLAST, TUSER (1)
   * - ``psel``, ``penable``, ``pwrite``, ``paddr[15:0]``, ``pwdata[31:0]``, ``pstrb[3:0]``, ``pprot[2:0]``
     - in
     - 
     - ``clk``
     - APB4 request
   * - ``prdata[31:0]``, ``pready``, ``pslverr``
     - out
     - 
     - ``clk``
     - APB4 response
   * - ``pps``
     - out
     - 1
     - ``clk``
     - one pulse per second of PTP time
   * - ``sample_pulse``
     - out
     - 1
     - ``clk``
     - programmable sample pulse aligned to the second
   * - ``irq``
     - out
     - 1
     - ``clk``
     - interrupt, level, high while any unmasked status bit is set

Multi-port buses are packed with port 0 in the lowest bits.

GMII ports
----------

Receive
~~~~~~~

A frame starts with any number of preamble bytes (0x55) followed by the SFD (0xD5) while ``gmii_rx_dv`` is high, and ends when ``gmii_rx_dv`` falls. The last four bytes are the FCS, which is checked and removed. A frame is errored when any of these holds, and it is then counted once in the first matching counter of this order:

.. list-table::
   :header-rows: 1

   * - Condition
     - Counter
   * - ``gmii_rx_er`` high during the frame, up to byte 1,536 (byte 0 follows the SFD), at which an oversize frame is cut
     - ``RX_GMII_ERR``
   * - shorter than 64 bytes including FCS
     - ``RX_RUNT``
   * - longer than 1,536 bytes including FCS (the frame is truncated there)
     - ``RX_OVERSIZE``
   * - the port's receive FIFO overflowed
     - ``RX_OVERFLOW``
   * - FCS mismatch
     - ``RX_FCS_ERR``

A good frame counts ``RX_GOOD``. An errored frame is never delivered to the host or an interlink and never sent store-and-forward. A cut-through copy of it that was granted at its header leaves with the complement of its correct FCS, also when it reaches the wire only after the error is known.

A frame that finds no free buffer cell at its start, or a local frame that finds its source at its quota, is dropped whole and counted in ``DROP_NOCELL`` or ``DROP_QUOTA`` (section Local quotas). A frame that runs out of cells part way is cut at its last stored word, counted in ``TRUNCATED`` and handled as errored in every respect.

Transmit
~~~~~~~~

Every frame is sent with seven preamble bytes, the SFD and a regenerated FCS, with at least 12 byte times of idle between frames. ``gmii_tx_er`` is never asserted. A frame known to be errored (a cut-through copy of an errored frame, a frame cut by a reset, or a FIFO underrun) ends with the complement of the correct FCS of the bytes sent. Underruns count ``TX_UNDERRUN``.

Timestamps
~~~~~~~~~~

The receive timestamp of a frame is the time of the rising edge of ``gmii_rx_clk[p]`` at which the MAC samples the SFD byte, minus ``RX_LATENCY``. The transmit timestamp is the time of the rising edge of ``gmii_tx_clk[p]`` at which the MAC starts driving the SFD byte, plus ``TX_LATENCY``. Both are taken in the residence counter and in PTP time. In simulation the residence-counter timestamp is within ±1.25 ns of its edge at any port clock offset up to ±100 ppm (the transmit prediction takes the seven byte times before the SFD as exactly 56 ns, which adds at most 5.6 ps at 100 ppm). The PTP-time timestamp is the same sample in whole nanoseconds, so it lies between -1.25 ns and +2.25 ns of the edge. In silicon the synchronizer adds up to one core period (2.5 ns) of uncertainty.

Time counters
~~~~~~~~~~~~~

The residence counter counts ns x 2^16 and advances by 2.5 ns x (1 + ``FREQ_ADJ`` x 2^-40) every core cycle. It is never stepped or slewed. The PTP time (48-bit seconds, 32-bit nanoseconds) advances at the same rate plus a slew. It is stepped only by a software set, and a phase correction is a slew that changes time by at most ``SLEW_RATE`` x 2^-16 of the elapsed time, so time never moves backwards. Both counters read zero in the first cycle after core reset ends and advance from then on. ``TIME_SNAP`` samples both counters in one cycle. ``pps`` rises when the PTP time crosses a whole second. ``sample_pulse`` rises at every whole multiple of ``SAMPLE_PERIOD`` ns after the second. Both stay high for ``PULSE_WIDTH`` ns.

XGMII port
----------

Port 4 has a second attachment, an XGMII at 10 Gb/s. ``XG_CTRL.ATTACH`` selects which of its two MACs is port 4. The core sees port 4 as one port whichever is selected, with the same counters, shadow set, queues and PTP handling. The XGMII carries eight lanes a cycle at 156.25 MHz, single data rate, lane 0 first on the wire. A lane with its control bit set holds a control character:

.. list-table::
   :header-rows: 1

   * - Character
     - Code
     - Use
   * - Idle
     - 0x07
     - between frames
   * - Start
     - 0xFB
     - first byte of the preamble, in lane 0 or lane 4
   * - Terminate
     - 0xFD
     - first lane after the FCS
   * - Error
     - 0xFE
     - marks a bad lane
   * - Sequence
     - 0x9C
     - in lane 0 or lane 4, followed by three data lanes, carries a link fault

Attachment
~~~~~~~~~~

``XG_CTRL.ATTACH`` is static configuration outside the shadow sets. A write that changes it completes with ``pslverr`` and changes nothing unless port 4 is out of service in its active set, no commit of port 4 is pending and ``XG_STATUS.IDLE`` is set. ``XG_STATUS.IDLE`` is set once the GMII receiver of port 4 has been closed for 96 core cycles (port 4 out of service, or attached to the XGMII) and neither MAC holds any part of a frame in either direction. A received frame counts until the core has its last word, and a transmitted frame from the cycle in which its first word is handed to the transmit FIFO to the cycle in which the port reports its end. A frame on the pins of a closed port is not taken and does not count. An accepted write takes effect in the next core cycle. Frames on other ports are not touched by it.

The unselected MAC takes no frame, counts nothing and drives idle: ``gmii_tx_en`` low for the GMII MAC, idle characters in every lane for the XGMII MAC, also while it receives a link fault. After core reset the GMII MAC is selected.

Receive
~~~~~~~

A frame starts with a Start character in lane 0 or lane 4, followed by six preamble bytes (0x55) and the SFD (0xD5), and ends at the Terminate character, which may be in any lane. The bytes between the SFD and the Terminate are the frame, its last four the FCS. The frame is realigned so that its first byte is byte 0 of a word, and it is checked and counted as on GMII (section GMII ports, Receive), with two differences:

- any control character other than Terminate inside a frame, including Error and a Sequence, ends the frame as errored and counts ``RX_GMII_ERR``, which on port 4 stands for both kinds of receive error;
- a Start that is not followed by the six preamble bytes and the SFD starts no frame, and the port waits for the next Start.

Idle may be inserted or deleted between frames in groups of four, as a 10GBASE-R PCS does. The receiver needs no minimum gap beyond one idle lane after the Terminate.

Link fault
~~~~~~~~~~

A local fault sequence is a Sequence character in lane 0 or lane 4 followed by the data bytes 0x00, 0x00, 0x01 in the next three lanes, and a remote fault sequence ends in 0x02. A column is four lanes, so a word holds two. The receive link-fault state is kept as in the reconciliation sublayer of IEEE 802.3 clause 46:

- It becomes local fault (remote fault) after four fault sequences of that kind, each with fewer than 128 columns between it and the one before, and no sequence of the other kind between them. It changes directly between the two kinds by the same count.
- It returns to OK after 128 columns without a fault sequence.

``XG_STATUS.LOCAL_FAULT`` and ``REMOTE_FAULT`` show the state, ``XG_LOCAL_FAULTS`` and ``XG_REMOTE_FAULTS`` count the entries into each, and ``IRQ_STATUS.LINK_FAULT`` is set by every change of either bit. While the state is local fault the transmitter sends remote fault sequences in every column, and while it is remote fault it sends idle. A frame being received when a fault sequence arrives ends as errored.

Transmit
~~~~~~~~

Every frame starts with a Start character in lane 0 or lane 4, six preamble bytes and the SFD, and ends with its regenerated FCS and a Terminate. The gap between frames follows the deficit idle count of IEEE 802.3 clause 46: it is 12 bytes on average over any run of frames, never less than 9 bytes from the Terminate to the next Start, and never more than 15. A frame known to be errored (a cut-through copy of an errored frame, a frame cut by a reset, or a FIFO underrun) ends with the complement of the correct FCS of the bytes sent. Underruns count ``TX_UNDERRUN``.

While the transmitter sends fault sequences or idle because of the link-fault state, it drains instead of sending: each frame that reaches it is discarded whole at line rate, taking the time it would have taken on the wire with its preamble and an average gap. It counts ``XG_TX_DRAINED`` and not ``TX_FRAMES``, and it raises its transmit timestamp and end as if it had been sent, so the transparent clock and peer delay keep their pairing of frames and timestamps, and the queue of port 4 empties at line rate. A frame on the wire when the fault state begins is cut with no Terminate, the rest of it is drained, and it counts in ``XG_TX_DRAINED`` only. Frames are sent again from the next frame boundary after the state returns to OK.

Timestamps
~~~~~~~~~~

The receive timestamp of a frame is the time of the rising edge of ``xgmii_rx_clk`` at which the MAC samples the word holding the SFD, plus 0.8 ns times the SFD's lane, minus ``RX_LATENCY``. The transmit timestamp is the time of the rising edge of ``xgmii_tx_clk`` at which the MAC drives the word holding the SFD, plus 0.8 ns times the SFD's lane, plus ``TX_LATENCY``. The SFD is seven lanes after the Start, so a Start in lane 0 puts the SFD in lane 7 of the same word, and a Start in lane 4 puts it in lane 3 of the next word. The bounds are those of the GMII timestamps: within ±1.25 ns of the reference point in the residence counter in simulation.

Timed start
~~~~~~~~~~~

A frame whose correctionField the transparent clock rewrites (a forwarded or converted Sync, a Pdelay_Resp, a generator Sync) is started at a fixed delay. When such a frame is ready, the MAC takes its transmit timestamp with the lane that the Start will have and places the Start exactly 16 transmit cycles (``XGMII_START_DELAY``, 102.4 ns) later, sending idle meanwhile. Other frames start as soon as their gap allows. So a rewritten frame leaves at most 102.4 ns plus one gap later than it would otherwise, and never with a bad FCS because its correctionField was late.

Speed
~~~~~

At 10 Gb/s port 4 receives and sends at line rate at every frame length from 64 to 1,522 bytes while the GMII ports run at line rate. A frame for port 4 is passed to its egress path only when the whole frame has been read from the buffer, so it is never sent cut-through and never underruns. At 10 Gb/s the egress reader of port 4 takes frames ahead while the frames already read and the transmit FIFO hold at most 184 words together, so that short frames followed by a long one keep line rate. A ring frame queued for port 4 therefore waits behind at most those 184 words and the frame being read, about 2.4 µs, before it is read. The ring-first rule still picks it ahead of every local frame not yet read.

Local quotas
------------

Each local source has its own quota of buffer cells: the host (``HOST_QUOTA``), interlink 0 on port 4 (``IL0_QUOTA``) and interlink 1 on port 5 (``IL1_QUOTA``). The cells of a frame count against the quota of its ingress port from its first cell until it is released. A frame from a local source whose count has reached its quota at the frame's start is dropped whole and counted in ``DROP_QUOTA`` of its ingress port, and the host waits instead (``s_axis_tready`` low) while its count is within 13 cells of ``HOST_QUOTA``. A source never takes cells from another source's quota, so a flood from port 4 towards a 1 Gb/s ring never stops the host or port 5. Generator frames take cells from ``GEN_RESERVE``, outside all three quotas. A quota written below the cells its source already holds takes effect for the next frame start of that source.

Host stream port
----------------

Host to switch (``s_axis``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A frame is the bytes from the destination address to the end of the payload, without FCS, first byte in ``TDATA[7:0]``. ``TKEEP`` is all ones on every beat but the last, where it is contiguous from bit 0. ``TDEST`` on the first beat selects the destination and must stay stable through the frame:

.. list-table::
   :header-rows: 1

   * - TDEST
     - Meaning
   * - 0 or 1
     - redundant send on pair 0 or 1, formatted by the pair's mode (an HSR tag with this node's next sequence number on both ring ports, or a PRP trailer), and in RedBox modes also to the interlink
   * - 8 to 13
     - send on GMII port TDEST - 8 alone, unchanged
   * - others
     - the frame is discarded and counted in ``ERRORED`` of port 6, not in ``RX_GOOD``

``TUSER`` high on the last beat discards the frame. A frame shorter than 14 bytes or longer than 1,518 bytes is discarded and counted. Frames shorter than the minimum are padded with zero bytes on the wire. Host frames are store-and-forward and are never dropped for lack of buffer space. Host traffic needs ``PORT_CTRL.ENABLE`` of port 6 set in its active set. While it is clear, frames from ``s_axis`` are still taken and counted in ``RX_GOOD`` but go nowhere, and no frame is queued for ``m_axis``. At a frame start ``s_axis_tready`` stays low until the buffer can hold a maximum-size frame under ``HOST_QUOTA`` (section Local quotas), and it is low in core reset and during the init phase.

Switch to host (``m_axis``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each frame is preceded by one status beat with ``TUSER`` high and ``TKEEP`` all ones. The frame follows with ``TUSER`` low, formatted as for ``s_axis`` (HSR tag and PRP trailer removed, no FCS). A frame that is shorter than 60 bytes once its tag or trailer is removed is padded with zero bytes to 60, as it would be on a GMII port. ``m_axis_tready`` may be held low for any time. ``m_axis_tlast`` is low in every cycle in which ``m_axis_tvalid`` is low, and from reset on. A stalled host never stalls ring forwarding: frames for the host that find its queue full are dropped and counted in ``DROP_CREDIT`` of their ingress port.

.. list-table:: Status beat
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 47:0
     - ``rx_res``
     - receive timestamp, low 48 bits of the residence counter (ns x 2^16)
   * - 48
     - ``rx_valid``
     - ``rx_res`` holds a GMII receive timestamp
   * - 51:49
     - ``port``
     - ingress port
   * - 55:52
     - ``host_dest``
     - zero for frames from GMII ports
   * - 56
     - ``ptp``
     - reserved, zero
   * - 57
     - ``prp``
     - reserved, zero
   * - 58
     - ``hsr``
     - reserved, zero
   * - 59
     - ``vlan``
     - reserved, zero
   * - 60
     - ``cfg_set``
     - index of the configuration set the frame was received under
   * - 61
     - ``lan``
     - reserved, zero
   * - 63:62
     - 
     - zero

Frame formats
-------------

HSR tag
  The tag follows the source address, or the VLAN tag (EtherType 0x8100) when one is present. It holds EtherType 0x892F, a 4-bit path identifier (3-bit network identifier, then the LAN bit, 0 for A), a 12-bit LSDU size, a 16-bit sequence number and the original EtherType. The LSDU size is the frame length without FCS minus 14, minus 4 more with a VLAN tag. A tagged frame whose LSDU size does not match is errored in every respect.

PRP trailer
  The last six bytes before the FCS: 16-bit sequence number, 4-bit LAN identifier (0xA or 0xB), 12-bit LSDU size, then the suffix 0x88FB. The LSDU size is counted as for the HSR tag and includes the trailer. A frame carries a trailer only when the suffix, a LAN identifier of A or B and the LSDU size all match. A payload whose last bytes look like a trailer but fail any of these is an ordinary frame. Padding goes before the trailer.

Padding
  A frame leaving a GMII port is at least 60 bytes without FCS. A frame that falls short after a tag or trailer is removed, or a short host frame, is padded with zero bytes at the end of its payload. A frame that gets a tag or a trailer is first padded to 60 bytes without them, so it leaves at least 66 bytes long and is still a minimum-size frame once a receiver removes the tag or trailer. The LSDU size counts the padding. A frame whose tag is replaced by a trailer, or whose trailer is replaced by a tag, is padded the same way after the removal.

  .. list-table::
     :header-rows: 1

     * - Stored frame (L bytes without FCS)
       - Sent as
       - Length sent
     * - untagged, tag inserted
       - head, tag, payload, padding
       - ``max(L, 60) + 6``
     * - untagged, trailer appended
       - frame, padding, trailer
       - ``max(L, 60) + 6``
     * - tagged, tag replaced by a trailer
       - head, payload, padding, trailer
       - ``max(L - 6, 60) + 6``
     * - with a trailer, trailer replaced by a tag
       - head, tag, payload, padding
       - ``max(L - 6, 60) + 6``
     * - tagged or with a trailer, tag or trailer removed
       - head, payload, padding
       - ``max(L - 6, 60)``

Forwarding in HSR node mode
---------------------------

Ports A and B of a pair in HSR node mode are ring ports. The interlink of the pair drops every frame in HSR node and PRP node modes. The node address is ``NODE_ADDR`` of the configuration set the frame started under.

.. list-table::
   :header-rows: 1

   * - Received on
     - Frame
     - Sent to
   * - A or B
     - tagged, source is the node address
     - nowhere (``OWN``)
   * - A or B
     - tagged, destination is the node address
     - host once
   * - A or B
     - tagged, group destination
     - the other ring port (cut-through) and the host once
   * - A or B
     - tagged, other unicast
     - the other ring port (cut-through)
   * - A or B
     - untagged, for this node or a group address
     - host, no duplicate check
   * - A or B
     - untagged, other unicast
     - nowhere
   * - host, TDEST = pair
     - any
     - both ring ports of the pair, tagged with the node's next sequence number, path identifier = network identifier of the egress port and its LAN bit (0 on A, 1 on B)

The duplicate table gives the rules "never twice out one port" and "deliver to the host once":

- The key is the source address and sequence number of the tag. PTP frames use a key of their own that also holds a PTP flag and the tag's path identifier, so they never share an entry with data frames of the same source.
- A copy is sent to a port only if no other copy with the same key was sent there, or is being sent there, within the forget time. A copy sent while an earlier copy is still being received is held until its own end and sent only if the earlier copy ended errored. When the held copy ends first, it waits for the end of the earlier copy. In a single ring this never happens, because the copies from the two sides never want the same port, but it does in a QuadBox (section Forwarding in QuadBox mode).
- A copy received good on a port marks that port, so the frame is never sent back to it. PTP Sync and Announce never mark their arrival port, so they travel the ring in both directions as IEC 62439-3 Annex A asks. A QuadBox marks the arrival port of every copy, Sync and Announce included, and does so from the header (section Forwarding in QuadBox mode).
- A copy that ended errored does not count as sent, but a later copy with the same key is held until its own FCS is known. So a corrupt frame never circulates, and a corrupt first copy never blocks the good one.
- Entries are forgotten after ``FORGET_TIME`` x 2^14 core cycles. An entry of another domain or of an earlier epoch of the domain never discards a frame.

The node keeps one 16-bit sequence counter for both pairs. It is zero after core reset, advances by one for every redundant host frame that is queued on at least one port and for every HSR-tagged peer delay frame, and wraps. A PTP host frame to a pair in PRP node mode leaves without a trailer and takes no number. Host frames sent to one port alone (``TDEST`` 8 to 13) do not use it.

A frame received on a ring port counts ``UNIQUE`` when a copy was queued for the host, also when the frame was taken without a duplicate check, and ``DUPLICATE`` when the table was asked, the host had queue credit and no copy was granted. Copies to the other ring port do not count.

Cut-through and priority
  Ring-to-ring copies leave by cut-through when ``CUT_THROUGH`` is set in the ingress port's set. The transmit side starts a frame only at a frame boundary and takes ring traffic ahead of link-local PTP frames, generator frames and local frames, in that order, and the highest VLAN priority (PCP, or the ingress port's default priority) first within a class. A ring frame therefore waits behind at most one local frame already on the wire.

Transparent clock
  A PTP Sync (one-step) or converted Sync forwarded between GMII ports (ring ports and, in RedBox modes, interlinks) has its correctionField increased by its residence time (transmit timestamp minus receive timestamp, from the residence counter) plus the link delay of its ingress port. The link delay is the one measured by peer delay while it is valid and the port's ``PD_CTRL.OVERRIDE`` bit is clear, else ``LINK_DELAY`` of the port (section Peer delay). The FCS is regenerated. An errored Sync leaves with a bad FCS. Follow_Up, Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up are never forwarded. PTP frames reach the host only when ``PTP_TO_HOST`` is set in the ingress port's set.

Step converter
  A good two-step Sync (twoStep flag set) received on a ring port of an HSR pair, or on an interlink whose pair forwards it, is never cut through. It is held in the buffer until a Follow_Up arrives on the same port with the same sourcePortIdentity, domainNumber and sequenceId. A Follow_Up received on any other port never releases it. At the release the Sync is decided like any store-and-forward frame, under the configuration set it started with, and only then makes its duplicate-table request with that set's epoch. Every copy to a GMII port leaves as a one-step Sync:

  - originTimestamp is the Follow_Up's preciseOriginTimestamp,
  - correctionField is the Sync's plus the Follow_Up's, plus residence time and ``LINK_DELAY`` as above,
  - the twoStep flag is clear, and every other byte is as received.

  The Follow_Up itself is never forwarded. The host copy of a converted Sync is the two-step Sync as received. With ``PTP_TO_HOST`` set, the host gets the Follow_Up first and the Sync at its release after it, when both carry the same VLAN priority. Each port holds at most 4 Syncs at a time. A Sync that finds every hold of its port taken is dropped and counted in ``STEP_NOSLOT``. A held Sync whose Follow_Up has not arrived ``HOLD_TIME`` to ``HOLD_TIME`` + 1 units of 4,096 core cycles after its end is dropped and counted in ``STEP_TIMEOUT``, and a Follow_Up that releases nothing is counted in ``STEP_ORPHAN``, all at the ingress port. A dropped Sync reaches no port and leaves no state in the duplicate table. A held Sync counts against the buffer like any other frame, and its port keeps the configuration set of the Sync until the release, so a commit of that port can stay pending for up to the hold time.

Forwarding in PRP node mode
---------------------------

Ports A and B of a pair in PRP node mode are the node's connections to LAN A and LAN B. Nothing is forwarded from one LAN port to the other, and the interlink of the pair drops every frame. The LAN of a port is ``LAN`` of its active set (0 is LAN A), and a received frame carries a trailer only when it passes every check of the PRP trailer under Frame formats.

.. list-table::
   :header-rows: 1

   * - Received on
     - Frame
     - Sent to
   * - A or B
     - valid trailer, not PTP, for the node address or a group address
     - host once, trailer removed
   * - A or B
     - no valid trailer, or PTP, for the node address or a group address
     - host, no duplicate check, a valid trailer removed (PTP only when ``PTP_TO_HOST`` is set)
   * - A or B
     - other unicast
     - nowhere
   * - host, TDEST = pair
     - not PTP
     - A and B, each with a trailer that holds the node's next sequence number, the LAN of the egress port and the LSDU size
   * - host, TDEST = pair
     - PTP
     - A and B unchanged, without a trailer, no duplicate check, and no number of the node's sequence counter

Every decision is made at the end record of a good frame, so an errored frame reaches nobody. The source address is not compared with the node address, so a frame of this node that comes back on a LAN is treated like any other. The duplicate key of a frame with a trailer is the source address and the trailer's sequence number, and the copy that arrives first is delivered. A redundant host frame registers its key with both LAN ports as candidates, so it takes one number of the node's sequence counter and its two copies carry the same number. It is not sent to a LAN port whose entry for its key is already marked (a frame with that key came in there within the forget time and was checked for the host), and this counts in no counter. A valid trailer whose LAN identifier differs from the LAN of the port counts ``WRONG_LAN``, and the frame is still delivered. A frame counts ``UNIQUE`` when a copy was queued for the host, and ``DUPLICATE`` when the table was asked, the host had queue credit and no copy was granted.

Forwarding in RedBox modes
--------------------------

A pair in HSR-SAN RedBox or HSR-PRP RedBox mode connects its ring (ports A and B) to the network behind its interlink I (port 4 for pair 0, port 5 for pair 1). All three GMII ports of the pair must be given the same mode. A frame follows the mode of the set it started under on its own ingress port, and a host frame follows the active set of port A of the pair. The ring ports behave as in HSR node mode and add the interlink as a destination. Nodes behind the interlink are proxy nodes, and the RedBox learns their addresses in the proxy node table described below.

In HSR-PRP mode the interlink is one PRP LAN. Its LAN is ``LAN`` of the interlink's set (0 is LAN A) and its PRP network identifier is ``NET_ID`` of the interlink's set. The ring ports keep their own ``NET_ID`` for the tags of host frames.

HSR-SAN RedBox
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Received on
     - Frame
     - Sent to
   * - A or B
     - tagged, source is the node address or a proxy node of the pair
     - nowhere (``OWN``)
   * - A or B
     - tagged, destination is the node address
     - host once
   * - A or B
     - tagged, unicast to a proxy node of the pair
     - interlink once, tag removed
   * - A or B
     - tagged, group destination
     - the other ring port (cut-through), the host once, the interlink once with the tag removed
   * - A or B
     - tagged, other unicast
     - the other ring port (cut-through), the interlink once with the tag removed
   * - A or B
     - untagged
     - as in HSR node mode
   * - I
     - untagged, destination is the node address
     - host, no duplicate check
   * - I
     - untagged, unicast to a proxy node of the pair
     - nowhere
   * - I
     - untagged, group destination
     - A and B, tagged with the node's next sequence number and the path identifier of the egress port as host frames are, and the host
   * - I
     - untagged, other unicast
     - A and B, tagged with the node's next sequence number and the path identifier of the egress port as host frames are
   * - I
     - HSR-tagged
     - nowhere (``LINK_TAGGED``)
   * - host, TDEST = pair
     - any
     - A and B tagged as in HSR node mode, and the interlink untagged

HSR-PRP RedBox
~~~~~~~~~~~~~~

The rules are those of HSR-SAN mode with these changes:

- A ring frame goes to the interlink only when the network identifier of its tag (path identifier bits 3:1) differs from ``NET_ID`` of the interlink's active set, because such a frame came from this PRP network. It leaves with its tag replaced by a PRP trailer that holds the tag's sequence number and the interlink's LAN. A PTP frame leaves with the tag removed and no trailer.
- A frame from the interlink with a valid trailer that is not a PTP frame is tagged with the trailer's sequence number, and its trailer is removed. A frame without a valid trailer, and every PTP frame, is tagged with the node's next sequence number, and a trailer it may carry is removed.
- Both ring copies of a frame from the interlink carry the path identifier ``{NET_ID, LAN}`` of the interlink's set (bits 3:1 the network identifier, bit 0 the LAN, 0 for A).
- A valid trailer whose LAN identifier differs from the interlink's LAN counts ``WRONG_LAN`` of the interlink, and the frame is still forwarded.
- A copy of an interlink frame for the host has its trailer removed.
- A redundant host frame goes to the interlink with a trailer that holds the sequence number of its ring copies and the interlink's LAN. A PTP host frame goes to the interlink without a trailer.

Rules of both RedBox modes
~~~~~~~~~~~~~~~~~~~~~~~~~~

- The node address of a frame is ``NODE_ADDR`` of the set it started under on its ingress port. The host is a destination for the node address and for group addresses (bit 0 of the first destination byte), and for PTP frames only when ``PTP_TO_HOST`` is set in the ingress port's set.
- A PTP frame goes to the ring or the interlink only when it is a Sync or an Announce and its destination is not the node address. Ring copies and interlink copies of a one-step Sync have their correctionField updated by the transparent clock.
- A port is a destination only while it is enabled in its active set.
- Only ring port to ring port copies leave by cut-through. Every copy to or from the interlink or the host is store-and-forward and is decided at the end record of a good frame, so an errored frame reaches neither. A tagged ring frame whose cut-through copy was granted makes its interlink and host decisions at its end record, together with the confirmation of the cut-through grant.
- Copies of frames from the host or the interlink are local traffic (queue class local, the local quota applies). Copies of ring frames are ring traffic.
- The node's one sequence counter is shared by host frames and interlink frames of both pairs. An interlink frame that takes a number advances it when at least one of its destinations had queue credit, exactly as a host frame does.

Duplicate table in RedBox modes
  Every key and table request of a ring frame is that of HSR node mode, with the interlink added to the candidates at the end record. The interlink's bit in the entry gives "to the interlink once per key", whichever ring port and whichever direction the copies arrive from. An interlink frame that goes to a ring port makes one end-time request at its good end with the key (source address, sequence number, PTP flag, path 0), where the sequence number is the trailer's or the node's next number as above. The request sets the interlink's bit as the arrival port and asks for A, B and the host. An interlink frame for the node address alone makes no request and takes no sequence number. A redundant host frame registers its key with the ring ports and the interlink as candidates.

Counters in RedBox modes
  A frame received on a ring port of a RedBox pair counts ``UNIQUE`` when a copy was queued for the host or the interlink, and ``DUPLICATE`` when the table was asked, the host or the interlink had queue credit, and neither was granted. A frame received on the interlink counts ``UNIQUE`` when a copy was queued for any port, and ``DUPLICATE`` when the table was asked, some destination had credit and none was granted. ``OWN`` counts ring frames removed because their source is the node address or a proxy node. Interlink frames count ``ERRORED`` and ``DROP_CREDIT`` as on any port. A good HSR-tagged frame received on an interlink whose frame set is enabled and in a RedBox mode counts ``LINK_TAGGED`` of the interlink at its end record. An errored one counts ``ERRORED`` only.

Proxy node table
~~~~~~~~~~~~~~~~

The proxy node table holds 128 addresses, each with its pair. It is organized as 32 sets of four ways, and entry ``e`` is way ``e[6:5]`` of set ``e[4:0]``. The set of an address ``a[47:0]`` (first byte on the wire in bits 47:40, as ``NODE_ADDR``) is the 5-bit hash ``h[i] = XOR of a[j] for every j in 0 to 47 with j mod 5 = i``.

Learning
  At the good end record of a frame received on an interlink, the source address is learned for the interlink's pair when both the frame's set and the interlink's active set are in a RedBox mode, the source is not a group address and the frame is not HSR-tagged. When a valid entry of the set holds that address and pair, its age restarts. Otherwise the lowest free way of the set takes the address with a new age, and ``PROXY_LEARN_MISS`` counts. When all four ways hold valid entries, the address is not learned, and both ``PROXY_LEARN_MISS`` and ``PROXY_OVERFLOW`` count. Errored frames are never learned.

Lookup
  The source and the destination of every header record are looked up among the valid entries of the ingress port's pair when forwarding takes the record. The result is used on the ports of RedBox pairs. On a ring port, a tagged frame from a proxy node is removed as its originator's, and a unicast to a proxy node is not sent to the other ring port. On the interlink, a unicast to another proxy node of the pair is sent nowhere, because that node is on the interlink's own network. It takes no sequence number and makes no table request, and its source is still learned. A learn is seen by the lookups of header records that forwarding takes from the classifiers 17 or more cycles after it has evaluated the learning end record. Records taken earlier may or may not see it. When no other port, the host included, has frames in the core, forwarding evaluates the end record of a frame of 64 bytes or more from a GMII port at most 3 ``gmii_rx_clk`` cycles plus 48 core cycles after the rising edge of ``gmii_rx_clk`` that samples its last byte. Other traffic can delay it further.

Ageing
  A tick is 2^20 core cycles (2.62144 ms). An entry's age is the number of ticks that started since it was learned or last refreshed. When ``PROXY_FORGET`` is not zero, an entry whose age reaches ``PROXY_FORGET`` is removed within 128 core cycles. ``PROXY_FORGET`` = 0 turns ageing off.

Clearing
  All entries of a pair are removed within two cycles after a commit changes the active mode of any of the pair's ports (A, B or I). ``PROXY_CTRL`` removes all entries, the entries of one pair or the entry named by ``PROXY_INDEX``. A learn is lost when all entries or its pair's entries are removed in any cycle from the one in which forwarding evaluates its end record to the one in which it is written, or when the entry it would write is removed in the cycle it is written. A lost learn still counts. The table is empty after core reset.

Order on one set
  Learns are written in the order forwarding evaluated their end records. When a removal, a learn and an ageing step meet on one entry in one cycle, the removal wins over the learn and the learn wins over ageing, so a refreshed entry is never aged out by the step that read its old age. A register read never changes the table and sees it as it was in the cycle it was sampled.

Access
  ``PROXY_ENTRY_HI``, ``PROXY_ENTRY_LO`` and ``PROXY_ENTRY_AGE`` show entry ``PROXY_INDEX``, sampled two cycles before the access phase of the read. An entry that is not valid reads zero in all three. Software that needs a consistent address reads ``PROXY_ENTRY_HI``, ``PROXY_ENTRY_LO`` and ``PROXY_ENTRY_HI`` again.

Forwarding in QuadBox mode
--------------------------

A QuadBox joins two HSR rings in one node. Ring 1 is pair 0 (ports 0 and 1) and ring 2 is pair 1 (ports 2 and 3). A port is a QuadBox port when its active mode is QuadBox (``PORT_CTRL.MODE`` 4), and all four ring ports must be given this mode. The interlinks (ports 4 and 5) drop every frame in QuadBox mode, as in HSR node mode. A received frame follows the rules below when the set it started under on its ingress port is in QuadBox mode, and its node address is ``NODE_ADDR`` of that set. For a frame received on one ring, the other ring is the pair of the other two ring ports.

.. list-table::
   :header-rows: 1

   * - Received on
     - Frame
     - Sent to
   * - ring port
     - tagged, source is the node address
     - nowhere (``OWN``)
   * - ring port
     - tagged, destination is the node address
     - host once
   * - ring port
     - tagged, group destination
     - the other port of the same ring, both ports of the other ring, and the host once
   * - ring port
     - tagged, other unicast
     - the other port of the same ring and both ports of the other ring
   * - ring port
     - untagged, for this node or a group address
     - host, no duplicate check
   * - ring port
     - untagged, other unicast
     - nowhere
   * - host, TDEST = pair
     - any
     - all four ring ports, each copy tagged with the node's next sequence number and the path identifier of its egress port, as in HSR node mode
   * - host, TDEST 8 to 13
     - any
     - as in HSR node mode

The rules of the table are applied as follows:

- The other port of the same ring is a destination while it is enabled in its active set. A port of the other ring is a destination only while it is enabled and its own active mode is QuadBox, so a reconfiguration that is only half done never sends frames into a ring that is not part of the QuadBox. Destinations are taken at the time of the decision, which is the header for a cut-through frame.
- A copy into the other ring leaves with its HSR tag exactly as received, with the same path identifier, sequence number and LSDU size. Untagged frames never cross to the other ring.
- Every ring-to-ring copy, into the same ring or into the other one, leaves by cut-through when ``CUT_THROUGH`` is set in the ingress port's set, and is decided at the header. Otherwise all its destinations are decided at the good end. Copies into the other ring are ring traffic, and the ring-to-ring latency target applies to them. A destination without queue credit at the header is dropped for that frame and counts ``DROP_CREDIT``. It is not asked for again at the end.
- A PTP frame goes to ring ports only when it is a Sync or an Announce and its destination is not the node address. It then goes to the same ports as a tagged frame of its destination. Follow_Up and peer delay frames are never forwarded. A PTP frame reaches the host only when ``PTP_TO_HOST`` is set in the ingress port's set. Copies of a one-step Sync to ring ports of either ring have their correctionField updated by the transparent clock with the link delay of the ingress port.
- A good two-step Sync on a QuadBox port is held by the step converter as on any ring port, and at its release it is decided at its end, with store-and-forward copies to the destinations of the table above, each a converted one-step Sync.
- Supervision frames received on a QuadBox port are group frames, so they are sent to the other port of the same ring and into the other ring, reach the host by ``SUP_TO_HOST`` and count ``SUPERVISION_RX``.
- A host frame with ``TDEST`` of a QuadBox pair goes into both rings, so that a break in either ring loses it for no node. Its ``TDEST`` pair is a QuadBox pair when the active mode of the pair's port A is QuadBox. The ports of that pair are destinations while they are enabled, and the ports of the other ring under the rule of the first bullet. All copies carry one number of the node's sequence counter, which advances once. The frame is registered in the duplicate table in domain 0 with the epoch of the active set of the pair's port A, with every port it is queued on as a candidate. Generator and supervision frames of a QuadBox pair go to the pair's own two ring ports only.

Duplicate table in QuadBox mode
  All four ring ports are one domain (domain 0) with one epoch. A frame from a QuadBox port uses the key of HSR node mode, the domain 0 and the epoch of its set. Because the tag is kept, every copy of a frame in either ring has the same key, and one entry holds the states of all four ring ports and the host. The duplicate rules of HSR node mode apply to the four ports together:

  - At the header of every tagged frame that the table above sends to a ring port (own frames, frames for the node address alone, PTP messages other than Sync and Announce and two-step Syncs excepted), the ingress port becomes provisional when its state is clear. This mark is made with or without cut-through, and for Sync and Announce too.
  - At the header of a cut-through frame, each destination with queue credit is sent the frame when its state is clear, and becomes provisional. A destination that is provisional or sent-errored is held until the frame's own good end. A destination that is firm is not sent.
  - At a good end the provisional ports of the header, the ingress port included, become firm, then the ingress port becomes firm (Sync and Announce too), then the held destinations, the host and, without cut-through, every destination with queue credit are asked for. Each is sent when it is clear or sent-errored and becomes firm. A held destination that is still provisional waits for the end of the copy that holds it. It is sent if that copy ends errored, and dropped if it ends good. A destination without queue credit at the end is dropped and counts ``DROP_CREDIT``.
  - At an errored end the provisional ports of the header, the ingress port included, become sent-errored, and nothing is sent to the host.

  So a frame leaves each of the four ports at most once with a good FCS within the forget time (a copy cut through from a corrupt copy leaves with a bad FCS and can be followed by a good one), the host gets it once, and a frame that crossed to the other ring and comes back to the QuadBox round that ring is discarded. A corrupt first copy never blocks the good one. For example, when a corrupt first copy received on port 0 was cut through to ports 2 and 3, the good copy from port 1 is held for ports 2 and 3 at its header and sent to both at its good end.

  Because the ingress port is marked at the header, a copy that comes back round the other ring while the first copy is still being received is held for the first copy's port and never cut through to it. It is sent there at its own good end only when the first copy ended errored, and is dropped for that port when the first copy ended good. A Sync or Announce that comes back round the other ring finds the ports of the ring it came from marked and is never sent back into that ring. A two-step Sync is decided only at its release, and its ingress port is marked then.

  A decision waits only when its copy started within a few nanoseconds after the copy that holds it and ended first, so no port has two waiting decisions, and the port of the holding copy has none. A waiting decision never loses its ports. Each GMII port has room for one waiting decision, and the next end of a port is decided only after the port's previous decision is done. This delays that port's later frames and loses nothing, and the end of the copy that a decision waits for is never held back behind it.

Counters in QuadBox mode
  A frame received on a QuadBox port counts ``UNIQUE`` when a copy was granted to the host or to a port of the other ring, at its header or at its end. It counts ``DUPLICATE`` when the table was asked, the host or a port of the other ring was a destination with queue credit at the header or the end, and none of them was granted. A decision that waits is counted when its last wait is over. ``OWN`` counts tagged frames whose source is the node address. ``ERRORED`` and ``DROP_CREDIT`` count as on any port, and an errored frame counts neither ``UNIQUE`` nor ``DUPLICATE``.

Commit
  A commit that changes the QuadBox membership of a port starts an epoch round in both domains (section Configuration and commit). Frames follow the set they started under. A frame received under a set that is not in QuadBox mode follows the rules of that set's mode, and a QuadBox frame is never sent to a port of the other ring whose active mode is not QuadBox.

Peer delay
----------

Every GMII port whose ``PD_CTRL.ENABLE`` bit is set and whose active set is enabled runs the peer delay mechanism of IEEE 1588 with the settings of the power profile (IEC/IEEE 61850-9-3). It sends a Pdelay_Req every ``PD_INTERVAL`` microseconds, which is 1 s after core reset (logMinPdelayReqInterval 0), answers every Pdelay_Req it receives with a one-step Pdelay_Resp, and accepts responses from one-step and two-step peers. All enabled ports send their requests at the same tick of one timer, and a microsecond is 400 core cycles. Peer delay is off after core reset.

Peer delay frames are link-local. This node sends them to their own port only, in the link-local class ahead of generator and local frames, never forwards a received one and never enters them in the duplicate table. The design note of the peer delay unit gives the internal path.

Frame layout
~~~~~~~~~~~~

Both generated messages are 68 bytes without FCS before any tag, multi-byte fields most significant byte first:

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Pdelay_Req
     - Pdelay_Resp
   * - 0 to 5
     - destination
     - 01-80-C2-00-00-0E
     - 01-80-C2-00-00-0E
   * - 6 to 11
     - source
     - node address of the port's active set
     - node address of the port's active set
   * - 12 to 13
     - EtherType
     - 0x88F7
     - 0x88F7
   * - 14
     - transportSpecific, messageType
     - 0x02
     - 0x03
   * - 15
     - versionPTP
     - 0x02
     - 0x02
   * - 16 to 17
     - messageLength
     - 54
     - 54
   * - 18
     - domainNumber
     - 0
     - domainNumber of the request
   * - 19
     - reserved
     - 0
     - 0
   * - 20 to 21
     - flagField
     - 0x0000
     - 0x0000 (twoStepFlag clear)
   * - 22 to 29
     - correctionField
     - 0
     - correctionField of the request plus the turnaround, written by the rewriter
   * - 30 to 33
     - reserved
     - 0
     - 0
   * - 34 to 41
     - sourcePortIdentity.clockIdentity
     - clock identity of the exchange (see below)
     - the node's clock identity when the frame starts
   * - 42 to 43
     - sourcePortIdentity.portNumber
     - port + 1
     - port + 1
   * - 44 to 45
     - sequenceId
     - the port's request count, 0 first after core reset
     - sequenceId of the request
   * - 46
     - controlField
     - 0x05
     - 0x05
   * - 47
     - logMessageInterval
     - 0x7F
     - 0x7F
   * - 48 to 57
     - originTimestamp, requestReceiptTimestamp
     - 0
     - 0
   * - 58 to 67
     - reserved, requestingPortIdentity
     - 0
     - sourcePortIdentity of the request

The turnaround of a response is the time from the request's receive timestamp to the response's transmit timestamp, from the residence counter. The format on the wire depends on the role of the port:

.. list-table::
   :header-rows: 1

   * - Port
     - Format
     - Reason
   * - ring port of a pair in HSR node, HSR-SAN RedBox, HSR-PRP RedBox or QuadBox mode
     - HSR tag inserted after the source address, with the node's next sequence number and the port's path identifier
     - IEC 62439-3 Annex A keeps the HSR tag on PTP messages in the ring, so that a receiver checks the LSDU size and drops a truncated message, and every frame on a ring port is a tagged frame
   * - ring port of a pair in PRP node mode
     - no HSR tag and no PRP trailer
     - peer delay messages are specific to each LAN and bypass duplicate discard (IEC 62439-3 Annex A), and the PRP LAN bridge that is the peer does not keep a trailer
   * - interlink
     - as above
     - the peer of an interlink is an ordinary Ethernet port, a SAN or a PRP LAN bridge

Received Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up are accepted with or without a VLAN tag and an HSR tag. A received Pdelay_Req is answered in the format of the port it came in on.

Link delay
~~~~~~~~~~

A Pdelay_Resp matches a request when it comes in on the request's port with the request's sequenceId and the request's sourcePortIdentity as requestingPortIdentity. A Pdelay_Resp_Follow_Up completes the exchange when it matches in the same way and also carries the sourcePortIdentity of the first matching Pdelay_Resp of the exchange. A follow-up from any other responder is ignored. With t1 the transmit timestamp of the request and t4 the receive timestamp of the response, both from the residence counter, the sample is

  one-step response: ((t4 - t1) - correctionField of the Pdelay_Resp) / 2

  two-step response: ((t4 - t1) - (responseOriginTimestamp - requestReceiptTimestamp) - correctionField of the Pdelay_Resp - correctionField of the Pdelay_Resp_Follow_Up) / 2

in ns x 2^16, with the halving done by an arithmetic shift right. A sample is refused when the two-step turnaround is one second or more, when the turnaround does not fit in 48 bits signed, or when the sample lies outside ±32,768 ns. The filtered link delay of a port is seeded with its first good sample and then moves by (sample - link delay) shifted right arithmetically by ``PD_FILTER.SHIFT`` at every good sample.

An exchange ends at the next tick. It is missed when no matching response (with its follow-up for a two-step peer) came in time, when the request's transmit timestamp is missing, when its sample was refused, when a second matching Pdelay_Resp came in it, or when the port's receive domain was in reset at any time during it. A good sample is held until that tick and enters the filter there, so ``PD_DELAY``, ``PD_SAMPLE`` and the valid flag change at the tick that ends the exchange of the sample. The exchange of a refused sample counts as missed (``PD_RESP_MISSED`` and the run towards ``PD_LOST_LIMIT``) when the calculation refuses the sample, not at the tick.

Two responders
  IEEE 1588 treats several Pdelay_Resp to one Pdelay_Req as a fault of the link. A matching Pdelay_Resp that comes after the first matching one of the same exchange, from the same responder or another, counts ``PD_MULTI_RESP`` once for the exchange, and the exchange gives no sample and is missed. A second response that comes after the tick belongs to no exchange and is ignored.

Clock identity in flight
  The Pdelay_Req of an exchange carries the node's clock identity of the cycle of the tick that starts the exchange, with the port's portNumber, and the responses of that exchange are matched against that portIdentity until the next tick. A new clock identity that becomes active during an exchange (section Clock identity) therefore never costs that exchange, and the next exchange uses the new identity. A Pdelay_Resp carries the identity in use when its frame starts.

Lost exchanges
  Missed exchanges count ``PD_RESP_MISSED``. When ``PD_LOST_LIMIT`` exchanges in a row are missed (0 acts as 1), the link delay becomes invalid: ``PD_VALID`` and ``PORT_STATUS.LINK_DELAY_VALID`` of the port fall, and the transparent clock adds ``LINK_DELAY`` of the port instead. The next good sample seeds the filter again and sets the flag. Clearing ``ENABLE`` of a port makes its link delay invalid at once and ends its exchange without counting it. ``PD_DELAY`` keeps its last value while invalid.

Bound
  Between two nodes of this design with ``RX_LATENCY`` and ``TX_LATENCY`` zero, every good sample lies within ±2.5 ns of the cable delay of the link (the time from the SFD edge on one node's transmit lines to the same edge on the other's receive lines), at any GMII clock offset up to ±100 ppm, when both core clocks run at their nominal rate. Each of the four timestamps is within ±1.25 ns of its edge, which gives ±5 ns on (t4 - t1) - turnaround, halved by the shift (which rounds down by at most 2^-16 ns more). A rate difference r between the two residence counters adds up to |r| x turnaround / 2, and a rate error e of the measuring node's counter adds |e| x cable delay. The filtered value is a weighted mean of good samples and stays within the same bound, less at most 2^``SHIFT`` x 2^-16 ns of truncation. With a two-step peer whose timestamps are whole nanoseconds of PTP time, each of them within -1.25 ns to +2.25 ns of its edge, the bound is ±3 ns.

Supervision frames
------------------

Every pair whose ``SUP_CTRL.ENABLE`` bit is set sends IEC 62439-3 supervision frames, so that the other nodes of its ring or LANs learn this node and, in RedBox modes, the proxy nodes behind its interlink. Supervision is off after core reset. The mode and the node address of a pair are those of the active set of its port A at the start of each round, as for a redundant host frame.

Schedule
~~~~~~~~

One interval timer serves both pairs. It is held at zero while both ``ENABLE`` bits are clear and ticks every ``SUP_INTERVAL`` microseconds after that (0 acts as 1). The value after core reset gives 2 s, the LifeCheckInterval of IEC 62439-3. A microsecond is 400 core cycles, so the first tick comes ``SUP_INTERVAL`` x 400 core cycles after the cycle in which the first bit was set. At a tick every pair with its ``ENABLE`` set starts a round, whatever its mode.

A round sends the node's own frame first. In both RedBox modes it then reads the 128 proxy node table entries in index order, one per cycle, and sends one proxy frame for every entry that is valid and belongs to the pair when it is read. An entry learned after the read position has passed it is announced in the next round, and an entry removed after it was read is still announced in this round. When both pairs start a round at one tick, pair 0 goes first. A tick that finds the previous round of a pair still waiting or running is dropped for that pair and counts ``SUP_LATE``, so rounds never queue up behind a stalled mux. Clearing an ``ENABLE`` bit drops the pair's waiting tick and ends its round after the frame in progress.

Frame layout
~~~~~~~~~~~~

The generator writes 60-byte frames without FCS, multi-byte fields most significant byte first, and hands them to the local frame mux as generator stream 2, behind peer delay and the PTP generator and ahead of host frames. Each goes to the pair like a host frame with ``TDEST`` of the pair, so it leaves both ports of the pair in the pair's format, with the generator reserve of the buffer, queue class generator and never to the interlink. The node address is ``A``, and a proxy node's address is ``P``.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Own frame
     - Proxy frame
   * - 0 to 5
     - destination
     - 01-15-4E-00-01-``SUP_DST.LOW``
     - 01-15-4E-00-01-``SUP_DST.LOW``
   * - 6 to 11
     - source
     - ``A``
     - ``A``
   * - 12 to 13
     - EtherType
     - 0x88FB
     - 0x88FB
   * - 14 to 15
     - SupPath (bits 15:12) and SupVersion (bits 11:0)
     - 0x0001
     - 0x0001
   * - 16 to 17
     - SupSequenceNumber
     - the node's supervision count
     - the node's supervision count
   * - 18
     - TLV1 type
     - 23 (0x17) in HSR node, RedBox and QuadBox modes, 20 (0x14) in PRP node mode
     - 23 (0x17)
   * - 19
     - TLV1 length
     - 6
     - 6
   * - 20 to 25
     - TLV1 MacAddress
     - ``A``
     - ``P``
   * - 26
     - TLV2 type, or TLV0 type
     - 0 (TLV0)
     - 30 (0x1E, RedBox)
   * - 27
     - TLV2 length, or TLV0 length
     - 0
     - 6
   * - 28 to 33
     - TLV2 RedBoxMacAddress
     - 0
     - ``A``
   * - 34 to 35
     - TLV0
     - 0
     - 0x0000
   * - 36 to 59
     - padding
     - 0
     - 0

The supervision count is one 16-bit counter of the node. It is zero after core reset, each frame of either pair, own or proxy, carries its value, and it advances by one per frame and wraps.

On the wire the frame gets the format of its pair:

.. list-table::
   :header-rows: 1

   * - Pair mode
     - Sent on A and B
     - Length without FCS
   * - HSR node, HSR-SAN RedBox, HSR-PRP RedBox, QuadBox
     - bytes 0 to 11, HSR tag (0x892F, path identifier of the egress port, LSDU size 52, the node's next sequence number), bytes 12 to 59
     - 66
   * - PRP node
     - bytes 0 to 59, PRP trailer (the node's next sequence number, LAN identifier of the egress port, LSDU size 52, 0x88FB)
     - 66

Both copies of one frame carry the same sequence number, which takes one number of the node's sequence counter like every redundant host frame. The frame is registered in the duplicate table like a host frame, so a copy that comes round the ring is removed as the node's own (the source is the node address). A pair in QuadBox mode sends its own frame on its own ring as an HSR node does, never into the other ring, and sends no proxy frames. Each pair of a QuadBox sends a round of its own, so the node announces itself on both rings.

IEC 62439-3 was not at hand while this section was written, and these choices follow public implementations of it rather than the text. SupPath is 0 and SupVersion is 1. A proxy frame carries the RedBox's own address as its source and in TLV2, and the proxy node's address in TLV1. A RedBox in HSR-PRP mode also sends proxy frames with TLV1 type 23. The RedBox's own frame has no TLV2. Supervision frames are padded to 60 bytes before the tag or trailer.

Reception
~~~~~~~~~

A frame is a supervision frame when its EtherType (after the VLAN and HSR tags) is 0x88FB and its destination is 01-15-4E-00-01-xx. Such frames follow the rules of a frame with a group destination in the port's mode. They are sent to the other ring port and the interlink and removed as own frames exactly as other tagged group frames are. They reach the host when the ingress port's bit in ``SUP_TO_HOST`` is set, and they never reach it otherwise. On a PRP LAN a copy kept from the host this way does not count as delivered, so the copy from the other LAN is delivered when that port's bit is set. All bits are set after core reset. Every good supervision frame that the buffer takes from a GMII port counts ``SUPERVISION_RX`` of that port, whatever forwarding then does with it (own, duplicate or forwarded). Port 6 never counts it.

The switch keeps no node table and checks no life of other nodes. The host keeps the node table from the supervision frames delivered to it, so the ports whose frames it needs must have their bit set in ``SUP_TO_HOST``.

Counters
~~~~~~~~

``SUP_SENT0`` and ``SUP_SENT1`` count the frames of each pair whose last word the mux has taken from the generator. A frame counted there may still send no copy, when the pair's ports are disabled or their queues are full. ``SUP_LATE`` counts dropped ticks as described above.

Configuration and commit
------------------------

Every setting that changes how a port handles frames sits in the port's shadow set (``PORT_CTRL``, ``NODE_ADDR_HI``, ``NODE_ADDR_LO``). Writing a port mask to ``COMMIT`` starts a commit of those ports:

- Each named port copies its whole shadow set to its active set in one cycle, at its next ingress frame boundary, or at once when its receive side is idle. The commit is atomic per port and not across ports.
- A frame is handled wholly under the set that was active when its first word reached the classifier, whatever the port adopts later.
- A port whose new set clears ``ENABLE`` finishes the frame it is sending, and every copy still queued for it is dropped and counted in its ``DROP_FLUSH``, as is every copy queued for it later. A frame counts as being sent from the core cycle in which the port's egress reader takes it from the queue. On a GMII port the reader takes the next frame only after it has read the frame ahead whole and the port's transmit FIFO holds at most 3 words (24 bytes) of it. This falls 270 to 430 ns before the last byte of the frame ahead leaves the port, or later when the next frame is queued later. A commit that takes the port out in the last 270 ns of the frame on the wire therefore never drops the frame queued behind it, one that takes it out more than 430 ns before its last byte always does, and in between each frame behind is either sent whole or counted, never both. On the host port the reader takes the next frame as soon as it has read the frame ahead.
- The port keeps its previous set until every frame that started under it has had its last decision. Until then a further commit of the port stays pending.
- A shadow write to a port whose commit is pending is refused with ``PSLVERR`` and changes nothing.
- The 2-bit epoch of a domain advances when a commit changes its mode, node address or QuadBox membership. After every port of the domain has retired its previous set, the duplicate table removes entries of the old epoch, and a later commit to the domain stays pending until that is done.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``COMMIT`` write and a frame's first word on the same port in one cycle
     - the frame is handled under the old set
   * - shadow write and a pending commit of that port
     - the write is refused with ``PSLVERR``
   * - ``COMMIT`` write naming a port with a pending commit
     - the port stays pending once; its second request is merged into the first
   * - counter read and counter increment in one cycle
     - the read returns the value before the increment
   * - ``TIME_SNAP`` write and a time set in one cycle
     - the snapshot holds the time before the set
   * - copies of one frame from A and B reaching the duplicate table in the same cycle
     - the table serves them in a fixed order (lower port first), and exactly one is delivered to the host. Copies whose SFDs fall at the same receive clock edge may reach it in either order, so either may be the one delivered
   * - good end of a held copy while the copy that holds its port is still being received
     - the held copy keeps its queue reservation and waits, and it asks the table again after the next end of any frame has been decided. The end of the copy it waits for is such an end, so it never waits for a frame that has not started. It is sent once the earlier copy has ended errored, and dropped for that port if the earlier copy ended good. A waiting copy never loses its ports. While it waits, its ingress port's next end is held back
   * - host frame and generator frame ready at one frame boundary
     - the generator frame goes first
   * - Pdelay_Resp and Pdelay_Req of peer delay ready at one time
     - the Pdelay_Resp is built first, lower port first among each kind
   * - ring frame and local frame ready at one egress boundary
     - the ring frame goes first
   * - Follow_Up and the hold timeout of its Sync in one cycle
     - the Sync is released and converted
   * - a new clock identity becomes active while a peer delay exchange is in progress
     - the exchange keeps the identity of its Pdelay_Req until the next tick
   * - second matching Pdelay_Resp and the tick that ends its exchange in one cycle
     - the response is ignored and counts nowhere
   * - ``XG_CTRL`` write changing ``ATTACH`` while port 4 is in service, has a commit pending, or either MAC of port 4 holds a frame
     - the write is refused with ``PSLVERR`` and nothing changes
   * - accepted ``XG_CTRL`` write while frames run on other ports
     - port 4 changes attachment in the next cycle, the other ports are not touched
   * - ``COMMIT`` of port 4 while a frame is being received on the XGMII
     - as on GMII, the frame finishes under its old set and the port adopts the new set at the frame's end
   * - receive link fault begins while a frame is being received
     - the frame ends as errored (``RX_GMII_ERR``)
   * - transmit fault state begins while a frame is on the wire
     - the frame is cut with no Terminate, the rest is drained, and it counts in ``XG_TX_DRAINED``
   * - transmit fault state ends while a frame is being drained
     - the frame is drained to its end and the next frame is sent
   * - XGMII receive or transmit reset alone
     - as a port receive or transmit reset of port 4 (section Clocks and resets), other domains are not touched

Ordinary clock
--------------

The node has one ordinary clock, made of the time base, the servo, the best-master unit and the PTP generator. Their rules are given in the unit notes *Servo*, *Best master* and *PTP generator*, and their registers in the ``SERVO``, ``BMC`` and ``GEN`` tables. What is seen at the ports is this:

- The best-master unit compares the Announces of every GMII port with each other and with this node's dataset, and sets each port's state (``BMC_STATE``). Both ring ports of the pair that faces the grandmaster are slaves. The node claims master on every port in ``BMC_PORTS`` only after no better Announce has been heard for the receipt timeout plus the holdoff, and no port changes state more than once per holdoff.
- With ``SERVO_CTRL.FROM_BMC`` set, the servo takes the Syncs of the slave ports from the grandmaster that the best-master unit names. Otherwise it takes those of ``SERVO_CTRL.PORTS`` from ``SERVO_GM``. When a Sync reaches the servo on both ring ports of a pair within ``SERVO_WINDOW``, the mean of the two offsets is used.
- The servo ignores every Sync and Follow_Up whose sender clockIdentity is the node's clock identity, also with ``SERVO_CTRL.ANY_GM`` set.
- A sample whose origin nanoseconds (the originTimestamp of a one-step Sync, or the preciseOriginTimestamp of a Follow_Up) are 10^9 or more is refused. It counts ``SERVO_BAD_ORIGIN`` and not ``SERVO_SAMPLES``, and it neither steps, slews, pairs nor moves ``freq_adj``. A Follow_Up refused this way still empties its port's pending two-step Sync. While the time is not acquired, the next good sample steps.
- The servo steps the PTP time only at the first acquisition after core reset. When both copies of the first Sync reach it together, the first one steps the time and the other is dropped, as is every Sync received before a set of the PTP time (unit note *Servo*, section Samples around a set). After that it moves the time only by slews at ``SLEW_RATE``, so the time never moves back, also across a change of grandmaster, and ``pps`` and ``sample_pulse`` follow the disciplined time.
- A set pulse to the time base, by ``TIME_SET`` or by the servo's step, ends the slew in progress in the time base and drops everything of the servo that is in flight in that cycle, at every stage: samples, pending two-step Syncs, the held sample, slews, rate updates and a step on its way. After a ``TIME_SET`` the PTP time is exactly the value written plus the time elapsed since, at the rate of ``freq_adj``. Only samples received after the set slew it or change ``freq_adj``, and a servo step that was on its way at the set is dropped for good, since the time is then acquired.
- When ``GEN_CTRL.ENABLE`` is set, the node sends an Announce every ``GEN_ANNOUNCE_PERIOD`` and a Sync every ``GEN_SYNC_PERIOD`` core cycles to every port in MASTER state: one frame to a pair with a MASTER ring port, sent to both ring ports of that pair in the pair's format like a host frame with ``TDEST`` of that pair, and one frame to a MASTER interlink, sent like a host frame to that port alone. Unlike a host frame, the pair's frame goes to the pair's own two ring ports only, never to its interlink in RedBox modes or into the other ring of a QuadBox, so an interlink gets generator frames only while it is MASTER itself, with portNumber 3 (port 4) or 4 (port 5). The transparent clock adds the time from the generator to the wire into the correctionField of each Sync. Generator frames go ahead of host frames in the local frame mux and use the buffer's generator reserve.
- The Sync is one-step while ``GEN_CTRL.TWO_STEP`` is clear. Its originTimestamp is the PTP time at which it was generated, and origin plus correction is the PTP time of its SFD on the wire of each port, less the fraction of a nanosecond below the origin. With the error of the transmit timestamp, origin plus correction lies within -2.25 ns to +1.25 ns of that SFD time.
- While ``GEN_CTRL.TWO_STEP`` is set, the Sync has the twoStep flag and the same originTimestamp and correction as a one-step Sync. Each Sync frame is followed by a Follow_Up (messageType 8, controlField 2, 44 bytes from the PTP header on) to the same ports, with the same sequenceId, sourcePortIdentity, domainNumber and logMessageInterval, preciseOriginTimestamp equal to the Sync's originTimestamp and a zero correctionField. On every port the Follow_Up leaves after its Sync and before the next Sync. preciseOriginTimestamp plus the correctionFields of Sync and Follow_Up is the PTP time of the Sync's SFD on that port, to the same bound as above.
- The generator's Syncs, one- or two-step, are completed by the transparent clock, and its Follow_Ups are sent as built. Its two-step Syncs enter on the host port, so the step converter never holds them. A Follow_Up received on a GMII port is still never forwarded, and a two-step Sync received on a GMII port is converted as described under Step converter. ``GEN_SYNC_SENT`` and ``GEN_FOLLOW_UP_SENT`` count the frames taken by the local frame mux, one per group. A Sync that becomes due before the previous Sync and all its Follow_Ups were handed over is skipped and counted in ``GEN_LATE``.
- A slave of this design behind a two-step master takes the Sync and its Follow_Up into its servo as one sample (unit note *Servo*, section Samples), and forwards the Sync on the ring as a converted one-step Sync.

Clock identity
~~~~~~~~~~~~~~

The node has one clock identity, which software sets in the ``CLOCK`` registers and makes active with ``CLOCK_COMMIT`` (section Clock identity registers). Peer delay, the best-master unit, the generator and the servo all use it, and every GMII port adds its own portNumber (port + 1) where a portIdentity is sent or matched. The four units change to a new identity in the same cycle. What is in flight in that cycle behaves as follows:

- Peer delay keeps the identity of each exchange from the tick that starts it, so the exchange completes against the identity of its Pdelay_Req, and the next exchange uses the new one (section Link delay). A Pdelay_Resp takes the identity in use when its frame starts.
- The servo compares every record with the identity of the cycle in which it is taken. A two-step Sync that is pending across the change stays pending, and its Follow_Up completes it unless the Follow_Up itself carries the new identity.
- The best-master unit compares the Announces taken from that cycle with the new identity and uses it in its own dataset from the next sweep. A grandmaster node reports the new identity in ``BMC_GM_HI`` and ``BMC_GM_LO`` from the next cycle and counts it in ``BMC_GM_CHANGES`` when it differs from the old one (section Best-master registers).
- The generator takes the identity when it starts a round of Syncs (with their Follow_Ups) or of Announces, and keeps it for every frame of that round. A two-step Sync and its Follow_Up therefore always carry the same identity, and the round after the change carries the new one.

Registers
---------

.. include:: registers.rst

Targets
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Requirement
   * - ring port to ring port, idle ring, SFD in to SFD out
     - under 1 µs for every frame size, with and without VLAN
   * - ring frame under local load
     - waits behind at most one maximum-size local frame
   * - correctionField of a forwarded Sync
     - within ±5 ns of the true residence time, port clocks within ±100 ppm
   * - receive and transmit timestamps in simulation
     - within ±1.25 ns of the SFD edge (of the reference point on the XGMII)
   * - port 4 at 10 Gb/s with the GMII ports at line rate
     - line rate both ways at every length from 64 to 1,522 bytes, nothing admitted is lost, no underrun
   * - correctionField across the 10 Gb/s interlink
     - within ±5 ns of the true residence time in both directions, port clocks within ±100 ppm
   * - link delay on the 10 Gb/s link
     - within ±2.5 ns of the cable delay
