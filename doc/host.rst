Host stream port
================

``rsp_host`` connects the two AXI4-Stream directions of the host to the core and merges the internal generator frames with host frames. Host frames are store-and-forward: a frame is held in a packet store until its last beat has been checked, and only good frames leave for the host classifier.

Receive path
------------

``rsp_host_rx`` writes every beat into a packet store of 512 words (``rsp_ram_1r1w``, 68 bits a word: data, end flag, byte count and error). A write pointer advances with every word and a commit pointer marks the end of the last good frame. At the last beat the frame is either committed or dropped by moving the write pointer back to the commit pointer, so a discarded frame costs nothing downstream. A descriptor (TDEST and the time of the first beat) is pushed for each committed frame. The read side prefetches into a four-entry output FIFO, so frames leave at one word per cycle.

A frame is checked as it arrives:

- ``TUSER`` on the last beat, or a last beat without any ``TKEEP`` bit, discards the frame (``rx_evt.gmii_err``).
- Fewer than 14 bytes discards it as a runt, more than 1,518 bytes as oversize. Words past 1,518 bytes are not written.
- An unknown TDEST (not 0, 1 or 8 to 13) does not discard the frame here. It leaves with ``err`` set on its last word, so that forwarding drops it and counts it in ``ERRORED`` of port 6.

Every frame is counted once, in this order. A good frame with a known TDEST counts ``rx_evt.good``.

Flow control
------------

``s_axis_tready`` is high during a frame and, between frames, only when a start is allowed. A start needs all of these in the previous cycle:

- ``init_done`` and ``host_room`` are high,
- the store has more than 191 free words (a maximum-size frame is 190 words),
- the descriptor FIFO has at least two free entries.

A started frame therefore always fits, and the host is never stalled inside a frame. ``rst_n`` low clears the start flag, so ``s_axis_tready`` is low in reset and in the first cycle after it.

``host_room`` acts one cycle late on ``s_axis_tready``, and the store may already hold frames that the buffer has not seen. We therefore also check it at the mux: a host frame is started towards the buffer only in a cycle where ``host_room`` is high. The buffer must count a frame that starts in such a cycle before it lowers ``host_room`` for the next one.

Local frame mux
---------------

``rsp_host_mux`` chooses a source at every frame boundary of its output. A generator with a frame waiting wins over the host, and among generators the lower index wins. The chosen source keeps the output until its last word. The first word of a frame carries ``rx_dest`` (the host's TDEST or the generator's ``gen_dest``), ``rx_gen`` (high for a generator frame) and ``rx_ts``. For a host frame ``rx_ts`` is the time at which its first beat was taken from ``s_axis``. For a generator frame it is ``gen_ts_i[g].ts`` when ``gen_ts_i[g].valid`` is high with the first word, else the time at which the mux took its first word. The peer delay unit uses this to give a Pdelay_Resp the receive time of the request it answers, so that the rewriter's residence is the turnaround. A two-entry output register cuts the timing path to the classifier, and ``rx_o.act`` is zero.

Transmit path
-------------

``rsp_host_tx`` turns metadata word 0 into the status beat (``TUSER`` high, ``TKEEP`` all ones, ``TDATA`` = ``meta0_t``) and passes the frame words with ``TKEEP`` from the byte count of the last word. A two-entry register holds the output, so ``m_axis_tready`` only stalls the stream. ``tx_evt.frame`` is raised when the ``TLAST`` beat is taken and ``tx_evt.errored`` for a frame that arrives with ``err`` set.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``s_axis_*``
     - in
     - host to switch, as ``rsp_top``
   * - ``m_axis_*``
     - out
     - switch to host, as ``rsp_top``
   * - ``time_i``
     - ``rsp_time_if.snk``
     - time base counters
   * - ``init_done``, ``host_room``
     - in
     - init phase over, buffer can take a maximum-size local frame under the quota
   * - ``rx_o``, ``rx_ts_o``, ``rx_dest``, ``rx_gen``
     - out
     - frames to the host classifier without a metadata word, time, TDEST and generator flag valid with the first word
   * - ``gen_i[NUM_GEN]``, ``gen_dest[NUM_GEN]``
     - in
     - generator frames and their TDEST (``NUM_GEN`` is 2 by default, and the top sets 3). Generator 0 is peer delay, generator 1 is Announce and Sync, generator 2 is supervision, and a lower number goes first
   * - ``gen_ts_i[NUM_GEN]``
     - ``rsp_ts_if.snk``
     - receive time to give the generator's frame, used when ``valid`` is high with its first word
   * - ``tx_i``
     - ``rsp_stream_if.snk``
     - frames for the host from its tagger, metadata word 0 first
   * - ``rx_evt``, ``tx_evt``
     - out
     - one-cycle events for the counters of port 6

``rx_evt`` and ``tx_evt`` are not in the original port list of the unit. They connect to ``mac_rx_evt[6]`` and ``mac_tx_evt[6]`` of ``rsp_csr``. Note that the internal ready outputs (``gen_i[g].ready`` and ``tx_i.ready``) can be high during core reset, because the units on the other side share that reset.

Verification
------------

The unit testbench (``dv/unit/host``) drives random frames of 1 to 1,600 bytes with random TDEST and TUSER into ``s_axis``, two generators with frames of 60 to 120 bytes and random frames with metadata into ``tx_i``, and checks every frame out of ``rx_o`` and ``m_axis`` against queues, including TDEST, the generator flag, the error flag for unknown TDEST, both timestamps (half of the generator frames bring their own), the status beat and the event counts. The transmit errored event must stay low throughout, since no errored frame reaches the host. It runs at full rate, then with random gaps, backpressure on both outputs and ``host_room`` toggling, then a directed priority case, then a core reset in mid-traffic followed by new traffic.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - simulator
     - 12,224 checks passed, no assertion failed
   * - Verilator 5.052 with ``--assert``
     - all checks passed, no assertion failed (the check count differs because the random sequence differs), in a run made before the transmit errored check was added
   * - lint (Verilator ``-Wall``, slang) through a wrapper that drives the interfaces
     - clean apart from the shared package's unused constants

Two hand mutants were tried: no rewind on a discarded frame (51 failed checks) and a mux that ignores ``host_room`` with reversed generator priority (caught by ``a_host_start_with_room`` and the priority case).
