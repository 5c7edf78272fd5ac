========================
Svir-IMC Physical Design
========================

1 Flow
======

The design is laid out on ASAP7 with the stock OpenROAD flow. The whole
design is far past 40,000 cells, so ``make pnr`` takes it unit by unit
(``svr_lcmp``, ``svr_ldec``, ``svr_mdc``, ``svr_csr``, ``svr_hif``,
``svr_msch``), each at full size. Every unit is read from
``rtl/svr_common.f`` and its own file list, with ``SVR_ASAP7_MACROS``
defined so that the RAM wrappers map to fakeram7 and fakeregfile macros.
The flow's macro placer places the macros with a 2 um halo.

``make pnr`` runs ``syn/pnr.sh``, which takes each unit through the flow up
to the final report into ``build/pnr/<unit>`` and then checks the flow's own
reports. It runs ``PNR_JOBS`` units at a time (default 2) and splits the
machine's cores between them. Named units can be given on the command line,
and ``PNR_CHECK_ONLY=1`` repeats the checks without running the flow.

Every unit uses one configuration (``syn/config.mk``) and one constraint
file (``syn/constraint.sdc``). The following table lists the settings that
can be changed per unit from the environment.

===========================  =======  =================================================
Variable                     Default  Use
===========================  =======  =================================================
``CORE_UTILIZATION``         40       Core area from the synthesized cell area (%)
``PLACE_DENSITY``            0.55     Global placement target density
``SKIP_INCREMENTAL_REPAIR``  0        Set to 1 to skip the repair after global routing
                                      when a unit misses its clock by far
===========================  =======  =================================================

No unit overrides a default in this release.

2 Constraints
=============

The following table gives the timing constraints, which are the same for
every unit. Times are in picoseconds.

=======================  =========  ===================================================
Constraint               Value      Applies to
=======================  =========  ===================================================
Clock period             2,222      ``clk_i`` (450 MHz)
Clock uncertainty        50         Setup and hold
Input delay, maximum     555.5      Every input except ``clk_i`` (25% of the period)
Input delay, minimum     20         Every input except ``clk_i``
Output delay, maximum    555.5      Every output (25% of the period)
Output delay, minimum    20         Every output
Reset                    false      ``rst_ni``
=======================  =========  ===================================================

The reset input is a false path, because it is asynchronous and its
deassertion is synchronized inside the block.

Port delays are measured from the clock at one of the unit's own flops
(``-reference_pin``), not from the ideal clock edge. A unit port faces a flop
of the neighbouring unit, which hangs on the same clock tree, so after clock
tree synthesis the far side of every port sees the tree's insertion delay at
each corner. Measured from the ideal edge, the worst input path of ``svr_lcmp``
started 250 ps short of hold after clock tree synthesis, and the resizer
gave up after 4,318 hold buffers.
Before clock tree synthesis the reference arrival is zero and the constraints
are the plain ones.

3 Checks
========

``syn/pnr.sh`` prints one line per unit and check, and it exits non-zero on
any failed check. A report that is missing or cannot be parsed fails the
check. The following table lists the checks.

==============  ==========================================================  ===================
Check           Pass condition                                              Source
==============  ==========================================================  ===================
``flow``        The flow reached the final report without error             Flow exit status
``routed``      Detailed routing wrote its database, and every net of the   ``5_2_route.log``,
                final database has routed wires                             ``6_corners.rpt``
``drc``         The last router iteration left 0 violations, and the        ``5_2_route.log``,
                router's DRC report is empty                                ``5_route_drc.rpt``
``setup-WC``    Worst setup slack at the slow corner is not negative        ``6_corners.rpt``
``hold-WC``     Worst hold slack at the slow corner is not negative         ``6_corners.rpt``
``setup-BC``    Worst setup slack at the fast corner is not negative        ``6_corners.rpt``
``hold-BC``     Worst hold slack at the fast corner is not negative         ``6_corners.rpt``
==============  ==========================================================  ===================

``6_corners.rpt`` and ``6_corners_paths.rpt`` (the worst path of each check)
are written by ``syn/corners.tcl``, which the flow runs after its final
report on the routed design with parasitics extracted by OpenRCX.

4 Results
=========

All figures in this section were measured by ``make pnr`` (``syn/pnr.sh``)
on an 8-core machine shared with other builds, so run times are only a rough
guide. Cell counts are from the flow's synthesis, and area is the standard
cell and macro area after the last stage that ran. Slacks are in picoseconds.

4.1 Summary
-----------

The following table gives the result of each unit.

============  ===========  ==========  =====================================================
Unit          Cells        Macros      Result
============  ===========  ==========  =====================================================
``svr_lcmp``  19,459       0           Routed with no DRC violation, hold misses by 2.9 ps
                                       at BC
``svr_ldec``  39,719       37          Stopped in clock tree synthesis, hold at the RAM
                                       write ports cannot be repaired
