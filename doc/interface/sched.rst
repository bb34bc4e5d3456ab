Scheduler
---------

rb_sched holds the context of every channel and hands one chunk of one
channel at a time to a lane. It keeps per-channel flags in flops, picks the
eligible channel with the earliest dispatch deadline, reads the channel's
context into a job, and writes the lane's writeback, the loop's NCO updates,
commits and start state back into the context. A channel is never held by
two lanes, and its chunks are processed in order.

Unit parameters
~~~~~~~~~~~~~~~

=================  ==============================================================
Parameter          Meaning
=================  ==============================================================
``LANES``          lanes, one job port and one writeback port each
``L1_CHANNELS``    channels 0 to L1_CHANNELS-1 belong to the L1 band
``E5_CHANNELS``    the next E5_CHANNELS channels belong to the E5 band
=================  ==============================================================

Ports
~~~~~

=======================  =====  ==============================================
Port                     Dir    Meaning
=======================  =====  ==============================================
clk, rst_n               in     core clock and synchronous reset
lane_job[LANES]          sched  rb_job_if to each lane
lane_wb[LANES]           sched  rb_writeback_if from each lane
nco_update               sched  rb_nco_update_if from the loop
loop_init                sched  rb_init_if to the loop
ctl                      sched  rb_ctl_if from the host
chan_status              sched  rb_chan_status_if from the host
ring_status              user   rb_ring_status_if from the ring unit
enable                   in     CTRL.ENABLE; no job is dispatched while it is low
if_rate[N_STREAMS]       in     IF offset rate per stream, 48 bits
late_count               out    late chunks, 32 bits, wraps
refused_start_count      out    refused starts, 32 bits, wraps
irq_late                 out    one-cycle pulse per late chunk
irq_restart              out    one-cycle pulse when a stream restart stopped
                                at least one channel
e5_active                out    some E5 channel is active, start-pending or
                                held by a lane
=======================  =====  ==============================================

No port takes a transfer during reset. While ``rst_n`` is low, ``req_ready``,
every writeback ``ready``, the update ``ready`` and every ``valid`` output are
low.

Channel state
~~~~~~~~~~~~~

Each channel has the flags below. All are cleared by reset, and
``chan_status`` reports them.

==================  ===========================================================
Flag                Meaning
==================  ===========================================================
``active``          the channel runs; set by the start's initialization update,
                    cleared by a stop or a stream restart
``busy``            a lane holds the channel, from its dispatch until its
                    writeback has been written
``update_pending``  an NCO update is owed to the channel
``commit_pending``  a commit has been taken and not yet written
``start_pending``   a start has been taken and its initialization update has
                    not yet arrived
``gen``             two-bit generation, advanced by every accepted start, every
                    stop of an active channel and every stream restart that
                    stops the channel
``next_chunk``      the next chunk the channel will process
==================  ===========================================================

A channel is eligible when it is active and neither busy, update-pending,
commit-pending nor start-pending, and its next chunk ``k`` is complete in the
ring. A chunk is complete when the written count of its stream has reached
``1024(k+1)`` and the stream is running. A split channel in sideband mode
needs the chunk in both E5L and E5U. The stream of a channel follows the lobe
table of the channels section: L1 for an L1 channel, E5 for an E5 channel in
full-band mode, and in sideband mode E5L, E5U, or both for a split channel.

The scheduler takes ``split`` and ``sideband_sel`` from a commit when it is
taken, and the E5 mode from ``ring_status`` as it stands.

Context
~~~~~~~

The context of channel ``c`` is nine 256-bit words in three context RAMs, and
one loop-owned word in the loop RAM. Word ``w`` is held in RAM ``w / 3`` at row
``3c + w mod 3``. Every word has one writer, so no write needs a read first.

=====  ==========================  ===============================  ===============
Word   Contents                    Written by                       Read by
=====  ==========================  ===============================  ===============
0      lane_cfg_t (chan_cfg_t      commit                           every job
       bits 255:0)
1      loop_cfg_t (chan_cfg_t      commit                           every job
       bits 511:256)
2      nco_state_t                 writeback, start                 every job
3      lobe_sums_t bits 255:0      writeback, start (zero)          every job
4      lobe_sums_t bits 511:256    writeback, start (zero)          every job
5      lobe_sums_t bits 767:512    writeback, start (zero)          every job
6      lfsr_states_t in bits       writeback, start                 every job
       111:0, upper bits zero
7, 8   unused
loop   nco_ctl_t                   NCO update with the current      every job
                                   generation and ``write`` set
=====  ==========================  ===============================  ===============

