Shared buffer manager
=====================

``rsp_bufmgr`` holds every frame of the core once, in 2,048 cells of 128 bytes (16 words of 64 bits), and reads it once per egress copy. The 256 KiB buffer is a single-port RAM of 16,384 rows of 128 bits. Each row holds two words, the even word in its low half and the odd word in its high half, and each half has its own enable, write enable and row address. The rows are built as 8 banks of 2,048 rows. Read data is registered after the bank mux.

Port 4 runs at 1 Gb/s on GMII or at 10 Gb/s on XGMII, as ``glb.xgmii_attach`` selects. At 1 Gb/s it is handled like every other GMII port, and the rest of this note calls it a GMII port unless it says otherwise.

A frame is named by its head cell. Word 0 of the head cell holds metadata word 0 (``meta0_t``), words 1 to 3 are written only by the step converter, and frame data starts at word 4. Further cells are chained through a link RAM of 2,048 x 11 bits.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``wr_i[7]``
     - in
     - frames from the classifiers, metadata word 0 (``sof``, ``meta``) then data words
   * - ``admit_o[7]``
     - out
     - handle and admission, in the cycle the sof word is taken, then the truncation report of an admitted frame
   * - ``copy_i``
     - in
     - copies added by a decision, and ``done`` with the last decision of a frame
   * - ``patch_i``
     - in
     - writes of metadata words 1 to 3 from the step converter, one word at a time
   * - ``deq_i[7]``
     - in
     - head entry offered by each egress scheduler
   * - ``rd_o[7]``
     - out
     - copies to the taggers, metadata word 0 (and 1 to 3 when ``act.ptp_convert``), then data
   * - ``glb``
     - in
     - ``host_quota``, ``il0_quota``, ``il1_quota``, ``gen_reserve`` and ``xgmii_attach`` are used
   * - ``tx_level[6]``
     - in
     - words in the transmit FIFO of each MAC, as its core side sees them (port 4 from the MAC that is selected)
   * - ``host_room``
     - out
     - a maximum-size host frame (13 cells) fits under ``host_quota`` and above the reserve
   * - ``init_done``
     - out
     - the init phase is over
   * - ``evt[7]``
     - out
     - one-cycle pulses for ``drop_nocell``, ``drop_quota`` and ``truncated``, per ingress port

Row layout
----------

Word w of cell c has the buffer address 16c + w. It lies in row (16c + w) / 2, in the low half for even w and in the high half for odd w. A row never spans two cells, and a bank holds 256 whole cells.

Each half of each bank is one RAM wrapper of 2,048 x 64 bits (``rsp_ram_sp``). With macros the wrapper tiles it from two ``fakeram7_2048x39``, since that macro has no write mask. The buffer therefore still takes 32 macros.

A buffer access moves one word, or two words of the same cell at addresses a and a + 1 (a pair). A pair that starts on an even word uses both halves of one row. A pair that starts on an odd word uses the high half of row r and the low half of row r + 1, which is in the same cell and the same bank, so each half gets its own row address. A single word, such as a patch write of a metadata word, enables only its own half and leaves the other word of the row unchanged.

Buffer access
-------------

Access follows a fixed round of 16 core cycles, one slot a cycle.

.. list-table::
   :header-rows: 1

   * - Slot
     - Owner
     - Words a slot
   * - 2p (p = 0 to 5)
     - writer of GMII port p
     - 1 (port 4 at 10 Gb/s: 1 or 2)
   * - 2p + 1 (p = 0 to 5)
     - reader of GMII port p
     - 1 (port 4 at 10 Gb/s: 1 or 2)
   * - 12
     - host writer
     - 1 or 2
   * - 13
     - host reader
     - 1 or 2
   * - 14
     - port 4 writer at 10 Gb/s, otherwise none
     - 1 or 2
   * - 15
     - port 4 reader at 10 Gb/s, otherwise none
     - 1 or 2

