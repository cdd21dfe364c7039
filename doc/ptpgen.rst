PTP generator
=============

``rsp_ptpgen`` builds the Announce, Sync and Follow_Up messages of this node when it is master on some of its GMII ports, and hands them to the local frame mux as generator stream 1. The forwarding unit then gives each frame the format of its egress port, and the rewriter completes each Sync on its way out. ``GEN_CTRL.TWO_STEP`` selects one-step Syncs (clear) or two-step Syncs, each followed by a Follow_Up (set).

Schedule
--------

Two timers count core cycles down, one for Sync (``GEN_SYNC_PERIOD``) and one for Announce (``GEN_ANNOUNCE_PERIOD``). When a timer ends and the generator is enabled, one message of that kind is due and the timer restarts from its period, so a new period applies from the next message. The first message of each kind is due as soon as the generator is enabled. Its sequenceId is the next value of that kind's 16-bit counter, which starts at zero after reset and wraps. The message is sent once for each group below that has a port in MASTER state, with the same sequenceId in every copy.

.. list-table::
   :header-rows: 1

   * - Group
     - Sent when
     - Destination (``gen_dest``, as the host's TDEST)
     - portNumber in sourcePortIdentity
   * - pair 0
     - port 0 or 1 is MASTER
     - 0 (both ring ports of pair 0)
     - 1
   * - pair 1
     - port 2 or 3 is MASTER
     - 1 (both ring ports of pair 1)
     - 2
   * - interlink 4
     - port 4 is MASTER
     - 12 (port 4 alone)
     - 3
   * - interlink 5
     - port 5 is MASTER
     - 13 (port 5 alone)
     - 4

A Sync that is due goes before an Announce that is due. A message that becomes due while the previous one of its kind is still being sent is counted as late in ``GEN_LATE`` and skipped, so a stalled mux never builds a queue of stale messages.

In two-step mode each Sync copy is followed at once by the Follow_Up of the same group, before the Sync of the next group starts: Sync to pair 0, Follow_Up to pair 0, Sync to pair 1, and so on. A two-step Sync counts as being sent until its last Follow_Up has been taken, so a Sync that becomes due before that is late. The mode is taken when a Sync starts and holds for all its copies, so a write of ``TWO_STEP`` applies from the next Sync. The groups are also taken when a message starts, so every group that got a two-step Sync gets its Follow_Up. So is the clock identity, so a Sync and its Follow_Ups always carry the same sourcePortIdentity, and a new identity applies from the next message.

Frames
------

Every frame is an untagged Ethernet frame with destination ``GEN_DST_MAC``, source ``GEN_SRC_MAC`` and EtherType 0x88F7, followed by the PTP message. The common header carries transportSpecific from ``GEN_CTRL``, versionPTP 2, the messageLength, ``GEN_DOMAIN``, a zero correctionField, the node's clock identity (``clock_id``, taken when the message starts) with the group's portNumber, the sequenceId, the controlField (0 for Sync, 2 for Follow_Up, 5 for Announce) and the logMessageInterval from ``GEN_CTRL`` (that of Sync for a Follow_Up). The flagField of a one-step Sync is zero. A two-step Sync has only twoStep set (0x0200, byte 20 of the frame is 0x02). The flagField of a Follow_Up is zero, and that of an Announce is ``GEN_ANNOUNCE_FLAGS``. A Follow_Up has the sequenceId of its Sync.

.. list-table::
   :header-rows: 1

   * - Message
     - Length (bytes from the PTP header on)
     - Body
   * - Sync
     - 44
     - originTimestamp
   * - Follow_Up
     - 44
     - preciseOriginTimestamp, the originTimestamp of its Sync copy
   * - Announce
     - 64
     - originTimestamp, currentUtcOffset (``GEN_UTC_OFFSET``), grandmasterPriority1, grandmasterClockQuality, grandmasterPriority2 and grandmasterIdentity (this node's dataset from the ``BMC_*`` registers), stepsRemoved 0, timeSource (``GEN_TIME_SOURCE``)

The originTimestamp is the PTP time (seconds and whole nanoseconds) in the cycle in which the mux takes the frame's first word. The mux stamps the frame with both counters of that same cycle, so the rewriter adds the residence time from that instant to the egress SFD into the correctionField of a Sync. The Sync's origin plus correction is then the time of its SFD on the wire, less the fraction of a nanosecond that the originTimestamp cannot hold. An Announce is not rewritten.

A two-step Sync is built and completed in exactly the same way, apart from its twoStep flag: it carries the generation time T0 as originTimestamp, and the rewriter adds the time from generation to the SFD into its correctionField on every port. Its Follow_Up carries the same T0 as preciseOriginTimestamp and a zero correctionField, and it is not rewritten. A receiver that follows IEEE 1588 for a two-step Sync takes preciseOriginTimestamp plus the correctionFields of the Sync and of the Follow_Up, which is again the SFD time of the Sync on its own port. We chose this over a Follow_Up that carries the egress time of each port because one frame serves both ports of a pair, and because the rewriter already completes every generator Sync. IEEE 1588 allows a two-step master to put the correction into either message.

Frame path
----------

The generator frames take the path of host frames with the node's own TDEST, with one difference. A host frame to a RedBox pair also goes to the pair's interlink, but a generator frame to a pair goes to the pair's two ring ports only. An interlink gets the generator's frames only from its own group, while it is MASTER, so a slave or passive interlink never sees this node's Syncs and Announces and a MASTER interlink never gets two copies. The forwarding rules mark a generator frame by its generator flag on port 6:

- A generator Sync, one- or two-step, has ``ptp_event`` set on its GMII copies, so the rewriter completes it. A two-step Sync from a GMII port never has it and is held by the step converter instead, but the step converter holds only frames from GMII ports and ignores the PTP records of port 6, so it never holds the generator's Sync.
- A Follow_Up has no ``ptp_event`` and leaves as built.
- Sync and Follow_Up of a group take the same route: class ``QC_GEN`` and the generator reserve, tagged with the node's next sequence number on the ring ports of an HSR or RedBox pair, unchanged on the LAN ports of a PRP pair and on an interlink (untagged, no trailer).

The Follow_Up leaves every port after its Sync. The mux passes generator 1's frames in order, forwarding decides the frames of port 6 in order, and both frames of a group go to the same queue of each port with the same class and priority, so no later frame of the group overtakes them. The rewriter holds the Sync until its egress time is known, which delays the frames behind it but never reorders them.

Timing
------

The frame is held as a 640-bit register loaded at the start of each frame, and a word is chosen from it by the word index. The origin bytes are written into it in the cycle after the first word is taken, before they are sent. The same write also keeps the origin of a Sync in an 80-bit register, from which the Follow_Up that follows it is built.

Each period timer counts down in two 16-bit halves. The upper half is kept only as its value less one and a flag that it is zero, so a borrow from the lower half selects the value less one and forms the next one with a 16-bit decrement. The timer is due when the flag is set and the lower half is 0 or 1, which matches the 32-bit count reaching 1. The period registers reach the timers only at a reload.

Verification
------------

The unit testbench in ``dv/unit/ptpgen`` takes the stream with random backpressure, follows the port states through every group combination, and checks every frame byte by byte against a frame it builds from the layout above, the destination, the sequenceIds, the order of Sync and Announce, the origin against the time it saw in the cycle of the first word, the skipped late messages, and that nothing is sent when no port is MASTER. The group combinations alternate between one-step and two-step. In two-step mode it checks that every Sync has only twoStep set in its flagField, that the next frame is its Follow_Up with the same group and sequenceId and the Sync's origin, that all copies of one Sync have the same mode, and that no Follow_Up comes without its Sync. It also stalls the mux in two-step mode and runs a Sync period of 60 cycles, which must give no late Sync in one-step mode and about every second one late in two-step mode, and compares the ``sync_sent`` and ``follow_up_sent`` events with the frames taken. Last, ``clock_id`` changes 30 times, each 1 to 60 cycles after a frame starts, with all groups MASTER in two-step mode. Every copy of a Sync or Announce and every Follow_Up of a Sync must carry one identity, the last Sync must carry the current one, and at least three Follow_Ups must be taken after the identity of their Sync changed (94 in the simulator and 98 in Verilator in the runs of this tree). ``rsp_ptpgen_chk`` asserts that a Follow_Up starts only right after a Sync to the same destination.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``unit_ptpgen``
     - the unit alone, as above
   * - ``gen_two_step_smoke``
     - one node grandmaster on all six ports, pair 0 an HSR-SAN RedBox and pair 1 an HSR-PRP RedBox, one-step and then two-step. Every Sync and Follow_Up on every port byte for byte in the port's format (tagged on the ring ports, the Follow_Up with the next HSR sequence number, untagged and without a trailer on both interlinks), the Follow_Up after its Sync and before the next one, origin plus corrections within -2.25 ns to +1.25 ns of the PTP time of the Sync's SFD, and the counters
   * - ``gen_two_step_slave``
     - a ring of four on both pairs with peer delay, node 0 a two-step grandmaster with its time set 1,000 s ahead. The other three nodes step once, lose no Follow_Up, combine the copies of both ring ports and hold their PTP time within 10 ns of node 0's (-1.00 ns on every node in ``make test``)

Planted faults on copies of the tree were caught: a wrong origin in the Follow_Up (both top-level tests and the unit testbench), a twoStep flag in the wrong byte, a wrong controlField, a missing ``follow_up_sent`` event, the Follow_Ups sent after all Syncs instead of after each, a forwarding rule that does not mark a two-step generator Sync for the rewriter (``gen_two_step_smoke``, 72 errors) and one that rewrites the Follow_Up too (144 errors). The generator of the previous revision, which read ``clock_id`` at every frame instead of at the start of a message, fails the identity phase of the unit testbench with 47 failed checks.