The RAMs are not cleared by reset. The host must commit a channel's
configuration before its first start, because a start writes words 2 to 6
only.

Jobs
~~~~

A job carries the fields of ``job_t`` as follows.

==============  ==============================================================
Field           Value
==============  ==============================================================
``ch``          channel
``gen``         the channel's generation at dispatch
``band``        ``BAND_E5`` for channels from L1_CHANNELS on
``e5_mode``     the E5 mode from ``ring_status``
``chunk``       ``next_chunk`` at dispatch, which then advances by one
``first``       set on the first job after a start
``if_rate_lo``  IF rate of lobe 0's stream
``if_rate_hi``  IF rate of lobe 1's stream; for a single-lobe channel the rate
                of its own stream
``cfg``         words 0 and 1
``ctl``         the loop-owned word
``dyn``         words 2 to 6
==============  ==============================================================

A lane's ``ready`` means it can take one more job. A lane holds at most one
running and one queued job, and it must keep ``ready`` high until it is given
a job. The scheduler picks a channel only while at least one lane shows
``ready``, and has one job at a time between the pick and the transfer. The
job goes to a lane with ``ready`` high that holds no job (transfers less
writebacks taken), else to one that holds one job, the lowest-numbered lane
in either case. ``valid`` then stays high on that lane, with the job stable,
until ``ready``.

Pick order
^^^^^^^^^^

Each channel has a dispatch deadline key, computed when its next chunk is
set (at a start and at each dispatch). For chunk ``k`` of stream ``s``:

``key = (origin(s) + t(s) * (1024k + D(s) - J(s))) mod 2^32``

where ``origin(s)`` is the stream's origin tick from ``ring_status``, ``t(s)``
is 1 for E5 and 2 for the other streams, and ``s`` is the stream of lobe 0.

======  ==================  ==================  ========  ====================
Stream  Deadline ``D``      ``J`` (544 cycles)  ``D-J``   Start limit ``D-J-1024``
======  ==================  ==================  ========  ====================
L1      12,288              55                  12,233    11,209
E5      12,288              109                 12,179    11,155
E5L     6,144               55                  6,089     5,065
E5U     6,144               55                  6,089     5,065
======  ==================  ==================  ========  ====================

``J`` is 544 core cycles in samples of the stream, rounded up. Key ``a`` is
earlier than key ``b`` when ``(a - b) mod 2^32`` is at least 2^31. Among
eligible channels the earliest key is picked, and on equal keys the lower
channel number. The pick works on flags sampled 2 + ceil(log2(channels))
cycles before the dispatch decision (9 cycles in the full build). The picked
channel is then checked again against its live flags, and its next chunk
against the written counts of the cycle before, and a pick that fails is
dropped. A job is therefore only ever dispatched for an eligible channel, and
the ordering holds among channels that stay eligible for the pick's latency.

Late chunks
^^^^^^^^^^^

A job is late when, in the cycle of its transfer to the lane, the written
count of its stream is at least ``1024k + D(s) - J(s)``, or for a split
sideband channel when either E5L or E5U is. A late job is still processed.
Each late job adds one to ``late_count`` and pulses ``irq_late`` two cycles
after its transfer.

Writebacks
~~~~~~~~~~

A lane holds ``valid`` and its writeback until ``ready``. The scheduler
serves one writeback at a time and takes the lanes round robin. ``ready`` is
high for one cycle, in the cycle the last context word is written (the third
cycle of service, or the first for a stale writeback). The channel's flags
change at the end of that cycle.

A writeback whose ``gen`` equals the channel's generation when its service
begins writes words 2 to 6. A stale writeback (older generation, left by a
stop or a restart) writes nothing. Either kind clears ``busy``, and a writeback with ``boundary`` set
marks the channel update-pending.

NCO updates
~~~~~~~~~~~

The loop answers every dump, and every initialization, with exactly one
update. An update writes the loop word only if its ``gen`` equals the
channel's generation and ``write`` is set. It clears ``update_pending`` in
any case. If the channel is start-pending and the generation matches, the
channel becomes active and start-pending clears.

The update of a boundary can reach the scheduler before the writeback that
reports the boundary. The scheduler then remembers it, and the writeback does
not set ``update_pending``. In both orders the channel is update-pending for
no longer than the update is owed.

``ready`` is low only in the cycle that a job reads the loop RAM.

Commands
~~~~~~~~

The host sends one command at a time and waits for its answer. ``resp_valid``
is high for one cycle with the outcome.

=========  ====================================================  ============
Command    ``req_ready`` is low while                            Answer
=========  ====================================================  ============
commit     a commit of another channel is pending                next cycle
start      an earlier start has not yet sent its initialization  third cycle
stop       never                                                 next cycle
=========  ====================================================  ============