Every GMII port keeps its write and read slot where it was, so ring frames see the same slot timing as before. The owner of a slot always gets it when it has a word ready. A slot whose owner has nothing ready, or that has no owner, goes to the first of these that has a request:

#. a patch write of the step converter
#. the writer of port 4, at 10 Gb/s only
#. the reader of port 4, at 10 Gb/s only
#. the host reader
#. the host writer

``patch_i.ready`` is the grant, so a patch word is taken in the cycle its slot is granted and reaches the RAM in the next cycle, ahead of any read granted after it. A GMII port gets 200 MB/s each way whatever the host and port 4 do, the host gets at least 400 MB/s each way (16 bytes a round), and port 4 at 10 Gb/s gets at least 800 MB/s each way from its own slots. The rest of port 4's 1.25 GB/s comes from idle GMII slots. Port 4's writer comes before its reader because its classifier cannot wait long, while its reader works ahead of the wire (section Port 4 at 10 Gb/s).

A writer or reader asks for a pair only when both words are ready, and otherwise moves the single word it has, so it never waits for a second word. GMII ports always move single words, as their line rate needs no more.

A grant is registered into the request registers of every bank, the bank answers one cycle later and the bank mux is registered again, so read data returns exactly 3 cycles after the grant, for one word or two. The swap of the two halves for a pair that starts on an odd word is folded into that last register. Each half of each bank has its own copy of the enable, write enable and row address, so no register drives the pins of more than one macro column.

Writers
-------

Each port has a writer with a word FIFO of 2 words on a GMII port, 4 on the host port and 32 on port 4, of which port 4 uses 2 at 1 Gb/s. A writer always holds one prefetched free cell, its spare.

