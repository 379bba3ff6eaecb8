======
Layout
======

Every unit of the block is placed and routed on its own on ASAP7 at
533 MHz, from the netlist of ``make synth-unit``, under the stock
OpenROAD-flow-scripts. The settings are in ``pnr/config.mk``, the
constraints in ``pnr/imc.sdc``, and the flow's hooks in ``pnr/``. The tools
that run each step are named in ``tools/README.rst``.

``make pnr`` lays out the units ``PNR_JOBS`` at a time, largest first,
each on ``PNR_CORES`` cores, prints a row of
sign-off figures for each (``pnr/summary.py``), proves every routed netlist
equal to its RTL (``make eq-units``) and runs the gate-level smoke test of
the synthesized ``imc_top`` (``make gate-sim``). Every step runs even when
an earlier one fails, and the target fails if any of them does. ``make
pnr-unit UNIT=imc_alloc`` lays out one unit. None of these runs in CI.

A unit is synthesized, laid out and proved with its own parameter
defaults, so these must be the parameters of each of its instances in
``imc_top``. ``syn/unit_params.py`` elaborates ``imc_top`` and the units
together with slang and compares every overridable parameter of every
instance with the unit's default, a value by its constant and a type by
the structure it resolves to. ``make synth-unit`` runs it for its unit
before synthesis, so ``make pnr-unit`` and ``make eq-synth`` do too, and
``make eq`` runs it before the proof. ``make unit-params`` checks every unit
of ``PNR_UNITS`` and ``EQ_UNITS`` and runs in CI. A difference fails the
target with a line that names the unit, the instance, the parameter and
both values, and a check that cannot decide fails as well.

Constraints
===========

The clock has a period of 1,876 ps. Every port except the clock has a
maximum delay of 563 ps (30% of the period), in and out. Inputs are
driven by a ``BUFx2`` cell and outputs carry 2 fF.

Hold across a boundary is split between the two units. Outputs have a
minimum delay of -30 ps, so the driving unit must hold an output for 30 ps
after the clock, and inputs have a minimum delay of 10 ps, so the receiving
unit can count on 10 ps of that. A path from one unit into the next then
meets hold with 20 ps left for the skew between the clocks of its two
registers. A register and the output's port buffer take about 40 ps at
BC, which covers the driving unit's part without hold buffers. A path that
runs through a unit from an input to an output must itself take 20 ps.

Port delays count from the clock port plus the insertion delay of the
unit's clock tree at each corner. One set of constraints times both
corners, and a latency set on a virtual clock or on the clock port is one
number for both, while the tree at BC is about half as long as at WC. The
delays are therefore referred (``-reference_pin``) to the clock pin of the
register whose arrival at WC is the median of the unit's registers, and
the timer takes that pin's arrival at each corner. Before the clock tree is
built the clock is ideal and the delays count from the clock port. Each
timing repair after that, at the clock-tree step and after global routing,
first picks the median register again with the parasitics of the moment,
and so does the sign-off with the extracted ones (``pnr/ports.tcl``).
Within a corner the timer takes the reference's early arrival to launch
inputs and its late arrival to capture outputs.

The reset port ``rst_n`` carries the synchronized reset of ``imc_top``.
Until the clock tree is built its paths are cut, because the reset net has
no buffers before placement. ``pnr/time_resets.tcl`` removes the two false
paths at the start of the clock-tree step, so recovery and removal at every
asynchronous pin are timed and repaired from then on, and appear in the
sign-off figures. The same two false paths in ``syn/imc.sdc`` serve
synthesis only.

Corners
=======

.. list-table::
   :header-rows: 1

   * - Corner
     - Cells
     - Supply
     - Temperature
     - Use
   * - WC
     - RVT, SS
     - 0.63 V
     - 100 C
     - setup and hold, placement and repair
   * - BC
     - RVT, FF
     - 0.77 V
     - 25 C
     - setup and hold

The memory macros have one Liberty file, which serves both corners.
Sign-off timing uses the parasitics extracted from the routed layout.

Floorplan
=========

The core is square, filled to 50% by the netlist, with a 2 um margin and a
placement density of 0.6. The partial-write merge (``imc_rmw``) has 1,635
port bits on few cells, so its core is filled to 40%. Repair pads hold by
10 ps beyond zero, because detailed routing moves the fast corner by a few
picoseconds. The metadata cache pads hold by 40 ps at the clock-tree step
and by 70 ps from global routing on (``pnr/route_hold.tcl``), which adds
about 124,000 hold buffers after global routing. The routed layout keeps
31 ps of the 70 ps at BC.

The macros are placed by the flow with a halo of 10 um beside them and 2 um
above and below. Their pins line one long edge on M4, and two macros placed
side by side with 2 um between them left the pins that faced the neighbour
out of the router's reach (642 violations in ``imc_mem_port``, ``make
pnr-unit``).