All three also wait while a previous command is not yet answered.

Commit
^^^^^^

A commit of a channel whose commit is pending is refused with
``CFG_ERR_BUSY``. Otherwise the configuration is captured, the channel
becomes commit-pending, ``split`` and ``sideband_sel`` take effect for
eligibility, and the answer is ``CFG_OK``. Words 0 and 1 are written once
the channel is no longer busy, and ``commit_pending`` then clears. A job
dispatched before the commit was taken keeps the old configuration, and every
later job carries the new one.

The scheduler relies on the host's checks of ``code_len``, ``int_len``, the
tap offsets, the AltBOC spacing, ``sym_per_chip``, the secondary code ranges,
``split`` with ``lobe_ratio`` and the L1 stream rule. It makes none of them.

Start
^^^^^

The start parameters are ``start_t``. The written counts are those of the
cycle the request is taken. For each stream ``s`` of the channel, with
written count ``W`` and start chunk ``k``, the start is inside the window when

* ``W < 1024k + D(s) - J(s) - 1024`` (its dispatch deadline is more than one
  chunk period away), and
* ``k - floor(W / 1024)``, as a signed difference, is less than 2^20.

The checks are made in this order, the first that fails giving the answer:

==  ==========================================================  ====================
#   Condition                                                   Answer
==  ==========================================================  ====================
1   the channel is active or start-pending                      CFG_ERR_BUSY
2   a stream of the channel is not running, or its band         CFG_ERR_STREAM
    restarts in the three cycles of the check
3   the chunk is outside the window for a stream                CFG_ERR_START_WINDOW
==  ==========================================================  ====================

A refused start changes nothing and adds one to ``refused_start_count``. An
accepted start advances the generation, sets ``start_pending``, sets
``next_chunk`` to ``k`` and answers ``CFG_OK``. It then waits until the
channel is neither busy nor update-pending, writes word 2 from ``nco``,
words 3 to 5 as zero and word 6 from ``lfsr``, and sends ``init`` with the
channel, the new generation, ``carr_rate`` and ``code_rate``. Sending the
initialization marks the channel update-pending. The loop's answer makes the
channel active (see NCO updates), and the channel's first job carries
``first``.

Stop
^^^^

A stop of a start-pending channel is refused with ``CFG_ERR_BUSY``. A stop of
an active channel clears ``active`` and advances the generation. A stop of an
inactive channel changes nothing. Both answer ``CFG_OK``. A job already
dispatched completes and writes back as stale, so the partial integration is
discarded, and the update that answers its dump is dropped.

Stream restart
~~~~~~~~~~~~~~

A ``restart`` pulse of a band stops every active channel of the band and
cancels every start-pending one, advancing the generation of each and
clearing ``active`` and ``start_pending``. ``irq_restart`` pulses in the next
cycle if any channel was affected. A cancelled start that has not yet sent
its initialization still writes its words and sends it, and the loop's answer
is then stale.

Where requests meet
~~~~~~~~~~~~~~~~~~~

======================================================  =====================================================
Requests on one channel                                 Outcome
======================================================  =====================================================
commit while a job of the channel is in flight          applied after the writeback, before the next dispatch
commit in the cycle the channel is picked               the job keeps the old configuration
start or stop with a job in flight                      the job completes, its writeback is stale
start or stop with the channel's update owed            the update is stale and clears only update-pending;
                                                        a start waits for it before its initialization
stop in the cycle the channel is picked                 the job is dispatched with the old generation and is
                                                        stale
NCO update before the writeback of its boundary         counted, the writeback then sets no pending flag
NCO update and writeback in the same cycle              both take effect; the channel ends neither busy nor
                                                        update-pending
NCO update and commit application                       different words, both take effect
update versus start initialization                      the initialization is sent only after every owed
                                                        update has arrived
restart and initialization update in the same cycle     the restart wins, the channel stays inactive
restart and stop in the same cycle                      the generation advances once
restart during the three cycles of a start check        the start is refused with ``CFG_ERR_STREAM``
======================================================  =====================================================

Context RAM accesses (job reads, writebacks, commit and start writes) are
served one at a time, in this priority: writeback, job read, commit, start.

Status
~~~~~~

A ``chan_status`` request is answered in the next cycle with the flags of
the channel as they stood in the request cycle. A request for a channel at or
above L1_CHANNELS + E5_CHANNELS is answered with every field zero.

``e5_active`` is high while any E5 channel is active, start-pending or busy,
so the host can refuse an E5 mode change while a channel could still read
the E5 ring.
