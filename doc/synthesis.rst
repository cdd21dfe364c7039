Synthesis
=========

We synthesize the whole of ``rsp_top`` at the slow corner of ASAP7 (RVT cells, SS
libraries) against a 2,500 ps core clock and 8,000 ps GMII clocks. Units are kept as
modules with optimisation across their borders, so that area and paths can be read
by unit while the logic is built as for a flat design. The netlist is written flat.
``make synth`` runs it, and the synthesis script is kept in the ``tools`` folder.

RAM mapping
-----------

Every RAM wrapper whose array holds more than 4,096 bits is mapped to PDK macros when
``RSP_MACROS`` is defined. Synthesis defines it and reads the mapping files listed in
``rtl/rsp_macros.f``. Simulation of the RTL leaves it undefined and uses the flop
arrays of the wrappers.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Array
     - Macro
     - Tiling
   * - ``rsp_ram_sp``
     - 2,048 words or more
     - ``fakeram7_2048x39``
     - rows of 2,048 words, columns of 39 bits
   * - ``rsp_ram_sp``
     - under 2,048 words
     - ``fakeram_256x64``
     - rows of 256 words, columns of 64 bits
   * - ``rsp_ram_1r1w``
     - any
     - ``fakeregfile_128x64``
     - rows of 128 words, columns of 64 bits

Upper address bits select a row of macros, and only that row is enabled. The row of
the last read is registered and selects the read data, so the read latency stays one
cycle as in the flop version. Unused top bits of the last column are written as zero
and never read.

Read data of a wrapper holds until the next read. The one-port macros do not define
their output after a write, so ``rsp_ram_sp_macro`` registers the last read word and
drives it whenever the previous cycle was not a read. This costs one register of
the word width per wrapper instance and a two-input mux after the row mux. The
register file macros have a separate read port that holds its output while
``ren_in`` is low, so ``rsp_ram_1r1w_macro`` needs no such register.

Writes to the register files are registered per row of macros in
``rsp_ram_1r1w_macro`` and reach the macros one cycle late, so the write enable,
address and data pins of a row are driven by flops of that row alone. A read of a
word that still waits in these registers takes it from a bypass register, so the
read data equals that of the flop version on every cycle, and a read of the word
written in the same cycle still returns the old word. The addresses are compared
after the read edge, so the bypass adds no load to the read address. Reads can't
be registered in this way without a cycle more of read latency. The read address
and enable of a wrapper and every pin of a one-port macro are therefore driven by
the unit's logic, and a unit whose one-port RAM has several rows registers its
request per row itself where its pipeline allows (the banks of the shared buffer).
The copies carry the ``keep`` attribute, so that synthesis does not join them.

The flop arrays of both wrappers are rounded up to a power of two words, as the
macro rows round them up, so every address reads a stored word and no index passes
the end of an array.

Behavioural models of the three macros are in ``syn/models`` for simulation of a
netlist. They follow the pin names of the Liberty files. In them an unknown enable or
address corrupts the whole array, a one-port macro returns unknown data after a write,
and a register file read of the word written on the same edge returns the old word.

A testbench in ``syn/tests`` drives each wrapper and its macro mapping alike, on six
shapes that cover one and several rows and columns, arrays shallower than a macro and
a depth that is not a power of two (224 x 32, the counter RAM), and compares read data
on every cycle after the first read. It runs in the simulator
and in Verilator from the file list ``syn/tests/ram_macro.f``.

XOR and XNOR cells
------------------

Synthesis leaves the XOR and XNOR cells out of the netlist. The PDK's fast-corner
Liberty describes them with an unconditional arc group beside the conditional ones
(``when B``, ``when !B``), and the slow-corner Liberty has the conditional ones alone.
Layout timing reads both corners against one cell and drops the unmatched group at
BC with a warning. The conditional arcs still time these cells at BC (a loop of one
register through ``XOR2xp5`` gave 9.6 ps of cell delay there), but without the cells
every hold path runs through cells whose arcs agree at both corners.

