Forwarding decisions
====================

``rsp_fwd`` turns the header and end records of the seven classifiers into egress copies. For each record it looks up the proxy node table and the rules of the ingress port's pair mode, reserves queue credit for the candidate ports, asks the duplicate table where the rules need it, and queues every granted copy with its egress action. It also keeps the node's sequence counter for host and interlink frames, learns the proxy nodes behind RedBox interlinks and tells the buffer how many copies each frame got.

The unit is a pipeline. Its record stages take one record per cycle, and the proxy lookup takes one record in every fourth cycle, which is still far above the record rate of seven ports. No stage waits for a whole frame, and several decisions of several frames are in flight at once.

.. list-table::
   :header-rows: 1

   * - Stage
     - File
     - Work
   * - record arbiter
     - ``rsp_fwd_arb.sv``
     - takes one header or end record per cycle, lower port first
   * - proxy lookup
     - ``rsp_fwd_proxy.sv``
     - lookup of the record's source and destination in the proxy node table, whose RAM serves a learn, a source read, a destination read and an ageing read in four fixed slots, then a two-entry record FIFO (see the proxy node table design note)
   * - rule evaluation
     - ``rsp_fwd_rules.sv``
     - classifies the frame at its header record, builds the decision job at the header (cut-through) and at the end record
   * - issue
     - ``rsp_fwd_issue.sv``
     - masks the candidates with the queue credits and reserves them, then holds the table request until it is taken
   * - request contexts
     - ``rsp_fwd_ctx.sv``
     - 16-entry FIFO of decisions in order, the slot index is the request tag
   * - enqueue sequencer
     - ``rsp_fwd_enq.sv``
     - applies the table response, returns refused reservations, queues the copies one per cycle, reports the copy count
   * - parked decisions
     - ``rsp_fwd_park.sv``
     - one slot per GMII port for an end-time decision that waits for another copy's end, and the retries
   * - top
     - ``rsp_fwd.sv``
     - per-port frame context, frames in flight, event counts
   * - checker
     - ``rsp_fwd_chk.sv``
     - bound assertions

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``hdr_i[7]``
     - sink
     - header records
   * - ``end_i[7]``
     - sink
     - end records
   * - ``dup_o``
     - client
     - duplicate table requests and their in-order responses
   * - ``enq_o``
     - fwd
     - credits in, reservations, returns and enqueues out
   * - ``copy_o``
     - fwd
     - copies added by a decision, ``done`` with the last decision of a frame
   * - ``hold_o``
     - fwd
     - two-step Syncs handed to the step converter, and their releases
   * - ``cfg``
     - user
     - both configuration sets of every port and the active index
   * - ``proxy``
     - fwd
     - register access to the proxy node table (``rsp_proxy_if``)
   * - ``inflight[p][s]``
     - out
     - a frame of port ``p`` that started under set ``s`` has had its header record taken and its end-time decision is not complete
   * - ``evt[p]``
     - out
     - one-cycle count events of port ``p``

Records
-------

A port's end record is taken only after its header record, even when the classifier offers both in one cycle or offers the next header early. Between the two the port keeps a frame context: the frame kind, the duplicate key, its domain, the priority, the host flags and whether a header-time request was made.

The configuration of a frame is ``cfg.set[p][cfg_set]`` of its ingress port, read at both records. It stays stable because the register block keeps a port's previous set until ``inflight`` for it falls. Egress ports are checked against their active set at the time of the decision (enable, network identifier and LAN of an inserted tag or trailer).

A GMII port's end record, and a Sync release of the port, is taken only after the port's previous end-time decision is done (``end_hold``). The decision is done when the sequencer closes it, or when the rules find that the record makes none (a frame that was not admitted, or a Sync handed to the step converter). In ``ends_together`` the last copy of an end-time decision was queued at most 17 cycles after its end record, far less than the 269 cycles of the shortest frame, so the rule only delays a port whose previous decision waits for another copy. Host frames never wait and their ends are not held.

The arbiter serves the lowest-numbered port with a record. Copies of one frame reaching A and B in the same cycle therefore meet the table in a fixed order, A first. Ports see at most a few cycles of backpressure, because the offered load is far below one record per cycle.

Rules
-----

The frame kind is fixed at the header record from the ingress role and the mode of the frame's set. Ring ports of QuadBox pairs take the kinds of HSR node mode and add the other ring's ports as destinations (table below). Interlinks drop every frame unless their set is in a RedBox mode.

