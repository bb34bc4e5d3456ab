Layout
======

The layout build is ``rb_top_layout`` from ``rtl/rb_layout.f``, the block
with 2 lanes, 4 L1/E1 and 4 L5/E5 channels. Synthesized whole it holds about
564,000 cells, well past the 40,000 cells up to which a block is laid out in
one piece, so it is laid out unit by unit. Each unit is synthesized alone
from the full build's sources at the parameters that the layout build gives
it, then placed and routed by the stock OpenROAD flow scripts on the ASAP7
platform. All units use one flow configuration, ``syn/config.mk``, and one
constraints file, ``syn/layout.sdc``, both chosen by the unit's name. The
two lanes of the layout build differ only in their ``LANE`` parameter,
which no logic reads, so one layout of ``rb_lane`` stands for both.

``make pnr`` runs every unit unattended, two at a time, and ends with one
line of figures a unit. It exits with 1 if any unit misses a check.
``make layout-UNIT`` lays out one unit and ``make equivalence-UNIT`` checks
its routed netlist.

Flow
----

Each unit goes through these steps:

#. Synthesis of the unit at the slow corner with RVT cells and the fakeram
   macros, against ``syn/layout.sdc``, keeping out the cells that the
   platform keeps out of placement (``DONT_USE_CELLS``). A unit whose
   synthesis estimate misses the clock goes on, and its routed timing
   decides.
#. The flow, with the netlist given as ``SYNTH_NETLIST_FILES``: floorplan at
   45% core utilization, macro placement with a 2 um halo, power grid,
   placement at a density of 0.60, clock tree, global and detailed route,
   fill, and the final report with parasitics extracted from the routed
   wires.
#. ``syn/corner_report.tcl``, run by the final report step
   (``POST_FINAL_REPORT_TCL``), writes the worst slack, the total negative
   slack and the count of failing endpoints for setup and for hold at both
   corners into ``6_corners.rpt``.
#. ``syn/check_layout.py`` reads the flow's reports and the final DEF, and
   fails on any miss.
#. The routed netlist is proved equal to the unit's RTL, with the macros
   compared at their pins.

Steps run at the slow corner (``CORNER = WC``) and both corners are timed
(``CORNERS = WC BC``). The macros' Liberty files serve both corners, because
the fakeram models come in one corner only. ``GDS_ALLOW_EMPTY`` lets the
macros, which have no layout in the platform, stay empty in the GDS. Unit
pins may use every routing track (``PLACE_PINS_ARGS``), because the wider
units have more pins than every second track of a die sized by its cells
can take.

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
read, fails the unit. An equivalence check that ends without an answer
within its time budget fails too.

Results
-------

Every figure below was measured on the present RTL, each row by the unit's
own ``make layout-UNIT`` target, which ``make pnr`` calls, and the
equivalence by ``make equivalence-UNIT``. The ``rb_dec`` row comes from one
run of ``make pnr-dec`` with the GF(64) engine, which took 1,830 s with its
equivalence proof. The rows of ``rb_host`` (five rings, the decoder's
register ranges), ``rb_loop`` and ``rb_sync`` come from one run of
``make pnr-UNIT`` each on the present RTL.
The rows of ``rb_lane``, ``rb_code`` and ``rb_comb`` come from one run of
``make pnr-UNIT`` each after the reworked symbol synchronization, and the
other five rows from the earlier ``make pnr`` run. The RTL of those eight
units has not changed since. The record port of ``rb_acq``, ``rb_comb`` and
``rb_meas`` has since carried a ring number of three bits instead of two
(for the fifth ring), one more constant output bit, and these three units
were not laid out again. Parameters are those given to
the unit's top, and a unit with none is the same in both builds. Cells count
the standard cells of the routed unit, with taps, clock tree and repair
buffers, and without fill. Area and utilization include the macros.