- When the sof word is offered, the writer decides admission in that cycle and reports it on ``admit_o``. An admitted frame takes the spare as its head cell and ``handle``.
- Metadata word 0 is written alone to word 0 of the head cell before any data word. Data follows from word 4.
- The host writer and port 4's writer at 10 Gb/s write a pair when two data words of the frame wait in the FIFO. A pair never takes the last word of a cell unless its second word ends the frame or the next cell is already held, so the rules below for the last word of a cell apply to single words only.
- When a cell is full and another data word waits, the writer links the spare behind the current cell (one link write) and continues in it. The writer's published position never covers a word of the new cell before that link write, so a reader that sees the position can follow the chain.
- At the eof word the writer posts the frame end: length in bytes as written, error (the eof word's ``err``, or truncation), tail cell and cell count. The next sof word is taken only after that end has been accepted, so there is one frame per writer in flight.
- One cycle after the eof word of an admitted frame leaves the writer's FIFO, stored or dropped, the writer pulses ``admit_o.trunc_valid`` with ``truncated`` set if the frame was cut. The classifier holds the frame's end record until then and sets ``err`` in it, so forwarding sees the truncation.

Admission rules, checked when the sof word is offered:

.. list-table::
   :header-rows: 1

   * - Condition
     - Result
     - Count
   * - free cells on the list at or below ``gen_reserve`` (not a generator frame)
     - dropped whole
     - ``drop_nocell``
   * - local frame (ports 4, 5, 6) while its source holds its quota or more (section Quotas)
     - dropped whole
     - ``drop_quota``
   * - none of the above, spare held
     - admitted
     -
   * - none of the above, spare still being fetched
     - sof word waits
     -

A dropped frame is taken at full rate and discarded, and its ``admit_o`` shows ``admitted = 0``.

The last word of a cell is written only while the writer holds its spare, since that cell will be needed if another data word follows. If the spare is still being fetched, the word waits. If no cell can be had (no free cell, or only the reserve for a non-generator frame), or the frame already has 13 cells (1,632 data bytes), the frame is truncated at that word: it is written as the frame's last word, the error is published with it, the rest of the frame's words are discarded and ``truncated`` pulses. The 13-cell limit bounds the damage of a frame without an end.

Publishing the end together with the last stored word matters for cut-through. A reader that has sent every published word learns of the end only with the next published word, so an end published later would leave it waiting for a word that never comes, holding its copy, the frame and all of its cells.

Readers
-------

Each egress port has a reader. It takes the scheduler's head entry only between frames, reads the frame status entry of the handle, and then reads metadata word 0, words 1 to 3 when ``action.ptp_convert`` is set, and the data. ``rd_o.act`` carries ``entry.action`` with the sof word, and ``err`` on the eof word is the frame's error from its end.

A copy may be read while its frame is still being written (cut-through). The reader follows the ingress writer named by ``action.ingress``:

- While that writer still shows the handle, the reader never reads at or past the writer's position.
- A frame ends either before the reader's status read, so the read returns the end, or while the writer still shows it. The writer keeps showing a frame until its end has been written, so the reader always learns the end and stops at the last word written.
- The next cell's link is read ahead as soon as the writer has moved into that cell.

Every reader has its own output FIFO (4 words, 8 on the host port) and issues a read only if the FIFO will have room when the data returns, so a stalled egress holds only its own reader. The host reader and port 4's reader at 10 Gb/s read a pair when two words of the same cell are written and the FIFO has room for both. The reader never passes the writer it follows, word by word.

An entry with ``FMT_DISCARD`` is released without reading. Such entries are taken at any time, even in the middle of a frame, because the queue uses them to return dropped and flushed copies.

A GMII reader binds late. It takes its next entry only while the transmit FIFO of its MAC holds at most 3 words (``BindLevel``, compared with ``tx_level`` registered), so the choice between a ring frame and a local frame is made when the current frame has almost left the port. A reader that took its next local frame as soon as it had read the last word of the current one would commit while about 16 words still wait in the MAC, and a ring frame queued in that window would wait for two local frames. The host reader and discards are not held back.

The level of 3 is sized from both ends:

- When the level falls to 3 the port still has those 3 words, 2 words in the MAC's stage, the FCS and the 12-byte gap to send, 448 ns in all. From the take, the next frame's second data word reached the MAC within 56 cycles (140 ns) in the load test. Reading metadata words 1 to 3 as well costs three more read slots (48 cycles), which still fits, so back-to-back frames keep the 12-byte gap.
- A ring frame that arrives just after binding waits for those few words and then one local frame, which keeps it within 1 us of one maximum-size local frame.

A reader that goes idle while the level is already at or below 3 binds at once, as it did before, so late binding never leaves less time than an early take would.

Port 4 at 10 Gb/s
-----------------

With ``xgmii_attach`` set, port 4 owns slots 14 and 15 as well as 8 and 9, moves pairs and has first claim after patch writes on every idle slot. With it clear, slots 14 and 15 are idle slots and port 4 uses one word a slot, a 2-word writer FIFO, its 4-word output FIFO and ``BindLevel``, exactly as the other GMII ports. The attachment must only change while port 4 is idle.

Ingress
  The classifier hands words on in bursts of up to one a cycle, on average one every 2.56 cycles. The writer FIFO of 32 words absorbs the spread of idle slots. One frame is in flight in the writer as on every port, so the next sof word waits until the words of the last frame have left the FIFO and its end is accepted. The classifier waits for the truncation report anyway, one cycle after the eof word leaves the FIFO.

Egress
  Read words go to a 256-word frame FIFO instead of the 4-word output FIFO. It is built from two ``rsp_ram_1r1w`` of 128 x 71 bits, even and odd words, so a pair is written in one cycle. A word leaves it only when the eof word of its frame is already in, so the tagger gets a whole frame at one word a cycle and the transmitter never underruns. The FIFO's own output register is the RAM's read register.

Late binding
  The reader takes its next entry only while the frame FIFO and the MAC's transmit FIFO hold at most ``XgBindLevel`` (184) words together. A maximum-size frame (196 words with metadata words 1 to 3) does not fit behind 184 words, and its last reads wait for room as the frames ahead leave. Up to 16 frames can be taken ahead of the two whose actions the output holds, so their actions queue in order in front.

The level is set by the case of a long frame queued behind short ones. The reader gets well under one word a cycle under full GMII load, so it must start on the long frame several hundred cycles before the short ones have left. With lower levels the unit testbench saw gaps on the wire (section Verification). The price is the wait of a ring frame queued for port 4, up to 184 words already read and one frame being read, about 2.4 us at 10 Gb/s.

Quotas
------

Each local source has its own cell count and quota: the host against ``host_quota``, port 4 against ``il0_quota`` and port 5 against ``il1_quota``. A count rises by one for each cell that joins a frame of its source, the head cell at admission and each further cell when it is linked, and falls by the frame's cell count when the frame is released. The frame's source is kept with its count entry for that. Generator frames count against no quota.

At the sof word, a frame from a local source whose count has reached its quota is dropped whole and counted in ``drop_quota`` of its port. Frames already admitted may take their source over its quota by the cells they still need, at most 12. ``host_room`` is high while the host count is at least 13 cells below ``host_quota`` and the free list holds at least 13 cells above ``gen_reserve``. A source never takes cells from another source's quota.

Frame status and release
------------------------

The frame status is kept by head cell in two RAMs: the end entry (ended, error, length), read by the readers, and the count entry (ended, decided, copies queued, copies read, tail, cell count, quota source). One event is handled every other cycle, a read of the count entry and its write-back in the next cycle, so events on one frame need no bypass. The events are ``copy_i`` updates, writer ends and reader completions, served in round robin. ``copy_i`` has no backpressure, so its events wait in an 8-entry FIFO that is served first once it is half full.

A frame is released when it has ended, its last decision is made and every queued copy has been read or discarded. A frame without copies is therefore released at its last decision. Its chain goes back to the free list with one link write (the old tail is linked to the frame's head), and both status entries are cleared in the same cycle. Reads of a released frame have all been issued before the release, so no cell is written again before its last read.

Free list
---------

Free cells form one list threaded through the link RAM. The list keeps the link of its head cell read ahead, so a cell can be handed to a writer every other cycle. The link RAM port is shared in this order: list operations, then writers' link writes and readers' link reads in round robin.

Cells are counted per local source as described under Quotas.

Init phase
----------

After core reset the unit threads the link RAM and clears both status RAMs, one entry per cycle. ``init_done`` is high from the 2,049th cycle after ``rst_n`` rises, and from that cycle every writer holds a spare (cells 0 to 6). No word is taken before, and a sof word waiting at the end of the init phase is taken in the first cycle of ``init_done``.

Decisions where the specification is silent
-------------------------------------------

- A generator frame arrives on port 6 with bit 0 of ``meta0_t.rsvd`` set. It is not held to the host quota or the reserve, it waits for a cell instead of being dropped, and its cells count against no quota.
- The quotas are checked at admission only.
- The reserve counts cells on the free list. Spares held by the writers are not counted.
- A frame that has no data words is sent as its metadata word alone, with ``eof`` on it.
- Words 1 to 3 of a head cell are sent as stored. A patch write may name any word address. The step converter writes only words 1 to 3 of the head cell of a frame it holds, which no writer or reader touches while the frame is held.

Verification
------------

The unit testbench in ``dv/unit/bufq`` drives ``rsp_bufmgr`` together with ``rsp_queue``, with the bound checkers on. It plays the classifiers, forwarding (random copy counts, cut-through copies queued at the sof word and store-and-forward copies after the eof word, with reservations and returns) and the egress ports with random backpressure. Its reference checks every copy's metadata, data, length, error flag and action, the order within each list, that no copy is lost unless the queue counted it dropped, and that no copy is sent twice. It also checks that every admitted frame gets exactly one truncation report, flagged exactly when the truncation event was seen. The MAC levels are modelled per GMII port, above ``BindLevel`` in 30 % of 16-cycle intervals. In the random and order phases it also checks at every take that no list of higher rank held a copy enqueued at least 4 cycles before. After each phase it walks the free list and the writers' spares and requires every cell exactly once.

.. list-table::
   :header-rows: 1

   * - Phase
     - What is checked
   * - init
     - ``init_done`` of both units in the cycle stated, no word taken before, a waiting frame taken in the first cycle
   * - random
     - all seven ports at line rate, 80 % ready at the egress ports
   * - burst
     - words back to back, unreserved enqueues against a local limit of 6
   * - order
     - one egress stalled while entries of every class collect, then sent in rank order
   * - exhaustion
     - every egress stalled until cells run out, drops and truncation seen, then drained
   * - chase
     - cut-through copies on always-ready ports while store-and-forward copies on stalled ports use up the cells, so that writers truncate under readers that have caught up
   * - quota
     - quotas reached, reserve used only by generator frames, ``host_room``
   * - port down
     - queued copies flushed for an egress taken down while its reader is stalled mid-frame
   * - reset
     - core reset in mid-traffic, init again, traffic again
   * - fast
     - port 4 at 10 Gb/s and the five GMII ports at line rate, each frame copied once (port 4 to itself, each GMII port to the next, the host to itself), patch writes of words 1 to 3 before the store-and-forward copies, half of port 4's frames 61 to 65 bytes
   * - fast egress
     - as fast, with host frames also copied to port 4, 30 % of port 4's frames 1,518 bytes
   * - host rate
     - as fast, with 1,518-byte frames on the GMII ports and from the host, which sends back to back, and the host egress held for the first 32,000 cycles, then the host's rate each way over 40,000 cycles (2,500 rounds)
   * - quota per source
     - three different quotas, egress stalled and no frame released, so that each admission is predicted from the cells of the frames admitted before it, then ``host_room``

In the fast phases every source keeps the schedule of its line and hands words on in groups of four, as its MAC delivers them. A source that falls more than 16 words behind its line (the depth of a MAC's receive FIFO) counts an overrun. The GMII egress ports take a word every 8 byte times and leave 24 byte times after each frame. Port 4's egress is a model of the 10 Gb/s MAC, with a 16-word FIFO that drives ``tx_level[4]``, a word every 2.56 cycles and 24 byte times after each frame. These phases check that no source overruns, that the model never underruns, that nothing is refused or dropped in the fast phase, and that no wire time is lost before a frame that was queued for port 4 at least twice its own wire time before the frame ahead of it ended. A whole frame must be read before it is sent, which can take about its own wire time when the reader gets little more than line rate, so a frame queued later can follow with a gap.

The host rate phase checks the host's share of the round. Full-size GMII frames and port 4 at 10 Gb/s leave few idle slots, and the held egress gives the host reader a backlog, so it never waits for the writer. Each way, the host must move at least 380 MB/s, which is 400 MB/s less 5 %, both in its own slot (12 for writes, 13 for reads) and in all. The margin covers the words that move alone, mainly metadata word 0, and the cycles between frames, about 1 % with 1,518-byte frames. The check on the own slots matters most, because idle slots given to the host can make up for a reader that never moves a pair. With such a reader (``make mutants ONLY=75``, seed 1) the host read 199.7 MB/s in slot 13 and 355.2 MB/s in all, and both checks failed. The phase also requires at least two host copies to be waiting throughout the window, no overrun on any source and no underrun on port 4.

The testbench runs in the simulator and in Verilator (``--binary --timing --timescale 1ns/1ps --assert``). ``+seed=N`` (default 1) seeds every process, ``+phase=NAME`` runs one phase after the init, and ``+watchdog_us=N`` (default 10,000) bounds the run. It prints ``N passed, M failed`` and exits non-zero on any failure. Seeds 1 to 6 pass in the simulator (``make test-only ONLY=unit_bufq`` runs seed 1), a run takes about 27 s, and ``make test-unit-verilator ONLY=unit_bufq`` passes in Verilator.

The chase phase fails when a truncated end is published after the last stored word: copies stay unsent and cells are not returned.

Synthesized alone at the slow corner of ASAP7 (``make synth-units UNITS=rsp_bufmgr``), with 500 ps of each period given to the ports, the unit meets the 2.5 ns period by the synthesis estimate with 9 ps to spare. Its latest path runs from ``glb`` through the owner check of the slot round to ``patch_i.ready``. The attachment bit is registered inside the unit because the path from it to ``patch_i.ready`` and to ``rd_o[4]`` missed the period by 59 ps. The whole top was not synthesized again, and placement and routing were not run with the 128-bit rows.

Late binding was measured with the top-level test ``latency_load`` (seed 1), in which the host keeps ports 0 and 1 busy with local frames of 1,518 bytes while ring frames cross from port 0 to port 1. The column without late binding uses a level of 16, which lets the reader take its next entry as soon as it is idle.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Without late binding
     - Level 3
   * - worst ring frame, untagged (limit 13,384 ns)
     - 14,224 ns
     - 13,056 ns
   * - worst ring frame, VLAN (limit 13,384 ns)
     - 14,488 ns
     - 12,848 ns
   * - gaps between back-to-back frames on port 1
     - all 12 bytes
     - all 12 bytes
   * - take to the second data word in the MAC, ports 0 and 1
     -
     - at most 56 cycles, 48 on average

The figures of port 4 at 10 Gb/s come from ``make test-only ONLY=unit_bufq`` (seed 1). Bandwidth counts every word moved through the buffer RAM, metadata words included, as 8 bytes. Idle GMII slots are slots 0 to 11, less port 4's slots 8 and 9, that their owner did not use.

.. list-table::
   :header-rows: 1

   * - Measurement
     - fast
     - fast egress
   * - port 4 writes to the buffer
     - 1,222.0 MB/s
     - 1,229.4 MB/s
   * - port 4 reads from the buffer
     - 1,143.5 MB/s
     - 1,212.7 MB/s
   * - idle GMII slots a round
     - 4.26
     - 4.14
   * - of those, used by port 4
     - 3.27
     - 3.32
   * - port 4 writer FIFO, most words held
     - 11 of 32
     - 7 of 32
   * - port 4 source, most words behind its line (limit 16)
     - 8
     - 4
   * - port 4 wire busy while frames wait for it
     - 96.1 %
     - 100.0 %
   * - wire cycles lost before back-to-back frames
     - 0
     - 0
   * - underrun cycles in port 4's MAC
     - 0
     - 0

The host figures come from ``make test-only ONLY=unit_bufq`` (seed 1), counted from the grants like those of port 4. Reads exceed writes in all slots because the reader works off its backlog in idle slots ahead of the writer.

.. list-table::
   :header-rows: 1

   * - Measurement
     - host rate
   * - host writes in slot 12
     - 397.4 MB/s
   * - host reads in slot 13
     - 395.5 MB/s
   * - host writes in all slots
     - 416.2 MB/s
   * - host reads in all slots
     - 669.6 MB/s
   * - idle GMII slots a round
     - 4.00
   * - of those, used by port 4
     - 3.30
   * - fewest host copies waiting
     - 40

The binding level was chosen with the same testbench, with ``XgBindLevel`` changed by hand and seeds 1 and 2. At 120 words they lost 1,600 and 2,579 cycles in the fast phase and 230 and 364 cycles in the fast egress phase. At 184 both were clean.

Known limits of the testbench: a take in the few cycles after a higher-ranked enqueue is not judged, patch writes are driven only in the fast phases, and port 4 at 10 Gb/s is not combined with exhaustion, truncation or a core reset. The figures of port 4 come from the grants and are printed by the fast phases, not checked. The host rate phase uses a single frame length for the host, so the loss of short host frames to words that move alone is not measured.
