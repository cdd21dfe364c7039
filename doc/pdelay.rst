Peer delay
==========

``rsp_pdelay`` runs the IEEE 1588 peer delay mechanism on every GMII port. It sends a Pdelay_Req on each enabled port once per interval, answers every Pdelay_Req it receives with a one-step Pdelay_Resp, and turns the answers to its own requests into a filtered link delay per port, which the transparent clock adds to Syncs from that port. Frames leave through generator stream 0 of the host adapter, and the rewriter of the egress port completes them on the way to the wire.

The unit is one instance for the six GMII ports. It keeps a small state per port and shares one frame builder and one arithmetic pipeline between the ports, because the load is a few frames per port and second.

.. list-table::
   :header-rows: 1

   * - File
     - Work
   * - ``rsp_pdelay.sv``
     - interval timer, record intake, exchange state per port, counters, link delay and valid flags
   * - ``rsp_pdelay_calc.sv``
     - shared pipeline that computes a link delay sample and filters it
   * - ``rsp_pdelay_gen.sv``
     - frame builder, one Pdelay_Req or Pdelay_Resp at a time on the generator stream
   * - ``rsp_pdelay_pkg.sv``
     - internal types
   * - ``rsp_pdelay_chk.sv``
     - bound assertions

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``ptp_i[7]``
     - ``rsp_ptp_if.mon``
     - PTP records of every classifier; a record counts as taken in a cycle with ``valid`` and ``ready`` both high
   * - ``ptp_ready[7]``
     - out
     - this unit's part of each record interface's ``ready``, always high
   * - ``req_ts_i[6]``
     - ``rsp_ts_if.snk``
     - from the rewriter of each GMII port, one cycle per own Pdelay_Req with its transmit SFD time (t1)
   * - ``gen_o``
     - ``rsp_stream_if.src``
     - generated frames, without a metadata word, to generator stream 0 of the host adapter
   * - ``gen_dest``
     - out
     - destination of the frame on ``gen_o`` (8 + port), stable during the frame
   * - ``gen_ts_o``
     - ``rsp_ts_if.src``
     - receive time to put in metadata word 0 of the frame on ``gen_o``, ``valid`` for a Pdelay_Resp
   * - ``active[6]``
     - in
     - active configuration set of each GMII port (``enable``, ``node_addr``)
   * - ``clock_id``
     - in
     - the node's clock identity, registered in the top
   * - ``pcfg``
     - in
     - ``pdelay_cfg_t`` from the register block
   * - ``rx_in_reset``
     - in
     - receive domain of each GMII port in reset
   * - ``psts``
     - out
     - ``pdelay_sts_t`` to the register block: link delay, valid flags, last sample, counters

The records are broadcast to every PTP unit, so the top ANDs the ``ready`` of all units into each record interface.

Exchanges
---------

A timer counts microseconds as 400 core cycles and gives a tick every ``PD_INTERVAL`` microseconds (a value of 0 acts as 1). At every tick each port with ``PD_CTRL.ENABLE`` set closes its exchange, and starts a new one when its active set is enabled. Starting an exchange advances the port's sequenceId, keeps the node's clock identity (``clock_id``) for the exchange, and asks the frame builder for a Pdelay_Req. Clearing ``ENABLE`` sends the port to idle at once, without counting the exchange, and makes its link delay invalid.

.. list-table:: Exchange state of a port
   :header-rows: 1

   * - State
     - Meaning
     - Left by
   * - idle
     - no request outstanding
     - tick with the port enabled (to waiting)
   * - waiting
     - request asked for, no matching response yet
     - one-step response (to ready), two-step response (to follow-up), receive reset (to lost), tick (missed)
   * - follow-up
     - two-step response seen, waiting for its Pdelay_Resp_Follow_Up
     - matching follow-up (to ready), receive reset (to lost), tick (missed)
   * - ready
     - response complete, waits for t1 and a pipeline slot
     - issue (to done), receive reset (to lost), tick (missed)
   * - done
     - sample handed to the pipeline
     - receive reset (to lost), tick
   * - lost
     - the receive domain was reset during the exchange
     - tick (missed)

A response matches when it arrives on the same port, its sequenceId is the port's current one, and its requestingPortIdentity is the identity kept for the exchange (that clock identity with portNumber port + 1). Other responses are ignored. Only the first matching response of an exchange is used, and the unit keeps its sourcePortIdentity. A Pdelay_Resp_Follow_Up completes the exchange only when it matches in the same way and carries that sourcePortIdentity. The transmit time t1 of the request comes from the rewriter at any time before the tick. An exchange without it stays in ready and is missed at the tick.

The identity is kept per exchange rather than read from ``clock_id``, so that a new clock identity that becomes active during an exchange never costs that exchange. The request itself is built with the kept identity, and a Pdelay_Resp with ``clock_id`` when its frame starts.

