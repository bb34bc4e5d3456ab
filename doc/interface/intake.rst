Sample intake
-------------

rb_intake takes the two sample ports on fe_clk, keeps the receiver time base,
packs each stream's samples into groups of eight and passes them into the core
through one asynchronous FIFO per band. It also carries the front-end
configuration from the core to the front end and the front end's status back.
Between the sample ports and the packers each band passes through a
conditioning chain (DC removal, pulse blanker, two adaptive notch filters and
a requantizer back to the ring format), and an AGC histogram of the input
sample magnitudes drives each gain word. In its reset state the chain passes
every sample unchanged.

Ports
~~~~~

=====================  =====  ======  ===========================================
Port                   Width  Dir     Meaning
=====================  =====  ======  ===========================================
fe_clk, fe_rst_n       1      in      front-end clock and synchronous reset
l1_valid               1      in      an L1 sample is present
l1_i, l1_q             4, 4   in      L1 sample codes
e5_valid               1      in      an E5 sample is present
e5_i, e5_q             4, 4   in      E5 sample codes
e5_sb                  1      in      sideband of the E5 sample (0 E5L, 1 E5U)
agc_l1_gain            8      out     AGC gain word of the L1 path
agc_e5a_gain           8      out     AGC gain word of the E5 or E5L path
agc_e5b_gain           8      out     AGC gain word of the E5U path
fe_tick                64     out     receiver time, fe_clk ticks
core_clk, core_rst_n   1      in      core clock and synchronous reset
l1_group               group  source  rb_group_if, L1 groups into the core
e5_group               group  source  rb_group_if, E5 groups into the core
cfg_e5_mode            1      in      E5 mode requested by the host (e5_mode_t)
cfg_req                1      in      one-cycle strobe, take ``cfg_e5_mode``
fe_e5_mode             1      out     E5 mode in force in the front end
fe_configured          1      out     the front end holds the core's settings
l1_drop_count          32     out     discarded L1 samples
e5_drop_count          32     out     discarded E5 samples
reg_bus                bus    unit    rb_reg_if, conditioning registers
=====================  =====  ======  ===========================================

The ports from ``fe_clk`` to ``fe_tick`` are on fe_clk and the rest on
core_clk. A gain word increases the front end's gain as it increases.

Time base
~~~~~~~~~

``fe_tick`` is 0 while ``fe_rst_n`` is low and in the first cycle after it
rises, and it increases by one every fe_clk cycle after that. It wraps at
2^64. A sample present in a cycle is stamped with that cycle's ``fe_tick``.

Groups
~~~~~~

A group is eight consecutive samples of one stream, in ``group_t``. Sample
``k`` of the group is in ``samples`` bits ``8k+7`` to ``8k``, I in the low
nibble, and ``tick`` is the stamp of sample 0. ``stream`` is STREAM_L1 for the
L1 port. For the E5 port it is STREAM_E5 in full-band mode, and in sideband
mode STREAM_E5L for a sample with ``e5_sb`` = 0 and STREAM_E5U for
``e5_sb`` = 1. Every stream has its own packer, so in sideband mode the two
sidebands may be sent in any interleaving and each group holds samples of one
sideband only.

``restart`` is 1 on the first group of a stream that the front end sends
after any of these events:

* the front end opens after its reset (see configuration below);
* an E5 mode change, for the E5 streams;
* a group of the same stream was discarded.

So within a run of groups with ``restart`` = 0 no sample of the stream is
missing, and the sample counts of the core's streams stay exact.

Discarded samples
~~~~~~~~~~~~~~~~~

A completed group goes into a holding register of its band, one group deep,
which writes it into the FIFO as soon as the FIFO accepts it. When a group
completes while the holding register of its band still holds an earlier
group, the new group is discarded and its band's drop count increases by 8.
This happens when the FIFO is full or closed, which is the case while the
core is in reset. A sample that is present while the front end is not open is
discarded and counted by 1. Samples lost in the FIFO itself at a reset of
either side are not counted, because the core restarts its rings then.

At an E5 mode change the partial groups in the E5 packers and the E5 samples
still in the conditioning chain are discarded without being counted, together
with the E5 sample of the cycle in which the change is applied. A group that
the old mode completed before the change is still sent.

