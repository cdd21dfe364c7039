Servo
=====

``rsp_servo`` disciplines the PTP time of ``rsp_timebase`` to the grandmaster. It takes the classifiers' PTP records of the GMII ports, turns each Sync (or two-step Sync and its Follow_Up) of the chosen ports into an offset, combines the offsets of the two copies of one Sync when both arrive, and drives the time base through a fixed-point PI loop. The frequency term sets ``freq_adj``, which moves both counters, so the residence counter stays syntonized to the grandmaster. The phase term is a slew, limited by ``slew_rate`` like a software slew. The clock is stepped only at the first acquisition after reset, never again until the next reset, so the PTP time never moves back once it has been set.

The slave ports and the grandmaster come from one of two places:

- With ``SERVO_CTRL.FROM_BMC`` set, the top takes them from the best-master unit. The slave ports are the ports in SLAVE state (``slave_ports``), which are both ring ports of the pair that faces the grandmaster, and the grandmaster is ``gm_id``, the grandmasterIdentity of the best foreign Announce. ``ANY_GM`` is ignored then. While no port is a slave, no Sync is taken.
- With ``FROM_BMC`` clear, software names the slave ports (``SERVO_PORTS``) and the grandmaster (``SERVO_GM``), or lets the servo take any grandmaster (``ANY_GM``).

The choice is made in the top, ahead of the servo, so the servo sees one set of ports and one grandmaster either way. A change of the best master's decision applies to the next record.

The node's own clock identity (``clock_id``, the active ``CLOCK`` pair registered in the top) is an input of its own. The servo ignores every Sync and Follow_Up sent under it, also with ``ANY_GM`` set, so the node never disciplines itself to its own Syncs coming back round a ring.

Samples
-------

Records are taken from ports 0 to 5 whose bit is set in ``SERVO_PORTS`` and whose ``domain`` equals ``SERVO_DOMAIN``. The servo never stalls the records (``ready`` is always high).

.. list-table::
   :header-rows: 1

   * - Record
     - Action
   * - Sync, ``two_step`` = 0
     - a sample with origin = ``timestamp``, correction = ``correction``, receive time = ``rx_ts.ptp``
   * - Sync, ``two_step`` = 1
     - kept in the port's pending slot with its ``seq_id``, ``src_port_id``, ``correction`` and ``rx_ts.ptp``; a slot still full is overwritten and ``SERVO_FU_LOST`` counts it
   * - Follow_Up with the ``seq_id`` and ``src_port_id`` of the port's pending slot
     - a sample with origin = ``timestamp`` of the Follow_Up, correction = the Sync's plus the Follow_Up's ``correction``, receive time = the Sync's; the slot is emptied
   * - any other Follow_Up, any other message
     - ignored

A Follow_Up never matches a Sync held for another port. A sample whose grandmaster identity (``src_port_id[79:16]``) differs from ``SERVO_GM`` is dropped, unless ``ANY_GM`` is set. A record whose sender identity is the node's own clock identity is ignored before any of this.

A sample whose origin nanoseconds (``timestamp[31:0]`` of a one-step Sync or of the Follow_Up) are 10^9 or more is refused. It still passes the round robin, so two refusals in one cycle are counted apart, but it leaves as ``bad_o`` instead of a sample and counts ``SERVO_BAD_ORIGIN``. A refused Follow_Up has already emptied its port's pending slot. A refused sample never steps, so the next good sample steps the clock when the time is not yet acquired.

The stale and own-identity checks gate only the valid flags of the pending slot and the output register. The data registers load on every Sync or matching Follow_Up of a taken port. This keeps the 32-bit compare against the last set off the enables of some 300 flops. It is safe because a port's stale records all come before its first fresh one, and neither flag can be set in between.

The offset of a sample, in ns x 2^16, is

    offset = (receive time - origin) - correction - link delay of the port

where the link delay is the one the transparent clock uses for that port. The difference of the two PTP times is formed only when their seconds differ by at most one. Otherwise the sample is out of range, which only a step or a full slew can use.

Pairing
-------

A sample from a ring port is held for up to ``SERVO_WINDOW`` core cycles while the servo waits for its partner: a sample from the other ring port of the same pair with the same ``seq_id`` and grandmaster. The pair gives one combined offset, the mean of the two, rounded down (an arithmetic shift). A sample whose partner does not come in time is used alone when the window ends. A sample that could be held but is not the partner of the held one ends the wait at once: the held sample is used alone, and the new one is held.

Some samples are used at once and never held: interlink samples, every sample when ``SERVO_WINDOW`` is 0, samples out of range or beyond the phase limit, and the sample that steps the clock. A held sample keeps waiting past such a sample, and if its window ends in the same cycle it is used one cycle later. ``SERVO_PAIRS`` counts combined offsets.

The first acquisition is never paired. The sample that reaches the loop first steps the clock alone, and the other copy of the same Sync was received on the old time scale, so it is dropped as described under Samples around a set.

Loop
----

Each combined offset *e* is used as follows. *KP*, *KI*, the phase limit and the frequency limit are registers.

