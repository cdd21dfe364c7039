Transparent clock
=================

Each GMII egress has a rewriter (``rsp_tc``) between the tagger and the transmit MAC. It removes the metadata words, passes the data words through in the same cycle, and for a PTP event frame adds the residence time and the ingress link delay to the correctionField while the frame is on its way to the wire. The MAC regenerates the FCS over the rewritten bytes.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``in_i``
     - in
     - from the tagger: metadata words (sof on word 0), then data words, ``act`` valid with sof
   * - ``out_o``
     - out
     - to the transmit MAC: data words only, sof on the first, ``act`` held for the frame
   * - ``tx_ts_i``
     - in
     - one-cycle event per frame the MAC starts, with the predicted egress SFD time
   * - ``cfg``
     - in
     - ``cfg.tport[p].link_delay`` of ingress port ``p``, the link delay that the register block chose (measured or ``LINK_DELAY``)
   * - ``req_ts_o``
     - out
     - one cycle per generated Pdelay_Req, with its egress SFD time in ``ts.res[47:0]`` (upper bits and PTP time zero)
   * - ``tx_in_reset``
     - in
     - the egress MAC's transmit side is in reset, as the core sees it (for port 4 from the MAC that ``rsp_attach_mux`` has selected)

Rewrite
-------

The rewriter acts only when ``act.ptp_event`` is set on the sof word and the frame turns out to be PTP. It does not read the twoStep flag, so a generator's two-step Sync, which forwarding marks with ``ptp_event``, is completed like a one-step Sync and keeps its flag. It finds the PTP header after the addresses, an optional VLAN tag and an optional HSR tag, and checks EtherType 0x88F7:

.. list-table::
   :header-rows: 1

   * - Layout
     - PTP header at byte
     - correctionField in words
     - twoStep flag at byte
     - originTimestamp in words
   * - plain
     - 14
     - 2 and 3
     - 20
     - 6 and 7
   * - VLAN
     - 18
     - 3 and 4
     - 24
     - 6 and 7
   * - HSR tag
     - 20
     - 3 and 4
     - 26
     - 6 and 7
   * - VLAN and HSR tag
     - 24
     - 4
     - 30
     - 7 and 8

The words that hold the correctionField are taken into a two-word hold register and are not passed on. Everything else passes in the same cycle. The new value is

  correctionField + (egress SFD - ``meta0.rx_res``) + link delay + Follow_Up correction

