Sample intake
-------------

rb_intake takes the two sample ports on fe_clk, keeps the receiver time base,
packs each stream's samples into groups of eight and passes them into the core
through one asynchronous FIFO per band. It also carries the front-end
configuration from the core to the front end and the front end's status back.
The conditioning chain (DC removal, notch filters, blanker, requantizer and
AGC) is placed ahead of the packers when it is built, and does not change any
port or rule given here.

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
agc_l1_gain            8      out     AGC gain word of the L1 path, 0x80
agc_e5a_gain           8      out     AGC gain word of the E5 or E5a path, 0x80
agc_e5b_gain           8      out     AGC gain word of the E5b path, 0x80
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
=====================  =====  ======  ===========================================

The ports from ``fe_clk`` to ``fe_tick`` are on fe_clk and the rest on
core_clk. The gain words hold their reset value 0x80 until the AGC is built.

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

At an E5 mode change the partial groups in the E5 packers are discarded
without being counted, together with the E5 sample of the cycle in which the
change is applied. A group that the old mode completed before the change is
still sent.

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
                       ``restart``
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
