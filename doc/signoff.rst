==========
Sign-off
==========

A release passes ``make pnr``, which runs outside CI. It takes every unit of
both blocks on its own through synthesis, layout under the stock
OpenROAD-flow-scripts and equivalence, times each block assembled from its
routed units, then synthesizes both whole blocks at full size and runs one
top-level case on each netlist. Every unit is read from one configuration,
``syn/config.mk``, and one set of constraints, ``syn/anm_cfar.sdc``, at a
clock of 3,125 ps (320 MHz). A unit laid out alone gives each port a fifth of
the cycle for the register on the far side at the slow corner and a small hold
margin at the fast corner. A unit passes when every net is routed, the router
reports no DRC violation, setup and hold slack are positive at the slow (WC)
and fast (BC) corners, and its routed netlist is proved equal to its RTL.

We lay out unit by unit because both tops are far above 40,000 cells after
synthesis (962,699 cells for ``anm_cfar`` and 199,795 for ``anm_angle``).
Every instance of both tops is laid out at the size its top gives it, so
``anm_os`` is laid out at full size and the read and write masters of the
angle block, which are the CFAR block's modules with smaller buffers, are
laid out as units of their own (``anm_angle_axi_rd``, ``anm_angle_axi_wr``).
The port budgets of a unit alone do not add up across a unit boundary, so the
paths between units are timed on each block assembled from the routed units
(`Timing of the assembled blocks`_). No layout of either whole top has been
run, so the wires between units and the few glue cells of each top have no
layout. After the layouts, ``make synth`` and ``make synth-angle`` time the
full-size netlists at the slow corner and fail on negative slack, on a
negative layout estimate and on a clock that synthesis could not reach.
``make gate`` and ``make gate-angle`` run one case on each netlist from
unknown state, which must leave reset with every control output known.
``make pnr-angle`` runs the angle block's part alone, and ``make pnr-unit
UNIT=...`` one unit.


Layout by unit
==============

Slacks are in picoseconds, areas in square microns with the RAM macros, and
cells are the routed cells without fill and tap cells. Every unit has 0 DRC
violations and 0 unrouted nets, and its routed netlist is proved equal to its
RTL. All 21 units were laid out on the release 2.0.4 RTL (see `Release
runs`_).

==============  ====  =======  ==========  ======  ========  =======  ========  =======
Unit            Size  Cells    RAM macros  Area    WC setup  WC hold  BC setup  BC hold
==============  ====  =======  ==========  ======  ========  =======  ========  =======
``anm_os``      full  442,662  0           59,837  +713.2    +26.7    +1787.0   +7.5
``anm_winsum``  full  172,489  0           23,966  +698.2    +10.4    +1716.7   +8.1
``anm_decide``  full  131,096  1           22,542  +417.6    +21.6    +1435.1   +7.7
``anm_dres``    full  80,600   18          72,458  +1046.4   +20.1    +1667.5   +3.5
``anm_peak``    full  51,162   0           7,265   +975.2    +31.1    +1773.5   +8.2
``anm_cmap``    full  50,277   32          14,488  +489.7    +16.4    +1688.6   +5.8
``anm_rowbuf``  full  48,877   24          73,564  +1421.4   +10.5    +1673.2   +4.4
``anm_regs``    full  40,614   2           12,636  +752.1    +35.2    +1294.9   +13.7
``anm_intf``    full  36,471   2           10,836  +566.8    +9.0     +1192.2   +7.3
``anm_axi_wr``  full  30,092   13          7,234   +1421.0   +14.6    +1709.9   +7.9
``anm_axi_rd``  full  23,397   4           11,959  +1387.3   +23.0    +1661.6   +6.3
``anm_gather``  full  11,923   4           2,868   +731.4    +24.9    +1637.3   +9.8
``anm_integ``   full  10,448   0           1,363   +688.1    +32.0    +1703.9   +10.1
``anm_ctl``     full  4,911    0           603     +267.8    +28.5    +1359.0   +11.0
==============  ====  =======  ==========  ======  ========  =======  ========  =======

The angle block is laid out the same way (``make pnr-angle``), from its own
file list and the same configuration and SDC.