.. list-table:: HSR node, ring port A or B
   :header-rows: 1

   * - Frame
     - Header record
     - Good end record
   * - tagged, source is the node address
     - nothing
     - nothing, counts ``own_rx``
   * - tagged
     - cut-through to the other ring port when the set allows cut-through and the other port is enabled (``DUP_HDR``)
     - ``DUP_END``, confirming the header grants and setting the arrival port, candidates are the deferred ports and the host
   * - untagged
     - nothing
     - host only, no table request

The other ring port is a candidate unless the destination is the node address or the frame is a PTP message other than Sync or Announce. The host is a candidate for the node address or a group address (bit 0 of the first destination byte), for PTP frames only when ``ptp_to_host`` is set, and for supervision frames from a GMII port only when the port's bit of ``cfg.sup_to_host`` is set. This holds in every mode. Sync and Announce never set their arrival port (``arrival_set = 0``). An errored end (``err`` or an HSR LSDU size mismatch) sends ``DUP_UNDO`` for the header grants, if there were any, and nothing else.

A two-step Sync is never cut through, so it has no header-time job. Its good end record is handed to the step converter (see Held Syncs below).

A tagged frame that was not cut through (cut-through off in its set, or the other port disabled at its header) has all its candidates decided at the end record.

.. list-table:: QuadBox, ring port of either pair
   :header-rows: 1

   * - Frame
     - Header record
     - Good end record
   * - tagged, source is the node address
     - nothing
     - nothing, counts ``own_rx``
   * - tagged
     - ``DUP_HDR`` that marks the ingress port (``arrival_set``), with the other ring port and the ports of the other ring (``cross``) as candidates when the set allows cut-through and one of them is a destination
     - ``DUP_END`` as in HSR node mode, with the ports of the other ring added to the deferred candidates when the frame was not cut through, and the arrival port set for Sync and Announce too
   * - untagged
     - nothing
     - host only, no table request

Every tagged QuadBox frame with ring destinations (``ring_fwd``) makes a header request, also without cut-through or credit, so that its ingress port is marked provisional from the header (``use_hdr``). ``hdr_cut`` records whether the request also cut the frame through, and only then are the ring candidates left out of the end. The table reports the mark as a grant of the ingress port. The sequencer writes it back with the header grants but never queues it, because the ingress port is never reserved. The end's ``confirm`` and the UNDO's therefore carry the ingress port as well. A two-step Sync makes no header request and marks its ingress port at the end of its release.

A port of the other ring is in ``cross`` while its active set is enabled and in QuadBox mode, and only for a frame whose own set is in QuadBox mode. ``ring_fwd`` gates it like the other ring port, so a unicast for the node address and PTP messages other than Sync and Announce stay in their ring. Copies into the other ring are ``FMT_ASIS`` like those into the same ring, so the tag leaves as it came in. Both ports of the other ring count towards ``unique_rx`` and ``dup_rx``, together with the host. The domain of a QuadBox frame is 0 and its epoch is that of its set, which the register block keeps equal to the epoch of domain 0.

.. list-table:: PRP node, LAN port A or B
   :header-rows: 1

   * - Frame
     - Good end record
   * - valid trailer, not PTP
     - host once, through ``DUP_END`` keyed by the trailer's sequence number, trailer stripped
   * - no valid trailer, or PTP
     - host, no table request, trailer stripped if present

A valid trailer whose LAN identifier differs from the port's LAN counts ``wrong_lan`` and is still delivered.

.. list-table:: HSR-SAN and HSR-PRP RedBox, ring port A or B
   :header-rows: 1

   * - Frame
     - Header record
     - Good end record
   * - tagged, source is the node address or a proxy node
     - nothing
     - nothing, counts ``own_rx``
   * - tagged
     - as in HSR node mode
     - as in HSR node mode, with the interlink added to the candidates when ``link_fwd`` is set and the interlink is enabled
   * - untagged
     - nothing
     - host only, no table request

In RedBox modes the other ring port is not a candidate for a unicast to a proxy node either. ``link_fwd`` is set for every tagged frame that is not for the node address and is not a PTP message other than Sync or Announce, except in HSR-PRP mode when the tag's network identifier equals ``net_id`` of the interlink's active set. The interlink copy is ``FMT_TAG_DEL`` in HSR-SAN mode, and ``FMT_TAG2RCT`` with the tag's sequence number in HSR-PRP mode (``FMT_TAG_DEL`` for PTP). Both the host and the interlink count towards ``unique_rx`` and ``dup_rx``.

