Layout
======

The layout build is ``rb_top_layout`` from ``rtl/rb_layout.f``, the block
with 2 lanes, 4 L1/E1 and 4 L5/E5 channels. Synthesized whole it holds about
550,000 cells, well past the 40,000 cells up to which a block is laid out in
one piece. It is therefore laid out unit by unit. Each unit is synthesized
alone from the full build's sources at the parameters that the layout build
gives it, then placed and routed by the stock OpenROAD flow scripts on the
ASAP7 platform. All units use one flow configuration, ``syn/config.mk``, and
one constraints file, ``syn/layout.sdc``, both chosen by the unit's name.
The two lanes of the layout build differ only in their ``LANE`` parameter,
which no logic reads, so one layout of ``rb_lane`` stands for both.

``make pnr`` runs every unit unattended and ends with a table of the figures
below. It exits with 1 if any unit misses a check. ``make layout-UNIT``
lays out one unit and ``make equivalence-UNIT`` checks its routed netlist.

Flow
----

Each unit goes through these steps:

#. Synthesis of the unit at the slow corner with RVT cells and the fakeram
   macros, against ``syn/layout.sdc``, keeping out the cells that the
   platform keeps out of placement (``DONT_USE_CELLS``). The run fails when
   the estimate of the layout misses a clock.
#. The flow, with the netlist given as ``SYNTH_NETLIST_FILES``: floorplan at
   45% core utilization, macro placement with a 2 um halo, power grid,
   placement at a density of 0.60, clock tree, global and detailed route,
   fill, and the final report with parasitics extracted from the routed
   wires.
#. ``syn/corner_report.tcl``, run by the final report step
   (``POST_FINAL_REPORT_TCL``), writes the worst slack, the total negative
   slack and the count of failing endpoints for setup and for hold at both
   corners into ``6_corners.rpt``.
#. ``syn/check_layout.py`` reads the flow's reports and fails on any miss.
#. The routed netlist is proved equal to the unit's RTL.

Steps run at the slow corner (``CORNER = WC``) and both corners are timed
(``CORNERS = WC BC``). The macros' Liberty files serve both corners, because
the fakeram models come in one corner only. ``GDS_ALLOW_EMPTY`` lets the
macros, which have no layout in the platform, stay empty in the GDS.

Constraints
-----------

``syn/layout.sdc`` puts the core clock (2,444 ps) on the unit's ``clk`` port,
or on ``core_clk`` for ``rb_intake``. Where the unit has an ``fe_clk`` port
it adds the front-end clock (12,219 ps) as an asynchronous clock group, as in
the block constraints. Every other input and output gets separate minimum
and maximum delays on the clock of its side.

==========================  ==========  =============  =============
Ports                       Clock       Maximum delay  Minimum delay
==========================  ==========  =============  =============
core-side inputs            core_clk    733 ps (30%)   122 ps (5%)
core-side outputs           core_clk    733 ps (30%)   -49 ps (-2%)
front-end inputs            fe_clk      3,666 ps       611 ps
front-end outputs           fe_clk      3,666 ps       -244 ps
==========================  ==========  =============  =============

The front-end side holds the sample ports, the gain words, ``fe_rst_n``,
``fe_tick``, ``time_mark`` and ``pps_out``. A unit's reset input is timed
like data, because in the block it comes from a reset synchronizer on the
same clock. ``rst_pin_n`` of ``rb_host`` (the raw reset pin, which gates the
AXI valid outputs) and ``time_mark`` are false paths, as in the block
constraints. No clock uncertainty is set, because the routed clock tree and
extracted wires are timed.

Checks
------

A unit passes when all of the following hold:

* the flow ran to the end and wrote the routed netlist, DEF and GDS;
* every signal net with two or more pins carries wiring in the final DEF;
* the detailed router reports no DRC violation;
* setup and hold slack are non-negative at both corners, with no failing
  endpoint;
* the routed netlist is proved equal to the RTL.

A report that is missing, or a line of ``6_corners.rpt`` that the check can't
read, fails the unit.

Results
-------

Each row comes from its ``make layout-UNIT`` target (equivalence from
``make equivalence-UNIT``). Cells count the standard cells of the routed
unit, with taps, clock tree and repair buffers, and without fill. Area and
utilization include the macros. The WNS at WC is 0 ps wherever the worst
slack is positive, so the table gives the worst slack itself.

