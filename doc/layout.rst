======
Layout
======

Every unit of the block is placed and routed on its own on ASAP7 at
533 MHz, from the netlist of ``make synth-unit``, under the stock
OpenROAD-flow-scripts. The settings are in ``pnr/config.mk``, the
constraints in ``pnr/imc.sdc``, and the flow's hooks in ``pnr/``. The tools
that run each step are named in ``tools/README.rst``.

``make pnr`` lays out every unit one after another, prints a row of
sign-off figures for each (``pnr/summary.py``), proves every routed netlist
equal to its RTL (``make eq-units``) and runs the gate-level smoke test of
the synthesized ``imc_top`` (``make gate-sim``). Every step runs even when
an earlier one fails, and the target fails if any of them does. ``make
pnr-unit UNIT=imc_alloc`` lays out one unit. None of these runs in CI.

Constraints
===========

The clock has a period of 1,876 ps. Every port except the clock has a
maximum delay of 563 ps (30% of the period) and a minimum delay of 0 ps, in
and out. Inputs are driven by a ``BUFx2`` cell and outputs carry 2 fF.

Port delays are measured from the clock pin of one register of the unit
(``-reference_pin``), so a port is launched and captured on the same clock
tree as the unit, at the latency that the tree has at each corner. The
neighbouring units sit on that tree in the block. A virtual clock was tried
first, but it takes one latency for both corners, and the early latency of
the fast corner against the late tree of the slow corner failed hold by
about 70 ps on every input that feeds a register directly.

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
placement density of 0.6. Repair pads hold by 10 ps beyond zero, because
detailed routing moves the fast corner by a few picoseconds.

The macros are placed by the flow with a halo of 10 um beside them and 2 um
above and below. Their pins line one long edge on M4, and two macros placed
side by side with 2 um between them left the pins that faced the neighbour
out of the router's reach (642 violations in ``imc_mem_port``). The
metadata cache's 216 macros take about 320,000 um2 with their halos, so its
core is filled to 35%. The 44 register files of ``imc_host_port`` take
about 40,000 um2 with their halos, beside 57,500 um2 of cells, and its core
is filled to 45%.

Two-port arrays are tiled from ``fakeregfile_64x64`` and
``fakeregfile_32x46`` only. The M4 supply stripes of
``fakeregfile_128x64`` begin 48 nm from its pin column, between pins
144 nm apart, and the router could not reach a pin beside a stripe without
breaking spacing to it. The two smaller register files keep their stripes
96 nm from the pins. The ``fakeram`` macros of the metadata cache have the
48 nm offset too.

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
pass.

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
     - cells, area, unrouted nets, worst and total negative slack at each
       corner, recovery and removal, and the worst paths by endpoint
   * - ``reports/asap7/UNIT/base/signoff_WC_setup.rpt`` (and ``_hold``,
       ``BC``)
     - the worst path of each clock group in full
   * - ``reports/asap7/UNIT/base/5_route_drc.rpt``
     - the router's DRC violations
   * - ``flow.log``, ``logs/asap7/UNIT/base/``
     - the flow's output and the log of each stage

Results
=======

