Verification
============

The reference model is a Python 3 and NumPy package in ``dv/model``. It is
written from the interface specification alone and is imported as
``dv.model`` with the repository root on the module path. Every random
choice in it comes from a fixed seed, so every run gives the same signals,
codes, cases and figures.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``codes``
     - team-made random codes, LFSR codes, the code RAM, code slots and
       secondary memory
   * - ``signals``
     - signals, Doppler, noise, streams and the front end's 4-bit
       quantization
   * - ``lane``
     - the bit-exact lane model of one job
   * - ``refcorr``
     - the double-precision reference correlator and the correlation-loss
       measurement
   * - ``comb``, ``loop``
     - the bit-exact combiner and loop models
   * - ``tlm``
     - the transaction-level model of a channel: ring, jobs, dumps,
       records and updates
   * - ``acq``
     - the bit-exact acquisition search, snapshot scenarios and a
       double-precision reference search
   * - ``packing``, ``stimulus``, ``cases``
     - packed structures, hex files and the lane test cases

The model's own tests run from the repository root::

    python3 -m unittest discover -s dv/model/tests -t .

Signals
-------

Primary codes of the standard lengths (1,023, 4,092 and 10,230 chips) are
random chip sequences drawn from a seeded generator, so no code of any
standard is copied. LFSR codes follow the code generation section. The
model's own LFSR slots use maximal-length registers of 10, 13 or 14 stages,
the smallest that covers the code, with team-chosen taps and seeded initial
states.

A signal is a list of lobes, each holding spreading components. A component
has a primary code, an optional secondary code and data symbols, and sits in
phase or in quadrature. BPSK and direct BOC signals have one centred lobe,
and BOC uses a square sine- or cosine-phased subcarrier. AltBOC(15,10) uses
the two-lobe approximation of the thesis on future satellite navigation
receivers (section 3.1.1): E5a is a BPSK(10) lobe at -15.345 MHz and E5b one
at +15.345 MHz, each with its data code in phase and its pilot code in
quadrature at equal power. The subcarrier phase is tied to the code phase,
so it follows code Doppler.

Code Doppler is the carrier Doppler scaled by the chip rate over the carrier
frequency, and a constant Doppler rate can be added. C/N0 is the power of
the whole signal (every lobe and component) over the noise density. The
noise is complex white Gaussian noise of unit variance per component, and
it depends only on the stream seed and the sample number. The front end's
quantizer scales by ``sigma_levels`` (5 by default) and maps each component
to the code ``c = clip(floor(x / 2), -8, 7)``, whose level is ``2c + 1``.

.. list-table::
   :header-rows: 1

   * - Stream
     - Rate
     - Lobes passed
     - Centre
   * - L1
     - 40.92 Msps
     - all
     - carrier
   * - E5
     - 81.84 Msps
     - both
     - E5 centre
   * - E5L
     - 40.92 Msps
     - lower
     - 15.345 MHz below the E5 centre
   * - E5U
     - 40.92 Msps
     - upper
     - 15.345 MHz above the E5 centre

Each stream has its own IF and, for the sideband paths, a path phase. The
lane's IF offset rate for a stream is its IF less its centre offset, so an
E5L path at IF 2 MHz is programmed with 17.345 MHz. The function
``true_state`` gives the NCO words that match a signal exactly at a sample.

Lane model
----------

``lane.run_job`` computes one job from the lane arithmetic section and the
lane section: the pre and post sums per lobe, tap and component, the
epoch wrap, the boundary, the dump and the written-back dynamic state. A
chunk of one or two passes takes about 1 ms. A wrap that falls between the
chunk's last sample and the next chunk's first is counted in the chunk, and
its boundary is reported as sample 0 of the next chunk. The ``sync_applied``
mark waits in ``sync_pending`` of the NCO state until the next dump. LFSR
states are written back for the codes of the job's passes, as zero for a RAM
code and for a data code with ``data_en`` at 0. A single-lobe channel keeps
the states of codes 2 and 3.

A second rendering of the arithmetic, sample by sample in plain integers, is
compared with the vector model on random jobs by the model's tests. Because
both renderings were written from one reading of the specification, further
tests check single rules against values worked out by hand:

.. list-table::
   :header-rows: 1

   * - Rule
     - Checked
   * - end-of-chunk wrap
     - every sample is ``pre`` with the old secondary index, the epoch and
       indices advance, and a boundary there is dumped as sample 0 of the
       next chunk with the written-back code phase
   * - alignment
     - negative and positive two's complement deltas, sums and flags
       discarded, the toggle copied, the new epoch counted before the
       chunk's own wrap, and ``sync_applied`` on the next dump only
   * - stream offset phase
     - the same phase for any channel state at one chunk, ``if_rate_hi``
       for lobe 1 alone, and a step of at most 1,024 units between chunks
   * - LFSR writeback
     - RAM codes and unused data codes as zero, codes 2 and 3 kept for a
       single-lobe channel
   * - integration flags
     - overwritten words before, across and after a boundary, and the
       saturation flag of each lobe

Combiner, loop and block
------------------------

``comb.Combiner`` follows the combiner section: block scaling, the code
discriminator with its divider, the 16-iteration CORDIC, the carrier and
frequency discriminators, the C/N0 estimate, the lock indicators, the
per-channel detector state and the eight-beat dump record. For a split-lobe
dump it forms the lobe rotation through the subcarrier angle with the
rotation CORDIC, the envelope and coherent forms, the subcarrier and
side-peak discriminators and the symbol values. ``loop.Loop`` follows the
loop section: gains, the closed update with the aiding monitor, the mode
table and its grace, the SDLL and side-peak check and the mode counters,
null updates and the start initialization, which also clears the
combiner's state of the channel. Both keep the host's registers as plain
fields (``Combiner.sb_cal``, ``Loop.regs``, ``Loop.aid``), and
``Block.dump_hooks`` changes them between two updates as a host write would.
The self-tests ``test_comb_split`` and ``test_loop_rules`` check each rule
against values worked out by hand or by complex arithmetic: rotations
against ``e^(j 2 pi a)``, the coherent and difference prompts of lobes with a
known subcarrier error, the half-cycle lobe phase of sine-phased BOC, the
sideband calibration, the restart and carry-over at a change of form, the
aiding shifts of the integrator, every row of the mode table, the settling
filter, the side-peak steps and their deferral.

``tlm.Block`` joins them with one ring per stream. Samples are written a
chunk at a time, and every channel whose next chunk is complete runs it at
once, so a chunk is never late in the model. Each channel keeps its jobs,
dumps, discriminator sets, records and updates in order, and an update
applies from the channel's next chunk. The order of jobs between channels
is free in the block and is not modelled. A ring word read after it was
overwritten reads as zero with its overrun flag set.

The top-level generator feeds ``tlm.Block`` one chunk at a time with the
samples of each channel's passes, from the same streams that the testbench
plays, and takes the expected dump records from the block's combiner. Runs
whose chunks end on an epoch wrap are accepted, and the ``end_wrap`` case
places two channels' first boundaries there.

A closed-loop test runs an L1 channel at 48 dB-Hz through the block for
250 ms, from a 3 Hz carrier error and an eighth of a chip of code error. It
expects both lock indicators in the last 50 dumps, a C/N0 estimate within
2 dB and a code error below 0.05 chip.

Split-lobe tracking from samples
--------------------------------

``dv/tests/top/gen_track.py`` writes the top-level cases of split-lobe
tracking, the lock monitor and aiding. Each runs its channels closed-loop
through ``tlm.Block`` on the samples that the testbench plays and expects
every dump record bit for bit. The generator also checks the model's own
run, so a case that would not show what it is named for is refused: the mode
sequence, the code and fine delay at the end against the signal, and for
the collision case that the two orders of write and update give different
records. AltBOC cases use 4,092-chip codes, because the lane's lobe phase
restarts with the code phase at every epoch and a code must hold a whole
number of subcarrier cycles. The BOC case has the sine-phased BOC(1,1)
structure at five times its rates, so that a dump takes 0.2 ms.

.. list-table::
   :header-rows: 1

   * - Test
     - Contents
   * - ``top_track_altboc``
     - full-band AltBOC started 0.04 chip and 12 Hz off, code-only mode,
       the switch to subcarrier mode and 12 dumps of tracking
   * - ``top_track_sideband``
     - AltBOC on E5L and E5U with a path phase of 0.2 cycle and ``SB_CAL``,
       which is rewritten between two dumps
   * - ``top_track_boc``
     - sine-phased BOC on L1 with the lobe phase at half a cycle and the
       lock monitor on, stopped and started again
   * - ``top_track_side_peak``
     - AltBOC channels started on the side peak two thirds of a chip off and
       half a chip off; per-lobe C/N0 in code-only mode
   * - ``top_track_side_step``
     - AltBOC switched to subcarrier mode a quarter of a chip off, so that
       the subcarrier loop locks half a period away and the side-peak check
       steps it back once
   * - ``top_track_sync``
     - bit synchronization of an L1 channel with four-epoch data bits, its
       event record and soft-symbol records on the symbol ring, then a
       commit of four-epoch integrations while a lane holds the channel and
       the epoch move that puts them on the bits
   * - ``top_track_secondary``
     - secondary-code search of an open-loop L1 pilot started three
       secondary chips off, its event record and the move of the lane's
       secondary index
   * - ``top_track_outage``, ``top_track_outage_aided``
     - a monitored L1 channel through a 36-dump outage, with aiding
       switched on while locked or without aiding, the coast limit and
       recovery through the FLL
   * - ``top_track_aid_collide``
     - AID_RATE and AID_CTL writes whose requests reach the loop in the
       cycle in which it takes the channel's set

The collision case times its writes with probes bound to every ``rb_lane``
and to ``rb_loop`` (``dv/tb/tb_track_probe.sv``). A write to another
channel's aiding register measures the delay from the start of a write to
its request at the loop, the channel's previous dump gives the delay from a
dump to its set, and the testbench fails the test when the request and the
set do not meet in one cycle.

When a case lists symbol records (``sym_records.hex``), the testbench reads
the symbol ring as it reads the dump ring and compares every record bit for
bit, in its channel's order, and at the end requires every required record,
the ring's record count and no drop.

Acquisition
-----------

``acq`` follows the acquisition section bit for bit: the snapshot mixer,
decimator and requantizer, the 13-stage transform with its rounding and
twiddle tables, the replica, windows and segments, the cell powers, the peak
list and the record. Its self-tests check the transform against
``numpy.fft`` (impulses within 5 LSB unscaled, random input with every stage
scaled within 12 LSB at full scale and 6 LSB at 2,000), the windowed search
against a direct correlation of the same snapshot, and the snapshot
scenarios against a double-precision search of the same snapshot. The
bit-exact search must find each planted signal in its cell and bin, with at
most 0.3 dB less peak over mean power. The scenarios are an L1 code on a
4.092 MHz IF, three C/A-length codes at lags near zero, half and one period,
three 10,230-chip codes on window edges on the full E5 band and on each
sideband path, and a pilot whose secondary epoch starts half a period into
the snapshot.

``dv/unit/acq/gen_acq_cases.py`` writes the transform and search cases of
the unit testbench, and ``dv/tests/top/gen_acq.py`` the top-level cases. A
top-level case holds the stream at a chosen sample count before START, so
the snapshot's first sample is known. The testbench compares every
acquisition record with the model under a mask that leaves out the cycle
count, and the results of an aborted search. The cycle count is checked
against the CYCLES register instead, and a search that captured its own
snapshot must have taken at least as long as the snapshot's samples took to
arrive.

.. list-table::
   :header-rows: 1

   * - Test
     - Search
   * - ``top_acq_l1``
     - a 1,023-chip code on a 4.092 MHz IF, three bins
   * - ``top_acq_e5``
     - a 10,230-chip code on the full E5 band over five windows, its peak
       on the first window edge; an E5 mode write during the snapshot is
       refused, and one in the search phase is taken without ending the
       search
   * - ``top_acq_sideband_lfsr``
     - a 10,230-chip LFSR code on the E5U path, its peak on a window edge
   * - ``top_acq_ca_edges``
     - three C/A-length codes in one snapshot at lags near zero, half and
       one period, the last two searched from the stored snapshot
   * - ``top_acq_secondary``
     - two periods folded under two hypotheses, the secondary epoch half a
       period into the snapshot
   * - ``top_acq_tracking``
     - an L1 search while an L1 channel tracks, whose dump records are
       checked as well
   * - ``top_acq_load``
     - an E5 search beside three AltBOC split channels and one LFSR channel
       on two lanes, with every dump record checked and no late or
       overrun chunk
   * - ``top_acq_abort``
     - aborts in the snapshot and search phases, refused writes while busy,
       two searches of the stored snapshot, and refused starts
   * - ``top_acq_resets``
     - a front-end reset during the snapshot (``LOST``), one in the search
       phase (the search finishes), a core reset in the search phase (no
       record), and a search after them

The unit cases ``random --seed N`` of the generator draw every register
field at random within the ranges that the START checks accept. The model's
``start_refused`` follows those checks, and ``top_acq_abort`` writes START
with six settings that they refuse.

Test case files
---------------

