Design review
=============

The architecture was reviewed against the requirements before design work
began, by reviewers who had no part in it. They worked concrete cases through
it and reported only faults they could show. A second review of the
architecture added cases R1 to R6. Every finding below is fixed in the
architecture and the specification as stated. The last column names the tests,
proofs and runs that cover it, and the cover points that show its case was
reached where one applies.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR1
     - Lanes free up in consecutive cycles. The comparison tree works on
       flags several cycles old, so a channel dispatched at t wins again at
       t+1, and two lanes correlate the same chunk.
     - serious
     - The dispatch stage rechecks the winner against the live flags and
       the channels dispatched while the tree computed, and drops a stale
       pick.
     - ``sched_burst_full`` and ``sched_burst_small`` (lanes freeing in
       consecutive cycles) with the ownership assertions of
       ``rb_sched_chk``, and the bounded ownership proof ``sched:bmc`` (two
       lanes and four channels, 28 cycles), which at that size cannot reach
       the stale pick itself. The stale pick is reached by ``sched:free``
       (the tree's outputs cut, so any channel can be picked at any time,
       28 cycles), whose cover task ``sched:free_cover`` shows a pick of a
       held channel meeting a ready lane. The selection tree is proved
       stage by stage at 16 channels (``pick:prove``, unbounded), and the
       top three levels of the 80-channel tree, which hold every node that
       mixes channels and padding, at full size (``pick:top``, unbounded)
   * - DR2
     - A channel is stopped and restarted with a new satellite while its
       dump is queued. The old dump's update writes the old rates into the
       new run, and the new run starts from the old integrators.
     - serious
     - A two-bit generation per channel on jobs, dumps and updates; stale
       updates are dropped. A start waits until no update is pending and
       initializes the loop-owned fields and the combiner's and loop's
       state through the loop.
     - ``combloop_restart`` (state cleared at start initialization),
       ``top_restart`` and ``top_restart_busy`` (stop and start while the
       channel's chunk is in a lane and its records are held back);
       cover points ``c_restart_in_flight`` and ``c_stop_in_flight``
   * - DR3
     - A measurement epoch whose channel starts far ahead, is stopped in
       the window, or loses its stream to a front-end reset never
       completes, and later epochs queue behind it.
     - serious
     - The reporting set is fixed when the epoch is taken; ended members
       report absent, outsiders are ignored, and a programmable bound
       writes the record with missing members flagged.
     - ``meas_epoch_mix`` (a member with its run ending, a later chunk,
       an outsider whose start chunk is ahead, and the bound) and
       ``meas_reset`` (a front-end reset and a core reset while an epoch
       is open) at unit level. At the top level ``top_meas_dr3`` has an
       outsider whose start chunk is ahead, a member stopped in the window
       reported absent and a member missing at a short bound, and
       ``top_meas_fe_reset`` resets the front end while an epoch waits for
       its two members, which end absent, before the channels are started
       again and measured from the new origin
   * - DR4
     - After an outage the aiding monitor never closes the loop again, and
       switching aiding on for a locked channel doubles its Doppler.
     - serious
     - The rate is the aiding value plus the filter residual, the
       integrator shifts when aiding switches, and the monitor opens and
       closes the PLL, FLL and coast states in a fixed order.
     - ``loop_trials_outage`` (aided and unaided outages, aiding switched
       on while locked, an aiding jump, a coast past its limit, at dump
       level on the loop unit), ``loop_aiding`` and ``loop_random`` (an
       aiding write in the same cycle as the take of a set of the channel);
       from samples at the top level, ``top_track_outage`` and
       ``top_track_outage_aided`` (a monitored channel through a 36-dump
       outage, coasting on the aiding rate or on its last rate, the coast
       limit, recovery through the FLL, aiding switched on while locked)
       and ``top_track_aid_collide`` (AID_RATE and AID_CTL writes requested
       in the cycle in which the loop takes the channel's set); with the
       combiner and loop together at dump level, ``dumplevel_outage``
       (monitored AltBOC channels, 12 a group, through one-second outages
       with and without valid aiding, a coast past a 400-dump limit and its
       recovery, aiding switched on and off while locked); cover points
       ``c_lock_lost_to_coast``, ``c_coast_held``, ``c_coast_timeout``,
       ``c_coast_to_fll``, ``c_aiding_on``, ``c_aiding_off``,
       ``c_aid_rate_meets_update`` and ``c_aid_ctl_meets_update``. A coast
       starts from the averaged frequency integrator, so the noise dumps
       before code lock falls do not set the held rates
   * - DR5
     - A reset of one domain in mid-transfer leaves AXI beats or FIFO
       pointers behind, which shift every later transfer.
     - serious
     - ``core_rst_n`` resets both AXI interfaces. Either reset flushes both
       ends of every sample FIFO and crossing, and their ports stay closed
       until both sides are out of reset.
     - ``lib_afifo_reset_in_flush``, ``lib_hs_cross_reset_in_flush``,
       ``ring_resets``, ``code_reset_mid_traffic``, ``lane_reset_mid_pass``,
       ``combloop_reset``, ``host_reset``, ``top_core_reset`` and
       ``top_fe_reset``, and ``top_core_reset_held`` and
       ``top_fe_reset_held`` (a core reset meeting a stalled DMA burst and a
       held AXI4-Lite response, a front-end reset with a burst held across
       it, each with an access in the first cycle after it), and
       ``top_reset_core_dma`` (two core resets while the memory holds a W
       beat, on the first beat of a burst and after the burst has begun,
       each followed by a new run that starts at the ring's base and is
       compared with the model). Cover points ``c_core_reset_in_traffic``,
       ``c_core_reset_in_dma``, ``c_fe_reset_in_traffic``,
       ``c_host_access_after_core_reset``, ``c_host_access_core_released``,
       ``c_samples_after_fe_reset`` and ``c_samples_fe_released``.
       ``c_core_reset_in_dma`` is not hit, because it samples the DMA valids
       at the first edge with the pin low, where the host interface's reset
       rule requires them to be low
   * - DR6
     - One lobe-combination rule gives the wrong sign for either sine-phased
       BOC or AltBOC, and sideband paths add their own phase.
     - serious
     - A per-channel lobe phase constant and a per-band inter-path
       calibration enter the subcarrier angle; the side-peak check measures
       from that lock point.
     - ``top_track_boc`` (sine-phased BOC, lobe phase half a cycle),
       ``top_track_altboc`` and ``top_track_sideband`` (AltBOC on the full
       band, and on two sideband paths 0.2 cycle apart with ``SB_CAL``)
       track from samples through the mode switch, every record checked
       bit for bit; the model's ``test_comb_split`` shows sine-phased lobes
       cancelling without the lobe phase; ``top_track_side_step`` has the
       subcarrier loop lock half a period away and the side-peak check
       step it back to the main peak; at dump level
       ``dumplevel_lobes_boc11`` (sine-phased BOC(1,1)) and
       ``dumplevel_lobes_sideband_receding`` (sideband AltBOC with a
       0.3-cycle path phase and ``SB_CAL``) pull in 24 trials each from
       half a chip, and so does ``dumplevel_lobes_sideband`` (the same with
       Doppler up to +3 kHz). Cover points ``c_settle_subcarrier`` and
       ``c_side_peak_step``
   * - DR7
     - A code period that is not a power of two goes straight through the
       8,192-point FFT, so the correlation wraps at the wrong period.
     - serious
     - Every code is searched window by window against zero-padded code
       segments covering the whole period (folding as amended by R1).
     - model self-tests in ``test_acq`` (C/A-length lags near zero, half
       and one period, 10,230-chip lags on window edges on the full band
       and the sideband, and the windowed search against a direct
       correlation); ``acq_search_ca_period_end`` and
       ``acq_search_e5_window``;
       ``top_acq_ca_edges``, ``top_acq_e5`` and ``top_acq_sideband_lfsr``
   * - DR8
     - The sideband deadline was taken from the full ring, 150% of a
       sideband half ring, so an overwritten chunk would count as on time.
     - serious
     - Each stream's deadline comes from its own ring depth.
     - ``sched_random_full_sideband`` and ``sched_late_full`` check the
       per-stream deadline. ``top_full_load`` measures the least slack of
       every stream at full load on the full band, and
       ``top_full_load_sideband`` does the same with the E5 channels on the
       two sideband paths, whose rings are half the size
   * - DR9
     - The full-load run and the loop trials do not fit the test time.
     - serious
     - Those runs use a compiled build, loop trials are interleaved over
       the channel slots, and every test has a wall-time budget.
     - ``top_full_load`` runs the 10 ms full-load case (4.1 million core
       cycles) in the simulator's compiled build within its 1,200 s limit
       (376 s in the clean-clone CI run), so it stays in
       ``make test``. The dump-level runs use a Verilator build
       of the combiner and loop (about a minute to build, shared by the
       runs) with one trial on each channel slot, each under a run budget:
       jitter 36 s, pull-in 40 s, outages 88 s, BPSK check 20 s, lobe runs
       10 to 13 s, measured two at a time on a loaded machine
   * - DR10
     - The code NCO follows the envelope, so measurements carry envelope
       jitter, about four times theory.
     - serious
     - The fine delay is the code delay plus the subcarrier-delay offset,
       and the measurement latch reports it.
     - ``loop_split`` and ``loop_trials_sidepeak`` check the subcarrier
       offset that the loop writes; ``meas_epoch_mix``,
       ``meas_epoch_sideband`` and ``meas_epoch_random`` check the fine
       delay of split-lobe members in the measurement records against the
       reference; ``top_track_altboc``, ``top_track_sideband`` and
       ``top_track_boc`` check the offset in every dump record bit for bit,
       and their generator checks that the code phase plus the offset ends
       within 0.05 chip of the signal. ``top_meas_track`` measures an AltBOC
       channel tracking in subcarrier mode, and its channel record, fine
       delay and nonzero offset included, is compared with the model.
       ``dumplevel_altboc_jitter`` measures the jitter target on the fine
       delay
   * - DR11
     - A two-pass job dispatched just before its deadline reads its last
       word up to 544 cycles later.
     - minor
     - Dispatch against the deadline less 544 cycles, and refuse starts
       within one chunk period of that point.
     - ``sched_window_small``, ``sched_window_small_sideband`` and
       ``top_start_window``. The 544-cycle job is not proved formally: the
       bound counted from ``lane:bmc`` and ``lane:step`` is 656 cycles
       (known issues). The lane job checker holds every queued job to it in
       the top-level tests, and ``top_full_load_job_bound`` holds every job
       to it, also one taken by an idle lane
   * - DR12
     - The context does not fit two macros, and owners sharing a word need
       read-modify-write.
     - minor
     - Three 256x256 macros laid out by owner, loop fields in their own
       RAM.
     - synthesis of ``rb_sched`` at full size: three fakeram7_256x256
       context macros and the loop-owned RAM in three fakeram7_128x64
   * - DR13
     - A deferred commit races the next dispatch, and a shadow rewrite
       during the wait tears it.
     - minor
     - Commit-pending blocks eligibility, the shadow is captured at the
       commit, and shadow writes are refused while a commit is pending.
     - ``sched_commit_inflight_full``, ``sched_commit_inflight_small``,
       ``host_shadow``, ``top_shadow_pending`` and ``top_commit_inflight_1``
       to ``_3``, and ``sched:commit`` of ``make formal`` (a pending
       commit's channel is never dispatched, and the commit is written
       within 28 cycles of the channel leaving the lanes, at two lanes over
       120 cycles); cover point ``c_commit_in_flight``
   * - DR14
     - With three bursts outstanding, the first answered SLVERR and the
       others OKAY, two bursts' records are neither delivered nor counted.
     - minor
     - The write index advances only over OKAY responses in order; the
       failed and later bursts count as dropped, and re-arming resumes at
       the failed burst.
     - ``host_dma_error``, ``host_dma_error_held`` and ``top_dma_error``,
       ``host_dma_decerr``, and the DMA proof of ``make formal``
       (``dma:bmc``: ring accounting, whole records and the order of a
       tagged channel's records over 27 cycles); cover points
       ``c_dma_slverr`` and ``c_dma_decerr``
   * - DR15
     - Full-load codes do not all fit the code RAM, so a test would share
       codes and miss a lane reading another channel's code.
     - minor
     - E5 codes from LFSRs with team-chosen taps and seeds, L1 codes from
       RAM, a distinct code for every stream.
     - ``top_full_load``. The block has 64 code slots, fewer than the 80
       channels, so 32 RAM codes serve the L1 channels and 32 LFSR codes
       the E5 lobes, and channels that share a code sit at least 16 chips
       apart. Two channels are compared with the model bit for bit, and
       every other record must hold a prompt above a quarter of the
       model's, which a lane reading another channel's code or phase
       cannot reach

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A pilot with a secondary code whose epoch starts half a period into
       the snapshot. Folding two periods and extending the folded period
       periodically adds halves of opposite sign at the true lag, so every
       hypothesis gives zero.
     - serious
     - The folded sequence is formed from real samples up to the window's
       last lag plus one period, never extended periodically, and the
       snapshot holds one extra code period.
     - model self-test ``test_secondary_epoch_half_a_period_in``,
       ``acq_search_secondary`` and ``top_acq_secondary``
   * - R2
     - Bit synchronization finds the bit edge at epoch 7 of 20, but nothing
       can move a running channel's epoch counter, so every 20-epoch
       integration straddles a bit edge.
     - serious
     - The loop-owned word carries a toggle with epoch and secondary-index
       deltas, which the lane applies at the start of the next chunk.
     - ``lane_sync_toggle`` applies the deltas; ``top_track_sync`` has the
       synchronization unit find a running channel's bit edge and move its
       epoch count after a commit of four-epoch integrations, and
       ``top_track_secondary`` move a pilot's secondary index onto its code,
       every record checked bit for bit; ``top_track_secondary_altboc``,
       ``top_track_secondary_sideband``, ``top_track_secondary_data``,
       ``top_track_secondary_costas`` and ``top_track_secondary_bits``
       move every code of E5, data-only and Costas-tracked channels
   * - R3
     - An AltBOC channel starts half a chip off. The coherent split prompt
       is then zero, so a C/N0 formed from it shows no signal, the monitor
       coasts and the channel never pulls in.
     - serious
     - In code-only mode the FLL products, C/N0 and lock indicators are
       formed per lobe and summed, never from the coherent split prompt.
     - ``top_track_side_peak``: one AltBOC channel started half a chip off
       and one on the side peak two thirds of a chip off; the code-only
       C/N0 shows the signal from the third dump on, and both pull in to
       the main peak; cover points ``c_code_only_held`` and
       ``c_side_peak_start_settled``
   * - R4
     - A sideband IF rate rounded to 32 bits drifts between the lobes and
       reads as a false range rate, and an offset phase started with the
       channel depends on the start chunk.
     - serious
     - A 48-bit IF offset rate per stream, with the offset phase derived
       from the chunk number, so it depends on receiver time only.
     - ``lane_sideband_if_offset``, and ``top_track_sideband`` at the top
       level (an AltBOC channel on two sideband paths with IF offset rates
       of their own, every record checked bit for bit)
   * - R5
     - After a reset of one domain the front end and the core registers
       hold different settings, and the intake runs in another E5 mode
       than the ring.
     - serious
     - After either reset the core resends all front-end configuration
       from its registers and opens the sample path only when the front
       end has acknowledged it.
     - ``ring_resets``, ``top_fe_reset``, ``intake_resets`` and
       ``top_intake_fe_reset`` (the blanker keeps working after a
       front-end reset with no host write). After a core reset
       ``top_core_reset`` and ``top_reset_core_dma`` wait for the front end
       to be configured again, and ``top_core_reset_held`` writes the E5
       mode in the first access after the reset and waits until the front
       end runs in it. Cover points ``c_samples_after_fe_reset`` and
       ``c_samples_fe_released``
   * - R6
     - In sideband mode two RF paths share one DC estimate, notch state,
       histogram and gain word, so one path clips or the other drops to
       about one bit.
     - serious
     - Separate conditioning state per sideband path, selected by the
       sideband flag, and a gain word output for each RF path.
     - ``intake_sideband`` and ``top_intake_sideband`` (unequal DC and
       levels on the two paths, each with its own DC estimate and gain
       word)

Review of the synchronization rework
------------------------------------

The rework of the synchronization unit (settings per channel, symbol timing
from the secondary phase, a stream per lobe, the windowed search and the
symbol link) was reviewed in the same way before its design work began.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR19
     - Galileo E1 lengthened to five-epoch integrations sums five E1-B
       symbols in each dump. GPS L5 with ``int_len`` = ``N`` = 10 keeps the
       grid of its start, because a secondary lock moved only the index,
       so for nine channels in ten every dump spans two I5 symbols.
     - serious
     - The secondary lock also moves the epoch count onto data indices
       that are multiples of ``N``, and with symbol timing on a commit is
       refused whose ``int_len`` does not divide ``N`` (both streams' ``N``
       for a channel with two).
     - ``top_sync_mixed_sky_l1`` (L5-like channels with ten-epoch
       integrations committed after the lock at every grid offset, each
       moved onto the symbol grid, every record checked bit for bit),
       ``top_sync_commit_refused`` (``CFG_ERR_SYNC`` for ``N0``, ``N1`` and
       the invalid mode, the channel running on), ``host_commit_checks``,
       and the unit tests ``sync_secondary_symbols`` and
       ``sync_secondary_streams``
   * - DR22
     - A queued window search of the old run finishes after a restart and
       is counted forward onto the new run.
     - minor
     - Requests and results carry the generation, and a start drops the
       channel's request, its result and a search under way.
     - ``sync_restart_search`` (queued and running searches and a written
       result at the start, with the generation wrapped),
       ``sync_search_directed`` (drops at every stage of the engine), and
       ``top_sync_restart_search`` at the top level

Review of the decoder
---------------------

The decoder (the symbol link, rb_dec and the fifth ring) was reviewed in the
same way before its design work began.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR16
     - A GPS L1C channel's data code has no secondary code, so the data
       index on the link is constant and every symbol or none looks like a
       frame start. The subframe 1 decisions and both LDPC codewords fail
       on every frame, and on GPS L5 the data index cannot give Q5's
       20-chip phase.
     - serious
     - The link and every job carry code 0's secondary index, and frames
       and symbol pairs align on it (``ALIGN_SECONDARY`` with
       ``sec_start``).
     - ``dec_l1c`` and ``dec_b1c`` (L1C-like and B1C-like frames aligned
       on an 1,800-chip code 0's index, the decisions and both LDPC
       codewords checked bit for bit against the model), ``dec_continuous`` (CNAV-like streams whose pair
       phase comes from ``sec_start``), ``dec_front_none`` and the model's
       stream tests
   * - DR17
     - After the Q5 lock the first I5 symbol that reaches the decoder is
       the second output of a bit half of the time, and with path metrics
       carried between windows every record of the run is wrong. SBAS has
       no secondary code at all.
     - serious
     - Continuous formats take the pair phase from code 0's index where
       the signal fixes it, and otherwise slip one symbol after a
       programmable number of windows whose path cost exceeds a threshold.
       The record reports the phase.
     - ``dec_continuous`` (CNAV-like streams started on either symbol
       of a pair with the phase from the index, and a data-only stream
       started on the second symbol that slips), ``dec_job_random`` (slips
       and saved metrics over many windows) and ``dec_vit_window``; cover
       points ``c_dec_slip`` and ``c_dec_continuous_window``
   * - DR18
     - An L1C frame needs at least 1,032 bits of header, time, decisions
       and information bits, more than an 8-beat record.
     - serious
     - A frame is written as one record per section or codeword, each
       with the stream's frame number and its part index, the last part
       flagged.
     - ``dec_l1c`` and ``dec_low_snr`` (every part record of an
       L1C-like frame compared whole, frame number and part index in order),
       ``dec_job_l1c``, and the record-order assertions of ``rb_dec_chk``
   * - DR20
     - An L1C channel 1,700 symbols into a frame is stopped and restarted
       twice. The generation wraps to its old value before the decoder
       sees a symbol of the new run, so the new run's first symbols
       complete the old frame. A format commit changes no generation.
     - serious
     - A flush item on the link at every start initialization and every
       settings change, and a flush at every commit of the stream's
       decoder registers, drop the alignment, the partial frame and the
       jobs not yet copied.
     - ``dec_restart`` (four flush items in mid-frame, which wrap
       the generation, and a format commit in mid-frame, every record
       checked), ``dec_front_hold`` (copies abandoned by a flush) and
       ``dec_unit_core_reset``; cover point ``c_dec_flush_in_copy``
   * - DR21
     - A sync-pattern frame is confirmed only when the next frame's
       pattern arrives, so a region sized for one frame loses symbols.
     - minor
     - The region holds the next frame's pattern as well, and a commit is
       refused whose region is smaller than the frame and 192 symbols.
     - ``dec_regs_commits`` and ``dec_refused`` (a region below
       the frame and 192 symbols refused), ``dec_burst`` and
       ``dec_gf_burst`` (every stream of the layout build ending a frame in
       one update, with regions of that size, no frame dropped), and
       ``dec_burst_full`` (the same at full size with B1C-like and
       B2a-like frames, every record within 200 ms)
   * - DR23
     - A Costas-tracked L1C or B1C pilot has no pattern to fix polarity,
       and an inverted frame is generally no codeword, so every frame of
       the lock fails.
     - minor
     - A stream commit is refused (``DEC_ERR_POLARITY``) when its format
       aligns on the secondary index and the channel's code 0 is not
       tracked by a four-quadrant PLL.
     - ``dec_refused`` (a secondary-aligned format on a channel
       committed with a Costas PLL refused with ``DEC_ERR_POLARITY``),
       ``dec_regs_commits`` and ``host_four_quad``
