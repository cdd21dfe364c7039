Design review
=============

The architecture was reviewed before design work by readers who had no part in it and had only the requirements and the plan. They worked concrete cases through it and reported the faults they could show. A second reading of the plan later added the cases marked R. Each row gives the failing case, its severity, the fix now in the design, and the test or run that covers it. A row whose cover is not yet in the suite says so.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - A pair is committed from HSR to PRP just as a tagged frame ends. Its end-time decision runs after the swap, so the host gets the tagged frame and the copy from the other port is delivered again.
     - major
     - Every frame carries the index of the set it started under, and decisions and epoch use that set. A port keeps its old set until the last such frame has had its end-time decision.
     - ``prp_commit_end`` (HSR to PRP commit swept across the end of a tagged frame), ``apb_commit``, ``commit_every_rx_cycle`` and ``commit_rx_other_copy`` (a commit in every core cycle of a frame's reception), ``commit_every_tx_cycle``, ``commit_every_tx_cycle_256`` and ``commit_tx_cut_256`` (a commit in every core cycle of a transmission)
   * - DR2
     - PRP with the host stalled. Copy A is granted to the host, the host list is full, and the copy is dropped at enqueue with the host bit set. Copy B is then discarded and the frame is lost.
     - major
     - Queue credits are checked and reserved before the table is written. A port refused by a full queue gets no bit.
     - ``prp_host_stalled``, and ``ring_host_backpressure`` for HSR copies on both ring ports
   * - DR3
     - After a core reset alone, the free lists hold stale links, and two frames share a cell.
     - critical
     - An init phase after core reset threads the link RAM and the queue pool and clears the frame status and table valid bits. Ports are closed until it ends.
     - ``review_reset_core``, ``reset_core``, and the core reset phase of ``unit_bufq``
   * - DR4
     - A RedBox changed to HSR node keeps its proxy entries, so a former SAN is dropped as originator.
     - major
     - Proxy entries carry their pair, and a commit that changes the pair's mode or interlink role clears them.
     - ``redbox_dr4`` (HSR-SAN RedBox committed to HSR node, then ring traffic from the former proxy node), ``redbox_smoke``, ``unit_proxy``
   * - DR5
     - A bit error corrupts the sequence number of a cut-through copy and its key blocks the real frame. A corrupt copy at the meeting node stops the good copy.
     - major
     - An errored end turns the header-time grants into sent-errored states, which never block a good copy. The arrival bit is set only at a good end.
     - ``review_corrupt_copy``, ``ring_corrupt_header``, ``ring_bad_fcs_cut``, and the undo tests of ``unit_dupdisc``
   * - DR6
     - The second Sync copy hits the host bit and never reaches the clock units.
     - major
     - PTP records go from every classifier straight to the PTP units, per copy and port.
     - ``oc_sync_pairs`` (both copies of every Sync from an HSR ring are combined by the servo, and a Sync from one direction is used alone), ``oc_accuracy``, ``step_both_copies`` (both copies of every Sync converted, each on its own port, and an orphan Follow_Up counted on each ring port), ``pdelay_peers`` (every GMII port answers and measures)
   * - DR7
     - A RedBox or QuadBox grandmaster sends Announce and Sync only on its ring pair.
     - major
     - Generator frames go to every GMII port in MASTER state, in that port's format.
     - ``bmc_ring`` (an HSR node that becomes grandmaster after a failure sends Announce and Sync on both ring pairs, tagged, and on both interlinks, untagged), ``bmc_redbox_gm`` and ``bmc_redbox_gm_prp`` (an HSR-SAN or HSR-PRP RedBox takes over from a failed grandmaster, tags its messages into the ring and sends them untagged on its interlink, and a ring slave and a slave behind the interlink follow it within 1 µs); no test has a QuadBox become grandmaster, whose generator sends to each pair with a MASTER ring port as ``bmc_ring`` shows for an HSR node
   * - DR8
     - A local flood fills the quota and the generator's frames are dropped.
     - major
     - Cells reserved for the generators outside the local quota, and generator frames scheduled ahead of local frames.
     - ``gen_flood`` (a grandmaster's host floods both pairs: no Sync or Announce is lost or late, and a Sync on a ring port waits behind at most one local frame)
   * - DR9
     - Both pairs deliver 64-byte multicast to the host faster than one slot serves it.
     - major
     - The host has two read and two write slots, and idle slots go to the host.
     - ``review_host_rate``
   * - DR10
     - One metadata word cannot hold the Follow_Up values.
     - major
     - Four metadata words reserved in the head cell.
     - ``step_ring`` (two-step Syncs converted at every node of a ring of four, correctionFields of either sign next to a carry, preciseOriginTimestamps across a seconds rollover above 2^32 s)
   * - DR11
     - Back-to-back commits let a late end-time request of an old epoch write after the sweep, and the epoch wraps onto it.
     - major
     - The sweep starts only after every port of the domain retired its old set, and the next commit waits for it.
     - ``review_commit_sweep`` and the back-to-back commit test of ``unit_dupdisc``
   * - DR12
     - A coarse frequency step of the residence counter adds 3 ns to a Sync held 1 ms.
     - minor
     - 32 fraction bits below the correctionField unit.
     - ``tc_accuracy`` (two-step Syncs held up to 1 ms on a core clock 37.3 ppm fast with ``FREQ_ADJ`` correcting it), ``tc_sync_check`` (the same up to 100 µs), ``step_timeouts`` (a Sync held 0.98 ms converted)
   * - DR13
     - A one-step Sync waited for word 6 and came close to the latency limit.
     - minor
     - The header record of a PTP frame comes after the flags field.
     - ``latency_idle`` measures one-step Syncs with and without VLAN
   * - R1
     - A corrupt short frame whose source address no node owns is forwarded again on every pass round the ring, because the undo frees its key.
     - major
     - Errored ends mark sent-errored states, and a later copy that meets one is held until its own FCS is known.
     - ``review_short_loop``, ``ring_corrupt_short``, and the model ``dup_msg`` with the sent-errored rule removed
   * - R2
     - PTP frames through an HSR-PRP RedBox share keys with data frames of the same source, and sampled values are discarded.
     - major
     - PTP keys carry a PTP flag and the path identifier.
     - ``redbox_r2_sv`` (a PRP grandmaster's Syncs and sampled values with equal source and sequence number through two HSR-PRP RedBoxes)
   * - R3
     - In a QuadBox a corrupt first copy holds the good copy out of the other ring.
     - major
     - Header-time grants are provisional. A good copy refused only by provisional or sent-errored states is sent store-and-forward after its own good end.
     - ``quadbox_r3`` (a corrupt first copy cut after 200, 700 and 1,300 bytes), ``quadbox_return`` (a copy back round the other ring while the first, good or corrupt, is still received) and ``quadbox_park`` (three decisions waiting at once, each long copy good or corrupt)
   * - R4
     - Separate sequence counters per pair make two QuadBox frames from one source share a key.
     - major
     - One sequence counter per node for both pairs.
     - ``review_seq_counter``, ``quadbox_r4`` (two boxes on the same two rings, whose own hosts send on both pairs, every frame counted at the cut-off node) and ``quadbox_host_both`` (a box's host frame leaves all four ring ports under one sequence number)
   * - R5
     - In RedBox modes host frames never reach the node's own interlink.
     - major
     - Redundant host frames also go to the interlink, untagged for a SAN or with a trailer for PRP.
     - ``redbox_host_interlink``, and the RedBox hosts' frames in ``redbox_san_ring``, ``redbox_prp_pair`` and ``redbox_smoke``
   * - R6
     - A held Sync that times out has already set table bits that block the good Sync from the other side.
     - major
     - The table request of a held Sync is made when its Follow_Up releases it, with the set and epoch saved with the frame.
     - ``step_lost_follow_up`` in HSR node mode, with the host in place of the interlink, ``step_interlink_lost`` (a RedBox whose ring Sync loses its Follow_Up on one side sends the other side's copy to the interlink once, and a Sync from the interlink that loses its Follow_Up takes no number and leaves no state), ``step_interlink``

10 Gb/s interlink
-----------------

The plan for the XGMII attachment of port 4, with its wider buffer rows and one quota per local source, was read the same way before its design work, across ordinary operation, limits and errors, and budgets. It gave four findings.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR14
     - A buffer round stretched to 24 slots of 60 ns lets the slot wait of each GMII word drift by 4 ns a word and wrap by 56 ns. For about one Sync in five, the word with the correctionField of a cut-through one-step Sync then reaches the transmit MAC too late, and the Sync leaves with a bad FCS.
     - major
     - The round stays 16 slots of 40 ns, and every GMII slot keeps its position. Rows become 128 bits, so port 4 gets its bandwidth from width and from idle GMII slots.
     - ``tc_xg_phase`` (one-step and two-step Syncs cut through the ring with their arrival phase placed in every 0.5 ns bin of the 40 ns round, port 4 and pair 1 at line rate, no underrun), ``tc_xg_check``, ``tc_accuracy_xg`` (``make tc-accuracy``), ``latency_xg_idle`` and ``latency_xg_load`` (``make latency``)
   * - DR15
     - Port 4's own slots carry 1.07 times its line rate only with idle slots of other owners that were never counted. A 69-byte frame needs 6 slots in 71.2 ns, and an untimed frame started with one row in the transmit FIFO underruns on the spread of the slots.
     - major
     - The idle share is bounded from the GMII line rate (at least 1.9 idle slots each way a round), giving port 4 at least 3.9 slots a round against 3.37. Port 4 at 10 Gb/s passes on only whole frames from a 256-word output FIFO, and everything after it runs at a word per core cycle.
     - ``xg_line_rate`` (port 4 both ways at every length from 64 to 128 bytes and a spread up to 1,522 beside the five GMII ports at line rate, interlink to host, host to interlink and ring to interlink, nothing admitted lost, no underrun), the 10 Gb/s phases of ``unit_bufq``, ``xg_sync_burst``, ``redbox_san_ring_xg``, ``redbox_prp_pair_xg``
   * - DR16
     - An HSR-SAN RedBox with port 4 sending 3 Gb/s towards its 1 Gb/s ring keeps the shared local quota full, so the host never sees room for a maximum-size frame and port 5's frames to its idle ring are dropped at admission.
     - major
     - One quota per local source (port 4, port 5, host), and host room against the host's own quota. The generator reserve stays outside all three.
     - ``xg_quota_flood`` (a 10 Gb/s flood from port 4 towards pair 0 while the host and port 5 send to pair 1, every host and port 5 frame delivered, port 4's excess in its ``DROP_QUOTA``), the phases ``quota_source`` and ``quota_cell`` of ``unit_bufq``
   * - DR17
     - During a long remote fault the 10 Gb/s transmitter sends fault or idle and raises no transmit events while the core keeps feeding it. The rewriter's owed events time out and are cleared, and after the fault each Sync or Pdelay_Resp is paired with the event of the frame before it, with a good FCS.
     - major
     - While fault or idle is sent, frames that reach the transmitter are drained whole at line rate, counted, and each still raises its transmit events.
     - ``xg_fault`` (local and remote faults, short and long, starting in mid-frame and between frames, with Syncs, Pdelay exchanges and host frames queued for port 4, every correctionField and link delay within its bound afterwards), the drain and fault checks of ``unit_xmac``

Faults found in release 1.1
---------------------------

Release 1.1 was read again against the interface specification by working concrete cases through its RTL and constraints, with errors and resets in mid-operation. Each row below was shown by a failing run or by a cycle-level case before it was mended.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR18
     - An HSR-tagged frame with a good FCS whose LSDU size is wrong is errored for the node, but its cut-through copy leaves with a regenerated good FCS, so a truncated frame circulates until its originator removes it. QuadBox copies into the other ring do the same.
     - major
     - The classifier holds the eof word until the LSDU compare is done and sets ``err`` on it, so the buffer, the transparent clock and the transmitter see the frame as errored. The classifier's checker asserts that the eof ``err`` of every frame matches its end record.
     - ``lsdu_cut_through`` (HSR node with and without cut-through, HSR-SAN RedBox, QuadBox), ``unit_classifier``
   * - DR19
     - A live better grandmaster announces on a pair while a storm of worse senders of changing identity fills the port's token bucket. The better master's own Announces are dropped with the rest, its entry ages out and the pair leaves SLAVE.
     - major
     - An Announce of a sender already in the port's table, or one that would rank above every entry of the port, passes without a token. Only new senders that would not lead spend tokens or are dropped.
     - ``bmc_storm_live_gm``, the storm cases of ``unit_bmc`` and its checker's assertions on the rule
   * - DR20
     - A transmit reset drops a Sync that the rewriter has counted as owing an event. The next Sync is paired with the lost event, the MAC runs dry on the held correctionField words and sends a runt, and the port stalls for the 8,192-cycle event timeout.
     - major
     - The rewriter takes the egress port's transmit reset (on both attachments of port 4), clears its owed events, and releases a frame that the reset dropped without an event.
     - ``tx_reset_sync``, ``tx_reset_sync_xg``, the transmit reset phase of ``unit_tc``
   * - DR21
     - A receive reset in mid-frame resets the FIFO's gray write pointer at once. If the core sees the new pointer one cycle before the reset flag, it pops an entry of the previous lap, and the frame ends good with a stale tail.
     - critical
     - A side in reset keeps its pointer. Once the other side is known to be flushing, the pointer is cleared one bit per clock, and the flags are acknowledged only with the pointer at zero, so a pointer never changes in more than one bit per clock and never before the flush is seen. All four port FIFOs use the one wrapper.
     - ``unit_afifo`` (a synchronizer model that delays each bit by up to one cycle at random, resets of either side alone at random points, and the MAC receive core behind the FIFO), the FIFO checker
   * - DR22
     - A receive reset after a peer delay response has come in, but before the tick that ends the exchange, leaves the exchange good, and its sample enters the filter.
     - minor
     - The state after the sample is computed also turns lost on a receive reset, and a result of a lost exchange is dropped.
     - ``pdelay_rx_reset_late``, the late receive reset case of ``unit_pdelay``
   * - DR23
     - After a ``TIME_SET`` (and after the servo's step, which uses the same path) the PTP time runs half a nanosecond behind the value written plus the time elapsed.
     - minor
     - The set loads the fraction chunks with the first increment's fraction, since they run one step ahead of the nanoseconds.
     - ``time_set_exact``, the time set phase of ``unit_mac``
   * - DR24
     - A ``TIME_SET`` just below the 48-bit seconds wrap stops the simulation on the time base checker's rule that time never goes back.
     - minor
     - The checker accepts the one step from all ones to zero.
     - ``time_seconds_wrap``, the wrap phase of ``unit_mac``
   * - DR25
     - Lowering ``BMC_BUCKET.SIZE`` below the tokens held trips the bucket limit assertion, and an Announce in the cycle of the change leaves a bucket above the new size.
     - minor
     - The clamp to the size comes first in the token update, and the assertion checks the size one cycle after it is stable.
     - ``bmc_bucket_resize``, the resize case of ``unit_bmc``
   * - DR26
     - The GMII receive inputs were timed with 500 ps of hold credit that the interface does not give, and the XGMII link-fault crossing between the two XGMII clocks was timed as a synchronous path.
     - major
     - The receive inputs have a minimum input delay of 0 and a maximum of 6,000 ps, the XGMII and reset inputs lose their hold credit too, and the crossing has the maximum delay and hold exception of the other crossings.
     - ``make pnr`` (``rsp_mac``, ``rsp_xmac``) and ``make pnr-top``
   * - DR27
     - ``make pnr`` ignored a failed flow and laid out a unit's old netlist after an RTL change, so a failed or stale run passed on earlier reports.
     - major
     - Each unit is synthesized and laid out in emptied folders, a failure fails the unit, and every netlist carries the digest of its sources, which the equivalence and netlist targets check.
     - ``make pnr`` with a unit that does not exist (fails), the layout runs of the Synthesis note
   * - DR28
     - ``BMC_CTRL.ENABLE`` cleared and set again within a holdoff. The ports leave DISABLED at the next sweep, which the port state rules did not allow for, and the checker's holdoff assertion fails.
     - minor
     - The rule now lets a port put back in service leave DISABLED at the next sweep whatever its last change, and the checker limits only changes within one spell of service.
     - ``bmc_reenable``
   * - DR29
     - The token bucket gains one token every ``TICKS`` + 1 ticks, not every ``TICKS``.
     - minor
     - The refill count starts at one, and ``TICKS`` 0 acts as 1. The checker asserts the refill period.
     - ``bmc_bucket_rate``, the refill case of ``unit_bmc``

Faults found in release 1.1.1
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR30
     - A peer delay sample refused in the pipeline counts its exchange missed, and a receive reset of the port later in the same exchange counts it again at the tick. With ``PD_LOST_LIMIT`` 2 one such exchange makes the link delay invalid, and the transparent clock falls back to ``LINK_DELAY`` one exchange early.
     - major
     - A port keeps a flag for an exchange that has counted its miss, and the tick counts no exchange that has it. The checker asserts at most one miss per exchange, also for a result that comes back after the tick.
     - ``pdelay_refused_reset``, ``pdelay_miss_orders``, the directed exchanges of ``unit_pdelay``