``python3 -m dv.model.cases`` writes the lane cases into
``dv/tests/cases/lane``, one folder per case, and the combiner and loop case
into ``dv/tests/cases/comb_loop`` (``--only NAME`` selects cases, ``--out
DIR`` another root). The files are read with ``$readmemh``. Every file
starts with a comment naming its generator. Packed values follow the
structures of the shared package bit for bit, because the writer reads
their layout from ``rb_pkg.sv``.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
   * - ``count.hex``
     - the number of jobs
   * - ``jobs.hex``
     - one packed ``job_t`` per job
   * - ``words.hex``
     - 64 ring words of 256 bits per job: the 32 words of lobe 0's pass,
       then those of lobe 1's pass (zero for a single-lobe channel). Word
       ``w`` of a pass is ring position ``32 * chunk + w`` of the pass's
       stream, and an overwritten word is zero
   * - ``word_overrun.hex``
     - one bit per line of ``words.hex``, the ring's ``resp_overrun``
   * - ``writeback.hex``
     - one packed ``writeback_t`` per job
   * - ``dump.hex``
     - one packed ``dump_t`` per job, zero when the writeback has no
       boundary
   * - ``code_ram.hex``
     - the code RAM as 32-bit window words, sparse (``@`` addresses)
   * - ``slots.hex``
     - 64 packed ``code_slot_t``
   * - ``secondary.hex``
     - the secondary memory as 32-bit window words, channel ``c`` from word
       ``64c``, sparse
   * - ``trace.txt``
     - per job the wrap, boundary and the pre and post sums, for reading

.. list-table::
   :header-rows: 1

   * - Case
     - Jobs
     - Contents
   * - ``l1_bpsk``
     - 90
     - BPSK from code RAM, data prompt on a second code, two dumps
   * - ``last_group``
     - 12
     - boundaries on samples 1,020 to 1,023, one at the chunk's end and one
       before the chunk
   * - ``e5_altboc``
     - 90
     - full-band AltBOC split channel from LFSR codes, secondary codes on
       all four codes
   * - ``e5_sideband``
     - 46
     - sideband AltBOC, lobes from E5L and E5U with their own IF rates and a
       path phase, chunk numbers near 5,000,000
   * - ``boc11``
     - 8
     - direct BOC(1,1) with a 25-chip pilot secondary code
   * - ``saturation``
     - 3
     - context sums near full scale, clamping and the saturation flag
   * - ``sync``
     - 130
     - epoch and secondary-index alignment and ``sync_applied``
   * - ``overrun``
     - 44
     - overwritten words before, across and after a boundary
   * - ``random``
     - 200
     - independent jobs with random configuration, state, rates, IF rates,
       chunk numbers and samples

Correlation loss
----------------

The correlation loss compares the lane's prompt with a double-precision
correlator that runs on the same quantized samples. The reference wipes each
sample with the exact carrier, IF and subcarrier phase of the signal, takes
the replica from the exact code phase, and integrates over exactly the
samples of each of the lane's integrations. For ``N`` integrations with
complex prompts ``P_i`` the SNR is

.. math::

   \mathrm{SNR} = \frac{\left|\overline{P}\right|^2}
                       {\tfrac{1}{2}\,\overline{\left|P_i - \overline{P}\right|^2}}

and the loss is ``10 log10(SNR_double / SNR_lane)`` in dB. The first,
partial integration is left out. Because both correlators see the same noise,
the figure is far steadier than either SNR. Its standard error is
estimated by a jackknife over 20 groups of integrations. The target is at
most 0.2 dB at 45 dB-Hz::

    python3 -m dv.model.refcorr --kind l1 --integrations 400 --limit 0.2
    python3 -m dv.model.refcorr --kind altboc --integrations 400 --limit 0.2

.. list-table::
   :header-rows: 1

   * - Signal
     - Integrations
     - Lane prompt SNR
     - Loss
     - Standard error
   * - L1 BPSK, 1 ms
     - 400
     - 17.56 dB
     - 0.003 dB
     - 0.019 dB
   * - E5 AltBOC lobe 0 pilot, 1 ms
     - 400
     - 11.90 dB
     - -0.012 dB
     - 0.016 dB

The L1 case is a 1,023-chip BPSK code at 40.92 Msps. The AltBOC case is a
full-band split channel at 81.84 Msps with an IF of 1.5 MHz, measured on the
E5a pilot in quadrature, whose power is a quarter of the signal's. A
negative figure lies within its standard error of zero.

These figures measure the lane model. The lane RTL matches them when it
matches the model bit for bit on the lane cases.

The combiner and loop case replays the dumps and start initializations of
four channels taken from the block model. Channel 1 closes its loops,
channel 2 runs a Costas loop with an unnormalized dot-product DLL over 2 ms,
channel 3 stays open and channel 48 is a split AltBOC channel. Channel 1 is
then stopped and started again.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
   * - ``events.hex``
     - one per event in order, 0 for a start initialization and 1 for a
       dump
   * - ``init.hex``
     - one per start initialization, ``{ch, gen, carr_rate, code_rate}``
       packed from the most significant bit (73 bits)
   * - ``dumps.hex``
     - one packed ``dump_t`` per dump
   * - ``disc.hex``
     - the expected packed ``disc_t`` per dump
   * - ``records.hex``
     - the expected eight 128-bit beats of each dump record, beat 0 first
   * - ``updates.hex``
     - the expected packed ``nco_update_t`` per event

The loop unit has a testbench of its own (``dv/unit/loop``), which drives
the discriminator, start and register ports directly. Its case generator
writes one line per operation (start, discriminator set, register read or
write, a set and a register write offered in the same cycle, core reset,
core reset during a closed update) with the expected update or answer from a
closed update written from the loop section, and stops where the reference
model gives another result. The testbench fills every discriminator field that the loop
must not use with random bits and checks each update, its latency, each
register answer and its latency, and the interrupt events.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``loop_single``
     - single-lobe channels with random gains and discriminators, null and
       stale sets, open loops
   * - ``loop_split``
     - code-only settling, SDLL tracking, side-peak steps up to the return
       to code-only mode, the trust bound on ``sp_disc``, the check turned
       off
   * - ``loop_aiding``
     - aiding on, off and jumping, lock loss, coasts and their time limit,
       aiding writes meeting a set of the channel
   * - ``loop_regs``
     - every register, byte strobes, partial AID_RATE writes, errors, a
       core reset
   * - ``loop_random``
     - eight channels, every operation mixed, update stalls
   * - ``loop_extremes``
     - start rates, aiding rates, discriminators and subcarrier offsets at
       their limits with the largest gains
   * - ``loop_trials_sidepeak``
     - 24 closed-loop AltBOC starts within half a chip and forced
       subcarrier slips; each must end on the main peak
   * - ``loop_trials_outage``
     - closed-loop outages with and without aiding, aiding switched on while
       locked, an aiding jump, a coast past its limit

The trials close the loop in the generator, with textbook discriminator
shapes and Gaussian noise, and the testbench replays the resulting sets, so
the design is held to the same trajectory bit for bit.

The intake has a testbench of its own (``dv/unit/intake``), which drives
both sample ports and the register bus of ``rb_intake`` and takes the groups
from its core side. Its case generator writes the port samples of every
cycle with the code each must leave with, and a script of register writes,
reads, mode requests and resets. The expected codes and status come from the
intake model, checked sample by sample against an independent implementation
of the same rules in the generator. The testbench matches every group by the
tick of its first sample, so a reset may drop samples without hiding a wrong
one.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``intake_passthrough``
     - reset settings, L1 and full-band E5 samples unchanged, histograms
   * - ``intake_cw``, ``intake_two_cw``
     - one and two CW interferers taken by the notch filters, zero readback
   * - ``intake_pulses``, ``intake_dc``
     - pulse blanking and its count, DC removal and its readback
   * - ``intake_agc_step``
     - a level step and the gain words that follow it
   * - ``intake_sideband``
     - E5L 12 dB stronger than E5U with DC offsets of +2 and -2, each gain
       word closing its own path's loop
   * - ``intake_fe_reset``, ``intake_resets``
     - either reset in mid-traffic with conditioning on, a write in the
       first cycle after a core reset and one during a front-end reset
   * - ``intake_mode_change``
     - E5 mode changes with conditioning on, the E5U gain word held in
       full-band mode
   * - ``intake_regs``, ``intake_limits``
     - every register, strobes, errors, status hold, the crossing times,
       saturated filter state and clamped codes and gain words

The measurement unit has a testbench of its own (``dv/unit/meas``), which
drives the register bus, the stream origins, the scheduler's channel views
and the lanes' job handoffs, and takes the records from the unit's record
port. Its case generator (``dv/unit/meas/gen_meas.py``) computes the
reporting set, the chunk and offset of each stream and every channel and
epoch record from the measurement section of the specification in plain
integers, and writes them with the jobs into a script for the testbench.
The PPS, time-mark, register and reset tests compute their expectations in
the testbench from the same section. The top-level measurement tests
(``top_meas_l1``, ``top_meas_e5``, ``top_meas_dr3``) take their expected
records from the model's measurement part (``dv/model/meas.py``).

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``meas_epoch_mix``
     - an earlier chunk, a split-lobe member, a member whose run ends, an
       outsider with its start chunk ahead, a code wrap exactly at the
       instant on an integration boundary, a later chunk and the bound
   * - ``meas_epoch_sideband``
     - sideband reference streams with distinct origins, sync alignment,
       a wrap before the instant, three epochs
   * - ``meas_epoch_random``
     - twelve epochs of eight members with random NCO states, rates and
       offsets, a quarter of them wrapping
   * - ``meas_regs``
     - reset values, errors, strobes, NEXT and TIME latching, a commanded
       epoch, a skip while open, a NEXT in the past, an access in the first
       cycle after reset
   * - ``meas_pps``, ``meas_mark``
     - PPS edges checked every cycle, wide pulses, catch-up, disable, either
       reset; time-mark stamps, counts, records, interrupts and marks lost
       in a core reset
   * - ``meas_reset``
     - a core reset and a front-end reset while an epoch is open
   * - ``top_meas``
     - the unit's registers through the AXI4-Lite port, a commanded epoch
       with a running member and a time mark, records counted at the host

Secondary-code synchronization
------------------------------

The top-level cases of ``dv/tests/top/gen_track.py`` start every code of a
channel off its secondary phase and compare every dump and symbol record
with the model bit for bit. ``top_track_secondary_altboc`` is a full-band
E5 channel with a secondary code of its own on each of its four codes,
codes 1 to 3 following code 0 at offsets 3, 4 and 1, and the lane's four
indices checked against the signal after the move;
``top_track_secondary_sideband`` is the same channel on the two sideband
streams. ``top_track_secondary_data`` is an L5 data-only channel on a
Costas PLL, with data bits that change inside the search window,
``top_track_secondary_costas`` an L1 pilot held half a cycle off by its
Costas PLL, and ``top_track_secondary_bits`` a magnitude search followed by
bit synchronization and a commit to ten-epoch integrations, whose epoch
move must not repeat the secondary move. The codes are shortened to fit the
testbench's streams (``doc/known_issues.rst``).

Symbol synchronization
----------------------

The cases of ``dv/tests/top/gen_sync.py`` run channels with synchronization
settings of their own and compare every dump and symbol record with the
model bit for bit. A probe in the synchronization unit (``tb_sync_probe``)
compares every item of the symbol link, flush items included, with the
model's, and the bound checker ``rb_sym_link_chk`` matches every symbol
record with its link item in order.

.. list-table::
   :header-rows: 1

   * - Test
     - Channels and events
   * - ``top_sync_mixed_sky_l1``
     - a C/A-like data-only channel (histogram, ``N`` = 20), an E1-like
       channel (25-chip pilot searched signed, ``N`` = 1, symbols on the
       link only), an L1C-like channel whose 1,800-chip code 0 is found in
       one window of 256 dumps, and a B1I-like data-only channel (20-chip
       code searched on magnitude, then 20-epoch bits by histogram)
   * - ``top_sync_mixed_sky_e5``
     - a full-band AltBOC channel with one stream per lobe (``N`` = 20 and
       ``N`` = 4) and three L5-like channels committed to ten-epoch
       integrations after their lock at different grid offsets, each moved
       onto the symbol grid; the data of both lie in quadrature to their
       pilots (``sym.quad`` = 1), and every stream's soft values must be
       clearly two-signed
   * - ``top_sync_commit_refused``
     - commits whose ``int_len`` does not divide ``N0`` or ``N1``, and the
       invalid mode, each refused with ``CFG_ERR_SYNC`` while the channel
       runs on; a lower error code wins where one also applies
   * - ``top_sync_restart_search``
     - two restarts while the channel's window search is queued or under
       way, so that the generation comes back to the old run's value; the
       old run's result never moves the new run
   * - ``top_sync_restart_symbols``
     - a stop and a restart in mid-symbol on two channels

The unit testbench ``dv/unit/sync`` drives the unit alone with every setting
at random per channel, moves that land up to two dumps late, restarts during
searches, settings changes and resets with an update in the pipeline
(``sync_*``). The search engine has a testbench of its own
(``dv/unit/sync_search``): random codes of 2 to 2,048 chips, windows of 16
to 256 signs with a known true phase and random sign errors, signed and on
magnitude, drops at every stage, requests replaced, the secondary memory
held busy, and every channel requesting at once, each search compared with
``search_ref.py``, the testbench's reference written from the
specification. ``sync_search_drain`` measures the drain of 80 queued
searches at ``W`` = 256 and ``K`` = 2,048: 186,347 cycles (455 us). The score
stage alone is tested with its inputs changed after the start
(``sync_search_score_settings``, ``sync_search_score_window``).