``svr_csr``   59,986       0           Stopped in detailed routing for lack of time and
                                       memory, met timing after global routing
``svr_mdc``   127,188      38          Synthesized only
``svr_hif``   247,416      25          Synthesized only
``svr_msch``  215,216      24          Synthesized only
============  ===========  ==========  =====================================================

No unit passes every check yet, so ``make pnr`` fails.

4.2 Unit figures
----------------

The following table gives the figures of the three units that got past
placement. Only ``svr_lcmp`` reached the final report, so only its slacks
are per corner and from the routed design. The others are the flow's metrics
at the last stage that completed, which give one worst slack over both
corners.

===============================  ============  ============  =============
Figure                           ``svr_lcmp``  ``svr_csr``   ``svr_ldec``
===============================  ============  ============  =============
Last stage completed             Final report  Global route  Placement
Instances                        22,964        73,745        46,987
Instance area (um²)              3,185         8,955         15,053
Die area (um²)                   7,540         20,639        37,528
Hold buffers                     1,413         1,943         none kept
Worst setup slack, WC            617.05        4.98 (any)    281.87 (any)
Worst hold slack, WC             33.00         0.16 (any)    −61.10 (any)
Worst setup slack, BC            882.13        4.98 (any)    281.87 (any)
Worst hold slack, BC             −2.90         0.16 (any)    −61.10 (any)
Every net routed                 yes           not reached   not reached
Router DRC violations            0             not reached   not reached
Run time (min)                   59            35            21
===============================  ============  ============  =============

A slack marked (any) is the worst over both corners. The ``svr_ldec``
slacks are before clock tree synthesis, with ideal clocks.

5 Open Cases
============

5.1 svr_lcmp hold at BC
-----------------------

The worst hold path runs from ``hif_lcmp_wdata_i[498]`` through two hold
buffers and the stage-1 enable mux into ``s1_wdata_q[498]``, and it misses
by 2.9 ps at BC (total −25.4 ps). The flow repairs hold at clock tree
synthesis and after global routing on estimated parasitics, and the routed
extraction comes out a few picoseconds worse. A second run with
``HOLD_SLACK_MARGIN=20`` stopped in clock tree synthesis because the
resizer reached its buffer limit (3,499 endpoints, 4,311 buffers). The next
run to try is a 5 ps margin.

5.2 svr_ldec RAM ports
----------------------

In the run of section 4, the store buffer and the assembly buffer were
written straight from unit inputs (``lcmp_ldec_store_i`` and ``msch_rd_i``)
into fakeregfile macros with no flop between. The macros need 50 ps of hold
and the clock uncertainty adds 50 ps, so each of these bits started 80 ps
short of hold with ideal clocks. After clock tree synthesis the macro clock
pins arrived about 145 ps later than the flops (454 ps against 309 ps at
BC), and the worst path (``msch_rd_i[338]`` to ``u_return.u_asm_ram`` tile
(0, 5) ``wdata_in[18]``) was 170.8 ps short. The resizer inserted 9,518
hold buffers over 2,652 endpoints, reached its buffer limit at −84.8 ps and
stopped the flow. Setup slack at that point was 239.7 ps at WC. A second
attempt with smaller macro clock clusters (``-macro_clustering_size 2
-macro_clustering_max_diameter 30``) left the worst path 159.9 ps short.

The RTL has since been changed so that no port of the unit reaches a macro
pin through logic alone, which a timing report of the synthesized unit
confirms. The store write passes a register in ``svr_ldec_wram``, which
forwards it to a read in the same or the next cycle, and read returns are
registered before they address or write the assembly and read-info
buffers. The store buffer read port is driven from the stage flops of
locate, because a skid register behind the issue stage keeps the
scheduler's ready out of the locate stall chain. The unit has not been
placed since. Note that the flop-to-macro write paths still see the later
macro clock pins after clock tree synthesis, so they will need hold buffers
unless the macro clocks are balanced with the flops.

5.3 svr_csr APB decode
----------------------

The worst setup path after global routing starts at ``apb_paddr_i[2]``,
which arrives 555.5 ps into the cycle, and runs through about fourteen
levels of OR4 and OR5 gates of the register decode into the counter flop
``u_cnt.units_q[353]``. It meets 450 MHz by 4.98 ps at WC, which routing
parasitics can take away. Detailed routing was stopped at 40% of its first
iteration after 36 minutes, holding 14.1 GB.

5.4 Units not routed
--------------------

``svr_mdc``, ``svr_hif`` and ``svr_msch`` were synthesized but not placed.
At 127,188, 247,416 and 215,216 cells, each needs several hours and more
memory than the shared machine had free, because 20,000 cells took 45
minutes and 7.6 GB in detailed routing. Every unit at full size stays in
``make pnr``, which is meant to run on a machine of its own.