==================  ====  ======  ==========  ======  ========  =======  ========  =======
Unit                Size  Cells   RAM macros  Area    WC setup  WC hold  BC setup  BC hold
==================  ====  ======  ==========  ======  ========  =======  ========  =======
``anm_angle_fft``   full  79,341  16          16,320  +1153.6   +27.0    +1582.8   +5.3
``anm_angle_peak``  full  54,140  8           10,324  +849.4    +27.6    +1708.6   +8.6
``anm_angle_regs``  full  29,816  6           6,460   +905.1    +24.5    +1381.9   +11.1
``anm_angle_cal``   full  27,593  16          8,419   +948.4    +18.6    +1671.9   +9.0
``anm_angle_ctl``   full  3,927   0           479     +1229.9   +26.7    +1629.5   +10.7
==================  ====  ======  ==========  ======  ========  =======  ========  =======

The read and write masters of the angle block are laid out at the sizes that
``rtl/anm_angle.v`` gives them, which ``make pnr`` reads from that file.

======================  ========================================  ======  ==========  =====  ========  =======  ========  =======
Unit                    Size                                      Cells   RAM macros  Area   WC setup  WC hold  BC setup  BC hold
======================  ========================================  ======  ==========  =====  ========  =======  ========  =======
``anm_angle_axi_wr``    ``BUF_BEATS=8``                           39,831  0           5,704  +1349.4   +23.4    +1692.7   +8.9
``anm_angle_axi_rd``    ``RD0_POOL_BEATS=8 RD1_POOL_BEATS=96``    30,170  2           7,540  +1403.6   +27.6    +1677.7   +12.9
                        ``RD0_RUNS=8 RD1_RUNS=4``
======================  ========================================  ======  ==========  =====  ========  =======  ========  =======


Timing of the assembled blocks
==============================

``make pnr-top-timing`` (a step of ``make pnr``) times each block as it would
be put together from its routed units. The top's glue, the few gates between
the units, is synthesized with every unit a black box and linked with the
routed netlists of the units. Each unit's extracted parasitics are read under
its instance, and the block is timed at the WC and BC corners with the
libraries and SDC of the unit layouts, so the budgets of the SDC apply only
at the block's own ports, which face the SoC. The script is
``syn/top_timing.tcl``.

Two parts of the block have no layout, and the timing takes them as follows:

* Clock. Each unit has its own tree. We take the top-level tree to balance
  the units exactly. Each unit's clock pin gets the source latency that brings
  its latest sink level with the latest sink of the block, and the block's
  ports are timed from that level too. The units keep the skew of their own
  trees. The skew that a real top-level tree would add between units is not
  modelled, and only the hold uncertainty of the SDC (20 ps) stands for it.
* Wires. Only nets that lie wholly inside a unit are annotated. A net that
  crosses a unit boundary has no parasitics in this timing (the unannotated
  and partly annotated drivers below), neither its part at the top, which has
  no layout, nor its part inside each unit, which was routed with the unit.
  Both count as wires of no delay. In their place every path through a unit
  boundary must keep ``TOP_WIRE_PS`` = 400 ps of setup slack. We took about
  100 ps for each of up to four wires, and neither these delays nor the number
  of wires on a path is measured. Hold is checked without the allowance,
  because wire delay only helps it.

The step fails on negative setup or hold slack anywhere in the block, on a
path through a unit boundary with less setup slack than the allowance, on a
timing run that did not end cleanly and on a missing or unparsed report.
Slacks are in picoseconds.

=========  ======  =======  =====  ========  ==========  ========  ===========  ==========  ==========
Block      Corner  Setup    Hold   Crossing  Boundaries  Crossing  Unannotated  Partly      Top clock
                                   setup                 hold      drivers      annotated   delay, max
=========  ======  =======  =====  ========  ==========  ========  ===========  ==========  ==========
anm_cfar   WC      +489.2   +22.0  +696.1    1           +49.1     1,765        6,888       330.4
anm_cfar   BC      +1310.3  +3.5   +1310.3   2           +4.9      1,765        6,888       194.4
anm_angle  WC      +849.5   +36.5  +924.3    2           +59.0     820          628         221.5
anm_angle  BC      +1392.4  +5.8   +1392.4   2           +6.4      820          628         115.9
=========  ======  =======  =====  ========  ==========  ========  ===========  ==========  ==========

