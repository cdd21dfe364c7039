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
bit of the netlist. Every clock has 50 ps of uncertainty.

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

We lay out synthesis's netlist of the whole ``rsp_top`` with the stock OpenROAD flow
scripts on ASAP7. ``make pnr`` runs the flow with the settings of ``syn/layout.mk``
and the constraints of ``syn/rsp_top.sdc``, then ``syn/check_layout.py``. The check
reads the flow's reports and fails on negative setup or hold slack of any clock at
either corner, on a clock period other than the specification's, on a router DRC
violation or an unrouted net, and on a missing report or report section. The tools
that run each step are listed in the tools folder.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - corners
     - WC (SS, 0.63 V, 100 C) and BC (FF, 0.77 V, 25 C), both timed for setup and hold
   * - core
     - 50 % utilization, square, 684 um on a side
   * - macros
     - 143, placed by the flow's macro placer with a halo of 2 um
   * - placement density
     - 0.60

The RAM macros have one Liberty file each, which serves both corners, and an
abstract without layout, so their cells stay empty in the GDS. The reset ports
drive their registers without buffers until placement, so they are left untimed
in the floorplan step alone and are timed again from placement on. At the end of
the flow ``syn/layout_signoff.tcl`` writes ``6_signoff.rpt`` beside the flow's
reports: the worst setup and hold slack of each clock at each corner, the cell and
macro counts and areas, the utilization and the count of unrouted nets.

Results
~~~~~~~

One run of ``make pnr`` on the whole top was made on the tree of the layout commit,
with the netlist of ``make synth`` and the crossing limits. It took 87 minutes on
four cores of a shared machine. Detailed routing ended with router DRC violations,
and the final step stopped because extraction refuses a layout with shorts, so the
sign-off report was not written and ``make pnr`` fails. The timing figures below
are those of the flow's reports and repair steps up to global routing, on estimated
wires. The flow times both corners in each of these steps and reports the worse of
the two. An earlier run on the same RTL was ended by the machine running out of
memory during global placement.

