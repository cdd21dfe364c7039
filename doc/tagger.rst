Egress tagger
=============

Each egress port has a tagger (``rsp_tagger``) between the buffer reader and the transparent clock. It rewrites the data words of a frame according to ``act.fmt`` and passes the metadata words unchanged. The action is taken from the sof (metadata) word and travels with the frame to the transparent clock.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``in_i``
     - in
     - from the buffer reader: metadata words, then data words, ``act`` valid with sof, ``err`` on eof
   * - ``out_o``
     - out
     - metadata words unchanged, then the reformatted data words, ``act`` as received

Two paths
---------

Cut-through copies arrive as ``FMT_ASIS`` with ``act.len = 0``. They, and stored ``FMT_ASIS`` copies of at least 60 bytes, go straight into a two-word output FIFO. A word leaves one cycle after it was taken, and the throughput is one word per cycle.

Every other copy is a stored frame whose length without FCS is in ``act.len``. At the metadata word we plan the whole output frame from ``act.len`` and ``act.fmt``: where the copied head ends, whether a tag is inserted, where the copied body ends, where the padding ends and whether a trailer follows. Output byte ``k`` then comes from one of these sources:

- the input byte ``k`` (head),
- a tag byte,
- the input byte ``k - 6`` after an inserted tag, or ``k + 6`` after a removed one (body),
- zero (padding),
- a trailer byte.

Input words go into a window of four words that holds input words ``w - 1`` to ``w + 2`` around output word ``w``. Output word ``w`` is written once input word ``w`` is in (``w + 1`` when a tag is removed), and the last output word waits for the input eof, so its ``err`` is known. The window sustains one word per cycle in both directions. Input words past the last one needed are taken and dropped.

Whether the frame has a VLAN tag is read from input word 1 (bytes 12 and 13 equal to 0x8100). It sets the tag position and the LSDU size, which are used from output word 1 on.

Format rules
------------

The tag follows the source address, or the VLAN tag when bytes 12 and 13 hold 0x8100. In the table, L is ``act.len``, H is the tag position (12, or 16 with a VLAN tag) and ``max`` pads with zero bytes.

.. list-table::
   :header-rows: 1

   * - ``act.fmt``
     - Output frame
     - Output length
   * - ``FMT_ASIS``
     - as stored, padded to 60 when ``act.len`` is 1 to 59
     - L, or ``max(L, 60)``
   * - ``FMT_TAG_ADD``
     - head, tag, rest of the frame, padding
     - ``max(L, 60) + 6``
   * - ``FMT_TAG_DEL``
     - head, frame after the tag, padding
     - ``max(L - 6, 60)``
   * - ``FMT_RCT_ADD``
     - frame, padding, trailer
     - ``max(L, 60) + 6``
   * - ``FMT_RCT_DEL``
     - frame without its last six bytes, padding
     - ``max(L - 6, 60)``
   * - ``FMT_TAG2RCT``
     - head, frame after the tag, padding, trailer
     - ``max(L - 6, 60) + 6``
   * - ``FMT_RCT2TAG``
     - head, tag, rest of the frame without its last six bytes, padding
     - ``max(L - 6, 60) + 6``
   * - ``FMT_DISCARD``
     - nothing, not even the metadata words
     - none

- An inserted tag is 0x892F, ``act.path`` and the LSDU size in two bytes, then ``act.seq``.
- An appended trailer is ``act.seq``, the LAN identifier (0xA when ``act.path[0]`` is 0, 0xB when it is 1) with the LSDU size in two bytes, then 0x88FB.
- The LSDU size of either is the output length minus 14, minus 4 more with a VLAN tag. It counts the padding and, for a trailer, the trailer itself.
- Padding bytes are zero and go before a trailer. A frame that gets a tag or trailer is padded to 60 bytes without it, so it is still a minimum-size frame when a receiver removes the tag or trailer.
- The eof word keeps ``err`` from the input eof word, and ``act.err`` also sets it.

Decisions
---------

- Conversions take the sequence number and path or LAN from ``act``, never from the stored tag or trailer. Forwarding fills them from the frame where the rules ask for the original number.
- ``FMT_ASIS`` ignores ``act.seq`` and ``act.path``. Ring-to-ring copies, including a QuadBox's copies into the other ring, therefore leave with the tag they came in with.
- ``FMT_TAG_DEL`` and ``FMT_RCT_DEL`` remove six bytes at the tag position or at the end without checking them, because forwarding asks for them only on frames whose records showed a valid tag or trailer.
- Every stored copy leaves at least 60 bytes long, which also pads a short host frame.
- ``FMT_DISCARD`` drops the whole frame, metadata words included, so the next unit never sees a metadata word without a frame behind it.
- When the input ends before ``act.len`` (a truncated, errored frame), the missing bytes are sent as zero and the frame keeps its ``err``. Input beyond ``act.len`` is dropped.

Checks and test
---------------

``rsp_tagger_chk`` checks both handshakes, that every output frame starts with a metadata word, that the window never overflows and is written only with room, that the last word of a reformatted frame waits for the input eof, and that output frames trail input frames by at most two.

The unit testbench (run by ``make test-unit``) builds the expected output of every frame from the rules above, in its own code, and compares every metadata word, data byte, ``act`` and ``err``. It runs 20 back-to-back cut-through frames with the sink always ready and checks that each word leaves within two cycles, then 3,000 frames of all eight actions with random input gaps, random backpressure, short host frames, errored frames and a reset in the middle of a frame followed by a frame in the first cycle after it. It ends with 40 HSR-tagged ``FMT_ASIS`` frames, cut through and stored in turn, whose ``act`` carries another sequence number and path than their tag, and which must leave unchanged.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - unit test, simulator
     - 2,960 frames passed, 0 failed
   * - unit test, Verilator with random initial state, before the tagged ``FMT_ASIS`` frames were added
     - 2,878 frames passed, 0 failed