The metadata cache's macros block M1 to M4 over a sixth of its core, so its
signals may also use M8 and M9, and its core is filled to 25% (about 870 um
square). Its macros are placed by the flow like those of the other units.

The detailed router puts the metadata cache's clock trunks on M8 and M9,
while the platform's wire values for estimates stop at M7 and leave these
two layers at zero resistance and capacitance. The clock is therefore held
to M8 and M9 from global routing on (``MIN_CLK_ROUTING_LAYER``), and the
estimates of every stage take ``pnr/layer_rc.tcl``, which adds M8 and M9 to
the platform's values. Their resistance is that of the extraction rules.
Their capacitance, 0.12 fF/um, is fitted so that the tree estimated on the
global routes comes within 15 ps of the extracted tree at its median, since
extraction gave the trunks 0.075 to 0.13 fF/um. The repairs at the
clock-tree step and after global routing then see the tree that sign-off
times. Without the two settings the median arrival grew from 452 ps after
global routing to 614 ps routed at WC, and the spread at BC from 71 ps to
118 ps, so hold at BC failed by 36.6 ps on inputs clocked late in the
routed tree. With them the tree moves by at most 31 ps at WC and 20 ps at
BC from global routing to the routed layout.

.. list-table::
   :header-rows: 1

   * - Stage
     - Median / spread WC (ps)
     - Median / spread BC (ps)
   * - clock tree built
     - 562.3 / 18.3
     - 330.3 / 27.3
   * - after global routing
     - 555.2 / 49.0
     - 325.7 / 33.7
   * - routed
     - 542.4 / 94.2
     - 315.6 / 58.1
The 44 register files of ``imc_host_port`` take about 40,000 um2 with their
halos, beside 57,500 um2 of cells, and its core is filled to 45%.

Two-port arrays are tiled from ``fakeregfile_64x64`` and
``fakeregfile_32x46`` only. The M4 supply stripes of
``fakeregfile_128x64`` begin 48 nm from its pin column, between pins
144 nm apart, and the router could not reach a pin beside a stripe without
breaking spacing to it. The two smaller register files keep their stripes
96 nm from the pins. The ``fakeram`` macros of the metadata cache have the
48 nm offset too, but the cache routed with no violation at their pins.

The layout stage (``imc_layout``) has 4,676 port bits on a core of about
2,500 um2 of cells. At every second track these need an edge of 449 um, so
its pins take every track and its core is filled to 40%.

Sign-off
========

A unit passes when every net is routed, the router reports no DRC
violation, and the worst setup and hold slack, recovery and removal
included, is zero or more at both corners. ``pnr/signoff.tcl`` writes these
figures after the final report. ``pnr/summary.py`` fails when a report or
one of its lines is missing or cannot be read, and when a unit does not
pass. The router writes no more than a fixed number of violations to its
DRC report (``PNR_DRC_CAP``), so a report that holds that many gives no
count, and the unit fails with ``DRC count unknown``.

.. list-table::
   :header-rows: 1

   * - File under ``build/pnr/UNIT``
     - Contents
   * - ``UNIT.v``
     - routed netlist, without fill and tap cells
   * - ``results/asap7/UNIT/base/6_final.def``, ``6_final.gds``,
       ``6_final.spef``
     - routed layout, its GDS and its extracted parasitics
   * - ``reports/asap7/UNIT/base/signoff.rpt``
     - the earliest, median and latest clock arrival at the registers at
       each corner, the port delays' reference and its arrival, cells,
       area, unrouted nets, worst and total negative slack at each corner,
       recovery and removal, and the worst paths by endpoint
   * - ``reports/asap7/UNIT/base/signoff_WC_setup.rpt`` (and ``_hold``,
       ``BC``)
     - the worst path of each clock group in full
   * - ``reports/asap7/UNIT/base/5_route_drc.rpt``
     - the router's DRC violations
   * - ``flow.log``, ``logs/asap7/UNIT/base/``
     - the flow's output and the log of each stage

Results
=======

Every unit is laid out at full size with ``make pnr-unit``, so no reduced
configuration is used. The RTL column names the commit whose RTL was
synthesized and laid out, and every unit has the same RTL at ``6df1783``.
The layouts of ``imc_realloc`` and ``imc_mem_port`` ran on two cores
(``PNR_CORES=2``, ``SYN_THREADS=2``), the others on three. Every unit meets
every check under the constraints above, and ``make eq`` proved each routed
netlist equal to its RTL, with the macros compared at their pins
(``tools/eq-excerpt.txt``).

Slack is in picoseconds, worst and total negative, recovery and removal
included. The port reference is the clock arrival at the register that the
port delays count from, late at WC and early at BC. The run time is that of
the flow after synthesis, on a machine shared with simulations and the
other layouts. The metadata cache meets recovery at WC by 161.4 ps and
removal at BC by 74.8 ps.

