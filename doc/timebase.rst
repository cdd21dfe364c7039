Time base
=========

``rsp_timebase`` keeps the two counters of the core, the residence counter and the PTP time, and drives ``pps`` and ``sample_pulse``. Both counters count in ns x 2^-48 internally and advance every core cycle by the same increment:

    increment = 2.5 ns x 2^48 + 640 x ``freq_adj`` = 2.5 ns x (1 + ``freq_adj`` x 2^-40)

The residence counter is the upper 64 bits of a 96-bit accumulator, so ``time_o.res`` is in ns x 2^16 with 32 more fraction bits below it. It is syntonized by ``freq_adj`` and never stepped or slewed. The PTP time is 48-bit seconds, 32-bit nanoseconds and a 48-bit fraction. It takes the same increment plus the slew, and its nanoseconds wrap into the seconds at exactly 10^9.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Description
   * - ``ctl``
     - ``time_ctl_t`` from the register block, ``set`` and ``slew`` one-cycle pulses
   * - ``sts``
     - ``slewing`` while a slew remainder is left, ``acquired`` from the first set on
   * - ``time_o``
     - both counters of one instant, every cycle
   * - ``pps``, ``sample_pulse``
     - registered pulses aligned to the PTP second

Counting
--------

Each counter is cut into chunks whose carries are registered, so a chunk runs one step ahead of the chunk above it. The residence counter has three 32-bit chunks. The PTP time has two 24-bit fraction chunks, the nanoseconds (with the wrap) and the seconds. Delay registers on the lower output chunks line up ``time_o`` so that both counters show the same step every cycle. Each part of the PTP increment reaches its chunk one cycle after the part below it, so a change of rate or slew stays exact across the chunks.

The nanoseconds are added in their low byte only. A step is at most 16 ns, so the upper 24 bits move by one when the low byte carries, and they then take a sum that is kept one above them in a register (a set loads it too). One second is 0x3B9ACA00, whose low byte is zero. The nanoseconds therefore wrap exactly when the low byte carries while the upper bits are 0x3B9AC9, and the wrapped value is the low byte of the sum.

The seconds chunk never adds at the wrap. Every cycle each 16-bit part of ``ptp_sec`` is incremented into a register, with flags that tell which parts below are all ones, and the wrap only selects between these sums and ``ptp_sec``. The sums are stale in the cycle after a wrap or a set, and a wrap can't come in that cycle, because a set clears the wrap flag and two wraps are a second apart.

Reset loads the values that nominal counting would have reached in each chunk. ``time_o`` therefore reads zero in the first cycle after the last clock edge with ``rst_n`` low, and after the k-th rising edge with ``rst_n`` high it reads k x 2.5 ns in both counters (``res`` = k x 163,840) until ``freq_adj``, a set or a slew changes the rate. A change of ``freq_adj`` reaches the increment two cycles later, and the increment of the PTP time one cycle after that.

Set
---

A ``set`` pulse loads ``set_time`` into the PTP time at the next edge with a zero fraction, cancels any slew and sets ``sts.acquired``. Because the fraction chunks run ahead of the nanoseconds, the set loads the upper chunk with the fraction of one increment and the lower chunk (with its carry) with that of two, so the first step after a set keeps its fraction and the time is exactly ``set_time`` plus the increments since. It also drops the slew steps already on their way: the slew step register, the increment with the slew and the integer and upper fraction parts of the increment in the PTP pipeline are loaded with the plain increment at the same edge. So the time after a set counts at the rate of ``freq_adj`` alone, whatever slew was running. ``time_o.ptp`` shows ``set_time`` from that edge for two cycles, then counts on. A set whose ``set_time.ns`` is not below 10^9 is ignored. That check is registered, which is safe because ``set_time`` is written by APB accesses of its own, at least two cycles before the pulse. The residence counter is not touched.

Slew
----

A ``slew`` pulse starts a phase slew of ``slew_offset`` ns and replaces any remainder of an earlier one. The size of the slew is registered first, so the new remainder is seen from the second cycle after the pulse. Every cycle the PTP increment is raised or lowered by

    step = ``slew_rate`` x 2^-16 x 2.5 ns

until the remainder is smaller than a step, which is then applied as the last one. The total is exactly ``slew_offset`` ns. The step is also kept one unit below the increment, so even a negative slew at the largest rate and ``freq_adj`` never stops the PTP time or turns it back. A slew of 1,000 ns at ``slew_rate`` 65,535 takes 401 cycles. ``sts.slewing`` follows the remainder with one cycle of delay, and a ``slew_rate`` of zero leaves it high.

