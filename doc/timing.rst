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
the unit of the cell libraries. The two clocks are asynchronous clock groups,
because all paths between them run through the asynchronous FIFOs, the
handshake crossings or a bit synchronizer. Port delays are fractions of the
period of the clock that launches or captures the port.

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
which synthesis holds back for what the layout adds (see the section on the
layout below). The layout of each unit is timed without it.

The reset pins and ``time_mark`` change with no relation to either clock.
Each reset passes through its reset synchronizer, and the measurement unit
takes the time mark through a two-stage bit synchronizer. Their delays therefore describe the driver only, and all paths from
these three ports are false paths. These are the only exceptions besides the
clock groups.

Measurement
-----------

``make synth`` synthesizes the full build (``rb_top`` with 8 lanes, 48 L1/E1
and 32 L5/E5 channels) against ``syn/rb_top.sdc`` and fails when the clock is
missed. The layout build (``rb_top_layout`` from ``rtl/rb_layout.f``, 2 lanes
and 4 + 4 channels) was synthesized against the same constraints. Each unit
was also synthesized alone with the same script (``tools/synth.sh``) from the
package, interface, wrapper and unit file lists, with default parameters (the
full-build sizes). The clock was placed on the unit's ``clk`` port and all
other ports got 733 ps of input or output delay.
``rb_intake`` had both clocks, as asynchronous groups, with 30% delays on the
ports of each domain.

The slack is the synthesis estimate of the laid-out design, which counts
wires, the clock tree and port buffers. Synthesis trades spare time
for area, so a unit that meets its clock shows only a few picoseconds of
slack. The shortest period shows the real margin. It comes from a second run
of the same script with ``SYNTH_TRADEOFF=0.2``, which frees the period. For
the full build such a run (before the last set-up changes) settled at
2,535 ps, above the clock, because at that trade-off area counts for more
than period. Its margin is therefore checked by ``make synth`` with
``SYNTH_SDC`` naming a copy of ``syn/rb_top.sdc`` that adds
``set_clock_uncertainty -setup`` of 100 or 150 ps on ``core_clk``. A met
clock in such a run means every core-clock path has at least that much to
spare by the estimate. Because synthesis also spends the spare time of that
run on area, its slack again lands within a few picoseconds of zero either
way.

Results
-------

==============  ==========  =========  ===================================  ===========  ===============
Unit            Cells       Registers  Macros                               Slack (ps)   Shortest period
==============  ==========  =========  ===================================  ===========  ===============
rb_intake       10,761      3,267      none                                 +618         815 ps
rb_ring         20,678      5,071      4 x 256x256                          +21          1,051 ps
rb_sched        80,660      15,918     3 x 256x256, 3 x 128x64              +18          1,075 ps
rb_code         146,255     24,863     19 x 256x256, 1 x 64x256             +11          1,351 ps
rb_lane         64,054      17,333     none                                 +3           1,932 ps
rb_comb         48,361      14,396     2 x 128x64                           +3           1,780 ps
rb_loop         12,975      3,122      2 x 64x256, 1 x 256x32               +11          1,426 ps
rb_host         15,276      3,552      2 x 256x256, 4 x 128x64              +34          966 ps
rb_top (full)   1,026,984   255,126    49 x 256x256, 27 x 128x64,           +1           2,535 ps
                                       6 x 64x256, 3 x 256x32
rb_top_layout   246,538     67,760     20 x 256x256, 6 x 64x256,            +14          not run
                                       8 x 128x64
==============  ==========  =========  ===================================  ===========  ===============

Every unit meets 2,444 ps alone, and so do the full build and the layout
build. The unit rows and the full-build row of this table come from earlier
runs (the full build then met the clock with 150 ps held back by 1 ps), and
the layout-build row from a run before the layout build gained the
acquisition engine. On the present RTL, ``make synth`` meets the core clock
on the full build with 150 ps held back and 12 ps to spare (see the end of
the layout section), ``make gate-synth`` meets it on the layout build with
150 ps held back and 10 ps to spare (818,352 cells, 192,630 registers), and
the synthesis estimate of each unit alone is given beside its routed slack
in the layout section.

Worst paths
-----------

The three worst paths of each unit alone follow, then those of the full
build. Where the same path runs to neighbouring bits it is listed once.