.. list-table::
   :header-rows: 1

   * - Unit
     - RTL
     - Cells
     - Macros
     - Area (um2)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Port reference WC/BC
     - DRC
     - Unrouted
     - Minutes
   * - ``imc_rmw``
     - ``68d0e20``
     - 6,132
     - 0
     - 804
     - 633.8/0.0
     - 16.6/0.0
     - 691.4/0.0
     - 10.2/0.0
     - 104.8/56.0
     - 0
     - 0
     - 0.6
   * - ``imc_capacity``
     - ``68d0e20``
     - 6,053
     - 0
     - 824
     - 104.8/0.0
     - 22.7/0.0
     - 445.6/0.0
     - 11.5/0.0
     - 92.6/48.2
     - 0
     - 0
     - 0.8
   * - ``imc_csr``
     - ``68d0e20``
     - 12,912
     - 0
     - 2,238
     - 99.2/0.0
     - 20.6/0.0
     - 429.0/0.0
     - 10.4/0.0
     - 137.3/74.8
     - 0
     - 0
     - 0.8
   * - ``imc_realloc``
     - ``6df1783``
     - 19,264
     - 12
     - 3,812
     - 378.9/0.0
     - 23.1/0.0
     - 576.3/0.0
     - 10.5/0.0
     - 146.0/77.1
     - 0
     - 0
     - 0.7
   * - ``imc_layout``
     - ``68d0e20``
     - 23,271
     - 0
     - 2,644
     - 114.8/0.0
     - 26.7/0.0
     - 473.0/0.0
     - 14.3/0.0
     - 136.9/71.2
     - 0
     - 0
     - 2.4
   * - ``imc_decomp``
     - ``68d0e20``
     - 32,299
     - 0
     - 4,208
     - 221.6/0.0
     - 24.2/0.0
     - 651.5/0.0
     - 13.4/0.0
     - 152.1/84.1
     - 0
     - 0
     - 3.0
   * - ``imc_comp``
     - ``68d0e20``
     - 33,004
     - 0
     - 4,489
     - 647.1/0.0
     - 33.5/0.0
     - 998.7/0.0
     - 16.4/0.0
     - 155.6/82.4
     - 0
     - 0
     - 4.3
   * - ``imc_repack``
     - ``68d0e20``
     - 112,196
     - 32
     - 23,274
     - 72.1/0.0
     - 39.0/0.0
     - 421.7/0.0
     - 16.9/0.0
     - 281.1/149.8
     - 0
     - 0
     - 12.6
   * - ``imc_alloc``
     - ``5967be3``
     - 14,788
     - 11
     - 3,175
     - 78.0/0.0
     - 14.3/0.0
     - 423.1/0.0
     - 6.0/0.0
     - 152.6/78.4
     - 0
     - 0
     - 1.1
   * - ``imc_mem_port``
     - ``6df1783``
     - 316,236
     - 8
     - 45,547
     - 245.0/0.0
     - 57.2/0.0
     - 639.4/0.0
     - 20.8/0.0
     - 443.1/240.0
     - 0
     - 0
     - 6.0
   * - ``imc_host_port``
     - ``5ff97f4``
     - 466,215
     - 44
     - 74,569
     - 218.0/0.0
     - 21.9/0.0
     - 538.1/0.0
     - 10.6/0.0
     - 474.7/276.4
     - 0
     - 0
     - 26.3
   * - ``imc_meta_cache``
     - ``6df1783``
     - 667,853
     - 216
     - 207,157
     - 37.8/0.0
     - 57.6/0.0
     - 480.1/0.0
     - 31.0/0.0
     - 542.4/314.7
     - 0
     - 0
     - 14.7

Hold repair on the routed layout
================================

``pnr/routed_hold.tcl`` repairs hold once more after detailed routing. It
times the layout on its extracted wires, pads only the endpoints that miss
its margin, routes the nets it changed again incrementally, and stops the
layout if setup or recovery gets worse at either corner. No setting calls
it, and it runs neither in the flow nor in CI, because every unit meets
hold without it. It runs at commit ``76010d8``, where ``pnr/config.mk``
calls it after detailed routing of the metadata cache with a 5 ps margin
and ``tools/pnr.mk`` passes it the repair's option to pad only missed
endpoints. Run there alone on the routed layout of the settings before the
clock change (hold missed by 36.6 ps at BC and 17.5 ps at WC), followed by
the flow's fill and final stages, it reached +5.2 ps at BC and +16.4 ps at
WC with 803 hold buffers, setup at WC unchanged at -159.2 ps and no DRC
violation, and ``make eq`` proved the result equal to the RTL. It was not
run inside ``make pnr-unit``.