Decoder
-------

The decoder's model is written from the specification alone:
``dv/model/dec.py`` holds the convolutional encoder, the fixed-point block
and window Viterbi decoders, team-made random binary parity-check matrices
of the standard sizes with a dual-diagonal parity part (so that a codeword
is encoded by back substitution, the information bits in columns 0 to
``k - 1``), the encoder and the fixed-point layered min-sum decoder, with
batch versions in NumPy that are checked bit for bit against the plain ones.
``dv/model/dec_stream.py`` holds ``DecoderModel``: the registers and commit
checks, link items, scaling, regions and overwrites, the three alignments,
continuous windows with pair phase and slips, the job queue, the sections,
the deinterleaving and the records. It has no clock and decodes a job as
soon as it is made, unless a test takes the jobs one by one
(``decode_next``) to fill the queue or to overwrite a queued frame.
``dv/model/gf64.py`` holds the GF(64) field, team-made random
parity-check matrices of the standard sizes (row weight 4 and column weight
2, random non-zero coefficients, columns ordered so that the parity part is
invertible), the systematic encoder, and the fixed-point min-max decoder of
the specification with a double-precision decoder of the same rule, each
with a batch version checked against a plain rendering of the
specification's steps (``model_gf64_*``).
``dv/model/dec_signals.py`` builds the team-made frame layouts (I/NAV-like,
F/NAV-like, L1C-like, B1C-like, B2a-like, CNAV-like) and noisy 24-bit link
values. No code table
of a real signal is in the repository. ``model_dec_engines`` and
``model_dec_stream`` test the model against cases worked by hand from the
specification and against frames built apart from it.

Each sub-unit of ``rb_dec`` has a testbench of its own, with expected values
from the model or from a reference written from the specification beside
the testbench.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Tests
     - Stimulus and checks
   * - ``dv/unit/dec_vit``
     - ``dec_vit_block``, ``dec_vit_window``, ``dec_vit_reset``
     - 202 block codewords of random ``k`` up to 506 (and 114 and 238) with
       random polynomials, inversions and noise, 200 continuous windows over
       40 streams with the saved metrics carried, odd buffer offsets, resets
       in mid-job; bits, cost and saved metrics against the model
   * - ``dv/unit/dec_ldpc``
     - ``dec_ldpc_*`` (8)
     - team-made (1200, 600) and (548, 274) codes and small and dense random
       codes loaded through the host port, rows of degree 1 to 32 in
       shuffled order, noise up to codewords that fail at the limit, the
       host port held busy, resets during the load and mid-iteration; bits,
       syndrome flag and iterations against the model
   * - ``dv/unit/dec_gf``
     - ``dec_gf_*`` (11)
     - team-made (200, 100), (88, 44) and (96, 48) codes and random codes
       of 2 to 8 entries a row up to 200 by 100, loaded through the host
       port, noise up to codewords that fail at the limit, lists at the end
       of the code memory with an odd base, the host port held busy, faulty
       lists and sizes (ending and bit count only), resets in the load, an
       iteration and the output; bits, syndrome flag and iterations against
       the model and a second decoder written from the specification
   * - ``dv/unit/dec_gf_check``
     - ``dec_gf_check_*`` (3)
     - the check-node unit alone: random rows of 1 to 8 entries with and
       without a zero in every vector, input gaps, back-to-back rows,
       resets in mid-row; every output value against a reference of the
       min-max rule checked by enumeration, and the latency of a 4-entry row
   * - ``dv/unit/dec_front``
     - ``dec_front_*`` (7)
     - link items and commits with every alignment, continuous windows,
       bursts of three items, held queues with overwrites, full-queue drops
       and flushed jobs, resets in mid-traffic; jobs, soft values, counts
       and status words against ``front_ref.py`` and the model
   * - ``dv/unit/dec_job``
     - ``dec_job_*`` (6)
     - jobs of random interleaver shapes (by rows and columns, count and
       row-mask splits), inverted frames, aborts, slips, stalls on every
       port, 2,048-symbol frames and 768-bit parts, the L1C-like frame,
       GF(64) codewords, with behavioural engines; job buffer and every
       record beat against ``job_ref.py`` with the model's deinterleaver and
       record packing
   * - ``dv/unit/dec_regs``
     - ``dec_regs_*`` (8)
     - every register, counter and refusal code at its boundaries, the code
       memory window, resets in an access, and random accesses against the
       model, in both build sizes
   * - ``dv/unit/dec_unit``
     - ``dec_unit_uncoded``, ``dec_unit_core_reset``,
       ``dec_unit_flush_late_record``, ``dec_unit_link_rate``
     - the whole unit with every checker bound: uncoded frames, a commit
       that restarts the frame numbers, a second commit while the record of
       the new run's frame 0 is held after its copy, a core reset in
       mid-frame, and a link at one item a cycle (an expected failure, see
       the known issues)
   * - ``dv/unit/dec_burst``
     - ``dec_burst_full``
     - the whole unit at full size: every L1 stream ends a B1C-like frame
       and lobe 0 of every E5 channel a B2a-like frame in the same 10 ms,
       every GF(64) codeword at its limit of 20 iterations; record count,
       order, fields, counters and each frame's latency against 200 ms

Decoder at the top level
------------------------

A frame at real symbol rates would take far too long to reach the decoder
through the tracking path, so the decoder's top-level tests drive the symbol
link themselves. The link driver ``tb_sym_driver`` is forced onto the top's
link instance in place of the synchronization unit, and its items come from
the case folder. Formats, code slots, the code memory, the stream words and
the fifth ring are programmed through the AXI4-Lite port, and every record
is read back from the AXI4 memory. The cases of
``dv/tests/top/gen_dec.py`` replay the same register writes and link items
into the decoder model (``dv/model/dec_stream.py``), and every decoded-frame
record is compared with the model's bit for bit, in order per channel. The
testbench also checks that ``DEC_FRAMES`` equals the number of records
flagged as a frame's last part.

