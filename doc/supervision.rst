Supervision frame generator
===========================

``rsp_supgen`` sends the IEC 62439-3 supervision frames of this node and, in RedBox modes, of the proxy nodes of each pair. It hands them to the local frame mux as generator stream 2, the last of the three generators and ahead of host frames. The forwarding unit sends each frame like a redundant host frame of its pair (``TDEST`` 0 or 1), so the tagger adds the HSR tag or the PRP trailer. The frame bytes, the schedule and the counters are given in the interface specification, section Supervision frames, and the registers in the ``SUP`` table.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Part
     - Work
   * - interval timer
     - a 400-cycle microsecond prescaler and a 24-bit microsecond count, both held at zero while supervision is off
   * - round control
     - one waiting flag per pair, the pair of the round in progress, the late events
   * - proxy walk
     - reads one proxy table entry per cycle through the table's walk port
   * - frame builder
     - a 480-bit frame register loaded in one cycle, then sent as eight words
   * - counters
     - the 16-bit supervision count carried in SupSequenceNumber

The unit has four states. ``IDLE`` starts the round of a waiting pair, pair 0 first, and samples the mode and node address of the pair's port A active set for the whole round. ``LOAD`` fills the frame register for the own frame or for the proxy node just found. ``SEND`` offers the eight words to the mux. ``WALK`` reads the proxy table. The round ends in ``IDLE`` after the own frame in HSR node, PRP node and QuadBox modes, and after the walk has passed entry 127 in RedBox modes. A QuadBox pair is sent like an HSR node pair, so its frame stays on its own ring.

Proxy walk
----------

The proxy node table (``rsp_fwd_proxy``) has a second read port for the generator on ``rsp_proxy_if``. The generator drives ``walk_index``, and the table registers the valid bit, pair and address of that entry for the next cycle. In ``WALK`` the generator presents a new index every cycle and looks at the entry of the index it presented one cycle earlier. When that entry is valid and of the round's pair, the address is kept, the index is set to the entry after it, and the unit goes to ``LOAD``. The entry read together with the hit is thrown away and read again when the walk resumes. A round with ``n`` proxy nodes of the pair therefore takes about 128 + 11 x (``n`` + 1) cycles when the mux never stalls it. There is no search over the table.

The walk port is the same 128-to-1 select of the entry flops as the register view, with its own index.

Frames and counts
-----------------

The TLV1 type follows the mode sampled at the start of the round (20 in PRP node mode, 23 otherwise, QuadBox included), and proxy frames are sent only when that mode is a RedBox mode. The forwarding unit formats the frame by the mode of port A at the frame's end record. A commit that changes a pair's mode during a round can therefore send the rest of that round with the TLV type of the old mode and the format of the new one. The next round is right.

The supervision count advances when the mux takes the last word of a frame, and so does ``SUP_SENT0`` or ``SUP_SENT1``. A tick that finds its pair already waiting, or finds the round of that pair in progress, sets the pair's late event, which ``SUP_LATE`` counts (both pairs in one tick count two). Clearing a pair's ``ENABLE`` bit drops its waiting tick and ends its round at the next frame boundary or at once when it is walking. A frame already offered to the mux is always finished, because a stream source must hold its word until it is taken.

Reception
---------

The classifiers already flag supervision frames in their header and end records. The forwarding rules add two things. A supervision frame goes to the host only when the ingress port's bit of ``SUP_TO_HOST`` is set (frames from the host itself are not affected), and the good end record of an admitted supervision frame from a GMII port sets the ``sup_rx`` event of that port, which the counter block counts as ``SUPERVISION_RX``. All other handling is that of a tagged group frame in HSR modes or a frame with a trailer in PRP mode, so the node's own supervision frames are removed by originator removal when they come back round the ring.

Timing
------

The frame register is loaded in one cycle from the sampled node address, the walk address, the destination byte and the count, with no arithmetic. The output is an 8-to-1 word select. The timer compare is a 24-bit compare against ``SUP_INTERVAL`` minus one, which is registered, so a new interval is seen one cycle after the write. The first word of a round that finds the unit idle is offered to the mux one to four cycles after its tick (three in the simulator).

The counters sit in the register block. ``SUP_SENT0`` and ``SUP_SENT1`` use the shared event counter, whose carry into the upper 16 bits is taken a cycle late and selects a precomputed upper half. ``SUP_LATE`` can count both pairs in one cycle, so it has the same split built with a 2-bit increment. A read is consistent in every cycle.

Checks and test
---------------

``rsp_supgen_chk`` holds the stream handshake, the frame shape (``sof`` on the first word, ``eof`` with four valid bytes on the eighth, no metadata or error flag), a ``gen_dest`` of 0 or 1 that stays steady through a frame, at most one sent event per cycle, and a walk index that only moves up by one or back to entry 0.

The unit testbench ``dv/unit/supgen`` drives the unit with its own model of the table's walk port and a sink with random backpressure. It counts the ticks itself from the cycle the first enable bit is set, builds each expected round from the table and the mode at the tick, and writes every expected frame from the layout table of the interface specification with its own byte lists and its own supervision count. Every frame is compared byte for byte with its ``gen_dest``. The phases are these:

- off after reset, nothing sent even with a 1 µs interval,
- HSR node pair 0 under backpressure, PRP node pair 1 with another destination byte and the start of every round within one to four cycles of its tick,
- an HSR-SAN RedBox pair 0 with proxy nodes of both pairs and invalid entries, at entries 0, 1, 40 to 42 and 127, next to a PRP pair 1 at the same ticks (pair 0 first), with consecutive proxy frames no more than four cycles apart beyond their index distance,
- an HSR-PRP RedBox pair 1 with a new random table for every round under backpressure,
- a stalled mux over five ticks (four late, one round after the stall), and rounds longer than a 1 µs interval (every tick either starts a round or is late),
- the enable cleared in the middle of a walk (only the frame in progress completes),
- both pairs in QuadBox mode at a 2 µs interval with proxy entries of both pairs in the table (one own frame with TLV1 type 23 per pair and tick, no proxy frame),
- 513 rounds of 128 frames, so the supervision count wraps.

The sent events are compared with the frames of each pair, and ticks with rounds plus late events.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make test-only ONLY=unit_supgen``, the simulator
     - 796,615 checks passed, 0 failed (the unit of the tree before QuadBox supervision fails the QuadBox phase)
   * - the same testbench in Verilator with random initial state, before its QuadBox phase expected frames
     - 796,393 checks passed, 0 failed
   * - eight faults put into copies of the module (walk resume index, pair order, last entry of the walk, pair compare of the walk, tick compare, late decision, enable check in ``LOAD``, TLV type of proxy frames in PRP mode)
     - six caught. The ``LOAD`` enable check is reached only when an enable bit is cleared in that one cycle, and proxy frames never occur in PRP node mode, so those two faults change nothing the test can see.

At the top level, ``sup_smoke`` (one switch, pair 0 an HSR-SAN RedBox with one learned proxy node) checks the two frames of a round on both ring ports against the same layout with their HSR tags, nothing on the interlink or to the host, ``SUP_SENT0``, a peer's supervision frame to the other ring port, the interlink and the host once, ``SUP_TO_HOST`` keeping it from the host, the node's own frame removed, and ``SUPERVISION_RX``, ``OWN`` and ``DUPLICATE``. ``quadbox_smoke`` checks one round of both pairs of a QuadBox, each pair's own frame with TLV1 type 23 on its own ring only, with the node's sequence numbers in order and ``SUP_SENT0`` and ``SUP_SENT1``. The model-checked top-level tests are not written yet.
