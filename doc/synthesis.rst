Synthesis
=========

We synthesize the whole of ``rsp_top`` at the slow corner of ASAP7 (RVT cells, SS
libraries) against a 2,500 ps core clock, 8,000 ps GMII clocks and 6,400 ps XGMII
clocks. Units are kept as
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
   * - ``gmii_rxd``, ``gmii_rx_dv``, ``gmii_rx_er``
     - ``gmii_rx_clk_p``
     - 6,000
     - 0
   * - ``gmii_rx_rst_n``
     - ``gmii_rx_clk_p``
     - 3,000
     - 0
   * - ``gmii_txd``, ``gmii_tx_en``, ``gmii_tx_er``
     - ``gmii_tx_clk_p``
     - 3,000
     - -500
   * - ``gmii_tx_rst_n``
     - ``gmii_tx_clk_p``
     - 3,000
     - 0
   * - ``xgmii_rxd``, ``xgmii_rxc``, ``xgmii_rx_rst_n``
     - ``xgmii_rx_clk``
     - 2,400
     - 0
   * - ``xgmii_txd``, ``xgmii_txc``
     - ``xgmii_tx_clk``
     - 2,400
     - -400
   * - ``xgmii_tx_rst_n``
     - ``xgmii_tx_clk``
     - 2,400
     - 0

GMII guarantees 2.0 ns of setup and no hold at the receiver's pins (IEEE 802.3
clause 35), so receive data may change at the clock edge. The receive inputs
therefore have a maximum delay of 6,000 ps and a minimum of 0 ps, and the hold
repair of layout adds the delay that their registers need. The same clause asks
the driver for 2.5 ns of setup and 0.5 ns of hold. The transmit outputs ask for
that hold, which layout meets with up to about 460 ps of delay after their
registers, and they keep 500 ps more setup than the clause for the board.

Port 4 has the 64-bit single-rate XGMII at 156.25 MHz. IEEE 802.3 times only the
pins of the 32-bit double-rate XGMII (clause 46), so the single-rate pins face
logic of the same clock with no timing from the standard. The inputs get no hold
credit, the outputs ask for 400 ps of hold, and the other side is given 2,400 ps
of the 6,400 ps period at every pin.

The integrator releases every reset from a register of its own clock (Interface,
section Clocks and resets), so the reset inputs get no hold credit either.

The core ports face logic on the same chip, and neither APB nor AXI-Stream gives
pin timing. Their delays are a budget. The other side is given 1,000 ps of the
period at every port, its registers hold the core inputs for 100 ps after the
clock, and the core holds its outputs for 100 ps.

The GMII byte buses are packed ``[port][bit]`` in the RTL and become one vector per
signal in the netlist (``gmii_rxd[47:0]``), so the constraints name their bits by flat
index (port times 8 plus bit). A pattern such as ``gmii_rxd[1]*`` would match only one
bit of the netlist.

Every clock has 50 ps of setup uncertainty and 20 ps of hold uncertainty. A hold
check compares two edges of the same clock cycle, so period jitter does not enter
it, and the 20 ps only cover the margin on clock-tree skew.

The fifteen clocks have no phase relation. Data crosses between a port domain and
the core only through the gray-coded FIFO and the level and toggle synchronizers.
Every path between the core clock and a port clock, in either direction, has a
maximum delay of 2,000 ps without clock latency, which is under one period of
either clock, so the bits of a gray-coded pointer and the input of a synchronizer
settle within one period of the receiving clock. The same paths have no hold check,
because the first synchronizer stage samples them at an arbitrary phase.

One path joins two port clocks. The 10 Gb/s MAC synchronizes the link-fault state
of its receive side into its transmit clock (``u_sync_tx_state``), and the path from
``xgmii_rx_clk`` to ``xgmii_tx_clk`` has the same maximum delay and no hold check.
Without it the two clocks, created unrelated with equal periods, timed this path
over a full period with a hold check. The timer finds no path in the other
direction and none between the GMII receive and transmit clocks of the MAC, and
the port clocks of the top reach no other unit. These four commands per port clock
and the two of the link-fault state are the only exceptions of the SDC.

Unit constraints
~~~~~~~~~~~~~~~~

Each unit is also synthesized and laid out as its own top, with the constraints of
``syn/rsp_unit.sdc``. The SDC creates a clock for every clock port that the unit has
(``clk`` at 2,500 ps, ``gmii_rx_clk`` and ``gmii_tx_clk`` at 8,000 ps,
``xgmii_rx_clk`` and ``xgmii_tx_clk`` at 6,400 ps), with the
uncertainties and crossing limits of the top. Interface ports become one port per
member (``in_i.valid``), so the SDC walks all ports instead of naming them.

.. list-table::
   :header-rows: 1

   * - Ports
     - Clock
     - Maximum delay
     - Minimum delay
   * - GMII pins of the MAC, XGMII pins of the 10 Gb/s MAC
     - ``gmii_rx_clk``, ``gmii_tx_clk``, ``xgmii_rx_clk``, ``xgmii_tx_clk``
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

