Proxy node table
================

The proxy node table (``rsp_fwd_proxy``) sits in the forwarding unit between the record arbiter and the record FIFO. It holds the addresses of the nodes behind the RedBox interlinks, learned from the sources of their frames, and tells the rule evaluation whether the source or the destination of a header record is one of them. The rules that use it and the register view are in the interface specification (Forwarding in RedBox modes, Proxy node table).

Structure
---------

The table is 128 entries in 32 sets of four ways. Entry ``e`` is way ``e[6:5]`` of set ``e[4:0]``, which is also its register index. The set of an address is a 5-bit XOR fold (``proxy_hash`` in ``rsp_pkg``), where hash bit ``i`` folds every address bit ``j`` with ``j mod 5 = i``. Consecutive addresses (the low bits of the last byte) therefore fall into different sets.

The addresses and age stamps are kept in RAM behind the project's RAM wrappers, and the valid and pair bits in flops, so that a clear of a pair or of the whole table takes one cycle.

.. list-table::
   :header-rows: 1

   * - Storage
     - Shape
     - Bits
     - Use
   * - ``u_table`` (``rsp_ram_1r1w``)
     - 32 words of four ways, each way a 48-bit address and a 17-bit stamp
     - 8,320
     - lookups, learning, ageing
   * - ``u_view`` (``rsp_ram_1r1w``)
     - 128 words of address and stamp, one per entry
     - 8,320
     - the register view
   * - ``u_walk`` (``rsp_ram_1r1w``)
     - 128 words of address, one per entry
     - 6,144
     - the supervision walk
   * - flops
     - valid and pair of every entry
     - 256
     - every reader, clears

All three RAMs are above the wrapper's 4,096-bit limit, so a build with macros maps them to register-file macros. Every learn writes the same entry into all three in the same cycle. The two copies exist because the register view and the supervision walk each read one entry per cycle with a fixed latency of one cycle, and neither may take a slot from the record path.

Slots
-----

The read port of ``u_table`` is shared by four uses in a fixed order. Cycle ``n`` after reset is slot ``n mod 4``.

.. list-table::
   :header-rows: 1

   * - Slot
     - Read
     - Also in this cycle
   * - 0 (learn)
     - set of the next waiting learn
     - a record enters the lookup pipeline and the previous one leaves, the ageing decision is registered
   * - 1 (source)
     - set of the record's source
     - the learn read in slot 0 is decided and written, the ageing decision takes effect
   * - 2 (destination)
     - set of the record's destination
     - the source hit is registered
   * - 3 (scrub)
     - set due for ageing
     - the destination hit is registered

The only write is the learn in slot 1. Since the next learn reads in slot 0 of the following round, every learn sees the one before it, and one address never takes two ways. A lookup or an ageing read in the same round sees the set as it was before that write.

Lookup pipeline
---------------

A record is taken in slot 0, reads its source set in slot 1 and its destination set in slot 2, and is offered at the output from slot 0 of the next round. The valid and pair bits of the four ways are registered in the cycle of each read, so they belong to the same state of the table as the words the RAM returns. The four ways are then compared in parallel (address and pair), and the hit bit is registered with the record. End records pass through with both bits clear.

The pipeline takes one record every four cycles while its output is taken. Seven ports of 64-byte frames give at most one record every 38 cycles, so the table adds no back-pressure at that rate. A record waits at most three cycles for slot 0 and spends four in the pipeline, so the cut-through decision of a ring frame comes at most five cycles later than with a two-stage pipeline.

Learning and replacement
------------------------

A learn request comes from the rule evaluation at the good end record of an interlink frame and waits in a four-entry queue. Slot 0 takes the oldest and reads its set, and slot 1 compares the four ways and writes.

- A way that holds the address and pair is refreshed (its stamp is set to the current tick).
- Otherwise the lowest-numbered free way takes the address, and a learn miss is counted.
- When all four ways are valid, the address is not stored, and both a learn miss and an overflow are counted.

The forwarding unit gives at most one learn per record taken from the table, and its record FIFO holds two, while the table serves one learn per record. The queue therefore never holds more than three learns, which ``a_learn_room`` checks. The last of them is written at most 17 cycles after its end record was evaluated, which gives the bound of the interface specification.

We never evict a live entry. A proxy node that loses its place would have its own frames forwarded round the ring again and its unicasts sent past the RedBox, while an overflowing newcomer only loses the sole-destination filter and originator removal, which the duplicate table's interlink bit covers for frames the RedBox itself sent.

Ageing
------

A tick counter advances every 2^20 core cycles (``PROXY_TICK_W``). The stamp of an entry is the tick of its last learn, and its age is the current tick minus the stamp, modulo 2^17. The scrubber reads one set in every slot 3, set 0 in the first round after reset and the next set in each round after, so every set is visited once every 128 cycles. The four ages are compared with ``PROXY_FORGET`` in slot 0 against a second tick counter that moves one cycle ahead of the first, and the expired ways are removed in slot 1. The removal therefore uses the tick of the cycle it takes effect in, and an entry lives between ``PROXY_FORGET - 1`` and ``PROXY_FORGET`` ticks after its last learn, plus at most 128 cycles. No learn writes between the scrubber's read and its removal, and a learn of the same way in slot 1 wins over it.