.. list-table::
   :header-rows: 1

   * - Item (``make pnr``)
     - Result
   * - standard cells from synthesis, macros
     - 444,491 cells, 143 macros
   * - core clock setup after placement, ideal clocks, before repair
     - -385 ps (``rst_n`` into the bank enables of the shared buffer), -119 ps between registers (a reader's length into a bank enable)
   * - hold after the clock tree, before repair
     - -574 ps worst, 104,913 endpoints failing
   * - after the clock tree and its repair
     - setup -12 ps (2 endpoints), hold -15 ps worst, 44,712 endpoints failing
   * - core clock setup after global routing and repair
     - +70 ps, shortest period met 2,430 ps (412 MHz)
   * - GMII receive and transmit clocks setup after global routing
     - +4,065 ps and +3,098 ps worst
   * - hold after global routing and repair
     - -0.06 ps worst, 3 endpoints failing (write data registers of the counter RAM's macro rows into the macro)
   * - cells after global routing
     - 718,960, with the taps and the hold buffers of both repairs
   * - area after global routing
     - 84,157 um\ :sup:`2` of standard cells and 168,576 um\ :sup:`2` of macros, 54.7 % of the core of 462,356 um\ :sup:`2`
   * - global route wire length
     - 5.24 m
   * - detailed routing
     - 674,796 nets, 4.18 m of wire, 5.54 million vias
   * - router DRC violations after four rounds
     - 4,329, of them 3,930 on M4, mostly spacing, end-of-line and shorts where pins beside the register file macros are hemmed in
   * - extraction, timing on routed wires, unrouted nets, sign-off report
     - not reached, extraction refused 783 faults of the layout

Because extraction refused the layout, we ran the sign-off script of ``make pnr``
(``syn/layout_signoff.tcl``) by hand on the routed database of the same run, with
wire loads estimated from placement instead of extracted ones. These figures are
estimates, not sign-off.

.. list-table::
   :header-rows: 1

   * - Corner
     - Clock
     - Setup slack (ps)
     - Hold slack (ps)
   * - WC
     - ``clk`` (2,500 ps)
     - +368
     - +7.5
   * - WC
     - GMII receive (8,000 ps), worst port
     - +1,305 (port 5)
     - +42.9 (port 0)
   * - WC
     - GMII transmit (8,000 ps), worst port
     - +1,544 (port 2)
     - +55.0 (port 0)
   * - BC
     - ``clk`` (2,500 ps)
     - +1,161
     - -14.3
   * - BC
     - GMII receive (8,000 ps), worst port
     - +1,649 (port 5)
     - -7.5 (port 2)
   * - BC
     - GMII transmit (8,000 ps), worst port
     - +1,791 (port 2)
     - -0.8 (port 0)

The setup figures of the GMII clocks include the crossings into them, measured
against the 2,000 ps limit. On the same database the script counts 658,045
standard cells (82,381 um\ :sup:`2`, taps and fill left out), 143 macros
(168,576 um\ :sup:`2`), 54.3 % utilization of the 462,356 um\ :sup:`2` core,
and no net without wires.

The hold repair carries most of the work. The worst end after the clock tree is the
input register of ``s_axis_tdata`` in the host unit. Every core input has a minimum
delay of 100 ps against the clock at the port, while the core clock tree (109,980
sinks) adds 416 ps to 669 ps of latency at the registers, and ``rst_n`` reaches
every register of the core through its reset logic. Between registers the tree's
skew of 254 ps and the 50 ps of uncertainty, which holds for hold checks too, ask
for padding on short paths. The repair after the clock tree stopped at its limit
of hold buffers, and the repair after global routing brought hold to -0.06 ps.

The router faults gather in the narrow channels between the register file macros
of the queue's next-pointer RAM, the counter RAMs of the register block and the
shared buffer, which the macro placer set 2 um apart by their halo.

Netlist checks
~~~~~~~~~~~~~~

The simulations run synthesis's netlist with the PDK's cell models, without
their timing, and the macro models of ``syn/models``.

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - ``tc_sync_bad_fcs``, one switch whose ring ports carry twelve Syncs through the transparent clock, three of them with a bad FCS
     - ``make netlist-test``
     - passed in 3 min 17 s
   * - ``ring_sync``, four switches in a ring, host frames and 24 Syncs through three transparent clocks each
     - ``make netlist-test NETLIST_TEST=ring_sync NETLIST_NODES=4``
     - passed in 9 min 39 s
   * - start from unknown state, all resets low for 64 core cycles, then every control output checked at every clock edge for 6,000 core cycles
     - ``make netlist-reset``
     - fails: ``m_axis_tlast`` is unknown in all 6,000 checks, every other control output is known
   * - synthesis's netlist against the RTL, after the resets
     - ``make equiv EQUIV_NETLIST=... EQUIV_NAME=synth``
     - not equivalent after 50 min: the first difference is at the write data pin ``wd_in[0]`` of a macro of the queue's pool RAM in the first cycle after the resets
   * - the routed netlist of the layout run against the RTL, after the resets
     - ``make equiv``
     - not equivalent after 24 min, with the same first difference

The same reset testbench on the RTL of that tree also left ``m_axis_tlast``
unknown. It was driven from the storage of the host unit's transmit FIFO, which has
no reset. The RTL now holds it low while ``m_axis_tvalid`` is low, and the reset
testbench on the RTL of the current tree passes (70,500 checks, run in the simulator
with ``rtl/rsp_top.f`` in place of the netlist). The netlist has not been made and
checked again since. A first
equivalence job that named no reset ended without an answer after 47 minutes,
because synthesis had turned registers that no reset sets into constants.
The second job found its difference at a macro pin in the first cycle after the
resets. Synthesis took 2,103 register bits that no reset sets to power up as
constants, which may explain it, but the difference was not traced, so the check
does not pass.

Not run: the sign-off report, a layout unit by unit, and synthesis and layout of the
current tree, which holds the depth-path fixes, the proxy node table in RAM and the
other RTL changes made while the layout ran.