A matching Pdelay_Resp after the first one of the same exchange, from any responder and in any state, marks the exchange as answered twice and counts ``PD_MULTI_RESP`` once. Such an exchange gives no sample. A good sample therefore waits in a per-port result register for the tick that ends its exchange, and only then enters the filter with ``PD_SAMPLE`` and the valid flag. A sample whose pipeline result comes back after that tick (it was issued within the pipeline depth of the tick) is committed when it arrives, unless the exchange was marked. The filter does not move between the issue of a sample and its commit, because a port commits at most one sample per exchange, so the filtered value that the pipeline read is still current.

An exchange closed at a tick in any state but idle and done counts ``PD_RESP_MISSED``, and so does a done exchange that was answered twice. A sample that fails its range checks in the pipeline counts as missed when it comes back. An exchange counts at most one miss: one whose refused sample has been counted is not counted again at the tick, whatever follows the refusal. The pipeline result of a lost exchange is dropped whenever it comes back, so a receive reset after the response costs the exchange its sample and counts one miss. Every missed exchange adds one to the port's missed-in-a-row count, and a committed sample clears it. When the count reaches ``PD_LOST_LIMIT`` (0 acts as 1), the port's link delay becomes invalid. At most one miss falls in a cycle, because the pipeline results of a port come back within 8 cycles of their issue and ticks are at least 400 cycles apart.

Because every exchange ends at the next tick, a receive reset, a dropped frame or a lost event can cost at most the exchanges they touch, and the unit never waits for anything that may not come.

Responder
~~~~~~~~~

A Pdelay_Req received on a port with ``ENABLE`` set and its active set enabled is kept as the port's pending answer: its sequenceId, sourcePortIdentity, domainNumber, correctionField and receive time (t2, low 48 bits of the residence counter). A newer request replaces a pending answer that the builder has not started. The answer is a one-step Pdelay_Resp whose correctionField is the request's and whose metadata word 0 receive time is t2. The rewriter adds the residence from t2 to the response's transmit SFD, which is the turnaround. A Pdelay_Req is answered whether or not this port's own exchanges succeed.

Arithmetic
----------

The pipeline takes one sample per cycle, lower port first when several are ready, and has no backpressure. Every add is at most 33 bits wide, with carries and borrows registered between the halves of wider values. Residence times are taken modulo 2^48, so a wrap of the counter between t1 and t4 is harmless.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - low halves of t4 - t1, of the correction sum (response plus follow-up) and of the seconds difference t3 - t2, high halves without their carries, nanoseconds difference t3 - t2 (32 bits)
   * - 2
     - high halves with their borrows and carries; seconds difference compared with 0 and 1; nanoseconds difference plus 10^9
   * - 3
     - turnaround, low half: correction sum plus the nanoseconds difference (with 10^9 added for a one-second step) shifted up by 16 bits, two-step only; high half without the carry
   * - 4
     - turnaround, high half with the carry
   * - 5
     - turnaround checked to fit in 48 bits signed; (t4 - t1) - turnaround, low half and high half without the borrow
   * - 6
     - high half with the borrow
   * - 7
     - the difference must fit in 33 bits signed; the sample is the difference shifted right by one; sample minus the port's filtered value
   * - 8
     - filtered value plus that difference shifted right by ``PD_FILTER.SHIFT`` (arithmetic), or the sample when the port is not valid; kept in the port's result register until the tick that ends the exchange

For a one-step response the turnaround is the response's correctionField, because our request goes out with a correctionField of zero. For a two-step response it is responseOriginTimestamp minus requestReceiptTimestamp plus both correctionFields. The first good sample after reset, after ``ENABLE`` was cleared or after the link delay became invalid seeds the filter, so the filtered value starts at that sample.

A two-step turnaround of one second or more, a turnaround that does not fit in 48 bits signed and a sample outside ±32,768 ns are refused, counted missed and leave the filter alone.

Frame builder
-------------

The builder takes pending responses ahead of pending requests, lower port first, and sends one frame of 68 bytes (9 words) at a time on ``gen_o``. The frame layout is given in the interface specification (section Peer delay). The source address comes from the port's active set when the frame starts. The clockIdentity of a Pdelay_Req is the one kept for its exchange, and that of a Pdelay_Resp is ``clock_id`` when the frame starts. The portNumber is the port plus one. ``gen_dest`` is 8 plus the port, so the frame goes to that port alone. ``gen_ts_o.valid`` is high with a Pdelay_Resp and carries t2 in ``ts.res[47:0]``, with the upper bits and the PTP time zero.

Path through the switch
-----------------------

- The host adapter takes the frame ahead of host frames, marks it as a generator frame and gives it the timestamp from ``gen_ts_o`` when that is valid, else the time its first word was taken.
- The classifier of port 6 sets bit 0 of ``meta0_t.rsvd`` and ``hdr_rec_t.gen``. The buffer lets the frame wait for a cell and use the generator reserve.
- Forwarding sends a generator frame with ``host_dest`` 8 to 13 to that port alone, in class ``QC_LINKLOCAL``, without a table request, with ``ptp_event`` set for Pdelay_Req and Pdelay_Resp. On a ring port whose pair is in an HSR mode it inserts an HSR tag with the node's next sequence number, elsewhere the frame leaves as built.
- The rewriter adds the turnaround to a Pdelay_Resp. A Pdelay_Req with ``ptp_event`` is held like a Sync until its egress event, sent unchanged, and its transmit time is reported on ``req_ts_o``.