.. list-table::
   :header-rows: 1
   :widths: 12 8 30 30 30

   * - Unit
     - Slack (ps)
     - Start
     - End
     - Logic
   * - rb_intake
     - +618
     - ``core_rst_n``
     - ``e5_group.valid``
     - reset gating of the port valid
   * - rb_intake
     - +639
     - ``core_rst_n``
     - ``l1_group.valid``
     - reset gating of the port valid
   * - rb_intake
     - +821
     - ``u_e5_fifo.read_bin_q``
     - ``e5_group.group``
     - FIFO read pointer to the output data
   * - rb_ring
     - +21
     - ``u_writer.write_stream_q``
     - ``u_writer.words_q``
     - stream select of the 37-bit write counters and their increment
   * - rb_ring
     - +77
     - ``e5_group.group``
     - ``u_writer.write_word_q``
     - input port into the word assembly
   * - rb_ring
     - +303
     - ``rst_n``
     - ``lane_rd[5].req_ready``
     - reset gating of the port ready
   * - rb_sched
     - +18
     - ``u_ctl.check_chunk_q``
     - ``u_ctl.check_limit_q``
     - start-window limit add
   * - rb_sched
     - +23
     - ``ring_status.e5_mode``
     - ``refused_start_count``
     - input port through the start check into the counter
   * - rb_sched
     - +24
     - ``ring_status.e5_mode``
     - ``chunk_ready_q``
     - input port, stream select and the chunk-available compare
   * - rb_code
     - +11
     - ``g_port[6].u_port.u_data_lfsr.to_wrap_q``
     - ``g_port[6].u_port.u_data_lfsr.to_short_q``
     - eight-chip restart chain, then the short-cycle distance add
   * - rb_code
     - +15
     - ``g_port[1].u_port.u_pilot_ram.part_read_q``
     - ``g_port[1].u_port.u_pilot_ram.extract_bits_q``
     - part select, window offset add and the code window shifter
   * - rb_code
     - +77
     - ``rst_n``
     - ``chip[6].req_ready``
     - reset gating of the port ready
   * - rb_lane
     - +3
     - ``setup_slot``
     - ``u_setup.base_hi``
     - slot select into the set-up phase add
   * - rb_lane
     - +12
     - ``u_setup.step``
     - ``u_setup.result``
     - step decode into the set-up results
   * - rb_comb
     - +3
     - ``u_calc.u_pli_div.remainder_q``
     - ``u_calc.u_pli_div.remainder_q``
     - one divider step
   * - rb_comb
     - +3
     - ``u_calc.u_pli_div.remainder_q``
     - ``u_calc.u_pli_div.remainder_q``
     - the same step, other bits
   * - rb_comb
     - +3
     - ``u_calc.u_pli_div.remainder_q``
     - ``u_calc.u_pli_div.remainder_q``
     - the same step, other bits
   * - rb_loop
     - +11
     - ``step_q``
     - ``u_calc.cross_q``
     - step select and the aiding cross sum
   * - rb_loop
     - +12
     - ``u_calc.mul_b_q``
     - ``u_calc.product_q``
     - shared multiplier
   * - rb_loop
     - +35
     - ``step_q``
     - ``regs.req_ready``
     - take decision into the register port
   * - rb_host
     - +34
     - ``rst_n``
     - ``s_axil_wready``
     - reset gating of the port ready
   * - rb_host
     - +39
     - ``rst_n``
     - ``s_axil_awready``
     - reset gating of the port ready
   * - rb_host
     - +41
     - ``u_dma.g_ring[0].g_used.u_ring.length_head_q``
     - ``u_dma.g_ring[0].g_used.u_ring.read_ptr_q``
     - record length into the FIFO read pointer
   * - rb_top (full)
     - +1
     - ``u_acq.u_fft.g_stage[0].u_stage.data_q``
     - ``u_acq.u_fft.g_stage[0].u_stage.products_q``
     - twiddle multiply
   * - rb_top (full)
     - +7
     - ``u_core_rst.u_assert_sync.stage_q``
     - ``u_host.u_dma.g_ring[3].g_used.u_ring`` macro address
     - reset into the record FIFO address
   * - rb_top (full)
     - +18
     - ``u_core_rst.u_assert_sync.stage_q``
     - ``m_axi_bready``
     - reset gating of the port ready
   * - rb_top (full), 150 ps held back
     - +1
     - ``g_lane[2].u_lane.setup_job``
     - ``g_lane[2].u_lane.u_setup.result.rate3``
     - code rate times three
   * - rb_top (full), 150 ps held back
     - +24
     - ``g_lane[1].u_lane.finish_job``
     - ``g_lane[1].u_lane.dump.dump``
     - dump record assembly

The full-build figures are those of the last ``make synth`` run. In the full
build, synthesis builds an add as a ripple of full adders where its own
timing sees room, and the estimate of the layout then finds the path late.
This hit every add whose operand came through a select in the same stage.
Such adds were changed in the RTL, each run of ``make synth`` showing the
next one:

