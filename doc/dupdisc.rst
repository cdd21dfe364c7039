Duplicate table
===============

``rsp_dupdisc`` holds the duplicate table of the node: four ways of 1,024 entries, each way a single-port RAM behind ``rsp_ram_sp`` and indexed by its own hash of the key. One lookup-update pipeline serves every request from forwarding and the scrubber walk. A request reads the set in all four ways, decides in two register stages, and writes one entry back. Responses come back in request order, each with its request's tag.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rsp_dupdisc.sv``
     - holding register, issue, the four ways, compare and update stages, init phase
   * - ``rsp_dupdisc_walk.sv``
     - age unit counter, scrubber walk, sweep handshake, starvation guard
   * - ``rsp_dupdisc_hash.sv``
     - set index of a key in one way
   * - ``rsp_dupdisc_h3_pkg.sv``
     - the hash rows, written by ``gen_hash.py``
   * - ``rsp_dupdisc_pkg.sv``
     - entry layout and the port-state rules
   * - ``rsp_dupdisc_chk.sv``
     - bound assertions

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``dup_i``
     - server
     - requests (``dup_req_t``) with valid and ready, responses (``dup_rsp_t``) with valid only
   * - ``forget_time``
     - in
     - forget time in age units, used as it stands for every request and walk step
   * - ``sweep_req[d]``
     - in
     - remove entries of domain ``d`` whose epoch differs from ``sweep_epoch[d]``, held high until ``sweep_done[d]``
   * - ``sweep_epoch[d]``
     - in
     - the epoch of domain ``d`` to keep, stable while ``sweep_req[d]`` is high
   * - ``sweep_done[d]``
     - out
     - high from the end of the sweep while ``sweep_req[d]`` stays high, gated by it without a register
   * - ``init_done``
     - out
     - the table is clear and requests are taken
   * - ``evict``
     - out
     - one-cycle pulse with the response of a request that evicted a live entry

Parameters are ``SET_W`` (10), ``AGE_SHIFT`` (14, so an age unit is 2^14 cycles) and ``WALK_STARVE`` (16). Only the defaults are shipped. The unit testbench also runs ``AGE_SHIFT`` = 0 so that the age stamp wraps within a run.

Entries and keys
----------------

An entry is 104 bits:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - entry in use
   * - ``key``
     - 69
     - ``dup_key_t`` in full: source, sequence number, PTP flag, path
   * - ``domain``
     - 1
     - domain of the request that allocated it
   * - ``epoch``
     - 2
     - epoch of that request
   * - ``stamp``
     - 17
     - age unit of the allocation
   * - ``state``
     - 7 x 2
     - ``port_state_e`` of each port

The key is never truncated, so two keys share an entry only when they are equal.

Each way has its own H3 hash. The set index in way ``w`` is the XOR of the rows ``Q[w][i]`` of every key bit ``i`` that is set, where bit 0 is ``path[0]`` and bit 68 is ``src[47]``. A row is 10 bits wide, and a table with a smaller ``SET_W`` takes the low bits of each row. The rows come from the SplitMix64 generator as follows.

- The state starts at the seed ``0x5253504853520001``.
- Each draw adds ``0x9E3779B97F4A7C15`` to the state modulo 2^64. The output is the new state with ``z = (z xor (z >> 30)) x 0xBF58476D1CE4E5B9``, ``z = (z xor (z >> 27)) x 0x94D049BB133111EB`` and ``z xor (z >> 31)`` applied in turn, modulo 2^64.
- The rows are drawn for way 0, bits 0 to 68, then for ways 1, 2 and 3. Each row is the low 10 bits of one output. A draw that gives zero is discarded and drawn again, so every key bit moves the index in every way.

``gen_hash.py`` writes the rows into ``rsp_dupdisc_h3_pkg.sv`` (``make hash``) and, with ``--check``, fails when the file differs from what the seed gives (part of ``make lint``). It also refuses the seed unless every key that differs from another by all ones in two whole 16-bit or 10-bit chunks (counted from bit 0) falls into another set in every way. Because the hashes are linear, two keys share a set in all four ways only when their difference lies in a space of 2^29 differences that no chunk pattern or single bit reaches.

Every index bit is an XOR of about 35 key bits, a tree of six levels between the request register of forwarding and the holding register of the table.

Requests
--------