.. list-table:: HSR-SAN and HSR-PRP RedBox, interlink (``FR_LINK``)
   :header-rows: 1

   * - Frame
     - Good end record
   * - for the node address alone
     - host, no table request, no sequence number
   * - other
     - ``DUP_END`` with the interlink as arrival port, candidates A, B and the host, ``QC_LOCAL``

The ring copies are ``FMT_TAG_ADD``, or ``FMT_RCT2TAG`` when the frame holds a valid trailer in HSR-PRP mode, and the host copy drops that trailer (``FMT_RCT_DEL``). The key's sequence number is the trailer's for a non-PTP frame with a valid trailer in HSR-PRP mode, and the node's next number otherwise (``node_seq``). In HSR-PRP mode both ring tags carry ``{net_id, lan}`` of the interlink's set (``path_fixed``). An HSR-tagged frame on an interlink is dropped and counts ``link_tagged`` when it ends good. Every ring port and the host count towards ``unique_rx`` and ``dup_rx``.

A good interlink frame from a unicast source learns its source for the interlink's pair when the frame's set and the interlink's active set are in a RedBox mode.

.. list-table:: Host port
   :header-rows: 1

   * - ``host_dest``
     - Good end record
   * - 0 or 1, pair in HSR mode
     - both ring ports of the pair with ``FMT_TAG_ADD``, registered with ``DUP_REG``
   * - 0 or 1, pair in PRP mode
     - both LAN ports with ``FMT_RCT_ADD``, registered with ``DUP_REG``; a PTP frame goes out unchanged and unregistered
   * - 0 or 1, pair in a RedBox mode
     - as in HSR mode, plus the interlink with ``FMT_ASIS`` (HSR-SAN, or PTP) or ``FMT_RCT_ADD`` (HSR-PRP)
   * - 0 or 1, pair in QuadBox mode
     - as in HSR mode, plus the ports of the other ring that are enabled and in QuadBox mode (``host_cross``), all in one ``DUP_REG``
   * - 8 to 13
     - port ``host_dest - 8`` unchanged, if that port is enabled
   * - 8 to 13, generator frame
     - port ``host_dest - 8`` in class ``QC_LINKLOCAL``, no table request; with ``FMT_TAG_ADD`` and the node's next sequence number when the port is a ring port whose active mode is not PRP; ``ptp_event`` set for Pdelay_Req, Pdelay_Resp and Sync (one- or two-step)
   * - any other
     - nothing, counts ``err_rx``

The mode of a host frame's pair, its domain and its epoch are read from the active set of port 0 (pair 0) or port 2 (pair 1) at the end record. A QuadBox pair registers in domain 0, and port 2 of a QuadBox carries the epoch of domain 0. A host frame for a QuadBox pair goes into both rings with one sequence number, so that a break in either ring loses it for no node. A generator frame for a pair goes to the pair's own two ring ports only, never to its interlink or into the other ring (no ``host_cross``), and one for a single port keeps to that port. A generator frame is a port 6 frame with ``hdr_rec_t.gen`` set. Peer delay frames are link-local, so they never enter the duplicate table: a generated one is queued without a request, and a received tagged Pdelay_Req, Pdelay_Resp or Pdelay_Resp_Follow_Up makes no end-time request either (it may still go to the host when ``ptp_to_host`` is set).

Table requests
--------------

.. list-table::
   :header-rows: 1

   * - Kind
     - Sent for
     - Key
     - ``cand``
     - ``confirm``
   * - ``DUP_HDR``
     - cut-through ring frame, when a candidate has credit, and every tagged QuadBox frame with ring destinations (arrival set)
     - source, HSR sequence number, PTP flag, HSR path (PTP only)
     - credited cut-through ports (the other ring port, and in a QuadBox the ports of the other ring)
     - none
   * - ``DUP_END``
     - good tagged ring frame, good PRP frame with a trailer for the host, good RedBox interlink frame for the ring
     - as above, or source and trailer sequence number, or source, node or trailer sequence number, PTP flag and path 0 (interlink)
     - credited deferred ports, host and interlink, or A, B and host (interlink)
     - header grants
   * - ``DUP_UNDO``
     - errored tagged ring frame with header grants
     - as above
     - none
     - header grants
   * - ``DUP_REG``
     - redundant host frame, when a port has credit
     - source, node sequence number, PTP flag, path 0
     - credited ports of the pair
     - none

The domain is the pair, or 0 for a QuadBox. The epoch is that of the frame's set, and for host frames that of the pair's active set.

The node has one 16-bit sequence counter for both pairs. A redundant host frame, or an interlink frame without a number of its own, takes its value and advances it when at least one of its ports had credit. Every copy carries the same number.