.. list-table::
   :header-rows: 1

   * - Condition
     - Action
   * - PTP time never acquired (``sts.acquired`` = 0), no step of the servo on its way to the time base, and ``STEP`` set
     - step: the PTP time is set to origin + correction + link delay + (time now - receive time), using the sample as soon as it is formed, without waiting for a partner; the integrator stays at zero
   * - a step of the servo on its way to the time base
     - none, the sample is dropped
   * - out of range, or \|e\| > ``SERVO_PHASE_LIMIT`` ns
     - slew by -e (saturated to the 32-bit slew range); the integrator is unchanged and ``SERVO_LARGE`` counts it
   * - otherwise
     - slew by -((e x KP + 2^23) >> 24) ns, and ``freq_adj`` = clamp(``freq_adj`` - (((e x KI) >> 16) << KI_SHIFT), +-``SERVO_FREQ_LIMIT``)

Shifts are arithmetic, so a right shift rounds towards minus infinity, and the phase term is rounded to the nearest nanosecond by the added 2^23. *e* is in ns x 2^16, so *KP* = 256 removes the whole phase error at each sample and *KI* = 1 with ``KI_SHIFT`` = 0 moves the rate by 2^-40 per ns of error. ``SERVO_PHASE_LIMIT`` is at most 32,767 ns, which keeps *e* within 32 bits in the multiplies. A slew of zero is not issued. A new slew replaces the remainder of the previous one, as the time base specifies. The integrator also clamps ``freq_adj`` between samples, so a write that lowers ``SERVO_FREQ_LIMIT`` below the magnitude of ``freq_adj`` clamps it to the new limit in the second cycle after the servo sees the limit, without waiting for a Sync.

The time base slews in whole nanoseconds, so the phase term leaves an offset of up to half a nanosecond divided by *KP*/256 to the rate term. With *KP* below 256 a small steady offset is never slewed, and only the integrator removes it, so we use *KP* = 256 unless the Sync noise calls for more filtering. The integrator gain per Sync interval *T* is *KI* x 2^``KI_SHIFT`` x 2^-40 x *T* per ns of offset. ``KI_SHIFT`` lets the unit testbench close the loop at Sync intervals of microseconds.

When ``SERVO_CTRL.ENABLE`` is clear, the time base takes ``freq_adj``, set and slew from the registers alone. When it is set, ``freq_adj`` comes from the servo, and a software set or slew still reaches the time base, taking precedence over a servo request in the same cycle. Clearing ``ENABLE`` keeps the servo's ``freq_adj`` in its register, and setting it again starts from that value.

Step latency
~~~~~~~~~~~~

The step samples the time base six cycles before its set pulse. The time base loads the set value at the edge after the pulse, shows it for two cycles and then counts on, so the first counting cycle comes nine cycles after the sample. The step adds 20 ns (eight cycles) to the master time, which makes that cycle exact, apart from the correction truncated to whole nanoseconds. Corrections beyond 2^29 ns are clipped in the step.

Samples around a set
~~~~~~~~~~~~~~~~~~~~

A sample measures the offset against the PTP time of its receive timestamp, so a sample received before a set of the PTP time is on the old scale and means nothing after it. This holds for the servo's own step and for a software set alike. The servo therefore counts its step as taken from the cycle in which the loop issues it, and drops every sample received before a set:

- A sample that reaches the loop while the servo's step is on its way to the time base is dropped. The step is on its way from the cycle it is issued up to and including its set pulse, and ``sts.acquired`` is high from the cycle after that pulse.
- In the cycle of a set pulse to the time base, everything of the servo in flight is dropped: the samples in the offset pipeline, the held sample, the per-port sample registers, the pending two-step Syncs, the emitted offset, the partial products, the slew and rate stages and a step on its way (``step_busy`` clears). The time base in turn ends its slew and drops the slew steps already in its increment pipeline, so after a software set the PTP time is the value written plus the time since, at the rate of ``freq_adj``.
- For 8,192 core cycles after a set pulse, a Sync record is ignored when the residence time of its receive timestamp (``rx_ts.res``) is not later than the residence counter in the cycle of the set pulse. A Follow_Up then finds no pending Sync and is ignored too.

The last rule catches a frame whose SFD came before the set and whose record comes after it. The residence counter is never stepped, so it tells the two scales apart. The receive timestamper moves both counters of a stamp back by its event delay (11.75 ns) plus ``RX_LATENCY``, so the rule also drops the few samples stamped within that delay after the set, and it misses a stamp just before the set only on a port whose ``RX_LATENCY`` is below -11.75 ns. The guard of 8,192 cycles (20.5 us) outlasts the longest frame. The compare takes the low 32 bits of the residence counter as a signed difference, which is exact for 32.7 us either way. Dropped samples are counted in no register, not even ``SERVO_SAMPLES``.

Verification
------------