A request finds a live entry when one has its key, domain and epoch and an age of at most ``forget_time``. The age is the current age unit minus ``stamp``, modulo 2^17. On a hit the port states of that entry are updated. On a miss a new entry is made with every port clear and the current unit as its stamp, and the request is applied to it. A hit does not renew the stamp, so an entry is forgotten between ``forget_time`` and ``forget_time`` + 1 age units after the first copy of its frame.

.. list-table::
   :header-rows: 1

   * - Kind
     - Effect on the port states
     - ``grant``
     - ``defer``
   * - HDR
     - ``cand`` ports that are clear become provisional, then ``arrival`` becomes provisional if ``arrival_set`` and it is clear
     - those ports, ``arrival`` included
     - ``cand`` ports that are provisional or sent-errored
   * - END
     - ``confirm`` ports that are provisional become firm, then ``arrival`` becomes firm if ``arrival_set``, then ``cand`` ports that are clear or sent-errored become firm
     - the last group
     - ``cand`` ports still provisional after the first two steps
   * - REG
     - ``cand`` ports that are clear become firm
     - those ports
     - none
   * - UNDO
     - ``confirm`` ports that are provisional become sent-errored
     - none
     - none

An UNDO that misses changes nothing and allocates nothing. An END that misses (its entry was evicted or forgotten) allocates like any other miss, so its arrival port is not granted even when it is in ``cand``. ``hit`` reports whether a live entry was found.

A miss places the new entry in the first way (lowest number) that holds no live entry for this request: an invalid entry, an entry older than ``forget_time``, or an entry of the same domain with another epoch. Entries of the other domain keep their way. When every way is taken, the oldest entry is replaced (the lowest way on a tie) and ``evict`` pulses. The request is never refused.

Pipeline and timing
-------------------

A request accepted on ``dup_i`` waits in a holding register with its four set indices. Requests issue only in even cycles of a free-running slot phase, so reads and write-backs never meet on a RAM port:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - t
     - issue: read the set in all four ways, latch the current age unit
   * - t+1
     - compare: key match, age, liveness and free way for each way
   * - t+2
     - update: pick the way, apply the port-state rules, build the response
   * - t+3
     - write-back of one way, ``rsp_valid`` and ``evict``

A request whose index in any way equals that of the request between its read and its write-back waits one slot, because it would otherwise read the set before that write. There is no other stall and no bypass. The scrubber walk issues in slots where the holding register is empty. After 16 client issues in a row while a walk is running, the walk takes the next slot. A walk therefore ends within 2 x 1,024 x 17 cycles under any load, plus one slot each time it meets the index of the request ahead.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - issue rate
     - one request every 2 cycles, one every 4 cycles when each meets the one ahead
   * - acceptance to ``rsp_valid``
     - 4 to 10 cycles
   * - offer to acceptance
     - within 7 cycles, when the request ahead still waits in the holding register
   * - init phase
     - ``init_done`` rises with the 1,024th rising edge of ``clk`` after ``rst_n`` is high

With 64-byte frames on all seven ports forwarding asks for two requests per port every 269 cycles, about one every 19 cycles, which uses a tenth of the issue slots.

Ageing, walk and sweeps
-----------------------

The age unit counter starts at zero when ``rst_n`` rises and advances once per age unit. The stamp has 17 bits. The largest forget time (65,535 units) is therefore under half of its wrap, and an entry older than that would look young again only after another 65,537 units. The walk removes it long before that. A walk visits every set index once in all four ways and clears each entry older than ``forget_time``. A walk starts at every age unit when none is running.

A sweep is a walk that also clears entries of the swept domain whose epoch is not ``sweep_epoch[d]``. A sweep requested while a walk runs starts when it ends, so ``sweep_done`` rises at most two walk lengths after ``sweep_req``. The handshake is four-phase: ``sweep_done[d]`` stays high until ``sweep_req[d]`` falls, and the table starts no new sweep of ``d`` until then. A request that falls before ``sweep_done[d]`` rises withdraws nothing, because the sweep still runs to its end, but it is not answered.

Reset
-----

Core reset clears every control flop and loses the requests in flight without responses. During reset and the init phase ``req_ready`` is low. The init phase writes an invalid entry to each of the 1,024 indices of all four ways, one index per cycle, then raises ``init_done``. The first request can be accepted in the cycle ``init_done`` is high.

Decisions
---------

Where the specification is silent we chose:

