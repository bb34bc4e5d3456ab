Layout
======

The layout build is ``rb_top_layout`` from ``rtl/rb_layout.f``, the block
with 2 lanes, 4 L1/E1 and 4 L5/E5 channels. Synthesized whole it holds about
815,000 cells, well past the 40,000 cells up to which a block is laid out in
one piece, so it is laid out unit by unit. Each unit is synthesized alone
from the full build's sources at the parameters that the layout build gives
it, then placed and routed by the stock OpenROAD flow scripts on the ASAP7
platform. All units use one flow configuration, ``syn/config.mk``, and one
constraints file, ``syn/layout.sdc``, both chosen by the unit's name. The
two lanes of the layout build differ only in their ``LANE`` parameter,
which no logic reads, so one layout of ``rb_lane`` stands for both.

``make pnr`` runs every unit unattended, three at a time and largest first,
and ends with one line of figures a unit. It exits with 1 if any unit misses
a check. ``make layout-UNIT`` lays out one unit and ``make
equivalence-UNIT`` checks its routed netlist. ``make block-timing`` then
times the assembled layout build over the units' layouts.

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
   corners into ``6_corners.rpt``, and for a unit with both clocks the
   worst slack and the count of paths and failing paths from each clock to
   the other.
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
it adds the front-end clock (12,219 ps) and holds every path between the two
clocks to one core period without clock latency, as the block constraints do
(timing document). Every other input and output gets separate minimum and
maximum delays on the clock of its side.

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
same clock. Paths from ``fe_rst_n`` into ``core_clk`` and from the core
reset input into ``fe_clk`` end at the asynchronous clear of a crossing's
reset synchronizer and are false paths, as are those from ``rst_pin_n`` of
``rb_host`` (the raw reset pin, which gates the AXI valid outputs) and
``time_mark``. No clock uncertainty is set, because the routed clock tree
and extracted wires are timed.

The port budgets give a unit 70% of the period for the logic behind each
port. A path from one unit into another can therefore pass both unit
layouts and still miss the clock, and the unit layouts time no hold between
units. The assembled timing below times these paths whole.

Checks
------

A unit passes when all of the following hold:

* the flow ran to the end and wrote the routed netlist, DEF and GDS;
* every signal net with two or more pins carries wiring in the final DEF;
* the detailed router reports no DRC violation;
* setup and hold slack are non-negative at both corners, with no failing
  endpoint, also on the paths between the two clocks of a unit that has
  both;
* the routed netlist is proved equal to the RTL.

A report that is missing, or a line of ``6_corners.rpt`` that the check can't
read, fails the unit, and so does a unit with both clocks whose report lacks
a line for either direction at either corner. An equivalence check that ends
without an answer within its time budget fails too.

Results
-------

Every figure below comes from one run of ``make pnr`` on commit d568ba3,
which took 658 s of wall time on 8 cores shared with other jobs, with the
equivalence proofs. Parameters are those given to the unit's top, and a
unit with none is the same in both builds. Cells count the standard cells
of the routed unit, with taps, clock tree and repair buffers, and without
fill. Area and utilization include the macros.

=========  ======================================================  =======  ======  ==========  ===========
Unit       Parameters                                              Cells    Macros  Area (um2)  Utilization
=========  ======================================================  =======  ======  ==========  ===========
rb_intake  none                                                    59,138   0       8,231       48%
rb_ring    LANES=2                                                 19,128   4       13,335      47%
rb_sched   LANES=2, L1_CHANNELS=4, E5_CHANNELS=4                   55,431   3       11,032      54%
rb_lane    none                                                    95,472   0       12,378      52%
rb_code    LANES=2, CHANNELS=8                                     82,110   18      57,028      46%
rb_comb    LANES=2, L1_CHANNELS=4                                  135,241  5       20,660      49%
rb_loop    none                                                    19,950   3       6,021       48%
rb_sync    CHANNELS=8                                              54,852   0       7,948       49%
rb_acq     none                                                    131,517  27      81,135      46%
rb_meas    LANES=2, CHANNELS=8                                     33,792   0       5,207       49%
rb_host    L1_CHANNELS=4, E5_CHANNELS=4, LANES=2, RECORD_INPUTS=5  42,975   21      13,868      48%
rb_dec     L1_CHANNELS=4, E5_CHANNELS=4, MEM_WORDS=256, JOBS=16    235,884  18      69,147      47%
=========  ======================================================  =======  ======  ==========  ===========

The worst setup slack is given at the slow corner and the worst hold slack
at the fast corner. The WNS is 0 ps wherever the worst slack is positive, so
the table gives the worst slack itself. No unit has a failing endpoint at
either corner for either check.

=========  ===================  ==================  ===  ==================  ===========
Unit       WC setup worst (ps)  BC hold worst (ps)  DRC  Nets routed         Equivalence
=========  ===================  ==================  ===  ==================  ===========
rb_intake  +785.4               +12.5               0    62,352 of 62,352    proved
rb_ring    +663.4               +8.4                0    17,720 of 17,720    proved
rb_sched   +228.1               +24.9               0    57,240 of 57,240    proved
rb_lane    +363.5               +28.4               0    98,268 of 98,268    proved
rb_code    +566.7               +14.6               0    77,818 of 77,818    proved
rb_comb    +222.7               +13.9               0    142,706 of 142,706  proved
rb_loop    +380.5               +27.6               0    20,486 of 20,486    proved
rb_sync    +242.7               +25.1               0    53,786 of 53,786    proved
rb_acq     +118.7               +15.5               0    132,397 of 132,397  proved
rb_meas    +202.5               +18.5               0    34,515 of 34,515    proved
rb_host    +580.9               +6.7                0    43,390 of 43,390    proved
rb_dec     +438.2               +15.8               0    222,720 of 222,720  proved
=========  ===================  ==================  ===  ==================  ===========