The drop counts are kept on fe_clk, are cleared by ``fe_rst_n`` alone and wrap
at 2^32. The core's copies ``l1_drop_count`` and ``e5_drop_count`` are reset to
0 by ``core_rst_n`` and follow the front end's counts with a delay of a few
fe_clk cycles.

Configuration
~~~~~~~~~~~~~

The core side holds the E5 mode register, reset to E5_FULL_BAND, and a 4-bit
request tag, reset to 0. A ``cfg_req`` strobe writes ``cfg_e5_mode`` into the
register and increments the tag. The core sends the pair (tag, mode) to the
front end again and again through a handshake crossing, so after a reset of
either domain the front end receives the core's settings without a request.
The front end sends its status back the same way, also without pause: its
open flag, the tag and mode it last applied, and its drop counts. Each side
loads its outgoing word when the crossing takes the previous one, so a word
that arrives is at most one round trip old.

The front end applies every pair it receives. A pair whose mode differs from
the one in force, or the first pair after the front-end reset, is a mode
change for the packers. Until it has received its first pair after its reset
the front end is closed: it discards samples as above, and its status shows
it closed. The first pair opens it from the next cycle on, so the samples of
the cycle in which the first pair arrives are still discarded and counted.
The front end is open, and ``fe_configured`` is 1, at most 128 fe_clk cycles
after the later of the two resets has ended.

``fe_e5_mode`` is the mode of the latest status, E5_FULL_BAND after
``core_rst_n``. ``fe_configured`` is 1 while the latest status shows the front
end open with the core's current tag and mode, and 0 after ``core_rst_n``, so
it falls at every ``cfg_req`` and rises again once the front end has applied
the request.

After ``core_rst_n`` the core side discards every group that leaves the FIFO
until ``fe_configured`` is first 1, and passes every group after that until
the next core reset. ``l1_group`` and ``e5_group`` never present a group
during the discarding, and their ``valid`` is low while ``core_rst_n`` is low.
A mode request that follows does not close the path again, because the
restart flags mark the change.

Resets
~~~~~~

=====================  ==========================================================
Reset                  Effect on the intake
=====================  ==========================================================
``fe_rst_n`` alone     fe_tick, packers, holding registers and drop counts
                       clear, the front end is closed until the core's next
                       pair arrives, and every stream's next group carries
                       ``restart``. The core's status copy, and so
                       ``fe_configured`` and FE_STATUS.CONFIGURED, keep the
                       last status until the front end's first status
                       after its reset arrives
``core_rst_n`` alone   mode register and tag return to their reset values,
                       the status copies clear and the group outputs stay
                       closed until ``fe_configured`` is 1. The front end
                       keeps its mode until the resent pair arrives, and
                       discards the groups it cannot write meanwhile
either                 both FIFOs and both crossings are flushed and stay
                       closed until both sides are out of reset
=====================  ==========================================================

A sample present in the first cycle after ``fe_rst_n`` rises is discarded and
counted, because the front end is not yet open. A host request in the first
cycle after ``core_rst_n`` rises is taken.

Conditioning chain
~~~~~~~~~~~~~~~~~~

The chain works on three paths, each with its own state and registers. Path
0 carries the L1 samples. Path 1 carries every E5 sample in full-band mode
and the E5L samples in sideband mode. Path 2 carries the E5U samples in
sideband mode and no sample in full-band mode. A sample accepted at a port in
cycle ``t`` (present, front end open, and for E5 not the cycle of a mode
change) reaches its packer in cycle ``t + 6`` and keeps the stamp of cycle
``t``. Each path processes its own samples in order, one stage after another,
and its state changes only with its own samples, except where a state is
said below to be held every cycle. The order of samples among the paths has
no effect on any result.

The arithmetic below is on integers of unlimited width unless a result is
saturated. ``x >> s`` is the arithmetic shift right, the floor of
``x / 2^s``. ``rnd(x, s)`` is ``(x + 2^(s-1)) >> s`` for ``s`` > 0 and ``x``
for ``s`` = 0, so halves round up. ``sat(x)`` clamps ``x`` to the signed
16-bit range -32,768 to 32,767. Working samples are complex, with 16-bit
signed I and Q in units of 1/16 of a level (4 fraction bits). Each stage
applies to I and Q alike unless a formula joins them.

