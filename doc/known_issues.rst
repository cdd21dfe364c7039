Known issues
============

Each entry is a feature not yet built, a missed target, a failing test or a weakness found by a probe or by reasoning, with its reason. The test runner treats the tests named in ``dv/tests/known_issues.txt`` as known failures: they still run in every ``make test`` and are reported, but they do not fail CI.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1

   * - Feature
     - State
   * - supervision frame reception
     - Received supervision frames are forwarded, counted and passed to the host, but the switch keeps no node table of its own and checks no life of other nodes. The host must do it.
   * - coverage measurement, place and route, equivalence check, netlist simulation
     - Not run yet.

Missed targets
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Best figure and reason
   * - CI within ten minutes
     - ``.ci/run`` (``make ci``: lint, 111 tests, synthesis lint, the servo model and 38 mutants) took 16 min 45 s on a clean clone with an empty HOME and otherwise idle cores. The QuadBox ring tests of six and seven switches take four to eight minutes each, and the other multi-switch tests of the redundancy modes, the step converter, the ordinary clock, the commit sweeps and the reconfiguration run take one to six minutes each.
   * - 400 MHz core clock at the slow corner
     - Synthesis (``make synth``) meets it by its layout estimate with 1 ps to spare, on the whole tree, and runs on nearly the same RTL gave between +1 ps and +54 ps. The written netlist misses it by 2,508 ps on fan-out nets left to layout buffering (the worst is the read address of the queue's 32-row next-pointer RAM) and by up to 736 ps on depth paths, most of them single adds or compares of 32 bits or more (the servo's frequency clamp, the MAC's timestamp seconds, the counters of the PTP registers, the generator's period counters, the servo's new compare of receive times against the last set) and the buffer reader's action FIFO into the tagger. This is the best figure after two rounds of RTL fixes. Layout has not been run, so closure is not shown. The Synthesis note lists the paths by unit in its section Results.

Failing tests
-------------

No test of ``make test`` fails on the current design. ``dv/tests/known_issues.txt`` is empty. Outside ``make test``, seed 19 of ``make reconfig`` (one of the two seeds with QuadBox changes) fails its own coverage floor: it loses, duplicates and strays nothing, but only 501 of 2,340 destinations (21 %) were held to the exactly-once rule against the 25 % it requires, because a standing QuadBox leaves every path through it open in the delivery model.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Reason
   * - A frame whose receive reset is first sampled at the receive clock edge right after its SFD edge, or whose preamble begins during a receive reset or the flush after it, is ignored and counted nowhere.
     - The receiver has not started the frame, so the core never learns of it. Frames lost later in their first 100 ns count ``RX_RESET_LOST``.
   * - A frame cut on the wire by a transmit reset, and a frame still whole in the port's transmit FIFO at that reset, are counted in no counter.
     - ``TX_RESET_DROP`` counts only frames taken from the queues during the reset. The other two are held by the port side, which is in reset and gives no event for them.
   * - When more than four end-time decisions wait for another copy's end at once, the fifth loses its waiting ports.
     - Forwarding has four parking slots. Only a QuadBox makes decisions wait, and there at most three wait at once by the argument of the forwarding design note, section Credits, grants and copies. The bound is argued, not shown by a test, and the unit testbench of parked decisions shows only what happens to a fifth.
   * - In a QuadBox, a frame that comes back round the other ring while its first copy is still being received is cut through once more to the port of that first copy, and a Sync or Announce that comes back round the other ring is sent once back into the ring it came from.
     - The ingress port of a copy becomes firm in the duplicate table only at its good end, and Sync and Announce never mark it. The extra copy is removed by the next node that has seen the frame or by its source. The rule is written in the interface specification, section Forwarding in QuadBox mode.
   * - The QuadBox rules are covered by the forwarding unit testbench (``dv/unit/fwd``) and one top-level smoke test on a single switch (``quadbox_smoke``). Transparent-clock figures of Syncs crossing rings and the latency of ring-to-other-ring copies under load have not been measured.
     - The model-checked ring tests of the QuadBox are written separately. ``quadbox_smoke`` checks the idle cut-through bound of one 1,500-byte frame into the other ring, and ``make latency`` has not been run with QuadBox copies.
   * - A source learned while all four ways of its set are taken is not stored, so its frames are not removed as originator's and unicasts to it go on round the ring.
     - Live entries are never evicted. ``PROXY_OVERFLOW`` counts the case. The duplicate table still stops the frames the RedBox sent from being sent twice out of a port.
   * - A unicast from the interlink to another proxy node of the pair is still sent into the ring.
     - Only ring-port records use the proxy lookup. The frame is removed when it comes back to the RedBox.
   * - An HSR-tagged frame received on a RedBox interlink is dropped and counted nowhere.
     - The interface specification lists it as dropped. A counter for it has not been defined.
   * - The supervision frame layout (SupPath 0, SupVersion 1, TLV types, the source and TLV2 of a RedBox's proxy frames) follows public implementations of IEC 62439-3, not the text of the standard.
     - The standard was not at hand. The choices are listed in the interface specification, section Supervision frames, and are to be confirmed against it.
   * - A RedBox in HSR-PRP mode announces the PRP nodes behind its interlink with TLV1 type 23 in its own frames, while those nodes also send their own PRP supervision frames, which the RedBox forwards into the ring.
     - Both rules were built as specified. Whether the standard wants one of them only is not checked.
   * - A commit that changes a pair's mode during a supervision round can send the rest of the round with the TLV type of the old mode in the format of the new one.
     - The generator takes the mode at the start of a round and forwarding at each frame's end record.
   * - The local quota is checked only at a frame's admission, so local frames can hold up to 39 cells over it.
     - A frame admitted under the quota is never cut for the quota.
   * - Peer delay frames on HSR ring ports carry an HSR tag, and received tagged or untagged ones are both accepted.
     - We read IEC 62439-3 Annex A as keeping the tag on PTP messages in the ring. A peer that expects untagged peer delay frames on ring ports would drop ours, and the choice is to be confirmed against the standard.
   * - The clockIdentity of each port comes from the node address of the port's active set, so both ring ports of a node share it and differ only in portNumber.
     - There is no clock identity register yet. A commit that changes the node address changes the identity, and the exchange in flight is then missed.
   * - A Pdelay_Resp_Follow_Up is matched by sequenceId and requestingPortIdentity only, not by the sourcePortIdentity of the Pdelay_Resp it follows, and a second responder on the link is not detected.
     - Keeping the responder's identity would cost 80 flops per port. A link with two responders gives wrong samples instead of the fault that IEEE 1588 asks to report.
   * - The metadata word of a generated Pdelay_Resp holds the low 48 bits of the request's residence time, and its PTP receive time is zero.
     - The unit keeps only the 48 bits the rewriter uses. The PTP record that the host classifier writes for the frame is therefore meaningless, and no PTP unit may use records of port 6 generator frames.
   * - The step converter's unit testbench never puts a Follow_Up in the same cycle as the tick that expires its Sync, so the rule that the Follow_Up wins in that cycle is not checked.
     - The tick phase is internal to the unit. A version of the unit in which the timeout wins passes the testbench.
   * - The formal proofs of duplicate discard, forwarding and the queues are bounded, not complete. They run at small sizes, and the duplicate-table and queue runs restrict keys and egress ports.
     - Induction does not close on these units without invariants over their RAM contents and linked lists, and the bounded runs grow too slow past the depths given in the verification document, section Formal proofs. Only the commit logic is proved by induction.
   * - The forwarding and duplicate-table proofs read stand-ins for the proxy node table and the set hash, so they say nothing about the lookup results of the real table or the spread of the real hash.
     - The stand-ins allow every result of the modules they replace, so the safety properties proved with them hold for the real modules. The table's own rules rest on its unit testbench and bound checker.
   * - The queue proof ``queue:once`` is bounded at 13 cycles, of which the first five hold the reset and the pool initialization, and ``dupdisc:first_copy`` at 23 cycles.
     - Deeper runs did not finish within the 420 s limit of ``make formal`` with two tasks at once on a loaded machine.
   * - The forwarding proof uses a duplicate table reduced to its response rules, so it shows no copy goes twice out one port for one buffered frame, not across the copies of one frame that arrive on both ring ports.
     - Forwarding and the duplicate table together were too large for the prover within the time of ``make formal``. Across copies the rule rests on the duplicate-table proofs and the simulation checkers.
   * - The drain check of the queues uses readers that are ready in every cycle, and no proof covers a reader that stalls forever.
     - Losing nothing is a liveness property. The bound of 40 cycles without an enqueue only fits a pool of four entries.
   * - The port-disable boundary of the interface specification (a frame counts as being sent from the cycle its egress reader takes it, 270 to 430 ns before the last byte of the frame ahead) was measured by a probe run, not by a committed test.
     - ``commit_every_tx_cycle`` checks that every frame behind is either sent whole or counted, which holds on either side of the window, but not where the window lies.
   * - The bound of 64 cycles within which a woken parked decision is asked again is checked by an assertion of the forwarding checker in simulation, not proved.
     - A full request queue under heavy load could in principle stretch it. The worst wait seen in the unit tests is 6 cycles.
   * - With two QuadBoxes on the same two rings and a link broken in one ring, a frame that one QuadBox's host sends into the other ring is lost to the nodes that only the sender itself could reach across the break (``quadbox_r4``).
     - The frame enters the broken ring only through the other QuadBox, and its copy that comes round to the sender is removed there as its own. The host chooses one ring for each frame. Whether a QuadBox's host frames should go into both rings, or its own frames be passed on when they come back from the other ring, is open. ``quadbox_r4`` leaves these frames out of its count at the cut-off node and still checks them port by port against the model.
   * - The time base checks the nanoseconds of a set against 10^9 on the ``TIME_SET`` register, not on the value of a servo step, so a Sync with a malformed originTimestamp (nanoseconds of 10^9 or more) can be loaded by the first acquisition unchecked.
     - The servo takes the origin as received. A bad value in the software register rejects the step instead, and the next sample retries.
   * - A software time set while the servo runs flushes only the samples that have not reached the loop stage. Slews already past it still go out after the set.
     - The flush covers the offset pipeline and the held sample, which is what the first-acquisition rule needs.
   * - No test has a QuadBox become grandmaster.
     - Its generator sends to each pair with a MASTER ring port, which ``bmc_ring`` shows for an HSR node on both pairs.
   * - The reconfiguration run offers 80 to 83 % load on every link, but the links were 67 to 75 % busy on average over the eight base seeds of ``make reconfig``.
     - A port taken out breaks the ring for a while, and a network of two spends part of the time half converted between a ring and a PRP pair, so less traffic crosses the links than is offered. The run did not raise the offered load to make up for it.
   * - The delivery model of the reconfiguration run treats a standing QuadBox as touched, so no destination at its node or path through it is held to the exactly-once rule, and it allows a frame at the other pair whenever any QuadBox of the network was joined during the frame's window.
     - The model does not follow paths through a QuadBox. The QuadBox ring tests check those paths against the byte-level model.
   * - In ``quadbox_commit`` every copy of a key that follows a copy which met a commit of the QuadBox's membership is optional on every port of the box until the end of the test.
     - Whether the earlier copy took the ports of the other ring depends on the frame boundary at which each port adopts its new set, which the model does not follow, so the table state it left is open. The end-to-end check (every frame reaches every host of its sender's ring exactly once) is unchanged.
   * - The same seed of ``quadbox_commit`` drew different traffic in different checkouts of one commit: the box's first commit finished at 133.5 µs in some folders and at 142.7 µs in another, on the same RTL and testbench. So a seed does not pin the stimulus of a test exactly.
     - The cause is not found. Both runs pass with the current model, and the failing one led to the model change listed above.