=========  =======  ======  ==========  =====  ===================  ===========  ==================  ===  ======  ===========  ======================
Unit       Cells    Macros  Area (um2)  Util.  WC setup worst (ps)  WC TNS (ps)  BC hold worst (ps)  DRC  Routed  Equivalence  Target
=========  =======  ======  ==========  =====  ===================  ===========  ==================  ===  ======  ===========  ======================
rb_intake  61,585   0       8,233       48%    +858.6               0.0          +10.5               0    yes     proved       ``make layout-intake``
rb_ring    19,289   4       13,348      47%    +693.2               0.0          +6.6                0    yes     proved       ``make layout-ring``
rb_sched   55,431   3       11,032      54%    +228.1               0.0          +24.9               0    yes     proved       ``make layout-sched``
rb_lane    93,966   0       12,236      53%    +336.2               0.0          +26.7               0    yes     proved       ``make layout-lane``
rb_code    82,110   18      57,028      46%    +566.7               0.0          +14.6               0    yes     proved       ``make layout-code``
rb_comb    119,261  2       17,411      49%    +322.7               0.0          +9.1                0    yes     proved       ``make layout-comb``
rb_loop    19,684   3       5,857       48%    +455.1               0.0          +29.3               0    yes     proved       ``make layout-loop``
rb_sync    9,261    5       2,855       48%    +303.1               0.0          +22.1               0    yes     proved       ``make layout-sync``
rb_acq     134,691  27      81,211      46%    +30.8                0.0          +14.5               0    yes     proved       ``make layout-acq``
rb_meas    33,768   0       5,183       49%    +105.3               0.0          +20.1               0    yes     proved       ``make layout-meas``
rb_host    35,469   17      11,388      48%    +602.5               0.0          +20.7               0    yes     proved       ``make layout-host``
=========  =======  ======  ==========  =====  ===================  ===========  ==================  ===  ======  ===========  ======================

Every unit routes with no DRC violation and meets setup and hold at both
corners. ``rb_acq`` is the tightest, with 31 ps of setup slack,
because its clock tree reaches 27 macros and shows 312 ps of setup skew.
``rb_loop``, ``rb_sync`` and ``rb_ring`` were laid out before pins were
allowed on every track, which changes only their pin placement.

``rb_meas`` misses the clock by 18 ps in its synthesis estimate (from the
``ring_status.origin`` port into the epoch register) and meets it with
105 ps to spare once routed. Unit synthesis for layout therefore goes on
past a missed estimate, and the routed timing decides. ``rb_sched`` first
stopped at pin placement, with 8,525 pins for a die sized by its cells,
which led to pins on every track.

Gate level
----------

``make gate-synth`` synthesizes the whole layout build against
``syn/rb_top.sdc``. ``make gate-xreset`` runs ``dv/gate/tb_gate_xreset.sv``
against that netlist with the ASAP7 cell models, every register starting
unknown. Both resets are held for 16 front-end cycles with all inputs idle
and known. From 8 front-end cycles after release, for 2,000 core cycles,
every control output must be known at each falling edge of its clock: the
AXI4-Lite ready and valid outputs, ``m_axi_awvalid``, ``m_axi_wvalid``,
``m_axi_bready``, ``irq``, ``pps_out`` and the three gain words. It passes.

``make gate-test`` runs the top-level test ``top_two_lane`` (dumps to DMA,
compared with the model's records) against the same netlist, through
``dv/gate/rb_top.sv``, which stands in for ``rb_top`` at the layout build's
sizes. The checker modules are not bound, because the netlist has no unit
modules, so the testbench's own comparison decides.

The gate-level run of ``top_two_lane`` has not passed yet. One run was
stopped after 41 minutes on a shared machine, in which the simulator had
used 10 minutes of processor time without reaching the end of the test. The
same test takes 27 s at RTL. Its outcome is open.

Run time
--------

``make pnr`` lays out two units at a time with two threads each
(``PNR_JOBS`` and ``PNR_THREADS``), largest first, and ends with the figures
of every unit. It has not yet been run as one command from end to end. The
units above were run with one thread each on a machine shared with other
jobs, at loads of 13 to 50 on 8 cores, so their wall times (4 to 81 minutes
a unit) are no guide. The flow's steps took between 64 s (``rb_sync``) and
914 s (``rb_acq``) of processor time a unit, 2,796 s for the eight units
that finished first, and an equivalence check from under a minute to about
30 minutes. From these figures ``make pnr`` is expected to take about one
hour on four otherwise idle threads.