The forget time is at most 2^16 - 1 ticks, half the stamp range, and every entry is visited long before its age could wrap, so a live entry is never taken for a young one. When ageing is off (``PROXY_FORGET`` = 0), ages may wrap, and an entry kept that way can live up to 2^17 ticks longer than the forget time set later.

Clearing
--------

A pair is cleared in the cycle after the active mode of any of its three GMII ports changed, which is how a commit that changes the pair's mode or interlink role removes its entries. ``PROXY_CTRL`` clears all entries, one pair or one entry in the cycle after its write. A clear of all entries or of a pair marks every waiting learn of that pair as lost, including one that arrives in the same cycle, so a learn evaluated under the old mode never brings an entry back after the commit. A lost learn is still decided and counted, and its write leaves the way invalid. A clear of the written entry in the cycle of the write also wins. A learn wins over the scrubber.

Timing
------

The learn decision is the longest path of the table. It starts at the set register of the learn, reads the valid and pair bits of the set, compares the four addresses from the RAM and ends at the valid flops and the write ports of the three RAMs. The lookup compare and the ageing compare start at the RAM output and end at one register each. The runs below were on the tree of this note, the later ones after changes of the MAC and the tagger only, and measure the netlist before layout buffering at the slow corner. The spread between them is that of synthesis, not of the table.

.. list-table::
   :header-rows: 1

   * - Run
     - Worst path of the table
     - Macros
   * - ``make synth``, first run
     - +36.6 ps (learn set register to the valid flops)
     - 8 ``fakeregfile_128x64`` (5 for ``u_table``, 2 for ``u_view``, 1 for ``u_walk``)
   * - ``make synth``, second run
     - +297.6 ps (tick register), every other path of the table above that
     - the same
   * - ``make synth``, third run
     - -104.2 ps (learn set register to the valid flops, 82 loads), +420.1 ps with its heavy stages taken at 150 ps as layout buffering gives them
     - the same

Register view and supervision walk
----------------------------------

``u_view`` is read at ``PROXY_INDEX`` in every cycle. The valid and pair bits and the tick are registered in the same cycle, and ``rsp_proxy_if.view`` is formed from them and the RAM word in the next cycle, which keeps the sampling point of the interface specification (two cycles before the access phase).

The supervision generator reads the table through the ``walk`` modport. It presents ``walk_index``, ``u_walk`` is read at that index, and the valid bit, pair and address show in the next cycle. The walk never stalls learning, lookups or the scrubber. An entry written in the cycle of its read shows its old contents.

Checks and test
---------------

``rsp_fwd_proxy_chk`` asserts that a held output record is stable, that a record is taken in every slot 0 while the output is taken, that the table is ready at most once in four cycles, that a record taken is offered four cycles later, that a record is taken only while the table is empty or its output is taken, that end records carry no hit, that no address and pair is valid in two ways, that every valid entry sits in the set of its address, that a clear leaves no valid entry of its pair in the next cycle, that every overflow is also a learn miss, that no learn arrives while the queue is full, and that the tick that runs ahead is never more than one tick ahead. The checker keeps its own copy of the addresses from the write port, since the table holds them in RAM. The three handshake rules are also what the forwarding proof's stand-in for the table keeps to (Verification, section Formal proofs).

The unit testbench (``dv/unit/proxy``, run by ``make test-unit``) keeps its own table, written from the rules of the interface specification and the slot order above, with its own hash, and runs the table with a tick of 2^6 cycles. It drives random header and end records with random backpressure, learns from a pool of addresses of which two thirds fall into five sets so that those sets overflow, and mixes in pair, entry and full clears and mode changes on random ports. Learns are given only while its model of the queue holds fewer than three, so the queue is taken to its bound. Every output record is compared with its input, and both hit bits are compared exactly unless the reference table changed for that address while the record was in the pipeline. It then checks the record rate (750 records in 3,000 cycles), walks every entry through the register view after each kind of clear and after a mode change of port 5, and ages 40 entries with a forget time of three ticks while one address is refreshed. After each of those walks it reads every entry through the supervision walk port as well, one index per cycle. A directed part learns two addresses for pair 0 and looks up a unicast between them on port 4 (both hits), on port 5 (no hit) and on port 4 after a clear of pair 0 (no hit). The reference follows the scrubber's order of sets and slots as well, so lookups and learns that meet an entry near its expiry are compared exactly. The learn miss and overflow events are compared with the reference counts at the end.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - unit test, the simulator
     - 15,187 checks passed, 0 failed (8,824 exact lookups in the random part, 5,291 learn misses, 4,260 overflows, 1,536 view and walk reads, 3 directed interlink lookups)
   * - unit test, Verilator (``make test-unit-verilator ONLY=unit_proxy``)
     - 15,063 checks passed, 0 failed (8,825 exact lookups in the random part, 5,198 learn misses, 4,127 overflows, 1,536 view and walk reads, 3 directed interlink lookups)