Link items go into ``dec_items.hex``, one per line, with the idle cycles
ahead of the item in bits 127:96 and the packed ``sym_item_t`` below. The
expected records go into ``dec_records.hex`` (1,024 bits, beats past the
record's length zero). The burst's latency is counted from the link item
that ends the first of its frames to the write response that makes the
ring's last record visible, which bounds the latency of every frame of the
burst.

.. list-table::
   :header-rows: 1

   * - Test
     - Streams and events
   * - ``dec_inav``
     - I/NAV-like pages (10-symbol pattern, 8 by 30 interleaver, K = 7
       code of 114 bits) on two E1 channels, one with polarity known and one
       with polarity unknown and every symbol inverted, both starting in
       mid-page
   * - ``dec_e5``
     - F/NAV-like pages on lobe 0 and I/NAV-like pages on lobe 1 of one E5
       channel, the items of an update in the order flush, stream 0, stream 1
   * - ``dec_continuous``
     - CNAV-like continuous streams aligned on ``sec_start``, one started on
       the first symbol of a pair and one on the second, and a data-only
       stream with no alignment started on the second symbol of a pair,
       which must slip
   * - ``dec_l1c``
     - L1C-like frames of 1,800 symbols on code 0's secondary index: 52
       uncoded decisions and (1200, 600) and (548, 274) LDPC codewords in a
       38 by 46 interleaver, split by count
   * - ``dec_low_snr``
     - I/NAV-like pages at an Es/N0 of 1.5 dB and L1C-like frames at 2.5 dB.
       The generator also checks that every convolutional part and every
       LDPC part with a zero syndrome equals the bits sent
   * - ``dec_restart``
     - four flush items in mid-frame, which wrap the generation, and a
       format commit in mid-frame
   * - ``dec_overrun``
     - a stream that runs past its region at a symbol every four cycles while an
       LDPC job at its iteration limit holds the queue: five frames dropped,
       ``DEC_DROPS`` and ``IRQ_DEC_DROP``
   * - ``dec_refused``
     - refused commits of every code (region, each invalid-format rule
       including GF(64) slots outside the limits, secondary alignment on a
       Costas channel), with ``DEC_ERROR``, ``IRQ_CFG_ERROR`` and the kept
       words checked, and GF(64) slots at the limits accepted
   * - ``dec_burst``
     - every stream of the layout build (12) ends an LDPC frame in the same
       update, each codeword running to its iteration limit, and the worst
       latency is held to 200 ms
   * - ``dec_b1c``
     - B1C-like frames of 1,800 symbols on two L1 channels aligned on code
       0's secondary index: 72 uncoded decisions, then a 36 by 48
       interleaver written by columns holding a (200, 100) and an (88, 44)
       GF(64) codeword split by a row mask, at an Es/N0 of 4 dB
   * - ``dec_b2a``
     - B2a-like frames of 600 symbols on lobe 0 of two E5 channels, found by
       a 24-symbol pattern, then a (96, 48) GF(64) codeword, one channel with
       polarity known and one inverted with polarity unknown
   * - ``dec_gf_low_snr``
     - B1C-like frames at an Es/N0 of 1.0 dB and B2a-like frames; the
       generator checks that every codeword had hard-decision errors and
       that every one with a zero syndrome equals the bits sent
   * - ``dec_gf_fail``
     - GF(64) codewords spoiled so that they fail at their limit next to
       clean ones, and a stream at 0 dB with a limit of 2; ``DEC_FAILS``
       against the model
   * - ``dec_gf_burst``
     - every L1 stream of the layout build ends a B1C-like frame and every
       E5 stream a B2a-like frame in one update, every GF(64) codeword at
       its limit of 20 iterations; every record's latency after its frame's
       last symbol against 200 ms
   * - ``dec_reflush``
     - two ``STREAM_REGION`` writes of the same value to lobe 1 of an E5
       channel, the second while the (128, 64) LDPC codeword of noise
       completed between them decodes to its limit, then a frame of the run
       after it, queued once during that decode and once after its record.
       The testbench checks that this record is written after the second
       write
   * - ``dec_link_rate``
     - link items in consecutive cycles, an L1C-like frame and then
       I/NAV-like pages on both lobes of an E5 channel, with no region run
       past

In ``dec_burst`` the twelve frames end within 48 cycles, and the ring's last
record is written 3,419,288 core cycles (8.36 ms) after the first frame's
last link item, against the limit of 200 ms. Each (1040, 520) codeword at
its limit of 31 iterations takes about 285,000 cycles.

``dec_gf_burst`` holds every record to 200 ms after its own frame's last
link item. Its worst record is written 4,370,640 cycles (10.68 ms) after
its frame. At the limit of 20 iterations a (200, 100) codeword takes
452,975 cycles, an (88, 44) codeword 199,519 and a (96, 48) codeword
217,623, measured as the gaps between record writes. The full-size
``dec_burst_full`` (48 B1C-like and 32 B2a-like frames) writes its last
record 38,479,829 cycles (94.04 ms) after its frame's last symbol.

Decoding figures
----------------

The fixed-point decoders are measured against double-precision decoders of
the same algorithms on BPSK in white Gaussian noise. The fixed-point path is
the model's, which the decoder RTL matches bit for bit in the unit and
top-level tests: the scaling of 24-bit link values to 4-bit soft values and
then the Viterbi or LDPC engine, as the decoder specification gives them
(Scaling, Convolutional code and Binary LDPC). The double-precision path
takes the exact LLR ``2y / sigma^2`` of each received sample. Its Viterbi
decoder uses the same branch costs and decisions in doubles, and its LDPC
decoder runs the same layered min-sum with the messages multiplied by 0.75,
without saturation or magnitude cap. The gap between the two must be at most
0.5 dB, at a bit error rate of 10^-4 for the convolutional code and a frame
error rate of 10^-2 for the LDPC codes::

    make dec-figures

A symbol is sent as +65,536 for bit 0 and -65,536 for bit 1, Gaussian noise
is added, and the sum is rounded and clipped to a 24-bit link value. Every
codeword is scaled as a stream from a flush, led by 64 random symbols that
settle the running mean and are not decoded. Both decoders decode the same
received samples. Eb/N0 is per information bit, so the six tail bits of the
convolutional code count as overhead.

.. list-table::
   :header-rows: 1

   * - Case
     - Code
     - Trial
     - Error counted
   * - Convolutional
     - K = 7, rate 1/2, polynomials 171 and 133, 500 information bits and
       6 tail bits
     - 1,000 blocks
     - bit
   * - LDPC (1200, 600)
     - team-made random code, iteration limit 20
     - 2,000 codewords
     - codeword with any information bit wrong
   * - LDPC (548, 274)
     - team-made random code, iteration limit 20
     - 2,000 codewords
     - codeword with any information bit wrong
   * - GF(64) LDPC (200, 100), (88, 44) and (96, 48)
     - team-made random codes of row weight 4 and column weight 2,
       iteration limit 20
     - batches of 250 codewords
     - codeword with any information symbol wrong

Points are taken every 0.25 dB from 2.5 dB (convolutional) and 1.0 dB
(LDPC). A point runs trials until every decoder still measured has 500 bit
errors (convolutional) or 100 codeword errors (LDPC), or until 10^7 bits or
20,000 codewords have been sent. A decoder is measured up to its first point
below the target. The crossing is interpolated linearly in the logarithm of
the error rate between the two points around the target, and each of them
must hold at least 10 errors, or the case fails as not measured. The seed is
2026, and every case has its own generator, so a case run alone
(``--only``) gives the same figures.

.. list-table::
   :header-rows: 1

   * - Case
     - Target
     - Fixed point
     - Double precision
     - Gap
   * - Convolutional, BER
     - 10^-4
     - 3.65 dB
     - 3.46 dB
     - 0.19 dB
   * - LDPC (1200, 600), FER
     - 10^-2
     - 2.20 dB
     - 2.01 dB
     - 0.19 dB
   * - LDPC (548, 274), FER
     - 10^-2
     - 2.56 dB
     - 2.34 dB
     - 0.23 dB
   * - GF(64) LDPC (200, 100), FER
     - 10^-2
     - 2.03 dB
     - 1.86 dB
     - 0.17 dB
   * - GF(64) LDPC (88, 44), FER
     - 10^-2
     - 2.36 dB
     - 2.17 dB
     - 0.19 dB
   * - GF(64) LDPC (96, 48), FER
     - 10^-2
     - 2.32 dB
     - 2.16 dB
     - 0.16 dB

The points took 12.5 minutes on the shared machine. The double-precision
(1200, 600) crossing rests on 24 errors at 2.25 dB, the fewest of any point
around a target.

The GF(64) cases use the model's min-max decoder (``dv/model/gf64.py``)
with the channel costs of the specification. The double-precision decoder
runs the same rule on costs summed from the exact LLRs, without the limit
of 63. The GF(64) points start at 1.5 dB for (200, 100) and 1.75 dB for the
others and are spread over three worker processes. A point stops at 100
codeword errors of every decoder still measured or at 6,000 codewords, and
a point below the target runs on to 10 errors or 40,000 codewords so that
the crossing can be interpolated. The three GF(64) cases took 12.5 minutes
on the shared machine, and the fixed-point (200, 100) crossing rests on 10
errors in 10,500 codewords at 2.25 dB.

Secondary-code search figures
-----------------------------

``make sync-search`` (``dv/dumplevel/sync_search.py``) measures the windowed
search of the synchronization unit on prompt signs drawn at the dump level.
Each window is scored as the interface specification words it
(synchronization unit, Scores and Lock), signed or on magnitude, with
``T = W - ((W * tol) >> 8)`` and the reset tolerances, 64 for a signed
search and 80 on magnitude. Every window of a trial is searched by the
model's function (``search`` in ``dv/model/sync.py``). Noise windows are
scored by a vector rendering of the same rule, a circular correlation of
the window folded onto one code period, which must give the model's
outcome, ``h*``, best and second score on every trial window and on the
first 1,000 noise windows of each group.

A trial draws a secondary code of ``K`` chips, the lane's index ``x0`` of
the first window set and the true phase at random, and searches two
consecutive windows. Each epoch's prompt sign is wrong with the probability
of a coherent prompt,

``p = Q(sqrt(2 * C/N0 * T))``

with C/N0 in linear Hz (that of the component searched) and the epoch ``T``
in seconds. A data-only channel carries a random data bit that spans
exactly one secondary period, aligned to it. A pilot tracked by a Costas
PLL carries a random half-cycle sign for the whole window. A trial counts
when the first window locks on the right hypothesis, or the first does not
lock and the second does. A noise window holds random signs, and every lock
of one is false. With no false lock in ``N`` windows the false-lock
probability of a window is below ``1 - 0.05^(1/N)`` at 95% confidence.

The codes are random and team-made, and each is redrawn until no other
cyclic shift agrees with it on more than 60% of its chips, nor of its chip
changes. The standard 10- and 20-chip codes meet this bound, and a search
needs it: with codes drawn without it, 986 (K = 25), 920 (K = 20 signed),
766 (K = 10) and 917 (K = 20 on magnitude) trials of 1,000 lock within two
windows, because another shift of a poor code also reaches ``T`` and the
window does not lock.

``W`` is chosen as a user would choose it from ``K`` and the tolerance: the
shortest multiple of 16 for which ``K`` times the chance that one hypothesis
of a noise window reaches ``T`` stays below 10^-7. Every group runs 1,000
trials and 100,000 noise windows. The run took 73 s.

.. list-table::
   :header-rows: 1

   * - Channel
     - ``K``
     - Search
     - C/N0, epoch
     - ``W``, ``T``
     - Locked within two windows (first window)
     - False locks on noise
   * - pilot (E1-C like)
     - 25
     - signed
     - 30 dB-Hz, 1 ms
     - 144, 108
     - 1,000 of 1,000 (1,000)
     - 0 of 100,000
   * - pilot (L5 Q5 like)
     - 20
     - signed
     - 30 dB-Hz, 1 ms
     - 144, 108
     - 1,000 of 1,000 (1,000)
     - 0 of 100,000
   * - pilot (E5a-Q like)
     - 100
     - signed
     - 30 dB-Hz, 1 ms
     - 144, 108
     - 1,000 of 1,000 (1,000)
     - 0 of 100,000
   * - pilot (L1C like)
     - 1,800
     - signed
     - 35 dB-Hz, 10 ms
     - 176, 132
     - 1,000 of 1,000 (1,000)
     - 0 of 100,000
   * - data-only (L5 I5 like)
     - 10
     - magnitude
     - 30 dB-Hz, 1 ms
     - 224, 154
     - 1,000 of 1,000 (999)
     - 0 of 100,000
   * - data-only (B1I like)
     - 20
     - magnitude
     - 30 dB-Hz, 1 ms
     - 240, 165
     - 1,000 of 1,000 (1,000)
     - 0 of 100,000
   * - pilot on a Costas PLL
     - 100
     - magnitude
     - 30 dB-Hz, 1 ms
     - 256, 176
     - 1,000 of 1,000 (1,000)
     - 0 of 100,000

The sign error is 0.079 at 30 dB-Hz and 1 ms and below 10^-15 at 35 dB-Hz
and 10 ms. The target is at least 99% of trials locked on the right
hypothesis within two windows and no false lock. No trial locked on a wrong
hypothesis. 100,000 noise windows bound the false-lock probability below
3.0 x 10^-5 a window at 95% confidence. The script fails when a group misses
either target, and ``--tolerance`` runs every group at another tolerance.

Resets at the top level
-----------------------

Beside ``top_core_reset`` and ``top_fe_reset``, ``top_core_reset_held``
resets the core twice while records flow, once with a DMA burst stalled with
AWVALID high and RVALID held, once with BVALID held. The testbench checks
the valids at the edge before the reset and at its first edge, makes a
write the first access after each reset, and checks what the core reset
leaves: the stream restarts no earlier than the end of the reset, the drop
count holds whole groups and every register is back at its reset value.
``top_fe_reset_held`` holds a DMA burst across a front-end reset, answers
an AXI4-Lite read during it and checks that the receiver time restarts and
that a sample is taken in the first cycle after it.
``top_reset_core_dma`` resets the core twice while the memory holds a W
beat, once on a burst's first beat and once after the first beat was
taken. It checks the reset values and ring pointers, that the first burst
after each reset starts at the ring base, and every later record against
the model.

At every core reset the testbench strikes the records expected before it
off the expected list, so in all three core reset tests a stale record that
arrives after the reset fails the scoreboard.

C/N0 estimate and code lock
---------------------------

``make dumplevel-cn0`` runs the compiled combiner and loop on dumps of the
dump-level generator at 1 ms. It measures the estimate's bias on the mean
ratio of the readings and their spread at 30, 35, 40, 45 and 50 dB-Hz for a
single-lobe and a split-lobe channel (12 channels of 12 blocks of 128 dumps
a level, every sixteenth channel compared with the model field by field),
the false code locks of 16 channels on noise alone over 384 block
decisions, and the code lock losses of 64 AltBOC channels at 45 dB-Hz over
102.4 s of dumps. It fails when a bias exceeds 1 dB. ``combloop_cn0_blocks``
runs 64-dump blocks with 4 dB of hysteresis through an outage in the
combiner and loop testbench.

Corner cases
------------

.. list-table::
   :header-rows: 1

   * - Corner case
     - Tests
   * - an integration boundary inside the last four-sample group of a chunk
     - ``lane_boundary_last_group``, ``top_late_boundary`` (samples 1,023
       down to 1,020 on both bands) and ``top_end_wrap``
   * - reprogramming a channel whose chunk is in flight
     - ``sched_commit_inflight_small``, ``sched_commit_inflight_full``,
       ``top_commit_inflight_1`` to ``top_commit_inflight_3`` and
       ``top_restart_busy``
   * - an aiding write in the same cycle as a loop update
     - ``loop_aiding`` and ``top_track_aid_collide``
   * - a measurement epoch that coincides with a dump
     - ``top_meas_l1``, whose first epoch lies on an integration boundary
   * - a start on an AltBOC side peak
     - ``top_track_side_peak``, ``loop_trials_sidepeak`` and
       ``dumplevel_altboc_pullin``

Coverage
--------

``make coverage`` runs the tests counted in ``dv/coverage_tests.yaml`` in
Verilator builds with line and branch coverage and judges what they
reached. It is one of the CI checks. ``dv/coverage_run.py`` first removes
every result of an earlier run, so each counted line comes from a test of
the same run. It compiles each testbench top with its file lists once
(``dv/coverage_sim.sh --build``), runs the test generators beside the
builds, and starts each simulation as soon as its model and its generator
are done, those with the longest time limits first. Each generator and each
simulation has twice the test's time limit, because an instrumented model
runs slower than the simulator. ``dv/coverage_summary.py`` then merges the
coverage files of the passing tests, prints the figures per unit and in
total and the hit count of every cover point, and lists the lines and
branches that no test reached in ``build/coverage/missed.txt``.
``COVERAGE_JOBS`` sets the number of tests and builds run at once (all
cores by default). Each build compiles with two jobs, except the one whose
tests have the longest time limits in sum, which takes half of
``COVERAGE_JOBS`` because the longest path of the run passes through it. A
compiled model is kept in ``build/coverage_models`` and reused while its
sources are unchanged.

The target fails when a counted test fails or leaves no result, when a
figure is below 90%, when a cover point is not hit, and when a step cannot
run: a missing tool or test list, a build that fails, a crash, a time-out
or a line of a coverage file that cannot be read. Because a failed assertion would stop a
Verilator run before its coverage file is written, the coverage build lets
the run go on to its end and fails the test on the error it printed. Every
variable starts at zero in the coverage build, because Verilator has no
unknown value and a random start would also change testbench state that the
simulator leaves unknown. Starting from a random state is the simulator's
part in ``make test``.

Counted tests
~~~~~~~~~~~~~

Running every test in the coverage build took about 14,000 s of processor
time, more than CI can spend, so the target counts a subset chosen from
measured figures. ``coverage_run.py --all`` runs every test that has a
testbench top and records each test's processor time (generator and
simulation) and each model's build time. ``coverage_summary.py --rank``
then orders the passing tests greedily. A test's cost is its processor time
plus the build of its model, until a test above it has paid for that build.
Tests that hit cover points that no test above them hit come first, the
most new cover points per processor second first. After those, the next
test is the one that adds the most lines and branches per processor second
to the tests above it. The ranking stops at the first test that adds fewer
than 0.1 lines and branches a processor second, and ``coverage_summary.py
--plan`` writes the tests above that point as the counted list. Every other
test is left out with its reason, which the run prints.

The list was last ranked after the rework of the synchronization unit,
from a run limited to the builds that the change touched: the tests counted
before and every ``sync_*`` and ``top_sync_*`` test (80 tests, all passing).
The other tests left out were not run again and keep the reasons of the
last run of every test, which found each adding under 0.1 lines and
branches a processor second to the counted list of that run. A change that moves coverage
between tests is followed by a new ranking. A test added to a ``tests.yaml``
list is reported by the run as not yet ranked until the list is written
again.

The decoder's tests were added to the counted list by hand, without a
ranking run: every decoder unit and top-level test that runs in the coverage
build, 46 in all with the 18 tests of the GF(64) engine, with
``dec_events`` written to reach the cover points of a lost alignment, a
flush during a copy and a row-mask split in a counted test. Five groups are
left out with their reasons in the list: ``dec_e5``,
whose forced symbol link loses one of two items sent in consecutive cycles
in the coverage build; the job path testbench (``dec_job_*``), whose
behavioural engines use threads forked and disabled in always blocks that
the coverage build does not run; the register testbench (``dec_regs_*``),
whose coverage build did not finish compiling in 40 minutes;
``dec_burst``, which added one line and one branch to the others at 559 s
in the coverage build; and the GF(64) bursts ``dec_gf_burst`` and
``dec_burst_full`` for their run time.