``make synth`` of this tree, with the 10 Gb/s MAC, the port 4 attachment and the shared buffer in 128-bit rows, gave 484,282 cells (142,973 registers) and 239,716 um\ :sup:`2` with 155 macros, in the run that ``make pnr-top`` made before its layout. Release 1.0 gave 442,396 cells and 232,771 um\ :sup:`2` with 151 macros. The estimate of this tree misses the core clock by 132 ps on ``gmii_tx_rst_n[5]`` into the first stages of its transmit FIFO synchronizers and by 15.8 ps on the worst core path, in the transparent clock of port 4 (``egress_res`` into ``res_low``). The rest of this section is from the synthesis before the fixes of release 1.1. The layout estimate misses the core clock by 108 ps on the reset port ``gmii_rx_rst_n[0]`` into the first stages of its receive FIFO synchronizers (see below) and by 37.2 ps on the worst core path, in the transparent clock of port 4 (``link_add_q`` into ``base_low``). The worst XGMII paths of the netlist before buffering are the CRCs (-678 ps on transmit, a fan-out group that meets the clock once buffered, and -504 ps on receive, -130 ps with its heavy stages taken at 150 ps), which layout meets with more than 900 ps to spare in the unit (Layout, Results). A run one commit earlier, before a one-line change in forwarding, gave 481,059 cells and put the worst estimates on ``xgmii_rx_rst_n`` (-127 ps) and in the peer delay calculation (-43.2 ps). The figures below were measured by ``make synth`` on an earlier tree, with every unit of that tree in the build (QuadBox forwarding, two-step generation and the servo's first-acquisition guard included) and with the crossing limits of the Constraints section. The estimate includes the buffer trees, clock tree, wires and cell sizing that layout will add. The static timing of the written netlist does not. Its cells still have their first size and its nets no buffers, so every net with many loads, and every long single add, shows a delay there that layout will remove.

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

The top has about 480,000 cells, so we lay it out unit by unit. ``make pnr``
synthesizes every unit module that ``rsp_top`` instantiates as its own top (the
list and parameters are in ``syn/units.txt``, one layout per module type), runs the
stock OpenROAD flow scripts on ASAP7 with the settings of ``syn/layout.mk`` and the
constraints of ``syn/rsp_unit.sdc``, and then ``syn/check_layout.py``. ``UNITS``
picks some of the units. ``make pnr-top`` lays out the whole top in the same way with
``syn/rsp_top.sdc``. The check reads the flow's reports and fails on negative setup
or hold slack of any clock at either corner, on a clock period other than the
specification's, on a violation found by the router's DRC check of the routed
layout or an unrouted net, and on a missing report or report section. The tools
that run each step are listed in the tools folder.

``make pnr`` synthesizes every unit again and lays it out in emptied folders, so it
never checks a netlist or report of an earlier run. A unit whose synthesis or flow
fails is reported with the tail of its log and named in the final failure line.
Every layout is stored with a digest of the RTL, constraints and scripts it was made
from, and ``make equiv`` refuses a unit whose digest is not that of the tree.
``make pnr-top`` empties its folder in the same way and synthesizes the whole top
again when its sources have changed. ``make equiv-top``, ``make netlist-test`` and
``make netlist-reset`` refuse a netlist made from other sources.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - corners
     - WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), both timed for setup and hold
   * - core
     - 45 % utilization of the synthesized cell and macro area, square (20 % for the port 4 attachment, whose port buffers alone would fill the core)
   * - macros
     - placed by the flow's macro placer with a halo of 6 um at the sides and 3 um above and below
   * - pins
     - M4 and M6 on the left and right edges, M5 and M7 above and below, at every track
   * - register file pin access
     - via cuts blocked over the pin column of every ``fakeregfile_128x64`` during detailed routing (``syn/layout_pin_access.tcl``), and unblocked before the route DRC check (``syn/layout_route_check.tcl``)
   * - placement density
     - 0.60
   * - hold repair margin
     - 20 ps on estimated wires before routing, 5 ps on extracted wires after detailed routing (the tools folder's repair, run by the script after routing)

The RAM macros have one Liberty file each, which serves both corners, and an
abstract without layout, so their cells stay empty in the GDS. Each macro has its
signal pins on one vertical edge, on M4 at every third track, and the edges above
and below carry none. The halo at the sides therefore sets the channel that the
router has for the pins.

The units have up to 7,859 port bits (the peer delay unit, on a core of 95 um by
95 um), more than one layer at every other track can take. The pins are therefore
placed on two layers each way at every track.

The reset ports drive their registers without buffers until placement, so they
are left untimed in the floorplan step alone and are timed again from placement
on. At the end of the flow ``syn/layout_signoff.tcl`` writes ``6_signoff.rpt``
beside the flow's reports: the worst setup and hold slack of each clock at each
corner, the cell and macro counts and areas, the utilization and the count of
unrouted nets.

The timer puts the paths that end at a clock under a crossing limit (the maximum
delays of the Constraints section) in a path group of their own beside the clock's
group, and gives the worst path of each group. The report takes the worst over all
groups. Up to release 1.0 it took the first group. On the layouts of this tree that
was the crossing group for the core clock of both MACs and of the whole top, whose
setup slack at WC was therefore reported too high (+725.5 ps against +220.0 ps for
the MAC, +652.8 ps against +287.5 ps for the 10 Gb/s MAC, +386.9 ps against +28.1 ps
for the first whole-top layout). No other figure and no check result changed. The core clock
figures of the MAC and the whole top in release 1.0 came from the same reading and
are likely too high as well. Every figure below is from the corrected report.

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

The obstruction only steers the router and is not part of the layout. The router's
own report still counted vias beside it, which failed the fourth whole-top attempt on
14 V4 vias whose real geometry is clean. The script after detailed routing
(``syn/layout_route_check.tcl``) therefore runs the hold repair after routing first,
then deletes the V3 and V4 obstructions that lie inside the outline of a register
file, and leaves every other obstruction in place. It then runs the router's
``drt::check_drc`` over the whole routed design into ``5_route_drc.rpt``, the report
that the layout check counts. The old report is deleted first, so a check that does
not run leaves no report and the layout check fails. The layout check also reads the
router's own count after its last pass from ``5_2_route.log``, and that count is taken
with the obstructions in place (section Whole top).

The flow deletes every routing obstruction on its own in the final report step, but
only after it has written ``6_final.odb``. ``6_final.def`` and the GDS, which is
merged from that DEF, hold none. In the fourth whole-top attempt the step logged 164
deleted obstructions, the DEF had no blockages, and ``6_final.odb`` still held all
164. None of this reaches the route DRC report, which is written in the routing step.

We checked that the report counts real faults by running the same script by hand on
stage databases that the flow had written (``5_2_route.odb``, with the obstructions
still in place).

.. list-table::
   :header-rows: 1

   * - Database
     - Markers counted by the layout check
   * - whole top of the fourth attempt (``make pnr-top``), obstructions kept
     - 278, all on V4: the 14 via spacing markers of the router's report at the same places, and 264 between the power grid's V4 vias and the obstructions (88 cut shorts, 176 cut spacing), which the router's report leaves out
   * - the same, after the script deleted the 164 obstructions
     - 0
   * - host port unit (``make pnr UNITS=rsp_host``), a 20 um square M3 obstruction added at the centre of the core
     - 413 shorts on M3, after the script deleted the unit's 16 register file obstructions and kept the added one

Hold at the buffer's macro pins
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The measurements of this section were made on the buffer of release 1.0, whose
rows were 64 bits wide. ``make pnr`` of the buffer unit alone (``make pnr
UNITS=rsp_bufmgr``), without the hold repair after routing, failed hold at BC by 14.1 ps with +7.6 ps setup at WC, as in
both earlier attempts. We timed its ten worst hold paths with the router's timer on the flow's stage
databases: ``5_1_grt.odb`` with ``estimate_parasitics -global_routing``, the wires on
which the last hold repair before routing worked, and ``6_final.odb`` with the
flow's extracted ``6_final.spef`` (``report_checks -path_delay min -corner BC -format
full_clock_expanded``). All ten run from a bank request register of
``u_ram.g_bank[n]`` into pin ``g_col[0]`` of the bank's first ``fakeram7_2048x39``,
whose Liberty asks for 50 ps of hold. Figures are in ps at BC, each pair given as
global route / after detailed routing and extraction. Data cells exclude the
register's clock-to-output delay, which changed by under 2 ps.

