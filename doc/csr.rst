Register block
==============

``rsp_csr`` is the APB4 slave of the core. It holds the global and time settings, both configuration sets of every port with their commit logic, the domain epochs and the event counters. The register map itself is in the Registers section of the interface specification, and the C header and the constant package ``rsp_reg_pkg`` are generated from that table by ``sw/gen_regs.py`` (``--check`` fails when either output is stale).

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``rsp_csr_apb``
     - address decode, read mux, global and time registers, port time corrections, snapshot, interrupt, eviction counter, port status
   * - ``rsp_csr_commit``
     - shadow sets, both active sets per port, pending and retiring state, epochs and sweep requests
   * - ``rsp_csr_proxy``
     - proxy node table registers: forget time, entry index, clear strobes, the entry view and the learn-miss and overflow counters
   * - ``rsp_csr_xg``
     - XGMII registers (0x0200 to 0x02FF): the attachment change rule, ``XG_STATUS``, the three link counters in flops and the ``LINK_FAULT`` event
   * - ``rsp_csr_sup``
     - supervision registers (0x5000 to 0x50FF): generator settings out as ``sup_cfg``, the host delivery mask out as ``cfg.sup_to_host``, and the sent and late counters in flops
   * - ``rsp_csr_counters``
     - 189 counters in a RAM behind 9-bit accumulators
   * - ``rsp_csr_ptp``
     - registers of the PTP units (range 0x4000 to 0x4FFF): peer delay settings out as ``pdelay_cfg``, results and counters read from ``pdelay_sts``, and the link delay each rewriter adds
   * - ``rsp_csr_clock``
     - servo, best-master, generator and clock identity registers (0x4800 to 0x4BFF): their settings out as ``servo_cfg``, ``bmc_cfg`` and ``gen_cfg``, the active clock identity out as ``clock_id``, their status in, and their counters in flops
   * - ``rsp_csr_pkg``
     - packing of a configuration set into ``PORT_CTRL`` and the address words
   * - ``rsp_csr_chk``
     - bound assertions (APB timing, copy only when idle and retired, sweep handshake, epochs at round end, clock identity changed only by ``CLOCK_COMMIT``, the attachment change rule)

APB timing
----------

We decode the address in the setup cycle and register the read data, the error and ``pready``, so a register access completes in the first access cycle with every output taken from a flop. Writes also take effect at the end of the setup cycle. This is safe because APB always follows a setup phase with its access phase, and it lets the shadow-write refusal use the same ``COMMIT`` state that the write would see. Counter reads complete in the second access cycle, because the RAM read and the add take one cycle each.

We also tried registering ``paddr`` in the setup cycle and decoding it in the access cycle. That takes the decode off the path from ``paddr``, which has 1,000 ps of input delay in the constraints, but puts the decode and the read mux in front of ``prdata``, which has 1,000 ps of output delay. The synthesis estimate then gave 5 to 32 ps of slack on ``prdata``, against more than 119 ps on the registered read data, so we kept the registered outputs.

PTP units
---------

``rsp_csr_apb`` sends every access in 0x4000 to 0x4FFF to ``rsp_csr_ptp`` and ``rsp_csr_clock``, which answer with a hit flag and the read data in the same cycle, each only for its own blocks and with zero read data elsewhere, so the two answers are ORed and these registers follow the same timing as the others. Writes reach it as a strobe in the setup cycle. The peer delay counters live in the peer delay unit and are read as plain words, so a read of them completes in the first access cycle.

``rsp_csr_clock`` also holds the clock identity pair. A ``CLOCK_COMMIT`` write copies both shadow words into the active register at the end of its setup cycle, and the top registers the node's identity from that register, or from port 0's node address while it is zero, once more. Peer delay, the best-master unit, the generator and the servo all take that one register, so they change identity in the same cycle, two cycles after the setup cycle of the commit.

``cfg.tport[p].link_delay`` is no longer the ``LINK_DELAY`` register itself. ``rsp_csr_ptp`` registers, per GMII port, the measured link delay when it is valid and ``PD_CTRL.OVERRIDE`` of the port is clear, and ``LINK_DELAY`` otherwise. A write of ``LINK_DELAY`` therefore reaches the rewriters one cycle later than before, two cycles after its access phase, inside the five cycles the register table allows.

Attachment of port 4
--------------------

``XG_CTRL.ATTACH`` is held in ``glb.xgmii_attach`` beside the other global settings, but it is decoded in ``rsp_csr_xg``. It is static configuration outside the shadow sets, and the top switches port 4 between its GMII MAC and its XGMII MAC on it. A write that would change it is refused with ``pslverr`` unless all of these hold in the setup cycle:

- ``ENABLE`` is clear in the active set of port 4;
- no commit of port 4 is pending;
- ``XG_STATUS.IDLE`` is set, that is both MACs of port 4 report ``idle``.