in units of ns x 2^16. The residence time is the difference of the two 48-bit counter values taken modulo 2^48, so a wrap of the counter in between is harmless. The link delay (signed, from ``cfg.tport``) is added only to a Sync that came in on a GMII port. A Pdelay_Resp, or a Sync whose ``act.ingress`` is not a GMII port (the generator's, one- or two-step), takes the time since its ``rx_res`` alone, which is the turnaround time or the time from generation to the wire. A generating unit therefore writes its reference time into ``meta0.rx_res`` with ``rx_valid`` set.

The arithmetic adds no rounding. The error of the correction is that of the two timestamps.

Generated Pdelay_Req
--------------------

The peer delay unit needs the transmit time of its own Pdelay_Req, and only it sends a Pdelay_Req with ``act.ptp_event`` set. The rewriter holds the correctionField words of such a frame like those of a Sync, so the frame cannot finish before its egress event is in. When the correction would be ready, the words leave unchanged and ``req_ts_o`` pulses with the egress time. A Pdelay_Req that times out or ends inside its correctionField gives no pulse, and the peer delay unit counts its exchange missed.

Converted Sync
--------------

With ``act.ptp_convert`` the buffer reader sends metadata words 1 to 3, which the step converter has written with the Follow_Up values (see the step converter design note):

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 1
     - 63:0
     - correctionField of the Follow_Up, signed, ns x 2^16
   * - 2
     - 47:0
     - preciseOriginTimestamp seconds
   * - 2
     - 63:48
     - zero
   * - 3
     - 31:0
     - preciseOriginTimestamp nanoseconds
   * - 3
     - 63:32
     - zero

The rewriter adds the Follow_Up correction, writes the preciseOriginTimestamp into the originTimestamp and clears the twoStep flag.

Timing
------

The first held word is offered 6 cycles after the egress event when the held words are already in, or 7 cycles after the last of them is taken when the event came first. The MAC needs word 2 only after the preamble and two words, about 77 cycles after it starts.

Every add is split into 32-bit halves with the carry registered between them:

- The extracted correctionField and the link delay are registered.
- The low halves of the correctionField, the link delay and the Follow_Up correction are added, then the high halves with the two carries and the sign of the link delay.
- The residence is subtracted in a 32-bit and a 16-bit part from one sample of both times.
- The borrow of the low part is taken from the high part in a stage of its own.
- The residence is added to the sum in 16-bit chunks. Every chunk but the lowest is added with and without a carry from below (bits 63:48 are only incremented, because the residence ends at bit 47), and in the next cycle the carries pick the chunks from the lowest up.

The first three stages start when the words are held, so they are hidden when the event comes later. The residence stages follow the event and set the 6 cycles above. No stage after the egress event chains two adds or adds more than 17 bits, because the path from the residence to the upper half of the correctionField was the deepest of the unit in synthesis.

The layout is found from EtherType compares that are registered as words 1 and 2 go by and cleared at every sof, so the position of the correctionField and the hold decision depend on these flops alone. This keeps the compares off the paths from the tagger's output FIFO through the hold decision to ``in_i.ready``, and from the word count to the MAC. The high halves read operands that do not change while the words are held, so they need no delay registers.

In ``make synth`` of the whole top, the worst path inside the rewriter has 54 ps of slack in the written netlist and the path from the tagger's output FIFO into the rewriter 191 ps. The path from the rewriter's state into the MAC's transmit FIFO misses the clock by 357 ps, mostly in the FIFO's write enables, which fan out to every entry unbuffered.

The MAC must start a frame with at most two data words in its FIFO. A larger start threshold would wait for the held word 2 of a plain PTP frame, and the frame would run into the timeout below.

Transmit reset
--------------

The rewriter pairs events with frames by counting the frames it has handed to the MAC whose event has not come (``owed``). The held frame takes the event that brings the count to zero. This only works if the count drops every frame that will never get an event, and a transmit reset is the one case where the MAC drops frames.

The MAC discards every word taken while it sees ``tx_in_reset``, drops a frame already open to its eof, and kills every event in flight until the flush of its transmit FIFO has ended, which is after ``tx_in_reset`` falls. The word it takes goes through an input register first, so a sof taken in cycle t is dropped when ``tx_in_reset`` is high in cycle t+1, and a frame still open when the reset comes later is dropped too. The rewriter follows these rules:

- In every cycle with ``tx_in_reset`` high, ``owed`` is set to zero, or to one when a sof is taken in that cycle. If the reset is still seen in the next cycle, that sof is dropped and the count is cleared again. If not, the frame is sent whole and its event is the first to come after the flush.
- An event in the same cycle as ``tx_in_reset`` is ignored, because it belongs to a frame cut by the reset.
- The current frame counts as dropped from the first cycle with ``tx_in_reset`` high after the cycle that took its sof, until the sof of the next frame comes in. Its held words are never paired with an event. They leave in the cycle after the reset is seen, or at once when they are taken later, unchanged and with ``err`` on the eof. A dropped Pdelay_Req gives no ``req_ts_o`` pulse.

So no frame waits on the wire for its held words after a reset, and the first event frame after the reset gets its own egress time. The MAC counts the dropped frames in ``TX_RESET_DROP``.

Errors
------

- ``err`` on the eof word passes through, so an errored frame leaves with a bad FCS whether it was rewritten or not.
- If the event is not in 8,192 cycles (20.5 µs) after the held words, the words leave unchanged, the frame is marked errored and the count of owed events is cleared. This is longer than a maximum frame on the wire ahead of it. Both MACs report every frame they start and the rewriter clears the count at a transmit reset, so the timeout is a last resort that normal operation never reaches. By then the MAC has run dry and ended the frame with a bad FCS.
- An event that arrives while no frame is owed one is ignored.
- An event frame whose metadata word 0 has ``rx_valid = 0`` cannot be corrected. It passes unchanged and is marked errored.
- A frame that ends inside the correctionField is released at once and marked errored.

Checks
------

``rsp_tc_chk`` checks both handshakes, that no metadata word reaches the MAC, that the held words are offered within 8 cycles of the egress event, that words are held only while nothing is held or offered, and that output frames trail input frames by at most one. At a transmit reset it checks that ``owed`` is zero in the next cycle (one if a sof was taken in the reset cycle), that the rewriter leaves the wait in the cycle after the reset is seen or the frame is known to be dropped, and that a dropped frame never gets an event.

While the rewriter was built, a scratch testbench sent 2,000 frames in all four layouts (Sync, Pdelay_Resp and Follow_Up, with and without ``ptp_event`` and ``ptp_convert``) through a MAC model that starts each frame after two words and raises its event 4 to 40 cycles later, with random backpressure, receive times near the 48-bit wrap and random signed link delays. Every correctionField, twoStep flag and originTimestamp was compared with values computed in the testbench from the IEEE 1588 field layout, and one frame whose event was dropped checked the timeout. It passed in Verilator and in the simulator.

The split arithmetic was compared with a version that does each add in one stage, in a second scratch testbench that is not committed. Both rewriters took the same 3,000 frames (all four layouts and non-PTP frames, random ``ptp_event``, ``ptp_convert``, ingress port, signed link delays, receive times near the 48-bit wrap, frames that end inside the correctionField, two dropped events) through MAC models with random backpressure and events 4 to 40 cycles after the first word. All 34,826 output words were identical, and 3,565 of them had been rewritten. Dropping the carries of the low half of the sum made the comparison fail.

The unit testbench in ``dv/unit/tc`` checks the chunked add of the residence. A quarter of its frames carry a correctionField whose bits 47:0 are all ones, so the carries cross every chunk boundary. Each of three versions of the rewriter that drop one of the carry picks fails it, with 280 to 752 of its 2,000 frames wrong.

A second phase of that testbench sends 4,000 more frames while ``tx_in_reset`` pulses for 1 to 300 cycles about 160 times. Its MAC model drops frames and kills events as the MAC does (section Transmit reset) and holds back events after each reset for 4 to 12 cycles of flush. Resets are started at random, in the cycle of an event, in the cycle after a sof and while words are held, and a third of them are set to end in the cycle after a sof taken during the reset. Every frame that the model does not drop is compared as above. The model also fails the run when a started frame gets no word for 48 cycles, where the MAC would run dry, and when a frame takes more than 500 cycles from sof to eof. Each kind of reset must occur at least 10 times.