The unit testbench in ``dv/unit/servo`` runs ``rsp_servo`` with ``rsp_timebase`` and their checkers against a grandmaster model whose rate differs from the core clock. It builds every record from the model's time, computes each offset from the record fields as given above, and predicts every slew, ``freq_adj`` value, pair, large offset and step with its own copy of the rules, checked once per Sync interval. The phases are acquisition with a 30 ppm rate offset (the step must land within 3 ns, the loop must hold the time within 2 ns and find the rate within 3 %), 20 ns Gaussian noise on both copies, a partner after the window, a Follow_Up on the other port, two-step pairs, another grandmaster and an interlink sample, a lost Follow_Up, a 60 us offset and its recovery, path delays of 150 us whose corrections fill the upper half of the correction sum, and a rate change to -20 ppm without a step. The testbench runs the loop with *KP* = 256, *KI* = 40,000 and ``KI_SHIFT`` = 8 at a Sync every 5.005 us. Its integrator gain per Sync interval (0.047 per ns of offset) is that of the reset *KI* of 110 at about 0.47 s between Syncs, so the loop behaves as with the reset gains and locks within the 158 Syncs of the acquisition phase.

The rate found is the rate of the residence counter against the grandmaster over the 2,000 Syncs after the lock, which is the mean of ``freq_adj`` over that time. A single reading of ``freq_adj`` is no measure of it, because each nanosecond of offset moves ``freq_adj`` by 10,240,000 (31 % of the rate) with these gains, and the offsets are whole nanoseconds. Over the window the residence counter gains on the grandmaster the change of phase less the net slew. The phase is held within 2 ns at both ends, and 4 ns over the 10 ms of the window is 1.3 % of the rate, so the net slew, which is the part of the rate left to the phase term, decides the check, and 3 % stays its tolerance. The run finds 29.90 ppm with a net slew of 2 ns. A servo with its integrator gain zeroed leaves the whole rate to the phase term (0 ppm, 301 ns of net slew) and fails the check, although it still holds the time within 2 ns.

A directed phase after the loop sends both copies of the first Sync after a reset, in either order, in the same cycle and up to twelve cycles apart, and a second copy received in the same cycle as the first but handed to the servo after the step. Each case must step exactly once, land within 3 ns, issue no slew from the other copy and then lock as the model predicts. Three more directed phases follow:

- Own identity: with ``ANY_GM`` set, one-step and two-step Syncs of the node's own identity must give no sample, no slew, no pending Sync and no change of ``freq_adj``. Then a new identity is committed between a two-step Sync of the grandmaster and its Follow_Up, and the sample must be used as the model predicts.
- Bad origin: after a reset, a one-step Sync and a Follow_Up with origin nanoseconds of 10^9 or more must count two refusals, step nothing and leave the pending slot empty, and the next good Sync must step within 3 ns.
- Set flush: a software set is issued 0 to 19 cycles after a small (300 ns) and a large (40 us) offset enters the servo, and 0 to 23 cycles after the first Sync after a reset. After every set no slew may leave the servo, ``freq_adj`` must not move, the time base must not be slewing, no step may be left, and the time 21 cycles after the set must equal that of a set with nothing in flight within 1 ns.

The unit with the servo and time base of the version before the flush fails 27 checks of the set phase, at the delays where a slew or step was past the loop stage. ``rsp_servo_chk`` checks that a step comes only before acquisition, that ``freq_adj`` stays within its limit, that a held sample is never older than the window, and that no sample register is overwritten.

Fixed point and its floating-point model
----------------------------------------

``make servo-model`` runs the unit testbench on a closed loop of the time base and a grandmaster model, writes every offset the servo used and every slew and ``freq_adj`` the RTL issued, and runs the NumPy model of the loop (``dv/unit/servo/servo_model.py``) on the same offsets. The model computes each update twice, in the integer arithmetic given above and in floating point with the same gains. The integer results must equal the RTL's exactly, and the RTL must stay within the bounds below of the floating-point loop.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Bound against the floating-point loop
   * - slew per sample
     - 0.5 ns (the rounding of the phase term)
   * - ``freq_adj`` after *n* updates
     - *n* x 2^``KI_SHIFT`` units of 2^-40 (one rounding of the rate step per update)

The run compares 2,495 offsets in 2,496 Sync intervals (one of them, with only Syncs of the node's own identity, has none). The worst slew difference is 0.499 ns and the worst ``freq_adj`` difference 220 units per update against the bound of 256 (``make servo-model``, with ``KI_SHIFT`` = 8).

Timing
------

The offset is formed in a pipeline of 34-bit and narrower adds: the seconds difference in two halves, the correction sum and the link delay in 32-bit halves, then the offset. The pair mean is registered twice before the multiplies, one copy per gain, to halve its fan-out, and the slew of a large offset is negated there too. Each multiply is split by the bytes of its gain into 16 x 8 partial products, which are registered, then summed into the 16 x 16 products in the next stage. The rate step is scaled by its shift in one stage. The stage after that forms the clamp bounds (rate step plus and minus ``SERVO_FREQ_LIMIT``), since freq - delta beyond the limit is the same as freq beyond delta plus or minus the limit. The integrator then only compares ``freq_adj`` with the two bounds beside one 32-bit subtract. The receive time of a Sync record is checked against the set by one 32-bit subtract that reaches only the valid flags. A sample takes 13 cycles from its record to its slew and 14 to its ``freq_adj`` update, and one sample can enter every cycle.
