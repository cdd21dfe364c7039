Known issues
============

Each entry is a feature not yet built, a missed target, a failing test or a weakness found by a probe or by reasoning, with its reason. The test runner treats the tests named in ``dv/tests/known_issues.txt`` as known failures: they still run in every ``make test`` and are reported, but they do not fail CI.

Features not built yet
----------------------

None. Every feature of the requirements is built.

Missed targets
--------------

None. Every layout and equivalence target is met on this tree (Synthesis, section Layout).

Failing tests
-------------

None. Every test in the lists of ``make test`` passes, and ``dv/tests/known_issues.txt`` names no test.

Weaknesses
----------

.. list-table::
   :header-rows: 1

   * - Weakness
     - Reason
   * - A frame whose receive reset is first sampled at the receive clock edge right after its SFD edge, or whose preamble begins during a receive reset or whose SFD is sampled during the flush after it, is ignored and counted nowhere.
     - The receiver has not started the frame, so the core never learns of it. Frames lost later in their first 100 ns count ``RX_RESET_LOST``.
   * - A source learned while all four ways of its set are taken is not stored, so its frames are not removed as originator's and unicasts to it go on round the ring.
     - Live entries are never evicted. ``PROXY_OVERFLOW`` counts the case. The duplicate table still stops the frames the RedBox sent from being sent twice out of a port.
   * - The supervision frame layout (SupPath 0, SupVersion 1, TLV types, the source and TLV2 of a RedBox's proxy frames) follows public implementations of IEC 62439-3, not the text of the standard.
     - The standard was not at hand. The choices are listed in the interface specification, section Supervision frames, and are to be confirmed against it.
   * - A RedBox in HSR-PRP mode announces the PRP nodes behind its interlink with TLV1 type 23 in its own frames, while those nodes also send their own PRP supervision frames, which the RedBox forwards into the ring.
     - Both rules were built as specified. Whether the standard wants one of them only is not checked.
   * - A commit that changes a pair's mode during a supervision round can send the rest of the round with the TLV type of the old mode in the format of the new one.
     - The generator takes the mode at the start of a round and forwarding at each frame's end record.
   * - Each local quota is checked only at a frame's admission, so a local source can hold up to 12 cells over its quota.
     - A frame admitted under the quota is never cut for the quota.
   * - Peer delay frames on HSR ring ports carry an HSR tag, and received tagged or untagged ones are both accepted.
     - We read IEC 62439-3 Annex A as keeping the tag on PTP messages in the ring. A peer that expects untagged peer delay frames on ring ports would drop ours, and the choice is to be confirmed against the standard.
   * - The metadata word of a generated Pdelay_Resp holds the low 48 bits of the request's residence time, and its PTP receive time is zero.
     - The unit keeps only the 48 bits the rewriter uses. The PTP record that the host classifier writes for the frame is therefore meaningless, and no PTP unit may use records of port 6 generator frames.
   * - The formal proofs of the host-once rule of duplicate discard, of forwarding and of the queues are bounded, not complete. They run at small sizes, and the duplicate-table and queue runs restrict keys and egress ports.
     - Induction closes only for the commit logic and the duplicate table's first-copy rule. The others need invariants that are not written: a bound on the age of every stored entry over the walk's period, the queues' linked lists, and the frame contexts and parked decisions of forwarding. abc pdr ran 720 s on the queue and forwarding harnesses without a result. The bounded runs grow too slow past the depths given in the verification document, section Formal proofs. The proxy node table passes one record in four cycles, so the forwarding runs of 21 and 22 cycles let at most four and five records through it.
   * - The forwarding and duplicate-table proofs read stand-ins for the proxy node table and the set hash, so they say nothing about the lookup results of the real table or the spread of the real hash.
     - The stand-ins allow every result of the modules they replace, so the safety properties proved with them hold for the real modules. The stand-in for the proxy node table takes records at the table's rate and latency, at any phase, and the table's checker asserts both on the real table in simulation. The table's own rules rest on its unit testbench and bound checker.
   * - The queue proof ``queue:once`` is bounded at 15 cycles, of which the first five hold the reset and the pool initialization.
     - A run to 16 cycles took 240 s alone on a loaded machine. Beside the simulations of ``make ci`` the proofs run more than four times slower, which would put it past its 900 s limit.
   * - The forwarding proof uses a duplicate table reduced to its response rules, so it shows no copy goes twice out one port for one buffered frame, not across the copies of one frame that arrive on both ring ports.
     - Forwarding and the duplicate table together were too large for the prover within the time of ``make formal``. Across copies the rule rests on the duplicate-table proofs and the simulation checkers.
   * - The drain check of the queues uses readers that are ready in every cycle, and no proof covers a reader that stalls forever.
     - Losing nothing is a liveness property. The bound of 40 cycles without an enqueue only fits a pool of four entries.
   * - The bound of 64 cycles within which a woken parked decision is asked again is checked by an assertion of the forwarding checker in simulation, not proved.
     - A full request queue under heavy load could in principle stretch it. The worst wait seen in the unit tests is 6 cycles.
   * - When a PRP pair of the reconfiguration run turns into a ring of two, both nodes keep offering the PRP share of 93 % until the change is recorded, so the links of the new ring are offered up to about 1.8 times their line rate for several microseconds.
     - The test takes the offer from the configuration it has recorded, which a change updates only when it is done. The queues absorb it without a drop, but local copies then wait for tens of microseconds, on seed 20 long enough for two frames decided in the ring of two to leave after the network had turned back into a PRP pair. The delivery model leaves such frames open.
   * - The reconfiguration model judges a change per node. A frame counts as touched at a node when its span there meets the time from the ``COMMIT`` write to the last port of the change that takes its new set, whichever ports the frame uses.
     - A port held by a long frame keeps every destination of that node open for up to about 12 µs. Over the ten seeds of ``make reconfig`` 8,942 of 31,777 destinations were left open at a touched node or in a half converted network of two.
   * - The reconfiguration run works out when each port takes its new set from the frames on its receive lines and the rule of the interface specification, with 400 ns for the way from an SFD to the classifier, which the specification does not give. It does not read the adoption from the switch.
     - A port that took its set later than the rule would show only where a frame handled under the wrong set changes the count at a destination held to the rule.
   * - In ``quadbox_commit`` every copy of a key that follows a copy which met a commit of the QuadBox's membership is optional on every port of the box until the end of the test.
     - A copy that meets the commit may take either set, and the model does not follow which ports it marked in the duplicate table, so the table state it left is open. Only copies whose SFD or decision falls between the commit and the last ring port's frame boundary meet it. The end-to-end check (every frame reaches every host of its sender's ring exactly once) is unchanged.
   * - The same seed of ``quadbox_commit`` once drew different traffic in different checkouts of one commit (the box's first commit at 133.5 µs against 142.7 µs).
     - Not reproduced. Checkouts at paths of different length, a warm and a cold simulator cache, a run held to one simulator thread and runs at machine loads from about 3 to 75 all gave identical stimulus logs and pcap files (Verification, section Stimulus determinism runs). The testbench had places where a process read a count, or waited for a clock edge, in the same time step as the process that changed it or the clock, in an order the language leaves open: ``ring_drain``, ``wait_quiet``, the waits of the PHY models, host ports and PTP peer, the first edge of a host frame, the first falling edge of an APB transfer and the probe's ``host_send``. They now read the counts as they stood before the time step and take the first edge after it. With that change two clones of the testbench ran ``quadbox_commit`` seed 1 with identical stimulus logs and pcap files, and both passed. Both clones ran on one build of the simulator, whose order was fixed before the change too, so the comparison cannot show which of those places, if any, caused the earlier run, and its cause is still not known. Tests that wait for a clock edge of their own right after a delay were not changed.
   * - The step of the first acquisition adds the PTP time that passed between the Sync's receipt and the step, so a slew running then (only possible with ``STEP`` clear at the first Sync, or a software slew before acquisition) moves the stepped time by what the slew added in that span.
     - This is what the step formula of the servo note gives. In ``servo_regs`` the out-of-range slew of a first Sync taken with ``STEP`` clear put the later step 607 ns ahead of the grandmaster, so the test ends that slew with a software slew of zero before it sets ``STEP``.
   * - The unit testbenches run in Verilator only through ``make test-unit-verilator``, which is not part of ``make ci``, so a testbench that passes in the simulator and fails in Verilator is not caught by CI.
     - From empty build folders the run took 14 minutes on two cores, nearly all of it in the builds, which would take CI, now at 23.5 minutes, past its half hour. All 18 unit testbenches passed in both simulators, with Verilator seeds 1 to 12 and simulator seeds 1 to 6.
   * - The reference model orders proxy learns against proxy lookups, and the sequence numbers that interlink frames and host frames draw from the node's one counter, by its estimated decision times, without a race window.
     - The interface specification gives no time from a frame's SFD to its decisions, and the model's delays (250 ns after the header bytes, 150 ns after the last byte) were measured on GMII and are used on the XGMII as well. In ``redbox_prp_pair`` and its XGMII form the LAN B copy of a frame can come round the ring to node 0 close to the time node 0 learns the sender from the LAN A copy, and the model then judges its removal as ``OWN`` exactly. The seeds run so far passed, which does not show that every seed keeps the two apart.
   * - The ``.ci/run`` of release 1.1.2 took 45 minutes, above the half hour.
     - Every simulation runs on about three threads, so eight slots load eight cores about three times over, and the tests took 2 to 2.5 times their table times (Verification, section Continuous integration). The run of release 1.1.1 took 22 minutes with the same simulator, and the cause of the difference was not found.
   * - The seven-switch QuadBox tests (``quadbox_ring``, ``quadbox_r3``, ``quadbox_sync``, ``quadbox_commit``) take 4 to 11 minutes alone and ran past the runner's 1,800 s limit on a machine loaded about eight times over.
     - The limit is a wall-clock guard of the runner, not a cycle watchdog. The tests passed when run with fewer jobs beside them. ``make test-full`` takes a higher limit through ``TEST_TIMEOUT``, and with three jobs at a load of 15 to 56 its QuadBox tests took 6.2 to 10.3 minutes each.
   * - The synthesis estimate applies the 2,000 ps crossing limit to the paths from the port reset inputs into the first synchronizer stages and reports -132 ps on them (``gmii_tx_rst_n[5]`` into its transmit FIFO synchronizers in the synthesis of this tree's ``make pnr-top``). Its worst core path is -15.8 ps (``egress_res`` into ``res_low`` in the transparent clock of port 4).
     - The limit is written between clocks, and layout timing applies it only there. Synthesis sizes cells until its estimate about meets the period. The whole-top layout met setup on every clock, and the transparent clock alone met it with +260.3 ps.
   * - The whole top meets the core clock at WC by +3.8 ps and hold at BC by +13.3 ps (``make pnr-top``), on a path from the APB input ``paddr[13]`` into the peer delay configuration register, of which 1,095 ps are 41 hold buffers. The worst path between registers has +105.4 ps. The buffer unit laid out alone meets the core clock by +3.8 ps (``make pnr``), on a path from a writer input straight through admission to an output. The earlier whole-top layout of release 1.1.1 met the core clock by +46.5 ps, and that of release 1.1 by +94.2 ps on a path from the APB input ``pstrb[2]`` into the register block, also with hold buffers at the input.
     - The hold buffers come from the minimum input delay of 100 ps, which is counted from the clock source while the registers see about 460 to 720 ps of clock tree latency. The buffer's through path has 20 % of the period inside the unit by the unit SDC, and in the whole top it met setup with the rest of the core clock's paths. Forwarding went from +154.5 ps in release 1.0 to +40.0 ps and then +23.7 ps on this tree, the last after a one-line change, so figures of this size move by about 100 ps between syntheses.
   * - The two MACs and the whole top are proved equal to their RTL in replace mode only (``make equiv``, ``make equiv-top``), because they have several clocks and the checker counts reset cycles on one clock. Nothing is compared during four rounds of every clock after power-up, and glitches and crossings between clocks are not judged.
     - Units of one clock are proved in reset mode. The start from unknown state through reset is checked on synthesis's netlist by ``make netlist-reset``, and the crossings are limited to the synchronizer and FIFO wrappers by the house rules.
   * - Up to release 1.0 the sign-off report took the first path group of each clock, which for the core clock of the MAC and of the whole top was the group of the crossings into it. The core clock setup figures of those two in release 1.0 (+561.8 ps and +360.3 ps at WC) are therefore likely too high.
     - The report now takes the worst of all groups. On this tree the change moved the core clock figure of the MAC from +725.5 ps to +220.0 ps, of the 10 Gb/s MAC from +652.8 ps to +287.5 ps and of the first whole-top layout from +386.9 ps to +28.1 ps, and no check result.
   * - The fast-corner Liberty of the XOR and XNOR cells has an unconditional arc group that the slow-corner Liberty lacks, and layout timing drops it at BC.
     - Synthesis leaves these cells out, so no netlist of the flow holds them. The conditional arcs of both corners time them at BC. On 13 units leaving them out cost 0.11 % of area (Synthesis, section XOR and XNOR cells).
   * - A unit laid out alone sees its neighbours only through the port delays of the unit SDC (40 % of the period at most, 4 % at least), so paths between units are timed in the whole-top layout alone.
     - The share is a budget, not a measurement. The whole-top layout met setup on all paths, the paths between units included.
   * - One layout is made per unit module type, with the parameters of ``syn/units.txt``. The classifier of the host port (``PORT`` 6) sets a few metadata bits from its host inputs where the others tie them to zero, and was not laid out alone.
     - The logic of the other instances differs only in constants. The whole-top layout holds every instance.
   * - Mutant row 63 is caught only by the testbench's generator time check at the host adapter's output to the host classifier, not at a port of the switch.
     - The fault gives the node's own supervision frames a receive time of zero, which only the transparent clock (for PTP event frames) and the host (for frames delivered to it) read, so no output changes. A proof would have to hold the whole switch, because the time crosses the buffer and the queues in the frame's metadata word.
   * - The equivalence proof of mutant row 42 starts both designs with every flop at zero, not from every pair of equal states.
     - The tagger's frame plan has no reset, and eqy otherwise gives the plan registers that are left out of the matching different start values in the two designs. The plan is loaded at every frame start before any byte of the frame is sent.
   * - Mutant rows 9 and 41 are the same fault on the same line of the tagger.
     - Row 9 was taken out of the table while its line still existed, the next draw of the tagger took that line again as row 41, and row 9 was then put back with its old number. Both rows run.
   * - The generator's Announce and Sync frames carry portNumber 1 for pair 0 and 2 for pair 1, while the peer delay frames of GMII port p carry p + 1.
     - The generator sends one message to both ring ports of a pair, as a doubly attached clock does, so it names the pair. Whether IEC 62439-3 wants the number of one of the pair's ports instead is not checked.
   * - ``ptp_clock_id`` checks no peer delay frame in the 2 µs after a clock identity commit.
     - The test waits for the commit to land on every unit before it looks at frames again. The exchanges in flight across the commit are checked by their link delays and ``PD_RESP_MISSED``.
   * - The CI form of ``bmc_ring`` sends exactly two Announces per port against its minimum of two.
     - The seed is fixed and the Announce period is about 30 µs, so the window always holds two, but the check has no margin. The full form runs twice as many intervals against a minimum of four, and in the last ``make test-full`` it sent five Announces and 14 Syncs per port against minimums of four and ten.
   * - A ring frame queued for port 4 at 10 Gb/s can wait about 2.4 µs before it is read, behind the frames that port 4's reader has taken ahead.
     - The reader takes frames ahead while they and the transmit FIFO hold at most 184 words, so that short frames followed by a long one keep line rate (buffer note, section Late binding). With 120 words the buffer testbench lost wire time. The interface specification gives the bound.
   * - At the top level port 4 can be offered only about 5 Gb/s to send (two ring ports and the host), so its transmit line rate at 10 Gb/s is measured in the buffer testbench alone.
     - ``xg_line_rate`` checks every frame on the XGMII whole, with gaps of 9 to 15 bytes and no underrun, but not a full wire. ``unit_bufq`` keeps port 4's wire 100 % busy in its fast egress phase.
   * - A heavy patch load (every port 4 frame a held Sync read with metadata words 1 to 3, all of 61 to 65 bytes) takes idle slots ahead of port 4 and leaves its egress short of line rate.
     - Patch writes have the first claim on idle slots. A trial of the buffer testbench saw port 4's wire 88 % busy in that case, which no test covers.
   * - The gray pointers of the clock-crossing FIFO (``rsp_async_fifo``) have no reset value of their own, against the rule that all control state is reset.
     - A reset that moved a pointer at once would show the other side a jump of several bits, which is the fault the FIFO's handshake removes. The pointer is cleared one bit per clock while the other side flushes, which also gives it its value after power-up, and both sides hold their outputs idle until then. The FIFO checker asserts that a pointer never changes in more than one bit per clock.
   * - The rewriter's handling of a transmit reset relies on the MAC dropping a frame whose first word was handed over in a cycle exactly when the reset is still seen in the next cycle.
     - Both MACs do so, and ``unit_tc``, ``tx_reset_sync`` and ``tx_reset_sync_xg`` pass, but no assertion of the MAC checkers states it.
   * - A transmit reset that cuts a long frame delays the first frame after the reset by the time the port's reader takes to read the rest of the cut frame at one word per 40 ns slot round.
     - The rule of the interface specification (Port transmit reset) names this exception. ``tx_reset_sync`` saw at most 832 ns of idle after a reset with frames of up to 300 bytes, and longer cut frames were not measured.
   * - An Announce of a sender already in a port's table passes the rate limit without a token, so up to two fixed senders a port are not rate-limited.
     - Each refreshes only its own entry, and a storm of new identities still spends tokens. The limit must not starve the port's best sender.
   * - In a transmit reset test, a Sync that arrived before the reset once left after one that arrived during it.
     - The later Sync had VLAN priority 7 and the earlier one priority 0, so the transmit side took it first as the interface specification allows. Over eight seeds of ``tx_reset_sync`` no order was broken within one class and priority, but the specification does not promise that order and no test checks it.
   * - A timed frame on the XGMII always starts in lane 0 and starts the deficit idle count afresh.
     - It keeps the start delay exact. The effect on the average gap of a run with many timed frames is not measured.
   * - The idle flag of the GMII MAC waits 96 core cycles after its port closes before it reports idle.
     - A frame whose preamble began just before the port closed would otherwise be missed. The bound comes from GMII timing.
   * - Since the XGMII model was added to the harness, every seed of every top-level test draws other traffic than before.
     - Each XGMII model takes seeds from the test thread. Earlier passes therefore say nothing about the current stimulus of a seed. ``quadbox_commit`` met a new case that way, which was a gap in the reference model.
   * - The per-port frame context of the forwarding unit is not reset, and a field read before a port's first header is unknown in simulation.
     - It holds data path values. The one field read at header time from it (the sequence number of cut-through copies) now comes from the frame's own header. No checker flags an unknown value entering the queue.
   * - The 10 Gb/s reconfiguration seeds keep the RedBox interlinks about 9 % busy.
     - The ring paces the traffic that reaches them.
   * - A single reading of ``freq_adj`` (``SERVO_FREQ``) is not the rate. Each nanosecond of offset moves it by *KI* x 2^``KI_SHIFT`` units, which with the unit testbench's gains (*KI* = 40,000, ``KI_SHIFT`` = 8, a Sync every 5 us) is 10,240,000, or 31 % of the testbench's rate offset of 30 ppm, so ``freq_adj`` wanders by about 15 % from one Sync to the next. In runs of 3,000 pairs at 27 to 33 ppm the single readings lay between 46 % and 169 % of the rate, the mean over 100 Syncs between 83 % and 120 % (90 % to 114 % in a run of 1,000 pairs at 30 ppm), and the mean over 2,000 Syncs within 2.7 %.
     - The offsets are whole nanoseconds of the receive timestamp and the integrator takes each of them. The phase term slews whole nanoseconds too, so it can carry a small rate error that the integrator never sees (up to 8 ns of net slew in 2,000 Syncs, 4 ps per interval, in those runs). The residence counter runs at the mean of ``freq_adj``, and software that needs the rate should average ``SERVO_FREQ`` over many Syncs. With the reset gains one nanosecond moves ``freq_adj`` by 110 units (0.1 ppb).