The worst path of each block is inside a unit, as in that unit's own layout.
The worst path through a unit boundary of the CFAR block at WC runs from the
job word in ``anm_regs`` into the row address adder of ``anm_ctl``. At BC and
in the angle block the worst such paths run between the block's own ports
through the register file (APB address to PRDATA). The worst hold path through
a boundary is an AXI address register driving its port. Boundaries counts the
unit boundaries that the worst setup path through a boundary passes.


Layout notes
============

Hold margins
------------

Hold is repaired to a margin of 10 ps, because detailed routing takes a few
picoseconds off the hold slack that the repair saw at global routing.
``anm_dres`` kept -2.5 ps at the fast corner with that margin, so its repair
aims at 20 ps. After detailed routing eleven units of the CFAR block keep
less than 10 ps at the fast corner (``anm_dres`` +3.5 ps, ``anm_rowbuf``
+4.4 ps, ``anm_cmap`` +5.8 ps, ``anm_axi_rd`` +6.3 ps, ``anm_intf`` +7.3 ps,
``anm_os`` +7.5 ps, ``anm_decide`` +7.7 ps, ``anm_axi_wr`` +7.9 ps,
``anm_winsum`` +8.1 ps, ``anm_peak`` +8.2 ps, ``anm_gather`` +9.8 ps), and
``anm_intf`` keeps +9.0 ps at the slow corner. In the angle block
``anm_angle_fft`` (+5.3 ps), ``anm_angle_peak`` (+8.6 ps),
``anm_angle_axi_wr`` (+8.9 ps) and ``anm_angle_cal`` (+9.0 ps) keep less
than the margin at the fast corner.
None is negative.

Utilization
-----------

Most units are laid out at 40% utilization on a square core. ``anm_regs``
gets 30%, because the two macros of its threshold table are 166.6 um tall,
taller than the side of a square core at 40%. ``anm_ctl`` gets 20%, because
it takes the whole job word and its pins do not fit around a smaller core.
``anm_angle_cal`` gets 28%, because a square core at 40% holds three of its
macros a column and its six columns do not fit across it. ``anm_gather`` is
laid out at 31% with a placement density of 0.45, which spreads the cells
away from the macro pins, and with its register files in columns (below).
Its layout is sensitive to where its four register files land, and without
the columns the release 2.0.2 unit left 77 spacing faults at a register file
edge at those settings and 1 at a density of 0.40. These settings are made
for each unit alone in ``syn/config.mk``.

``anm_dres`` keeps its tables in 18 single-port 2048 x 39 macros. A first
version with 18 register files for its match tables could not be routed at
any utilization or halo tried (more than a thousand spacing faults at their
pin edges), so its candidates are read one at a time (see
``doc/architecture.rst``).

Register files in columns
-------------------------

The calibration, transform and peak units of the angle block hold 16, 16 and
8 register files of 128 x 64 bits (the grid buffers, the transpose buffers and
the power buffer), and ``anm_gather`` holds four. Each of these macros has all
of its 210 signal pins on one 33.6 um edge on M4. The macro placer put pairs
of them pin edge to pin edge, where the router could not reach every pin, so
in these four units the macros are placed by our own script,
``syn/macro_columns.tcl``, and no other unit is affected.

The script stacks the macros in columns from the left of the core and turns
every macro so that its pins face left. Each column has a 20 um channel of
standard cells in front of its pin edge, so no two pin edges face each other.
Each macro is also moved right by less than one track, so that its pins lie on
M4 tracks and halfway between two M5 tracks. Without that shift, a column
whose pins lay within 4 nm of an M5 track got vias dropped onto its pins, and
their M4 enclosures came too close to the macro's rails just inside the edge.
A first layout of ``anm_angle_fft`` with the columns alone left 1,755 faults
that way, and ``anm_angle_cal`` (at 28%) left 1,283. ``anm_angle_peak``
routed clean before the shift, since the pins of its two columns lay 12 and
20 nm from the nearest M5 track.

The os unit
-----------

