Step converter
==============

``rsp_stepconv`` turns a two-step Sync into a one-step Sync on its way through the switch. Forwarding hands the converter every two-step Sync it would forward, instead of deciding it at its end record. The frame stays in the shared buffer while the converter waits for the Follow_Up that arrives on the same port. The Follow_Up's preciseOriginTimestamp and correctionField are written into metadata words 1 to 3 of the Sync's head cell, and the Sync goes back to forwarding, which decides it as if its end record had just arrived. Its copies to GMII ports carry ``ptp_convert``, so the rewriter of each egress folds the Follow_Up values in and adds residence time and link delay as for a one-step Sync (see the transparent clock design note, section Converted Sync).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``ptp_i[7]``
     - sink
     - PTP records of every classifier, one per good PTP frame and port
   * - ``hold_i``
     - conv
     - held Syncs from forwarding (``hold``) and their releases back to it (``rel``)
   * - ``patch_o``
     - src
     - writes of metadata words 1 to 3 into the buffer
   * - ``hold_time``
     - in
     - ``HOLD_TIME`` of the register block
   * - ``evt[7]``
     - out
     - one-cycle count events per ingress port: ``timeout``, ``orphan``, ``noslot``

At the top, the PTP records of each classifier pass a broadcast (``rsp_ptp_fork``) with one branch per PTP unit. Each unit takes a record in its own time, and the classifier's ``ready`` rises once every unit has taken it. A unit that is always ready therefore sees each record in the cycle it is offered, whatever the other units do. The step converter relies on this, because it must see a Sync's record before forwarding hands the Sync over. Peer delay has its branch already, which takes and drops every record for now.

``rsp_hold_if`` carries two streams with valid and ready. ``hold`` goes from forwarding to the converter and holds the Sync's end record (``fin``, an ``end_rec_t``) and forwarding's own frame context (``ctx``, ``HOLD_CTX_W`` bits that the converter stores and returns unread). ``rel`` goes back with the same ``fin`` and ``ctx`` and a ``convert`` bit. ``rsp_patch_if`` has ``valid``, ``ready``, ``addr`` (a buffer word address) and ``data``.

Hold slots
----------

Each GMII port (0 to 5) has 4 hold slots of flops. A slot holds the key of one Sync (sourcePortIdentity, domainNumber and sequenceId), its handle, end record and forwarding context, and its age.

We sized the slots from the power profile of IEC/IEEE 61850-9-3, which sends one Sync per second, and allowed Sync intervals down to logSyncInterval -4 (62.5 ms) as margin. The longest hold time is 4,095 x 4,096 core cycles (41.9 ms), which is shorter than the shortest interval. A Sync flow therefore has at most one Sync held per port at any time, even when every Follow_Up is lost, because the previous Sync has timed out before the next one arrives. On one port a ring node sees one copy of every Sync of a grandmaster, so 4 slots cover four grandmasters at once (two in each of two domains, as during a change of grandmaster). A further flow is refused and counted.

The key of a Sync comes from its PTP record, which the classifier writes in the same cycle as the end record. The converter keeps the latest two-step Sync record of each port in a pending register. When forwarding hands over a Sync, its port's pending register is compared with the handle:

- When the handles match and the port has a free slot, the Sync is held in the lowest free slot with age zero.
- When the handles match and every slot of the port is taken, the Sync is refused. It goes back to forwarding at once with ``convert = 0`` and counts ``noslot``.
- When the handles differ and the port's PTP record is still waiting at ``ptp_i``, the hand-over waits for it.
- Otherwise the record was lost (a newer two-step Sync record of the port replaced it before forwarding took the end record, which needs a full frame time of backlog in forwarding). The Sync is refused as above.

Follow_Up
---------

PTP records are taken one per cycle, lowest port first among those that wait. A Follow_Up record from port p is compared with every held slot of port p in one cycle: sourcePortIdentity, domainNumber and sequenceId must all be equal. The slots of other ports are never compared, so a Follow_Up from the other port of a pair never releases a Sync held on this port. A Follow_Up that matches no held slot counts ``orphan``. A Follow_Up never matches a Sync whose hand-over is still under way, because the Follow_Up follows its Sync by at least one frame time.

A matched slot stops ageing and its Follow_Up values go into a four-entry patch FIFO. The patch writer writes the three words one after another through ``patch_o``:

.. list-table::
   :header-rows: 1

   * - Word of the head cell
     - Content
   * - 1
     - correctionField of the Follow_Up, 64 bits, as received
   * - 2
     - preciseOriginTimestamp seconds in bits 47:0, zero above
   * - 3
     - preciseOriginTimestamp nanoseconds in bits 31:0, zero above

The buffer grants a patch write a slot whose owner has nothing to do (see the shared buffer design note, section Buffer access). The slot is released to forwarding only after the buffer has taken the third word. The buffer executes its requests in grant order, so every later read of the frame sees the new words. PTP records wait while the patch FIFO holds more than two entries, because the record taken in the cycle before can still add one. The FIFO can therefore fill all four entries, but a Follow_Up match never finds it full.