We synthesized 13 units (all but the host port, forwarding, queue, duplicate table
and buffer) with and without the cells. The 3,821 XOR and XNOR cells of those units
became other gates, and the units grew from 186,476 to 191,134 cells and from
26,316 to 26,346 um\ :sup:`2` (+0.11 %). The worst path of the layout estimate moved
by -90 ps to +74 ps per unit with no common sign, since synthesis trades spare time
for area. The step converter went from +25 ps to +1 ps and the MAC, whose worst path
is its reset port into a synchronizer, from -56 ps to -62 ps. In layout every unit
met setup without these cells (Layout, Results).

Constraints
-----------

``syn/rsp_top.sdc`` holds the clocks and port delays in ps.

.. list-table::
   :header-rows: 1

   * - Ports
     - Clock
     - Maximum delay
     - Minimum delay
   * - core inputs (``rst_n``, ``s_axis_*``, ``m_axis_tready``, APB)
     - ``clk``
     - 1,000
     - 100
   * - core outputs (``s_axis_tready``, ``m_axis_*``, APB, ``pps``, ``sample_pulse``, ``irq``)
     - ``clk``
     - 1,000
     - -100
   * - ``gmii_rxd``, ``gmii_rx_dv``, ``gmii_rx_er``, ``gmii_rx_rst_n``
     - ``gmii_rx_clk_p``
     - 3,000
     - 500
   * - ``gmii_txd``, ``gmii_tx_en``, ``gmii_tx_er``
     - ``gmii_tx_clk_p``
     - 3,000
     - -500
   * - ``gmii_tx_rst_n``
     - ``gmii_tx_clk_p``
     - 3,000
     - 500

The GMII byte buses are packed ``[port][bit]`` in the RTL and become one vector per
signal in the netlist (``gmii_rxd[47:0]``), so the constraints name their bits by flat
index (port times 8 plus bit). A pattern such as ``gmii_rxd[1]*`` would match only one
bit of the netlist.

Every clock has 50 ps of setup uncertainty and 20 ps of hold uncertainty. A hold
check compares two edges of the same clock cycle, so period jitter does not enter
it, and the 20 ps only cover the margin on clock-tree skew.

The minimum output delay of the GMII transmit outputs asks for 500 ps of hold at the
PHY, which is margin beyond the 0 ns hold of the GMII specification. These outputs
leave registers directly, so layout has to add up to about 460 ps of delay on them.

The thirteen clocks have no phase relation. Data crosses between a GMII domain and
the core only through the gray-coded FIFO and the level and toggle synchronizers,
and no logic joins two GMII clocks. Every path between the core clock and a port
clock, in either direction, has a maximum delay of 2,000 ps without clock latency,
which is under one period of either clock, so the bits of a gray-coded pointer and
the input of a synchronizer settle within one period of the receiving clock. The
same paths have no hold check, because the first synchronizer stage samples them
at an arbitrary phase. These four commands per port clock are the only exceptions
of the SDC.

Unit constraints
~~~~~~~~~~~~~~~~

Each unit is also synthesized and laid out as its own top, with the constraints of
``syn/rsp_unit.sdc``. The SDC creates a clock for every clock port that the unit has
(``clk`` at 2,500 ps, ``gmii_rx_clk`` and ``gmii_tx_clk`` at 8,000 ps), with the
uncertainties and crossing limits of the top. Interface ports become one port per
member (``in_i.valid``), so the SDC walks all ports instead of naming them.

.. list-table::
   :header-rows: 1

   * - Ports
     - Clock
     - Maximum delay
     - Minimum delay
   * - GMII pins of the MAC
     - ``gmii_rx_clk``, ``gmii_tx_clk``
     - as in the top
     - as in the top
   * - every other input and output
     - ``clk``
     - 40 % of the period (1,000 ps)
     - 4 % of the period (100 ps)

