Best master
===========

``rsp_bmc`` runs the best-master selection of IEEE 1588 over the Announce messages of the six GMII ports and sets a state for each port. It keeps a small foreign-master table per port, qualifies its entries, compares the best entry of every port with the others and with this node's own dataset, and decides which ports are slaves. Following IEC 62439-3 Annex A, both ports of the pair that faces the grandmaster are slaves, so the servo takes the Syncs of both directions. The unit also limits the Announces that enter the comparison during a storm, and holds off claiming master after a grandmaster failure.

Announce generation, which uses the state of this unit, is not part of it.

Time in this unit is counted in ticks of ``BMC_TICK`` + 1 core cycles. Every time setting below is in ticks.

Foreign masters
---------------

An Announce record (``ptp_rec_t`` with ``msg_type`` Announce) is taken from a GMII port when the unit is enabled, the port's bit is set in ``BMC_PORTS``, its ``domain`` equals ``BMC_DOMAIN``, its sender's clockIdentity (``src_port_id[79:16]``) is not this node's clock identity, and the rate limit below lets it pass.

Each port keeps two entries. An Announce whose ``src_port_id`` matches an entry updates it. Otherwise it takes an empty entry. When both are full, it replaces the worse of the two (by the key below) only if it ranks above that entry, and is dropped otherwise. A dead sender leaves at its receipt timeout. An entry holds the sender's port identity, the Announce's dataset (priority1, clockClass, clockAccuracy, offsetScaledLogVariance, priority2, grandmasterIdentity, stepsRemoved), a count and the tick it was last heard.

- The count is 1 for a new entry. An update within ``BMC_QUAL_TICKS`` of the last one adds one, up to 3. A later update sets it to 1.
- An entry is qualified when its count is at least 2 and it was heard within ``BMC_TIMEOUT_TICKS`` (the Announce receipt timeout).
- An entry not heard for ``BMC_TIMEOUT_TICKS`` is removed by the next sweep.

Rate limit
----------

Each port has a token bucket of at most ``BMC_BUCKET_SIZE`` tokens. A bucket gains one token every ``BMC_BUCKET_TICKS`` ticks, and a token that finds it full is lost. ``BMC_BUCKET_TICKS`` 0 gives a token every tick, as 1 does. At the reset values (ticks of 100 µs and 2,500 ticks per token) a bucket gains four tokens a second. The buckets are filled to their size while ``ENABLE`` is clear, and a write to ``BMC_BUCKET`` adds no tokens. A bucket that holds more than a new, smaller size is cut to it in the next cycle, whatever Announce arrives then. The limit applies only to new senders that would not lead the port's table:

- An Announce whose sender holds one of the port's entries passes without a token, even when its dataset has become worse.
- An Announce that ranks above every entry of the port passes without a token. This is always the case on an empty table.
- Any other Announce uses a token. When the bucket is empty it is dropped from the comparison and counted in ``BMC_RATE_DROPS``.

A storm of worse senders with changing identities is therefore held to the bucket's rate, while the senders already in the table, the live grandmaster among them, keep their entries fresh. It can neither push the best sender out of the table nor starve it of tokens. A better master first heard during a storm is taken at once. The forwarding of Announces is never affected.

Comparison
----------

The datasets are ranked by one key, lowest best:

    {priority1, clockClass, clockAccuracy, offsetScaledLogVariance, priority2, grandmasterIdentity, stepsRemoved, sender portIdentity, receiving port number}

The first six fields give the comparison of two grandmasters in IEEE 1588. When the grandmaster is the same, the fewer steps win, then the lower sender identity and then the lower receiving port, which stands in for the standard's topology comparison. This node's own dataset D0 uses the ``BMC_*`` dataset registers and the node's clock identity as grandmasterIdentity, and it is compared with the best foreign entry on the first six fields only.

The node's clock identity is the active pair of the ``CLOCK`` registers, or the EUI-64 of port 0's active node address while that pair is zero (interface specification, section Clock identity registers). The top registers it once and gives it to this unit, peer delay, the generator and the servo as a port of their own (``clock_id``). A change applies to the Announces taken from the cycle after it reaches the unit and to D0 at the next sweep. Entries already in the table stay until they time out, so the node's own Announces of the old identity that are still on their way are taken as foreign. They come once per Announce interval at most, are never qualified and time out.

Every ``BMC_SWEEP`` + 1 ticks a sweep reads the 12 entries one per cycle. The first pass finds the best qualified entry (Ebest) and removes entries that timed out. The second pass marks every port that holds a qualified entry from Ebest's grandmaster. The decision follows the second pass.

Port states
-----------