``anm_os`` is the largest unit, 442,662 routed cells at full size
(``MAX_TR=32``), and most of it is the 17-lane pick of the 2D estimators. Its
synthesis, layout and equivalence check took 31 minutes on three cores, the
longest of ``make pnr``. Unit synthesis gives 394,063 cells and +319.0 ps of slack on the
timed netlist (+341 ps by the layout estimate). ``anm_winsum``,
``anm_decide``, ``anm_dres``, ``anm_peak``, ``anm_cmap``, ``anm_rowbuf``,
``anm_regs`` and the angle block's transform and peak units are above 40,000
cells too, and are laid out at full size as units of their own.


Release runs
============

For release 2.0.4 the release targets below ran on one machine of eight
cores, while CI ran on two of them by ``taskset``. The layouts had the other
six cores, and the simulation runs shared those six at a lower priority, so
their times include that sharing. The first ``make pnr`` invocation was
stopped after five units (``anm_winsum``, ``anm_decide``, ``anm_rowbuf``,
``anm_cmap``, ``anm_regs``) had been laid out and proved, on a tree that
differed from the final one only in comments and documents. The other 16
units were then laid out by ``make -k -j2`` on their ``pnr-flow-<unit>``
targets with the same settings, and the later steps of ``make pnr`` ran one
after another. Runs that were not repeated, because neither their logic nor
their checkers changed, give the release they come from.

.. list-table::
   :header-rows: 1
   :widths: 24 18 26 32

   * - Run
     - Tree
     - Jobs and time
     - Result
   * - ``make pnr`` (layouts)
     - Release 2.0.4
     - Two units at a time on six cores (``PNR_JOBS=2``, ``PNR_CORES=3``).
       The 16 units of the second part took 3,280 s
     - 21 of 21 units routed clean and proved equal (report below)
   * - ``make pnr-top-timing``
     - Release 2.0.4
     - 157 s for both blocks in ``make pnr``
     - Both blocks pass at WC and BC (`Timing of the assembled blocks`_)
   * - ``make synth``
     - Release 2.0.4
     - 121 s in ``make pnr``
     - 962,699 cells, 302,439 um^2 with the RAM macros, worst slack +25.4 ps on
       the timed netlist (``anm_winsum`` lead-sum pipeline) and +5 ps by the
       layout estimate, which the step requires to be positive
   * - ``make synth-angle``
     - Release 2.0.4
     - 28 s in ``make pnr``
     - 199,795 cells, 46,118 um^2 with the RAM macros, worst slack +244.5 ps on
       the timed netlist (``anm_angle_cal`` coefficient product) and +240 ps by
       the layout estimate
   * - ``make gate``
     - Release 2.0.4 netlist
     - 46 s in ``make pnr``
     - ca_one_look passes (458 checks), every control output known in and after
       reset
   * - ``make gate-angle``
     - Release 2.0.4 netlist
     - 8 s in ``make pnr``
     - grid_32x2 passes (1,007 checks), every control output known in and after
       reset
   * - ``make hold-faults``
     - Release 2.0.4
     - 661 s with two jobs
     - 25 of 25 rows caught
   * - ``make test-full``
     - Release 2.0.4
     - 5,281 s with three jobs
     - All 199 top-level runs of the CFAR block (181 cases and 18 seeds) pass
       in the simulator from unknown state (858,146 checks) and under
       Verilator. The angle and chained cases run as in ``make test``, and the
       13 unit testbenches of both blocks pass in both. 36 of 37 targets pass,
       and ``targets-stagger`` fails as its known issue
   * - ``make test-full-frame``
     - Release 2.0.4
     - One job each, in the same invocation as ``make random-long``.
       dir_full_frame took 19 s to generate and 215 s to simulate,
       bl_frame_full 32 s and 299 s
     - dir_full_frame passes (34,646 checks, 7.96 samples a cycle).
       bl_frame_full passes in 6,578,104 cycles (7.65 samples a cycle over both
       passes, 69,400 checks)
   * - ``make random-long``
     - Release 2.0.4
     - 2,642 s for this and ``make test-full-frame`` with three jobs
     - Seeds 1001 to 1100 pass (1,393,655 checks), with stagger and blanking
       jobs among the others
   * - ``make test-angle-top-all``, ``make release-dir_wide_os2d_full``
     - Release 2.0.4
     - 254 s with two jobs
     - All 51 angle cases and 3 seeds pass in the simulator from unknown state
       (87,072 checks). dir_wide_os2d_full passes (11 s to generate, 221 s to
       simulate)
   * - ``make random-angle-long``
     - Release 2.0.4
     - 19 s with two jobs
     - Seeds 101 to 140 pass under Verilator (127,592 checks)
   * - ``make mutant-equiv`` of M88
     - Release 2.0.4
     - 172 s on two cores
     - Proved equivalent
   * - ``make mutant-equiv`` of M22, M47 and M64
     - Release 2.0.3, not repeated
     - 39 s, 58 s and 299 s, one after another on two cores
     - All three proved equivalent
   * - ``make test-angle-throughput-full``
     - Release 2.0.4
     - 282 s with three jobs
     - 4,096 records of four looks in 9,110,934 cycles (2,224.3 a record), of
       two looks in 4,556,184 and of one look in 2,278,828 cycles
   * - ``make targets-angle-full``
     - Release 2.0, not repeated (the angle model alone)
     - Not recorded
     - 9,943 peak bins compared and none differ (57 within the fixed-point
       bound, none of them moved). Offsets worst 1.18 LSB of 2^-12 bin, power
       worst 0.61 LSB