.. list-table::
   :header-rows: 1

   * - Tests
     - Names
   * - Counted (94)
     - ``acq_search_abort_search``, ``acq_search_abort_snapshot``,
       ``acq_search_l1_small``, ``acq_search_lost``,
       ``acq_search_random_1``, ``acq_search_saturate``,
       ``code_layout_build``, ``combloop_full_scale``,
       ``combloop_reset``, ``host_commit_checks``, ``host_dma``,
       ``host_dma_decerr``, ``host_dma_error``, ``host_dma_error_held``,
       ``host_forward``, ``host_registers``, ``host_shadow``,
       ``host_staging``, ``host_unmapped``, ``intake_fe_reset``,
       ``intake_limits``, ``intake_resets``,
       ``lane_boundary_last_group``, ``lane_boundary_sample0``,
       ``lane_saturation``, ``lane_sync_follow``, ``lane_sync_toggle``,
       ``loop_aiding``, ``loop_extremes``, ``loop_regs``,
       ``loop_single``, ``loop_split``, ``meas_epoch_random``,
       ``meas_epoch_sideband``, ``meas_mark``, ``meas_pps``,
       ``meas_regs``, ``meas_reset``, ``sched_commit_inflight_small``,
       ``sched_random_small_sideband``, ``sync_reset_traffic``,
       ``sync_search_directed``, ``sync_secondary_bits``,
       ``sync_secondary_streams``, ``sync_symbols_off``, ``top_fe_reset``,
       ``top_intake_sideband``, ``top_reset_core_dma``, and 46 decoder
       tests: ``dec_front_*``, ``dec_ldpc_*``, ``dec_vit_*``,
       ``dec_gf_*`` but ``dec_gf_burst``, ``dec_unit_uncoded``,
       ``dec_unit_core_reset`` and the top-level ``dec_*`` tests but
       ``dec_e5``, ``dec_burst`` and ``dec_link_rate``
   * - Left out, decoder tests that fail or do not build in the coverage
       build, the bursts for their run time, and the two expected failures
       (20)
     - ``dec_e5``, ``dec_job_*``, ``dec_regs_*``, ``dec_burst``,
       ``dec_gf_burst``, ``dec_burst_full``, ``dec_link_rate`` and
       ``dec_unit_link_rate``, each with its reason in
       ``dv/coverage_tests.yaml``
   * - Left out, not yet ranked (5)
     - ``top_gate_two_lane``, ``host_four_quad``,
       ``host_cfg_check_reset``, ``sync_search_score_settings`` and
       ``sync_search_score_window``
   * - Left out, adding under 0.1 lines and branches a processor second to
       the tests above them (179)
     - every other test with a testbench top, each named with its reason in
       ``dv/coverage_tests.yaml``
   * - Left out, no testbench top (the generator is the test) (15)
     - the ``dumplevel_*`` runs and the ``model_*`` tests
   * - Left out, the full-size build, which compiles for over ten minutes.
       Its units are the same modules as in the one-lane build at other
       sizes, and the scheduler runs at full size in its own testbench (5)
     - ``top_full_load``, ``top_full_load_closed``,
       ``top_full_load_sideband``, ``top_full_load_contention``,
       ``top_full_load_job_bound``

Every unit test that once failed only in the coverage build failed on a
testbench fault, now fixed. A testbench drives each handshake port from one
process that lowers the valid before it presents the next queued request,
and reads case fields wider than 64 bits into plain variables, because the
coverage build's Verilator commits two nonblocking writes of one process in
one time step in source order and leaves wide dynamic-array elements read by
``$fscanf`` at zero. ``top_track_outage`` and ``top_track_outage_aided``
pass in the coverage build but need about 480 s of processor time each
there, for 4.9 million core cycles of a mostly idle design.

Figures
~~~~~~~

The figures are taken from the points that Verilator places in the
instrumented RTL. A line is a source line inside a statement block or a
branch arm, and it is reached when a point that spans it was hit. A branch
is an arm of an ``if``, an ``else if`` or a conditional operator, or an
item of a ``case``. Both are counted once for each place in the source, so
a module placed several times or compiled in several builds counts once and
is reached when any of its instances reached it. Code that no counted build
elaborates, such as a generate branch used only at the full size, has no
points and is not in the figures.

The figures cover every file under ``rtl/`` except these, which
``dv/coverage.vlt`` also keeps out of the instrumentation:

.. list-table::
   :header-rows: 1

   * - Files
     - Reason
   * - ``rtl/chk/``
     - checkers and cover points, bound in simulation only
   * - ``rtl/models/``
     - simulation models of the PDK's SRAM macros
   * - ``rtl/acq/rb_acq_twiddle_rom.sv``
     - constant table written by ``rb_acq_twiddle_rom.py``. It is placed in
       every transform stage, and its 2,049 case items in each instance
       made the instrumented model several times larger. The transform
       tests compare every stage's output with the model

Results
~~~~~~~

The figures are those of the coverage step of ``.ci/run`` on a clean clone
of commit 3a44fb3 on an eight-core machine, with every model compiled from
scratch. The run is bound by its longest path, the build of the host unit
testbench (544 s, most of it in one large generated function of the
testbench). On two cores it would be bound by
its processor time, about 22 minutes by that figure; it was not measured
there.

.. list-table::
   :header-rows: 1

   * - Figure (``make coverage``)
     - Result
   * - tests counted
     - 94, every one passing
   * - RTL lines
     - 8,951 of 9,093 (98.4%), of them ``rb_dec`` 2,487 of 2,529 (98.3%)
   * - RTL branches
     - 3,832 of 3,981 (96.3%), of them ``rb_dec`` 1,079 of 1,112 (97.0%)
   * - cover points
     - all 68 hit
   * - processor time
     - 2,596 s
   * - wall time, eight cores
     - 546 s

Every test with a testbench top that passes in the coverage build reached
98.6% of the lines and 96.1% of the branches together in the ranking run
before the decoder, so the tests left out then added about 0.1 and 0.2
points. The library unit has the
lowest line figure (88.4%) because ten of its eleven missed lines are the
RAM wrapper's macro-shape function (``rb_ram_sp.sv``), which runs at
elaboration only.
``build/coverage/missed.txt`` lists the lines and branches that no counted
test reached.

Cover points
~~~~~~~~~~~~

The cover points are concurrent cover properties in modules of their own
(``rtl/chk/rb_cover_*.sv``), bound into the units by
``rtl/chk/rb_cover_bind.sv`` on signals of the units. ``dv/coverage_sim.sh``
adds ``rtl/chk/cover.f`` to every coverage build that holds the shared
package, and a bind whose unit is not in a build is ignored. The summary
reads the labels from the cover modules, so a new cover property is
required as soon as it is written.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bound in
     - Hit when
   * - ``c_boundary_last_group``, ``c_boundary_last_sample``,
       ``c_boundary_first_sample``
     - ``rb_lane``
     - a dump leaves with its boundary at samples 1,020 to 1,023, at sample
       1,023, or at sample 0
   * - ``c_commit_in_flight``, ``c_restart_in_flight``,
       ``c_stop_in_flight``
     - ``rb_sched``
     - a COMMIT, START or STOP is accepted for a channel whose chunk is in a
       lane
   * - ``c_aid_rate_meets_update``, ``c_aid_ctl_meets_update``
     - ``rb_loop_regs``
     - an AID_RATE or AID_CTL write of a channel is offered in the cycle in
       which the loop takes that channel's discriminator set
   * - ``c_epoch_on_dump``
     - ``rb_meas_latch``
     - a channel record whose code wrapped into epoch 0 less than one
       sample's code advance before the instant, that is an epoch on the
       member's integration boundary
   * - ``c_epoch_after_wrap``
     - ``rb_meas_latch``
     - a channel record with a code wrap before the instant, off the
       boundary
   * - ``c_side_peak_start_settled``
     - ``rb_loop``
     - a split-lobe channel settles into subcarrier mode after a start whose
       first code-only update saw the envelope discriminator at a quarter of
       full scale or more, about a third of a chip for AltBOC, where the
       split correlator has its first side peak
   * - ``c_settle_pll``, ``c_settle_subcarrier``
     - ``rb_loop``
     - a closed update moves a channel from code-only mode to its tracking
       mode
   * - ``c_code_only_held``, ``c_pll_tracking``,
       ``c_subcarrier_tracking``, ``c_fll_held``, ``c_coast_held``
     - ``rb_loop``
     - a closed update keeps the mode
   * - ``c_lock_lost_to_fll``, ``c_lock_lost_to_coast``
     - ``rb_loop``
     - a closed update leaves the tracking mode for frequency lock or coast
   * - ``c_frequency_lock``
     - ``rb_loop``
     - a closed update returns from frequency lock to the tracking mode
   * - ``c_fll_to_coast``, ``c_coast_to_fll``
     - ``rb_loop``
     - a closed update moves between frequency lock and coast
   * - ``c_coast_timeout``
     - ``rb_loop``
     - a coast times out to code-only mode
   * - ``c_side_peak_step``, ``c_side_peak_limit``
     - ``rb_loop``
     - a side-peak event steps the subcarrier offset, or brings
       ``sp_events`` to ``sp_limit`` and returns the channel to code-only
       mode
   * - ``c_open_update``
     - ``rb_loop``
     - an update of a channel with its loop open leaves in ``MODE_OPEN``
   * - ``c_aiding_on``, ``c_aiding_off``
     - ``rb_loop``
     - aiding switches on or off at a closed update
   * - ``c_record_dump``, ``c_record_meas``, ``c_record_symbol``,
       ``c_record_acq``, ``c_record_dec``
     - ``rb_host_ring``
     - a record of each kind is admitted into its host ring
   * - ``c_record_dropped``
     - ``rb_host_ring``
     - a record is dropped at admission
   * - ``c_axil_write_slverr``, ``c_axil_read_slverr``
     - ``rb_host_regs``
     - a register write or read is answered SLVERR (the register port
       answers no DECERR)
   * - ``c_dma_slverr``, ``c_dma_decerr``
     - ``rb_host_ring``
     - a DMA write response SLVERR or DECERR stops a running ring
   * - ``c_core_reset_in_traffic``
     - ``rb_top``
     - the core reset is asserted alone while channels run
   * - ``c_core_reset_in_dma``
     - ``rb_top``
     - the core reset pin falls after an edge at which a DMA address or
       data beat was offered (the block drops its valids with the pin)
   * - ``c_fe_reset_in_traffic``
     - ``rb_top``
     - the front-end reset is asserted alone while samples arrive
   * - ``c_host_access_after_core_reset``,
       ``c_host_access_core_released``
     - ``rb_top``
     - an AXI4-Lite request is offered in the first cycle after the core
       reset pin, or the synchronized core reset, is released
   * - ``c_samples_after_fe_reset``, ``c_samples_fe_released``
     - ``rb_top``
     - a sample is offered in the first cycle after the front-end reset
       pin, or the synchronized front-end reset, is released
   * - ``c_window_lock_signed``, ``c_window_lock_magnitude``
     - ``rb_sync_search``
     - a signed search, or a search on magnitude, ends with a lock and
       leaves a result
   * - ``c_lock_after_result_waited``
     - ``rb_sync_search``
     - a lock is applied from a result whose write was held for a cycle
       because the pipeline looked a result up in the same cycle
   * - ``c_request_replaced``
     - ``rb_sync_search``
     - a window completes while the channel's previous request is still
       queued, and replaces it
   * - ``c_search_dropped``
     - ``rb_sync_search``
     - a start initialization or settings change drops the channel's
       search while the engine works on it
   * - ``c_settings_flush``
     - ``rb_sync_step``
     - a set of a running channel changes its synchronization settings,
       which clears its state and sends a flush item
   * - ``c_epoch_move_secondary_grid``
     - ``rb_sync_step``
     - an aligned channel in secondary mode finds its boundary off the
       symbol grid and moves the epoch count
   * - ``c_symbols_both_streams``
     - ``rb_sync_step``
     - one update completes a symbol on stream 0 and on stream 1
   * - ``c_commit_refused_sync``
     - ``rb_host_regs``
     - a commit is refused with ``CFG_ERR_SYNC``
   * - ``c_dec_aligned_by_pattern``, ``c_dec_inverted_frame``
     - ``rb_dec``
     - a job is taken from a stream aligned by its pattern in the normal
       sense, or from an inverted frame
   * - ``c_dec_confirm_failed``
     - ``rb_dec``
     - a candidate's pattern is missed when it is confirmed
   * - ``c_dec_alignment_lost``
     - ``rb_dec``
     - a stream loses its alignment after ``miss_limit`` misses
   * - ``c_dec_overrun_drop``
     - ``rb_dec``
     - a frame is dropped by an overwrite or a full queue
   * - ``c_dec_flush_in_copy``
     - ``rb_dec``
     - a commit or a flush item reaches the stream whose job is in its copy
   * - ``c_dec_ldpc_fail``
     - ``rb_dec``
     - an LDPC codeword ends at ``iter_limit`` with a non-zero syndrome
   * - ``c_dec_slip``
     - ``rb_dec``
     - a continuous stream toggles its pair phase
   * - ``c_dec_mask_split_second``
     - ``rb_dec``
     - codeword 1 of a section split by a row mask leaves its record
   * - ``c_dec_continuous_window``
     - ``rb_dec``
     - a continuous window leaves its record
   * - ``c_dec_gf_zero_syndrome``
     - ``rb_dec``
     - a GF(64) codeword ends with a zero syndrome
   * - ``c_dec_gf_fail_at_limit``
     - ``rb_dec``
     - a GF(64) codeword ends at ``iter_limit`` with a non-zero syndrome
   * - ``c_dec_gf_mask_split_pair``
     - ``rb_dec``
     - codeword 1 of a section split by a row mask leaves its record, with
       both codewords on GF(64) slots

The decoder's cover module ``rtl/chk/rb_cover_dec.sv`` is listed in
``rtl/chk/cover.f`` and bound in ``rtl/chk/rb_cover_bind.sv`` with the others.

Mutants
-------