Every unit routes every net with no DRC violation, meets setup and hold at
both corners, and is proved equal to its RTL with the reference's unknown
values left free. ``rb_acq`` is the tightest, with 119 ps of setup slack,
because its clock tree reaches 27 macros and shows 352 ps of setup skew.

The paths between the clocks of the two units that have both:

=========  ==================  =====  =============  ============  =============  ============
Unit       Direction           Paths  WC setup (ps)  WC hold (ps)  BC setup (ps)  BC hold (ps)
=========  ==================  =====  =============  ============  =============  ============
rb_intake  core to front end   508    +2,278.4       +85.2         +2,368.5       +39.2
rb_intake  front end to core   1,160  +1,399.4       +76.3         +1,563.3       +12.5
rb_meas    core to front end   135    +2,282.4       +89.8         +2,370.8       +41.0
rb_meas    front end to core   151    +2,241.5       +76.4         +2,353.8       +35.0
=========  ==================  =====  =============  ============  =============  ============

Assembled timing
----------------

``make block-timing`` times the assembled layout build flat across its
hierarchy, at both corners, after every unit is laid out. It reads the
layouts that ``make pnr`` left in ``BLOCK_LAYOUTS`` (``$(BUILD)/pnr`` by
default) and writes its reports into ``BLOCK_DIR`` (``$(BUILD)/block``).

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

One run of ``make block-timing`` on the layouts of the ``make pnr`` run
above (commit d568ba3) took 54 s of wall time and about 9 GB of memory and
passed.

=====================================  ==========  =======  ========  =======
Paths (worst slack in ps)              WC setup    WC hold  BC setup  BC hold
=====================================  ==========  =======  ========  =======
all                                    +72.7       +24.3    +1,095.9  +6.7
from unit to unit                      +143.4      +202.2   +1,297.6  +80.4
from the top's reset synchronizers     +209.6      +53.3    +1,153.3  +9.9
``core_clk`` to ``fe_clk`` (647)       +1,648.9    +85.2    +2,125.7  +39.2
``fe_clk`` to ``core_clk`` (2,729)     +1,322.8    +76.3    +1,903.9  +34.9
intake FIFO storage to ring writer     +1,322.8    +207.9   +1,903.9  +96.5
=====================================  ==========  =======  ========  =======

The counts in brackets are the paths between the clocks. The worst setup
path of the block lies inside ``rb_comb`` (its C/N0 estimate, 222.7 ps in
the unit less the 150 ps uncertainty), the worst hold path at WC inside
``rb_acq`` and at BC inside ``rb_host`` (a record beat into a FIFO macro). The worst path from one unit
into another runs from the synchronization unit's step into the decoder's
link buffer. The last row is the intake's FIFO storage, which leaves
``rb_intake`` with no register on the way as the group data and is taken
by the ring writer in ``rb_ring``. The clock reaches the registers of the
units between 44 ps (``rb_sched``) and 261 ps (``rb_acq``) after the clock
pin at BC and between 83 ps and 489 ps at WC, and no hold check between
units fails with these trees unbalanced.

Gate level
----------

``make gate-synth`` synthesizes the whole layout build against
``syn/rb_top.sdc``, with its 150 ps of setup uncertainty. On commit d568ba3
the netlist holds 820,208 cells, 193,281 of them registers, in 298,361
square microns, and meets the core clock with 35 ps to spare by the
estimate of the layout.

``make gate-xreset`` runs ``dv/gate/tb_gate_xreset.sv`` against that
netlist with the ASAP7 cell models, every register starting unknown. Both
resets are held for 16 front-end cycles with all inputs idle and known. From
8 front-end cycles after release, for 2,000 core cycles, every control
output must be known at each falling edge of its clock: the AXI4-Lite ready
and valid outputs, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``,
``irq``, ``pps_out`` and the three gain words.

``make gate-test`` runs one top-level case against the same netlist,
through ``dv/gate/rb_top.sv``, which stands in for ``rb_top`` at the layout
build's sizes. The checker modules are not bound, because the netlist has no
unit modules, so the testbench's own comparison with the model's records
decides. The case is ``gate_two_lane``, written by ``dv/gate/gen_gate.py``
from the model. It runs two L1/E1 and two L5/E5 channels (RAM and LFSR
codes, BPSK and BOC codes, secondary codes), so that chunks of two channels
wait for the two lanes at once, with two required dumps a channel, over
245 us of simulated time, a third of ``top_two_lane``. The same case runs at
RTL as the test ``top_gate_two_lane``.

While the channels run, the testbench reads each channel's STATUS and
NEXT_CHUNK registers until three channels are seen held by lanes at one
time. A lane holds at most two jobs, so this shows that the second lane took
chunks, with no probe of the lanes, and a one-lane build fails the check.
The check is testbench code and runs in both ``make gate-test`` and
``top_gate_two_lane``. No decoder case runs on the netlist, because the
decoder's top-level cases drive the symbol link by a force on the top's
hierarchy, which the flat netlist does not have.

All three runs are of commit d568ba3, with wall times on 8 cores shared with
other jobs.

====================  ===================================  ======  ========
Target                Run                                  Result  Time
====================  ===================================  ======  ========
``make gate-synth``   layout build, 820,208 cells          met     93 s
``make gate-xreset``  2,000 core cycles after reset        passed  5 s
``make gate-test``    ``gate_two_lane``, 8 dump records,   passed  127 s
                      four channels held by lanes at
                      one time
====================  ===================================  ======  ========