.. list-table::
   :header-rows: 1

   * - Decision
     - Port states
   * - Ebest exists and is better than D0
     - SLAVE: Ebest's port, and the other ring port of its pair when that port holds a qualified entry from the same grandmaster. PASSIVE: every other port in ``BMC_PORTS``.
   * - no Ebest, or D0 better, and ``SLAVE_ONLY`` clear
     - MASTER on every port in ``BMC_PORTS``, once this decision has held for ``BMC_HOLDOFF_TICKS``
   * - no Ebest, and ``SLAVE_ONLY`` set
     - LISTENING on every port
   * - port not in ``BMC_PORTS``
     - DISABLED

After reset every port is DISABLED. When ``ENABLE`` is set, the ports in ``BMC_PORTS`` stay DISABLED until the next sweep applies its decision, and are LISTENING from then until the first decision after ``BMC_TIMEOUT_TICKS``. The tick counter and the sweep count run from core reset and are not restarted by ``ENABLE``. With ``BMC_TICK`` and ``BMC_SWEEP`` unchanged since reset, sweep m applies its decision m x (``BMC_SWEEP`` + 1) x (``BMC_TICK`` + 1) + 39 core cycles after core reset ends, so the ports leave DISABLED at most (``BMC_SWEEP`` + 1) x (``BMC_TICK`` + 1) core cycles after the enable, 10 ms with the reset values. A port changes state at most once every ``BMC_HOLDOFF_TICKS`` while it stays in service. It becomes DISABLED at once when it leaves service, and it leaves DISABLED at the next sweep when it is put back, however recent its last change. A decision that a port may not follow yet waits until it may, and the latest decision is then taken. So during an Announce storm no port changes state more than once per holdoff.

The unit gives the servo its slave ports and grandmaster, and the generator the flag that this node is grandmaster (every port in ``BMC_PORTS`` is MASTER).

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``state[p]``
     - DISABLED, LISTENING, MASTER, SLAVE or PASSIVE
   * - ``slave_ports``
     - ports in SLAVE state
   * - ``gm_id``
     - grandmasterIdentity of Ebest while any port is a slave
   * - ``grandmaster``
     - this node is grandmaster

Counters: Announces compared, Announces dropped by the rate limit, port state changes, grandmaster changes.

Timing
------

A record updates its port's entries in one cycle, so all six ports take an Announce in every cycle. The rate limit uses the two key compares that place a new sender in the table, so it adds no compare to that cycle. The sweep compares one 211-bit key per cycle against the running best, split into three chunks whose less-than and equal flags are registered before they are combined, so a pass of 12 entries takes 14 cycles and a whole sweep under 40. The token buckets and the state timers are per-port counters.

Verification
------------

The unit testbench in ``dv/unit/bmc`` drives Announce records on all six ports from a set of periodic sources and keeps its own model of the table, the key order and the decision. After each change of the sources it waits for the timeout, the claim holdoff and one held-off port change, and then checks every port state, the grandmaster identity and the grandmaster flag against the model. Its cases are a grandmaster seen on both ports of pair 0, a better grandmaster appearing on pair 1 and failing again, a grandmaster behind an interlink, the failure of every grandmaster (the claim must come no earlier than the timeout plus the holdoff), a storm of eight backup masters on every port at one Announce per tick each (some must be dropped by the buckets, and the best backup must win once the storm calms), a slave-only node, and ports taken out of service.

The model takes each record only when the unit did not drop it, and it counts as a failure every drop of an Announce whose sender is in its table or that ranks above every entry. Further cases cover the rate limit:

- a better master on pair 0 with a bucket of two tokens refilled once per Announce interval, and four worse senders of changing identity at one Announce per tick on the same ports (pair 0 must stay SLAVE to it at every tick for 60 ticks, and the new senders taken must stay within the bucket),
- a better master first heard during that storm, which must be followed within two intervals, and its priority then lowered below the first master, whose entry must follow at once,
- two relays of the first master's dataset with a lower and a higher sender identity,
- a bucket of no tokens, where the first sender fills the empty table, a better newcomer is taken and every Announce of a worse newcomer is dropped,
- a bucket size lowered from 8 to 1 in the cycle that an Announce of a new sender arrives, after which no bucket may hold more than one token,
- the refill rate, with an Announce of a new sender on port 0 in every cycle behind two better entries. Once the bucket is empty, consecutive Announces taken must lie exactly ``BMC_BUCKET_TICKS`` ticks apart (one tick for 0), over 4 to 20 tokens at each of eight settings. These cover ticks of 1 to 100 cycles and the reset tick of 40,000 cycles, and ``BMC_BUCKET_TICKS`` 0, 1, 4, 7, 20 and the reset value 2,500.

A monitor checks that no port changes state twice within the holdoff. ``rsp_bmc_chk`` checks the same limit, that no bucket holds more than its size from the cycle after the size settled, that two refills lie ``BMC_BUCKET_TICKS`` ticks apart while that setting holds, that an Announce from a sender in the table or ranking above every entry is never dropped, that any other Announce is taken only with a token, that slaves are in service, and that a node is never grandmaster and slave at once.