=========  ======================================================  =======  ======  ==========  ===========  ======================
Unit       Parameters                                              Cells    Macros  Area (um2)  Utilization  Target
=========  ======================================================  =======  ======  ==========  ===========  ======================
rb_intake  none                                                    62,138   0       8,233       48%          ``make layout-intake``
rb_ring    LANES=2                                                 19,128   4       13,335      47%          ``make layout-ring``
rb_sched   LANES=2, L1_CHANNELS=4, E5_CHANNELS=4                   55,431   3       11,032      54%          ``make layout-sched``
rb_lane    none                                                    95,472   0       12,378      52%          ``make layout-lane``
rb_code    LANES=2, CHANNELS=8                                     82,110   18      57,028      46%          ``make layout-code``
rb_comb    LANES=2, L1_CHANNELS=4                                  133,403  5       20,464      49%          ``make layout-comb``
rb_loop    none                                                    19,950   3       6,021       48%          ``make layout-loop``
rb_sync    CHANNELS=8                                              54,852   0       7,948       49%          ``make layout-sync``
rb_acq     none                                                    129,769  27      80,898      46%          ``make layout-acq``
rb_meas    LANES=2, CHANNELS=8                                     33,768   0       5,183       49%          ``make layout-meas``
rb_host    L1_CHANNELS=4, E5_CHANNELS=4, LANES=2, RECORD_INPUTS=5  45,596   21      13,904      49%          ``make layout-host``
rb_dec     L1_CHANNELS=4, E5_CHANNELS=4, MEM_WORDS=256, JOBS=16    228,774  18      68,667      46%          ``make layout-dec``
=========  ======================================================  =======  ======  ==========  ===========  ======================

The worst setup slack is given at the slow corner and the worst hold slack
at the fast corner. The WNS is 0 ps wherever the worst slack is positive, so
the table gives the worst slack itself. No unit has a failing endpoint at
either corner for either check.

=========  ===================  ==================  ===  ==================  ===========  ===========================
Unit       WC setup worst (ps)  BC hold worst (ps)  DRC  Nets routed         Equivalence  Target
=========  ===================  ==================  ===  ==================  ===========  ===========================
rb_intake  +858.7               +14.0               0    65,350 of 65,350    proved       ``make equivalence-intake``
rb_ring    +663.4               +8.4                0    17,720 of 17,720    proved       ``make equivalence-ring``
rb_sched   +228.1               +24.9               0    57,240 of 57,240    proved       ``make equivalence-sched``
rb_lane    +363.5               +28.4               0    98,268 of 98,268    proved       ``make equivalence-lane``
rb_code    +566.7               +14.6               0    77,818 of 77,818    proved       ``make equivalence-code``
rb_comb    +214.3               +14.1               0    141,492 of 141,492  proved       ``make equivalence-comb``
rb_loop    +380.5               +27.6               0    20,486 of 20,486    proved       ``make equivalence-loop``
rb_sync    +242.7               +25.1               0    53,786 of 53,786    proved       ``make equivalence-sync``
rb_acq     +160.2               +18.1               0    129,360 of 129,360  proved       ``make equivalence-acq``
rb_meas    +105.3               +20.1               0    34,540 of 34,540    proved       ``make equivalence-meas``
rb_host    +437.3               +28.2               0    45,763 of 45,763    proved       ``make equivalence-host``
rb_dec     +635.6               +13.4               0    217,059 of 217,059  proved       ``make equivalence-dec``
=========  ===================  ==================  ===  ==================  ===========  ===========================

Every unit routes every net with no DRC violation, meets setup and hold at
both corners, and is proved equal to its RTL. The slack columns come from
``make layout-UNIT`` and the equivalence column from
``make equivalence-UNIT``. ``rb_meas`` is the tightest, with 105 ps of setup
slack. It misses the clock by 18 ps in its synthesis estimate (from the
``ring_status.origin`` port into the epoch register) and meets it once
routed. ``rb_acq`` follows with 160 ps, because its clock tree reaches 27
macros and shows 315 ps of setup skew.

The equivalence proof of ``rb_acq`` ran out of its wall budget of 1,800 s
within ``make pnr``, on a machine loaded with other jobs, and gave no answer.
``make equivalence-acq``, run again on one thread, proved it in 1,406 s, and
the default budget is now 5,400 s.

Assembled timing
----------------

The units pass their own checks against port budgets, so a path from one
unit into another may spend up to 70% of the core period in each and still
pass both. ``make block-timing`` closes that gap by timing the assembled
layout build flat across its hierarchy, at both corners, after every unit is
laid out. It reads the layouts that ``make pnr`` left in ``BLOCK_LAYOUTS``
(``$(BUILD)/pnr`` by default) and writes its reports into ``BLOCK_DIR``
(``$(BUILD)/block``).

