Ingress classifier
==================

Each port has its own classifier (``rsp_classifier``) between the receive MAC, or the host adapter on port 6, and the buffer writer. It puts metadata word 0 in front of every frame, copies the data words through and parses the frame into three records: a header record for the cut-through decision, an end record once the frame is complete, and a PTP record for a good PTP frame.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``in_i``
     - in
     - frame words from the MAC, no metadata word, FCS removed, ``err`` on the eof word
   * - ``in_ts_i``
     - in
     - receive timestamp, valid together with the sof word on ``in_i``
   * - ``in_dest``
     - in
     - TDEST of a host frame, valid with the sof word (port 6 only)
   * - ``in_gen``
     - in
     - the frame comes from an internal generator, valid with the sof word (port 6 only)
   * - ``cfg_idx``
     - in
     - index of the active configuration set of the port
   * - ``busy``
     - out
     - high from the cycle a sof word is presented until that frame's end record is taken
   * - ``out_o``
     - out
     - metadata word 0 with ``sof`` and ``meta``, then the data words with ``sof`` low
   * - ``admit_i``
     - in
     - handle and admission of the frame, in the cycle ``out_o`` hands over the metadata word, and for an admitted frame the truncation report (``trunc_valid``, ``truncated``) once the buffer is done with its eof word
   * - ``hdr_o``, ``end_o``, ``ptp_o``
     - out
     - records, each with a valid/ready handshake

Data path
---------

A sof word on ``in_i`` is not taken in its first cycle. In that cycle the classifier writes metadata word 0 into a four-word output FIFO and captures the timestamp, ``in_dest`` and ``cfg_idx``. The sof word itself is taken in the next cycle, and the data words follow at up to one per cycle. So ``in_i`` loses one cycle per frame for the metadata word.

The eof word is taken like the others but written into the output FIFO only two cycles later, once the LSDU size has been checked. Its ``err`` is then set when it came in with ``err`` or when the frame is HSR-tagged with a wrong LSDU size. The buffer, the transparent clock and the transmitters learn of the error from this bit alone, so a cut-through copy of such a frame ends with a bad FCS like that of any other errored frame. Every other word passes unchanged.

Metadata word 0 (``meta0_t``) holds ``rx_res`` (the low 48 bits of the residence counter at the SFD), ``rx_valid`` (``in_ts_i.valid`` with the sof word), ``port``, ``host_dest`` (zero on ports 0 to 5), ``cfg_set`` and, in bit 0 of ``rsvd``, ``in_gen`` of port 6, which lets a generator frame use the buffer's generator reserve. The header record carries the same flag as ``gen``. The flags ``lan``, ``vlan``, ``hsr``, ``prp`` and ``ptp`` are left zero, because the word is written before the header is parsed.

Words 0 to 10 of the frame are kept in flops. Every header and PTP field lies in the first 88 bytes, so the records are built from these flops with a four-way choice on the layout (none, VLAN, HSR tag, VLAN then HSR tag) and never wait on a later word. The last two words and the byte count are kept for the trailer check.

Frame formats
-------------

We parse the formats of the Raspite-HSR interface specification, section Frame formats. Byte offsets count from the first byte of the destination address.

.. list-table::
   :header-rows: 1

   * - Layout
     - Recognised by
     - HSR tag at
     - EtherType at
     - PTP header at
   * - plain
     - bytes 12 to 13 neither 0x8100 nor 0x892F
     - none
     - 12
     - 14
   * - VLAN
     - bytes 12 to 13 = 0x8100, bytes 16 to 17 not 0x892F
     - none
     - 16
     - 18
   * - HSR
     - bytes 12 to 13 = 0x892F
     - 12
     - 18
     - 20
   * - VLAN and HSR
     - bytes 12 to 13 = 0x8100, bytes 16 to 17 = 0x892F
     - 16
     - 22
     - 24

- The tag holds 0x892F, the path identifier (4 bits), the LSDU size (12 bits) and the sequence number (16 bits), followed by the encapsulated EtherType.
- The LSDU size must equal the frame length without FCS minus 14, minus 4 more with a VLAN tag. ``hsr_lsdu_ok`` is 0 when it does not, and also when the frame ends inside the tag. When the tag was parsed in full (``hsr = 1`` in the header record) and the size is wrong, the frame is errored, and the eof word leaves with ``err`` set.
- A frame carries a PRP trailer when all of these hold for its last six bytes: the suffix is 0x88FB, the LAN identifier (upper four bits of the third byte) is 0xA or 0xB, the LSDU size equals the length minus 14 (minus 4 with a VLAN tag), and the frame is at least 20 bytes long (24 with a VLAN tag). Any other tail, however close to a trailer, gives ``prp = 0``.
- A supervision frame has EtherType 0x88FB in the EtherType position of its layout and a destination address 01-15-4E-00-01-xx. It is flagged in both records.
- A PTP frame has EtherType 0x88F7 in the EtherType position of its layout.

Records
-------