The report of the ``make pnr`` run gives one line a unit.

.. code-block:: text

   anm_winsum cells=172489 macros=0 area=23965.5 wc_setup=698.2 wc_hold=10.4 bc_setup=1716.7 bc_hold=8.1 drc=0 unrouted=0 eq=proved size=full
   anm_decide cells=131096 macros=1 area=22542.4 wc_setup=417.6 wc_hold=21.6 bc_setup=1435.1 bc_hold=7.7 drc=0 unrouted=0 eq=proved size=full
   anm_os cells=442662 macros=0 area=59837.3 wc_setup=713.2 wc_hold=26.7 bc_setup=1787.0 bc_hold=7.5 drc=0 unrouted=0 eq=proved size=full
   anm_rowbuf cells=48877 macros=24 area=73563.9 wc_setup=1421.4 wc_hold=10.5 bc_setup=1673.2 bc_hold=4.4 drc=0 unrouted=0 eq=proved size=full
   anm_cmap cells=50277 macros=32 area=14487.8 wc_setup=489.7 wc_hold=16.4 bc_setup=1688.6 bc_hold=5.8 drc=0 unrouted=0 eq=proved size=full
   anm_regs cells=40614 macros=2 area=12635.7 wc_setup=752.1 wc_hold=35.2 bc_setup=1294.9 bc_hold=13.7 drc=0 unrouted=0 eq=proved size=full
   anm_axi_rd cells=23397 macros=4 area=11959.3 wc_setup=1387.3 wc_hold=23.0 bc_setup=1661.6 bc_hold=6.3 drc=0 unrouted=0 eq=proved size=full
   anm_peak cells=51162 macros=0 area=7265.2 wc_setup=975.2 wc_hold=31.1 bc_setup=1773.5 bc_hold=8.2 drc=0 unrouted=0 eq=proved size=full
   anm_axi_wr cells=30092 macros=13 area=7234.2 wc_setup=1421.0 wc_hold=14.6 bc_setup=1709.9 bc_hold=7.9 drc=0 unrouted=0 eq=proved size=full
   anm_gather cells=11923 macros=4 area=2868.3 wc_setup=731.4 wc_hold=24.9 bc_setup=1637.3 bc_hold=9.8 drc=0 unrouted=0 eq=proved size=full
   anm_intf cells=36471 macros=2 area=10835.6 wc_setup=566.8 wc_hold=9.0 bc_setup=1192.2 bc_hold=7.3 drc=0 unrouted=0 eq=proved size=full
   anm_dres cells=80600 macros=18 area=72458.5 wc_setup=1046.4 wc_hold=20.1 bc_setup=1667.5 bc_hold=3.5 drc=0 unrouted=0 eq=proved size=full
   anm_integ cells=10448 macros=0 area=1362.8 wc_setup=688.1 wc_hold=32.0 bc_setup=1703.9 bc_hold=10.1 drc=0 unrouted=0 eq=proved size=full
   anm_ctl cells=4911 macros=0 area=603.4 wc_setup=267.8 wc_hold=28.5 bc_setup=1359.0 bc_hold=11.0 drc=0 unrouted=0 eq=proved size=full
   anm_angle_fft cells=79341 macros=16 area=16319.7 wc_setup=1153.6 wc_hold=27.0 bc_setup=1582.8 bc_hold=5.3 drc=0 unrouted=0 eq=proved size=full
   anm_angle_cal cells=27593 macros=16 area=8419.1 wc_setup=948.4 wc_hold=18.6 bc_setup=1671.9 bc_hold=9.0 drc=0 unrouted=0 eq=proved size=full
   anm_angle_peak cells=54140 macros=8 area=10324.4 wc_setup=849.4 wc_hold=27.6 bc_setup=1708.6 bc_hold=8.6 drc=0 unrouted=0 eq=proved size=full
   anm_angle_regs cells=29816 macros=6 area=6460.4 wc_setup=905.1 wc_hold=24.5 bc_setup=1381.9 bc_hold=11.1 drc=0 unrouted=0 eq=proved size=full
   anm_angle_ctl cells=3927 macros=0 area=478.7 wc_setup=1229.9 wc_hold=26.7 bc_setup=1629.5 bc_hold=10.7 drc=0 unrouted=0 eq=proved size=full
   anm_angle_axi_rd cells=30170 macros=2 area=7540.4 wc_setup=1403.6 wc_hold=27.6 bc_setup=1677.7 bc_hold=12.9 drc=0 unrouted=0 eq=proved size=RD0_POOL_BEATS=8 RD1_POOL_BEATS=96 RD0_RUNS=8 RD1_RUNS=4
   anm_angle_axi_wr cells=39831 macros=0 area=5704.1 wc_setup=1349.4 wc_hold=23.4 bc_setup=1692.7 bc_hold=8.9 drc=0 unrouted=0 eq=proved size=BUF_BEATS=8