``dv/mutants/table.csv`` holds one-line faults in the RTL, each with its old
and new text and the test that must kill it. These are deliberate test bugs,
applied only to a copy of the repository. ``dv/mutants/mutants.py run``
applies each row to its own copy and runs the row's test there. A failing test
kills the row, while a build error or a wall-clock time-out does not (the
testbench's cycle watchdog does). A unit's rows run in CI (``make
mutants-ci``) once the unit is listed in ``dv/mutants/enabled.txt``, which
lists every unit.

Rows are drawn by ``mutants.py draw`` with ``shuf`` from a fixed random
source, and each line's fault is chosen from a fixed list of operators. The
candidate lines of a unit are those that can take a fault. Generated tables
are left out. A line counts as control logic when it lies in a reset branch
or names a condition, state, handshake or enable, and half of each unit's
rows, rounded up, are control rows (``--control`` sets the number in a
draw). A unit's
share is its part of 80 rows in proportion to its candidate lines, and every
unit must hold at least its share. A later draw takes the lines added since
the previous draw (``--since``), and a unit below its share then gets rows
from all of its candidate lines until it reaches it. The table is committed
before any run, and rows are only added. A row leaves only when its mutant
does not build or its line is gone. ``mutants.py relocate`` follows a moved
line, also into another module of its unit, and where the old text occurs
more than once in a file the RTL diff since the table's last commit decides
which copy is the row's line. A row whose line was only restyled, with no
change of logic, keeps its id and operator, and its old and new text are
rewritten to the line's new text. Where the restyled statement was wrapped,
the row names the line that holds its fault. The rows M015, M016, M020 and
M055 were rewritten this way when the widths of the lane and the code
generator were named.

.. list-table::
   :header-rows: 1

   * - Unit
     - Candidate lines
     - Share of 80 rows
     - Rows
     - Control rows
   * - intake
     - 155
     - 3.7
     - 6
     - 3
   * - ring
     - 61
     - 1.5
     - 4
     - 2
   * - sched
     - 228
     - 5.4
     - 9
     - 5
   * - lane
     - 276
     - 6.6
     - 11
     - 6
   * - code
     - 212
     - 5.1
     - 8
     - 4
   * - comb
     - 213
     - 5.1
     - 11
     - 6
   * - loop
     - 172
     - 4.1
     - 9
     - 5
   * - host
     - 332
     - 7.9
     - 13
     - 7
   * - acq
     - 326
     - 7.8
     - 12
     - 6
   * - meas
     - 214
     - 5.1
     - 8
     - 4
   * - sync
     - 215
     - 5.1
     - 8
     - 4
   * - dec
     - 947
     - 22.6
     - 32
     - 16
   * - total
     - 3,351
     - 80
     - 131
     - 68

The candidate lines are counted in the present RTL. Every unit holds at
least its share. The ring, combiner and loop hold more, because rows are
never removed and the loop's earlier rows were mostly control rows, so two
datapath rows were added to it. The latest draw took one datapath row from
the new lines of the lane, code generator and loop each (M083 to M085),
then rows from the scheduler, code generator, host, acquisition and
synchronization units up to their shares (M086 to M094), and then the two
loop rows (M095, M096). When the synchronization unit was rewritten, its four
rows M041, M042, M093 and M094 left with their lines, and eight rows were
drawn from its new lines (M097 to M104), then one from the new lines of the
lane, the combiner and the host each (M105 to M107).

The combiner row M022 (``if (ctx_q[StageWrite].split) begin``, in
``rb_comb_calc.sv``) is gone. Its line was deleted when the split-lobe
combination was rewritten, which moved the choice between split and single
dumps into the operand selection of ``rb_comb.sv`` as different lines, and
the module split that followed found no copy of it. No RTL file holds that
line. The synchronization row M040 and the loop row M044 left for the same
reason.

The host row M028 (``else ring_rearm_q[ring_sel] <= 1'b1;``, in
``rb_host_global.sv``) left with its line when the fifth ring made the ring
registers select their ring by comparison, and M108 was drawn from the
host's new lines in its place. The decoder row M119 (``scaled =
{p2_q.op.magnitude, 1'b0};``, in ``rb_dec_front.sv``) left with its line
when the scaling was changed to round with a weight from the mean's second
bit, and M127 was drawn from the front end's new lines in its place. It is
killed by ``dec_front_none``.

The decoder's share, 18 rows, was drawn from all of its candidate lines
(M109 to M126, nine control rows), and each row names the unit testbench of
the sub-unit that holds its line. Fourteen rows were drawn from the lines
of the GF(64) engine (M128 to M141, seven control rows), each run against
``dec_gf_random`` but M140, whose line cuts a row of a faulty list and
which runs against ``dec_gf_faulty_list``. M134 drops the reset of the
engine's output bit address (``output_addr_q``). The decide state clears
the address before every output, so its reset value never reaches the
ports. The engine's checker therefore asserts (``a_control_reset``) that
every control register of ``rb_dec_gf`` that has a reset holds its reset
value in each cycle that follows a cycle in reset, the first cycle after
reset included. These registers are the state, the fetch flags
(``fetch_active_q``, ``row_closed_q``), the valids of the fetch and read
stages (``f1_valid_q``, ``a_valid_q``, ``b_valid_q``), the iteration and
row counters (``iteration_q``, ``first_iteration_q``, ``row_q``), the
output counters (``output_symbol_q``, ``output_bit_q``,
``output_addr_q``) and the result valids (``bit_valid_q``,
``done_valid_q``). The registers of the engine's sub-units are not
covered by it. Every test starts the design from a random state, so
``dec_gf_random`` fails the assertion on M134. The fourteen engine rows
were run again with the assertion in place, and each is killed by its
test. The draw made the engine's testbench fail on a job-buffer read
outside the codeword (M141) and on a host access or a codeword that hangs
(M130), and added a checker of the syndrome pass's row cut (M140). Its row
M119, in the scaling, left with its line when the scaling was changed to
round, and M127 was drawn from the new scaling lines in its place.

Every row is killed by its test except five survivors. Three are proved
equal to the unchanged RTL and listed in ``dv/mutants/proved.txt``.
``tools/mutant_equiv.sh ROW`` proves a row by comparing the synthesized
mutant with the reference of its unchanged module, and ``mutants.py run
--proofs`` repeats the proof of every proved row that survives. The other
two are waived in ``dv/mutants/waived.txt``, which allows at most two rows,
each with its reason. The run reports proved and waived rows apart.

.. list-table::
   :header-rows: 1

   * - Row
     - Line
     - Outcome
     - Reason
   * - M063
     - ``rb_loop_calc.sv``, rounding addend, ``>`` made ``>=``
     - proved
     - The only added case, a shift equal to ``GainUnity``, writes bit -1,
       which lies outside the addend and is dropped.
   * - M082
     - ``rb_meas_latch.sv``, carry cast to ``CHIP_IDX_W - 1`` bits
     - proved
     - The cast carry bit keeps its value, and the sum takes its width from
       ``s6_idx_q``.
   * - M121
     - ``rb_dec_ldpc_row.sv``, magnitude cap, ``>`` made ``>=``
     - proved
     - A magnitude equal to the cap is replaced by the cap, which is the
       same value.
   * - M086
     - ``rb_sched_ctx.sv``, ``read_valid_q`` reset to 1
     - waived
     - A job is sent only when the first cycle after reset finds
       ``read_step_q`` at the last step, which needs a one-cycle reset. The
       core reset synchronizer holds the scheduler's reset for at least two
       cycles, even after a pin pulse shorter than a clock period, so
       ``read_step_q`` has followed ``step_q`` to the first step, and only
       job fields that every job read rewrites are changed. The proof script
       cannot build the scheduler context, whose RAMs are macros, and a
       proof would need the reset length as an assumption.
   * - M105
     - ``rb_lane_dp.sv``, output bank taken at the last group, condition
       inverted
     - waived
     - The issue stage gives every group of a pass, and every cycle it waits
       between them, the pass's bank and changes the bank only after the
       pass's last group, so the stage one cycle behind the last group holds
       the same bank. The datapath alone allows any bank on any group, so
       the module proof finds the mutant different.

M092 makes the search sequencer count its idle frames up, so every gap and
the final flush last four frames instead of two. The results do not change,
only the search time, so ``acq_search_time_l1_small`` bounds the CYCLES
register of the small L1 search by the snapshot time (D x WORDS words at one
ring word every 40 cycles), the search time of the acquisition architecture
(Search time) and one frame of 8,192 cycles for the code load and the
pipeline. That bound is 102,400 + 139,264 + 8,192 = 249,856 cycles. The
search reads 241,787, and M092 307,323. M093 and M096 are killed by tests
that reach their lines (``sync_secondary_costas``, ``loop_extremes``).

``make mutants-ci`` runs the rows of every unit listed in
``dv/mutants/enabled.txt``, which now lists them all, four at a time. The
longest row is M047, whose test ``combloop_split`` runs for about two
minutes.

Intake conditioning at the top level
------------------------------------

``dv/model/intake.py`` models one conditioning path bit for bit from the
intake section. The top-level intake cases (``dv/tests/top/gen_intake.py``)
add tones, pulses, a DC offset or a level step to the analog values before
the front end's quantizer, condition the port codes with the model, and take
the expected dump records from the lane model over the conditioned samples.
The registers are written with CTRL last before the first sample, so each
notch starts from its preset and the gain word from the AGC preset. After
the samples stop, one held status read set (histogram, AGC status, blank
count, notch zeros and DC estimates) is compared with the model's state.
The figures (tone suppression and the change of the channel's C/N0 reading
against the same channel with no tone and the chain at rest) come from the
model, whose samples the records prove bit for bit, and ``make intake``
prints them. The AGC cases run open loop, because the testbench feeds no
gain back to the RF path, so they check the control law window by window
rather than a settled level.

``top_intake_blank_duty`` blanks pulses at a 50% duty cycle on the L1 port
(the generator checks that every pulse sample is blanked). The tracking
channel's records, C/N0 included, match the model bit for bit, and the
ring's samples, read back through an acquisition snapshot, are summed by
the testbench and compared with the model. Their mean must lie within
``(1 + 5 sigma sqrt(N)) / N`` of zero on I and on Q, where ``N`` counts the
samples and ``sigma`` is the level spread of the unblanked ones, because
blanked samples alternate between the two smallest levels. The C/N0 loss
against the same channel without pulses, from closed estimate blocks of the
model, must lie between 2 and 5 dB.

Measurement at the top level
----------------------------

``dv/model/meas.py`` forms the channel and epoch records of the
measurement section from the job that the lane model runs for the chunk
holding the epoch instant. A test places its periodic epochs at known tick
offsets from a stream's origin: the testbench reads the origin registers
and writes NEXT as origin plus offset, so the instants are exact in stream
time. Channel records are compared bit for bit, epoch records with their
absolute instant masked, and each record is matched to the first open
expected record of its channel and kind, because the order between
channels follows the lanes.

``top_meas_fe_reset`` resets the front end while an epoch waits for its two
members. Both must report absent and PERIODIC must clear, and the channels
are then restarted and measured from the new origin.
``top_meas_track`` measures an AltBOC channel tracking in subcarrier mode,
whose fine delay carries a nonzero subcarrier offset.

Full load
---------

``top_full_load`` runs the full build (8 lanes, 48 L1 and 32 E5 channels)
with every channel split into two lobe streams for 10 ms of samples, 4.1
million core cycles, with an L1 acquisition snapshot and search started
beside it. The L1 channels track sine-phased BOC(1,1) on 32 RAM codes and
the E5 channels AltBOC on 32 LFSR codes, channels that share a code sitting
at least 16 chips apart, and every band's first integration boundaries fall
in one chunk, the worst burst of updates. A monitor bound to the lanes and
the scheduler records the least ring slack at every lane read, the time from
the start of the job that passed a boundary to the written update (an upper
bound of the boundary-to-update time), and any chunk skipped or repeated.
Two channels are compared with the model bit for bit, and every other record
must keep its channel's sequence and show a prompt above a quarter of the
model's weakest, which a lane reading another channel's code or phase
cannot reach. ``make fullload`` prints the figures.

``top_full_load_closed`` runs the same load with every loop closed. The
split channels settle at their first dump and track in subcarrier mode with
the PLL on, the first boundary bursts of both bands fall in one chunk at the
same time, and every channel's loop mode is read back at the end. Every
channel writes symbol records, and the settings differ from channel to
channel so that symbols, locks and moves are written under the load.

.. list-table::
   :header-rows: 1

   * - Channels
     - Signal and loop
     - Symbol timing
   * - even L1 channels
     - alternating data bits of two or four epochs on the code, Costas PLL
     - by histogram with ``Wb`` of 1 or 2, locked within the first few
       bits
   * - odd L1 channels
     - a 25-chip secondary code on both lobes, code 0 started at its index
     - from the secondary phase, symbols of one or five epochs from the
       first edge
   * - L1 channels 28 to 31
     - BOC(2,2) on 511-chip codes (0.25 ms epochs), secondary codes of 4,
       8, 16 and 20 chips, the lane's index 2, 5, 11 and 0 chips behind
     - a search with ``W`` = 16, on magnitude behind a Costas PLL except
       for the 20-chip code, which is signed from the right index, then
       the secondary lock, its move and symbols from the secondary phase
   * - E5 channels
     - secondary codes of 20, 25 or 100 chips on both pilots, code 2
       following code 0, both started at their index
     - from the secondary phase, one stream or both lobes' streams
   * - E5 channels 54, 62, 70 and 78
     - as above with two-epoch integrations started one epoch off the
       symbol grid
     - an epoch move at the first boundary, then symbols of both lobes

A searching pilot is tracked by a Costas PLL, because its prompt wiped at
the wrong index changes sign from epoch to epoch and a four-quadrant PLL
would follow those steps. The short codes of the searching channels are
chosen so that a window of clean signs locks on the right hypothesis from
every start index with a margin of one sign error. Channels 29 and 54 are
compared with the model bit for bit, their symbol records included. Every
other channel's symbol ring records must keep its sequence, and their count
must reach the least that the generator works out from the signal: the
symbols completed by the integrations that end at least 16 chunks before the
end of the run, after the lock or the move where there is one, and one event
record for every histogram and searching channel. The testbench prints the
count of each channel. The symbol ring is read at the end of the run. The
results table of the README takes its full-load figures from this run, in
which 451 symbol and 26 event records were written.
``top_full_load_sideband`` runs the open-loop load with the
E5 channels on the two sideband streams.

``top_full_load_contention`` loads the ring and code servers as hard as the
specification allows, over 0.75 ms of tracking. Every channel of the full build
is split, so all eight lanes take two-pass jobs of both bands from the start,
with the E5 band on the full band, whose ring has the highest read rate. The
L1 lobes read a pilot and a data code from the code RAM (30 codes), and the
E5 lobes an LFSR pilot and a 10,230-chip data code from the code RAM, so
windows of both generators meet. Every code the lanes read has a secondary
code, so each window makes all six secondary reads. An E5 acquisition
snapshot (decimation 12, 3,072 ring words) runs beside the load, followed by
its search of a RAM code. Meanwhile the host writes code RAM words that hold
no code, as the specification allows during tracking, one word for every
AXI4-Lite write through the window's last register (about 46,000 words in
the run). Both bands' first boundary bursts fall in one chunk. The run checks
what ``top_full_load`` checks, over the 80 dump records of the bursts, and
the acquisition record's header. ``top_full_load_job_bound`` runs the same case
and also holds every lane job to the worst-case job, as below.

Lane job span
~~~~~~~~~~~~~

The scheduler dispatches each chunk against its deadline less one
worst-case job of 544 core cycles (``WORST_JOB_CYCLES``), the time allowed
from a dispatch to the chunk's last ring read. ``rb_lane_job_chk``, bound to
every lane in the top-level builds only, measures the span of each job. A
span starts when the lane takes the job or, if the job ahead in the lane
still has ring words to come, when the last of them arrives. It ends with
the response to the job's own last ring word. The lane requests ring words
in job order, so the spans of one lane follow each other and never overlap.
The writeback is not taken as the end, because it follows the last ring read
by the drain of the datapath and has no bearing on the ring deadline.

A job taken while the job ahead still reads is queued, and its set-up and
first chip window overlap the job ahead. A job taken by an idle lane also
spends its set-up (24 cycles to its chip request) and the wait for the first
beat of its chip window inside its span. The checker asserts that the span
of every job, queued or taken idle, is at most 544 cycles, and
``top_full_load_job_bound`` also checks the longest span of each lane at the
end of its run. At the end of every top-level test each lane's checker
prints its job count, its longest queued span, its longest span of a job
taken idle and its longest time from a job's acceptance to its writeback.

.. list-table::
   :header-rows: 1

   * - Test
     - Longest queued span
     - Longest span taken idle
   * - ``top_split`` (one lane, two RAM codes a pass)
     - 256 cycles
     - 524 cycles
   * - ``top_acq_load`` (two lanes, two RAM codes a pass)
     - 512 cycles
     - 530 cycles
   * - ``top_full_load``, ``top_full_load_closed``
     - 513 cycles
     - 528 cycles
   * - ``top_full_load_sideband``
     - 512 cycles
     - 519 cycles
   * - ``top_full_load_contention``
     - 524 cycles
     - 537 cycles
   * - ``top_full_load_job_bound``
     - 514 cycles
     - 538 cycles

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks of ``dv/formal``, three at a time
and each under a wall-time limit of ten minutes (``FORMAL_JOBS`` and
``FORMAL_TIMEOUT``). A task passes only when SymbiYosys reports PASS, so a
failed, undecided or cut-off proof fails the target. Every harness resets
the design in its first cycle and states its environment as assumptions. A
bounded proof holds for every input sequence up to its depth from reset, and
each harness has cover points or an assertion of its own that show the
depth reaches the case that matters. Every property but the lane's bounds is
also a concurrent assertion in a bound checker, so each simulation checks it
at full size. The lane's bounds hold only for the harness's servers, and the
lane job checker checks the worst-case job against the real servers instead
(see "Lane job span").

The table gives each task as measured in one ``make formal`` run, which took
6 min 3 s of wall time with three tasks at a time on a machine shared with
other jobs. Depth counts cycles from reset (steps of the two clocks for the
sample FIFO).

.. list-table::
   :header-rows: 1

   * - Task
     - Design and size
     - Property
     - Engine
     - Depth
     - Time
   * - ``sched:bmc``
     - ``rb_sched``, 2 lanes, 4 channels
     - exclusive channel ownership
     - smtbmc, bitwuzla
     - 28
     - 50 s
   * - ``sched:free``
     - the same, selection tree cut
     - exclusive channel ownership for any pick
     - smtbmc, bitwuzla
     - 28
     - 44 s
   * - ``sched:cover``
     - ``rb_sched``, 2 lanes, 4 channels
     - a dispatch is reached
     - smtbmc, bitwuzla
     - 17
     - 27 s
   * - ``sched:free_cover``
     - the same, selection tree cut
     - a stale pick meets a ready lane
     - smtbmc, bitwuzla
     - 26
     - 56 s
   * - ``sched:commit``
     - ``rb_sched``, 2 lanes, 4 channels, selection tree and chunk checks cut
     - pending commit written within 28 cycles of its channel leaving the lanes
     - abc bmc3
     - 120
     - 50 s
   * - ``sched:commit_cover``
     - the same
     - a commit written behind both lanes' writebacks
     - smtbmc, yices
     - 40
     - 116 s
   * - ``pick:prove``
     - ``rb_sched_pick``, 16 channels
     - node invariants of every stage
     - smtbmc, bitwuzla, k-induction
     - unbounded
     - 59 s
   * - ``pick:top``
     - ``rb_sched_pick``, 80 channels, levels 0 to 2
     - node invariants of the top three levels
     - smtbmc, bitwuzla, k-induction
     - unbounded
     - 52 s
   * - ``pick:cover``
     - ``rb_sched_pick``, 16 channels
     - the last channel wins
     - smtbmc, bitwuzla
     - 12
     - 3 s
   * - ``dec_queue:bmc``
     - ``rb_dec_queue``, 4 entries, one tracked job of any arrival
     - jobs leave in their order of arrival, none lost or duplicated beyond
       the counted full-queue drops and the drops of overwritten and flushed
       jobs, and an abort only for the job in its copy
     - smtbmc, bitwuzla
     - 24
     - 412 s
   * - ``dec_queue:cover``
     - the same
     - the tracked job is taken behind a full queue, dropped at the head as
       flushed and as overwritten, and in its copy when the queue is full
     - smtbmc, bitwuzla
     - 24
     - 3 s
   * - ``dma:bmc``
     - ``rb_host_dma``, ring of 4 beats, 2 bursts outstanding
     - ring accounting, record order, whole records
     - abc bmc3
     - 27
     - 47 s
   * - ``dma:progress``
     - the same
     - every burst answered by its deadline
     - abc bmc3
     - 30
     - 3 s
   * - ``dma:cover``
     - the same
     - drops, a full ring, a record after a drop (reached at step 35)
     - smtbmc, bitwuzla
     - 36
     - 47 s
   * - ``split:bmc``
     - ``rb_lane_dp``, chunk of 2 groups
     - split point and wrap offset
     - abc bmc3
     - 12
     - 38 s
   * - ``split:cover``
     - the same
     - boundaries in the first and last group
     - smtbmc, bitwuzla
     - 12
     - 7 s
   * - ``split:finish``
     - ``rb_lane_finish``
     - closed and opened integration sums
     - smtbmc, bitwuzla
     - complete
     - 12 s
   * - ``lane:bmc``
     - ``rb_lane``, chunk of 16 groups
     - job written back within 120 cycles
     - abc bmc3
     - 140
     - 73 s
   * - ``lane:step``
     - ``rb_lane``, full chunk
     - a group in every cycle of a pass from its second word on
     - smtbmc, yices, k-induction
     - unbounded
     - 26 s
   * - ``lane:step_cover``
     - the same
     - a group past the first word of a pass
     - smtbmc, yices
     - 46
     - 88 s
   * - ``afifo:bmc``
     - ``rb_afifo``, 4 words, two clocks
     - every word once and in order
     - smtbmc, bitwuzla
     - 48
     - 103 s
   * - ``afifo:cover``
     - the same
     - the fifth word is reached
     - smtbmc, bitwuzla
     - 48
     - 30 s

Scheduler ownership
~~~~~~~~~~~~~~~~~~~

The scheduler harness takes two lanes and four channels, free host commands,
loop answers and ring counts that only grow, and lanes that hold one job
from its handshake to its writeback. It proves that no job goes to a lane
while another lane holds its channel (``rb_sched_chk``). With the real
selection tree a pick is at most three cycles old at this size, which is too
short for a stale pick to meet a free lane. The ``free`` task therefore cuts
the tree's two outputs (``cutpoint``), so that the pick may name any channel
in any cycle, which covers the eight-cycle window of the 80-channel tree and
any other. The tree's own proof below limits the pick to a real channel,
which the harness assumes. The ``free_cover`` task reaches a pick of a
channel that a lane holds while a lane is ready for a job at cycle 7, a
first dispatch at cycle 15 and a second lane's job while the first is held
at cycle 22. The ``cover`` task reaches a first dispatch through the real
tree at cycle 16. A writeback
that a lane offers is held until the scheduler takes it, as the lane
checker requires; the scheduler lands a writeback one cycle after offering
ready, so a harness lane that withdrew its offer would be a false failure.

Selection tree
~~~~~~~~~~~~~~

The selection tree is proved stage by stage. For every node the harness
asserts one invariant: a valid node holds a channel of its subtree that was
eligible when the leaves were loaded, Levels - level + 1 cycles earlier,
with its key of then, and a tagged channel (any fixed channel) that was
eligible then in the subtree makes the node valid with a key no later than
the node's. The keys in flight are assumed to lie within a quarter of the
key range of a window origin, which the two's-complement comparison needs.
In ``pick:prove`` k-induction of depth 2 assumes every invariant in one
cycle and proves it in the next, so each node's invariant is proved from
those of its two children and the leaves' from the inputs. This task runs at
16 channels (four levels), because the whole tree at 80 channels is too
large for the solver within the target's time limit.

The ``pick:top`` task runs the same harness at the full 80 channels (128
leaves, seven levels) for the top three levels (0 to 2). There the
invariants of level 3 are assumed, each for the previous cycle only, and
every invariant of levels 0 to 2 is proved by k-induction of depth 1.
Because an assumption only speaks of the cycle before the one proved, no
invariant rests on itself, and the first cycle in which any invariant failed
would contradict one of the proofs.

The two tasks together cover the 80-channel tree. A node's step, from its
children's invariants in one cycle to its own in the next, involves only its
own subtraction and multiplexer, the channel range of its subtree and the
tagged channel's history, never the size of the tree. At 80 channels every
node that covers both channels and padding leaves (channels 80 to 127, whose
leaves are never valid) lies in levels 0 to 2, because 80 is a multiple of
16, and ``pick:top`` proves those levels at full size. A node of levels 3 to
6 covers 16, 8, 4 or 2 leaves, either all of them channels or all padding.
The first kind takes the same step as a node of levels 0 to 3 of the
16-channel tree, with any keys inside the window, either child valid or not
and the tagged channel in either subtree or in neither, which ``pick:prove``
covers. A node of the second kind is never valid, and its invariant holds
trivially. The leaves' invariants follow from the inputs at any size. The
80-channel pick is therefore a channel that was eligible eight cycles
earlier, with the earliest key among those eligible then.
``rb_sched_chk`` checks the root's form of the invariant in every
simulation of the full tree.

Host ring and DMA
~~~~~~~~~~~~~~~~~

The DMA harness takes ``rb_host_dma`` with one ring of four beats, an
eight-beat FIFO, two bursts outstanding and one-beat records from two
channels, each numbered per channel and tagged in every beat. A ring of four
beats holds three beats of records, so the first burst can fill it. The bus
holds back AWREADY, WREADY and each write response for at most two cycles,
and the host frees everything written or nothing. One tagged record (any
channel and sequence number) is followed from its first beat. The ``bmc``
and ``progress`` tasks prove that

* every burst is written where the previous one ended, the write index
  shows exactly the acknowledged beats, and the beats issued but not read
  never exceed the ring's size less one;
* the write data carries whole records, with the beats of a record in order
  and never mixed with another;
* the tagged record leaves at most once, only if it was admitted, and
  before any later record of its channel unless it was dropped and counted;
* the records sent less those delivered and dropped never fall below zero
  or exceed what the FIFO, the burst in forming and the bursts outstanding
  can hold;
* every burst is answered by a deadline set at its AW of 12 cycles plus 3
  cycles for each beat still to be written ahead of it and its own.

The ``bmc`` task runs to a depth of 27 cycles, which takes in the issue
pointer's first wrap, and ``progress`` to 30. The cover task reaches a
dropped record at cycle 6, a full ring holding the tagged record at 16, a
record of the tagged channel written after the tagged one was dropped at 17
and the issue pointer's wrap at 26. At this size a burst may run past the
ring's end, which a ring of 4 KB or more never allows, and the properties
proved do not depend on where a burst lands. The combiner's numbering of a channel's records is not part of the
proof. ``rb_host_ring_chk`` checks the accounting in simulation, and
``rb_host_chk`` checks whole records, the order of each channel's dump
records within a generation, and the deadline while one ring alone has
bursts out on a bus that keeps every wait within two cycles.

Lane split
~~~~~~~~~~

The split harness takes ``rb_lane_dp`` with one pass of zero sample codes,
zero carrier phase and all-zero chips. A chunk is cut to two groups at the
group counter: group 0, then group 255, the last group of a full chunk. The
code rate (up to the loop's limit of 2^30 + 2^16), the fractional code
phase, the wrap limit and the boundary flag are free, the phase and rate in
steps of 2^-10 chip, the resolution of the tap offsets. A wide accumulator
of the prompt's chip position gives the side of each sample. The harness
proves that every group leaves stage 6 with the samples from the first one
past the epoch on marked for the opened integration when the pass has a
boundary and every other sample marked for the closed one, and that the
pass result comes after the chunk's last group and reports the first sample
past the epoch as the wrap offset. Stage 7 adds each sample's term to
exactly one of the two group sums, the two arms of one selection, which the
proof takes as read. The cover task reaches a boundary inside the last
group and one inside group 0, both at cycle 11, within the depth of 12.

The ``finish`` task proves ``rb_lane_finish`` for any sums and results: with
a boundary the dump takes the running sums plus the closed part and the
writeback the opened part, and without one the writeback takes the running
sums plus the chunk. Together the two tasks give the rule that every sample
of an active stream is accumulated exactly once per integration at the
chunk's split. ``rb_lane_dp_chk`` and ``rb_lane_chk`` check both in
simulation.

Lane completion
~~~~~~~~~~~~~~~

The lane harness takes ``rb_lane`` with one job offered from reset and
every server around the lane (ring words, code windows, writeback and dump)
holding back for at most two cycles at a time. The set-up results are cut
to free values, so the bounds hold whatever the integration boundary is.

In ``lane:bmc`` a pass is cut to 16 groups at the lane's counters (groups 0
to 7 on ring word 0 and groups 248 to 255 on word 31). The proof shows that
the job is taken within 8 cycles and offered back as a writeback within 120
cycles of its acceptance, split or not, to a depth of 140 cycles, which
covers the job from reset to its writeback. The cut keeps the groups next to
every pass boundary and leaves out words 1 to 30 of each pass.

``lane:step`` covers those words on a full chunk. It proves by k-induction
of depth 16, so for every reachable state, that within a pass each of groups
1 to 7 issues within 5 cycles of the one before and that from group 8 on a
group issues in every cycle. The ring word buffer therefore never runs dry
after the first word of a pass. The harness carries the lane's bookkeeping
as further invariants, proved in the same task: the ring words loaded and
taken since the job against the ring credits, the buffer and the words in
flight, the ring, chip and datapath pointers with their owed passes, the
code window banks, and the pass results in the datapath pipeline.
``lane:step_cover`` reaches a group past the first word of a pass at cycle
45, which the induction's base case of 16 cycles does not.

A pass of a full chunk thus takes at most 7 x 5 + 248 = 283 cycles from its
first group to its last, where the cut run takes at least 15. The rest of a
job (set-up, code windows and first ring words, the change from one pass to
the next, and the drain and writeback after the last group) is bounded by
``lane:bmc``. By counting, a job is offered back within 120 + 268 = 388
cycles of its acceptance for one pass and within 120 + 2 x 268 = 656 cycles
for a split job, with servers that hold back for two cycles at a time. This
count rests on one assumption the proofs do not cover: the cut run fetches
only two ring words of each pass, so the words in flight at a pass boundary
can differ from those of a full chunk. The 544-cycle worst-case job of the
dispatch margin is not proved. The lane's bounds depend on the harness's
servers. With the real servers, the lane job checker asserts the worst-case
job on every job of every top-level test (see "Lane job span").

Commit progress
~~~~~~~~~~~~~~~

The interface specification (scheduler, Commit) has words 0 and 1 of a
committed channel written once the channel is no longer busy, and names no
time. The commit harness takes ``rb_sched`` with two lanes and four
channels, free host commands and loop answers, and the selection tree's
outputs, the dispatch's chunk check and the start window check cut to free
values, so that any channel may be dispatched whenever its flags allow. Each
lane holds one job at a time, offers its writeback in any cycle and holds
the offer until it is taken. From its second job on a lane holds every job
for at least 28 cycles, so that no lane hands back two jobs while one commit
waits. A real lane takes at least the 256 cycles of a pass.

``sched:commit`` proves that a pending commit is written within 28 cycles
(8 per lane and 12) of the first cycle in which no lane holds its channel,
and that the channel is never dispatched while its commit is pending. The
bound follows from the order in which the context sequencer serves its
requests. A commit is taken in the first idle cycle with no writeback
offered and no job read waiting. The next dispatch waits for the transfer
of the last job, so the idle cycle after a job read never has a job read
waiting. A waiting commit is therefore passed over by at most the operation
under way, one writeback from each lane and one job read more than there are
writebacks, each of four cycles. The task is a bounded proof of depth 120,
so it covers every commit whose channel leaves the lanes within the first 92
cycles, time for each lane to hand back its first job and at least two more
of 28 cycles. ``sched:commit_cover`` reaches a commit written 16 cycles
after its channel left the lanes, behind the writebacks of both lanes, at
cycle 33.

Counted from the COMMIT write, the new configuration is therefore written at
most 28 cycles after the writeback of the channel's job in flight, if it has
one, and the lane's bound above limits that job. ``rb_sched_chk`` checks the
wait in every simulation with ``COMMIT_WAIT`` set to 8 cycles per lane and
12 (28 cycles in the small build and 76 in the full build).

Sample FIFO
~~~~~~~~~~~

The sample FIFO proof takes ``rb_afifo`` at a depth of four words with two
free-running clocks, a writer that sends its own count and a reader that
expects its own. It proves to a depth of 48 steps of the two clocks that
every word leaves once, in order, and never ahead of the writer, and that
no more than four words are held. Its cover task reaches the fifth word at
step 45, and a copy with the full check removed fails at step 38. The same
property is a concurrent assertion in ``tb_rb_afifo``, which holds until the
first reset in mid-traffic, where the testbench's scoreboard takes over.

Dump-level runs
---------------

The tracking targets are measured on the combiner and the loop alone, fed
with dumps. The generator (``dv/model/dumpgen.py``) draws the six tap sums
of each lobe for many trials at once. Each lobe is treated as an ordinary
BPSK correlator. The mean of a tap is the lobe amplitude times the ranging
code's ACF at the code error less the tap offset, times the sinc of the
frequency error over the integration, turned by the carrier phase error and,
with opposite signs on the two lobes, by the subcarrier phase that the
lane's lobe wipeoff leaves at that code error. The noise is complex
Gaussian, correlated between the pilot taps of a lobe by the code's ACF at
their spacing and independent between lobes. Joined through the subcarrier
rotation, the two lobes then have the mean and noise of the split sums in
the BOC-by-BPSK split correlator paper (section III, equations 16 to 18).
Amplitude and noise include the gain of the front end's 4-bit quantizer and
of the lane's wipeoff table, so the sums have the lane's scale at the given
C/N0. At 45 dB-Hz a lobe's pilot prompt has an SNR of 11.93 dB, against the
11.90 dB that the lane model gives on samples (see "Correlation loss"). The
cross-correlation between a lobe's data and pilot codes is left out.

The harness (``dv/dumplevel/dl_harness.sv``) holds ``rb_comb``, ``rb_loop``
and ``rb_sync`` on the update path, with their checkers, and is compiled by
Verilator into
``build/dumplevel``, which ran these batches about five times faster than
the simulator's compiled mode. ``dv/dumplevel/run.py`` drives it over a pipe. Every
trial has a channel of its own, and each integration of all trials goes in
as one batch of dumps spread over the eight dump ports. The script takes the
loop's NCO updates and advances each trial's true and replica code and
carrier phases, and an update takes effect from the chunk after its
boundary. It also writes the loop's and the combiner's registers, and it
checks that every dump gets one record, in sequence for its channel.

The jitter theory is that of a first-order loop, ``sigma^2 = 2 B_L T D /
S^2`` with ``B_L T = G / (2 (2 - G))`` for a per-dump loop gain ``G``, the
form of the DLL thermal-noise error in the thesis on future satellite
navigation receivers (section 3.5, equation 3.64). ``D`` and ``S`` are the
variance at zero error and the slope of the subcarrier discriminator's
numerator ``|Es|^2 - |Ls|^2``. ``Es`` and ``Ls`` are the paper's split
sums (equation 16) with no code spacing and the subcarrier an eighth of a
cycle early and late, so their noise correlation (equation 18) is zero and
``D`` and ``S`` follow from equations 20 and 22. ``G`` is taken from the
``sdll_k1`` field and the discriminator's mean denominator. The code NCO's
narrow DLL (``dll_k2``) is set twenty times slower than the subcarrier
loop, so its noise adds about 2% to the variance, which the theory leaves
out. For single-lobe channels the same form gives the thesis's closed form
(equation 3.65), and ``dumplevel-bpsk`` checks the harness against it.

.. list-table::
   :header-rows: 1

   * - Make target
     - Run
     - Passes when
   * - ``dumplevel-scurves``
     - split, direct (sine-phased BOC(15,10) replica) and code-only
       (lobes in power) NELP s-curves at 27 dB-Hz and 1 ms, offsets of
       0.1 chip, 21 points from -0.5 to 0.5 chip, 1,000 realizations each
     - every point lies within four standard errors of the paper's curve
       (section III, equations 20 and 23), the standard error taken from
       the exact variance of the NELP output, and the variance at zero
       error is within 5% of equation 22
   * - ``dumplevel-bpsk``
     - BPSK(10) pilot at 45 dB-Hz, normalized NEMLP, 32 trials of 1.2 s
     - code jitter within 15% of the closed form
   * - ``dumplevel-jitter``
     - AltBOC(15,10) on the full band at 45 dB-Hz, E-L 0.3 chip, 32
       trials of 2 s, the last 1.6 s measured
     - fine-delay jitter within 15% of theory, every channel in
       subcarrier mode
   * - ``dumplevel-pullin``
     - 100 AltBOC trials started up to half a chip off, a fifth of them
       within 0.03 chip of the split correlator's first side peak (a third
       of a chip), random carrier phase, 5 Hz frequency error, 0.7 s
     - at least 98 end in subcarrier mode with the fine delay within a
       quarter subcarrier period for the last 100 dumps
   * - ``dumplevel-outage``
     - AltBOC trials with the lock monitor on, 12 in each group: one-second
       outages with and without valid aiding and aiding switched on and off
       while locked, all in one run, then a one-second outage with a coast
       limit of 400 dumps
     - coast within 100 dumps, the fine delay moves less than 0.05 chip,
       subcarrier mode and the main peak again after the signal returns;
       the limited coast returns to code-only mode after exactly its limit
       with an interrupt; the carrier rate stays within 20 Hz of the
       Doppler when aiding switches
   * - ``dumplevel-lobes``
     - sine-phased BOC(1,1) (lobe phase half a cycle, 4 ms) and sideband
       AltBOC(15,10) with the E5a path 0.3 cycle from the E5b path and
       ``SB_CAL`` set, 24 trials each from half a chip off; the sideband
       run once with Doppler from -3 to -0.5 kHz and once from -3 to
       +3 kHz (the second fails, see the known issues)
     - every trial on the main peak, mean fine delay within 0.01 chip

