Egress queues
=============

``rsp_queue`` holds the copies decided by forwarding until each egress reader takes them. Its 4,096 entries live in one single-port pool RAM (``enq_t`` per entry). A second RAM of 4,096 x 12 bits holds the link to the next entry, so entries form singly linked lists, and the free entries are one more list threaded through the same RAM.

Each egress port has 18 lists, in scheduling order:

.. list-table::
   :header-rows: 1

   * - Rank
     - List
   * - 0 to 7
     - ring class (``QC_RING``), priority 7 down to 0
   * - 8
     - link-local PTP class (``QC_LINKLOCAL``), one list
   * - 9
     - generator class (``QC_GEN``), one list
   * - 10 to 17
     - local class (``QC_LOCAL``), priority 7 down to 0

We gave the link-local and generator classes lists of their own rather than slots in the local lists, so a local frame of priority 7 never overtakes a generator frame.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``enq_i``
     - in
     - credits, reservations and returns, and one enqueue handshake
   * - ``deq_o[7]``
     - out
     - the entry each egress reader may take next
   * - ``glb``
     - in
     - ``ring_limit`` and ``local_limit`` are used
   * - ``port_up``
     - in
     - egress in service, a port taken down has its entries flushed
   * - ``init_done``
     - out
     - the init phase is over
   * - ``evt[7]``
     - out
     - one-cycle pulses for ``drop_full`` and ``drop_flush``, per egress port

Operation
---------

The queue works in a round of two cycles. The enqueue half places one entry: it writes the pool, links the entry behind the list's tail and pops the next free entry (one entry is always kept popped, so the append needs no read). The dequeue half returns one taken entry to the free list, reads the new head of its list, and reads the pool at the head of one egress port's best list for presentation. One enqueue is therefore taken every other cycle, as ``enq_i.ready`` shows.

For each egress the scheduler keeps the best non-empty list (lowest rank) and a registered copy of that list's head entry. ``deq_o.valid`` is high only while the copy belongs to the current best list, so when a higher list becomes non-empty the offer is withdrawn for a few cycles and then replaced. The offer may therefore drop or change before it is taken. A choice takes effect only when the reader takes the entry, which the reader does only at a frame boundary and, on a GMII port, only once the MAC has nearly sent the current frame (the buffer manager's note, section Readers). A ring copy enqueued during the tail of a local frame is therefore still chosen ahead of the next local frame.

The order is strict and local entries do not age, so a local entry waits as long as ring entries keep its egress busy. A RedBox interlink takes every ring frame of its pair besides the node's own host frames, and it is the egress where this shows. In the reconfiguration run (``make reconfig``) a host copy waited on the interlink behind ring copies sent back to back until the interlink was taken out, and was then flushed and counted in ``drop_flush``, long after both ring copies of the frame had left. We keep the strict order because the specification bounds the wait of ring frames, not of local ones.

Depth limits and drops
----------------------

Each egress counts its entries per class. The ring class is limited to ``ring_limit`` entries per egress, and each of the other three classes to ``local_limit``. An enqueue is placed if its class is under its limit and a pool entry is free, whether or not it was reserved. Otherwise it is dropped and ``drop_full`` pulses. An enqueue for a port that is down is dropped and counts ``drop_flush``.

A dropped entry must still be released in the buffer, because forwarding has counted it as a copy. The queue keeps dropped entries in a two-entry FIFO per egress and offers them on ``deq_o`` ahead of the lists with ``fmt = FMT_DISCARD``. The reader takes a discard at any time, also in the middle of a frame, so a stalled egress never holds them. When that FIFO is full, enqueues for that egress wait.

A port taken down (``port_up`` low) offers its queued entries as discards, one about every four cycles, and counts each as ``drop_flush``. The reader finishes the frame it is sending first. An enqueue dropped for a port that is down and a flushed take can fall in the same cycle. The second ``drop_flush`` pulse then follows in a later cycle, so the count stays exact.

Credits and reservations
------------------------

Forwarding makes at most one reservation or return per cycle, a port mask in one class. The queue counts reservations per egress and class. An enqueue uses up a reservation of its egress and class if one is open. The credit of an egress and class is registered from the counts after the current cycle, so it is net of every reservation made up to the cycle before it is read. It is published only while at least two entries remain under the class limit after all reservations, and while the free pool exceeds all open reservations by at least nine entries (seven ports that may reserve in one cycle, plus two). A port that is down publishes no credit.

A reservation reaches the queue late in its cycle, behind the issue stage's credit mask and handshake. The total and every credit are therefore formed beforehand for each step the reservation can make (the count of its mask, 0 to 7, for the total, and 0 or 1 for each list), and the reservation only selects among them. Returns are counted without it, which is exact because a return never shares a cycle with a reservation.

Reservations and enqueues arrive late in the cycle, so everything they can change is formed from registers first. The room left under each limit before the cycle's steps is compared with the steps of that list, which move depth and reservations by -3 to +2 together, and the reservation total takes one of 16 sums formed from its register.

Init phase
----------

After core reset the free list is threaded through the link RAM, one entry per cycle. ``init_done`` is high from the 4,097th cycle after ``rst_n`` rises, and no enqueue is taken before. The list heads and tails are flops, and their valid bits are reset.

Decisions where the specification is silent
-------------------------------------------

- A return that finds no reservation open is ignored (the checker flags it).
- An unreserved enqueue may take room that a reservation was made for. The reserved enqueue is then dropped and counted if the list is full.
- Drops of copies that forwarding already sent as ``FMT_DISCARD`` are counted like any other.
- The queue uses the buffer manager's round-robin arbiter (``rsp_bufmgr_arb``), so ``bufmgr.f`` comes before ``queue.f`` in a file list.

Verification
------------

``rsp_queue`` is tested together with ``rsp_bufmgr`` by the unit testbench described in the buffer manager's note (section Verification).

The unit testbench in ``dv/unit/credit`` runs ``rsp_queue_credit`` for 200,000 cycles of random reservations, returns (never in the cycle of a reservation), enqueues, depth steps, limits and pool levels against a model that keeps the counts as this note states them, and compares the credits, ``rsv_underflow`` and the reservation total on every cycle. Beside it the round-robin arbiter ``rsp_bufmgr_arb`` runs at every width from 2 to 15 against a model that grants the first requester after the last grant. The bound checker ``rsp_queue_chk`` asserts that every pool entry is in a list, on the free list or held for the next enqueue, that an offered entry belongs to its egress, that a port that is down or has drops offers only discards, that no credit is published for a port that is down, that reservations never go below zero, and that at most one ``drop_flush`` pulse is ever owed.