Pulses
------

``pps`` rises at the edge after the first cycle in which ``time_o.ptp.sec`` has counted up, and falls at the edge after the first cycle in which ``time_o.ptp.ns`` is at least ``pulse_width``. A ``pulse_width`` of zero gives no pulse.

``sample_pulse`` rises at the second like ``pps`` and then at the edge after the first cycle in which ``time_o.ptp.ns`` reaches each further multiple of ``sample_period`` below 10^9. It falls at the edge after ``time_o.ptp.ns`` reaches that multiple plus ``pulse_width``, so it stays high when ``pulse_width`` is not below ``sample_period``. A crossing is told by the lowest bit of the seconds, because outside a stepped cycle they only ever count up by one. The multiples are found by adding the period, never by division. After each rise the next compare waits one cycle, so ``sample_period`` must be at least 5 ns. A ``sample_period`` of zero gives no sample pulse. A change of ``sample_period`` applies from the following pulse and is aligned to the second again from the next whole second. After a set the pulses resume at the next whole second. A set does not count as a crossing and ends both pulses.

Decisions
---------

Where the specification is silent we chose:

- The set value holds for two cycles rather than being advanced by one increment, which keeps the load path short.
- A set cancels a slew in progress, and a new slew replaces the one in progress.
- Sample pulses resume at the next whole second after a set, because the next multiple of the period cannot be found without a division.

Timing
------

The widest adds are the 49-bit slew remainder and the 52-bit increment with the slew. The PTP fraction is added in 24-bit halves, the seconds take the precomputed increment, the absolute value of ``slew_offset`` is registered before its shift, and the end of a sample pulse (``next_at + pulse_width``) is added in the cycle before a fire can load it. That cycle is free, because the compare after each load of ``next_at`` waits one cycle.

Verification
------------

``rsp_timebase_chk`` checks that the nanoseconds stay below 10^9, that the residence counter rises every cycle, that the PTP time never goes back (the wrap of the 48-bit seconds to zero counts as forward) and moves at most 6 ns a cycle between sets, that a second is entered by a wrap of exactly 10^9 ns, and that ``pps`` rises only after a second was counted.

The MAC testbench in ``dv/unit/mac`` also checks the time base: zero in the first cycle after reset and 2.5 ns one edge later, the nominal rate over 1,000 cycles in both counters, the exact residence count over 1,024 cycles at ``freq_adj`` = 2^30, a set to 10 us before a second, the wrap into the next second, the ``pps`` width of 200 ns, the second sample pulse at 1,000 ns, and a slew of -1,000 ns at the largest rate, which must never go back, must take about 400 cycles and must move the time by the slew exactly. It then sets the time to 100 s and 1,000 ns at four values of ``freq_adj`` (0, 12,345, -124,076,833 and the largest) and compares each of the 2,000 following cycles with the set value plus the elapsed increments, computed in units of 2^-48 ns, and it sets 2^48 - 1 s and 999,999,900 ns and checks every cycle of the wrap of the seconds to zero.

The top-level test ``time_set_slew`` checks the sample pulse across a slewed second. With ``SAMPLE_PERIOD`` at 5 ns and ``PULSE_WIDTH`` at 1 ns, it sets the time 1,000 to 977 ns before a second in 1 ns steps and starts a slew of 300 ns at ``SLEW_RATE`` 0x1000 after each set. Every sample pulse of the following 2,000 cycles must be high for one cycle at most, because its width is below one cycle. These phases cover the case in which the first multiple is reached in the cycle after the second.

The chunked counters were also compared cycle by cycle with a model that adds the fraction in one piece and increments the seconds at the wrap, in a scratch testbench that is not committed. The model took the rate one cycle and the slew pulse two cycles later than the time base. Over 131,000 cycles with random sets near the second (some with ``set_time.ns`` not below 10^9, some with a carry across the 16-bit parts of the seconds), random slews at random rates, and random rate changes, ``time_o``, ``pps`` and ``sample_pulse`` were identical, and ``sts`` matched apart from ``slewing`` ending one cycle later. That comparison was made before a set dropped the slew steps in the increment pipeline, and it was not repeated. The set against slews in flight is checked by the servo unit testbench (unit note *Servo*, section Verification).