==========================================================  ===========  ==============================================
Path                                                        Slack (ps)   Change
==========================================================  ===========  ==============================================
``u_comb.u_calc.ctx_q`` to ``code_op_q``                    -291         E - L difference formed for every dump, and
                                                                         the operand select moved to the next stage
``u_core_rst.u_assert_sync.stage_q`` to ``m_axi_awvalid``   -95          AXI valid outputs driven from reset
                                                                         registers, with no gating by ``rst_n``
``dp_bank`` to ``u_dp.phi_group`` and ``u_dp.code_lo``      -101, -172   pass steps held in registers from group 0
``finish_setup`` to ``writeback.wb``                        -70          sums of an aligned job cleared at the copy
``setup_slot`` to ``u_setup.rate_hi``                       -50          rate sums split over two set-up steps
``setup_slot`` to ``u_setup.result``                        +2           set-up reads a registered copy of the job
``u_setup.step`` to ``u_setup.product``                     -1           multiplier operands registered, products
                                                                         accumulated a step later
``setup_job`` to ``u_setup.result.cycles_end``              -2           carrier cycle count formed in two 16-bit
                                                                         halves over two steps
``u_acq.u_regs.cfg_q`` to ``u_acq.u_spectrum.im_4_q``       under +30    rounding bias decoded a cycle ahead
``u_loop.aid_rate_q`` to ``u_loop.u_calc.aid_fall_q``       -6           one aiding step difference compared against
                                                                         both limits instead of two differences
==========================================================  ===========  ==============================================

The AXI4 and AXI4-Lite valid outputs are therefore low from the first cycle
after the first clock edge at which the synchronized core reset is low, one
cycle later than before. The ready outputs are still gated by it. The
cycle-count path of the lane set-up was found in a run with 100 ps of setup
uncertainty (see below).

Memories
--------

The full build holds 120 macros, 27 of them in the acquisition engine and 25 in the decoder. The
scheduler keeps the channel contexts in three 256x256 macros and the
loop-owned word (NCO rates, subcarrier-delay offset and loop mode) in a
128 x 192 RAM of its own, which is three 128x64 macros.

=================================================  ===================  ======
Instance                                           Macro                Count
=================================================  ===================  ======
``u_ring.g_macro[0..3].u_ram``                     fakeram7_256x256     4
``u_sched.u_ctx.g_ctx_ram[0..2].u_ram``            fakeram7_256x256     3
``u_sched.u_ctx.u_loop_ram``                       fakeram7_128x64      3
``u_code.g_bank[0..15].u_bank``                    fakeram7_256x256     16
``u_code.u_secondary``                             fakeram7_256x256     3
``u_code.u_slots``                                 fakeram7_64x256      1
``u_comb.u_calc.u_state``                          fakeram7_128x64      2
``u_loop.u_state``                                 fakeram7_64x256      2
``u_loop.u_regs.u_aid_rate``                       fakeram7_256x32      1
``u_sync.u_state``                                 fakeram7_128x64      5
``u_host.u_regs.u_shadow``                         fakeram7_256x256     2
``u_host.u_dma.g_ring[0..4].g_used.u_ring``        fakeram7_128x64      20
``u_dec.u_front.u_symbols``                        fakeram7_256x256     8
``u_dec.u_front.u_state``                          fakeram7_128x64      3
``u_dec.u_front.u_queue.u_slots``                  fakeram7_128x64      1
``u_dec.u_job.u_buffer``                           fakeram7_256x32      1
``u_dec.u_job.u_window.u_metrics``                 fakeram7_64x256      4
``u_dec.u_vit.u_survivors``                        fakeram7_256x32      4
``u_dec.u_code``                                    fakeram7_2048x39     2
``u_dec.u_ldpc`` messages, posteriors              fakeram7_2048x39     2
``u_dec.u_gf.u_posterior_ram``                     fakeram7_256x256     2
``u_dec.u_gf.u_message_ram``                       fakeram7_256x256     4
``u_acq.u_snap.u_samples``                         fakeram7_256x256     8
``u_acq.u_spectrum`` (signal, sum, power)          fakeram7_256x256     10
``u_acq.u_fft.g_stage[*].u_stage.u_delay``         fakeram7_256x256     3
``u_acq.u_fft.g_stage[*].u_stage.u_delay``         fakeram7_64x256      3
``u_acq.u_fft.g_stage[*].u_stage.u_delay``         fakeram7_128x64      1
``u_acq.u_code.u_chips``                           fakeram7_256x32      2
=================================================  ===================  ======

