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
picoseconds. In the metadata cache detailed routing moved hold by up to
52 ps, so there hold is repaired 70 ps beyond zero after global routing
(``pnr/route_hold.tcl``) and 40 ps at the clock-tree step. The 70 ps margin
adds about 130,000 hold buffers there (Misses).

The macros are placed by the flow with a halo of 10 um beside them and 2 um
above and below. Their pins line one long edge on M4, and two macros placed
side by side with 2 um between them left the pins that faced the neighbour
out of the router's reach (642 violations in ``imc_mem_port``, ``make
pnr-unit``).

The metadata cache's macros block M1 to M4 over a sixth of its core, so its
signals may also use M8 and M9, and its core is filled to 25% (about 870 um
square). Its macros are placed by the flow like those of the other units.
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

Every unit is laid out at full size with ``make pnr-unit`` (``PNR_CORES=3``,
``SYN_THREADS=3``), so no reduced configuration is used. The RTL column
names the commit whose RTL was synthesized and laid out. The units laid out
on ``68d0e20`` and ``5967be3`` have the same RTL in ``5ff97f4``, on which
``imc_host_port`` was laid out. Each unit is synthesized
with its own parameter defaults, and in ``imc_mem_port`` that gives
``HOST_INFLIGHT`` 1 where ``imc_top`` passes 6, which moves the tap of the
host read credit on the queue's level. Eleven of the twelve units meet
every check under the constraints above, and ``make eq`` proved each of
their routed netlists equal to its RTL, with the macros compared at their
pins (``tools/eq-excerpt.txt``). ``imc_meta_cache`` routes with no
violation but misses setup at WC and hold at both corners (Misses).

Slack is in picoseconds, worst and total negative, recovery and removal
included. The port reference is the clock arrival at the register that the
port delays count from, late at WC and early at BC. The run time is that of
the flow after synthesis, on three cores of a machine shared with
simulations and the other layouts.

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
     - ``68d0e20``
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
     - 1.2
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
     - ``5967be3``
     - 312,123
     - 8
     - 45,320
     - 288.5/0.0
     - 23.3/0.0
     - 655.1/0.0
     - 16.9/0.0
     - 391.1/219.2
     - 0
     - 0
     - 11.1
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
     - ``5967be3``
     - 677,565
     - 216
     - 208,944
     - -159.2/-2986.4
     - -17.5/-115.9
     - 379.5/0.0
     - -36.6/-4454.0
     - 614.4/363.3
     - 0
     - 0
     - 48.0

Misses
======

``imc_meta_cache`` on the RTL of ``5967be3`` (``make pnr-unit``,
``PNR_CORES=3``) routes at full size with no DRC violation and no unrouted
net, and meets recovery and removal at both corners, recovery at WC by
10.2 ps (``rst_n`` to ``s3_q`` of bank 0). It misses three checks:

* Setup at WC by 159.2 ps (total -2,986.4 ps), from the layout stage's
  output register (``u_layout.out_data``) and forwarding end
  (``u_forward.s1_fw_end``) of banks 0, 2 and 3 to the data array's write
  register (``u_data.entry_q``), and by up to 75.9 ps from the MSHR fill
  entries (``u_mshr.land_entry_q``) to the MSHR scan (``u_scan.s1_quad``).
  The worst path passes 40 cells. Eight of them are hold buffers, which
  add 249.6 ps, and its capture register is clocked 101.0 ps before its
  launch register (583.0 ps against 684.0 ps).
* Hold at BC by 36.6 ps (total -4,454.0 ps), from the inputs
  ``mem_rd_resp``, ``swap_cursors`` and ``swap_entry`` into their boundary
  registers (``u_mshr.resp_q``, ``swap_cursors_q``, ``swap_entry_q``).
  ``u_mshr.resp_q[357]`` is clocked at 454.3 ps, 91.0 ps after the port
  reference (363.3 ps).
* Hold at WC by 17.5 ps (total -115.9 ps), from ``swap_entry``,
  ``swap_cursors`` and ``alloc_ptr_next`` into ``swap_entry_q``,
  ``swap_cursors_q`` and ``chunk_ptr_q``.

After global routing the layout met setup with 118.0 ps to spare and had
been repaired for hold 70 ps past zero. From there to the routed layout the
tree's median arrival grew from 452.3 ps to 614.4 ps at WC and from
265.2 ps to 365.9 ps at BC, and its spread at BC from 71 ps (225.1 ps to
296.5 ps) to 118 ps (322.8 ps to 440.5 ps), so the inputs into registers
late in the tree lost more than the margin. The repair inserted 6,684 hold
buffers at the clock-tree step and 130,325 after global routing, and
77,354 buffers for setup, onto the 449,816 cells of synthesis. On the
worst setup paths the hold buffers of the 70 ps margin cost more than the
miss.