.. list-table::
   :header-rows: 1

   * - Path (bank, register, macro pin)
     - Launch latency
     - Capture latency
     - Data cells
     - Data wires
     - Hold slack
     - Hold slack with the repair after routing
   * - 15, ``bank_addr[2]``, ``addr_in[2]``
     - 269.9 / 219.7
     - 305.0 / 257.4
     - 15.8 / 15.4
     - 74.6 / 27.7
     - +37.2 / -14.1
     - +46.8
   * - 15, ``bank_addr[4]``, ``addr_in[4]``
     - 270.0 / 219.7
     - 305.0 / 257.4
     - 18.7 / 15.0
     - 59.1 / 29.6
     - +24.9 / -12.4
     - +56.6
   * - 15, ``bank_addr[8]``, ``addr_in[8]``
     - 269.6 / 219.5
     - 305.0 / 257.4
     - 18.9 / 14.2
     - 80.2 / 32.5
     - +49.6 / -6.7
     - +41.4
   * - 14, ``bank_addr[0]``, ``addr_in[0]``
     - 274.1 / 223.1
     - 318.7 / 270.6
     - 41.9 / 38.5
     - 47.9 / 24.1
     - +25.1 / -6.5
     - +39.1
   * - 9, ``bank_addr[9]``, ``addr_in[9]``
     - 269.8 / 219.2
     - 343.4 / 273.1
     - 35.8 / 34.7
     - 76.7 / 31.4
     - +24.5 / -5.7
     - +41.4
   * - 14, ``bank_addr[9]``, ``addr_in[9]``
     - 275.2 / 223.7
     - 318.7 / 270.6
     - 38.4 / 35.5
     - 53.9 / 29.1
     - +28.2 / -4.5
     - +50.8
   * - 14, ``bank_addr[1]``, ``addr_in[1]``
     - 275.0 / 223.5
     - 318.7 / 270.6
     - 35.4 / 28.6
     - 53.7 / 37.5
     - +24.7 / -3.0
     - +40.5
   * - 9, ``bank_addr[5]``, ``addr_in[5]``
     - 280.6 / 228.1
     - 343.4 / 273.1
     - 40.4 / 37.5
     - 63.4 / 23.7
     - +25.1 / -2.8
     - +42.7
   * - 14, ``bank_we``, ``we_in``
     - 275.6 / 223.9
     - 318.7 / 270.6
     - 16.6 / 17.2
     - 55.2 / 36.6
     - +23.6 / -1.0
     - +71.5
   * - 8, ``bank_addr[9]``, ``addr_in[9]``
     - 269.2 / 218.7
     - 345.3 / 274.7
     - 56.2 / 53.1
     - 65.5 / 32.5
     - +20.7 / +1.1
     - +39.2