Release and timeout
-------------------

Releases go to forwarding one per cycle through a register. A patched slot is released with ``convert = 1``. Forwarding then makes the frame's end-time decision with the set and epoch that the frame started under, including its duplicate-table request. The request is made only now, so a Sync that never gets its Follow_Up leaves no state in the table.

A free-running prescaler ticks every 4,096 core cycles. It is zero in the first cycle after core reset, so its ticks fall in the cycles 4,095 + k x 4,096 after reset. At a tick every held slot whose age has reached ``HOLD_TIME`` expires, and every other held slot ages by one. A held Sync therefore expires between ``HOLD_TIME`` and ``HOLD_TIME`` + 1 ticks after it was held (10.24 µs per tick). An expired slot is released with ``convert = 0`` and counts ``timeout``. Forwarding decides it with no candidates and no table request, and reports ``done`` with no copies, so the buffer frees it. A Follow_Up that arrives in the cycle of the tick still matches. Records are registered before the match, so a Follow_Up record taken in the cycle before the tick is the one that meets it, and one taken in the tick's own cycle finds its Sync expired.

Releases are served in a fixed order: a refused hand-over first, then slots in order of port and slot number. A slot is free again once its release has moved into the output register.

Special cases
-------------

- A port that is disabled or whose receive side is in reset receives no Follow_Up, so its held Syncs expire. Copies granted at release to a port that was taken out are dropped at enqueue, as for any frame.
- Held Syncs count against the buffer like other frames. While a Sync is held its end-time decision is pending, so its port keeps the configuration set the frame started under until the release. A commit of that port stays pending for up to the hold time.
- PTP records of port 6, and records other than two-step Sync and Follow_Up, are taken and ignored.
- The host copy of a converted Sync is the frame as received (two-step), because the host also receives the Follow_Up when ``PTP_TO_HOST`` is set. A Sync that expires or is refused reaches nobody.

Checks
------

``rsp_stepconv_chk`` asserts that both streams of ``rsp_hold_if`` and ``patch_o`` hold their payload until taken, that no two live slots hold the same handle, that no Follow_Up match finds the patch FIFO full, that a handle handed over is never held twice, that every hand-over is answered by exactly one release, and that a release with ``convert = 1`` only follows the third patch write of its handle.

Verification
------------

The unit testbench in ``dv/unit/stepconv`` drives the converter with PTP records on six ports, hand-overs from a forwarding model and a buffer model with random patch backpressure. An independent model in the testbench predicts every release, its ``convert`` bit, the patch words and the counter events. Its phases are:

.. list-table::
   :header-rows: 1

   * - Phase
     - What is checked
   * - basic
     - a Sync on every GMII port, all records offered in one cycle so that hand-overs wait for their records, each released converted by its own Follow_Up
   * - other_port
     - a Follow_Up on the other port of the pair is an orphan and leaves the Sync held, then a Sync on A and B with the Follow_Up only on B (B converted, A expired), and the same between the two interlinks
   * - timeout
     - ``HOLD_TIME`` of 0, 1, 3 and 5, every expiry between ``HOLD_TIME`` and ``HOLD_TIME`` + 1 ticks after the hold, later Follow_Ups are orphans
   * - slots
     - a fifth Sync on a full port is refused, a freed slot takes the next Sync, a hand-over whose record was never seen is refused
   * - orphan
     - Follow_Ups with one field of the key changed, a second Follow_Up for one Sync, one-step Syncs and port 6 records ignored
   * - port_silent
     - the Follow_Ups of one port stop (port taken out or its receive side in reset), its Syncs expire while the other ports convert
   * - patch
     - words 1 to 3 with corrections of both signs near the 64-bit limits and preciseOriginTimestamps at and just past whole seconds and at the ends of both fields, with 20 % patch ready
   * - random
     - 60 Syncs per port with random Follow_Up loss and delay, 60 % release ready and 40 % patch ready
   * - tick_sweep
     - the Follow_Up of a held Sync taken in every cycle from six before to six after the tick that expires it, at ``HOLD_TIME`` 0 and 1

Every release is checked for its kind, its returned end record and context and, when converted, the three words written into its head cell. The counter events of every port are compared after each phase. With the tick sweep, seeds 1 to 8 (``+seed=N``) pass in the simulator and in Verilator. Ten versions of the unit with a planted fault (Follow_Up compared without the port, expiry one tick late, a wrong bit in word 1 or 2, release after word 2, slots shared between ports, no wait for a late record, each of the three counter events dropped) all fail it. The tick sweep takes the tick phase from the cycle reset ended, keeps each hand-over clear of a tick, checks that the record is taken in exactly the cycle it aims at, and expects a conversion up to the cycle that meets the tick and a timeout with an orphan after it. A copy of the unit in which the timeout wins over the match in the same cycle (the match of a held slot gated off by its expiry) fails the phase with 7 of 197 checks, each a Follow_Up taken in its tick's cycle whose Sync was released unconverted, while the unit itself passes all 197 (``+phase=tick_sweep``, seed 1).