The top's own logic (the two reset synchronizers, the gathering of the
interrupts and the wiring) is synthesized from ``rtl/rb_layout.f`` against
``syn/rb_top.sdc`` with every unit as a black box. ``syn/block_netlist.py``
then fits each box to the unit's routed netlist. It removes the parameters
of the instances, and it fails on any pin that is not a port of the unit
with the same width and on any port of the unit left unconnected.
``syn/block_timing.tcl`` reads the RVT libraries of each corner (SS for WC,
FF for BC, and the fakeram Liberty files for both, as the flow does), the
top netlist and every unit's ``6_final.v``. It links ``rb_top_layout``,
reads each unit's ``6_final.spef`` under every instance of the unit, so both
lanes take the one lane layout, reads ``syn/rb_top.sdc`` and propagates the
clocks. ``syn/corner_report.tcl`` then writes the same corner and crossing
lines as for a unit into ``6_corners.rpt``, and ``syn/check_layout.py
--block`` fails on a missing input, a missing or unreadable line, any
negative slack and any failing endpoint. ``block_paths.rpt`` lists the clock
arrival at the registers of each unit, the worst paths into each unit from
other units and from the top's logic, every failing endpoint, and the worst
paths between the two clocks.

The wires between the units and a clock tree of the top are not laid out,
so the timing rests on these assumptions:

* the nets of the top carry no parasitics of their own, only the port wires
  that each unit's extraction holds on its side;
* each clock reaches the clock pin of every unit, and the top's own
  registers, with no delay;
* the clock tree of each unit is timed as routed;
* the setup uncertainty of 150 ps on ``core_clk`` stays in and stands for
  the wires and tree of the top.

The uncertainty applies to the paths inside the units as well, so a unit
needs 150 ps of its own setup slack to pass here.

=====================================  ==========  =======  ========  =======
Paths (worst slack in ps)              WC setup    WC hold  BC setup  BC hold
=====================================  ==========  =======  ========  =======
all                                    -84.9       +44.8    +1,030.3  +8.4
from unit to unit                      -80.8       +205.8   +1,147.5  +87.1
from the top's reset synchronizers     -84.9       +53.4    +1,249.2  +9.9
``core_clk`` to ``fe_clk`` (647)       +1,594.2    +85.2    +2,112.5  +39.2
``fe_clk`` to ``core_clk`` (2,729)     +1,322.8    +76.3    +1,903.9  +34.9
intake FIFO storage to ring writer     +1,322.8    +207.9   +1,903.9  +96.5
=====================================  ==========  =======  ========  =======

The figures come from one run of ``make block-timing`` on the layouts of
one ``make pnr`` run of the present RTL, which took 55 s of wall time and
9 GB of memory. The counts in brackets are the paths between the clocks.
The worst hold slack of the block at either corner is that of a path inside
a unit (``rb_ring`` at BC, ``rb_comb`` at WC), and no hold check fails. The
paths between the clocks are held to one core period without clock latency.
The last row is the intake's FIFO storage, which leaves ``rb_intake`` with
no register on the way as the group data and is taken by the ring writer in
``rb_ring``.

Setup fails at WC on six ends, with a total of -323.3 ps. All six are ring
pointers of the DMA in ``rb_host``, reached from the record port of another
unit.

==============================  ======================================  ==========================  ==========
Start                           Through                                 End                         Slack (ps)
==============================  ======================================  ==========================  ==========
core reset synchronizer         ``rb_dec`` ``rst_n`` to                 ring 4 ``read_ptr_q[8]``    -84.9
                                ``record.valid``, ``rb_host``
                                ``records[4].valid``
``rb_comb`` ``read_ptr_q[1]``   ``record.data[18]``, ``rb_host``        ring 0 ``read_ptr_q[7]``    -80.8
                                ``records[0].data[18]``
core reset synchronizer         as the first row                        ring 4 ``read_ptr_q[7]``    -69.0
``rb_comb`` ``read_ptr_q[1]``   as the second row                       ring 0 ``read_ptr_q[8]``    -62.9
core reset synchronizer         as the first row                        ring 4 ``read_ptr_q[6]``    -18.9
core reset synchronizer         as the first row                        ring 4 ``read_ptr_q[5]``    -6.8
==============================  ======================================  ==========================  ==========