Held Syncs
----------

A frame is a held Sync when its header record shows a PTP Sync with the twoStep flag, it came in on a GMII port, and its kind is a tagged ring frame (``FR_RING_TAG``) or it came in on an interlink whose rules forward it. At such a frame's end record the rules make no decision when the frame is admitted, good, and at least 44 bytes long from the PTP header on (the length the classifier needs for a Sync record, with the header at byte 14, plus 4 for a VLAN tag and 6 for an HSR tag). They hand the end record and the port's frame context to the step converter on ``hold_o.hold`` instead, and the record waits until the converter takes it. Any other end record of such a frame (errored, or too short for a PTP record) is decided as before.

The converter answers every hand-over with exactly one release on ``hold_o.rel``, carrying the end record and the frame context back. A release enters the record arbiter after the seven ports and is decided as an end record with the returned context instead of the port's own:

- With ``convert = 1`` the decision is the ordinary end-time decision of the frame, table request included, with ``ptp_event`` and ``ptp_convert`` on the copies to GMII ports. The configuration set is that of the frame, which the register block keeps because the frame is still in flight.
- With ``convert = 0`` (timeout or no free hold) the decision has no candidates and no table request. It reports ``done`` with no copies, so the buffer frees the frame.

A release counts no ingress event of its own besides ``unique_rx`` and ``dup_rx`` of its host copy, because the end record was counted when it was handed over.

Egress actions
--------------

.. list-table::
   :header-rows: 1

   * - Copy
     - Class
     - Format
     - ``len``
   * - cut-through, ring to ring
     - ``QC_RING``
     - ``FMT_ASIS``, ``cut_through = 1``
     - 0
   * - store-and-forward, ring to ring
     - ``QC_RING``
     - ``FMT_ASIS``
     - end record length
   * - ring or LAN to host
     - ``QC_RING``
     - ``FMT_TAG_DEL`` (tagged), ``FMT_RCT_DEL`` (trailer), else ``FMT_ASIS``
     - end record length
   * - host to pair
     - ``QC_LOCAL``
     - ``FMT_TAG_ADD`` or ``FMT_RCT_ADD``
     - end record length
   * - host to one port
     - ``QC_LOCAL``
     - ``FMT_ASIS``
     - end record length
   * - ring to interlink
     - ``QC_RING``
     - ``FMT_TAG_DEL`` or ``FMT_TAG2RCT``
     - end record length
   * - interlink to ring or host
     - ``QC_LOCAL``
     - ``FMT_TAG_ADD`` or ``FMT_RCT2TAG`` to the ring, ``FMT_ASIS`` or ``FMT_RCT_DEL`` to the host
     - end record length

A job carries three formats: ``fmt_gmii`` for ring ports, ``fmt_link`` for interlinks and ``fmt_host``. Priority is the VLAN PCP, or the ingress port's default priority for untagged frames. ``ptp_event`` is set on GMII copies of a one-step Sync, of a generator Sync (one- or two-step) and of a converted Sync, and ``ptp_convert`` on GMII copies of a converted Sync. An inserted tag's path is the egress port's network identifier and its ring side (0 on A), unless ``path_fixed`` gives the path of an HSR-PRP interlink. An appended trailer's LAN is the egress port's ``lan``. ``seq`` is the node's number when ``node_seq`` is set, and otherwise the number of the frame's tag or trailer.

A cut-through copy takes ``seq`` from its own header record, although ``FMT_ASIS`` never uses it. The header-time job used to keep ``seq`` from the port's frame context, which still held the previous frame's number and, for the first frame of a port after reset, was never written. The unknown number travelled with the action through the queue to the reader, and when such a copy waited at a busy tagger, the hold check at the tagger's input could not compare the action with itself and fired on every cycle of the wait (top-level test ``xg_sync_burst``, port 0). The word and the action were held correctly throughout. The copy now carries a defined value, so the check sees a stable action.

Credits, grants and copies
--------------------------

The issue stage masks a decision's candidates with ``enq_o.credit`` of its class and reserves the rest in one cycle. A port without credit counts ``drop_credit`` at the ingress port. Because a frame can lose two destinations at once and a counter takes one event per cycle, refusals are owed per port and paid out one per cycle.

The request is held with its reservation fixed until the table takes it, so the request never changes under ``req_valid``. The table takes at most one request every two cycles. Decisions that need no request go through the same FIFO, which keeps every decision in record order.