CI results
==========

The top-level figures of ``make test`` for release 2.0.4 are 181 cases and 18
random seeds of the CFAR block (210 random jobs, 20 of them in stagger mode),
all passing under Verilator from a random start state, and the 76 cases of
``dv/tests/sim_ci.tsv``, all passing in the simulator from unknown state too.
The angle block adds 51 cases and 3 seeds, of which the 20 cases of
``dv/tests/angle_sim_ci.tsv`` also run in the simulator, and 4 chained cases
run through both blocks.

Coverage is taken from the top-level Verilator runs of ``make test`` alone.
Every unit of the CFAR block reaches 100% of its lines and branches, with the
32 lines and 6 branches excluded for the reasons in
``dv/coverage/exclusions.txt``. All 243 cover points are hit, among them the
three hold points of os. The table gives the covered lines and branches of
each unit.

======  =====  ========
Unit    Lines  Branches
======  =====  ========
regs    341    196
ctl     293    120
axi_rd  135    64
axi_wr  173    52
integ   110    50
rowbuf  192    68
winsum  269    112
os      288    112
decide  330    48
peak    442    26
gather  182    84
cmap    324    110
intf    179    82
dres    542    182
shared  68     76
Total   3,868  1,382
======  =====  ========

The angle block has no exclusion, and its 29 cover points are all hit. Its
write master is reported but not held to the target, because the angle block
uses only part of it, and the CFAR block's runs hold the same files to the
target (see ``doc/known_issues.rst``).

=====================  ======================  ==================
Unit                   Lines                   Branches
=====================  ======================  ==================
regs                   100%                    100%
ctl                    99.0%                   100%
cal                    97.8%                   99.3%
fft                    99.4%                   100%
peak                   99.3%                   97.3%
axi_rd                 91.1%                   93.8%
shared                 100%                    91.7%
Total                  98.6% (2,315 of 2,349)  98.6% (718 of 728)
axi_wr, reported only  74.6%                   65.4%
=====================  ======================  ==================