On the first path the top's inverter after the synchronizer (``INVx1``,
sized by synthesis against boxes whose pins carry no load) drives the reset
pins of all 13 unit instances, 81 fF with the units' port wires, and takes
534 ps. ``rb_dec`` then takes 634 ps from ``rst_n``, through hold buffers
and the reset term of ``record.valid``, to its output, and ``rb_host``
takes 1,438 ps from ``records[4].valid`` to the pointer. On the second path
the record data leaves ``rb_comb`` 906 ps after the clock reaches the
FIFO pointer there, and ``rb_host`` takes 1,514 ps from its pin to the
pointer. Each side stays within its unit's port budget, but the two sides
together leave less than the 150 ps of uncertainty, and both paths would
pass without it (the worst by 65 ps). Nothing was changed to pass, and the target exits
with 1 until these paths are shortened.

Gate level
----------

``make gate-synth`` synthesizes the whole layout build against
``syn/rb_top.sdc``, with its 150 ps of setup uncertainty. On the present
RTL, with the GF(64) engine of the decoder, the netlist holds 818,352
cells, 192,630 of them registers, in 297,982 square microns, and meets the
core clock with 10 ps to spare by the estimate of the layout.

``make gate-xreset`` runs ``dv/gate/tb_gate_xreset.sv`` against that
netlist with the ASAP7 cell models, every register starting unknown. Both
resets are held for 16 front-end cycles with all inputs idle and known. From
8 front-end cycles after release, for 2,000 core cycles, every control
output must be known at each falling edge of its clock: the AXI4-Lite ready
and valid outputs, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
``irq``, ``pps_out`` and the three gain words. It passes, in 36 s.

``make gate-test`` runs one top-level case against the same netlist,
through ``dv/gate/rb_top.sv``, which stands in for ``rb_top`` at the layout
build's sizes. The checker modules are not bound, because the netlist has no
unit modules, so the testbench's own comparison with the model's records
decides. The case is ``gate_two_lane``, written by ``dv/gate/gen_gate.py``
from the model. It runs two L1/E1 and two L5/E5 channels (RAM and LFSR
codes, BPSK and BOC codes, secondary codes), so that chunks of two channels
wait for the two lanes at once, with two required dumps a channel, over
245 us of simulated time. That is a third of
``top_two_lane``, which on the netlist had used 5 minutes of processor
time without finishing when it was stopped after 30 minutes on a loaded
machine. The same case runs at RTL as the test ``top_gate_two_lane``.

While the channels run, the testbench reads each channel's STATUS and
NEXT_CHUNK registers until three channels are seen held by lanes at one
time. A lane holds at most two jobs, so this shows that the second lane took
chunks, with no probe of the lanes, and a one-lane build fails the check.
The check is testbench code and runs in both ``make gate-test`` and
``top_gate_two_lane``. At RTL the lane job checker also prints each lane's
job count. On the present netlist the check saw four channels held by
lanes at one time. ``top_two_lane`` itself stays an RTL test. It also passed
on the netlist of the RTL before the synchronization rework, when
``make gate-test`` was given ``GATE_TEST=top_two_lane``,
``GATE_CASE=two_lane``, ``GATE_GEN=dv/tests/top/gen_top.py`` and
``GATE_MAX_CYCLES=1500000``, and was not run on the present netlist.

====================  ===================================  ======  ========
Target                Run                                  Result  Time
====================  ===================================  ======  ========
``make gate-synth``   layout build, 818,352 cells          met     303 s
``make gate-xreset``  2,000 core cycles after reset        passed  20 s
``make gate-test``    ``gate_two_lane``, 8 dump records    passed  700 s
``make gate-test``    ``top_two_lane``, 57 dump records    passed  1,299 s
====================  ===================================  ======  ========

The first three rows are of the present RTL with the GF(64) engine. The
``top_two_lane`` row is of the netlist before the synchronization rework.
The times given are wall times on a machine shared with other jobs. No
decoder case was run on the netlist: the decoder's top-level cases drive
the symbol link by a force on the top's hierarchy, which the flat netlist
does not have, so the testbench refuses them there.

Run time
--------

``make pnr`` lays out two units at a time with two threads each
(``PNR_JOBS`` and ``PNR_THREADS``), largest first. It ran from end to end as
one command in 6,245 s, at loads of 7 to 31 on 8 cores, and exited with 1
for the one equivalence check that ran out of its budget (see above).
Synthesis and layout of one unit took from 87 s (``rb_sync``) to 2,508 s
(``rb_code``) of wall time, the longest while the machine was most loaded.