When a decision reaches the head of the context FIFO with its response, the sequencer enqueues the granted ports (the response's grant within the reserved ports, or all reserved ports without a request) lowest port first, one per cycle. Refused ports are returned with ``unrsv`` in the next cycle. A reservation and a return never share a cycle, so the issue stage waits one cycle when they would. After the last enqueue ``copy_o`` reports the count (``add``), with ``done`` for the end-time decision. A header-time decision that queued nothing reports nothing. A frame that was not admitted gets no decision and no ``copy_o``, and every admitted frame gets exactly one ``done``.

An end-time response can defer candidates that another copy of the frame still holds provisional. The sequencer queues the granted ports and returns the refused ones, but keeps the deferred ports reserved and parks the decision in a free slot instead of closing it, so ``done`` and the fall of ``inflight`` wait. Every later end-time response of a record (END, UNDO or REG) wakes all parked decisions. A woken decision goes back to the issue stage ahead of the next record's job as ``DUP_END`` with only its deferred ports as candidates, no ``confirm`` and no arrival port, and with its reservation already held. Its response is applied like any other: granted ports are queued, ports that are firm by now are returned, and ports still provisional park the decision again. Because responses come in request order, a response that wakes a decision was made after the request it waited for, so the retry sees that request's effect. A decision parks in the slot of its ingress port, which is always free because the port's next end record waits for it (section Records). No waiting port is ever returned for lack of a slot.

Parking happens in a QuadBox, where the ports of the other ring are candidates of the copies from both ports of a ring and the ingress port is marked at the header, and in a RedBox when an interlink frame meets a ring copy of the same key. A decision parks only when a port it wants is provisional for a copy whose header request came before the decision's own end request and whose end is not decided yet. Copies of one frame have the same length, so in normal traffic the holding copy ends within a few tens of nanoseconds and the port's next end is not held at all.

Holding a port's next end cannot deadlock. Suppose ports wait in a ring, each port's next end held behind its parked decision, which waits for the held frame of the next port. A parked decision of port p waits for frame Y of port q only when Y's header request came before p's end request, and Y's end is held behind q's parked decision, whose end request came before Y's header. So q's parked end request came before p's, and around the ring every parked end request would come before itself. Therefore some held frame's port is not waiting, its end is taken, and its response wakes the decisions parked before it.

A parked decision never needs a later frame to go on. The copy that holds its port had its header decided and its end not yet, and that copy's own end-time response (END, or UNDO when it ends errored) is one of the responses that wake. Every parked decision is therefore asked again after the end of the copy it waits for has been decided, whatever else the switch receives. A woken decision waits only for the issue stage, behind at most the job already there and the other woken decisions, each held until the table takes its request and a request context is free. The checker allows 64 cycles from the wake to the retry being taken, and the unit tests measured at most 6.

A parked decision is counted when it is finally decided. At its first response it counts ``unique_rx`` only when a counted port was already granted. Otherwise it keeps the counted ports in its slot (``count``) and its last retry counts ``unique_rx`` or ``dup_rx``. A decision that finds no slot counts at once.

The grants and defers of a header-time request are written back per port when the sequencer takes its response. The issue stage also keeps the header-time reservation of each port. The end-time job of a cut-through frame takes from them whether a counted port was granted (``hdr_unique``) or had credit (``hdr_credit``) at the header, because in a QuadBox the copies into the other ring are granted there. An end-time job of the same frame waits in the issue stage until then. This only happens when the end record follows its header within the table latency, which a GMII frame long enough to be cut through never does.

Events
------

.. list-table::
   :header-rows: 1

   * - Event
     - Counted for the ingress port when
   * - ``unique_rx``
     - a copy was queued for a counted port (the host, the interlink from a RedBox ring port, the ports of the other ring from a QuadBox ring port, every port from an interlink), at the header or the end
   * - ``dup_rx``
     - a counted port had credit at the header or the end, the table was asked, and no counted port was granted
   * - ``wrong_lan``
     - a PRP trailer names the other LAN
   * - ``err_rx``
     - an admitted frame ended errored, or a host frame had an unknown ``host_dest``
   * - ``own_rx``
     - a good tagged ring frame came from the node address
   * - ``drop_credit``
     - a candidate port had no credit (one event per port)
   * - ``sup_rx``
     - an admitted supervision frame from a GMII port ended good, whatever its kind (own, duplicate or forwarded)
   * - ``link_tagged``
     - an admitted HSR-tagged frame from an interlink ended good while the frame's set is enabled and in a RedBox mode (the frame is dropped)

Timing
------

The figures of this section were measured before the proxy lookup was added, which puts two more cycles between the arbiter and the rule evaluation of every record. Then a decision without a table request reached the enqueue port five cycles after its record was taken, and with the duplicate table of the design the cut-through copy of a ring frame was queued 9 cycles after its header record was taken on an idle switch. In the scratch runs below, whose bursts are heavier than line rate, it took at most 29 cycles. Synthesis of the unit alone at the ASAP7 slow corner gives about 10,300 cells with 2,956 registers and meets the 2.5 ns clock, with about 1 ns to spare for a speed build. The longest path runs from the record FIFO through the rule evaluation into the issue stage. That synthesis run predates the proxy table, the parking slots and the lookup fields of the request contexts (the last two add about 1,730 registers, 73 bits in each of the 16 contexts and four slots of 139 bits). The parking slots are now six, one per GMII port. The unit has not been synthesized alone again since, nor after the QuadBox rules, which add the other ring's candidates to the rule evaluation, a 7-bit header-time reservation per port to the issue stage and two bits to each request context.

A header-time decision of a QuadBox frame queues up to three cut-through copies, one per cycle, so the last is queued two cycles after the first. ``quadbox_smoke`` measured 504 ns SFD to SFD from port 0 to ports 1 and 2 and 512 ns to port 3 for a 1,486-byte frame on an idle switch, against the 1 µs bound.

Decisions where the specification is silent
-------------------------------------------

- A GMII frame with ``complete = 0`` is dropped at its end record, because its header fields are not meaningful. It can only be a runt, so it also ends errored.
- PTP messages other than Sync and Announce (Delay_Req, Signaling and the rest) are not forwarded on the ring either.
- A ring port refused for credit at header time is not retried at the end record.
- A host frame with ``host_dest`` 8 to 13 goes to the named port whenever that port is enabled, including an interlink.
- The key of a host frame registration carries the frame's PTP flag and path 0.

Known issues
------------

- The latency figures have not been measured again with the proxy lookup. The table in RAM adds up to five cycles to every record (see the proxy node table design note).

Verification
------------

The committed tests of forwarding are the top-level tests and the two unit testbenches below. While building the unit we ran a scratch testbench with behavioural stand-ins for the duplicate table and the queues. It drives random records on all seven ports, including copies of one frame on both ring ports, third copies, errored and non-admitted frames, PTP messages, short gaps between header and end, and a next header offered before the end record is taken. An independent reference of the rules predicts every table request, reservation, return, enqueue, copy count and event count. With fixed credits (all given, or ports without credit) the comparison is exact. With random credits only the allowed egress ports, ``done`` per frame and the event counts that do not depend on credit are checked. The same testbench also ran with the design's duplicate table (``rsp_dupdisc``), and with the duplicate table and queues (``rsp_queue``) together, where no reserved copy was dropped at enqueue. Runs used Verilator and the simulator, with random initial register values in the simulator, and the assertions of ``rsp_fwd_chk`` were on throughout.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - model table and queues, exact, HSR and PRP pairs, some ports without credit
     - 12 seeds pass
   * - model table and queues, random credits
     - 4 seeds pass
   * - model table and queues, one frame every 38 cycles on every port, 20 to 30 cycles from header to end
     - 2 seeds pass, no record waited more than 4 cycles
   * - duplicate table of the design, exact
     - 6 seeds pass, with up to 28 evictions of entries that were no longer needed
   * - duplicate table and queues of the design
     - 6 seeds pass, no copy dropped at enqueue
   * - the simulator, random initial register values, model and design units
     - 5 seeds pass
   * - 19 one-line faults put in the RTL by hand
     - 16 caught at once; the arbiter's record order, the ``drop_credit`` count and the trailer LAN survived until the stimulus was widened, and all 19 are caught now

A directed testbench in ``dv/unit/fwd_park`` drives records into the unit and answers its requests from a script, so that waits can be placed at will. It checks a decision parked by a good end and granted after the other copy's UNDO (``undo_wakes``), one woken by an unrelated end, parked again, and closed with its reservation returned after the other copy's good END (``wait_again``), and every slot taken at once and more (``slots_full``). In ``slots_full`` both pairs are HSR-SAN RedBoxes. Ports 1 to 3 and both interlinks park decisions that wait for frame X of port 0, and X's own end parks waiting for the next frame of port 1. The next ends of ports 1 and 4 are offered and held back for 200 cycles, X's end is still taken, and its response wakes the five, whose retries are granted. The held ends are then taken, the end of port 1 wakes X, every waiting port is queued, and the only returns are the port that the next frame of port 1 was refused. All six slots are taken at once. The bound checker runs in it, and it passes in the simulator and in Verilator (``--binary --timing --assert``).
The RedBox rules were added later and are not in the scratch testbench. They are covered by the top-level test ``redbox_smoke`` on one switch, which plays the ring, the SAN and the PRP LAN from the PHY models and compares every frame that leaves a port with bytes it builds itself from the frame formats of the interface specification. In HSR-SAN mode on pair 0 it sends a SAN unicast, a SAN group frame and a SAN frame for the node on the interlink, a ring unicast to the learned proxy node from both sides, a ring frame from the proxy node and a ring group frame from both sides, and a short host frame. It checks the sequence numbers and paths of the inserted tags, the interlink and host copies, originator removal, ``UNIQUE``, ``DUPLICATE`` and ``OWN``, and the proxy entry and learn counters over APB. A commit back to HSR node mode must then remove the entry, and a frame from the former proxy must cross the ring. In HSR-PRP mode on pair 1 (LAN B, network 3) it checks a trailer's number kept in the tag with path 0x7, the node's number for a frame without a trailer, ``WRONG_LAN``, a ring frame leaving the interlink with a LAN B trailer, a ring frame of network 3 kept off the interlink, and a short host frame padded before its tag and its trailer. Six one-line faults put into a copy of ``rsp_fwd_rules.sv`` (proxy originator, proxy sole destination, the network check, interlink counting, a sequence number taken by a frame for the node, host frames to the interlink) all fail the test.

The QuadBox rules are checked by the unit testbench in ``dv/unit/fwd``, which connects the unit to the duplicate table of the design and drives header and end records on all four ring ports and the host port. The expected destinations of a first copy are computed in the testbench from the table of the interface specification, section Forwarding in QuadBox mode, and the expectations of later copies follow its duplicate-table rules step by step. Every test resets the unit and the table.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``header_seq``
     - two cut-through frames from port 0, the first of them the first frame of the port after reset: every header-time copy carries the frame's own sequence number, neither an unknown value nor the previous frame's
   * - ``candidates``
     - eleven frame kinds (group, unicast, for the node, own, untagged group and unicast, Sync, Announce, Follow_Up, Pdelay_Req, supervision) from each ring port: destinations at the header and at the end, one copy per port, cut-through actions, ``ptp_event`` on Sync copies, the host format, ``unique_rx``, ``own_rx`` and ``sup_rx``
   * - ``other_ring_mode``
     - the other ring in HSR node mode, a disabled port of the other ring, a disabled port of the same ring, and a frame under an HSR node set on port 2
   * - ``store_forward``
     - without cut-through every copy is stored and decided at the end, and copies coming back on ring 1 are discarded and count ``dup_rx``
   * - ``corrupt_first``
     - review case R3: a corrupt first copy from port 0 cut through to ports 2 and 3, and the good copy from port 1 held for ports 0, 2 and 3 at its header and sent to all three at its good end as stored copies
   * - ``copies_meet``
     - copies from both ring 1 ports that overlap (the later one is held for port 0, which the first copy marked, and gets nothing) and that do not
   * - ``return``
     - a frame coming back round ring 2 on both ports, after and before its first copy ended, never cut through to port 0, and a return that ends first waiting for the first copy's ports and sent to them only when the first copy ends errored
   * - ``return_sync``
     - a Sync and an Announce from port 0 or 1 coming back round ring 2 on both ports, before and after the first copy ended, are never sent into ring 1
   * - ``wait``
     - the later copy ends first and parks for ports 0, 2 and 3, then is sent after an errored first copy or dropped after a good one, with its count taken at the last retry
   * - ``held_sync``
     - a two-step Sync from port 3 handed over, released and sent converted to ports 0, 1 and 2
   * - ``host_pair``
     - host frames for each pair go to all four ring ports, each copy tagged with one number of the node and the path of its egress port, and come back as own. With port 3 taken out of the QuadBox, a host frame for pair 0 goes to ports 0, 1 and 2 only
   * - ``credit``
     - a port of the other ring without credit counts ``drop_credit``, and a frame whose counted ports all lack credit counts neither ``unique_rx`` nor ``dup_rx``
   * - ``ends_together``
     - pair 0 as an HSR-SAN RedBox, two tagged group frames of different keys on ports 0 and 1 with their headers in one cycle and their ends 0 to 3 cycles apart in either order, the queue taking an enqueue in every cycle or in every other cycle. Each frame goes to the other ring port by cut-through and to the host and the interlink (``FMT_TAG_DEL``, stored) once, counts ``unique_rx`` once and reports ``done`` once, and its last end-time copy is queued within 32 cycles of its end record with no later record driven
   * - ``link_tagged``
     - pair 0 as an HSR-SAN RedBox: a good tagged frame on port 4 is dropped and counts ``link_tagged`` once, an errored one counts ``err_rx`` only, an untagged one is forwarded, and a tagged frame on port 5 of a node pair counts nothing
   * - ``learn_sets``
     - pair 0 as an HSR-SAN RedBox: an untagged frame from a unicast source on port 4 counts one learn miss, and one whose port 4 commits to an HSR node set between its header and its end is not learned
   * - ``random``
     - 400 keys, each with one to four copies on distinct ring ports, headers and ends in random order, one copy in five errored, ports and the host without credit at random, cut-through on or off, group, unicast, node and Sync frames. A model of the port states in the testbench predicts every copy of every key and the ``unique_rx``, ``dup_rx``, ``err_rx`` and ``drop_credit`` counts after each key. When two waiting decisions of one key want the same port at one wake, either may take it, and such a key is checked for its totals per port only.

All sixteen pass in the simulator with the checkers of forwarding and the table bound (``make test-only ONLY=unit_fwd``), and in Verilator (``--binary --timing --assert``, random initial state, ``make test-unit-verilator ONLY=unit_fwd``). Against the rules before the fix of the header-time ``seq``, ``header_seq`` fails with unknown numbers on the first frame and the first frame's number on the second. In ``random`` 370 keys were checked in full, 30 for their totals, and 82 made a decision wait in the simulator, and 374, 26 and 83 in Verilator, whose random sequence differs. Against the forwarding unit of the tree before the QuadBox rules ten of them fail. In ``ends_together`` the last end-time copy of a frame was queued at most 17 cycles after its end record in both simulators. Faults put into copies of the unit are all caught: an issue stage that holds an end-time job behind another until a later record arrives (``ends_together`` and eight other tests), no header-time grant count (``hdr_unique``, seven tests fail), no header-time credit (``hdr_credit``, six), no deferred count of a parked decision (``wait`` and ``random``), no count kept for the retry (``wait`` and ``random``), and the mode of the wrong port read for port B of the other ring (``other_ring_mode``).

At the top level ``quadbox_smoke`` runs one switch with every GMII port in QuadBox mode and compares every frame that leaves a port with bytes it builds from the frame formats of the interface specification. It sends a 1,486-byte group frame from ring 1 (the other ring 1 port and both ring 2 ports get it with its tag unchanged, each within 1 µs SFD to SFD, the host once) and its second copy (nowhere), a unicast from port 1 and the same frame back round ring 2 (discarded), a ring 2 frame for the node, an untagged group frame, an own frame, a host frame for pair 1 (ring 2 only, tagged with the node's first number), frames on both interlinks (dropped), a one-step Sync from port 0 (correctionField of each of the three copies within 5 ns of the SFD-to-SFD time plus ``LINK_DELAY``, every other byte unchanged), a two-step Sync with its Follow_Up on port 1 (converted copies to ports 0, 2 and 3, the Follow_Up nowhere) and one supervision round of both pairs (each pair's own frame on its own ring only). It also checks ``UNIQUE``, ``DUPLICATE``, ``OWN``, ``ERRORED``, ``DROP_CREDIT``, ``SUP_SENT0`` and ``SUP_SENT1``. The forwarding unit of the tree before the QuadBox rules fails it at the ring 2 copies, and the supervision generator before QuadBox supervision fails its supervision round.

The checker asserts that no copy goes to its ingress port, no ring copy is queued for a frame received from the node address, every granted port is queued exactly once and no other, no port gets two copies of a frame, reservations are only made with credit and balance to zero when idle, every enqueued copy is counted before ``done``, ``done`` comes once per admitted frame, responses return in tag order, and requests and enqueues hold while they wait. For parked decisions it asserts that none is left waiting unwoken while every end taken is parked and no frame is between its header and its end (``a_park_not_orphaned``), since then no copy is left whose end could wake it, and that a woken decision is retried within 64 cycles (``a_retry_bound``). A frame whose end is held behind an unwoken parked decision counts as unable to wake anything, so ``a_park_not_orphaned`` also fires on a deadlock of the end hold. A decision parks only in the free slot of its own port (``a_park_slot_free``), so no waiting port is lost, and a held end record is taken within 16 cycles after its port's decision is done (``a_held_end_taken``). Both fire in the unit testbenches of forwarding when a copy of the unit takes no wake from an UNDO, or retries a woken decision only in a cycle with a further wake.