- A header request marks its arrival port only when the port is clear, and reports the mark in ``grant``. Forwarding keeps it with the other header grants, so the copy's own END confirms it and its UNDO turns it sent-errored. Only QuadBox frames ask for the mark, because only there can a copy come back round another path while the first copy is still being received.
- An UNDO leaves a firm port firm. The other copy's good end may have set that port as its arrival port in the meantime, and that copy then needs nothing more.
- An END grants a candidate only if it is clear or sent-errored at that time. A candidate that another copy still holds provisional is returned in ``defer``, and forwarding asks again with an END of those ports alone (no ``confirm``, no arrival) after a later end-time request has passed the table. Copies of one frame have the same length, so this only happens when both copies start within a few nanoseconds and the later one ends first. The table keeps no record of the waiting copy, so an eviction or the forget time in between cannot leave it waiting.
- Copies of one frame on both sides of a commit that changes the epoch are treated as two frames, and each can be delivered and forwarded once. Entries of an earlier epoch never discard a frame, and the requirement only covers ports untouched by the change.
- An entry of the same domain with another epoch counts as free, whichever epoch is newer. During a commit a request of the new epoch can therefore take the way of an old-epoch entry, and an old-epoch end request whose entry went this way allocates again. Both only affect frames of the domain being committed.
- The walk uses idle slots only, apart from the starvation guard. A walk that can take a slot while forwarding holds a request can starve that request.

Models
------

Two Murphi models in ``dv/model`` are run by ``make model``, which also runs each with one rule of the design removed and expects a counterexample. Run times were measured on this machine while other jobs shared it.

.. list-table::
   :header-rows: 1

   * - Model
     - Checks
     - States
     - Time
   * - ``dup_msg.m``
     - each frame reaches every host once, never twice out one port, never back to the originator, a first good copy is never refused at the host, no deadlock, no message a port does not expect
     - 1,465,697
     - 15 s to 120 s
   * - ``dup_pipe.m``
     - pipelined table equals a table updated at issue (hit, grant, defer, eviction, contents), no entry of the old epoch after a sweep, no request waits more than 7 cycles
     - 17,820,728
     - 25 s to 262 s