Registers
---------

``PD_CTRL``, ``PD_INTERVAL``, ``PD_FILTER`` and ``PD_LOST_LIMIT`` are kept in the register block and reach the unit as ``pdelay_cfg_t``. The link delays, flags and counters are kept in this unit and read through ``pdelay_sts_t``. The counters are the shared event counter, whose carry into the upper 16 bits is taken a cycle late. The register block also chooses the link delay that each rewriter adds: ``LINK_DELAY`` when the port's ``PD_CTRL.OVERRIDE`` bit is set or its measured link delay is invalid, else the measured value. The choice is registered, so it takes effect one cycle after a change.

Checks
------

``rsp_pdelay_chk`` is bound to the unit. It checks the stream handshake on ``gen_o`` (words held while not taken, ``sof`` on the first and ``eof`` on the ninth word of every frame, no metadata word and no error), that ``gen_dest`` names a GMII port and stays stable with ``gen_ts_o`` during a frame, that ``ptp_ready`` is always high, that at most one port enters the pipeline per cycle and none twice within its depth, that a port's valid flag rises only with a committed sample, that a sample is never committed in the cycle its port's pipeline result comes back refused, and that an exchange counts at most one miss: a port counts at most one from one tick to the next (the closing tick included) for the exchange in progress, and the late result of the exchange closed at the last tick counts only if nothing was counted for that exchange.

Verification
------------

The unit testbench (``dv/unit/pdelay``) plays the six classifiers, the rewriters and the host adapter. A peer model on each port answers the requests it takes from ``gen_o``, as a one-step or two-step responder with random turnaround, correctionFields, late, wrong or missing answers and receive resets. Its reference computes every sample, the filter and the valid flag from this note in 64-bit integer arithmetic, and compares the link delay, the flags and every counter after each interval. It also compares every generated frame byte for byte with the IEEE 1588 layout written in the testbench, with random backpressure on ``gen_o`` and on the records (the other PTP units' part of ``ready``).

The run starts with peer delay off for three intervals, then runs 90 intervals of 20 µs on all six ports: a third with 30 % faulty exchanges, a third with 70 %, and a third with port 3 taken out of service for five intervals and ``ENABLE`` cleared for a few cycles in 15 % of the exchanges. ``PD_FILTER.SHIFT`` and ``PD_LOST_LIMIT`` (0 to 4) change at random at interval starts. Peer requests arrive on every port throughout, and records of other ports and types are mixed in. Each exchange draws one of 18 peer behaviours: one-step, two-step (with seconds steps and borrows across the 32-bit halves), transmit time after the response, samples at both ends of the range, a new clock identity during the exchange (the same value on every port), a follow-up from another responder ahead of the right one (which is sometimes missing), and the faults a second Pdelay_Resp from another responder, no response, wrong sequenceId, wrong requestingPortIdentity, late response, missing or wrong follow-up, no transmit time, receive reset before the response, receive reset after the complete response (1 to 10 cycles or up to 2,000 cycles after its last record), sample out of range, two-step seconds of 2 or more or negative, and turnaround beyond 48 bits.

The run ends with 30 directed exchanges on port 2 alone with ``PD_LOST_LIMIT`` 2, each case between good exchanges. The transmit time sets the cycle in which the sample is issued, so that a refused sample, a receive reset (before, in the same cycle as or after the refused result, from the tick cycle on, or in the next exchange), a second Pdelay_Resp, an ``ENABLE`` toggle, the tick and a result that comes back after the tick meet in a chosen order. The port is compared 50 cycles after each tick, once a late result is back.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - simulator (``make test-only ONLY=unit_pdelay``)
     - 556,045 checks passed, no assertion failed; 608 requests, 12,819 answers, 300 good samples, 66 invalidations, 23 identity changes during an exchange
   * - Verilator (``make test-unit-verilator ONLY=unit_pdelay``)
     - 559,086 checks passed, no assertion failed; 608 requests, 12,893 answers, 301 good samples, 71 invalidations, 27 identity changes during an exchange

The two simulators draw different random values from the same seed, so their figures differ.

Eight hand mutants, each applied to a copy of the unit, were caught by an earlier version of the testbench: the carry of the correction sum dropped (949 failed checks), the one-second step not recognised (669), the lost limit compared with ``>`` (191), the filter shifted logically (288), a wrong controlField (13,507), the receive reset ignored (987), the 48-bit turnaround check removed (557), and t2 off by one in the answer (12,930). Three more were applied to a copy of the current unit and caught by the current testbench: responses matched against the node's current identity instead of the exchange's (1,581 failed checks, and 1,942 with the single node identity of this tree), the follow-up's sourcePortIdentity not compared (388), and second responders not detected (1,160).