For a sample with codes ``cI`` and ``cQ`` the stages are, in order:

1. Level. ``v = 2c + 1`` for each component.
2. DC removal, with shift ``k`` = ``dc_shift``. For ``k`` = 0 the output is
   ``16 v`` and the estimate ``m`` is held at 0 every cycle. Otherwise the
   output is ``d = 16 v - rnd(m, 22)`` and then
   ``m <- m + ((v * 2^26 - m) >> k)``. ``m`` is a 32-bit signed estimate in
   units of 2^-26 level, reset to 0, and cannot overflow. The time constant
   is ``2^k`` samples of the path.
3. Pulse blanker. ``a = |dI| + |dQ|`` is compared with ``blank_threshold``
   (unsigned, units of 1/16 level). With ``exceed = a > blank_threshold``, the
   sample is blanked if ``exceed`` or the hold count ``h`` is not 0, and then
   ``h <- blank_hold`` if ``exceed``, else ``h <- max(h - 1, 0)``. A blanked
   sample leaves as 0 + 0j, is marked as blanked through the notch filters
   and adds 1 to the path's blank count. With
   ``blank_en`` = 0 the sample passes, nothing is counted and ``h`` is held at
   0 every cycle. So a pulse blanks the samples above the threshold and the
   ``blank_hold`` samples after the last of them.
4. Notch filter 0, then notch filter 1, described below.
5. Requantizer. Each component of an unmarked sample leaves as the code
   ``min(max(x >> (5 - requant_shift), -8), 7)``, which is the ring format.
   A sample marked as blanked leaves, whatever the notch filters made of it,
   as the two smallest levels with opposite signs, chosen by the path's blank
   phase ``b``: codes ``(cI, cQ) = (0, -1)`` (levels +1 and -1) when ``b`` is
   0 and ``(-1, 0)`` when ``b`` is 1. Every marked sample then inverts ``b``.
   ``b`` is reset to 0 by ``fe_rst_n`` and at an E5 mode change, like the
   other path states.

With every stage disabled the output code equals the input code, because
``(16 (2c + 1)) >> 5 = c``. The ring format has no zero level, so blanked
samples alternate between the two smallest levels and a run of them has a
mean of zero on I and on Q to within half a level over the run. An unmarked
zero sample leaves as code 0 (level +1) at ``requant_shift`` = 0.

Adaptive notch filter
~~~~~~~~~~~~~~~~~~~~~

Each notch filter is a single-pole complex notch with transfer function
``(1 - z w^-1) / (1 - (1 - 2^-r) z w^-1)``, where ``w^-1`` is the one-sample
delay of the path. Its zero ``z`` is adapted by complex LMS on the output
power, with the gradient taken one sample late so that each state update
holds one multiplication. A continuous-wave interferer draws ``z`` to
``e^(j 2 pi f / fs)``, so the host reads the interferer's frequency as
``f = fs atan2(z_im, z_re) / (2 pi)``, with ``fs`` the path's sample rate.

The state is the zero ``z`` (16-bit signed I and Q, 14 fraction bits), the
filter state ``s`` and its previous value ``s2``, and the previous output
``y1`` (each 16-bit complex with 4 fraction bits). For input ``u`` with
``r = notch_r + 1``:

* ``P = z s``, the full complex product;
* ``p = sat(rnd(P, 14))`` and ``q = sat(rnd(P, 14 + r))`` for each component;
* output ``y = sat(u - q)``;
* ``G = y1 conj(s2)``, that is ``G_re = y1_re s2_re + y1_im s2_im`` and
  ``G_im = y1_im s2_re - y1_re s2_im``;
* unless the filter is frozen, ``z <- sat(z + rnd(G, notch_mu))``;
* then ``s2 <- s``, ``s <- sat(u + p - q)`` and ``y1 <- y``.

A filter with ``notch_en`` = 0 passes its input, holds ``s``, ``s2`` and ``y1``
at 0 and ``z`` at its preset every cycle, so it starts from the preset when
enabled. A frozen filter (``notch_freeze`` = 1) keeps filtering with its
current ``z``. A write to ``NOTCHk_PRESET`` loads the new preset into ``z``
of an enabled filter once, at the end of the first cycle in which the new
settings are in force, and that load replaces any update of ``z`` in that
cycle. The first word after a front-end reset loads every preset in the same
way.