The capture clock of the macro is 35 to 76 ps later than the launch clock on global
routes and 38 to 56 ps later after routing, so the skew itself moved by less than
3 ps on the worst path. Both latencies fall by about 50 ps after extraction, and the
cells of the data path by 0.4 to 6.8 ps. The wires of the data path lost 16 to 48 ps,
and on the worst path the net from the address driver to the two macros of the bank
came to 27.7 ps against 74.6 ps estimated (57 fF against 69 fF). The hold repair
before routing therefore saw these paths meet its 20 ps margin, by 20.7 to 49.6 ps,
and put no hold cell on any of the ten.

That run had 25,193 hold cells: 18,659 from the repair after the clock tree, which
stopped at its buffer limit, and 6,592 from the repair after global routing. 22,692
of them drive logic, 3,811 registers and 160 macro pins, 83 of them pins of the bank
macros. Half lie within 0.7 um of the pin they drive, nine in ten within 2.7 um. The
strips 10 um wide outside the pin edge of each bank macro (the 6 um halo included)
are 1 % to 7 % filled, but for one that reaches into the logic (27 %), so the packed
rows that the repair reported (for 848 fixes after the clock tree, 2,433 after global
routing) are not beside the bank pins. Most of the padding is on the unit's inputs: in
a run of the flow's clock tree step on the placed unit, 3,654 ends missed hold at BC on
placement estimates, and 3,609 of them start at an input port, whose minimum delay of
100 ps is counted from the clock's source while the registers see the latency of the
tree, and only 45 at a register (the worst by 30 ps). The core clock tree of this unit has a latency of 218 to
545 ps at WC (327 ps skew) and 104 to 282 ps at BC after routing. A tree built with a
skew limit of 50 ps (``clock_tree_synthesis -max_skew 50`` on the placed unit) came to
17 ps of skew but left as many ends under 20 ps of hold slack (7,688 against 7,297),
so balancing the tree would not remove that padding.