A unit port faces a register of a neighbouring unit, which is given 40 % of the
period for its own logic and wires, and at least 4 % of its own delay. A path that
runs straight through a unit from an input to an output (the generator handshakes
of the host port, the step converter's ``ready``) therefore has 20 % of the period
inside the unit.

Results
-------

The figures below were measured by ``make synth`` on the RTL of the current tree, with every unit of this tree in the build (QuadBox forwarding, two-step generation and the servo's first-acquisition guard included) and with the crossing limits of the Constraints section. The estimate includes the buffer trees, clock tree, wires and cell sizing that layout will add. The static timing of the written netlist does not. Its cells still have their first size and its nets no buffers, so every net with many loads, and every long single add, shows a delay there that layout will remove.

.. list-table::
   :header-rows: 1

   * - Item
     - Result
   * - core clock, worst slack by the layout estimate
     - -70 ps on the reset port ``gmii_tx_rst_n[5]`` into the first stages of its transmit FIFO synchronizers (see below), +15 ps on the worst core path (the peer delay unit's arithmetic stage)
   * - core clock, worst slack of the netlist before buffering
     - -2,492 ps (the read address of the queue's next-pointer RAM, 33 loads on 32 rows of macros)
   * - GMII receive clocks, worst slack of the netlist
     - +618 ps
   * - GMII transmit clocks, worst slack of the netlist
     - +1,624 ps
   * - standard cells
     - 444,491 cells, 120,771 of them registers
   * - total area with macros
     - 229,221 um\ :sup:`2`
   * - macros
     - 143 (``fakeram7_2048x39``, ``fakeram_256x64``, ``fakeregfile_128x64``)

The estimate is sensitive to small changes of the RTL. Runs on nearly the same RTL gave a worst estimate between +1 ps and +54 ps, each time on a different path, so the margin is small.

The estimate binds every path into the first stage of a synchronizer by the 2,000 ps crossing limit, also the path from the port's own reset, which belongs to the receiving clock. That gives the -70 ps above. The static timing of layout applies the limit to the paths between the two clocks alone. The two tables below were measured before the crossing limits were added (455,548 cells, a worst estimate of +1 ps).

``make synth`` groups the failing netlist paths by start and end register (``violator_groups.txt``, beside the netlist). A group counts as fan-out when it meets the clock once every stage that drives eight or more loads, and the stage behind it, takes at most 150 ps, which is what a buffer tree gives it. The other groups are depth paths. Of the 147 groups, 72 are depth paths. We list the worst depth path of each unit, with its slack in the netlist and with its heavy stages taken at 150 ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - Netlist slack (ps)
     - Buffered (ps)
     - Path
   * - servo, csr
     - -736
     - -736
     - the frequency limit into the servo's integrator clamp
   * - mac
     - -723
     - -723
     - the seconds of the receive timestamp into the timestamp register (a single add)
   * - csr
     - -641
     - -641
     - the 32-bit counters of the supervision, servo, best-master, generator and proxy registers (a single add)
   * - ptpgen
     - -635
     - -635
     - the 32-bit period counters (a single decrement)
   * - bufmgr, tagger
     - -563
     - -290
     - the reader's action FIFO pointer to the tagger's length and last-word logic
   * - pdelay
     - -517
     - -517
     - the 32-bit counters of requests and responses sent (a single add)
   * - servo
     - -473
     - -390
     - the registered pair mean into the partial products of the multiplies
   * - servo
     - -436
     - -410
     - the residence time of the last set into the compare of every sample's receive time (109 loads)
   * - fwd, queue
     - -265
     - -265
     - the issue stage's job into the queue's reservation total

The path of the issue stage's job into the queue's reservation total has since been taken apart. The queue now forms every total that a cycle can give from its register and lets the reservation and the enqueue only select one, and a later ``make synth`` of that tree gave the path 32 ps of netlist slack, with the layout estimate met by 10 ps. That run did not repeat the other rows of the table.

Most of these are single adds or compares of 32 bits or more, which the netlist builds as ripple chains of the smallest cells and the estimate meets once they are sized. The counters of the PTP units would need a carry split or a counter RAM like the port counters to meet the clock in the netlist without sizing.

Fan-out nets are left to layout buffering. The heaviest are these.

.. list-table::
   :header-rows: 1

   * - Net
     - Loads
     - Netlist slack (ps)
   * - read address of the queue's next-pointer RAM (32 rows of macros)
     - 33
     - -2,508
   * - the copy counter's address into the read address of the 16 rows of ``u_count``
     - 16
     - -1,336
   * - the readers' status address into the read address of the 16 rows of ``u_end``
     - 17
     - -978
   * - the servo's error into the integral partial products
     - 37
     - -456
   * - ``BMC_HOLDOFF`` into the per-port state timers
     - 19
     - -390
   * - the queue's enqueue entry into the write address of the next-pointer RAM rows
     - 33
     - -372
   * - the rewriter's state into the MAC's transmit input register
     - 29
     - -367

``make synth`` also writes the area of every unit instance (``units.txt``) and the worst paths into, out of and inside each unit (``unit_paths.txt``) beside the netlist.

Layout
------

The top has about 445,000 cells, so we lay it out unit by unit. ``make pnr``
synthesizes every unit module that ``rsp_top`` instantiates as its own top (the
list and parameters are in ``syn/units.txt``, one layout per module type), runs the
stock OpenROAD flow scripts on ASAP7 with the settings of ``syn/layout.mk`` and the
constraints of ``syn/rsp_unit.sdc``, and then ``syn/check_layout.py``. ``UNITS``
picks some of the units. ``make pnr-top`` lays out the whole top in the same way with
``syn/rsp_top.sdc``. The check reads the flow's reports and fails on negative setup
or hold slack of any clock at either corner, on a clock period other than the
specification's, on a router DRC violation or an unrouted net, and on a missing
report or report section. The tools that run each step are listed in the tools
folder.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - corners
     - WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), both timed for setup and hold
   * - core
     - 45 % utilization, square, or larger where a unit needs the edge for its pins
   * - macros
     - placed by the flow's macro placer with a halo of 6 um at the sides and 3 um above and below
   * - pins
     - M4 and M6 on the left and right edges, M5 and M7 above and below, at every track
   * - register file pin access
     - via cuts blocked over the pin column of every ``fakeregfile_128x64`` (``syn/layout_pin_access.tcl``)
   * - placement density
     - 0.60
   * - hold repair margin
     - 20 ps

The RAM macros have one Liberty file each, which serves both corners, and an
abstract without layout, so their cells stay empty in the GDS. Each macro has its
signal pins on one vertical edge, on M4 at every third track, and the edges above
and below carry none. The halo at the sides therefore sets the channel that the
router has for the pins.

The units have up to 8,179 port bits (the peer delay unit) on a core of 100 um or
less, more than one layer at every other track can take. The pins are therefore
placed on two layers each way at every track.

The reset ports drive their registers without buffers until placement, so they
are left untimed in the floorplan step alone and are timed again from placement
on. At the end of the flow ``syn/layout_signoff.tcl`` writes ``6_signoff.rpt``
beside the flow's reports: the worst setup and hold slack of each clock at each
corner, the cell and macro counts and areas, the utilization and the count of
unrouted nets.

Register file pin access
~~~~~~~~~~~~~~~~~~~~~~~~

The abstract of ``fakeregfile_128x64`` has its 211 signal pins as 24 nm squares on
M4 at the macro edge, 144 nm apart. Its M4 power rails are 96 nm wide and run across
the macro from 48 nm inside that edge, so they end 24 nm from the inner side of the
pins, and a quarter of the pins lie in line with a rail. M4 wider than 25 nm asks for
72 nm of spacing. The M4 pad of a via is 40 nm (``VIA34``) or 46 nm (``VIA45``) long,
so a via centred on a pin always reaches too close to a rail. Only an M4 wire that
enters the pin from outside the macro, with its via outside the pin, is clean. The
router finds such ways only after many passes. The one-port macros have the same
rails, but their pins lie twice as far apart and their M4 obstruction covers the
whole macro, and they gave almost no faults.

We reproduced the faults on the one-read one-write wrapper alone, mapped to four
register files (``rsp_ram_1r1w`` with 256 words of 128 bits), with the same config
and SDC. Then the queue, whose next-pointer RAM has 32 register files, gave the
faults of the whole top.

.. list-table::
   :header-rows: 1

   * - Run (``make pnr-top LAYOUT_TOP=rsp_ram_1r1w``, ``make pnr UNITS=rsp_queue``)
     - Violations after the first pass
     - End of detailed routing
   * - wrapper, four register files, macro settings of the second whole-top run
     - 884, all within 0.5 um of a pin edge, 351 of them spacing to the macro's rails on M4
     - 0 after 23 passes, 90 s
   * - wrapper, vias kept inside M4 pins, or wires allowed off the tracks (two runs on two cores)
     - 884 and 869
     - 0 after 23 passes each, 165 s
   * - wrapper, macros moved so that the pins lie on the M4 and M5 track centres
     - 1,284
     - stopped
   * - queue, macro settings of the second whole-top run
     - 6,542, 2,095 of the 2,254 left after 13 passes on M4 between a register file pin and its rails
     - stopped after 15 passes and 11 minutes at 2,257
   * - wrapper, via cuts blocked over the pin column
     - 47
     - 0 after 4 passes, 5 s
   * - queue, via cuts blocked over the pin column
     - 2,301
     - 0 after 6 passes, 74 s

A hook before detailed routing therefore places a routing obstruction on V3 and V4
over a 60 nm strip of every register file, from its pin edge inwards. No via can
then land on a pin, and the router enters every pin on M4 from outside the macro.
The obstruction lies inside the macro outline, where the abstract already blocks
M1 to M4, so it takes no routing resource from the standard cells. The mapping of
the wrappers is unchanged.

Results
~~~~~~~

The figures below come from the second run of ``make pnr`` on the whole top, made
on commit 5dfb8d2 (the RTL of b1aa411, with the proxy node table in RAM and the
depth-path fixes) with the netlist of ``make synth`` of the same tree. Synthesis
took 6 minutes and gave 442,750 cells (132,859 registers) and 151 macros. Its
layout estimate missed the core clock by 69 ps on the reset port
``gmii_rx_rst_n[3]`` into its receive FIFO synchronizers, which the estimate binds
by the 2,000 ps crossing limit, and by 2 ps on the worst core path (the peer delay
unit's correction register).

The layout ran for 90 minutes on four cores of a shared machine and stopped in
detailed routing. The router left 8,087 DRC violations after four rounds and some
nets unrouted, so the flow ended before extraction, and neither the timing on
routed wires nor the sign-off report exists. ``make pnr`` fails, and its check
reports the missing ``6_signoff.rpt``. The timing figures are those of the flow's
reports after global routing and repair, on wires estimated from global routes.
The flow reports setup at WC and hold at BC, where each is worst.

.. list-table::
   :header-rows: 1

   * - Item (``make pnr``)
     - Result
   * - core clock tree
     - 111,508 sinks, latency 402 ps to 666 ps, skew 265 ps
   * - hold after the clock tree, before repair
     - -600 ps worst, 117,874 endpoints failing
   * - hold repair after the clock tree
     - 114,358 hold buffers, stopped at the repair's limit of buffers, -16.0 ps worst
   * - hold repair after global routing
     - 137,249 more hold buffers, stopped at the limit again
   * - cells after global routing
     - 823,320 standard cells with taps and both repairs' 251,607 hold buffers, 151 macros
   * - area after global routing
     - 89,834 um\ :sup:`2` of standard cells and 170,823 um\ :sup:`2` of macros, 50.7 % of the core
   * - detailed routing
     - 4.41 m of wire, 5.57 million vias, 28 minutes
   * - router DRC violations after four rounds
     - 8,087, of them 7,586 on M4, 342 on M5 and 140 on vias
   * - extraction, timing on routed wires, unrouted net count, sign-off report
     - not reached

.. list-table::
   :header-rows: 1

   * - Clock (after global routing)
     - Setup slack at WC (ps)
     - Hold slack at BC (ps)
   * - ``clk`` (2,500 ps)
     - +19.1 (shortest period 2,481 ps, 403 MHz)
     - -13.9
   * - GMII receive (8,000 ps), worst port
     - +4,049 (port 0)
     - -11.1 (port 0)
   * - GMII transmit (8,000 ps), worst port
     - +3,062 (port 3)
     - -11.1 (port 3)
   * - crossings, against the 2,000 ps limit
     - +360
     - not checked (false path)

Every one of the thirteen clocks misses hold at BC by 10.8 ps to 13.9 ps after
repair, 24,671 endpoints in all. The worst paths are a register's own hold loop,
from its output through one AOI or OAI gate back to its input, which has about
49 ps of delay at BC. The SDC's 50 ps of clock uncertainty also applies to hold
checks, and with the flop's 13 ps hold time that asks for about 63 ps. So nearly
every register with an enable or a short input path needs hold buffers. The GMII
domains, whose trees have about 5 ps of skew or less, miss by the same amount, so the
skew of the core tree is not the cause. Both repairs stopped at their limit of
buffers (a fifth of the cells) before these ends were padded. We timed the database
after global routing again, with wires estimated from placement: with the SDC as
written 25,314 endpoints fail hold at BC, and with a hold uncertainty of 30 ps,
20 ps or 10 ps none does. The SDC was not changed.

The router faults are not in the channels. 8,075 of them lie within 3 um of the
pin edge of a ``fakeregfile_128x64`` macro, most at the edge itself. The abstract
of that macro has its 211 signal pins as 24 nm squares on M4, placed between M4
power rails that run across the macro from 48 nm inside its edge at a pitch of
384 nm. Of the violations, 5,211 are spacing faults or shorts between a wire at a
pin and such a rail, 2,253 are against the macro's obstruction and 622 are between
signals. The register files of the queue's next-pointer RAM (691), of the counter
RAMs of the shared buffer (625), the host's store (272), the proxy tables (493)
and the register block's counters (172) carry most of them. The first run had the
same kind of faults with 2 um channels (4,329, of them 3,930 on M4), so widening
the channels did not remove them.

The first run of ``make pnr``, on the RTL before the depth-path fixes and with a
2 um halo at 50 % utilization, reached detailed routing in 87 minutes. After
global routing it met setup with +70 ps and missed hold by 0.06 ps, and on the
routed database with placement wire estimates BC hold missed by 14.3 ps.

Netlist checks
~~~~~~~~~~~~~~

The simulations run synthesis's netlist with the PDK's cell models, without
their timing, and the macro models of ``syn/models``. The cover-point collectors
of the testbench are left out, because they bind to signals inside ``rsp_top``
that the flat netlist does not have. All three checks below were run on the
netlist of ``make synth`` of commit 5dfb8d2.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - ``ring_sync``, four switches in a ring, host frames and 24 Syncs through three transparent clocks each
     - ``make netlist-test``
     - passed in 32 min, 358 frames matched by the model with no error, transparent-clock error at most 2 ns over 72 hops
   * - start from unknown state, all resets low for 64 core cycles, then every control output checked at every clock edge for 6,000 core cycles
     - ``make netlist-reset``
     - passed, 70,500 checks, every control output known after reset
   * - synthesis's netlist against the RTL, after the resets
     - ``make equiv EQUIV_NETLIST=build/synth/rsp_top_net.v EQUIV_NAME=synth``
     - no answer in two runs (exit 2), a fail

Equivalence
~~~~~~~~~~~

The equivalence check compares the netlist with a reference written from the RTL,
with the macros compared at their pins. Both designs start from any state, all
resets are held for four cycles, and from then on every output and macro pin must
agree. Registers that no reset sets power up free in both.

The first runs found the netlists different from the RTL at ``wd_in[0]`` of a
macro of the queue's pool RAM, in the first cycle after the resets. The pin is
driven by ``in_entry``, a data register without a reset. Synthesis had made 2,103
unreset register bits into constants, taking each to power up with the one value
it loads. The RTL register holds an unknown power-up value until its first load,
so the check sees a difference at a macro pin that the register drives, before
any write. A small design with an unreset register that loads one constant into a
macro pin gives the same difference (the checker names the register as one
without partner) and passes once synthesis keeps unreset registers. Synthesis now
keeps every register whose power-up value can outlast the four reset cycles of
the check. That leaves 50 bits made constant, and ``in_entry`` stays as 60
registers. The check itself is not relaxed.

The check has not given an answer on the netlist of this tree, so it fails. A run
on one thread of the shared machine ended at its budget of 90 minutes while it was
still reading the designs and the stages of synthesis. A second run on four
threads (6,649 s of processor time, 6.1 GB) ended after 65 minutes, when the
search for a relation between the registers of the two designs had used up its
share of the budget without finding one. Neither run compared a point. The
checker reports that time or memory ran short while it read the stages of
synthesis, so these hints did not guide either run.

Not run: the sign-off report, timing on extracted wires, the equivalence check of
a routed netlist (no layout routed), and a layout unit by unit.