AGC
~~~

Each path keeps a histogram of the magnitudes of its input codes. The
magnitude index of a code ``c`` is ``c`` for ``c`` >= 0 and ``-1 - c``
otherwise, 0 to 7 for levels 1 to 15. Every sample of the path adds 1 to the
bin of its I index and 1 to the bin of its Q index, and counts into its
window. It also adds to a high count the number of its two indices that are
at least ``agc_bin``. A window holds ``N = 2^(6 + min(agc_window, 8))``
samples. When the window's sample count reaches ``N`` or more after a
sample, the window closes with that sample:

* the bins are copied to the histogram readback and the window count
  (8 bits, wraps) increases by 1;
* with ``agc_en`` = 1, ``e = high - agc_target`` and the gain word becomes
  ``min(max(gain - rnd(e, agc_shift), 0), 255)``;
* the bins, the high count and the sample count return to 0.

The control law moves the fraction of components at or above magnitude
index ``agc_bin`` toward ``agc_target / (2 N)``, which fixes the input level
against the ring's quantization steps. While ``agc_en`` is 0 the gain word
is held at ``agc_preset`` every cycle, so the loop starts from it when
enabled. The histogram runs whatever the enables. In full-band mode
``agc_e5b_gain`` is held at 0x80, its reset value, every cycle.

Settings in force
~~~~~~~~~~~~~~~~~

The conditioning registers are held on the core side and travel to the front
end in the same word as the E5 mode and tag, resent without pause as the
configuration section describes. The front end replaces all its settings at
the end of the cycle in which a word arrives. A sample uses in each stage the
settings in force while it is in that stage, so a sample that meets a change
may see the old settings in its first stages and the new ones in later
stages. A register write is in force in the front end at most 32 fe_clk
cycles after the write is answered. Two writes that reach the front end in
one word take effect in the same cycle. A test that needs exact results
changes settings while the path carries no sample, or leaves out the samples
of the 32 cycles after the write.

At an E5 mode change the DC estimates, blanker hold counts, blank phases,
notch states (``z`` to the preset), histogram bins, high counts and window
sample counts of paths 1 and 2 return to their reset values, together with
the samples they still hold. Blank counts, window counts and gain words are kept.

Status readback
~~~~~~~~~~~~~~~

The front end sends its status to the core in the same word as its open flag
and drop counts. Each word is taken from the front end's state in one fe_clk
cycle, and the core replaces its copy whole in one core_clk cycle, so every
32-bit status register comes from a single word. A front-end value is in the
core copy at most 32 fe_clk cycles after it is formed. Registers read one
after another may come from different words. To read a consistent set, the
host writes ``STATUS_HOLD`` = 1, which freezes the copy and ``STATUS_COUNT``
from the next cycle on, reads the registers, and writes 0.
``STATUS_COUNT`` counts the words taken into the copy, so equal values read
before and after a set of reads also show that the set is consistent.

Registers
~~~~~~~~~