The refusal takes the same path as the refused shadow write, so a refused write changes nothing and the access still completes in the first access cycle. A write of the value already held, or a write without the strobe of byte 0, is never refused. The checker asserts that ``ATTACH`` changes only after a write that met the rule, that such a write is taken, and that any other change request ends with ``pslverr``.

We take ``IDLE`` from the MACs rather than from the queues, because a frame can still sit in a crossing FIFO after the port's queue is empty. The ``idle`` output of the GMII MAC waits until ``rx_open`` has been low for 96 cycles (Port MAC note, section Idle state), so a software sequence that disables the port and writes ``ATTACH`` straight after the commit is refused until then and has to retry.

``XG_STATUS`` shows the fault states and reset levels of the XGMII MAC whichever attachment is selected. ``IRQ_STATUS.LINK_FAULT`` is raised in the cycle after either fault bit differs from its value one cycle before, whatever ``ATTACH`` holds. The three counters are ``rsp_event_counter`` instances whose increment is the event of the XGMII MAC ANDed with ``ATTACH``, so they count nothing while port 4 runs on GMII.

Commit
------

Each port has a user pending bit (set by ``COMMIT``), a round pending bit (set when an epoch round of its pair starts) and a retiring bit. In a cycle where the port has a pending bit, ``busy[p]`` is low and the port is not retiring, the port copies its source set into the inactive set and flips ``cfg.idx[p]`` at the same edge. The source is the shadow set when the user bit is set and the active set otherwise, and the epoch written with it is the domain's epoch after any advance in that cycle. The copy sets the retiring bit, which clears in the first cycle with ``busy[p]`` low and ``inflight[p][old index]`` low.

An epoch round starts when a copy changes the mode or node address of a ring or interlink port. The epoch of the pair advances by one in that cycle, and every other port of the pair gets its round bit. During a round only ports with the round bit may copy. When no port of the pair has a round bit or a retiring bit left, ``sweep_req[d]`` is raised with ``sweep_epoch[d]`` holding the new epoch. It stays high until ``sweep_done[d]``, which also ends the round.

A change on a port whose old or new mode is QuadBox starts rounds in both pairs, and both sweeps then wait until every port of both pairs is quiet. Pair 1 ports change domain in such a commit, so one of their old frames could otherwise write an entry of the old domain after that domain was swept.

Counters
--------

Each port has 27 counters. The event structs of the port are mapped to accumulator bits in register order. A round-robin slot walks all 189 counters, one per cycle. In each slot the RAM word is read, and in the next cycle the accumulator is added to it and written back, while the accumulator restarts from the events of the slot cycle. A register read takes the slot of its own counter in its setup cycle, and the sum that is written back is also the read data. This is what makes a read exact up to its setup cycle.

The accumulators are not cleared by the slot cycle itself. The slot is decoded from its register in the next cycle, so the address decode of a read, which comes 1,000 ps late through ``paddr``, reaches only the RAM read address and not the 140 accumulators. In that cycle the slot's accumulator already holds the events of the slot cycle. The events of every counter are registered for one cycle, so they are subtracted from the value that is added, and the accumulator restarts from them and the events of the current cycle.

- The RAM is 224 x 32 bits (``{port, index}`` addressing) and goes through ``rsp_ram_1r1w``.
- A counter is visited at least every 284 cycles (189 slots plus one stolen slot per three-cycle register read), and its accumulator holds one cycle more than that, so a 9-bit accumulator cannot overflow at one event per cycle. The accumulator width follows the number of counters.
- A word written in the previous cycle is taken from the write register, because the RAM returns the old word on a read of the address being written.
- A live bit per counter replaces clearing the RAM after reset. A counter whose bit is clear reads as zero, so counters are zero in the first cycle after reset.
- ``COUNTER_WRAP`` is set by the carry out of the add.

Decisions where the specification was silent
--------------------------------------------

