Synthesis and timing
====================

The block is synthesized at the ASAP7 slow corner with RVT cells. Arrays over
4,096 bits are fakeram macros, which synthesis keeps as black boxes timed by
their own Liberty models. The core clock runs at 409.2 MHz (2,444 ps) and the
front-end clock at 81.84 MHz (12,219 ps). A pipeline stage holds at most one
32-bit add or one 16 x 16 multiply, and a path that misses the clock is fixed
in the RTL, never by relaxing the clock.

Constraints
-----------

``syn/rb_top.sdc`` constrains the whole block. Its times are in picoseconds,
the unit of the cell libraries. Port delays are fractions of the period of
the clock that launches or captures the port.

================================================  ==========  ================  ================
Ports                                             Clock       Maximum delay     Minimum delay
================================================  ==========  ================  ================
AXI4-Lite and AXI4 inputs                         core_clk    733 ps (30%)      122 ps (5%)
AXI4-Lite and AXI4 outputs, ``irq``               core_clk    733 ps (30%)      -49 ps (-2%)
``l1_*``, ``e5_*`` sample inputs                  fe_clk      3,666 ps (30%)    611 ps (5%)
``agc_l1_gain``, ``agc_e5a_gain``,                fe_clk      3,666 ps (30%)    -244 ps (-2%)
``agc_e5b_gain``, ``pps_out``
``core_rst_n``                                    core_clk    733 ps            122 ps
``fe_rst_n``, ``time_mark``                       fe_clk      3,666 ps          611 ps
================================================  ==========  ================  ================

``syn/rb_top.sdc`` also sets a setup uncertainty of 150 ps on ``core_clk``,
which synthesis holds back for what the layout adds: the clock skew of a
routed tree and the wires between units over a die of the whole block.

Crossings
~~~~~~~~~

The two clocks come from unrelated sources, so no phase relation between
them is timed. Instead every path from a register of one clock to a
register of the other is held to a maximum delay of one core period
(2,444 ps) and a minimum delay of 0 ps, in both directions, measured from
the launching register's clock pin without the latency of either clock
(``set_max_delay -ignore_clock_latency`` and ``set_min_delay``). The bound
limits the skew between a word and the pointer or toggle that announces it,
which the crossings rely on:

* ``rb_afifo`` reads ``storage_q[read_bin_q]`` on the read clock as soon as
  the synchronized Gray write pointer shows the entry, so the storage must
  reach the reader at most about two read periods after the pointer does.
* ``rb_hs_cross`` takes its hold register into ``d_data_q`` when the
  synchronized toggle arrives, so the hold register must reach the
  destination at most about one destination period after the toggle does.
  It carries the intake's configuration and status words and the
  measurement unit's time, mark and PPS words.
* ``rb_flush_lead`` clears the pointers or the toggle one cycle of the
  leading clock before it drops its request. Where the core leads, the
  follower must see the clear within 2,444 ps of the release, or it takes a
  word held from before a core reset as new.

One core period is the tightest of these, so it bounds every crossing, also
those into bit synchronizers, where any bound would do. The sample FIFOs'
storage leaves ``rb_intake`` as the group data without a register and is
taken by the ring writer in ``rb_ring``, so that crossing path spans two
units and is timed whole only in the assembled layout build (layout
document).

Exceptions
~~~~~~~~~~

The reset pins and ``time_mark`` change with no relation to either clock.
Each reset passes through its reset synchronizer, and the measurement unit
takes the time mark through a two-stage bit synchronizer. Their port delays
therefore describe the driver only, and all paths from these three ports are
false paths. A synchronized reset of one domain also clears the reset
synchronizer that each crossing keeps in the other domain for its flush.
That synchronizer retimes both edges, and in the block these paths are held
to the crossing bound. The crossing bounds and these false paths are the
only exceptions.

Unit constraints
~~~~~~~~~~~~~~~~

The layout of each unit uses ``syn/layout.sdc`` (layout document), which
gives every unit port a maximum delay of 30% of the period of its clock. That
budget is the outside share of a path for one unit alone. A path from one
unit into another may use up to 70% of the period in each, so the unit
layouts alone do not show that such a path meets the clock. The assembled
timing of the layout build (layout document) times these paths whole, and
its setup uncertainty of 150 ps stands for the wires between units, which
are not laid out.

A unit's reset input reaches the other clock's logic only at such a reset
synchronizer, so ``syn/layout.sdc`` makes the paths from ``fe_rst_n`` into
``core_clk`` and from the core reset input into ``fe_clk`` false paths. Without
this the front-end reset, budgeted at 30% of the front-end period, could not
meet the one-period crossing bound inside ``rb_intake`` and ``rb_meas``.

Measurement
-----------

``make synth`` synthesizes the full build (``rb_top`` with 8 lanes, 48 L1/E1
and 32 L5/E5 channels) against ``syn/rb_top.sdc`` and fails when the clock is
missed by the estimate. The slack is the synthesis estimate of the laid-out
design, which counts wires, the clock tree and port buffers. Synthesis trades
spare time for area, so a design that meets its clock shows only a few
picoseconds of slack, and a met clock with the 150 ps held back means that
every core-clock path has at least that much to spare by the estimate. Hold
is not timed by synthesis. The unit layouts and the assembled layout build
time it at the fast corner.

Results
-------

On commit d568ba3, ``make synth`` took 152 s on 8 cores and met the core
clock with 150 ps held back and 14 ps to spare.