The planted-fault table holds 95 rows. On the release 2.0.4 RTL 89 are killed.
M22, M47, M64 and M88 are proved equivalent with
``make mutant-equiv``, and M06 and M18 are waived as equivalent with their
reasons in the table. The 16 rows M82 to M97 are drawn from the angle block's
units (8 control, 8 datapath). 15 of them are killed and M88 is proved
equivalent, in about 220 s of CPU time. The two proofs of the angle block
(``formal-angle_grid``, ``formal-angle_ctl``) are unbounded by k-induction,
and all eight reach runs find their goal, in about 40 s and 2 minutes of CPU
time.


CI on two cores
===============

CI time is measured with ``.ci/run`` from a clean clone with an empty HOME,
pinned to two cores with ``taskset``. For release 2.0.4 every step passed on
the clone of the last commit that changed RTL or tests (later commits change
only documents), with nothing else running on the machine. The machine was
slower than for release 2.0.3: the same proofs took 1,097 s of CPU time
against 613 s. The installation took 25 s.

================================  ============  ======================
Step                              Wall time     CPU time
================================  ============  ======================
lint                              46 s          75 s
elab                              3 s           3 s
test                              3,780 s       7,501 s
coverage                          15 s          15 s
formal                            559 s         1,112 s
mutants-ci                        1,903 s       3,788 s
Whole run, with the installation  105 min 30 s  12,494 s in the steps
================================  ============  ======================

An earlier run of the same steps, with the layouts and release simulations of
`Release runs`_ on the other six cores, took 126 min 29 s (test 5,156 s,
formal 558 s, mutants-ci 1,789 s).

Verilator options (loop unrolling, ``-O2``, ``-O3``, ``-Os``) and a
reduced-size build were tried and gained nothing measurable.


Make targets
============

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - What it runs
   * - ``make lint``
     - Verilator ``-Wall`` and slang on the full-size and reduced builds, and
       on the checkers
   * - ``make elab``
     - Synthesis read of the whole design, refusing latches, loops, undriven
       and multiply driven nets
   * - ``make test``
     - Unit testbenches in the simulator, model tests, target measurements,
       every top-level case of both blocks and the chained cases once under
       Verilator from a random start state with coverage on, and the cases of
       ``dv/tests/sim_ci.tsv`` (resets, aborts, watchdogs, errors, config
       errors, requests that meet, one case for each estimator and one for
       every clutter mode) also in the simulator from unknown state
   * - ``make test-full``
     - Release check: what ``make test`` runs, with every top-level case and CI
       random seed also in the simulator from unknown state, and every unit
       testbench also under Verilator
   * - ``make coverage``
     - Line, branch and cover-point figures of the Verilator runs, against 90%
       and every cover point hit
   * - ``make formal``
     - SymbiYosys proofs (sizes and times in ``doc/architecture.rst``)
   * - ``make mutants-ci``, ``make mutants``, ``make mutant-equiv ID=...``
     - Planted-fault runs of ``dv/mutants/mutants.tsv`` (deliberate test bugs,
       each applied to a copy of the tree), and the equivalence proof of a
       surviving row
   * - ``make hold-faults``
     - Release check: each hold assertion against a copy of the RTL with its
       enable removed (``dv/mutants/holds.tsv``)
   * - ``make ci``
     - The six CI steps above, with the time of each
   * - ``make pnr``, ``make pnr-unit UNIT=...``
     - Release check: synthesis, layout at the WC and BC corners and
       equivalence of every unit of both blocks, the timing of both assembled
       blocks, then ``make synth``, ``make synth-angle``, ``make gate`` and
       ``make gate-angle``. ``make pnr-unit`` runs the first three steps for
       one unit
   * - ``make pnr-top-timing``
     - Timing of each block assembled from its routed units at WC and BC, with
       400 ps of setup slack asked of every path through a unit boundary (a
       step of ``make pnr``)
   * - ``make synth``, ``make synth-units``
     - Synthesis of the whole design, or of each unit, at the slow corner
   * - ``make gate``
     - One top-level case on the synthesized full-size netlist from unknown
       state, with the reset checks
   * - ``make random-long``
     - The long constrained-random regression, run before a release
   * - ``make test-full-frame``
     - Two frames at the full size of the shipped build, one look without
       blanking and two looks with it, run before a release
   * - ``make formal-axi_rd-wide``
     - The read-master proof at eight outstanding bursts
   * - ``make coverage-angle``
     - The coverage figures of the angle block's runs alone (also run by
       ``make coverage``)
   * - ``make pnr-angle``
     - Release check of the angle block: layout and equivalence of its units,
       the timing of the assembled angle block, then ``make synth-angle`` and
       ``make gate-angle``
   * - ``make synth-angle``, ``make gate-angle``
     - Synthesis of the whole angle block, and one angle case on its netlist
       from unknown state
   * - ``make test-angle-top-all``
     - Every angle case also in the simulator from unknown state (release)
   * - ``make test-angle-throughput-full``
     - The angle block's throughput over 4,096 records of one, two and four
       looks (release)
   * - ``make random-angle-long``
     - The long random regression of angle jobs (release)
   * - ``make targets-angle-full``
     - The accuracy figures of the angle model over 10,000 targets (release)