The registers lie at byte offsets ``0x01000`` to ``0x01FFF``, and the unit
decodes the word address (the offset within the range divided by four). Path
``p`` has its block at offset ``0x100 p`` within the range: L1 at 0x000, E5 or
E5L at 0x100, E5U at 0x200. All fields reset to 0 with ``core_rst_n`` except
where given. A write changes the bytes whose strobe is set. Reserved bits
read as 0. A read of a status register returns the core copy. A write to a
status register, or any access to an offset not listed, is answered with an
error and changes nothing. A register access is answered in the cycle after
it is accepted, and none is accepted while ``core_rst_n`` is low.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Meaning
   * - 0x00
     - CTRL
     - 3:0
     - ``dc_shift``
     - DC removal time constant ``2^k`` samples, 0 for off
   * - 0x00
     - CTRL
     - 4
     - ``blank_en``
     - pulse blanker on
   * - 0x00
     - CTRL
     - 5, 7
     - ``notch_en[0]``, ``notch_en[1]``
     - notch filter on
   * - 0x00
     - CTRL
     - 6, 8
     - ``notch_freeze[0]``, ``notch_freeze[1]``
     - notch adaptation stopped
   * - 0x00
     - CTRL
     - 9
     - ``agc_en``
     - AGC loop drives the gain word
   * - 0x00
     - CTRL
     - 11:10
     - ``requant_shift``
     - requantizer gain ``2^requant_shift``
   * - 0x04
     - BLANK
     - 11:0
     - ``blank_threshold``
     - blanking threshold on ``|I| + |Q|``, units of 1/16 level
   * - 0x04
     - BLANK
     - 23:16
     - ``blank_hold``
     - samples blanked after the last one above the threshold
   * - 0x08
     - NOTCH
     - 4:0, 12:8
     - ``notch_mu[0]``, ``notch_mu[1]``
     - adaptation step ``2^-notch_mu`` on the raw gradient
   * - 0x08
     - NOTCH
     - 7:5, 15:13
     - ``notch_r[0]``, ``notch_r[1]``
     - pole radius ``1 - 2^-(notch_r + 1)``
   * - 0x0C
     - AGC
     - 3:0
     - ``agc_window``
     - window of ``2^(6 + min(agc_window, 8))`` samples
   * - 0x0C
     - AGC
     - 6:4
     - ``agc_bin``
     - lowest magnitude index counted as high
   * - 0x0C
     - AGC
     - 11:8
     - ``agc_shift``
     - loop gain ``2^-agc_shift``
   * - 0x0C
     - AGC
     - 23:16
     - ``agc_preset``
     - gain word while ``agc_en`` is 0, reset 0x80
   * - 0x10
     - AGC_TARGET
     - 15:0
     - ``agc_target``
     - target high count per window
   * - 0x14, 0x18
     - NOTCH0_PRESET, NOTCH1_PRESET
     - 15:0, 31:16
     - ``preset_re``, ``preset_im``
     - preset of ``z``, 14 fraction bits, reset 0x4000 and 0; a write also
       loads ``z`` once
   * - 0x20 to 0x2C
     - HIST0 to HIST3
     - 15:0, 31:16
     - ``bin[2j]``, ``bin[2j+1]``
     - histogram of the last closed window (status)
   * - 0x30
     - AGC_STATUS
     - 7:0
     - ``gain``
     - gain word (status)
   * - 0x30
     - AGC_STATUS
     - 15:8
     - ``windows``
     - closed windows, wraps (status)
   * - 0x34
     - BLANK_COUNT
     - 31:0
     - ``blanked``
     - blanked samples, wraps, cleared by ``fe_rst_n`` (status)
   * - 0x38, 0x3C
     - NOTCH0_Z, NOTCH1_Z
     - 15:0, 31:16
     - ``z_re``, ``z_im``
     - zero of the notch filter, 14 fraction bits (status)
   * - 0x40
     - DC
     - 15:0, 31:16
     - ``dc_i``, ``dc_q``
     - ``sat(rnd(m, 15))``, the DC estimate in units of 2^-11 level (status)
   * - 0x300
     - STATUS_HOLD
     - 0
     - ``hold``
     - the status copy is frozen
   * - 0x304
     - STATUS_COUNT
     - 15:0
     - ``count``
     - status words taken into the copy, wraps (status)

Resets and meeting requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A front-end reset returns every path state, blank count, window count and
histogram readback to 0, each ``z`` to 0x4000 + 0j, and each gain word to
0x80. The front end then keeps those reset settings until the first word
after its reset arrives, and it is closed until then, so no sample is
conditioned with them. A core reset returns the registers to their reset
values and the status copy and ``STATUS_COUNT`` to 0. The front end keeps
its settings in force until the first word after the core reset arrives.
That word carries the registers as they are when it is loaded, which are the
reset values unless a write after the reset came first.

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - register write while ``fe_rst_n`` is low
     - taken by the core side; the front end receives it in the first word
       after its reset
   * - register access while ``core_rst_n`` is low
     - not accepted
   * - register write in the cycle the crossing takes the outgoing word
     - the write goes out in the next word, within the 32-cycle bound
   * - status read in the cycle a status word arrives
     - returns the old copy's value; the new copy is read from the next
       cycle
   * - status word arriving while ``STATUS_HOLD`` is 1
     - discarded; the copy keeps the last word taken before the hold
   * - preset write while the filter is disabled
     - the preset is held in ``z`` until the filter is enabled
   * - several preset writes reaching the front end in one word
     - ``z`` is loaded once, with the last value