The monitored runs set the code lock threshold to 37 dB-Hz, because the
C/N0 estimate of a split channel reads about 32 dB-Hz on noise alone and
up to 38 dB-Hz in one dump of a thousand, while the signal at 45 dB-Hz
reads about 41.5 dB-Hz (pilot taps only). They also set LOOP_FLOCK to
4,000 over 8 dumps, above the FLL discriminator's noise at 1 ms, and
``pll_grace`` to 200 dumps, the pull-in time of the 15 Hz PLL.

Second-review cases
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Check
     - Tests
   * - a pilot with a secondary code whose epoch starts half a code period
       into the snapshot, folded over two periods under every sign
       hypothesis
     - the correct hypothesis gives the full peak at the true lag, and
       folding never extends the folded period periodically
     - ``acq_search_secondary`` and ``top_acq_secondary``
   * - an AltBOC channel started on a side peak, and one started half a
       chip off, in code-only mode
     - C/N0, FLL and lock indicators come from the per-lobe sums and show
       the signal, and the channel pulls in to the main peak
     - ``top_track_side_peak``
   * - sideband mode with unequal DC offsets and levels on E5L and E5U
     - each path's DC is removed, and each path's AGC drives its own gain
       word
     - ``intake_sideband`` and ``top_intake_sideband``
   * - a channel on one-epoch integrations whose bit edge and secondary
       phase are found while it runs
     - the synchronization unit sends the epoch and secondary deltas, the
       lane applies them at the next chunk, and longer integrations then
       start on bit edges
     - ``top_track_sync`` and ``top_track_secondary``