Remaining margins
-----------------

On the present RTL, with the GF(64) engine of the decoder, the full build
meets the core clock with 150 ps of setup uncertainty held back and 12 ps
to spare (``make synth``, 1,299,456 cells, 327,128 of them registers), so
every core-clock path has at least 150 ps to spare by the estimate. The
latest path then runs in the synchronization unit's histogram step. The
first run with the GF(64) engine missed by 26 ps, from the C/N0 settings of
the combiner's context through the choice of the block sum into the cross
product of its square (a 16 x 16 multiply), and by up to 5 ps in the
measurement unit's epoch register, a lane's first stage and the first
stage of the acquisition transform, paths the engine does not touch. The
combiner now squares both candidate sums and chooses between the products,
which keeps the block decision off the multipliers. The run before the
GF(64) engine met the clock with 5 ps to spare, and the run before the
change of the loop's aiding step missed by 6 ps at the histogram step. A run
before the decoder met the clock with 0 ps to spare, with its latest path
through the epoch register of the measurement unit. The run
before the present search engine missed by 0 ps, within the estimate's
spread, at the engine's result lookup, which then ran as a chain over every
channel and is now a mux tree. An earlier run, in which the full build met the clock by 1 ps with 150 ps held
back, had its latest path in a single 32-bit add of the lane set-up (three
times the code rate). Hold was not timed in these runs, because synthesis
does not time it. The layouts of the units time it at the fast corner.

Layout against the estimate
---------------------------

Each unit of the layout build was synthesized alone against
``syn/layout.sdc`` and then placed and routed by ``make layout-UNIT`` (see
the layout document). The table compares the synthesis estimate of the
worst core-clock slack (from the unit's synthesis log) with the setup slack
at the slow corner after routing, timed on extracted wires, and gives the
setup skew of the routed clock tree. The column "Layout adds" is the
estimate less the routed slack, so a negative figure means that the routed
unit has more slack than synthesis foresaw. All figures are of the present
RTL.

=========  =============  ===============  ================  ===============
Unit       Estimate (ps)  Routed, WC (ps)  Layout adds (ps)  Setup skew (ps)
=========  =============  ===============  ================  ===============
rb_intake  +297           +858.7           -562              21
rb_ring    +222           +663.4           -441              18
rb_sched   +26            +228.1           -202              194
rb_lane    +6             +299.9           -294              24
rb_code    +26            +566.7           -541              47
rb_comb    +1             +235.4           -234              32
rb_loop    +9             +342.2           -333              105
rb_sync    +1             +188.3           -187              80
rb_acq     +125           +160.2           -35               315
rb_meas    -18            +105.3           -123              21
rb_host    +12            +602.5           -590              172
=========  =============  ===============  ================  ===============

In every unit the routed slack is larger than the estimate, by 35 ps
(``rb_acq``) to 590 ps (``rb_host``), so at unit size the layout adds no
delay beyond what synthesis foresees. The estimate already counts wires,
the clock tree and port buffers, and repair after placement and routing
recovers more than they cost. The 150 ps of setup uncertainty that
``syn/rb_top.sdc`` holds back therefore covers what the layout adds at unit
size, and none of it is used there.

The units do not measure two things that a die of the whole block adds. The
wires between units are budgeted here as 30% of the period at each port,
not routed, and the clock tree of the whole die will be longer than any
unit's. The routed trees show setup skews of 172 to 315 ps where a tree
reaches many macros (``rb_host``, ``rb_sched``, ``rb_acq``) and about
100 ps or less elsewhere. ``rb_acq``, with the largest skew, gains only
35 ps over its estimate. The 150 ps stays held back for these, and
``make synth`` must meet the clock with it.

``make synth`` was run on the full build with the 150 ps held back (the
figures of the results table above come from earlier runs). Synthesis
reports 1,070,956 cells, 266,091 of them registers, and an area of 309,567
square microns, and meets the core clock with 0 ps to spare by its
estimate of the layout. The late path now runs through the measurement
unit's epoch register (``u_meas.u_epoch.instant_q`` to
``u_meas.u_epoch.rel_lo_q``), and the next ones through a twiddle product
of the acquisition transform and the lane set-up's 32-bit add. The run before the synchronization rework, with 1,057,631 cells,
met the clock with 37 ps to spare through a twiddle product of the
acquisition transform (``u_acq.u_fft.g_stage[10].u_stage``). An earlier
run on the RTL before the present loop unit missed by 2 ps at the loop's
aiding cross sum (``u_loop.step_q`` to ``u_loop.u_calc.cross_q``), which the
present loop RTL no longer shows.