Where the cases run
===================

Every top-level case runs under Verilator from a random start state in
``make test``, with assertions and coverage on. The simulator run from unknown
state is kept in CI for the cases where an unknown value is most likely to
hide, which ``dv/tests/sim_ci.tsv`` lists with a reason each. The make step
refuses that list if it leaves out a case of the kinds below, or if its cases
together leave out an estimator, a clutter mode or an interference mode.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Cases
     - Verilator, random start (``make test``)
     - Simulator from unknown state (``make test``)
     - Both (``make test-full``)
   * - Resets: ``rst_*``, ``err_reset_mid_traffic``, ``cm_reset_traffic``,
       ``bl_reset_pass1``, ``bl_reset_pass2``, ``st_reset_scan``,
       ``st_reset_resolve``
     - yes
     - yes
     - yes
   * - Aborts and watchdogs: ``err_abort_*``, ``err_watchdog_*``,
       ``cm_abort_watchdog``, ``bl_abort_*``, ``bl_watchdog_phases``,
       ``st_abort_scan``, ``st_abort_resolve``, ``st_watchdog_resolve``,
       ``st_abort_watchdog_fold``, ``iso_abort_os2d``
     - yes
     - yes
     - yes
   * - Bus errors: ``err_cube_bursts``, ``err_exokay*``, ``err_map_writes``,
       ``err_read_write_same_cycle``, ``err_readback_bursts``,
       ``err_record_writes``, ``err_second_error``, ``err_slverr_cube``,
       ``err_snapshot_*``, ``cm_err_*``, ``bl_err_*``, ``st_err_*``, and
       ``err_irq_timing``
     - yes
     - yes
     - yes
   * - Config errors: ``cfg_*``, ``ca_config_error``, ``cm_config``,
       ``bl_config``, ``st_config``, ``st_alias_outside``
     - yes
     - yes
     - yes
   * - Requests that meet: ``err_meet_*``
     - yes
     - yes
     - yes
   * - One case for each estimator: ``ca_one_look`` (CA), ``est_go_so``,
       ``est_wca``, ``est_cc``, ``est_os_cmld``, ``est2d_missing_ranks`` (OS2D,
       CMLD2D)
     - yes
     - yes
     - yes
   * - Every clutter mode: ``cm_modes_shift``
     - yes
     - yes
     - yes
   * - Both interference modes, Absolute and Cross, among the ``bl_`` cases
       above
     - yes
     - yes
     - yes
   * - A declared cell with every range training cell blanked:
       ``bl_empty_window_cmap``
     - yes
     - yes
     - yes
   * - The other 105 cases and the 18 CI random seeds
     - yes
     - no
     - yes
   * - Angle block: the reset, abort, watchdog, bus-error, config-error and
       requests-meet cases of ``dv/tests/angle_sim_ci.tsv`` (20)
     - yes
     - yes
     - yes (``make test-angle-top-all``)
   * - Angle block: the other 31 cases and 3 random seeds
     - yes
     - no
     - yes (``make test-angle-top-all``)
   * - Chained cases (``dv/tests/cases/chain``, ``tb_anm_chain``)
     - yes
     - no
     - no
   * - Unit testbenches (``dv/units``, those of the angle block included)
     - no
     - yes, from reset and from a random start state
     - yes