Every unit was run at full size, so no reduced configuration is used, and
eleven of the twelve reach sign-off figures and meet every check.
``imc_meta_cache`` has no row (below). Slack is in picoseconds, worst and
total negative. The run time is that of the flow after synthesis, on four
cores of a shared machine (``make pnr``), on two for ``imc_csr``,
``imc_layout``, ``imc_repack`` and ``imc_alloc``, and on three for
``imc_mem_port`` and ``imc_host_port``. These six were laid out again on the
current RTL while the machine was heavily loaded, ``imc_alloc`` alone with
``make pnr-unit``. The detailed routing of ``imc_mem_port``
was stopped once when the machine ran out of memory, and was run again from
the global route, so its time counts the second run only. The other units
were laid out before the two-port arrays were mapped again. Their arrays
map to the same macros as before, and they were not laid out again.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Unrouted
     - Minutes
   * - ``imc_rmw``
     - 6,573
     - 0
     - 849
     - 629.7/0.0
     - 23.9/0.0
     - 689.4/0.0
     - 8.3/0.0
     - 0
     - 0
     - 0.4
   * - ``imc_capacity``
     - 5,575
     - 0
     - 763
     - 160.6/0.0
     - 24.0/0.0
     - 470.7/0.0
     - 7.4/0.0
     - 0
     - 0
     - 0.5
   * - ``imc_csr``
     - 12,936
     - 0
     - 2,218
     - 297.1/0.0
     - 28.6/0.0
     - 588.0/0.0
     - 10.2/0.0
     - 0
     - 0
     - 7.5
   * - ``imc_alloc``
     - 14,712
     - 11
     - 3,133
     - 88.2/0.0
     - 24.5/0.0
     - 428.2/0.0
     - 8.3/0.0
     - 0
     - 0
     - 6.5
   * - ``imc_realloc``
     - 18,753
     - 12
     - 3,765
     - 356.7/0.0
     - 17.1/0.0
     - 564.8/0.0
     - 9.7/0.0
     - 0
     - 0
     - 1.2
   * - ``imc_layout``
     - 23,298
     - 0
     - 2,611
     - 107.1/0.0
     - 25.6/0.0
     - 480.1/0.0
     - 9.9/0.0
     - 0
     - 0
     - 12.0
   * - ``imc_decomp``
     - 32,292
     - 0
     - 4,210
     - 222.4/0.0
     - 37.4/0.0
     - 579.9/0.0
     - 11.9/0.0
     - 0
     - 0
     - 2.2
   * - ``imc_comp``
     - 33,066
     - 0
     - 4,499
     - 658.1/0.0
     - 29.8/0.0
     - 1002.3/0.0
     - 12.1/0.0
     - 0
     - 0
     - 2.5
   * - ``imc_repack``
     - 112,370
     - 32
     - 23,244
     - 63.6/0.0
     - 21.9/0.0
     - 421.7/0.0
     - 8.9/0.0
     - 0
     - 0
     - 12.7
   * - ``imc_mem_port``
     - 312,252
     - 8
     - 45,395
     - 250.9/0.0
     - 36.5/0.0
     - 642.1/0.0
     - 11.8/0.0
     - 0
     - 0
     - 46.6
   * - ``imc_host_port``
     - 459,670
     - 44
     - 73,484
     - 235.3/0.0
     - 29.6/0.0
     - 554.9/0.0
     - 9.9/0.0
     - 0
     - 0
     - 54.9

Misses
======

``imc_meta_cache`` was not laid out to the end. With a 2 um halo its 216
macros were placed side by side with their pin edges 2 um apart, the fault
that failed ``imc_mem_port``, and the run was stopped after macro placement.
With the 10 um halo and a core filled to 35% (720 um square), the worst
setup slack after the clock tree was -283 ps at WC (total -84.6 ns), and
global routing still overflowed 22,205 tracks on 16,859 cell edges after
23 minutes, when the run was stopped. The clock tree reaches the registers
after about 700 ps, and the reset net, buffered for slew across the core,
is 40 buffers (1.34 ns) deep and misses recovery by 22 ps. The worst setup
paths after the clock tree, by group, are these. They come from the
metadata cache before its MSHR install pick was moved a cycle ahead, and the
unit has not been laid out since.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Slack (ps)
     - Endpoints
   * - ``alloc_crit`` (input)
     - ``alloc_pop`` (output)
     - -283
     - 1
   * - ``g_bank[*].u_bank.op3_q``
     - ``g_bank[*].u_bank.u_layout.s1_cursor``
     - -282
     - 27
   * - ``alloc_crit`` (input)
     - ``g_bank[*].u_bank.u_store.u_data.cursors_q``
     - -246
     - 132
   * - ``alloc_crit`` (input)
     - ``g_bank[*].u_bank.u_check.cursors3_q``, ``u_layout.out_data``
     - -216
     - 162
   * - ``ecc_inject[*]`` (input)
     - tag macros' ``wd_in``
     - -148
     - 460
   * - ``alloc_crit`` (input)
     - ``wake[*]`` (output)
     - -139
     - 1
   * - ``u_mshr.page_q``
     - ``u_mshr.u_fill_cursors.rdata``
     - -84
     - 1