``make eq`` proved the routed netlist equal to its RTL, with the
equivalence check's rule for clocks and resets on and the macros compared
at their pins (exit 0 after 423 s).

The earlier attempts used the earlier port constraints, which counted from
the clock pin of the first register of the netlist with a minimum of 0 ps.
Their worst slack in ps, the first on the RTL before the registered
boundary of the cache:

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - Setup WC
     - Hold BC
     - Recovery WC
     - ``make eq``
   * - before the registered boundary
     -
     - -184.1
     - -23.4
     - +230.2
     -
   * - ``70bd2c8``
     -
     - -222.1
     - -27.3
     - -149.0
     -
   * - ``8ce3ab9``
     - 507,941
     - -76.0
     - -11.6
     - +204.1
     - no answer (exit 2), as ``chunk_rst_n`` was a register driving
       asynchronous resets
   * - ``4237529``
     - 630,815
     - +9.2 between registers
     - +26.0
     - -123.4
     - exit 0 after 1,078 s
   * - ``d4e172e``
     - 626,658
     - -97.7
     - +12.0
     - -15.9
     - exit 0 after 279 s

From ``4237529`` on, hold is repaired 70 ps past zero, and from ``d4e172e``
on only from global routing on (``pnr/route_hold.tcl``). Each of those
layouts holds about 120,000 more hold buffers than that of ``8ce3ab9``. A
next attempt should repair hold at 40 ps and tighten hold only on the
inputs into boundary registers late in the tree and on the data and address
inputs of the macros, which detailed routing moved most.

Every attempt used the flow's macro placement. The macros are 144
``fakeram_256x64`` and 48 ``fakeram7_256x32`` for the entries and their
cursors, 12 ``fakeram7_128x64`` for the tags and 12 ``fakeregfile_32x46``
for the MSHR fill entries. None of their pins showed a violation, although
the ``fakeram`` macros have the 48 nm stripe offset. The floorplans tried,
with the global route's overflow and the setup slack after the clock tree:

.. list-table::
   :header-rows: 1

   * - Macro placement
     - Core
     - Overflow (tracks)
     - Setup WC after the clock tree (ps)
   * - flow's placer, 10 um halo, 35% (RTL before the registered boundary)
     - 720 um
     - 22,205 after 23 minutes
     - -283, total -84,600
   * - columns, 30%
     - 781 um
     - 2,059,913 in the first routes, 209,197 after 5 of 30 extra passes
     - -98.5, total -10,370, 197 endpoints
   * - flow's placer, 25%, signals up to M9
     - 855 um
     - 206,560 in the first routes, 394 after 8 extra passes, then routed
     - +12.1
   * - the same, RTL of ``8ce3ab9``
     - 859 um
     - 140,050 in the first routes, 75 after 7 extra passes, then routed
     - -180.6, total -18,386
   * - the same, RTL of ``4237529``, 70 ps hold margin
     - 859 um
     - 120,767 in the first routes, 48 after 5 extra passes, then routed
     - -160.5 (recovery), total -9,528
   * - the same, ``d4e172e``, 70 ps hold margin from global routing on
     - 858 um
     - 234,295 in the first routes, 824 after 5 extra passes, then routed
     - -197.7, total -37,388
   * - the same, ``5967be3``, port delays from the median register
     - 869 um
     - 115,410 in the first routes, 696 after 10 extra passes, then routed
     - -8.9, total -28.7

The columns held the macros stacked in the order of their instance names,
back to back in pairs, with the pins facing strips of cells 82 um wide that
alternated with the six pairs. The cells did not spread over the strips. The
logic that the banks share is drawn to the middle of the core, so cells
filled 30 to 43% of the three middle strips and less than 10% of the outer
ones. The columns themselves are crossed by at most 5,881 nets each, within
the 8,300 tracks of M6 that global routing counts across the height of a
column, so the overflow most likely lies in the crowded middle strips. Where
it lay was not read from the router. Columns would need room of their own
for the shared logic near the middle.

In the first routed layout the clock tree reached the registers after 328
to 344 ps, and M8 and M9 carried 28% of the global routes. In the columns attempt the
tree took 637 to 946 ps. Before the setup repair of the clock-tree step the
reset missed recovery by 1,474 ps in that layout (2,149 ps in columns),
as its buffers had been placed for slew alone, and the repair closed it.
In the second it left 149 ps.