Every frame gives exactly one header record and then one end record, whatever its length, error or admission. Both carry the handle and ``admitted`` from ``admit_i``, so neither is written before the admission is known. The end record is offered only after its header record has been taken.

.. list-table::
   :header-rows: 1

   * - Record
     - Written when
     - Offered
   * - header, plain layout
     - word 1 is taken
     - 2 cycles later
   * - header, VLAN or HSR layouts, and PTP without tags
     - word 2 is taken
     - 2 cycles later
   * - header, PTP with a VLAN or HSR tag
     - word 3 is taken (it holds the flags)
     - 2 cycles later
   * - header, frame too short to parse
     - the eof word is taken, with ``complete = 0``
     - 2 to 3 cycles later
   * - end
     - the eof word has been written into the output FIFO and, for an admitted frame, the truncation report has arrived
     - 4 cycles after the eof word is taken, or 1 cycle after the report
   * - PTP
     - together with the end record
     - 4 cycles after the eof word is taken

The buffer may truncate an admitted frame for lack of cells after this unit has passed the eof word on, and only the buffer knows. The end record of an admitted frame therefore waits for the truncation report on ``admit_i``, which comes one cycle after the eof word has left the buffer writer's FIFO, and ``err`` in the end record is set when the eof word had ``err`` or the frame was truncated. Forwarding then never sends a store-and-forward copy of a truncated frame, and the duplicate table treats it as an errored end. The wait is the time the eof word spends in the output FIFO and the writer's FIFO. On a GMII port the writer keeps pace with the line, so the eof word is stored within one slot round (16 cycles), well inside the 64 cycles of gap and preamble before the next sof word. A frame the buffer refused gets no report and does not wait.

With ``complete = 0`` only ``port``, ``handle``, ``admitted``, ``cfg_set`` and ``host_dest`` are meaningful. ``ethertype`` is then zero and ``ptp`` is 0. ``ptp_msg`` and ``ptp_two_step`` are zero for frames that are not PTP.

A PTP record is written for a good frame (``err = 0`` on its eof word, so also no LSDU size mismatch) whose message is long enough:

.. list-table::
   :header-rows: 1

   * - messageType
     - Bytes needed from the PTP header on
     - Fields filled besides the common header
   * - Sync, Follow_Up, Pdelay_Req
     - 44
     - ``timestamp`` (originTimestamp or preciseOriginTimestamp)
   * - Pdelay_Resp, Pdelay_Resp_Follow_Up
     - 54
     - ``timestamp`` (request receipt or response origin), ``req_port_id``
   * - Announce
     - 64
     - ``timestamp``, ``announce``

Other message types give no PTP record. The common fields are ``msg_type``, ``two_step``, ``domain``, ``flags`` (flagField), ``log_interval`` (logMessageInterval), ``seq_id``, ``src_port_id`` and ``correction``. ``rx_ts`` holds both counters of the receive timestamp, or zero when the sof word came without one. The ``announce`` field also carries currentUtcOffset. The record holds every field that the step converter, peer delay, servo and best-master units take, so those units are added without changing it.

Flow control
------------

The header and end records each go through a two-entry FIFO, and the PTP record sits in one output register. A new frame starts only after the end record of the previous one has been written, so ``in_i`` stalls at a frame boundary when forwarding has left two end records untaken or the PTP units have not taken the previous PTP record. With records taken at once, the longest stall of ``in_i`` we measured was 5 cycles, at a frame boundary.

Decisions
---------

- A VLAN tag is recognised only ahead of the HSR tag. A frame with 0x8100 inside the HSR tag is reported with ``ethertype = 0x8100`` and ``vlan = 0``.
- A PTP record is written even when the buffer did not admit the frame, because the peer delay and clock units need the message regardless. Its handle is then meaningless, and ``admitted`` in the end record says so.
- Words that arrive outside a frame (no sof word before them) are taken and dropped.
- ``cfg_set`` is captured in the cycle the metadata word is written. ``busy`` is high from the first cycle the sof word is presented, so a commit cannot change the index in between.

Checks
------

``rsp_classifier_chk`` is bound to every instance. It checks the handshakes of all five interfaces, that ``admit_i`` comes only with the metadata word taken, that ``sof`` and ``meta`` mark the same output word, that ``busy`` covers a presented sof word and every frame whose end record is untaken, and that header and end records alternate per frame. It also pairs every eof word leaving ``out_o`` with its frame's records and requires its ``err`` to equal the frame's error as forwarding reads it (``err`` of the end record, or ``hsr`` of the header record with ``hsr_lsdu_ok = 0``). A truncated frame only has to be errored in its end record.

The unit testbench drives 3,000 random frames of every layout (PTP messages of seven types, supervision frames, valid trailers and look-alike tails, random LSDU sizes and sizes off by 1 to 20 bytes either way, runts from 1 byte, errored frames) with random backpressure on all outputs, and compares every output word, the eof word's ``err`` included, and every record with values computed from the frame bytes. It fails unless at least 50 good frames ended errored for their LSDU size alone. It passed in Verilator and in the simulator, including a start from random register state.