``dup_msg.m`` holds a ring of three nodes and, as a second start state, a PRP pair of one sender and one receiver. The host of node 0 sends two frames with the same source and different sequence numbers. Links carry the header and the end of each copy as separate messages, so cut-through is modelled. One copy can be corrupted, either at its end or in its header, and a corrupted header gives a key that no node has seen. Node 1 takes one commit that makes it an HSR-SAN RedBox and advances its epoch, and the sweep follows when its ports have no frame of the old epoch. A good end whose deferred port is still provisional waits and asks again once that port is no longer provisional, and the run only ends when nothing waits. The model leaves out eviction and ageing (each node's table has room), PTP frames, QuadBox and PRP conversion, queue credits and commits on the PRP pair. In a ring node the copies from the two sides never want the same port, so the model cannot reach a waiting good end. That case needs a port that two ingress ports both forward to, as in a QuadBox, and the unit tests ``deferred_end`` and the forwarding tests of parked decisions cover it.

``dup_pipe.m`` holds the pipeline cycle by cycle with two ways of two sets, three keys (keys 0 and 1 meet in way 0, keys 0 and 2 in way 1), two ports, one domain and one commit. The client makes up to three HDR, END or UNDO requests, where an END confirms its port and asks for the other one, and the walk and its starvation guard (after 2 client issues) compete for the slots. Age units tick only between walks, the forget time is one unit and the stamp wraps at 4. It leaves out REG, the arrival bit and the second domain.

What the models found, and the tests that now cover each case:

.. list-table::
   :header-rows: 1

   * - Finding
     - Test
   * - The good copy's arrival can make a port firm while the corrupt copy holds it provisional, so UNDO must change provisional ports only.
     - ``undo_against_good``
   * - Copies on both sides of a commit are delivered once per epoch, so twice in all.
     - ``epochs``
   * - If UNDO cleared the port instead of marking it sent-errored, a copy with a corrupted header would be sent again out the same port on its next round.
     - ``kinds``, ``undo_against_good``
   * - Without the index stall, a request meeting the one ahead in way 0 reads the set before its write and overwrites that entry.
     - ``index_meet``
   * - A walk allowed to take slots while forwarding holds a request starves that request.
     - ``throughput`` and ``line_rate``, where walks run throughout and the checker bounds every wait
   * - A good end that finds a deferred port still provisional refuses it for good, so the port misses the frame when the other copy ends errored later.
     - ``deferred_end``

Verification
------------

The unit testbench in ``dv/unit/dupdisc`` drives random and directed requests and checks every response and every ``evict`` pulse against its own reference of the table, written from this note. The reference draws the hash rows from the seed above with its own generator, and every accepted request's four set indices are compared with it. It runs in the simulator and in Verilator (``--binary --timing --assert``) from ``dv/unit/dupdisc/tb.f`` with top ``tb``. The random tests draw from a generator of their own, so both simulators see the same requests. Keys that share their set in every way, which the tests that fill one set need, are found by Gaussian elimination over the reference rows.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``init``
     - ``req_ready`` low for 1,024 cycles, a request offered during init taken in the first cycle after it
   * - ``kinds``
     - each request kind, domains, epochs, keys that differ only in high source bits
   * - ``index_meet``
     - two requests meeting in way 0 back to back, and the two-cycle issue rate otherwise
   * - ``copies_one_set``
     - copies on both ring ports of four frames whose keys share every set, one host delivery each
   * - ``undo_against_good``
     - corrupt and good copies of one frame in every order above
   * - ``header_mark``
     - a header request's arrival mark granted on a new key, a later copy held for the marked port and refused after a good end or granted after an UNDO, and no mark on a port that is not clear
   * - ``deferred_end``
     - two copies on ports 0 and 1 of a four-port domain, the good end of the second deferred while the first holds ports 2 and 3, its retry granted after the first copy's UNDO, refused after its good END, deferred again before either
   * - ``overflow``
     - eviction of the oldest, expired and old-epoch ways reused first, other-domain entries kept
   * - ``ageing``, ``age_wrap``
     - liveness at the forget time, across the stamp wrap and after a whole wrap
   * - ``default_unit``
     - ageing with the shipped age unit of 2^14 cycles
   * - ``epochs``
     - four commits back to back with a maximum-size frame in flight at each, sweeps, the epoch wrapping to 0
   * - ``throughput``, ``line_rate``
     - 400 independent requests back to back, 64-byte frames on seven ports
   * - ``walk_under_load``
     - a sweep ends within two walk lengths while forwarding offers a request every cycle
   * - ``hash_spread``
     - 101 keys: a base key, keys that differ from it by all ones in two 16-bit or two 10-bit chunks, and keys that differ in one bit. Each falls into another set than the base key in every way, no two share a set in all ways, every way spreads them over at least 89 sets, and in the table every first copy is granted with no eviction and every key is still found afterwards
   * - ``random_seed1`` to ``3``
     - 3,000 random requests each on 48 keys, six of them in one set
   * - ``reset_mid_traffic``
     - core reset with requests in flight, first request after init

Results:

.. list-table::
   :header-rows: 1

   * - Measure
     - Result
   * - tests passed in each simulator
     - 20 of 20
   * - issue rate, 400 independent requests back to back
     - 846 cycles, the walk taking one slot in 17
   * - worst response time at line rate, from the request being offered
     - 7 cycles
   * - worst wait from offer to acceptance over all tests
     - 5 cycles
   * - random tests, seeds 1 to 3
     - 4,102 hits, 4,898 misses, 310 evictions, all as the reference
   * - sweep under full load
     - 69,460 cycles, against the bound of 69,648
   * - synthesis at the slow corner, ``SET_W`` = 4 with the ways in flops
     - 2.5 ns met with 131 ps to spare by the layout estimate, with the earlier XOR-fold hashes (not run again with the H3 hashes)

The bound checker ``rsp_dupdisc_chk`` asserts the handshake (ready low before ``init_done``, requests held while not taken, the four-phase sweep), the init length, responses in order with their tags, issue only in read slots, one request between read and write-back with distinct indices, the waiting bounds, and the walk bound. It follows one key at a time through its allocations, write-backs and removals and asserts the two delivery rules for it, once as concurrent properties and once in the one-expression form that the proofs will take:

- a request for the followed key that finds no live entry gets no hit and every candidate port, so a first copy is never discarded;
- while the followed entry is live, the host port is granted at most once.

The follow starts from a fresh allocation and moves to a new key when the followed one has been idle and dead for 4,096 cycles. Over the unit tests the first rule is checked 51 times, a live entry is found 53 times, and a repeated host grant is checked 31 times. The concurrent properties are left out when ``FORMAL`` is defined, so the proof tools read the checker as it is. Both rules are also checked on a small table by bounded proofs, as the verification document describes in its section Formal proofs.