=============  ==========  =========  ==============  =====================  ===========
Build          Cells       Registers  Area (um2)      Macros                 Slack (ps)
=============  ==========  =========  ==============  =====================  ===========
rb_top (full)  1,280,666   327,546    403,281         126 (see below)        +14
=============  ==========  =========  ==============  =====================  ===========

The layout build's netlist (``make gate-synth``) is described in the layout
document.

Worst paths
-----------

The three worst core-clock paths of the same run:

.. list-table::
   :header-rows: 1
   :widths: 8 30 30 30

   * - Slack (ps)
     - Start
     - End
     - Logic
   * - +14.0
     - ``u_comb.u_calc.ctx_q``
     - ``u_comb.u_calc.u_ratio.code_den_q``
     - the combiner's code discriminator denominator
   * - +14.1
     - ``g_lane[3].u_lane.finish_job``
     - ``g_lane[3].u_lane.dump.dump``
     - the lane's dump record assembly
   * - +15.0
     - ``g_lane[1].u_lane.finish_job``
     - ``g_lane[1].u_lane.writeback.wb``
     - the lane's writeback assembly

Synthesis builds an add as a ripple of full adders where its own timing sees
room, and the estimate of the layout can then find that add late. A 32-bit
add of two registers therefore sits near the limit, and the adds of the
measurement latch's fine delay and of the acquisition engine's power sum
are each split into two halves with the carry taken a cycle later.

Memories
--------

The full build holds 126 macros, 27 of them in the acquisition engine and
31 in the decoder, as synthesis placed them in the same run.

=======================================================  ===================  ======
Instance                                                 Macro                Count
=======================================================  ===================  ======
``u_ring`` sample rings                                  fakeram7_256x256     4
``u_sched.u_ctx`` context words                          fakeram7_256x256     3
``u_sched.u_ctx.u_loop_ram``                             fakeram7_128x64      3
``u_code.g_bank[0..15].u_bank``                          fakeram7_256x256     16
``u_code.u_secondary``                                   fakeram7_256x256     3
``u_code.u_slots``                                       fakeram7_64x256      1
``u_comb.u_calc.u_state``                                fakeram7_128x64      5
``u_loop.u_state``                                       fakeram7_64x256      2
``u_loop.u_regs.u_aid_rate``                             fakeram7_256x32      1
``u_sync.u_state``                                       fakeram7_128x64      5
``u_sync.u_search.u_windows``                            fakeram7_256x256     1
``u_sync.u_search.u_slots``, ``u_results``               fakeram7_128x64      2
``u_host.u_regs.u_shadow``                               fakeram7_256x256     2
``u_host.u_dma.g_ring[0..4].g_used.u_ring``              fakeram7_128x64      20
``u_dec.u_front.u_symbols``                              fakeram7_256x256     8
``u_dec.u_front.u_state``                                fakeram7_128x64      3
``u_dec.u_front.u_queue.u_slots``                        fakeram7_128x64      1
``u_dec.u_job.u_buffer``                                 fakeram7_256x32      1
``u_dec.u_job.u_window.u_metrics``                       fakeram7_64x256      4
``u_dec.u_vit.u_survivors``                              fakeram7_256x32      4
``u_dec.u_code.u_code_ram``                              fakeram7_2048x39     2
``u_dec.u_ldpc`` messages, posteriors                    fakeram7_2048x39     2
``u_dec.u_gf.u_posterior_ram``                           fakeram7_256x256     2
``u_dec.u_gf.u_message_ram``                             fakeram7_256x256     4
``u_acq.u_snap.u_samples``                               fakeram7_256x256     8
``u_acq.u_spectrum`` (signal, sum, power)                fakeram7_256x256     10
``u_acq.u_fft.g_stage[*].u_stage.u_delay``               fakeram7_256x256     3
``u_acq.u_fft.g_stage[*].u_stage.u_delay``               fakeram7_64x256      3
``u_acq.u_fft.g_stage[*].u_stage.u_delay``               fakeram7_128x64      1
``u_acq.u_code.u_chips``                                 fakeram7_256x32      2
=======================================================  ===================  ======

Layout against the estimate
---------------------------

Each unit of the layout build is synthesized alone against
``syn/layout.sdc`` before its layout (layout document). The table gives the
synthesis estimate of each unit's worst slack and the setup skew of its
routed clock tree at the slow corner, from the same ``make pnr`` run on
commit d568ba3. The routed slack of every unit, given in the layout
document, is larger than its estimate.

=========  =============  ===============
Unit       Estimate (ps)  Setup skew (ps)
=========  =============  ===============
rb_intake  -56            20
rb_ring    +222           18
rb_sched   +26            194
rb_lane    +23            21
rb_code    +26            47
rb_comb    +63            25
rb_loop    +5             91
rb_sync    +8             22
rb_acq     +83            352
rb_meas    -50            20
rb_host    +30            40
rb_dec     +64            44
=========  =============  ===============

The estimates of ``rb_intake`` and ``rb_meas`` miss on paths from the
``fe_rst_n`` input into the first stage of a synchronizer whose data input
comes from the other clock. Synthesis holds these front-end paths to the
crossing bound that the synchronizer's data input carries. The routed timing
holds them to the front-end clock, and both units meet it after layout.

The routed trees show setup skews of 194 ps (``rb_sched``) and 352 ps
(``rb_acq``), whose trees reach many macros, and about 90 ps or less
elsewhere. The units do not measure the wires between units or the
clock tree of a whole die, which the 150 ps held back stands for.