The figures point to the wire estimate, not to the skew or the room beside the pins.
A hold repair after detailed routing (kept in the tools folder, since it uses the
router's own repair command, and run first by the script after routing) therefore
repairs hold again on extracted wires, to a margin of 5 ps, and routes and extracts
the touched nets again. Ends that meet the margin are left as they are, and setup is
kept. In the buffer unit it added 338 hold cells and resized 268 cells. On nine of
the ten paths above one of the new cells lies within 2.6 um of the macro pin, on the
tenth they lie beside the launching register, and the ten paths end with 39 to 72 ps
of hold slack. In a unit where every end meets the margin it changes nothing. The
last column of the table is from ``make pnr UNITS=rsp_bufmgr`` with the hook.

Results
~~~~~~~

Every figure of the table below comes from one ``make pnr`` of all 20 unit module
types on the RTL and constraints of this tree, with ``NUM_CORES=2 NPROC=2``, which
took 50 minutes beside the whole-top layout. The last column is from the
``make equiv`` that followed it on four threads (``NPROC=4``), which proved the 20
routed netlists in 3.5 minutes with 1.6 GB at most. Each unit was synthesized and
laid out afresh in emptied folders. Setup and hold slack are the worst of each clock
at WC and at BC on extracted wires after detailed routing, with the uncertainties of
the SDC. The area is that of the standard cells, with the clock tree and repair
buffers and without fill and taps, plus that of the macros. The router column gives
the markers of the route DRC report. The layout check also read the router's own
count after its last pass for every unit and found it zero.

.. list-table::
   :header-rows: 1

   * - Unit (``make pnr``)
     - Clock
     - Cells
     - Macros
     - Area, cells + macros (um\ :sup:`2`)
     - Utilization (%)
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Router violations
     - Unrouted nets
     - Equivalence (``make equiv``)
   * - ``rsp_ptp_fork`` (PTP record fork)
     - ``clk``
     - 21
     - 0
     - 2 + 0
     - 1.1
     - +330.8 / +395.3
     - +109.7 / +40.2
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_stepconv`` (step converter)
     - ``clk``
     - 46,584
     - 0
     - 5,691 + 0
     - 56.9
     - +272.7 / +363.3
     - +63.3 / +18.8
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_timebase`` (time base)
     - ``clk``
     - 3,888
     - 0
     - 484 + 0
     - 53.4
     - +219.0 / +850.4
     - +38.6 / +20.0
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_tagger`` (tagger)
     - ``clk``
     - 3,817
     - 0
     - 453 + 0
     - 54.6
     - +247.4 / +351.2
     - +47.4 / +19.6
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_tc`` (transparent clock)
     - ``clk``
     - 5,573
     - 0
     - 692 + 0
     - 53.2
     - +260.3 / +364.2
     - +37.7 / +19.6
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_classifier`` (classifier)
     - ``clk``
     - 12,323
     - 0
     - 1,516 + 0
     - 56.7
     - +340.9 / +398.6
     - +29.8 / +18.3
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_bmc`` (best master)
     - ``clk``
     - 27,987
     - 0
     - 3,051 + 0
     - 54.3
     - +261.6 / +357.5
     - +33.3 / +19.8
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_ptpgen`` (PTP generator)
     - ``clk``
     - 4,543
     - 0
     - 552 + 0
     - 57.7
     - +746.7 / +1,121.1
     - +37.4 / +18.7
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_supgen`` (supervision generator)
     - ``clk``
     - 3,098
     - 0
     - 384 + 0
     - 56.6
     - +800.8 / +1,140.1
     - +23.3 / +19.5
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_pdelay`` (peer delay)
     - ``clk``
     - 50,559
     - 0
     - 5,865 + 0
     - 64.4
     - +242.8 / +877.9
     - +36.5 / +15.6
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_servo`` (servo)
     - ``clk``
     - 45,940
     - 0
     - 5,531 + 0
     - 62.2
     - +137.5 / +313.1
     - +41.5 / +15.1
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_mac`` (MAC)
     - ``clk``
     - 23,981
     - 0
     - 3,207 + 0
     - 55.2
     - +262.4 / +358.2
     - +23.4 / +18.4
     - 0
     - 0
     - proved, exit 0
   * -
     - ``gmii_rx_clk``
     -
     -
     -
     -
     - +971.8 / +986.2
     - +66.0 / +19.5
     -
     -
     -
   * -
     - ``gmii_tx_clk``
     -
     -
     -
     -
     - +1,692.1 / +1,860.3
     - +66.5 / +20.0
     -
     -
     -
   * - ``rsp_xmac`` (10 Gb/s MAC)
     - ``clk``
     - 35,468
     - 0
     - 4,425 + 0
     - 56.3
     - +293.2 / +373.3
     - +41.0 / +17.9
     - 0
     - 0
     - proved, exit 0
   * -
     - ``xgmii_rx_clk``
     -
     -
     -
     -
     - +934.9 / +964.5
     - +65.1 / +18.9
     -
     -
     -
   * -
     - ``xgmii_tx_clk``
     -
     -
     -
     -
     - +936.4 / +964.8
     - +63.4 / +17.9
     -
     -
     -
   * - ``rsp_attach_mux`` (port 4 attachment)
     - ``clk``
     - 1,765
     - 0
     - 149 + 0
     - 46.1
     - +142.3 / +299.1
     - +74.8 / +24.5
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_csr`` (registers)
     - ``clk``
     - 50,264
     - 2
     - 5,400 + 562
     - 59.4
     - +558.3 / +1,031.3
     - +47.9 / +18.7
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_host`` (host port)
     - ``clk``
     - 15,860
     - 8
     - 1,897 + 2,247
     - 52.1
     - +153.2 / +306.0
     - +40.0 / +13.0
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_fwd`` (forwarding)
     - ``clk``
     - 46,957
     - 8
     - 5,494 + 2,247
     - 55.7
     - +23.7 / +256.3
     - +59.6 / +13.7
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_queue`` (queues)
     - ``clk``
     - 41,451
     - 36
     - 4,794 + 22,537
     - 46.9
     - +287.1 / +378.1
     - +61.4 / +16.9
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_dupdisc`` (duplicate table)
     - ``clk``
     - 11,830
     - 32
     - 1,330 + 22,472
     - 45.7
     - +214.7 / +340.6
     - +54.5 / +19.4
     - 0
     - 0
     - proved, exit 0
   * - ``rsp_bufmgr`` (buffer)
     - ``clk``
     - 91,015
     - 69
     - 10,094 + 121,882
     - 46.5
     - +3.8 / +236.3
     - +57.1 / +16.1
     - 0
     - 0
     - proved, exit 0

All 20 unit module types pass. One of each type holds 522,924 standard cells of
61,010 um\ :sup:`2` and 155 macros of 171,947 um\ :sup:`2`. Every unit routes with no
violation and no unrouted net, every routed netlist is proved equal to its RTL, and
setup and hold are met everywhere. The worst setup slack at WC is that of the buffer
(+3.8 ps), on the path from the writer input ``wr_i[2].word`` through admission to
the output ``admit_o[2].admitted``. The path runs straight through the unit, so it
has 20 % of the period inside it (section Unit constraints), and its real margin
depends on the neighbours' share, which only the whole-top layout times. The next is
forwarding (+23.7 ps, from the configuration input ``cfg.set`` into the issue
stage's job register ``u_issue.a_job``). Forwarding had +154.5 ps in release 1.0, so
its figure moves by more than 100 ps between syntheses of nearly the same RTL. The
servo (+137.5 ps), the port 4 attachment (+142.3 ps) and the host port (+153.2 ps)
follow. The units whose RTL the fixes of this tree changed (classifier, best-master
unit, transparent clock, peer delay, time base and both MACs through their FIFO)
meet the core clock by +219.0 ps or more at WC. The peer delay unit, with the flag per
port that keeps a refused exchange from counting a second miss, meets it by +242.8 ps.
The other 19 units, whose RTL that flag did not touch, came out with the same cells,
area and slack as in their layout before it, to the last digit.

Hold slack at BC ends between +13.0 ps and +24.5 ps on every unit (+40.2 ps on the
PTP record fork), because the repair before routing pads the ends to its 20 ps margin
on estimated wires, and extraction takes up to 9 ps of that back. The GMII and
XGMII receive inputs, now without hold credit, meet hold at BC with the repair's
margin.

The route DRC check deleted 172 register file obstructions over the 20 units (72 in
the buffer, 64 in the queue, 16 each in forwarding and the host port, 4 in the CSR
unit) and found no violation in any unit. The hold repair after routing changed the
buffer and the queue, and every other unit met the 5 ps margin on extracted wires.

In release 1.0 the buffer unit, then with 64-bit rows, failed on hold at BC in its
two first attempts, on the paths from the bank address registers
(``u_ram.g_bank[n].bank_addr``) into the address pins of the ``fakeram7_2048x39``
macros of the banks, whose Liberty asks for 50 ps of hold. The first attempt repaired
hold to the 20 ps margin on estimated wires after global routing, and the slack on
extracted wires ended at -14.1 ps. The second, with a hold repair margin of 60 ps for
this unit alone, ended at -21.7 ps, because the repair then traded hold against setup.
The repair after routing (section Hold at the buffer's macro pins) passed the third.

Whole top
~~~~~~~~~

``make pnr-top NUM_CORES=4`` synthesized the whole top of this tree afresh and laid
it out with the settings and constraints above, in 2,361 s of flow steps on four
cores and 10.2 GB at most. It ran beside ``make pnr`` of the units on two more cores,
in a build folder of its own, and took 44 minutes with synthesis. The layout check
passes: setup and hold are met on every clock at both corners, every net is routed,
and the route DRC report holds no violation.

.. list-table::
   :header-rows: 1

   * - Item (``make pnr-top``)
     - Result
   * - hold buffers
     - 119,773 after the clock tree, where the repair stopped at its buffer limit, 77,021 after global routing, and 430 (with 225 resized cells) in the repair after detailed routing on extracted wires
   * - cells and area
     - 701,892 standard cells, 86,726 um\ :sup:`2`, and 155 macros, 171,947 um\ :sup:`2`, 49.1 % of a core of 526,532 um\ :sup:`2`
   * - detailed routing
     - 41,688 violations after the first pass, 0 at its end and again at the end of both reroutes of the repair after routing, 4.28 m of wire, no unrouted net, 0 markers in the route DRC report after the check deleted the 172 register file obstructions
   * - core clock (2,500 ps), setup WC / BC
     - +3.8 / +803.3 ps
   * - core clock, hold WC / BC
     - +38.9 / +13.3 ps
   * - GMII receive clocks (8,000 ps), worst setup WC, worst hold BC
     - +910.1 ps (port 5), +18.3 ps (port 5)
   * - GMII transmit clocks (8,000 ps), worst setup WC, worst hold BC
     - +1,584.5 ps (port 4), +19.3 ps (port 0)
   * - XGMII receive clock (6,400 ps), setup WC, hold BC
     - +1,572.1 ps, +16.8 ps
   * - XGMII transmit clock (6,400 ps), setup WC, hold BC
     - +1,283.0 ps, +17.7 ps

The core clock meets setup at WC by 3.8 ps only. The worst path runs from the APB
input ``paddr[13]`` into the peer delay configuration register of the CSR unit
(``u_csr.u_ptp.pdelay_cfg[0]``). Of the 2,074 ps that it takes after the input delay
at WC, 1,095 ps are the 41 hold buffers that the repairs put on it. The input's
minimum delay of 100 ps counts from the clock's source, while the register's clock
arrives through the tree (624 ps later at WC), so hold at BC needs that padding and
setup at WC pays for it. The worst path between registers meets the core clock by
+105.4 ps (a 32-bit counter of the APB block, ``u_csr.u_apb.evict_count``). On
extracted wires after the first detailed routing the core clock missed setup at WC by
97.2 ps, with its worst end at the APB read data register (``u_csr.u_apb.rdata_q``).
The repair after routing took this to -19.7 ps in its first round and to +3.8 ps in
its second.

The layout of release 1.1, before the fixes of this tree and with the receive inputs
still timed with 400 to 500 ps of hold credit, had 652,840 cells and met the core
clock by +94.2 ps at WC and hold by +9.7 ps at BC.

The whole-top attempts on release 1.0 are described below. Its fifth and last attempt
failed the check on the router's own count of 14 V4 vias beside the pin access
obstructions, where the run on this tree ended with a count of 0.

On release 1.0, the fifth attempt (``make pnr-top NUM_CORES=3``) laid out the
synthesized netlist of the fourth attempt below with the route DRC check of the section Register file pin
access, in 27 minutes of flow steps on three cores. Its routed netlist and its
``6_final.def`` are byte for byte equal to those of the fourth attempt, the detailed
routing log shows the same violation counts pass by pass, and
``syn/check_layout.py`` gives the same slack, cell, area and utilization figures
(table below). The check deleted the 164 register file obstructions after the hold
repair, and ``5_route_drc.rpt`` holds no violation. ``make pnr-top`` still fails, on
the second rule of the layout check that reads the router's own count after its last
pass in ``5_2_route.log``. That count is 14, the V4 vias beside the obstructions
described below, and it is taken before the obstructions are deleted. The final
report step of the flow now deletes no obstruction, since none is left. Run by hand
on the fifth attempt's ``6_final.odb``, after fill, ``drt::check_drc`` found no
violation there either.

The fourth attempt (``make pnr-top NUM_CORES=4``) laid out synthesis's netlist of the
whole top on the RTL of release 1.0, with the settings above and the hold repair after
routing, in 36 minutes of flow steps on four cores. Synthesis gave 442,396 cells
(131,707 registers) and 151 macros. Setup and hold are met on every clock at both
corners and every net is routed, but detailed routing left 14 violations, so
``make pnr-top`` failed.

.. list-table::
   :header-rows: 1

   * - Item (``make pnr-top``, fourth and fifth attempts)
     - Result
   * - core clock tree
     - latency 380 ps to 682 ps at WC on placement estimates, skew 302 ps
   * - hold buffers
     - 91,387 after the clock tree, 24,935 after global routing, 364 after detailed routing on extracted wires (with 478 resized cells, 7 buffers and 16 resized cells for 22 slew violations)
   * - cells and area
     - 593,139 standard cells, 74,451 um\ :sup:`2`, and 151 macros, 170,823 um\ :sup:`2`, 47.9 % of a core of 512,172 um\ :sup:`2`
   * - detailed routing
     - 33,898 violations after the first pass, 21 at its end (20 via spacing on V4, 1 short on M6), 14 after the routing of the repair after routing (via spacing on V4), 4.60 m of wire, no unrouted net
   * - core clock (2,500 ps), setup WC / BC
     - +360.3 / +1,211.0 ps (the WC figure likely that of the crossings, section Layout)
   * - core clock, hold WC / BC
     - +51.7 / +16.0 ps (+5.3 ps at BC before the repair after routing)
   * - GMII receive clocks (8,000 ps), worst setup WC, worst hold BC
     - +1,037.9 ps (port 5), +18.4 ps (port 5)
   * - GMII transmit clocks (8,000 ps), worst setup WC, worst hold BC
     - +1,329.3 ps (port 1), +18.8 ps (port 3)

All 14 violations lie between a via on V4 and the via obstruction of the register file
pin access hook (section Register file pin access), at the pin columns of two
``fakeregfile_128x64`` of the buffer's accounting RAMs (``u_bufmgr.u_acct``, rows of
``u_count`` and ``u_end``, at x = 172.1 um and 246.2 um). The router reported them as
hemmed in by obstructions and supply wires. The obstruction is a routing aid, which the
flow deletes before it writes the final DEF: with the 164 via obstructions taken off
``6_final.odb``, the router's ``drt::check_drc`` found no violation in the routed top. The
layout check then counted the router's report and the router's own count in the
route log, so it failed on both. The hold of the bank address paths,
which failed the third attempt by 0.9 ps, is met: the worst core hold end at BC was
a bank macro address pin of the buffer unit at +5.3 ps after routing, and the repair
after routing raised it.

The third attempt, on the RTL of commit 05d5bb9 with the hold repair margin alone (74
minutes on two cores, 445,767 cells), routed with no violation, met setup on every
clock (+299.2 ps on the core clock at WC) and missed hold at BC by 0.9 ps on a bank
address register of the buffer unit (``u_bufmgr.u_ram.g_bank[6].bank_addr[8]``) into
a macro address pin. Its clock tree had a latency of 440 ps to 728 ps (skew 288 ps),
and it needed 112,580 hold buffers after the clock tree and 61,386 after global
routing.

Two earlier attempts on the whole top, with the SDC's 50 ps uncertainty on hold as
well as setup and without the pin access hook, failed the layout check. The first (2 um
halo, 50 % utilization) ended detailed routing with 4,329 router violations, and
the second (6 um halo at the pin sides, 45 % utilization) with 8,087, of them 8,075
within 3 um of a register file pin edge. In the second, the hold repairs stopped at
their buffer limit after 251,607 buffers, and every clock missed hold at BC by
10.8 ps to 13.9 ps after global routing, on registers' own enable loops of about
49 ps at BC against the 63 ps that 50 ps of uncertainty and the flop's hold time
ask for. Setup was met with +19.1 ps at WC (+70 ps in the first run).

Netlist checks
~~~~~~~~~~~~~~

The simulations run synthesis's netlist with the PDK's cell models, without
their timing, and the macro models of ``syn/models``. The cover-point collectors
of the testbench are left out, because they bind to signals inside ``rsp_top``
that the flat netlist does not have. Every check below was run on synthesis's netlist
of the whole top of this tree (484,282 cells), the one that ``make pnr-top`` laid out.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - ``ring_sync``, four switches in a ring, host frames and 24 Syncs through three transparent clocks each
     - ``make netlist-test``
     - passed in 6 minutes, 359 frames matched by the model with no error, transparent-clock error at most 1.5 ns over 72 hops for Syncs and 2.0 ns for Syncs with a VLAN tag
   * - start from unknown state, all resets low for 64 core cycles, then every control output and the XGMII transmit pins checked at every clock edge for 6,000 core cycles
     - ``make netlist-reset``
     - passed, 75,188 checks, every control output and XGMII transmit pin known after reset
   * - synthesis's netlist against the RTL, after four rounds of every clock
     - ``make equiv-top EQUIV_NETLIST=$(BUILD)/synth/rsp_top_net.v EQUIV_NAME=synth``
     - proved (exit 0) at the first run, in 11 minutes on four threads (``NPROC=4``) with 5.8 GB at most under the default limit of 8 GB, 17,162 points compared. Release 1.0 gave no answer in two runs in reset mode
   * - the routed netlist of ``make pnr-top`` against the RTL, after four rounds of every clock
     - ``make equiv-top``
     - proved (exit 0) at the first run, in 3.6 minutes on four threads with 9.2 GB at most under a limit of 16 GB (``make equiv-top EQUIV_MEMORY_GB=16 NPROC=4``), 17,162 points compared. Its peak lies above the default limit of 8 GB

Equivalence
~~~~~~~~~~~

The equivalence check compares a routed netlist with a reference written from the
RTL, with the macros compared at their pins. ``make equiv`` checks every routed unit
against the RTL of that unit with the same parameters, guided by the stages of the
unit's synthesis. Only a proof passes.

A unit of one clock is checked in reset mode. Both designs start from any state,
``rst_n`` is held for four cycles, and from then on every output and macro pin must
agree. Registers that no reset sets power up free in both. Each MAC has three clocks,
and the checker counts reset cycles on one clock only, so reset mode ends there
without an answer. Both MACs are therefore checked in replace mode: after four rounds
of all three clocks, every power-up state of the netlist must act as some power-up
state of the RTL. Nothing is compared during the four rounds, and the checker does
not judge glitches or crossings between the clocks in this mode. The whole top has
fifteen clocks and gets the same mode.

The first runs on the whole top found the netlists different from the RTL at
``wd_in[0]`` of a macro of the queue's pool RAM, in the first cycle after the resets.
The pin is driven by ``in_entry``, a data register without a reset, which synthesis
had made a constant because it only ever loads one value. The RTL register holds an
unknown power-up value until its first load, so the check saw a difference at the
macro pin before any write. Synthesis now keeps every register whose power-up value
can outlast the four reset cycles of the check. The check itself is not relaxed.

On this tree ``make equiv-top`` proved both synthesis's netlist and the routed
netlist of the whole top equal to the RTL in replace mode, each at the first run
(section Netlist checks), and ``make equiv`` proved all 20 routed units, the two
MACs in replace mode and the others in reset mode. On release 1.0 the check of
synthesis's netlist gave no answer in two runs in reset mode (90 minutes on one thread, and 65 minutes on four
threads, 6.1 GB), and neither compared a point. Replace mode leaves the resets out
of the comparison, so it does not show that the netlist starts as the RTL does.
``make netlist-reset`` covers that part.