- A write to a read-only register completes without error and is ignored. ``pstrb`` applies to W1C, W1S and W1P fields as well as to RW fields.
- A ``COMMIT`` write that names a port already pending is merged into the pending commit.
- A ``COMMIT`` write in the cycle in which its port copies for an epoch round is not merged, because that copy takes the active set. The port stays pending and copies its shadow set after the round.
- Unnamed ports of a domain whose epoch advances are committed again with their active settings, so every port of a domain leaves the round with the same epoch.
- Port 6 belongs to no domain and its sets carry epoch 0. Forwarding takes the epoch of a host or generator frame from the active set of port 0 or port 2.
- ``COMMIT_DONE`` is raised when the ``COMMIT`` mask falls to zero, not per port.
- Counters of port 6 come from ``rsp_host``: ``RX_GOOD``, ``RX_RUNT``, ``RX_OVERSIZE``, ``RX_GMII_ERR`` (TUSER discards) and ``TX_FRAMES``.
- ``TABLE_EVICT`` is one global counter, so it is a 32-bit register rather than a word of the counter RAM. Like the other counters, a read returns the evictions of every cycle before its setup phase.
- ``PORT_STATUS`` reads the synchronized ``rx_in_reset`` and ``tx_in_reset`` of the MAC as they are. Port 6 has no such register and answers with ``pslverr``, as for the time corrections. For port 4 it shows the MAC selected by ``XG_CTRL.ATTACH``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - core clock and synchronous reset
   * - ``psel`` ... ``pslverr``
     - in/out
     - APB4 signals of ``rsp_top``, ``pprot`` is ignored
   * - ``cfg``
     - ``rsp_cfg_if.csr``
     - both sets and the active index of every port, global settings, port time corrections
   * - ``busy[7]``
     - in
     - classifier of the port has a frame between its first word and its end record
   * - ``inflight[7][2]``
     - in
     - forwarding still owes an end-time decision for a frame of that port and set
   * - ``init_done``
     - in
     - init phase finished
   * - ``time_i``, ``time_sts``
     - in
     - time base counters and status
   * - ``time_ctl``
     - out
     - time base settings with one-cycle ``set`` and ``slew`` pulses
   * - ``sweep_req[2]``, ``sweep_epoch[2]``
     - out
     - request to remove entries of every other epoch of the domain
   * - ``sweep_done[2]``
     - in
     - one-cycle answer to ``sweep_req``
   * - ``mac_rx_evt``, ``mac_tx_evt``, ``fwd_evt``, ``buf_evt``, ``que_evt``
     - in
     - one-cycle event structs, packed arrays of seven
   * - ``table_evict``
     - in
     - one-cycle pulse of the duplicate table when a live entry is replaced
   * - ``rx_in_reset[6]``, ``tx_in_reset[6]``
     - in
     - reset state of each GMII clock domain, synchronized by the MAC
   * - ``xg_idle``
     - in
     - both MACs of port 4 hold no frame
   * - ``xg_status``
     - in
     - fault states and reset levels of the XGMII MAC, core-domain levels
   * - ``xg_evt``
     - in
     - one-cycle fault entry and drained-frame events of the XGMII MAC
   * - ``clock_id``
     - out
     - active clock identity pair, registered, zero while port 0's node address stands for it
   * - ``irq``
     - out
     - level interrupt, registered

Verification
------------

The unit testbench (``dv/unit/csr``) runs in the simulator and in Verilator with the checker bound. It checks reset values and the first access after reset, 200 random RW writes with random strobes against a model, 16 error addresses, interrupts, the time set pulse and the snapshot cycle, commit while busy, the refused shadow write, retirement on the host port and a ring port, an epoch round with a late joiner and a port named again during the round, a QuadBox round in both domains, a ``COMMIT`` write that meets a round copy, the clock identity pair (shadow writes that leave ``clock_id`` alone, and ``CLOCK_COMMIT`` followed cycle by cycle), and 760 counter reads against an event model at 30 %, 60 % and 100 % event rates. The wrap is reached by preloading one counter word in the RAM to 0xFFFFFFF0. The test ends with a core reset under traffic.

For the XGMII block it checks the reset values of the quotas and the ``XG`` registers, the quotas among the random RW writes, four error addresses in the block, the ``XG_STATUS`` bits, ``LINK_FAULT`` on entry into and exit from each fault state (and none on a reset level change or a steady fault), the three counters holding still while ``ATTACH`` is clear and counting while it is set, and the change rule. An ``ATTACH`` change is refused with ``pslverr`` while the MACs are not idle, while a commit of port 4 is pending and while port 4 is in service, and taken once all three are clear. A write of the held value is taken in every state.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - simulator, seed of the testbench (``make test-only ONLY=unit_csr``)
     - 3,489 checks passed, no assertion failed
   * - Verilator 5.052 with ``--assert`` (``make test-unit-verilator ONLY=unit_csr``)
     - 3,489 checks passed, no assertion failed
   * - lint (Verilator ``-Wall``, slang) through a wrapper that drives the interfaces
     - clean apart from the shared package's unused constants

The status part also reads ``PD_MULTI_RESP`` of every GMII port. Verilator refuses an assignment pattern that leaves a member out, so every member of the status and event structures is named. A scratch testbench (not committed) checked the two new registers on ``rsp_csr_apb`` alone in both simulators: ``TABLE_EVICT`` against a count of random eviction pulses in 40 reads under traffic, no change on a write, and ``PORT_STATUS`` of ports 0 to 5 against random reset states, with ``pslverr`` for port 6.

Two hand mutants were tried: a copy that ignores the retiring bit (caught by ``a_copy_when_idle`` and the ring-port retire test) and accumulators that drop events in the slot cycle (677 failed checks).
